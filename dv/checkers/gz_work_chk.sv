// Work conservation checker

module gz_work_chk #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int TREE_LEVELS = 4,
    parameter int STORE_DELAY = 0,
    parameter int COUNT_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [gz_pkg::TIME_W-1:0] time_ns,
    input logic [NUM_VENUES-1:0] stored,
    input logic live_slot,
    input logic grant,
    input gz_pkg::venue_t grant_venue
);

  import gz_pkg::*;

  // Acceptance to the grant stage: release, the leaf FIFO and one cycle a level
  localparam int GRANT_LATENCY = RELEASE_DELAY + 1 + TREE_LEVELS;

  // A store seen in one of the last YOUNG cycles belongs to an entry accepted
  // less than GRANT_LATENCY cycles ago. The store pulse of an entry comes
  // STORE_DELAY cycles after its acceptance.
  localparam int YOUNG = GRANT_LATENCY - STORE_DELAY - 1;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  logic [NUM_VENUES-1:0][COUNT_W-1:0] waiting;
  logic [YOUNG-1:0][NUM_VENUES-1:0] recent;
  logic [NUM_VENUES-1:0] overdue;
  logic [NUM_VENUES-1:0] popped;

  // Store cycles of the entries that waiting counts, and the time input
  longint store_cycle[NUM_VENUES][$];
  logic [NUM_VENUES-1:0][COUNT_W-1:0] queued;
  longint oldest_acceptance;
  logic [TIME_W-1:0] previous_time;
  logic still;
  logic judged;

  // Counts run over the whole simulation, through resets
  longint cycle_count = 0;
  longint last_still = 0;
  longint unsigned idle_slots = 0;
  longint unsigned overdue_idle_slots = 0;
  longint unsigned unjudged_idle_slots = 0;

  // Decode the grant
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      popped[v] = grant && grant_venue == venue_t'(v);
    end
  end

  // Count stored entries not yet granted, and the stores of the last cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      recent  <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        waiting[v] <= waiting[v] + COUNT_W'(stored[v]) - COUNT_W'(popped[v]);
      end
      recent[0] <= stored;
      for (int age = 1; age < YOUNG; age++) begin
        recent[age] <= recent[age-1];
      end
    end
  end

  // Flag a venue whose oldest stored entry was accepted GRANT_LATENCY or more
  // cycles ago. A venue issues in arrival order, so its stored entries are its
  // newest ones, and one of them is that old exactly when more are stored than
  // were stored in the last YOUNG cycles.
  always_comb begin
    int young;
    for (int v = 0; v < NUM_VENUES; v++) begin
      young = 0;
      for (int age = 0; age < YOUNG; age++) begin
        young += int'(recent[age][v]);
      end
      overdue[v] = int'(waiting[v]) > young;
    end
  end

  // Queue the store cycles in grant order
  always @(posedge clk) begin
    longint oldest;
    if (!rst_n) begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        store_cycle[v].delete();
      end
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (popped[v] && store_cycle[v].size() != 0) begin
          void'(store_cycle[v].pop_front());
        end
        if (stored[v]) begin
          store_cycle[v].push_back(cycle_count);
        end
      end
    end

    // Register the depths and the oldest acceptance for the next cycle
    oldest = NEVER;
    for (int v = 0; v < NUM_VENUES; v++) begin
      queued[v] <= COUNT_W'(store_cycle[v].size());
      if (store_cycle[v].size() != 0 && store_cycle[v][0] < oldest) begin
        oldest = store_cycle[v][0];
      end
    end
    oldest_acceptance <= oldest == NEVER ? NEVER : oldest - longint'(STORE_DELAY);
  end

  // Note the latest still cycle, in which the time does not exceed the one
  // before. The previous time is sampled through reset, so the first cycle
  // after reset is compared with the time input and not assumed to be still.
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    previous_time <= time_ns;
    if (rst_n && still) begin
      last_still <= cycle_count;
    end
  end

  // Judge a slot only when the time input rose in every cycle after the
  // oldest acceptance, because work conservation is promised only while it
  // rises. A still cycle at or before that acceptance only ties stamps with
  // entries already granted.
  always_comb begin
    still  = time_ns <= previous_time;
    judged = !still && last_still <= oldest_acceptance;
  end

  // Count idle live slots, and those left unjudged
  always @(posedge clk) begin
    if (rst_n && enable && live_slot && !grant) begin
      idle_slots <= idle_slots + 1;
      if (overdue != '0) begin
        overdue_idle_slots <= overdue_idle_slots + 1;
        if (!judged) begin
          unjudged_idle_slots <= unjudged_idle_slots + 1;
        end
      end
    end
  end

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) live_slot && !grant && judged |-> overdue == '0)
  else $error("a live slot was left idle while an entry accepted %0d or more cycles earlier waited", GRANT_LATENCY);

  a_grant_stored :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> waiting[grant_venue] != '0)
  else $error("venue %0d was granted with no stored entry", grant_venue);

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) queued == waiting)
  else $error("the queued store cycles differ from the stored entry counts");

  // Report the idle live slots of the run
  final begin
    $display("work conservation: %0d idle live slots, %0d of them while an entry accepted %0d or more cycles earlier waited, %0d of those not judged because the time input failed to rise after the oldest one's acceptance",
             idle_slots, overdue_idle_slots, GRANT_LATENCY, unjudged_idle_slots);
    $display("FIGURES overdue_idle_slots=%0d unjudged_idle_slots=%0d", overdue_idle_slots, unjudged_idle_slots);
  end

endmodule
