// Control and status checker

module gz_csr_chk #(
    localparam int NUM_VENUES = gz_pkg::NUM_VENUES,
    localparam int COUNTER_W = gz_pkg::COUNTER_W,
    localparam int DEPTH_W = gz_pkg::DEPTH_W,
    localparam int OLDER_W = $clog2(gz_pkg::EGRESS_DEPTH + 2) + 2
) (
    input logic clk,
    input logic rst_n,

    // Control port
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [gz_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    // Configuration
    input gz_pkg::config_t active,
    input gz_pkg::epoch_t epoch,
    input logic commit,
    input logic commit_pending,
    input logic [OLDER_W-1:0] older_ops,

    // Counters
    input logic [NUM_VENUES-1:0] clear,
    input logic [NUM_VENUES-1:0] accepted,
    input logic [NUM_VENUES-1:0] rejected,
    input logic [NUM_VENUES-1:0] dropped,
    input logic [NUM_VENUES-1:0][DEPTH_W-1:0] depth,
    input logic [NUM_VENUES-1:0][COUNTER_W-1:0] accepted_count,
    input logic [NUM_VENUES-1:0][COUNTER_W-1:0] rejected_count,
    input logic [NUM_VENUES-1:0][COUNTER_W-1:0] dropped_count,
    input logic [NUM_VENUES-1:0][DEPTH_W-1:0] max_depth
);

  int unsigned failures;

  initial failures = 0;

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   && !s_axil_bvalid && !s_axil_rvalid)
  else begin
    failures++;
    $error("control port active during reset");
  end

  // Write channel
  a_write_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready)
  else begin
    failures++;
    $error("address and data of a write accepted apart");
  end

  a_write_needs_both :
  assert property (@(posedge clk) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else begin
    failures++;
    $error("write accepted without address and data");
  end

  a_one_write :
  assert property (@(posedge clk) s_axil_awready |-> !s_axil_bvalid)
  else begin
    failures++;
    $error("write accepted while a response is waiting");
  end

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |-> ##2 s_axil_bvalid)
  else begin
    failures++;
    $error("write response did not follow two cycles after the write");
  end

  a_response_source :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_bvalid
  ) |-> $past(
      s_axil_awready, 2
  ))
  else begin
    failures++;
    $error("write response without a write");
  end

  a_response_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready
                   |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else begin
    failures++;
    $error("write response dropped or changed before bready");
  end

  // Read channel
  a_one_read :
  assert property (@(posedge clk) s_axil_arready |-> !s_axil_rvalid)
  else begin
    failures++;
    $error("read accepted while read data is waiting");
  end

  a_write_before_read :
  assert property (@(posedge clk) !(s_axil_awready && s_axil_arready))
  else begin
    failures++;
    $error("read accepted in the cycle of a write");
  end

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready && s_axil_arvalid
                   |=> ##1 s_axil_rvalid)
  else begin
    failures++;
    $error("read data did not follow the read");
  end

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_rvalid
  ) |-> $past(
      s_axil_arready, 2
  ))
  else begin
    failures++;
    $error("read data without a read");
  end

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready
                   |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else begin
    failures++;
    $error("read data dropped or changed before rready");
  end

  // Commit
  a_epoch_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (epoch != $past(
      epoch
  )) == commit)
  else begin
    failures++;
    $error("epoch changed without a commit pulse, or a commit kept the epoch");
  end

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> epoch == $past(epoch) + 1'b1)
  else begin
    failures++;
    $error("commit did not advance the epoch by one");
  end

  a_active_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !commit |-> $stable(active))
  else begin
    failures++;
    $error("active set changed without a commit pulse");
  end

  a_pending_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_pending)
  else begin
    failures++;
    $error("commit did not set COMMIT_PENDING");
  end

  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_pending |-> older_ops == '0)
  else begin
    failures++;
    $error("old ops counted while COMMIT_PENDING is clear");
  end

  // Counters
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    a_accepted_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> accepted_count[v] == ($past(
        clear[v]
    ) ? '0 : $past(
        accepted_count[v]
    ) + COUNTER_W'($past(
        accepted[v]
    ))))
    else begin
      failures++;
      $error("venue %0d accepted counter stepped wrongly", v);
    end

    a_rejected_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> rejected_count[v] == ($past(
        clear[v]
    ) ? '0 : $past(
        rejected_count[v]
    ) + COUNTER_W'($past(
        rejected[v]
    ))))
    else begin
      failures++;
      $error("venue %0d rejected counter stepped wrongly", v);
    end

    a_dropped_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> dropped_count[v] == ($past(
        clear[v]
    ) ? '0 : $past(
        dropped_count[v]
    ) + COUNTER_W'($past(
        dropped[v]
    ))))
    else begin
      failures++;
      $error("venue %0d dropped counter stepped wrongly", v);
    end

    a_max_depth_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> max_depth[v] == ($past(
        clear[v]
    ) ? '0 : (($past(
        depth[v]
    ) > $past(
        max_depth[v]
    )) ? $past(
        depth[v]
    ) : $past(
        max_depth[v]
    ))))
    else begin
      failures++;
      $error("venue %0d MAX_DEPTH stepped wrongly", v);
    end
  end

endmodule

bind gz_csr gz_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .active(active),
    .epoch(epoch),
    .commit(commit_pulse),
    .commit_pending(commit_pending),
    .older_ops(older_ops),
    .clear(counter_clear),
    .accepted(events.accepted),
    .rejected(events.rejected),
    .dropped(events.dropped),
    .depth(events.depth),
    .accepted_count(u_counters.accepted_count),
    .rejected_count(u_counters.rejected_count),
    .dropped_count(u_counters.dropped_count),
    .max_depth(u_counters.max_depth)
);
