// Netlist reset from unknown state

module tb_gl_reset;
`ifdef BUILD_MONTAGE
  localparam int BEAT_W = 1024;
`else
  localparam int BEAT_W = 256;
`endif
  localparam int NUM_VENUES = 16;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 1000;

  logic clk = 1'b0;
  logic rst_n;
  logic [63:0] time_ns;
  logic [NUM_VENUES-1:0] venue_tvalid;
  logic [NUM_VENUES-1:0] venue_tready;
  logic [NUM_VENUES*256-1:0] venue_tdata;
  logic egress_tvalid;
  logic egress_tready;
  logic [BEAT_W-1:0] egress_tdata;
  logic [11:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  always #1ns clk = ~clk;

  gz_nbbo_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .venue_tvalid(venue_tvalid),
      .venue_tready(venue_tready),
      .venue_tdata(venue_tdata),
      .egress_tvalid(egress_tvalid),
      .egress_tready(egress_tready),
      .egress_tdata(egress_tdata),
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
      .s_axil_rready(s_axil_rready)
  );

  // Control outputs
  typedef struct packed {
    logic [NUM_VENUES-1:0] venue_tready;
    logic egress_tvalid;
    logic awready;
    logic wready;
    logic bvalid;
    logic arready;
    logic rvalid;
  } controls_t;

  controls_t controls;

  assign controls = '{
          venue_tready: venue_tready,
          egress_tvalid: egress_tvalid,
          awready: s_axil_awready,
          wready: s_axil_wready,
          bvalid: s_axil_bvalid,
          arready: s_axil_arready,
          rvalid: s_axil_rvalid
      };

  function automatic string unknown_names(controls_t value);
    string names = "";
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      if ($isunknown(value.venue_tready[venue])) names = {names, $sformatf(" venue_tready[%0d]", venue)};
    end
    if ($isunknown(value.egress_tvalid)) names = {names, " egress_tvalid"};
    if ($isunknown(value.awready)) names = {names, " s_axil_awready"};
    if ($isunknown(value.wready)) names = {names, " s_axil_wready"};
    if ($isunknown(value.bvalid)) names = {names, " s_axil_bvalid"};
    if ($isunknown(value.arready)) names = {names, " s_axil_arready"};
    if ($isunknown(value.rvalid)) names = {names, " s_axil_rvalid"};
    return names;
  endfunction

  // Advance the time input
  always @(negedge clk) time_ns <= time_ns + 64'd2;

  initial begin
    int failures;
    int ready_cycle;
    int unknown_count;

    // Drive every input, with reset asserted
    rst_n = 1'b0;
    time_ns = 64'd1000;
    venue_tvalid = '0;
    venue_tdata = '0;
    egress_tready = 1'b1;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;

    failures = 0;
    ready_cycle = -1;

    // Check that the run starts from X
    // A two-state run would pass the checks below without showing anything, so
    // the data outputs, which come from registers and macros, must start unknown.
    #1ps;
    unknown_count = 0;
    for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
      if ($isunknown(egress_tdata[bit_index])) unknown_count++;
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if ($isunknown(s_axil_rdata[bit_index])) unknown_count++;
    end
    $display("gl-reset: %0d of %0d data output bits unknown before the first clock edge", unknown_count, BEAT_W + 32);
    if (unknown_count == 0) begin
      failures++;
      $error("gl-reset: no output starts unknown, so the run is not four-state");
    end

    // Hold the reset
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("gl-reset: reset held for %0d cycles, releasing", RESET_CYCLES);
    rst_n = 1'b1;

    // Check the outputs at release and after
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      if ($isunknown(controls)) begin
        failures++;
        if (failures <= 10) $error("gl-reset: cycle %0d after release, unknown:%s", cycle, unknown_names(controls));
      end else if (ready_cycle < 0 && &venue_tready) begin
        ready_cycle = cycle;
        $display("gl-reset: every venue_tready high %0d cycles after release", cycle);
      end
      @(negedge clk);
    end

    if (ready_cycle < 0) begin
      failures++;
      $error("gl-reset: venue_tready never went high in %0d cycles", CHECK_CYCLES);
    end
    if (failures == 0) begin
      $display("gl-reset: %0d cycles after release checked, every control output known", CHECK_CYCLES);
      $display("PASS gl_reset");
    end else begin
      $display("FAIL gl_reset: %0d cycles with an unknown control output", failures);
    end
    $finish;
  end
endmodule
