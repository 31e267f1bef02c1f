// Montage reference function

package gz_montage_ref_pkg;
  import gz_pkg::*;

  // Ranks every eligible venue by the number of distinct eligible prices
  // better than its own, without sorting, so it shares no structure with the
  // sorter and merge it checks.
  function automatic side_levels_t montage_side(input row_t row, input venue_mask_t mask,
                                                input logic ask_side);
    price_t price[NUM_VENUES];
    size_t size[NUM_VENUES];
    logic [NUM_VENUES-1:0] eligible;
    logic [NUM_VENUES-1:0] first;
    int level;
    side_levels_t levels;

    // Collect the side
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      price[venue] = ask_side ? row[venue].ask_price : row[venue].bid_price;
      size[venue] = ask_side ? row[venue].ask_size : row[venue].bid_size;
      eligible[venue] = mask[venue] && (size[venue] != '0);
    end

    // Flag the lowest venue of each distinct eligible price
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      first[venue] = eligible[venue];
      for (int other = 0; other < venue; other++) begin
        if (eligible[other] && (price[other] == price[venue])) begin
          first[venue] = 1'b0;
        end
      end
    end

    // Add each eligible venue to its level
    levels = '0;
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      level = 0;
      for (int other = 0; other < NUM_VENUES; other++) begin
        if (first[other] && (ask_side ? (price[other] < price[venue]) :
                                        (price[other] > price[venue]))) begin
          level++;
        end
      end
      for (int slot = 0; slot < NUM_LEVELS; slot++) begin
        if (eligible[venue] && (level == slot)) begin
          levels[slot].price = price[venue];
          levels[slot].size = levels[slot].size + LEVEL_SIZE_W'(size[venue]);
          levels[slot].venues[venue] = 1'b1;
        end
      end
    end
    return levels;
  endfunction

  function automatic montage_result_t montage(input row_t row, input venue_mask_t mask);
    montage_result_t result;
    result.bid = montage_side(row, mask, 1'b0);
    result.ask = montage_side(row, mask, 1'b1);
    return result;
  endfunction

endpackage
