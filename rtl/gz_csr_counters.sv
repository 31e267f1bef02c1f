// Per-venue event counters

module gz_csr_counters #(
    localparam int COUNTER_WORD_W = 3,
    localparam int HIGH_W = gz_pkg::COUNTER_W - gz_pkg::AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Events and clear
    gz_event_if.user events,
    input logic [gz_pkg::NUM_VENUES-1:0] clear,

    // Read port
    input logic [gz_pkg::VENUE_W-1:0] read_venue,
    input logic [COUNTER_WORD_W-1:0] read_word,
    output logic [gz_pkg::AXIL_DATA_W-1:0] read_data,
    output logic [HIGH_W-1:0] read_high
);

  import gz_pkg::NUM_VENUES;
  import gz_pkg::COUNTER_W;
  import gz_pkg::DEPTH_W;
  import gz_pkg::AXIL_DATA_W;

  // Word index within a venue's block
  localparam logic [COUNTER_WORD_W-1:0] WORD_ACCEPTED_LO = gz_pkg::OFFSET_ACCEPTED[4:2];
  localparam logic [COUNTER_WORD_W-1:0] WORD_REJECTED_LO = gz_pkg::OFFSET_REJECTED[4:2];
  localparam logic [COUNTER_WORD_W-1:0] WORD_DROPPED_LO = gz_pkg::OFFSET_DROPPED[4:2];
  localparam logic [COUNTER_WORD_W-1:0] WORD_MAX_DEPTH = gz_pkg::OFFSET_MAX_DEPTH[4:2];

  typedef logic [COUNTER_W-1:0] counter_t;

  counter_t [NUM_VENUES-1:0] accepted_count;
  counter_t [NUM_VENUES-1:0] rejected_count;
  counter_t [NUM_VENUES-1:0] dropped_count;
  logic [NUM_VENUES-1:0][DEPTH_W-1:0] max_depth;

  counter_t selected;

  // Count events
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    gz_csr_counter #(
        .WIDTH(COUNTER_W)
    ) u_accepted (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear[v]),
        .count_event(events.accepted[v]),
        .count(accepted_count[v])
    );

    gz_csr_counter #(
        .WIDTH(COUNTER_W)
    ) u_rejected (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear[v]),
        .count_event(events.rejected[v]),
        .count(rejected_count[v])
    );

    gz_csr_counter #(
        .WIDTH(COUNTER_W)
    ) u_dropped (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear[v]),
        .count_event(events.dropped[v]),
        .count(dropped_count[v])
    );
  end

  // Track the largest depth
  // A clear takes priority, so the depth of the clear cycle is not kept.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_depth <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (clear[v]) begin
          max_depth[v] <= '0;
        end else if (events.depth[v] > max_depth[v]) begin
          max_depth[v] <= events.depth[v];
        end
      end
    end
  end

  // Select the addressed counter
  always_comb begin
    case (read_word)
      WORD_REJECTED_LO: selected = rejected_count[read_venue];
      WORD_DROPPED_LO: selected = dropped_count[read_venue];
      default: selected = accepted_count[read_venue];
    endcase
  end

  // Form the low word, or the depth
  always_comb begin
    read_data = '0;
    case (read_word)
      WORD_ACCEPTED_LO, WORD_REJECTED_LO, WORD_DROPPED_LO: begin
        read_data = selected[AXIL_DATA_W-1:0];
      end
      WORD_MAX_DEPTH: begin
        read_data = AXIL_DATA_W'(max_depth[read_venue]);
      end
      default: begin
        read_data = '0;
      end
    endcase
  end

  assign read_high = selected[COUNTER_W-1:AXIL_DATA_W];

endmodule
