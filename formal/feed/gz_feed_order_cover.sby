# Reachability for the ordering core proof: the watched number delivered,
# messages from line B and from the recovery input, a plain loss, a gap of
# more than one number, a forced loss, a gap sent as several beats, a bypass
# right after a jump, an end of session after a gap, an end of session, a
# disable in mid-feed and a message pushed under backpressure behind four
# queued beats. The last of them are reached in step 14.
# Cover, 15 cycles from reset, same harness as gz_feed_order (gap limit 2).
# Yices reaches the twelve items in about 80 s. Bitwuzla took over 20 minutes
# once the arbiter's magnitude compares became trees of bit flags.
[options]
mode cover
depth 15

[engines]
smtbmc yices

[script]
read_slang -DNO_INVARIANTS -DFORMAL -DSYNTHESIS -G WINDOW=4 gz_feed_pkg.sv gz_feed_config_if.sv gz_feed_status_if.sv gz_feed_stream_if.sv gz_feed_window_if.sv gz_feed_loss_if.sv gz_feed_jump_if.sv gz_feed_egress_if.sv gz_ram_1r1w.sv gz_feed_arbiter.sv gz_feed_first_present.sv gz_feed_jump.sv gz_feed_window.sv gz_feed_egress.sv gz_feed_order_chk.sv gz_feed_order_formal.sv --top gz_feed_order_formal
prep -top gz_feed_order_formal
memory_map
opt -fast
setundef -zero -init
opt -fast

[files]
../../rtl/gz_feed_pkg.sv
../../rtl/gz_feed_config_if.sv
../../rtl/gz_feed_status_if.sv
../../rtl/gz_feed_stream_if.sv
../../rtl/gz_feed_window_if.sv
../../rtl/gz_feed_loss_if.sv
../../rtl/gz_feed_jump_if.sv
../../rtl/gz_feed_egress_if.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_feed_arbiter.sv
../../rtl/gz_feed_first_present.sv
../../rtl/gz_feed_jump.sv
../../rtl/gz_feed_window.sv
../../rtl/gz_feed_egress.sv
../../dv/checkers/gz_feed_order_chk.sv
gz_feed_order_formal.sv
