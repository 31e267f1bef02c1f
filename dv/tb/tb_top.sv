// Top-level testbench

module tb_top;
  import gz_tb_pkg::*;

  localparam gz_pkg::build_e BUILD = MONTAGE ? gz_pkg::BUILD_MONTAGE : gz_pkg::BUILD_NBBO;

  logic clk = 1'b0;
  logic [BEAT_W-1:0] egress_tdata;

  always #1ns clk = ~clk;

  gz_tb_if bus (.clk(clk));

  // Instantiate the design, or a netlist, which has no parameters
`ifdef GZ_NETLIST
  gz_nbbo_top u_dut (
`else
  gz_nbbo_top #(
      .BUILD(BUILD),
      .NUM_SYMBOLS(NUM_SYMBOLS)
  ) u_dut (
`endif
      .clk(clk),
      .rst_n(bus.rst_n),
      .time_ns(bus.time_ns),
      .venue_tvalid(bus.venue_tvalid),
      .venue_tready(bus.venue_tready),
      .venue_tdata(bus.venue_tdata),
      .egress_tvalid(bus.egress_tvalid),
      .egress_tready(bus.egress_tready),
      .egress_tdata(egress_tdata),
      .s_axil_awaddr(bus.awaddr),
      .s_axil_awvalid(bus.awvalid),
      .s_axil_awready(bus.awready),
      .s_axil_wdata(bus.wdata),
      .s_axil_wstrb(bus.wstrb),
      .s_axil_wvalid(bus.wvalid),
      .s_axil_wready(bus.wready),
      .s_axil_bresp(bus.bresp),
      .s_axil_bvalid(bus.bvalid),
      .s_axil_bready(bus.bready),
      .s_axil_araddr(bus.araddr),
      .s_axil_arvalid(bus.arvalid),
      .s_axil_arready(bus.arready),
      .s_axil_rdata(bus.rdata),
      .s_axil_rresp(bus.rresp),
      .s_axil_rvalid(bus.rvalid),
      .s_axil_rready(bus.rready)
  );

  assign bus.egress_tdata = MAX_BEAT_W'(egress_tdata);

  initial begin
    gz_env env;
    gz_directed_tests tests;
    string build_name;
    string stim_path;
    string expect_path;
    string observed_path;
    string test_name;
    string directed_name;
    int unsigned seed;
    int value;

    // Quiet inputs until the first falling edge
    bus.rst_n = 1'b0;
    bus.time_ns = '0;
    bus.venue_tvalid = '0;
    bus.venue_tdata = '0;
    bus.egress_tready = 1'b0;
    bus.awaddr = '0;
    bus.awvalid = 1'b0;
    bus.wdata = '0;
    bus.wstrb = '0;
    bus.wvalid = 1'b0;
    bus.bready = 1'b0;
    bus.araddr = '0;
    bus.arvalid = 1'b0;
    bus.rready = 1'b0;

    env = new(bus);

    // Options
    if ($value$plusargs("BUILD=%s", build_name) && build_name != BUILD_NAME)
      tb_error($sformatf("+BUILD=%s given to the %s build", build_name, BUILD_NAME));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    env.test_name = test_name;
    if (!$value$plusargs("DIRECTED=%s", directed_name)) directed_name = test_name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("WATCHDOG_CYCLES=%d", value)) env.watchdog_cycles = value;
    if ($value$plusargs("LATENCY_LIMIT=%d", value)) env.latency_limit = value;
    env.stim_mode = $value$plusargs("STIM=%s", stim_path);
    if (!$value$plusargs("OBSERVED=%s", observed_path)) begin
      observed_path = "observed.txt";
      if (env.stim_mode) begin
        for (int index = stim_path.len() - 1; index >= 0; index--) begin
          if (stim_path.getc(index) == "/") begin
            observed_path = {stim_path.substr(0, index), "observed.txt"};
            break;
          end
        end
      end
    end
    env.trace.open(observed_path);

    // Stimulus files
    if (env.stim_mode) begin
      env.keep_records = 1'b0;
      if (!$value$plusargs("EXPECT=%s", expect_path)) tb_error("+STIM given without +EXPECT");
      else if (env.stim.load_stim(stim_path, env.venue, env.axil) && env.stim.load_expect(expect_path)) begin
        env.comparator.exact = env.stim.exact;
        env.comparator.expected = env.stim.expected_beats;
        env.time_now = env.stim.time_start;
        env.segment_base = env.stim.time_start;
        env.time_step = env.stim.time_step;
        tb_info($sformatf("%0d beats, %0d control accesses, %0d segments, %0d expected beats, %0d register checks (%s mode), %0d CHECK or BASELINE lines left to the checker script",
                          env.stim.beat_count, env.stim.access_count, env.stim.segments,
                          env.stim.expected_beats.size(), env.stim.reg_checks.size(),
                          env.stim.exact ? "exact" : "rules", env.stim.rule_lines));
      end
      if (error_count > 0) env.finish_test();
    end
    bus.time_ns = env.time_now;

    fork
      env.run();
    join_none
    if (env.stim_mode) begin
      env.run_stim();
    end else begin
      tests = new(env, seed);
      tests.run(directed_name);
    end
  end
endmodule
