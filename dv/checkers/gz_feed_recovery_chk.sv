// Gap recovery checker

module gz_feed_recovery_chk #(
    parameter int WINDOW = gz_feed_pkg::WINDOW,
    parameter int LAG_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,
    input gz_feed_pkg::stamp_t time_ns,
    input logic enable,
    input gz_feed_pkg::timer_t ab_wait,
    input gz_feed_pkg::timer_t request_timeout,
    input logic [gz_feed_pkg::RETRY_W-1:0] retry_limit,
    input logic recovery_enable,
    input logic [gz_feed_pkg::REQUEST_COUNT_W-1:0] max_request,

    // Loss interface
    input logic stall,
    input logic advance,
    input logic ended,
    input gz_feed_pkg::seq_t highest,
    input logic held_valid,
    input gz_feed_pkg::seq_t held_sequence,
    input logic loss_valid,
    input logic loss_ready,
    input logic loss_forced,
    input gz_feed_pkg::seq_t loss_limit,

    // Status
    input logic status_request_outstanding,
    input logic status_request_sent,
    input logic status_gap_opened,
    input logic status_gap_filled,

    // Request port
    input logic tvalid,
    input logic tready,
    input logic [gz_feed_pkg::WORD_W-1:0] tdata,
    input logic [gz_feed_pkg::KEEP_W-1:0] tkeep,
    input logic tlast,

    // Internals
    input logic request_go,
    input logic repeat_go,
    input logic loss_go,
    input logic outstanding,
    input logic load,
    input gz_feed_pkg::seq_t load_first,
    input logic [gz_feed_pkg::REQUEST_COUNT_W-1:0] load_count
);
  import gz_feed_pkg::*;

  localparam int BEAT_W = $clog2(REQUEST_FRAME_WORDS);
  localparam logic [KEEP_W-1:0] LAST_KEEP = KEEP_W'((1 << (REQUEST_FRAME_BYTES - (REQUEST_FRAME_WORDS - 1) * KEEP_W)) - 1);

  int unsigned failures;
  logic take;
  logic [BEAT_W-1:0] beat;

  initial failures = 0;

  assign take = tvalid && tready;

  // Beat of the frame on the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (take) begin
      beat <= tlast ? '0 : beat + 1'b1;
    end
  end

  // Stall run since it began or E last moved
  // The bound allows each of the RETRY_LIMIT + 2 timer decisions to come
  // LAG_CYCLES late, at the largest step of time_ns seen so far. A run in
  // which a timer register or RECOVERY_ENABLE changes is not timed, because
  // the stall bound is given only for stalls without such writes. A change in
  // the cycle that the run is dated from counts as one in the run.
  logic stall_run;
  stamp_t run_start;
  logic run_lost;
  logic run_written;
  logic written;
  logic [$bits(timer_t)*2+RETRY_W:0] timers;
  logic [$bits(timer_t)*2+RETRY_W:0] timers_before;
  stamp_t step;
  stamp_t step_max;
  stamp_t time_last;
  stamp_t bound;
  int held_cycles;
  seq_t held_last;

  assign stall_run = enable && stall && !ended;
  assign timers = {ab_wait, request_timeout, retry_limit, recovery_enable};
  assign written = run_written || (timers != timers_before);
  assign step = time_ns - time_last;
  assign bound = 64'(ab_wait) + (64'(retry_limit) + 1) * 64'(request_timeout)
      + (64'(retry_limit) + 2) * LAG_CYCLES * step_max;

  always_ff @(posedge clk) begin
    time_last <= time_ns;
    timers_before <= timers;
    if (!rst_n) begin
      step_max <= '0;
      run_lost <= 1'b0;
      run_written <= 1'b0;
      held_cycles <= 0;
    end else begin
      if (step > step_max && time_last != '0) begin
        step_max <= step;
      end
      if (!stall_run || advance) begin
        run_start   <= time_ns;
        run_lost    <= 1'b0;
        run_written <= timers != timers_before;
      end else begin
        if (loss_valid) run_lost <= 1'b1;
        if (timers != timers_before) run_written <= 1'b1;
      end
      if (!stall_run || advance || !held_valid || held_sequence != held_last || loss_valid) begin
        held_cycles <= 0;
      end else begin
        held_cycles <= held_cycles + 1;
      end
      held_last <= held_sequence;
    end
  end

  // No frame during reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else begin
    failures++;
    $error("request TVALID during reset");
  end

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  // Request port handshake and frame shape
  a_beat_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ))
  else begin
    failures++;
    $error("request beat changed or withdrawn before TREADY");
  end

  a_frame_beats :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      tvalid |-> tlast == (int'(beat) == REQUEST_FRAME_WORDS - 1)
      && tkeep == (tlast ? LAST_KEEP : '1))
  else begin
    failures++;
    $error("request beat %0d with TLAST %0d and TKEEP %h", beat, tlast, tkeep);
  end

  a_sent_at_first_beat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      take && beat == '0 |=> status_request_sent)
  else begin
    failures++;
    $error("request frame started without REQUESTS counted");
  end

  a_sent_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) status_request_sent |-> $past(
      take && beat == '0
  ))
  else begin
    failures++;
    $error("REQUESTS counted without a first beat taken");
  end

  // One request at a time
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      request_go && outstanding |-> repeat_go)
  else begin
    failures++;
    $error("request decided while another is outstanding");
  end

  a_outstanding_status :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_request_outstanding == outstanding)
  else begin
    failures++;
    $error("REQUEST_OUTSTANDING disagrees with the recovery state");
  end

  a_request_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      load |-> load_count != '0 && load_count <= max_request)
  else begin
    failures++;
    $error("request of %0d numbers with MAX_REQUEST %0d", load_count, max_request);
  end

  a_request_below_highest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || !enable)
      load |-> load_first + 64'(load_count) <= highest)
  else begin
    failures++;
    $error("request [%0d, +%0d) passes H %0d", load_first, load_count, highest);
  end

  a_request_latency :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      request_go && !tvalid |-> ##[1:8] (tvalid || !enable || loss_go || request_go))
  else begin
    failures++;
    $error("request frame not valid within 8 cycles of its decision");
  end

  // A decision withdraws every record not yet on the port
  // A frame that starts in the cycle after a decision can only be a withdrawn
  // record, because a new record takes five cycles to load.
  a_withdrawn_not_started :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (request_go || loss_go) && !tvalid |=> !tvalid)
  else begin
    failures++;
    $error("request frame started from a withdrawn record");
  end

  // Decisions only in a stall
  a_loss_in_stall :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      loss_go || request_go |-> stall_run && !advance)
  else begin
    failures++;
    $error("recovery decision outside a stall");
  end

  // Loss handshake
  a_loss_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      loss_valid && !loss_ready && enable |=> !enable
      || (loss_valid && $stable(
      loss_forced
  ) && $stable(
      loss_limit
  )))
  else begin
    failures++;
    $error("loss request changed or withdrawn before ready");
  end

  a_forced_limit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      loss_go |=> loss_valid && (!loss_forced
      || (loss_limit == $past(
      held_sequence
  ) - 64'((WINDOW / 2 > 1) ? WINDOW / 2 - 1 : 0) && $past(
      held_valid
  ))))
  else begin
    failures++;
    $error("forced loss limit %0d for held message %0d", loss_limit, $past(held_sequence));
  end

  // Stall resolved in time
  a_stall_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stall_run && !run_lost && !loss_valid && !written |-> time_ns - run_start <= bound)
  else begin
    failures++;
    $error("stall of %0d ns without a loss, bound %0d ns", time_ns - run_start, bound);
  end

  // Loss decided within the timer sum and the decision cycles of the stall bound
  // The stall reaches this unit a cycle after it begins, so each run is dated
  // a cycle back. Runs are checked only where the bound is given: a fixed
  // step of time_ns, AB_WAIT above it, REQUEST_TIMEOUT not zero, and no
  // change of the timer registers or RECOVERY_ENABLE.
  localparam int DECISION_CYCLES = 3;
  localparam int LATE_START_CYCLES = 2;

  logic requests_on;
  logic run_open;
  logic run_first;
  logic run_checked;
  stamp_t run_base;
  stamp_t timer_sum;
  stamp_t step_before;
  logic [15:0] late_cycles;
  logic [15:0] late_now;
  logic [15:0] decision_cycles;

  assign requests_on = recovery_enable && (retry_limit != '0);
  assign timer_sum = 64'(ab_wait) + (requests_on ? (64'(retry_limit) + 1) * 64'(request_timeout) : '0);
  assign decision_cycles = 16'(DECISION_CYCLES) * (requests_on ? 16'(retry_limit) + 16'd2 : 16'd1)
      + 16'(LATE_START_CYCLES) + 16'd1;
  assign run_first = stall_run && !advance && !run_open;
  assign late_now = (run_first ? 16'(time_last - time_last >= timer_sum) : late_cycles)
      + 16'(time_ns - (run_first ? time_last : run_base) >= timer_sum);

  always_ff @(posedge clk) begin
    step_before <= step;
    if (!rst_n || !stall_run || advance) begin
      run_open <= 1'b0;
      run_checked <= 1'b0;
      late_cycles <= '0;
    end else begin
      run_open <= 1'b1;
      if (run_first) begin
        run_base <= time_last;
        run_checked <= (64'(ab_wait) > step) && (!requests_on || (request_timeout != '0)) && !written;
      end else if ((step != step_before) || (timers != timers_before) || (64'(ab_wait) <= step)) begin
        run_checked <= 1'b0;
      end
      if (late_now <= decision_cycles) late_cycles <= late_now;
    end
  end

  a_decision_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stall_run && !advance && !run_lost && !loss_valid && (run_checked || run_first)
      |-> late_now <= decision_cycles)
  else begin
    failures++;
    $error("no loss decided %0d cycles after a stall reached its timer sum of %0d ns", late_now, timer_sum);
  end

  a_forced_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) held_cycles <= LAG_CYCLES)
  else begin
    failures++;
    $error("message held beyond the window for %0d cycles of stall without a forced loss",
           held_cycles);
  end

  // Gap counts
  a_filled_after_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !(status_gap_opened && status_gap_filled))
  else begin
    failures++;
    $error("gap opened and filled in one cycle");
  end

