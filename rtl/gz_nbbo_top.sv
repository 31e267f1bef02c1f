// Quote consolidator top level

module gz_nbbo_top #(
    parameter gz_pkg::build_e BUILD = gz_pkg::BUILD_NBBO,
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    localparam int EGRESS_W = (BUILD == gz_pkg::BUILD_NBBO) ? gz_pkg::NBBO_BEAT_W : gz_pkg::MONTAGE_BEAT_W,
    localparam int RESULT_W = (BUILD == gz_pkg::BUILD_NBBO) ? gz_pkg::NBBO_RESULT_W : gz_pkg::MONTAGE_RESULT_W
) (
    input logic clk,
    input logic rst_n,

    // Time
    input logic [gz_pkg::TIME_W-1:0] time_ns,

    // Venue ports
    input logic [gz_pkg::NUM_VENUES-1:0] venue_tvalid,
    output logic [gz_pkg::NUM_VENUES-1:0] venue_tready,
    input logic [gz_pkg::NUM_VENUES-1:0][gz_pkg::RECORD_W-1:0] venue_tdata,

    // Egress port
    output logic egress_tvalid,
    input logic egress_tready,
    output logic [EGRESS_W-1:0] egress_tdata,

    // Control port
    input logic [gz_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [gz_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [gz_pkg::AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [gz_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [gz_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready
);

  // Unit interconnect
  gz_config_if config_bus ();
  gz_state_if state_bus ();
  gz_event_if event_bus ();
  gz_queue_if queue_bus ();
  gz_walk_if walk_bus ();
  gz_credit_if credit_bus ();
  gz_op_if issue_bus ();
  gz_row_if row_bus ();
  gz_result_if #(.RESULT_W(RESULT_W)) result_bus ();

  // Control and status
  gz_csr #(
      .BUILD(BUILD),
      .NUM_SYMBOLS(NUM_SYMBOLS)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .config_bus(config_bus.csr),
      .state(state_bus.user),
      .events(event_bus.user),
      .credit(credit_bus.monitor)
  );

  // Venue ingress
  gz_ingress #(
      .NUM_SYMBOLS(NUM_SYMBOLS)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .venue_tvalid(venue_tvalid),
      .venue_tready(venue_tready),
      .venue_tdata(venue_tdata),
      .config_bus(config_bus.user),
      .state(state_bus.user),
      .queue(queue_bus.ingress),
      .events(event_bus.ingress)
  );

  // Venue state, init and sweep
  gz_venue_state #(
      .NUM_SYMBOLS(NUM_SYMBOLS)
  ) u_venue_state (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .config_bus(config_bus.user),
      .events(event_bus.user),
      .walk(walk_bus.walker),
      .state(state_bus.source)
  );

  // Fair sequencer and issue stage
  gz_sequencer u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .config_bus(config_bus.user),
      .queue(queue_bus.sequencer),
      .walk(walk_bus.issue),
      .credit(credit_bus.sequencer),
      .op_out(issue_bus.source)
  );

  // Quote table
  gz_quote_table #(
      .NUM_SYMBOLS(NUM_SYMBOLS)
  ) u_quote_table (
      .clk(clk),
      .rst_n(rst_n),
      .op_in(issue_bus.sink),
      .row_out(row_bus.source)
  );

  // Consolidation of the selected build
  if (BUILD == gz_pkg::BUILD_NBBO) begin : g_nbbo
    gz_consolidate_nbbo u_consolidate (
        .clk(clk),
        .rst_n(rst_n),
        .row_in(row_bus.sink),
        .result_out(result_bus.source)
    );
  end else begin : g_montage
    gz_consolidate_montage u_consolidate (
        .clk(clk),
        .rst_n(rst_n),
        .row_in(row_bus.sink),
        .result_out(result_bus.source)
    );
  end

  // Publisher and egress
  gz_publisher #(
      .BUILD(BUILD),
      .NUM_SYMBOLS(NUM_SYMBOLS),
      .RESULT_W(RESULT_W),
      .EGRESS_W(EGRESS_W)
  ) u_publisher (
      .clk(clk),
      .rst_n(rst_n),
      .result_in(result_bus.sink),
      .credit(credit_bus.publisher),
      .egress_tvalid(egress_tvalid),
      .egress_tready(egress_tready),
      .egress_tdata(egress_tdata)
  );

endmodule
