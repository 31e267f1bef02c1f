// Top-level port checker

module gz_port_chk #(
    parameter int EGRESS_W = 256,
    parameter bit MONTAGE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] time_ns,
    input logic [15:0] venue_tvalid,
    input logic [15:0] venue_tready,
    input logic [15:0][255:0] venue_tdata,
    input logic egress_tvalid,
    input logic egress_tready,
    input logic [EGRESS_W-1:0] egress_tdata,
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready
);

  // Handshake bookkeeping
  logic venue_open;
  logic [63:0] next_sequence;
  logic [1:0] writes_open;
  logic [1:0] write_data_open;
  logic [1:0] reads_open;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;
  wire egress_fire = egress_tvalid && egress_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      venue_open <= 1'b0;
      next_sequence <= '0;
      writes_open <= '0;
      write_data_open <= '0;
      reads_open <= '0;
    end else begin
      if (venue_tready == '1) venue_open <= 1'b1;
      if (egress_fire) next_sequence <= next_sequence + 64'd1;
      writes_open <= writes_open + 2'(aw_fire) - 2'(b_fire);
      write_data_open <= write_data_open + 2'(w_fire) - 2'(b_fire);
      reads_open <= reads_open + 2'(ar_fire) - 2'(r_fire);
    end
  end

  // Venue streams
  for (genvar venue = 0; venue < 16; venue++) begin : g_venue
    venue_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      venue_tvalid[venue] && !venue_tready[venue] |=> venue_tvalid[venue] && $stable(venue_tdata[venue]))
    else $error("venue %0d dropped or changed a beat before its handshake", venue);
  end

  venue_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> venue_tready == '0)
  else $error("venue_tready high in reset");

  // Venue ports open together and stay open until the next reset
  venue_ready_together :
  assert property (@(posedge clk) disable iff (!rst_n) venue_tready == '0 || venue_tready == '1)
  else $error("venue_tready %04h is neither all low nor all high", venue_tready);

  venue_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) venue_open |-> venue_tready == '1)
  else $error("venue_tready fell after initialization");

  // Egress stream
  egress_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_tvalid && !egress_tready |=> egress_tvalid && $stable(egress_tdata))
  else $error("egress dropped or changed a beat before its handshake");

  egress_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !egress_tvalid)
  else $error("egress_tvalid high in reset");

  egress_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) egress_tvalid |-> egress_tdata[63:0] == next_sequence)
  else $error("egress sequence %0d, expected %0d", egress_tdata[63:0], next_sequence);

  // Control port, master side
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("AWVALID dropped or AWADDR changed before the handshake");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb))
  else $error("WVALID dropped or write data changed before the handshake");

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("ARVALID dropped or ARADDR changed before the handshake");

  // Control port, slave side
  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("BVALID dropped or BRESP changed before the handshake");

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else $error("RVALID dropped or read data changed before the handshake");

  b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open != 0 && write_data_open != 0)
  else $error("BVALID with no write accepted");

  r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open != 0)
  else $error("RVALID with no read accepted");

  one_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 1 && write_data_open <= 1)
  else $error("more than one write in progress");

  one_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 1)
  else $error("more than one read in progress");

  bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp inside {2'd0, 2'd2})
  else $error("write response other than OKAY or SLVERR");

  rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp inside {2'd0, 2'd2})
  else $error("read response other than OKAY or SLVERR");

  axil_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("control port ready or response valid in reset");

  // Time input
  // Checked between cycles out of reset, because the checker's own history is not reset
  time_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> time_ns >= $past(time_ns))
  else $error("time_ns went back from %0d to %0d", $past(time_ns), time_ns);

  // Beat fields
  if (MONTAGE) begin : g_montage
    wire [7:0] flags = egress_tdata[107:100];
    wire [75:0] bid_top = egress_tdata[267:192];
    wire [75:0] ask_top = egress_tdata[647:572];
    wire both_valid = flags[0] && flags[1];

    montage_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> egress_tdata[127:108] == '0 && egress_tdata[EGRESS_W-1:952] == '0 && !flags[7])
    else $error("reserved beat bits set");

    montage_valid_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> flags[0] == (bid_top[75:60] != 0) && flags[1] == (ask_top[75:60] != 0))
    else $error("valid flags disagree with level 0");

    montage_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> flags[2] == (both_valid && bid_top[31:0] == ask_top[31:0])
                        && flags[3] == (both_valid && bid_top[31:0] > ask_top[31:0]))
    else $error("locked or crossed flag disagrees with level 0");

    montage_op_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> (flags[4] != flags[5]) && (!flags[5] || (egress_tdata[99:96] == 0 && egress_tdata[191:128] == 0)))
    else $error("beat is not exactly one of live and sweep, or a sweep beat has a cause or stamp");
  end else begin : g_nbbo
    wire [7:0] flags = egress_tdata[115:108];
    wire [31:0] bid_price = egress_tdata[159:128];
    wire [31:0] ask_price = egress_tdata[191:160];
    wire both_valid = flags[0] && flags[1];

    nbbo_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) egress_tvalid |-> egress_tdata[127:116] == '0 && !flags[7])
    else $error("reserved beat bits set");

    nbbo_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> flags[2] == (both_valid && bid_price == ask_price)
                        && flags[3] == (both_valid && bid_price > ask_price))
    else $error("locked or crossed flag disagrees with the prices");

    nbbo_empty_side :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> (flags[0] || (bid_price == 0 && egress_tdata[215:192] == 0 && egress_tdata[103:100] == 0))
                        && (flags[1] || (ask_price == 0 && egress_tdata[239:216] == 0 && egress_tdata[107:104] == 0)))
    else $error("an invalid side has a nonzero price, size or venue");

    nbbo_op_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> (flags[4] != flags[5]) && (!flags[5] || (egress_tdata[99:96] == 0 && egress_tdata[255:240] == 0)))
    else $error("beat is not exactly one of live and sweep, or a sweep beat has a cause or stamp");
  end

endmodule

bind gz_nbbo_top gz_port_chk #(
    .EGRESS_W(EGRESS_W),
    .MONTAGE(BUILD == gz_pkg::BUILD_MONTAGE)
) u_port_chk (.*);
