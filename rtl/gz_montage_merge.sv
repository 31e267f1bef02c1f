// Run marking and segmented merge of equal prices

module gz_montage_merge #(
    parameter  int NUM_INPUTS = 16,
    localparam int LOG_INPUTS = $clog2(NUM_INPUTS),
    localparam int NUM_STAGES = 1 + LOG_INPUTS
) (
    input logic clk,

    // Sorted candidates, best first
    input logic [NUM_INPUTS-1:0] eligible_in,
    input gz_pkg::price_t [NUM_INPUTS-1:0] price_in,
    input gz_pkg::size_t [NUM_INPUTS-1:0] size_in,
    input gz_pkg::venue_t [NUM_INPUTS-1:0] venue_in,

    // Run heads with their run totals
    output logic [NUM_INPUTS-1:0] head_out,
    output logic [NUM_INPUTS-1:0] eligible_out,
    output gz_pkg::price_t [NUM_INPUTS-1:0] price_out,
    output logic [NUM_INPUTS-1:0][gz_pkg::LEVEL_SIZE_W-1:0] size_out,
    output gz_pkg::venue_mask_t [NUM_INPUTS-1:0] venues_out
);

  import gz_pkg::LEVEL_SIZE_W;
  import gz_pkg::price_t;
  import gz_pkg::venue_mask_t;

  logic [NUM_INPUTS-1:0] boundary;

  logic [NUM_INPUTS-1:0] head_stage[NUM_STAGES];
  logic [NUM_INPUTS-1:0] eligible_stage[NUM_STAGES];
  price_t [NUM_INPUTS-1:0] price_stage[NUM_STAGES];
  logic [NUM_INPUTS-1:0] last_stage[NUM_STAGES];
  logic [NUM_INPUTS-1:0][LEVEL_SIZE_W-1:0] size_stage[NUM_STAGES];
  venue_mask_t [NUM_INPUTS-1:0] venues_stage[NUM_STAGES];

  // Mark run boundaries
  // The eligible bit takes part in the compare, so an ineligible candidate
  // that shares a price with an eligible one starts a run of its own.
  always_comb begin
    for (int lane = 0; lane < NUM_INPUTS - 1; lane++) begin
      boundary[lane] = {eligible_in[lane], price_in[lane]} !=
                       {eligible_in[lane+1], price_in[lane+1]};
    end
    boundary[NUM_INPUTS-1] = 1'b1;
  end

  always_ff @(posedge clk) begin
    head_stage[0] <= {boundary[NUM_INPUTS-2:0], 1'b1};
    last_stage[0] <= boundary;
    eligible_stage[0] <= eligible_in;
    price_stage[0] <= price_in;
    for (int lane = 0; lane < NUM_INPUTS; lane++) begin
      size_stage[0][lane]   <= LEVEL_SIZE_W'(size_in[lane]);
      venues_stage[0][lane] <= venue_mask_t'(1) << venue_in[lane];
    end
  end

  // Fold each run towards its head in log steps
  // After a step of distance D, a lane holds the total of its own run over
  // the next 2 * D lanes, and last_stage tells whether that reached the run's end.
  for (genvar step = 0; step < LOG_INPUTS; step++) begin : g_step
    localparam int DISTANCE = 1 << step;

    logic [NUM_INPUTS-1:0] last_next;
    logic [NUM_INPUTS-1:0][LEVEL_SIZE_W-1:0] size_next;
    venue_mask_t [NUM_INPUTS-1:0] venues_next;

    always_comb begin
      last_next   = last_stage[step];
      size_next   = size_stage[step];
      venues_next = venues_stage[step];
      for (int lane = 0; lane + DISTANCE < NUM_INPUTS; lane++) begin
        if (!last_stage[step][lane]) begin
          last_next[lane]   = last_stage[step][lane+DISTANCE];
          size_next[lane]   = size_stage[step][lane] + size_stage[step][lane+DISTANCE];
          venues_next[lane] = venues_stage[step][lane] | venues_stage[step][lane+DISTANCE];
        end
      end
    end

    always_ff @(posedge clk) begin
      head_stage[step+1] <= head_stage[step];
      eligible_stage[step+1] <= eligible_stage[step];
      price_stage[step+1] <= price_stage[step];
      last_stage[step+1] <= last_next;
      size_stage[step+1] <= size_next;
      venues_stage[step+1] <= venues_next;
    end
  end

  assign head_out = head_stage[NUM_STAGES-1];
  assign eligible_out = eligible_stage[NUM_STAGES-1];
  assign price_out = price_stage[NUM_STAGES-1];
  assign size_out = size_stage[NUM_STAGES-1];
  assign venues_out = venues_stage[NUM_STAGES-1];

endmodule
