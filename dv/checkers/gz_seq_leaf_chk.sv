// Sequencer venue leaf checker

module gz_seq_leaf_chk
  import gz_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   unreleased,
    input stamp_t release_stamp,
    input stamp_t release_time
);

  logic stamp_late;

  // The late key is the delayed time only while no entry is stamped after it
  assign stamp_late = stamp_before(release_time, release_stamp);

  a_stamp_not_after_release_time :
  assert property (@(posedge clk) disable iff (!rst_n) unreleased |-> !stamp_late)
  else $error("releasable entry stamped after the delayed time");

endmodule

bind gz_seq_leaf gz_seq_leaf_chk u_leaf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unreleased(unreleased),
    .release_stamp(release_stamp),
    .release_time(release_time)
);
