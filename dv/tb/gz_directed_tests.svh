// Testbench-only tests

class gz_directed_tests;
  gz_env env;
  longint unsigned venue_sequence[NUM_VENUES];
  int unsigned random_state;

  function new(gz_env env, int unsigned seed);
    this.env = env;
    random_state = (seed == 0) ? 32'h2545_F491 : seed;
    foreach (venue_sequence[venue]) venue_sequence[venue] = 1;
  endfunction

  function int unsigned random(int unsigned limit);
    random_state = xorshift32(random_state);
    return random_state % limit;
  endfunction

  // Next in-sequence update of a venue, bid below ask and both sizes nonzero
  function record_t next_update(int venue, int unsigned symbol);
    int unsigned bid;
    bid = 1000 + random(9000);
    return make_update(symbol, venue_sequence[venue]++, bid, bid + 1 + random(50), 1 + random(5000),
                       1 + random(5000));
  endfunction

  function void mapped_addresses(ref bit [11:0] addresses[$]);
    addresses.delete();
    for (int address = 0; address < 'h1000; address += 4) begin
      if (reg_info(12'(address)).access != ACCESS_NONE) addresses.push_back(12'(address));
    end
  endfunction

  // Expected value of a register after reset and initialization
  function bit [31:0] initialized_value(bit [11:0] address);
    if (address == REG_STATUS) return 32'h1;
    return reg_info(address).reset_value;
  endfunction

  task check_all_registers(string when);
    bit [11:0] addresses[$];
    int errors_before = error_count;
    mapped_addresses(addresses);
    foreach (addresses[index]) begin
      bit [31:0] mask = 32'hFFFF_FFFF;
      // Bits [31:16] of HALT are not specified
      if (addresses[index] == REG_HALT) mask = 32'hFFFF;
      env.check_read(addresses[index], initialized_value(addresses[index]), mask);
    end
    tb_info($sformatf("%0d registers read %s, %0d mismatches", addresses.size(), when, error_count - errors_before));
  endtask

  // Compare beats with the single-venue results of the accepted records, in acceptance order
  task check_quote_beats(int accept_from, int beat_from, int count, longint unsigned first_sequence,
                         int unsigned epoch);
    for (int index = 0; index < count; index++) begin
      gz_env::accept_t item;
      beat_t expected;
      if (accept_from + index >= env.accepts.size() || beat_from + index >= env.beats.size()) begin
        tb_error($sformatf("beat %0d of %0d is missing", index, count));
        return;
      end
      item = env.accepts[accept_from+index];
      expected = single_quote_beat(first_sequence + index, epoch, item.record[31:0], item.venue, item.stamp,
                                   item.record);
      if (env.beats[beat_from+index] != expected) begin
        tb_error($sformatf("beat %0d differs\n  expected %s\n  seen     %s", index, hex_beat(expected),
                           hex_beat(env.beats[beat_from+index])));
      end
    end
  endtask

  task wait_reset_end();
    while (env.reset_left > 0 || env.reset_request > 0 || env.vif.rst_n) env.step();
  endtask

  task run(string name);
    tb_info($sformatf("running %s on the %s build", name, BUILD_NAME));
    case (name)
      "reg_reset": reg_reset();
      "reg_access": reg_access();
      "reg_slverr": reg_slverr();
      "reg_wstrb": reg_wstrb();
      "commit": commit();
      "reset_traffic": reset_traffic();
      "reset_during_init": reset_during_init();
      "commit_during_init": commit_during_init();
      "first_cycle_venue": first_cycle_venue();
      "first_cycle_egress": first_cycle_egress();
      "first_cycle_axil_write": first_cycle_axil_write();
      "first_cycle_axil_read": first_cycle_axil_read();
      "axil_handshake": axil_handshake();
      "watchdog": watchdog();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
    env.finish_test();
  endtask

  // Reset values of every register
  task reg_reset();
    wait_reset_end();
    env.step();
    env.check_read(REG_STATUS, 32'h0);
    env.check_read(REG_ID, ID_VALUE);
    env.wait_init();
    env.step(10);
    check_all_registers("after initialization");
  endtask

  // Access types: read-write, write-only, write-one-to-clear and write-one-to-set
  task reg_access();
    bit [11:0] addresses[$];
    env.wait_init();

    // Write all ones and zeros to every read-write register
    mapped_addresses(addresses);
    foreach (addresses[index]) begin
      reg_info_t info = reg_info(addresses[index]);
      bit [31:0] mask;
      if (info.access != ACCESS_RW) continue;
      mask = (addresses[index] == REG_HALT) ? 32'hFFFF : 32'hFFFF_FFFF;
      env.write(addresses[index], 32'hFFFF_FFFF);
      env.check_read(addresses[index], info.write_mask, mask);
      env.write(addresses[index], 32'h0);
      env.check_read(addresses[index], 32'h0, mask);
      env.write(addresses[index], info.reset_value);
    end

    // Check the active set did not follow the shadow writes
    for (int offset = 0; offset < 'h140; offset += 4) begin
      reg_info_t info = config_info(12'(offset));
      if (info.access != ACCESS_NONE) env.check_read(ACTIVE_BASE + 12'(offset), info.reset_value);
    end

    // Write-only and write-one-to-clear registers
    env.write(REG_COMMIT, 32'h0);
    env.check_read(REG_COMMIT, 32'h0);
    env.write(REG_COUNTER_CLEAR, 32'hFFFF);
    env.check_read(REG_COUNTER_CLEAR, 32'h0);
    env.write(REG_GAP, 32'hFFFF);
    env.check_read(REG_GAP, 32'h0);
    env.write(REG_COMMIT_ERROR, 32'h1);
    env.check_read(REG_COMMIT_ERROR, 32'h0);
    env.check_read(REG_EPOCH, 32'h0);

    // Set two resync requests, then let a record of venue 0 take its request
    env.write(REG_RESYNC, 32'h0003);
    env.check_read(REG_RESYNC, 32'h0003);
    env.step(5);
    env.send(0, next_update(0, 17));
    env.step(60);
    env.check_read(REG_RESYNC, 32'h0002);

    // Address bits [1:0] are ignored
    env.check_read(REG_ID | 12'h3, ID_VALUE);
    env.write(REG_HALT | 12'h2, 32'h00A5);
    env.check_read(REG_HALT, 32'h00A5, 32'hFFFF);
    env.write(REG_HALT, 32'h0);
  endtask

  // SLVERR on unmapped addresses and on writes to read-only registers
  task reg_slverr();
    bit [11:0] unmapped[$] = '{12'h034, 12'h038, 12'h100, 12'h3FC, 12'h40C, 12'h43C, 12'h540, 12'h5FC,
                               12'h60C, 12'h63C, 12'h740, 12'h7FC, 12'hA00, 12'hFFC};
    bit [11:0] read_only[$] = '{REG_ID, REG_BUILD, REG_STATUS, REG_EPOCH, REG_STALE, REG_OUT_SEQ_LO,
                                REG_OUT_SEQ_HI, 12'h600, 12'h604, 12'h608, 12'h640, 12'h67C, 12'h680,
                                12'h6BC, 12'h6C0, 12'h700, 12'h73C, 12'h800, 12'h804, 12'h808, 12'h810,
                                12'h818, 12'h81C, 12'h9E0, 12'h9FC};
    env.wait_init();
    foreach (unmapped[index]) begin
      if (reg_info(unmapped[index]).access != ACCESS_NONE) tb_error("unmapped list holds a mapped address");
      env.check_read(unmapped[index], 32'h0, 32'hFFFF_FFFF, RESP_SLVERR);
      env.write(unmapped[index], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
    end
    foreach (read_only[index]) begin
      if (reg_info(read_only[index]).access != ACCESS_RO) tb_error("read-only list holds another access type");
      env.write(read_only[index], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
    end
    env.step(20);
    check_all_registers("after refused writes");
  endtask

  // Byte strobes on read-write registers and on action registers
  task reg_wstrb();
    bit [11:0] timeout = SHADOW_BASE + CFG_STALE_TIMEOUT;
    bit [11:0] share = SHADOW_BASE + CFG_SHARE + 12'(4 * 5);
    env.wait_init();

    env.write(timeout, 32'hFFFF_FFFF);
    env.write(timeout, 32'h1234_5678, 4'b0101);
    env.check_read(timeout, 32'hFF34_FF78);
    env.write(timeout, 32'h0000_0000, 4'b1000);
    env.check_read(timeout, 32'h0034_FF78);
    env.write(timeout, 32'hA5A5_A5A5, 4'b0000);
    env.check_read(timeout, 32'h0034_FF78);
    env.write(timeout, 32'h0);

    env.write(REG_HALT, 32'h0000_1234, 4'b0010);
    env.check_read(REG_HALT, 32'h0000_1200, 32'hFFFF);
    env.write(REG_HALT, 32'h0);

    env.write(share, 32'h0000_01FF, 4'b0001);
    env.check_read(share, 32'h0000_00FF);
    env.write(share, 32'h0000_0100, 4'b0010);
    env.check_read(share, 32'h0000_01FF);
    env.write(share, 32'd14);

    // A commit bit with its strobe low is taken as zero
    env.write(REG_COMMIT, 32'h1, 4'b0000);
    env.write(REG_COMMIT, 32'h0000_0101, 4'b0010);
    env.step(50);
    env.check_read(REG_EPOCH, 32'h0);

    // The HALT writes above started a sweep, so SWEEP_ACTIVE is not compared
    env.check_read(REG_STATUS, 32'h1, 32'hB);
    env.write(REG_COMMIT, 32'h1, 4'b0001);
    env.step(5);
    env.check_read(REG_EPOCH, 32'h1);

    // Resync requests in the low byte only
    env.write(REG_RESYNC, 32'hFFFF, 4'b0001);
    env.check_read(REG_RESYNC, 32'h00FF);

    // Counter clear of venue 0 only, venue 8 sits in the byte with its strobe low
    env.send(0, next_update(0, 40));
    env.send(8, next_update(8, 41));
    env.step(60);
    env.check_read(counter_address(0, CNT_ACCEPTED_LO), 32'h1);
    env.check_read(counter_address(8, CNT_ACCEPTED_LO), 32'h1);
    env.write(REG_COUNTER_CLEAR, 32'hFFFF, 4'b0001);
    env.check_read(counter_address(0, CNT_ACCEPTED_LO), 32'h0);
    env.check_read(counter_address(8, CNT_ACCEPTED_LO), 32'h1);
  endtask

  // Commit checks on the shadow set
  task commit();
    bit [11:0] share0 = SHADOW_BASE + CFG_SHARE;
    bit [11:0] share1 = SHADOW_BASE + CFG_SHARE + 12'h4;
    bit [11:0] credit3 = SHADOW_BASE + CFG_CREDIT_MAX + 12'(4 * 3);
    int beat_base;
    int accept_base;
    bit [31:0] status;
    int waited;
    env.wait_init();
    env.check_read(REG_EPOCH, 32'h0);

    // Shares adding up to 225 are refused
    env.write(share0, 32'd15);
    env.write(REG_COMMIT, 32'h1);
    env.step(5);
    env.check_read(REG_COMMIT_ERROR, 32'h1);
    env.check_read(REG_STATUS, 32'h9, 32'hF);
    env.check_read(REG_EPOCH, 32'h0);
    env.check_read(ACTIVE_BASE + CFG_SHARE, 32'd14);
    env.check_read(share0, 32'd15);
    env.write(REG_COMMIT_ERROR, 32'h1);
    env.check_read(REG_COMMIT_ERROR, 32'h0);
    env.check_read(REG_STATUS, 32'h1, 32'hF);

    // A credit cap of 17 is refused
    env.write(share0, 32'd14);
    env.write(credit3, 32'd17);
    env.write(REG_COMMIT, 32'h1);
    env.step(5);
    env.check_read(REG_COMMIT_ERROR, 32'h1);
    env.check_read(REG_EPOCH, 32'h0);
    env.check_read(ACTIVE_BASE + CFG_CREDIT_MAX + 12'(4 * 3), 32'd8);

    // Shares of exactly 224 and a cap of 16 are accepted; the error bit stays until cleared
    env.write(credit3, 32'd16);
    env.write(share0, 32'd20);
    env.write(share1, 32'd8);
    env.write(SHADOW_BASE + CFG_TIE_RULE, 32'h1);
    env.write(REG_COMMIT, 32'h1);
    env.step(5);
    env.check_read(REG_EPOCH, 32'h1);
    env.check_read(REG_STATUS, 32'h5, 32'h5);
    env.check_read(REG_COMMIT_ERROR, 32'h1);
    env.check_read(ACTIVE_BASE + CFG_SHARE, 32'd20);
    env.check_read(ACTIVE_BASE + CFG_SHARE + 12'h4, 32'd8);
    env.check_read(ACTIVE_BASE + CFG_CREDIT_MAX + 12'(4 * 3), 32'd16);
    env.check_read(ACTIVE_BASE + CFG_TIE_RULE, 32'h1);
    env.write(REG_COMMIT_ERROR, 32'h1);
    env.check_read(REG_COMMIT_ERROR, 32'h0);

    // Wait for COMMIT_PENDING to clear
    waited = 0;
    do begin
      env.read(REG_STATUS, status);
      waited++;
    end while (status[STATUS_COMMIT_PENDING] && waited < 200);
    if (status[STATUS_COMMIT_PENDING]) tb_error("COMMIT_PENDING still set long after an idle commit");

    // A refused commit during the sweep changes nothing
    env.write(share0, 32'd21);
    env.write(REG_COMMIT, 32'h1);
    env.step(5);
    env.check_read(REG_COMMIT_ERROR, 32'h1);
    env.check_read(REG_EPOCH, 32'h1);
    env.check_read(ACTIVE_BASE + CFG_SHARE, 32'd20);
    env.write(REG_COMMIT_ERROR, 32'h1);

    // Second commit, then a beat that carries the new epoch
    env.write(share0, 32'd20);
    env.write(REG_COMMIT, 32'h1);
    env.step(5);
    env.check_read(REG_EPOCH, 32'h2);
    env.check_read(REG_COMMIT_ERROR, 32'h0);
    beat_base = env.beats.size();
    accept_base = env.accepts.size();
    env.send(2, next_update(2, 100));
    env.wait_beats(beat_base + 1, 500);
    env.step(100);
    if (env.beats.size() != beat_base + 1)
      tb_error($sformatf("%0d beats after one update, expected 1", env.beats.size() - beat_base));
    check_quote_beats(accept_base, beat_base, 1, 0, 2);
  endtask

  // Reset while venue beats and egress backpressure are in flight
  task reset_traffic();
    int beat_base;
    int accept_base;
    int count = 48;
    env.wait_init();
    env.write(REG_HALT, 32'h8000);
    env.write(SHADOW_BASE + CFG_SHARE, 32'd10);
    env.egress.set_random(50, 7);
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      for (int index = 0; index < 300; index++) env.send(venue, next_update(venue, random(NUM_SYMBOLS)));
    end
    env.step(200);
    if (env.venue.queued() == 0) tb_error("no venue beat was waiting when reset came");
    tb_info($sformatf("%0d egress beats before reset, egress_tvalid %0b, egress_tready %0b", env.beats.size(),
                      env.vif.egress_tvalid, env.vif.egress_tready));
    env.reset(5);
    env.wait_init();
    if (env.venue.queued() != 0) tb_error("venue beats survived the reset");
    env.step(5);

    // Registers are back at their reset values
    env.check_read(REG_HALT, 32'h0, 32'hFFFF);
    env.check_read(SHADOW_BASE + CFG_SHARE, 32'd14);
    env.check_read(REG_EPOCH, 32'h0);
    env.check_read(REG_OUT_SEQ_LO, 32'h0);
    env.check_read(REG_OUT_SEQ_HI, 32'h0);
    env.check_read(REG_GAP, 32'h0);
    env.check_read(REG_STATUS, 32'h1, 32'hF);
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      env.check_read(counter_address(venue, CNT_ACCEPTED_LO), 32'h0);
      env.check_read(counter_address(venue, CNT_DROPPED_LO), 32'h0);
      env.check_read(counter_address(venue, CNT_MAX_DEPTH), 32'h0);
    end

    // Normal traffic, with the output sequence numbers from zero
    env.egress.set_fixed(1'b1);
    beat_base = env.beats.size();
    accept_base = env.accepts.size();
    for (int index = 0; index < count; index++) begin
      env.send(index % NUM_VENUES, next_update(index % NUM_VENUES, (5000 + index) % NUM_SYMBOLS));
      env.step(3);
    end
    env.wait_beats(beat_base + count, 2000);
    env.step(200);
    if (env.beats.size() != beat_base + count)
      tb_error($sformatf("%0d beats after reset, expected %0d", env.beats.size() - beat_base, count));
    check_quote_beats(accept_base, beat_base, count, 0, 0);
    env.check_read(REG_OUT_SEQ_LO, 32'(count));
  endtask

  // Reset halfway through initialization, which must start the init ops over from symbol 0
  task reset_during_init();
    int waited;
    int beat_base;
    int accept_base;
    int unsigned symbols[4] = '{0, 17, NUM_SYMBOLS / 2 - 1, NUM_SYMBOLS - 1};
    wait_reset_end();
    env.step(NUM_SYMBOLS / 2);
    if (env.initialized) tb_error("initialization ended before the reset that should cut it off");
    env.reset(3);

    // Count the cycles until the venue ports open again
    waited = 0;
    while (!env.initialized) begin
      env.step();
      waited++;
    end
    tb_info($sformatf("initialization took %0d cycles after the second reset", waited));
    if (waited < NUM_SYMBOLS)
      tb_error($sformatf("initialization took %0d cycles, fewer than the %0d init ops", waited, NUM_SYMBOLS));
    env.check_read(REG_STATUS, 32'h1, 32'hF);

    // Rows on both sides of the cut must be empty apart from the new quote
    beat_base = env.beats.size();
    accept_base = env.accepts.size();
    foreach (symbols[index]) begin
      env.send(index, next_update(index, symbols[index]));
      env.step(40);
    end
    env.wait_beats(beat_base + 4, 1000);
    check_quote_beats(accept_base, beat_base, 4, 0, 0);
  endtask

  // A commit during initialization takes effect and starts no sweep
  task commit_during_init();
    int beat_base;
    int accept_base;
    wait_reset_end();
    env.write(SHADOW_BASE + CFG_VENUE_MASK, 32'h7FFF);
    env.write(REG_COMMIT, 32'h1);
    if (env.initialized) tb_error("the commit was not served during initialization");
    env.wait_init();
    env.step(5);
    env.check_read(REG_EPOCH, 32'h1);
    env.check_read(REG_STATUS, 32'h1, 32'hF);
    env.check_read(ACTIVE_BASE + CFG_VENUE_MASK, 32'h7FFF);

    // Publish from venue 3 only, because venue 15 is out of the mask
    beat_base = env.beats.size();
    accept_base = env.accepts.size();
    env.send(3, next_update(3, 60));
    env.wait_beats(beat_base + 1, 500);
    check_quote_beats(accept_base, beat_base, 1, 0, 1);
    env.send(15, next_update(15, 61));
    env.step(200);
    if (env.beats.size() != beat_base + 1)
      tb_error($sformatf("%0d beats after an update of a masked venue, expected none",
                         env.beats.size() - beat_base - 1));
    env.check_read(REG_STATUS, 32'h1, 32'hF);
  endtask

  // A beat on every venue from the first cycle after reset, accepted when initialization ends
  task first_cycle_venue();
    for (int round = 0; round < 2; round++) begin
      int beat_base;
      int accept_base;
      if (round == 0) begin
        wait_reset_end();
      end else begin
        env.step(50);
        env.reset(3);
      end
      beat_base = env.beats.size();
      accept_base = env.accepts.size();
      for (int venue = 0; venue < NUM_VENUES; venue++) env.send(venue, next_update(venue, 200 + 16 * round + venue));
      env.wait_init();
      env.step(2);
      if (env.accepts.size() != accept_base + NUM_VENUES) begin
        tb_error($sformatf("round %0d: %0d beats accepted in the first cycle, expected %0d", round,
                           env.accepts.size() - accept_base, NUM_VENUES));
        continue;
      end
      for (int index = accept_base; index < accept_base + NUM_VENUES; index++)
        if (env.accepts[index].cycle != 0)
          tb_error($sformatf("venue %0d beat accepted in cycle %0d, expected 0", env.accepts[index].venue,
                             env.accepts[index].cycle));
      env.wait_beats(beat_base + NUM_VENUES, 1000);
      check_quote_beats(accept_base, beat_base, NUM_VENUES, 0, 0);
      env.check_read(counter_address(0, CNT_ACCEPTED_LO), 32'h1);
      env.check_read(counter_address(15, CNT_ACCEPTED_LO), 32'h1);
    end
  endtask

  // Egress TREADY from the first cycle after reset, steady and then toggling
  task first_cycle_egress();
    for (int round = 0; round < 2; round++) begin
      int beat_base;
      int accept_base;
      env.egress.set_fixed(1'b0);
      if (round == 0) wait_reset_end();
      else env.reset(3);
      if (round == 0) env.egress.set_fixed(1'b1);
      else env.egress.set_random(50, 99);
      env.wait_init();
      env.step(30);
      beat_base = env.beats.size();
      accept_base = env.accepts.size();
      if (env.vif.egress_tvalid) tb_error("egress beat with no traffic after initialization");
      for (int venue = 0; venue < 4; venue++) env.send(venue, next_update(venue, 300 + 8 * round + venue));
      env.wait_beats(beat_base + 4, 1000);
      check_quote_beats(accept_base, beat_base, 4, 0, 0);
      env.step(20);
    end
  endtask

  // A control write in the first cycle after reset
  task first_cycle_axil_write();
    for (int round = 0; round < 2; round++) begin
      gz_axil_op op;
      bit [11:0] share2 = SHADOW_BASE + CFG_SHARE + 12'(4 * 2);
      if (round == 0) begin
        wait_reset_end();
      end else begin
        env.wait_init();
        env.step(20);
        env.reset(3);
      end
      op = env.queue_write(round == 0 ? share2 : REG_HALT, 32'h9);
      env.wait_access(op);
      tb_info($sformatf("round %0d: write accepted %0d cycles after it was offered, answered after %0d",
                        round, op.address_absolute - op.start_absolute, op.done_absolute - op.start_absolute));
      if (env.initialized) tb_error("the write was not served during initialization");
      if (round == 0) env.check_read(share2, 32'h9);
      else env.check_read(REG_HALT, 32'h9, 32'hFFFF);
      env.wait_init();
      env.step(5);
      env.check_read(REG_STATUS, 32'h1, 32'hF);
    end
  endtask

  // A control read in the first cycle after reset
  task first_cycle_axil_read();
    for (int round = 0; round < 2; round++) begin
      gz_axil_op op;
      if (round == 0) begin
        wait_reset_end();
      end else begin
        env.wait_init();
        env.step(20);
        env.reset(3);
      end
      op = env.queue_read(round == 0 ? REG_ID : REG_STATUS, 1'b1, round == 0 ? ID_VALUE : 32'h0);
      env.wait_access(op);
      tb_info($sformatf("round %0d: read accepted %0d cycles after it was offered, answered after %0d",
                        round, op.address_absolute - op.start_absolute, op.done_absolute - op.start_absolute));
      if (env.initialized) tb_error("the read was not served during initialization");
      env.wait_init();
    end
  endtask

  // Write and read offered together, late write data and slow response ready
  task axil_handshake();
    gz_axil_op write_op;
    gz_axil_op read_op;
    env.wait_init();

    // The write is accepted first and the read sees its value
    env.write(REG_HALT, 32'h0);
    write_op = env.queue_write(REG_HALT, 32'h00F0);
    write_op.start_with_next = 1'b1;
    read_op = env.queue_read(REG_HALT, 1'b1, 32'h00F0, 32'hFFFF);
    env.wait_access(write_op);
    env.wait_access(read_op);
    if (read_op.start_absolute != write_op.start_absolute) tb_error("read and write were not offered together");
    if (read_op.address_absolute <= write_op.address_absolute)
      tb_error($sformatf("read accepted in cycle %0d, write in cycle %0d", read_op.address_absolute,
                         write_op.address_absolute));

    // Write data three cycles after the address, response ready five cycles late
    write_op = env.queue_write(REG_HALT, 32'h0F00);
    write_op.data_delay = 3;
    write_op.ready_delay = 5;
    env.wait_access(write_op);
    read_op = env.queue_read(REG_HALT, 1'b1, 32'h0F00, 32'hFFFF);
    read_op.ready_delay = 4;
    env.wait_access(read_op);

    // Back-to-back reads with no gap
    for (int index = 0; index < 8; index++) env.check_read(REG_ID, ID_VALUE);
    env.write(REG_HALT, 32'h0);
  endtask

  // The watchdog ends a test that hangs
  task watchdog();
    env.expect_watchdog = 1'b1;
    env.wait_init();
    forever env.step();
  endtask
endclass
