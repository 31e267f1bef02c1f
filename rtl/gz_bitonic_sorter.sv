// Pipelined bitonic sorter

module gz_bitonic_sorter #(
    parameter int NUM_INPUTS = 16,
    parameter int KEY_W = 33,
    parameter int PAYLOAD_W = 28,
    localparam int LOG_INPUTS = $clog2(NUM_INPUTS),
    localparam int NUM_LAYERS = LOG_INPUTS * (LOG_INPUTS + 1) / 2,
    localparam int ITEM_W = KEY_W + PAYLOAD_W
) (
    input logic clk,
    input logic [NUM_INPUTS-1:0][KEY_W-1:0] key_in,
    input logic [NUM_INPUTS-1:0][PAYLOAD_W-1:0] payload_in,
    output logic [NUM_INPUTS-1:0][KEY_W-1:0] key_out,
    output logic [NUM_INPUTS-1:0][PAYLOAD_W-1:0] payload_out
);

  // Merge block of a layer, counted from one
  function automatic int layer_block(int layer);
    int first_layer;
    first_layer = 0;
    for (int block = 1; block <= LOG_INPUTS; block++) begin
      if (layer < first_layer + block) begin
        return block;
      end
      first_layer += block;
    end
    return LOG_INPUTS;
  endfunction

  // Lane distance of a layer's compare-exchange pairs
  function automatic int layer_distance(int layer);
    int block;
    block = layer_block(layer);
    return 1 << (block * (block + 1) / 2 - 1 - layer);
  endfunction

  logic [NUM_INPUTS-1:0][ITEM_W-1:0] item_stage[NUM_LAYERS+1];

  // Pack keys above payloads
  for (genvar lane = 0; lane < NUM_INPUTS; lane++) begin : g_pack
    assign item_stage[0][lane] = {key_in[lane], payload_in[lane]};
  end

  // Compare-exchange layers
  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
    localparam int BLOCK = layer_block(layer);
    localparam int DISTANCE = layer_distance(layer);

    logic [NUM_INPUTS-1:0] swap;
    logic [NUM_INPUTS-1:0][ITEM_W-1:0] item_next;

    // Decide each pair at its lower lane
    always_comb begin
      swap = '0;
      for (int lane = 0; lane < NUM_INPUTS; lane++) begin
        if ((lane & DISTANCE) == 0) begin
          // Blocks whose BLOCK bit is clear sort descending, so the last block
          // leaves the best key in lane 0.
          if ((lane & (1 << BLOCK)) == 0) begin
            swap[lane] = item_stage[layer][lane][ITEM_W-1-:KEY_W] <
                         item_stage[layer][lane|DISTANCE][ITEM_W-1-:KEY_W];
          end else begin
            swap[lane] = item_stage[layer][lane][ITEM_W-1-:KEY_W] >
                         item_stage[layer][lane|DISTANCE][ITEM_W-1-:KEY_W];
          end
        end
      end
    end

    // Exchange
    always_comb begin
      for (int lane = 0; lane < NUM_INPUTS; lane++) begin
        if (swap[lane&~DISTANCE]) begin
          item_next[lane] = item_stage[layer][lane^DISTANCE];
        end else begin
          item_next[lane] = item_stage[layer][lane];
        end
      end
    end

    always_ff @(posedge clk) begin
      item_stage[layer+1] <= item_next;
    end
  end

  // Unpack
  for (genvar lane = 0; lane < NUM_INPUTS; lane++) begin : g_unpack
    assign key_out[lane] = item_stage[NUM_LAYERS][lane][ITEM_W-1-:KEY_W];
    assign payload_out[lane] = item_stage[NUM_LAYERS][lane][PAYLOAD_W-1:0];
  end

endmodule
