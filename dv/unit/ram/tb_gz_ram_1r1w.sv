// RAM wrapper testbench

module tb_gz_ram_1r1w;

  localparam int CASES = 8;

  logic clk = 1'b0;
  logic [CASES-1:0] done;
  int errors[CASES];

  always #1ns clk = ~clk;

  // Quote table slice
  ram_case #(
      .WIDTH(176),
      .DEPTH(8192),
      .READ_LATENCY(2),
      .SEED(11)
  ) u_table (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  // Pool data
  ram_case #(
      .WIDTH(191),
      .DEPTH(512),
      .READ_LATENCY(1),
      .SEED(12)
  ) u_pool (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  // Egress FIFO, montage width
  ram_case #(
      .WIDTH(1024),
      .DEPTH(64),
      .READ_LATENCY(2),
      .SEED(13)
  ) u_egress (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // Uneven depth and width across two banks
  ram_case #(
      .WIDTH(70),
      .DEPTH(200),
      .READ_LATENCY(3),
      .SEED(14)
  ) u_uneven (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  // Small arrays stay in flops
  ram_case #(
      .WIDTH(64),
      .DEPTH(16),
      .READ_LATENCY(1),
      .SEED(15)
  ) u_flops (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  ram_case #(
      .WIDTH(64),
      .DEPTH(64),
      .READ_LATENCY(2),
      .SEED(16)
  ) u_flop_limit (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );

  // Shallow arrays stay in flops at any width
  ram_case #(
      .WIDTH(1024),
      .DEPTH(8),
      .READ_LATENCY(2),
      .SEED(17)
  ) u_shallow (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  // Write copies over groups of banks
  ram_case #(
      .WIDTH(130),
      .DEPTH(1024),
      .READ_LATENCY(2),
      .WRITE_COPIES(4),
      .SEED(18)
  ) u_copies (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  // Wait for every case and report
  initial begin
    int failed;
    wait (&done);
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      if (errors[index] != 0) failed++;
    end
    $display("%0d passed, %0d failed", CASES - failed, failed);
    if (failed != 0) $error("RAM wrapper mismatches");
    $finish;
  end

endmodule
