// Egress comparator for exact mode

class gz_comparator;
  bit exact;
  beat_t expected[$];
  int index;

  function void check(int cycle, beat_t seen);
    if (!exact) return;
    if (index >= expected.size()) begin
      tb_error($sformatf("extra beat %0d at cycle %0d: seen %s", index, cycle, hex_beat(seen)));
    end else if (seen[BEAT_W-1:0] != expected[index][BEAT_W-1:0]) begin
      tb_error($sformatf("beat %0d at cycle %0d differs\n  expected %s\n  seen     %s", index, cycle,
                         hex_beat(expected[index]), hex_beat(seen)));
    end
    index++;
  endfunction

  function void finish();
    if (exact && index < expected.size()) begin
      tb_error($sformatf("%0d expected beats missing, first is beat %0d: %s",
                         expected.size() - index, index, hex_beat(expected[index])));
    end
  endfunction
endclass
