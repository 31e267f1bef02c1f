// Egress FIFO checker

module gz_feed_egress_chk #(
    parameter int DEPTH = gz_feed_pkg::EGRESS_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Window side
    input logic push,
    input gz_feed_pkg::egress_beat_t beat,
    input logic credit,

    // Port
    input logic tvalid,
    input logic tready,
    input logic [gz_feed_pkg::EGRESS_DATA_W-1:0] tdata,
    input logic [gz_feed_pkg::EGRESS_KEEP_W-1:0] tkeep,
    input logic tlast,
    input logic [gz_feed_pkg::EGRESS_USER_W-1:0] tuser
);
  import gz_feed_pkg::*;

  int unsigned failures;
  int occupancy;
  longint unsigned beats_taken;
  longint unsigned credits_returned;
  egress_beat_t shadow[$];
  logic take;

  initial failures = 0;

  assign take = tvalid && tready;

  // Shadow FIFO and totals
  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= 0;
      beats_taken <= 0;
      credits_returned <= 0;
      shadow.delete();
    end else begin
      occupancy <= occupancy + int'(push) - int'(take);
      beats_taken <= beats_taken + 64'(take);
      credits_returned <= credits_returned + 64'(credit);
      if (take) begin
        if (shadow.size() == 0) begin
          failures++;
          $error("egress beat taken with no beat pushed");
        end else begin
          if ({tuser, tkeep, tdata} != shadow[0]) begin
            failures++;
            $error("egress beat differs from the beat pushed");
          end
          void'(shadow.pop_front());
        end
      end
      if (push) begin
        shadow.push_back(beat);
      end
    end
  end

  // No beat during reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else begin
    failures++;
    $error("egress TVALID during reset");
  end

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  // Port handshake
  a_beat_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tuser
  ))
  else begin
    failures++;
    $error("egress beat changed or withdrawn before TREADY");
  end

  a_last_every_beat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tvalid |-> tlast)
  else begin
    failures++;
    $error("egress beat without TLAST");
  end

  // FIFO bounds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) push |-> occupancy < DEPTH)
  else begin
    failures++;
    $error("egress beat pushed into a full FIFO");
  end

  a_valid_when_stored :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tvalid == (occupancy != 0))
  else begin
    failures++;
    $error("egress TVALID %0d with %0d beats stored", tvalid, occupancy);
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      occupancy >= 0 && occupancy <= DEPTH)
  else begin
    failures++;
    $error("egress FIFO holds %0d beats", occupancy);
  end

  // One credit per beat taken
  a_credit_follows_take :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take |=> credit)
  else begin
    failures++;
    $error("egress beat taken without a credit in the next cycle");
  end

  a_credit_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      credits_returned <= beats_taken && beats_taken <= credits_returned + 1)
  else begin
    failures++;
    $error("%0d credits returned for %0d beats taken", credits_returned, beats_taken);
  end

endmodule

bind gz_feed_egress gz_feed_egress_chk #(
    .DEPTH(DEPTH)
) u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(egress.push),
    .beat(egress.beat),
    .credit(egress.credit),
    .tvalid(m_egress_tvalid),
    .tready(m_egress_tready),
    .tdata(m_egress_tdata),
    .tkeep(m_egress_tkeep),
    .tlast(m_egress_tlast),
    .tuser(m_egress_tuser)
);
