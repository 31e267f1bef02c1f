// Feed control and status checker

module gz_feed_csr_chk #(
    parameter int WINDOW = gz_feed_pkg::WINDOW,
    localparam int OCCUPANCY_W = $clog2(WINDOW + 1),
    localparam int NUM_INPUTS = gz_feed_pkg::NUM_INPUTS,
    localparam int NUM_EVENT_COUNTERS = gz_feed_pkg::NUM_INPUT_COUNTERS - 1,
    localparam int NUM_FEED_COUNTERS = gz_feed_pkg::NUM_FEED_COUNTERS,
    localparam int NUM_INTERRUPTS = gz_feed_pkg::NUM_INTERRUPTS,
    localparam int COUNTER_W = gz_feed_pkg::COUNTER_W
) (
    input logic clk,
    input logic rst_n,

    // Control port
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [gz_feed_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [gz_feed_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [gz_feed_pkg::AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [gz_feed_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [gz_feed_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    // Registers
    input gz_feed_pkg::config_t settings,
    input logic write_valid,
    input logic write_refused,
    input logic [NUM_INTERRUPTS-1:0] interrupt_status,
    input logic [NUM_INTERRUPTS-1:0] interrupt_mask,
    input logic [NUM_INTERRUPTS-1:0] interrupt_set,
    input logic [NUM_INTERRUPTS-1:0] interrupt_clear,
    input logic irq,

    // Counters
    input logic clear,
    input logic [NUM_INPUTS-1:0][NUM_EVENT_COUNTERS-1:0] input_event_q,
    input logic [NUM_INPUTS-1:0][NUM_EVENT_COUNTERS-1:0][COUNTER_W-1:0] input_count,
    input logic [NUM_FEED_COUNTERS-1:0] feed_event_q,
    input logic [gz_feed_pkg::GAP_COUNT_W-1:0] lost_step,
    input logic [NUM_FEED_COUNTERS-1:0][COUNTER_W-1:0] feed_count,
    input logic [OCCUPANCY_W-1:0] occupancy_q,
    input logic [OCCUPANCY_W-1:0] window_peak
);

  import gz_feed_pkg::*;

  localparam int FEED_LOST_INDEX = int'(FEED_LOST);

  logic [1:0] writes_open;
  logic [1:0] reads_open;

  // Count the transfers in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + 2'(s_axil_awready) - 2'(s_axil_bvalid && s_axil_bready);
      reads_open  <= reads_open + 2'(s_axil_arready) - 2'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("control port or irq active during reset");

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  // Master side
  a_aw_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_axil_awvalid && !s_axil_awready
                   |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("write address dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_axil_wvalid && !s_axil_wready
                   |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("write data dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_axil_arvalid && !s_axil_arready
                   |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("read address dropped or changed before arready");

  // Write channel
  a_write_together :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready)
  else $error("address and data of a write accepted apart");

  a_write_needs_both :
  assert property (@(posedge clk) s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("write accepted without address and data");

  a_one_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) writes_open <= 2'd1)
  else $error("more than one write in progress");

  a_write_response :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_awready |-> ##2 s_axil_bvalid)
  else $error("write response did not follow two cycles after the write");

  a_response_source :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $rose(s_axil_bvalid) |-> writes_open == 2'd1)
  else $error("write response without a write");

  a_response_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_axil_bvalid && !s_axil_bready
                   |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  // Read channel
  a_one_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) reads_open <= 2'd1)
  else $error("more than one read in progress");

  a_write_before_read :
  assert property (@(posedge clk) !(s_axil_awready && s_axil_arready))
  else $error("read accepted in the cycle of a write");

  a_read_response :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_arready |-> ##2 s_axil_rvalid)
  else $error("read data did not follow two cycles after the read");

  a_read_source :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $rose(s_axil_rvalid) |-> reads_open == 2'd1)
  else $error("read data without a read");

  a_read_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_axil_rvalid && !s_axil_rready
                   |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read data dropped or changed before rready");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s_axil_rvalid && s_axil_rresp != AXI_RESP_OKAY
                   |-> s_axil_rdata == '0)
  else $error("read with SLVERR returned data");

  // Refused writes
  a_locked_while_enabled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) && $past(
      settings.enable
  ) |-> $stable(
      settings.start_sequence
  ) && $stable(
      settings.session
  ) && $stable(
      settings.session_check
  ) && $stable(
      settings.filter
  ) && $stable(
      settings.request_template
  ))
  else $error("a register locked while enabled changed");

  a_refused_answer :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) write_valid && write_refused
                   |=> s_axil_bvalid && s_axil_bresp == AXI_RESP_SLVERR
                   && interrupt_status[INTERRUPT_REFUSED_WRITE])
  else $error("refused write without SLVERR or REFUSED_WRITE");

  a_max_request_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) settings.max_request != '0
                   && settings.max_request <= REQUEST_COUNT_W'(WINDOW))
  else $error("MAX_REQUEST outside 1 to WINDOW");

  // Interrupts
  a_irq :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      irq == ((interrupt_status & interrupt_mask) != '0))
  else $error("irq differs from the masked status");

  a_interrupt_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) |-> interrupt_status == (($past(
      interrupt_status
  ) & ~$past(
      interrupt_clear
  )) | $past(
      interrupt_set
  )))
  else $error("interrupt status stepped wrongly");

  // Counters
  for (genvar source = 0; source < NUM_INPUTS; source++) begin : g_input
    for (genvar index = 0; index < NUM_EVENT_COUNTERS; index++) begin : g_counter
      a_input_step :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
          rst_n
      ) |-> input_count[source][index] == ($past(
          clear
      ) ? '0 : $past(
          input_count[source][index]
      ) + COUNTER_W'($past(
          input_event_q[source][index]
      ))))
      else $error("input %0d counter %0d stepped wrongly", source, index);
    end
  end

  for (genvar index = 0; index < NUM_FEED_COUNTERS; index++) begin : g_feed
    if (index == FEED_LOST_INDEX) begin : g_lost
      a_lost_step :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
          rst_n
      ) |-> feed_count[index] == ($past(
          clear
      ) ? '0 : $past(
          feed_count[index]
      ) + COUNTER_W'($past(
          lost_step
      ))))
      else $error("LOST stepped wrongly");
    end else begin : g_events
      a_feed_step :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
          rst_n
      ) |-> feed_count[index] == ($past(
          clear
      ) ? '0 : $past(
          feed_count[index]
      ) + COUNTER_W'($past(
          feed_event_q[index]
      ))))
      else $error("feed counter %0d stepped wrongly", index);
    end
  end

  a_peak_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) |-> window_peak == ($past(
      clear
  ) ? '0 : (($past(
      occupancy_q
  ) > $past(
      window_peak
  )) ? $past(
      occupancy_q
  ) : $past(
      window_peak
  ))))
  else $error("WINDOW_PEAK stepped wrongly");

endmodule

bind gz_feed_csr gz_feed_csr_chk #(
    .WINDOW(WINDOW)
) u_feed_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .settings(settings),
    .write_valid(write_valid),
    .write_refused(write_refused),
    .interrupt_status(interrupt_status),
    .interrupt_mask(interrupt_mask),
    .interrupt_set(interrupt_set),
    .interrupt_clear(interrupt_clear),
    .irq(irq),
    .clear(counter_clear),
    .input_event_q(u_counters.input_event_q),
    .input_count(u_counters.input_count),
    .feed_event_q(u_counters.feed_event_q),
    .lost_step(u_counters.lost_step),
    .feed_count(u_counters.feed_count),
    .occupancy_q(u_counters.occupancy_q),
    .window_peak(window_peak)
);
