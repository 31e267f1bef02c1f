// Publisher proof harness

module gz_publisher_formal #(
    parameter int BUILD_SEL = 0,
    parameter int NUM_SYMBOLS = 4,
    parameter int EGRESS_DEPTH = 8,
    localparam gz_pkg::build_e BUILD = (BUILD_SEL == 0) ? gz_pkg::BUILD_NBBO : gz_pkg::BUILD_MONTAGE,
    localparam int RESULT_W = (BUILD_SEL == 0) ? gz_pkg::NBBO_RESULT_W : gz_pkg::MONTAGE_RESULT_W,
    localparam int EGRESS_W = (BUILD_SEL == 0) ? gz_pkg::NBBO_BEAT_W : gz_pkg::MONTAGE_BEAT_W,
    localparam int ADDR_W = $clog2(NUM_SYMBOLS)
) (
    input logic clk,
    input logic rst_n,
    input logic lookup_request,
    input logic [ADDR_W-1:0] lookup_address,
    input gz_pkg::op_kind_e lookup_kind,
    input logic op_gap,
    input gz_pkg::venue_t op_venue,
    input gz_pkg::stamp_t op_stamp,
    input gz_pkg::epoch_t op_epoch,
    input logic [RESULT_W-1:0] result,
    input logic egress_tready
);

  import gz_pkg::LOOKUP_LEAD;

  localparam int CREDIT_W = 8;

  gz_result_if #(.RESULT_W(RESULT_W)) result_bus ();
  gz_credit_if credit_bus ();

  logic egress_tvalid;
  logic [EGRESS_W-1:0] egress_tdata;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Issue stage model holding EGRESS_DEPTH + 1 credits
  // Init ops are issued without credit, as in the issue stage.
  logic [CREDIT_W-1:0] outstanding;
  logic lookup_charged;
  logic lookup_taken;

  assign lookup_charged = lookup_kind != gz_pkg::OP_INIT;
  assign lookup_taken = lookup_request && (!lookup_charged
      || (outstanding - CREDIT_W'(credit_bus.returned) < CREDIT_W'(EGRESS_DEPTH + 1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(lookup_taken && lookup_charged)
          - CREDIT_W'(credit_bus.returned);
    end
  end

  // Present each op LOOKUP_LEAD cycles after its lookup
  logic [LOOKUP_LEAD-1:0] valid_pipe;
  logic [LOOKUP_LEAD-1:0][ADDR_W-1:0] address_pipe;
  gz_pkg::op_kind_e [LOOKUP_LEAD-1:0] kind_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LOOKUP_LEAD-2:0], lookup_taken};
    end
    address_pipe[0] <= lookup_address;
    kind_pipe[0] <= lookup_kind;
    for (int stage = 1; stage < LOOKUP_LEAD; stage++) begin
      address_pipe[stage] <= address_pipe[stage-1];
      kind_pipe[stage] <= kind_pipe[stage-1];
    end
  end

  always_comb begin
    result_bus.lookup_valid = lookup_taken;
    result_bus.lookup_symbol = gz_pkg::symbol_t'(lookup_address);
    result_bus.valid = valid_pipe[LOOKUP_LEAD-1];
    result_bus.op = '0;
    result_bus.op.kind = kind_pipe[LOOKUP_LEAD-1];
    result_bus.op.gap = op_gap;
    result_bus.op.venue = op_venue;
    result_bus.op.stamp = op_stamp;
    result_bus.op.settings.epoch = op_epoch;
    result_bus.op.symbol = gz_pkg::symbol_t'(address_pipe[LOOKUP_LEAD-1]);
    result_bus.result = result;
  end

  assign credit_bus.issue = lookup_taken;

  gz_publisher #(
      .BUILD(BUILD),
      .NUM_SYMBOLS(NUM_SYMBOLS),
      .EGRESS_DEPTH(EGRESS_DEPTH),
      .RESULT_W(RESULT_W),
      .EGRESS_W(EGRESS_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .result_in(result_bus.sink),
      .credit(credit_bus.publisher),
      .egress_tvalid(egress_tvalid),
      .egress_tready(egress_tready),
      .egress_tdata(egress_tdata)
  );

  // The model never holds more ops than credits
  always_comb begin
    if (rst_n) assert (outstanding <= CREDIT_W'(EGRESS_DEPTH + 1));
  end

  // Link the credit model and the lookup pipe to the publisher
  localparam int CHECK_COUNT_W = 16;

  logic [CHECK_COUNT_W-1:0] charged_in_pipe;

  always_comb begin
    charged_in_pipe = '0;
    for (int stage = 0; stage < LOOKUP_LEAD; stage++) begin
      charged_in_pipe += CHECK_COUNT_W'(valid_pipe[stage] && (kind_pipe[stage] != gz_pkg::OP_INIT));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (outstanding == CREDIT_W'(dut.u_gz_publisher_chk.owed + charged_in_pipe));
      assert (dut.lookup_address_pipe[0] == address_pipe[0]);
      assert (dut.u_gz_publisher_chk.lookup_valid_pipe == valid_pipe);
      assert (dut.u_gz_publisher_chk.lookup_address_pipe == address_pipe);
    end
  end

  // Link the last-value RAM and the window to the shadow
  // The RAM words hold the shadow except where the youngest window entry is
  // still to be written, and each read in flight holds its word unless a
  // write met it, in which case the window forwards.
  localparam int WINDOW_DEPTH = LOOKUP_LEAD + 1;

  logic [RESULT_W-1:0] last_word[NUM_SYMBOLS];
  logic [WINDOW_DEPTH-1:0] window_latest;
  logic first_overwritten;
  logic second_overwritten;

  always_comb begin
    for (int symbol = 0; symbol < NUM_SYMBOLS; symbol++) begin
      last_word[symbol] = dut.u_last_value.g_flops.memory[symbol];
    end
    for (int age = 0; age < WINDOW_DEPTH; age++) begin
      window_latest[age] = dut.window_wrote[age];
      for (int younger = 0; younger < age; younger++) begin
        if (dut.window_wrote[younger]
            && (dut.window_address[younger] == dut.window_address[age])) begin
          window_latest[age] = 1'b0;
        end
      end
    end
    first_overwritten = dut.window_wrote[1] && (dut.window_address[1] == address_pipe[0]);
    second_overwritten = (dut.window_wrote[1] && (dut.window_address[1] == address_pipe[1]))
        || (dut.window_wrote[2] && (dut.window_address[2] == address_pipe[1]));
  end

  always_comb begin
    if (rst_n) begin
      for (int symbol = 0; symbol < NUM_SYMBOLS; symbol++) begin
        if (dut.u_gz_publisher_chk.known[symbol]
            && !(dut.window_wrote[0] && (dut.window_address[0] == ADDR_W'(symbol)))) begin
          assert (last_word[symbol] == dut.u_gz_publisher_chk.shadow[symbol]);
        end
      end
      for (int age = 0; age < WINDOW_DEPTH; age++) begin
        if (window_latest[age]) begin
          assert (dut.u_gz_publisher_chk.shadow[dut.window_address[age]] == dut.window_value[age]);
        end
      end
      assert (dut.u_gz_publisher_chk.collision_pipe[0] == (valid_pipe[0] && first_overwritten));
      assert (dut.u_gz_publisher_chk.collision_pipe[1] == (valid_pipe[1] && dut.window_wrote[2]
          && (dut.window_address[2] == address_pipe[1])));
      if (valid_pipe[0] && !first_overwritten) begin
        assert (dut.u_last_value.first_stage == last_word[address_pipe[0]]);
      end
      if (valid_pipe[1] && !second_overwritten) begin
        assert (dut.u_last_value.read_data == last_word[address_pipe[1]]);
      end
    end
  end

endmodule
