// Stimulus and expectation reader

class gz_stim_reader;
  typedef struct {
    int cycle;
    bit random_mode;
    bit level;
    int unsigned percent;
    int unsigned seed;
  } ready_event_t;

  typedef struct {
    int cycle;
    longint unsigned delta;
  } jump_event_t;

  typedef struct {
    bit [11:0] address;
    bit [31:0] expected;
    bit [31:0] mask;
  } reg_check_t;

  longint unsigned time_start = 0;
  longint unsigned time_step = 1;
  int segments = 1;
  int reset_cycle[$];
  int reset_length[$];
  int end_cycle = -1;
  ready_event_t ready_events[$][$];
  jump_event_t jump_events[$][$];
  int beat_count;
  int access_count;

  bit exact;
  beat_t expected_beats[$];
  reg_check_t reg_checks[$];
  int rule_lines;

  string path;
  int line_number;

  function void fail(string message);
    tb_error($sformatf("%s line %0d: %s", path, line_number, message));
  endfunction

  function bit optional_token(string token);
    return token.len() > 0 && token.getc(0) != "#";
  endfunction

  // Split a line into words. Lines with optional words are split here,
  // because Verilator's $sscanf returns EOF when a line has fewer words than
  // the format, even after matching some of them.
  function void split_words(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int index = 0; index <= line.len(); index++) begin
      byte character = index < line.len() ? line.getc(index) : " ";
      if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
  endfunction

  function bit load_stim(string path, gz_venue_bfm venue_bfm, gz_axil_bfm axil_bfm);
    int fd;
    string line;
    string keyword;
    int last_cycle[NUM_VENUES];
    int segment_last_cycle;
    bit ended;
    ready_event_t no_ready[$];
    jump_event_t no_jump[$];
    this.path = path;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot read %s", path));
      return 0;
    end
    foreach (last_cycle[venue]) last_cycle[venue] = -1;
    segment_last_cycle = 0;
    ready_events.push_back(no_ready);
    jump_events.push_back(no_jump);
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      int count;
      int cycle;
      line_number++;
      keyword = "";
      count = $sscanf(line, "%s", keyword);
      if (count < 1 || keyword.len() == 0 || keyword.getc(0) == "#") continue;
      if (ended) begin
        fail("event after END");
        continue;
      end
      if (keyword == "TIME") begin
        longint unsigned start;
        longint unsigned step;
        if ($sscanf(line, "%s %d %d", keyword, start, step) != 3) fail("bad TIME line");
        time_start = start;
        time_step = step;
        continue;
      end
      if ($sscanf(line, "%s %d", keyword, cycle) != 2) begin
        fail($sformatf("cannot read the cycle of %s", keyword));
        continue;
      end
      if (cycle < 0) begin
        fail("event before cycle 0");
        continue;
      end
      if (cycle < segment_last_cycle && keyword != "BEAT") fail("events out of cycle order");
      if (keyword == "BEAT") begin
        int venue;
        record_t record;
        if ($sscanf(line, "%s %d %d %h", keyword, cycle, venue, record) != 4 || venue < 0
            || venue >= NUM_VENUES) begin
          fail("bad BEAT line");
          continue;
        end
        if (cycle <= last_cycle[venue]) fail("two beats of one venue out of order or in one cycle");
        last_cycle[venue] = cycle;
        venue_bfm.push(venue, segments - 1, cycle, record);
        beat_count++;
      end else if (keyword == "WRITE" || keyword == "READ") begin
        gz_axil_op op;
        string words[$];
        string address_text;
        string data_text;
        string token4;
        string token5;
        split_words(line, words);
        if (words.size() < 4) begin
          fail($sformatf("bad %s line", keyword));
          continue;
        end
        address_text = words[2];
        data_text = words[3];
        token4 = words.size() > 4 ? words[4] : "";
        token5 = words.size() > 5 ? words[5] : "";
        op = new();
        op.is_write = keyword == "WRITE";
        op.segment = segments - 1;
        op.cycle = cycle;
        op.address = 12'(address_text.atohex());
        if (op.is_write) op.data = data_text.atohex();
        else begin
          op.check_data = 1'b1;
          op.expected_data = data_text.atohex();
        end
        if (optional_token(token4)) begin
          if (token4 == "SLVERR") op.expected_resp = RESP_SLVERR;
          else if (op.is_write) op.strobe = 4'(token4.atohex());
          else op.mask = token4.atohex();
          if (optional_token(token5)) begin
            if (token5 == "SLVERR") op.expected_resp = RESP_SLVERR;
            else fail($sformatf("unexpected word %s", token5));
          end
        end
        axil_bfm.push(op);
        access_count++;
      end else if (keyword == "READY") begin
        ready_event_t event_item;
        int level;
        if ($sscanf(line, "%s %d %d", keyword, cycle, level) != 3) fail("bad READY line");
        event_item.cycle = cycle;
        event_item.random_mode = 1'b0;
        event_item.level = level != 0;
        ready_events[segments-1].push_back(event_item);
      end else if (keyword == "READYRAND") begin
        ready_event_t event_item;
        int percent;
        int unsigned seed;
        if ($sscanf(line, "%s %d %d %d", keyword, cycle, percent, seed) != 4) fail("bad READYRAND line");
        event_item.cycle = cycle;
        event_item.random_mode = 1'b1;
        event_item.percent = percent;
        event_item.seed = seed;
        ready_events[segments-1].push_back(event_item);
      end else if (keyword == "JUMP") begin
        jump_event_t jump;
        longint unsigned delta;
        if ($sscanf(line, "%s %d %d", keyword, cycle, delta) != 3) fail("bad JUMP line");
        jump.cycle = cycle;
        jump.delta = delta;
        jump_events[segments-1].push_back(jump);
      end else if (keyword == "RESET") begin
        int length;
        if ($sscanf(line, "%s %d %d", keyword, cycle, length) != 3 || length < 1) fail("bad RESET line");
        foreach (last_cycle[venue])
          if (last_cycle[venue] > cycle) fail("beat after the RESET cycle in the same segment");
        reset_cycle.push_back(cycle);
        reset_length.push_back(length);
        segments++;
        ready_events.push_back(no_ready);
        jump_events.push_back(no_jump);
        foreach (last_cycle[venue]) last_cycle[venue] = -1;
        segment_last_cycle = 0;
        continue;
      end else if (keyword == "END") begin
        foreach (last_cycle[venue]) if (last_cycle[venue] > cycle) fail("beat after END");
        end_cycle = cycle;
        ended = 1'b1;
      end else begin
        fail($sformatf("unknown event %s", keyword));
      end
      if (keyword != "BEAT") segment_last_cycle = cycle;
    end
    $fclose(fd);
    if (!ended) begin
      tb_error($sformatf("%s has no END line", path));
      return 0;
    end
    return 1;
  endfunction

  function bit load_expect(string path);
    int fd;
    string line;
    string keyword;
    this.path = path;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot read %s", path));
      return 0;
    end
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      int count;
      line_number++;
      keyword = "";
      count = $sscanf(line, "%s", keyword);
      if (count < 1 || keyword.len() == 0 || keyword.getc(0) == "#") continue;
      if (keyword == "MODE") begin
        string mode;
        void'($sscanf(line, "%s %s", keyword, mode));
        if (mode == "exact") exact = 1'b1;
        else if (mode == "rules") exact = 1'b0;
        else fail($sformatf("unknown mode %s", mode));
      end else if (keyword == "BEAT") begin
        beat_t beat;
        string text;
        beat = '0;
        if ($sscanf(line, "%s %s", keyword, text) != 2 || text.len() != BEAT_DIGITS) begin
          fail($sformatf("a beat must have %0d hex digits", BEAT_DIGITS));
          continue;
        end
        void'($sscanf(text, "%h", beat));
        expected_beats.push_back(beat);
      end else if (keyword == "REG") begin
        reg_check_t check;
        string words[$];
        string address_text;
        string expected_text;
        string mask_text;
        split_words(line, words);
        if (words.size() < 3) begin
          fail("bad REG line");
          continue;
        end
        address_text = words[1];
        expected_text = words[2];
        mask_text = words.size() > 3 ? words[3] : "";
        check.address = 12'(address_text.atohex());
        check.expected = expected_text.atohex();
        check.mask = optional_token(mask_text) ? mask_text.atohex() : 32'hFFFF_FFFF;
        reg_checks.push_back(check);
      end else if (keyword == "CHECK" || keyword == "BASELINE") begin
        // Rules for the checker script, not for the testbench
        rule_lines++;
      end else begin
        fail($sformatf("unknown line %s", keyword));
      end
    end
    $fclose(fd);
    return 1;
  endfunction
endclass