endmodule

bind gz_feed_recovery gz_feed_recovery_chk #(
    .WINDOW(WINDOW)
) u_recovery_chk (
    .clk(clk),
    .rst_n(rst_n),
    .time_ns(time_ns),
    .enable(config_bus.settings.enable),
    .ab_wait(config_bus.settings.ab_wait),
    .request_timeout(config_bus.settings.request_timeout),
    .retry_limit(config_bus.settings.retry_limit),
    .recovery_enable(config_bus.settings.recovery_enable),
    .max_request(config_bus.settings.max_request),
    .stall(loss.stall),
    .advance(loss.advance),
    .ended(loss.ended),
    .highest(loss.highest),
    .held_valid(loss.held_valid),
    .held_sequence(loss.held_sequence),
    .loss_valid(loss.loss_valid),
    .loss_ready(loss.loss_ready),
    .loss_forced(loss.loss_forced),
    .loss_limit(loss.loss_limit),
    .status_request_outstanding(status.request_outstanding),
    .status_request_sent(status.request_sent),
    .status_gap_opened(status.gap_opened),
    .status_gap_filled(status.gap_filled),
    .tvalid(m_request_tvalid),
    .tready(m_request_tready),
    .tdata(m_request_tdata),
    .tkeep(m_request_tkeep),
    .tlast(m_request_tlast),
    .request_go(request_go),
    .repeat_go(repeat_go),
    .loss_go(loss_go),
    .outstanding(outstanding),
    .load(u_builder.load),
    .load_first(u_builder.load_first),
    .load_count(u_builder.load_count)
);
