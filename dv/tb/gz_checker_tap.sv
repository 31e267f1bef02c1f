// Checker taps

// Copy a few signals of the bound checkers onto the testbench bundle: the op
// entering the quote table, spare token releases, and the release of a
// refilled entry after its venue's overflow path has emptied. Only the RTL
// testbench lists this file, because a netlist has neither the instances nor
// their checkers.
module gz_checker_tap;
  assign tb_top.bus.table_op_valid = tb_top.u_dut.u_quote_table.u_quote_table_chk.op_valid;
  assign tb_top.bus.table_op_kind = tb_top.u_dut.u_quote_table.u_quote_table_chk.op.kind;

  assign tb_top.bus.spare_release = tb_top.u_dut.u_sequencer.u_sequencer_chk.release_take
      & ~tb_top.u_dut.u_sequencer.u_sequencer_chk.pay;

  for (genvar venue = 0; venue < 16; venue++) begin : g_venue
    assign tb_top.bus.late_refill[venue] =
        tb_top.u_dut.u_ingress.u_ingress_chk.releasing_refilled[venue]
        && !tb_top.u_dut.u_ingress.u_ingress_chk.spill_valid[venue]
        && (tb_top.u_dut.u_ingress.u_ingress_chk.pool_count[venue] == '0)
        && (tb_top.u_dut.u_ingress.u_ingress_chk.refills_in_flight[venue] == '0);
  end
endmodule

bind tb_top gz_checker_tap u_checker_tap ();
