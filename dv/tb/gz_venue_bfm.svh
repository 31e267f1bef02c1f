// Venue port driver

class gz_venue_bfm;
  virtual gz_tb_if vif;

  typedef struct {
    int segment;
    int cycle;
    record_t record;
  } item_t;

  // A cycle of -1 presents the beat at once, even before initialization
  item_t pending[NUM_VENUES][$];
  bit presenting[NUM_VENUES];

  function new(virtual gz_tb_if vif);
    this.vif = vif;
  endfunction

  function void push(int venue, int segment, int cycle, record_t record);
    item_t item;
    item.segment = segment;
    item.cycle = cycle;
    item.record = record;
    pending[venue].push_back(item);
  endfunction

  function int queued();
    int total = 0;
    for (int venue = 0; venue < NUM_VENUES; venue++) total += pending[venue].size();
    return total;
  endfunction

  // Present every beat that is due, at the falling edge
  function void drive(int segment, int cycle, bit initialized);
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      if (!presenting[venue] && pending[venue].size() > 0) begin
        item_t head = pending[venue][0];
        if (head.cycle < 0 || (initialized && head.segment == segment && head.cycle <= cycle)) begin
          vif.venue_tdata[venue] = head.record;
          presenting[venue] = 1'b1;
        end
      end
      vif.venue_tvalid[venue] = presenting[venue];
    end
  endfunction

  // Take the beat accepted at this rising edge off its queue
  function record_t take(int venue);
    item_t head = pending[venue].pop_front();
    presenting[venue] = 1'b0;
    return head.record;
  endfunction

  // Drop what a reset cuts off: beats on the wire and those of earlier segments
  function int flush(int new_segment);
    int dropped = 0;
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      while (pending[venue].size() > 0 && pending[venue][0].segment < new_segment) begin
        void'(pending[venue].pop_front());
        dropped++;
      end
      presenting[venue] = 1'b0;
      vif.venue_tvalid[venue] = 1'b0;
    end
    return dropped;
  endfunction
endclass
