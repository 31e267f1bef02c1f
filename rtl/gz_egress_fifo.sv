// Egress FIFO

module gz_egress_fifo #(
    parameter int WIDTH = gz_pkg::NBBO_BEAT_W,
    parameter int DEPTH = gz_pkg::EGRESS_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Beat input, never refused
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,

    // AXI4-Stream output
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int READ_LATENCY = 2;

  // Give the head buffer a spare slot
  // Full rate through the RAM needs READ_LATENCY + 1 slots. The spare one lets
  // a bypass ignore this cycle's pop, which keeps TREADY off the data
  // registers and still avoids a bubble when the stream moves from the bypass
  // to the RAM.
  localparam int HEAD_DEPTH = READ_LATENCY + 2;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SLOT_W = $clog2(HEAD_DEPTH);
  localparam int PLACE_W = $clog2(HEAD_DEPTH + READ_LATENCY + 1);
  localparam int HEAD_COUNT_W = PLACE_W;

  typedef logic [ADDR_W-1:0] address_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // RAM state
  address_t write_pointer;
  address_t read_pointer;
  logic [COUNT_W-1:0] ram_count;
  logic ram_write;
  logic read_issue;
  logic [READ_LATENCY-1:0] read_pending;
  logic [PLACE_W-1:0] pending_count;
  logic [WIDTH-1:0] read_data;
  logic landing;

  // Head buffer, a ring that the port reads at read_slot
  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head_data;
  logic [HEAD_COUNT_W-1:0] head_count;
  slot_t read_slot;
  slot_t write_slot;
  logic pop;
  logic bypass;
  logic append;
  logic [WIDTH-1:0] append_data;

  assign pop = out_valid && out_ready;
  assign landing = read_pending[READ_LATENCY-1];

  always_comb begin
    pending_count = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      pending_count = pending_count + PLACE_W'(read_pending[stage]);
    end
  end

  // Route the input
  // A beat may skip the RAM only when nothing is stored or in flight there,
  // because it would otherwise pass an older beat. The free place is judged
  // before this cycle's pop, to keep TREADY away from the data registers.
  assign bypass = in_valid
      && (ram_count == '0)
      && (pending_count == '0)
      && (head_count < HEAD_COUNT_W'(HEAD_DEPTH));
  assign ram_write = in_valid && !bypass;

  // Prefetch for both pop outcomes
  // TREADY arrives late in the cycle, so the read decision and the next RAM
  // count are formed for a pop and for no pop, and the pop only selects.
  logic [1:0] read_issue_option;
  logic [1:0][COUNT_W-1:0] ram_count_option;

  for (genvar popped = 0; popped < 2; popped++) begin : g_option
    localparam bit POPPED = popped == 1;
    logic [PLACE_W-1:0] places_taken;

    assign places_taken = head_count - PLACE_W'(POPPED) + pending_count;
    assign read_issue_option[popped] = (ram_count != '0) && (places_taken < PLACE_W'(HEAD_DEPTH));
    assign ram_count_option[popped] = ram_count
        + COUNT_W'(ram_write)
        - COUNT_W'(read_issue_option[popped]);
  end

  assign read_issue = read_issue_option[pop];

  // Store the backlog
  gz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .clk(clk),
      .write_enable(ram_write),
      .write_address(write_pointer),
      .write_data(in_data),
      .read_enable(read_issue),
      .read_address(read_pointer),
      .read_data(read_data)
  );

  // Advance RAM pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      ram_count <= '0;
      read_pending <= '0;
    end else begin
      if (ram_write) begin
        write_pointer <= (write_pointer == address_t'(DEPTH - 1)) ? '0 : write_pointer + 1'b1;
      end
      if (read_issue) begin
        read_pointer <= (read_pointer == address_t'(DEPTH - 1)) ? '0 : read_pointer + 1'b1;
      end
      ram_count <= ram_count_option[pop];
      read_pending <= {read_pending[READ_LATENCY-2:0], read_issue};
    end
  end

  // Append a landed or bypassed beat
  // A landing and a bypass never meet, because a bypass needs an idle read pipe.
  assign append = landing || bypass;
  assign append_data = landing ? read_data : in_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count <= '0;
      read_slot  <= '0;
      write_slot <= '0;
    end else begin
      head_count <= head_count + HEAD_COUNT_W'(append) - HEAD_COUNT_W'(pop);
      if (append) begin
        write_slot <= (write_slot == slot_t'(HEAD_DEPTH - 1)) ? '0 : write_slot + 1'b1;
      end
      if (pop) begin
        read_slot <= (read_slot == slot_t'(HEAD_DEPTH - 1)) ? '0 : read_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
      if (append && (write_slot == slot_t'(slot))) begin
        head_data[slot] <= append_data;
      end
    end
  end

  // Drive the port, low in reset
  assign out_valid = rst_n && (head_count != '0);
  assign out_data  = head_data[read_slot];

endmodule
