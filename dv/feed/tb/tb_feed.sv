// Feed handler top-level testbench

module tb_feed;
  import gz_feed_tb_pkg::*;

  localparam int INPUTS = 3;
  localparam int REQUEST_BYTES = 62;
  localparam int MESSAGE_BYTES = 64;
  localparam int MAX_PAYLOAD = 1518 - 14 - 20 - 8;

  logic clk = 1'b0;
  logic rst_n;
  logic [63:0] time_ns;

  always #1ns clk = ~clk;

  // Frame inputs
  logic [INPUTS-1:0] in_tvalid;
  logic [INPUTS-1:0] in_tready;
  logic [INPUTS-1:0][63:0] in_tdata;
  logic [INPUTS-1:0][7:0] in_tkeep;
  logic [INPUTS-1:0] in_tlast;
  logic [INPUTS-1:0] in_tuser;

  // Request port
  logic request_tvalid;
  logic request_tready;
  logic [63:0] request_tdata;
  logic [7:0] request_tkeep;
  logic request_tlast;

  // Egress
  logic egress_tvalid;
  logic egress_tready;
  logic [511:0] egress_tdata;
  logic [63:0] egress_tkeep;
  logic egress_tlast;
  logic [147:0] egress_tuser;

  // Control port
  logic [11:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [11:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;

  gz_feed_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .s_line_a_tvalid(in_tvalid[0]),
      .s_line_a_tready(in_tready[0]),
      .s_line_a_tdata(in_tdata[0]),
      .s_line_a_tkeep(in_tkeep[0]),
      .s_line_a_tlast(in_tlast[0]),
      .s_line_a_tuser(in_tuser[0]),
      .s_line_b_tvalid(in_tvalid[1]),
      .s_line_b_tready(in_tready[1]),
      .s_line_b_tdata(in_tdata[1]),
      .s_line_b_tkeep(in_tkeep[1]),
      .s_line_b_tlast(in_tlast[1]),
      .s_line_b_tuser(in_tuser[1]),
      .s_recovery_tvalid(in_tvalid[2]),
      .s_recovery_tready(in_tready[2]),
      .s_recovery_tdata(in_tdata[2]),
      .s_recovery_tkeep(in_tkeep[2]),
      .s_recovery_tlast(in_tlast[2]),
      .s_recovery_tuser(in_tuser[2]),
      .m_request_tvalid(request_tvalid),
      .m_request_tready(request_tready),
      .m_request_tdata(request_tdata),
      .m_request_tkeep(request_tkeep),
      .m_request_tlast(request_tlast),
      .m_egress_tvalid(egress_tvalid),
      .m_egress_tready(egress_tready),
      .m_egress_tdata(egress_tdata),
      .m_egress_tkeep(egress_tkeep),
      .m_egress_tlast(egress_tlast),
      .m_egress_tuser(egress_tuser),
      .s_axil_awaddr(awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .irq(irq)
  );

  // Case settings
  string test_name;
  int time_step = 2;
  longint watchdog_cycles = 200000;
  int settle_cycles = 400;
  int done_at_end;
  bit done_script;
  logic [63:0] done_at;
  logic [63:0] time_start = 64'd1000;
  longint backlog_release = -1;
  int latency_goal = -1;
  string egress_mode = "ready";
  int egress_first;
  int egress_second;
  string request_mode = "ready";
  int request_first;
  int request_second;
  string server_mode = "never";
  int server_delay;
  int server_per_packet = 1;
  int server_fraction = 100;
  int server_impair;
  int impaired_frames;
  longint align_cycle[longint unsigned];
  logic [79:0] session;
  int max_request = 512;
  feed_network template_network;
  feed_network server_network;
  logic [511:0] message_data[longint unsigned];
  int message_length[longint unsigned];

  // Register accesses
  typedef struct {
    longint cycle;
    logic [11:0] address;
    logic [31:0] data;
    logic [1:0] response;
  } write_t;

  write_t setup_writes[$];
  write_t timed_writes[$];

  // Control-port script, run beside the traffic
  class script_step;
    longint cycle;
    string kind;
    logic [31:0] argument[5];
    string tag;
  endclass

  script_step steps[$];
  bit script_done;
  string counter_names[$];
  logic [11:0] counter_addresses[$];
  string register_names[$];
  logic [11:0] register_addresses[$];

  // Run state
  feed_frame_bfm bfm[INPUTS];
  longint cycle;
  longint run_cycle;
  bit running;
  bit finished;
  int beats_seen;
  int requests_seen;
  int answers_sent;
  int end_seen;
  int phase;
  bit strict_reset;
  bit ports_ready;
  int reset_faults;
  longint last_write_accept;

  // Frame ends and egress beats, for the latency and rate figures
  longint frame_end_cycle[longint];
  longint beat_cycles[$];
  longint valid_since;
  longint latency_worst = -1;
  longint latency_total;
  int latency_count;
  int message_beats;
  longint first_message_cycle = -1;
  longint last_message_cycle;
  int backlog_beats;
  longint backlog_first = -1;
  longint backlog_last;

  function automatic longint frame_key(int source, logic [63:0] stamp);
    return longint'(stamp) * 4 + longint'(source);
  endfunction
  logic [63:0] egress_reached;
  bit egress_any;
  bit axil_busy;
  bit axil_dead;
  bit hold_reset;
  int reset_edges;
  int frame_bytes_expected;
  int recovery_frames;

  // Stimulus reader
  task automatic read_case(string path);
    int fd;
    string line;
    string key;
    feed_frame frame;
    int frame_count[INPUTS];
    int words_left;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open case file %s", path));
      return;
    end
    template_network = new();
    server_network = new();
    frame = null;
    words_left = 0;
    foreach (frame_count[index]) frame_count[index] = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key == "D") begin
        logic [63:0] word;
        void'($sscanf(line, "D %h", word));
        for (int lane = 0; lane < 8 && frame.data.size() < frame_bytes_expected; lane++) begin
          frame.data.push_back(word[lane*8+:8]);
        end
        words_left--;
        if (words_left == 0 && frame.trigger >= 0) triggered.push_back(frame);
        else if (words_left == 0) bfm[frame.source].add(frame);
      end else if (key == "FRAME") begin
        int source;
        longint start;
        int tuser;
        int bytes;
        int keep_bad;
        int frame_phase = 0;
        int trigger = -1;
        void'($sscanf(line, "FRAME %d %d %d %d %d %d %d", source, start, tuser, bytes, keep_bad, frame_phase,
                      trigger));
        frame = new();
        frame.source = source;
        frame.phase = frame_phase;
        frame.index = frame_count[0] + frame_count[1] + frame_count[2];
        frame_count[source]++;
        frame.cycle = start;
        frame.tuser = tuser[0];
        frame.keep_bad = keep_bad[0];
        frame.trigger = trigger;
        frame_bytes_expected = bytes;
        words_left = (bytes + 7) / 8;
      end else if (key == "MSG") begin
        logic [63:0] seq;
        int length;
        logic [511:0] data;
        void'($sscanf(line, "MSG %h %d %h", seq, length, data));
        message_data[seq] = data;
        message_length[seq] = length;
      end else if (key == "WRITE" || key == "AT") begin
        write_t write;
        int response;
        if (key == "WRITE") begin
          void'($sscanf(line, "WRITE %h %h %d", write.address, write.data, response));
          write.cycle = -1;
          write.response = 2'(response);
          setup_writes.push_back(write);
        end else begin
          void'($sscanf(line, "AT %d %h %h %d", write.cycle, write.address, write.data, response));
          write.response = 2'(response);
          timed_writes.push_back(write);
        end
      end else if (key == "COUNTER" || key == "REGISTER") begin
        string name;
        logic [11:0] address;
        void'($sscanf(line, "%s %s %h", key, name, address));
        if (key == "COUNTER") begin
          counter_names.push_back(name);
          counter_addresses.push_back(address);
        end else begin
          register_names.push_back(name);
          register_addresses.push_back(address);
        end
      end else if (key == "TIME_STEP") begin
        void'($sscanf(line, "TIME_STEP %d", time_step));
      end else if (key == "WATCHDOG") begin
        void'($sscanf(line, "WATCHDOG %d", watchdog_cycles));
      end else if (key == "SETTLE") begin
        void'($sscanf(line, "SETTLE %d", settle_cycles));
      end else if (key == "DONE_END") begin
        void'($sscanf(line, "DONE_END %d", done_at_end));
      end else if (key == "DONE_SCRIPT") begin
        done_script = 1'b1;
      end else if (key == "TIME_START") begin
        void'($sscanf(line, "TIME_START %h", time_start));
      end else if (key == "LATENCY_GOAL") begin
        void'($sscanf(line, "LATENCY_GOAL %d", latency_goal));
      end else if (key == "BACKLOG") begin
        void'($sscanf(line, "BACKLOG %d", backlog_release));
      end else if (key == "OP") begin
        script_step step = new();
        void'($sscanf(line, "OP %d %s %h %h %h %h %h %s", step.cycle, step.kind, step.argument[0],
                      step.argument[1], step.argument[2], step.argument[3], step.argument[4], step.tag));
        steps.push_back(step);
      end else if (key == "DONE_AT") begin
        void'($sscanf(line, "DONE_AT %h", done_at));
      end else if (key == "EGRESS") begin
        void'($sscanf(line, "EGRESS %s %d %d", egress_mode, egress_first, egress_second));
      end else if (key == "REQUEST_READY") begin
        void'($sscanf(line, "REQUEST_READY %s %d %d", request_mode, request_first, request_second));
      end else if (key == "SERVER") begin
        void'($sscanf(line, "SERVER %s %d %d %d", server_mode, server_delay, server_per_packet,
                      server_fraction));
      end else if (key == "SERVER_IMPAIR") begin
        void'($sscanf(line, "SERVER_IMPAIR %d", server_impair));
      end else if (key == "ALIGN") begin
        logic [63:0] seq;
        longint at;
        void'($sscanf(line, "ALIGN %h %d", seq, at));
        align_cycle[seq] = at;
      end else if (key == "SERVER_NET") begin
        void'($sscanf(line, "SERVER_NET %h %h %h %h %h %h", server_network.destination_mac,
                      server_network.source_mac, server_network.source_address,
                      server_network.destination_address, server_network.source_port,
                      server_network.destination_port));
      end else if (key == "SESSION") begin
        void'($sscanf(line, "SESSION %h", session));
      end else if (key == "TEMPLATE") begin
        void'($sscanf(line, "TEMPLATE %h %h %h %h %h %h %h %h", template_network.destination_mac,
                      template_network.source_mac, template_network.source_address,
                      template_network.destination_address, template_network.source_port,
                      template_network.destination_port, template_network.type_of_service,
                      template_network.time_to_live));
      end else if (key == "MAX_REQUEST") begin
        void'($sscanf(line, "MAX_REQUEST %h", max_request));
      end else if (key == "END") begin
        break;
      end else begin
        tb_fail($sformatf("case line not understood: %s", line));
      end
    end
    $fclose(fd);
    server_network.type_of_service = 8'h00;
    server_network.time_to_live = 8'd64;
    answers_sent = 0;
    recovery_frames = 0;
    impaired_frames = 0;
    tb_note($sformatf("case %s: %0d frames on A, %0d on B, %0d messages, server %s", path, frame_count[0],
                      frame_count[1], message_data.num(), server_mode));
  endtask

  // Good frame of a heartbeat, which would count as DISABLED if it were received
  function automatic feed_frame reset_frame(int source);
    byte unsigned payload[$];
    feed_frame frame = new();
    feed_network network = new();
    network.destination_mac = 48'h01005E000001;
    network.source_mac = 48'h02AABBCCDD09;
    network.source_address = 32'h0A000009;
    network.destination_address = 32'hE0000001;
    network.source_port = 16'd30000;
    network.destination_port = 16'd26400;
    network.type_of_service = 8'h00;
    network.time_to_live = 8'd64;
    put(payload, session, 10);
    put(payload, 80'd1, 8);
    put(payload, 80'd0, 2);
    build_frame(network, payload, frame.data);
    frame.source = source;
    frame.index = -1;
    frame.cycle = -1;
    return frame;
  endfunction

  // Control port master
  // Once an access has timed out, later ones return unknown at once, so a silent
  // control port fails the run once instead of once for every register.
  // BREADY and RREADY stay high between accesses. One process assigning a
  // signal twice in a time step (low at the end of one access, high at the
  // start of the next) kept the first value in the other simulator.
  task automatic axil_write(input logic [11:0] address, input logic [31:0] data, output logic [1:0] response);
    axil_write_strobe(address, data, 4'hF, response);
  endtask

  task automatic axil_write_strobe(input logic [11:0] address, input logic [31:0] data, input logic [3:0] strobe,
                                   output logic [1:0] response);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    longint waited = 0;
    if (axil_dead) begin
      response = 2'bxx;
      return;
    end
    axil_busy = 1'b1;
    awaddr <= address;
    wdata <= data;
    wstrb <= strobe;
    awvalid <= 1'b1;
    wvalid <= 1'b1;
    bready <= 1'b1;
    forever begin
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (awvalid && awready || wvalid && wready) last_write_accept = run_cycle;
      if (bvalid && bready) begin
        response = bresp;
        if (!(address_done && data_done)) tb_fail($sformatf("write 0x%03h: response before the handshakes", address));
        break;
      end
      if (++waited > 1000) begin
        tb_fail($sformatf("write 0x%03h: no response within 1000 cycles", address));
        axil_dead = 1'b1;
        response = 2'bxx;
        awvalid <= 1'b0;
        wvalid <= 1'b0;
        break;
      end
    end
    axil_busy = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] address, output logic [31:0] data, output logic [1:0] response);
    longint waited = 0;
    if (axil_dead) begin
      data = 'x;
      response = 2'bxx;
      return;
    end
    axil_busy = 1'b1;
    araddr <= address;
    arvalid <= 1'b1;
    rready <= 1'b1;
    forever begin
      @(posedge clk);
      if (arvalid && arready) arvalid <= 1'b0;
      if (rvalid && rready) begin
        data = rdata;
        response = rresp;
        break;
      end
      if (++waited > 1000) begin
        tb_fail($sformatf("read 0x%03h: no response within 1000 cycles", address));
        axil_dead = 1'b1;
        data = 'x;
        response = 2'bxx;
        arvalid <= 1'b0;
        break;
      end
    end
    axil_busy = 1'b0;
  endtask

  task automatic write_logged(write_t write);
    logic [1:0] response;
    axil_write(write.address, write.data, response);
    $fdisplay(observed_fd, "WRITE %0d %03h %08h %0d %0d", run_cycle, write.address, write.data, response,
              last_write_accept);
    if (response !== write.response && !axil_dead) begin
      tb_fail($sformatf("write 0x%03h = 0x%08h: response %0d, expected %0d", write.address, write.data,
                        response, write.response));
    end
  endtask

  // Frame inputs and time
  // The first edge of reset is the one that clears the design's flops, so the
  // reset-time checks of its outputs start at the second.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !hold_reset;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    time_ns <= time_ns + 64'(time_step);
    if (running) run_cycle <= run_cycle + 1;
    for (int source = 0; source < INPUTS; source++) begin
      feed_frame started;
      if (!rst_n && reset_edges > 1 && in_tready[source] !== 1'b0) begin
        tb_fail($sformatf("input %0d: TREADY not low during reset", source));
      end
      started = bfm[source].step(run_cycle, !rst_n, hold_reset, in_tready[source]);
      if (started != null && started.index >= 0) begin
        $fdisplay(observed_fd, "FRAME_START %0d %0d %0d %h", source, started.index, run_cycle + 1,
                  time_ns + 64'(time_step));
        frame_end_cycle[frame_key(source, time_ns + 64'(time_step))] = run_cycle + longint'(started.beats());
      end
      in_tvalid[source] <= bfm[source].tvalid;
      in_tdata[source] <= bfm[source].tdata;
      in_tkeep[source] <= bfm[source].tkeep;
      in_tlast[source] <= bfm[source].tlast;
      in_tuser[source] <= bfm[source].tuser;
    end
  end

  // No port takes a transfer in any cycle with rst_n low, the first included
  always @(posedge clk) begin
    if (strict_reset && !rst_n) begin
      if (in_tready !== '0 || awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 || bvalid !== 1'b0
          || rvalid !== 1'b0 || egress_tvalid !== 1'b0 || request_tvalid !== 1'b0) begin
        reset_faults++;
        if (reset_faults <= 5) begin
          tb_fail($sformatf({"a port is ready or valid with rst_n low, cycle %0d: TREADY %b, AWREADY %b, ",
                             "WREADY %b, ARREADY %b, BVALID %b, RVALID %b, egress TVALID %b, request TVALID %b"},
                            cycle, in_tready, awready, wready, arready, bvalid, rvalid, egress_tvalid,
                            request_tvalid));
        end
      end
    end
  end

  // Latency of each frame's first message delivered, and the egress rates
  function automatic void measure_beat(logic [1:0] kind, logic [1:0] source, logic [63:0] stamp,
                                       longint first_valid);
    longint key = frame_key(int'(source), stamp);
    if (kind == 2'd0 && source < 2'd2 && frame_end_cycle.exists(key)) begin
      longint end_cycle = frame_end_cycle[key];
      longint latency;
      int ahead = 0;
      for (int position = beat_cycles.size() - 1; position >= 0 && beat_cycles[position] > end_cycle; position--) begin
        ahead++;
      end
      latency = first_valid - end_cycle - longint'(ahead);
      latency_worst = latency > latency_worst ? latency : latency_worst;
      latency_total += latency;
      latency_count++;
      frame_end_cycle.delete(key);
    end
    if (kind == 2'd0) begin
      message_beats++;
      if (first_message_cycle < 0) first_message_cycle = run_cycle;
      last_message_cycle = run_cycle;
    end
    if (backlog_release >= 0 && run_cycle >= backlog_release) begin
      backlog_beats++;
      if (backlog_first < 0) backlog_first = run_cycle;
      backlog_last = run_cycle;
    end
    beat_cycles.push_back(run_cycle);
  endfunction

  // Edges of irq
  logic irq_seen;

  always @(posedge clk) begin
    if (rst_n && irq !== irq_seen && observed_fd != 0) $fdisplay(observed_fd, "IRQ_EDGE %0d %b", run_cycle, irq);
    irq_seen <= irq;
  end

  // Egress sink
  logic egress_held;
  logic [511:0] held_tdata;
  logic [63:0] held_tkeep;
  logic [147:0] held_tuser;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (egress_tvalid === 1'b1 && reset_edges > 1) tb_fail("egress TVALID high during reset");
      egress_held <= 1'b0;
    end else begin
      if (egress_held && (egress_tvalid !== 1'b1 || egress_tdata !== held_tdata || egress_tkeep !== held_tkeep
                          || egress_tuser !== held_tuser)) begin
        tb_fail($sformatf("egress beat changed or withdrawn before it was taken, cycle %0d", run_cycle));
      end
      if (egress_tvalid === 1'b1 && !egress_held) valid_since = run_cycle;
      egress_held <= egress_tvalid === 1'b1 && !egress_tready;
      held_tdata <= egress_tdata;
      held_tkeep <= egress_tkeep;
      held_tuser <= egress_tuser;
      if (egress_tvalid === 1'b1 && egress_tready) begin
        logic [1:0] kind;
        logic [63:0] seq;
        logic [15:0] count;
        kind = egress_tuser[1:0];
        seq = egress_tuser[67:4];
        count = egress_tuser[83:68];
        if ($isunknown({egress_tuser, egress_tkeep, egress_tlast})) begin
          tb_fail($sformatf("egress beat with unknown bits at cycle %0d", run_cycle));
        end
        if (egress_tlast !== 1'b1) tb_fail($sformatf("egress TLAST low at cycle %0d", run_cycle));
        $fdisplay(observed_fd, "BEAT %0d %0d %0d %h %0d %h %h %h %0d", run_cycle, kind, egress_tuser[3:2], seq,
                  count, egress_tuser[147:84], egress_tkeep, egress_tdata, valid_since);
        measure_beat(kind, egress_tuser[3:2], egress_tuser[147:84], valid_since);
        beats_seen++;
        if (kind == 2'd2) end_seen++;
        egress_reached = seq + 64'(count);
        egress_any = 1'b1;
      end
    end
  end

  // Egress ready pattern
  always @(posedge clk) begin
    logic ready;
    case (egress_mode)
      "random": ready = ($urandom_range(99) >= egress_first);
      "period": ready = (run_cycle % (egress_first + egress_second)) >= egress_first;
      "window": ready = !(run_cycle + 1 >= egress_first && run_cycle + 1 < egress_second);
      default: ready = 1'b1;
    endcase
    egress_tready <= ports_ready ? 1'b1 : rst_n ? ready : 1'b0;
  end

  // Request port ready pattern
  always @(posedge clk) begin
    logic ready;
    case (request_mode)
      "random": ready = ($urandom_range(99) >= request_first);
      "never": ready = 1'b0;
      "window": ready = !(run_cycle + 1 >= request_first && run_cycle + 1 < request_second);
      default: ready = 1'b1;
    endcase
    request_tready <= ports_ready ? 1'b1 : ready;
  end

  // Request sink and parser
  byte unsigned request_bytes[$];
  int request_beat;
  logic request_held;
  logic [63:0] request_held_data;
  logic [7:0] request_held_keep;
  logic request_held_last;
  longint request_start_cycle;

  typedef struct {
    longint cycle;
    logic [63:0] first;
    int count;
  } request_t;

  request_t pending_answers[$];

  // Frames that the case sends a number of cycles after a given request frame starts
  feed_frame triggered[$];
  int requests_started;

  function automatic void release_triggered(int request);
    feed_frame waiting[$];
    foreach (triggered[index]) begin
      if (triggered[index].trigger == request) begin
        triggered[index].cycle += run_cycle;
        bfm[triggered[index].source].add(triggered[index]);
      end else begin
        waiting.push_back(triggered[index]);
      end
    end
    triggered = waiting;
  endfunction

  function automatic void check_request();
    byte unsigned expected[$];
    logic [63:0] first;
    logic [15:0] count;
    request_t answer;
    put(expected, 80'(template_network.destination_mac), 6);
    put(expected, 80'(template_network.source_mac), 6);
    put(expected, 80'h0800, 2);
    put(expected, 80'h45, 1);
    put(expected, 80'(template_network.type_of_service), 1);
    put(expected, 80'd48, 2);
    put(expected, 80'h0, 2);
    put(expected, 80'h4000, 2);
    put(expected, 80'(template_network.time_to_live), 1);
    put(expected, 80'd17, 1);
    put(expected, 80'h0, 2);
    put(expected, 80'(template_network.source_address), 4);
    put(expected, 80'(template_network.destination_address), 4);
    put(expected, 80'(template_network.source_port), 2);
    put(expected, 80'(template_network.destination_port), 2);
    put(expected, 80'd28, 2);
    put(expected, 80'h0, 2);
    put(expected, session, 10);
    if (request_bytes.size() != REQUEST_BYTES) begin
      tb_fail($sformatf("request frame of %0d bytes at cycle %0d", request_bytes.size(), run_cycle));
      return;
    end
    for (int index = 0; index < 52; index++) begin
      if (index == 24 || index == 25) continue;
      if (request_bytes[index] != expected[index]) begin
        tb_fail($sformatf("request byte %0d is 0x%02h, expected 0x%02h", index, request_bytes[index],
                          expected[index]));
      end
    end
    if (ones_sum(request_bytes, 14, 20) != 16'hFFFF) begin
      tb_fail($sformatf("request IPv4 header checksum 0x%02h%02h is wrong", request_bytes[24], request_bytes[25]));
    end
    for (int index = 0; index < 8; index++) first = {first[55:0], request_bytes[52+index]};
    count = {request_bytes[60], request_bytes[61]};
    if (count == 0 || count > max_request) tb_fail($sformatf("request count %0d", count));
    $fdisplay(observed_fd, "REQUEST %0d %h %0d", request_start_cycle, first, count);
    requests_seen++;
    answer.cycle = run_cycle;
    answer.first = first;
    answer.count = count;
    pending_answers.push_back(answer);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (request_tvalid === 1'b1 && reset_edges > 1) tb_fail("request TVALID high during reset");
      request_bytes.delete();
      request_beat <= 0;
      request_held <= 1'b0;
    end else begin
      if (request_held && (request_tvalid !== 1'b1 || request_tdata !== request_held_data
                           || request_tkeep !== request_held_keep || request_tlast !== request_held_last)) begin
        tb_fail($sformatf("request beat changed or withdrawn before it was taken, cycle %0d", run_cycle));
      end
      request_held <= request_tvalid === 1'b1 && !request_tready;
      request_held_data <= request_tdata;
      request_held_keep <= request_tkeep;
      request_held_last <= request_tlast;
      if (request_tvalid === 1'b1 && request_tready) begin
        automatic int beat = request_beat;
        automatic logic [7:0] keep_expected = (beat == 7) ? 8'h3F : 8'hFF;
        if (beat == 0) begin
          request_start_cycle = run_cycle;
          release_triggered(requests_started++);
        end
        if (request_tkeep !== keep_expected || request_tlast !== (beat == 7)) begin
          tb_fail($sformatf("request beat %0d: TKEEP %h TLAST %b", beat, request_tkeep, request_tlast));
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (request_tkeep[lane]) request_bytes.push_back(request_tdata[lane*8+:8]);
        end
        if (request_tlast === 1'b1) begin
          check_request();
          request_bytes.delete();
          request_beat <= 0;
        end else begin
          request_beat <= beat + 1;
        end
      end
    end
  end

  // Retransmission server
  // Its frames are numbered apart from the case's own recovery frames.
  localparam int SERVER_INDEX = 1 << 20;
  localparam int IMPAIR_INDEX = 1 << 21;

  request_t held_answers[$];

  // Impairments of an answer frame, one for each drop verdict that a frame's
  // bytes can cause, in turn
  typedef enum int {
    IMPAIR_MAC_ERROR,
    IMPAIR_LENGTH,
    IMPAIR_PROTOCOL,
    IMPAIR_VERSION,
    IMPAIR_HEADER_CHECKSUM,
    IMPAIR_FRAGMENT,
    IMPAIR_ADDRESS,
    IMPAIR_PORT,
    IMPAIR_UDP_LENGTH,
    IMPAIR_UDP_CHECKSUM,
    IMPAIR_SHORT,
    IMPAIR_SESSION,
    IMPAIR_KINDS
  } impair_e;

  // Recompute the IPv4 header checksum
  function automatic void header_checksum(ref byte unsigned data[$]);
    logic [15:0] sum;
    data[24] = 8'h00;
    data[25] = 8'h00;
    sum = ~ones_sum(data, 14, 20);
    data[24] = sum[15:8];
    data[25] = sum[7:0];
  endfunction

  // A UDP checksum field that is not zero and does not match the datagram
  function automatic void wrong_udp_checksum(ref byte unsigned data[$]);
    byte unsigned pseudo[$];
    int udp_length = {data[38], data[39]};
    logic [15:0] sum;
    for (int index = 26; index < 34; index++) pseudo.push_back(data[index]);
    put(pseudo, 80'h0011, 2);
    put(pseudo, 80'(udp_length), 2);
    for (int index = 0; index < udp_length; index++) begin
      pseudo.push_back((index == 6 || index == 7) ? 8'h00 : data[34+index]);
    end
    sum = ~ones_sum(pseudo, 0, pseudo.size());
    sum = (sum == 16'h0000) ? 16'hFFFF : sum;
    sum = ((sum ^ 16'h0101) == 16'h0000) ? 16'h0101 : sum ^ 16'h0101;
    data[40] = sum[15:8];
    data[41] = sum[7:0];
  endfunction

  // Send an impaired copy of an answer ahead of it
  function automatic void send_impaired(ref byte unsigned payload[$], input longint at);
    impair_e kind = impair_e'(impaired_frames % int'(IMPAIR_KINDS));
    feed_frame frame = new();
    byte unsigned changed[$];
    frame.source = 2;
    frame.index = IMPAIR_INDEX + impaired_frames++;
    frame.cycle = at;
    changed = payload;
    if (kind == IMPAIR_SHORT) changed = payload[0:11];
    if (kind == IMPAIR_SESSION) changed[0] = changed[0] ^ 8'hFF;
    build_frame(server_network, changed, frame.data);
    case (kind)
      IMPAIR_MAC_ERROR: frame.tuser = 1'b1;
      IMPAIR_LENGTH: frame.keep_bad = 1'b1;
      IMPAIR_PROTOCOL: frame.data[13] = 8'hDD;
      IMPAIR_VERSION: frame.data[14] = 8'h65;
      IMPAIR_HEADER_CHECKSUM: frame.data[24] = frame.data[24] ^ 8'h5A;
      IMPAIR_FRAGMENT: begin
        frame.data[20] = 8'h20;
        header_checksum(frame.data);
      end
      IMPAIR_ADDRESS: begin
        frame.data[33] = frame.data[33] ^ 8'h01;
        header_checksum(frame.data);
      end
      IMPAIR_PORT: frame.data[37] = frame.data[37] ^ 8'h01;
      IMPAIR_UDP_LENGTH: {frame.data[38], frame.data[39]} = {frame.data[38], frame.data[39]} + 16'd2;
      IMPAIR_UDP_CHECKSUM: wrong_udp_checksum(frame.data);
      default: ;
    endcase
    bfm[2].add(frame);
    $fdisplay(observed_fd, "IMPAIRED %0d %s", frame.index, kind.name());
  endfunction

  function automatic void answer(request_t request, longint at);
    longint first = request.first;
    longint stop = request.first + request.count;
    if (server_mode == "never") return;
    if (server_mode == "partial") begin
      longint part = (longint'(request.count) * server_fraction + 99) / 100;
      stop = first + (part < 1 ? 1 : part);
    end
    if (server_mode == "replay") begin
      foreach (message_length[seq]) stop = seq + 1;
    end
    if (server_mode == "tail") begin
      longint part = (longint'(request.count) * server_fraction + 99) / 100;
      first = stop - (part < 1 ? 1 : part);
    end
    while (first < stop) begin
      byte unsigned payload[$];
      feed_frame frame;
      int count = 0;
      int used = 20;
      while (first + count < stop && count < server_per_packet && message_length.exists(first + count)
             && used + 2 + message_length[first+count] <= MAX_PAYLOAD) begin
        used += 2 + message_length[first+count];
        count++;
      end
      if (count == 0) break;
      put(payload, session, 10);
      put(payload, 80'(first), 8);
      put(payload, 80'(count), 2);
      for (longint seq = first; seq < first + count; seq++) begin
        put(payload, 80'(message_length[seq]), 2);
        for (int index = 0; index < message_length[seq]; index++) begin
          payload.push_back(message_data[seq][index*8+:8]);
        end
      end
      // Hold an aligned answer until its line's copy starts
      if (align_cycle.exists(first) && align_cycle[first] > at) at = align_cycle[first];
      if (server_impair > 0 && answers_sent % server_impair == 0) send_impaired(payload, at);
      frame = new();
      frame.source = 2;
      frame.index = SERVER_INDEX + recovery_frames++;
      frame.cycle = at;
      build_frame(server_network, payload, frame.data);
      bfm[2].add(frame);
      $fdisplay(observed_fd, "ANSWER %0d %0d %h %0d", request.cycle, frame.index, first, count);
      answers_sent++;
      first += count;
    end
  endfunction

  // Hold answers in after_loss mode until the egress has passed their whole range
  always @(posedge clk) begin
    while (pending_answers.size() > 0) begin
      automatic request_t request = pending_answers.pop_front();
      if (server_mode == "after_loss") held_answers.push_back(request);
      else answer(request, request.cycle + server_delay);
    end
    while (held_answers.size() > 0 && egress_any
           && egress_reached >= held_answers[0].first + 64'(held_answers[0].count)) begin
      answer(held_answers.pop_front(), run_cycle + server_delay);
    end
  end

  // Timed register writes
  initial begin
    wait (running);
    foreach (timed_writes[index]) begin
      while (run_cycle < timed_writes[index].cycle || axil_busy) @(posedge clk);
      write_logged(timed_writes[index]);
    end
  end

  // Finish conditions
  function automatic bit goal_met();
    if (done_at_end > 0) return end_seen >= done_at_end;
    if (done_at === '1) return done_script;
    return egress_any && egress_reached >= done_at;
  endfunction

  function automatic bit inputs_quiet();
    return bfm[0].idle() && bfm[1].idle() && bfm[2].idle() && pending_answers.size() == 0
        && held_answers.size() == 0 && triggered.size() == 0;
  endfunction

  // Every counter, low word first
  task automatic read_counters(string prefix);
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] response;
    foreach (counter_names[index]) begin
      axil_read(counter_addresses[index], low, response);
      axil_read(counter_addresses[index] + 12'h4, high, response);
      if (response !== 2'b00 && !axil_dead) begin
        tb_fail($sformatf("counter %s read response %0d", counter_names[index], response));
      end
      if (counter_names[index].substr(counter_names[index].len() - 14, counter_names[index].len() - 1)
          != "LAST_GOOD_TIME") begin
        high[31:16] = '0;
      end
      $fdisplay(observed_fd, "%s %s %h", prefix, counter_names[index], {high, low});
    end
  endtask

  // Reset in traffic
  // A write and a read of ID are offered from the start of the reset, so both
  // are valid in the first cycle after it, as are the egress and request
  // ports' TREADY. Inputs that are idle when the reset ends start a frame in
  // that cycle, which they discard; the others are inside a frame and discard
  // its rest.
  task automatic reset_in_traffic(int length, logic [11:0] address, logic [31:0] data);
    bit write_done = 1'b0;
    bit read_done = 1'b0;
    bit first = 1'b1;
    int waited = 0;
    logic [31:0] readback;
    logic [1:0] response;
    axil_busy = 1'b1;
    @(negedge clk);
    tb_note($sformatf("reset for %0d cycles at run cycle %0d", length, run_cycle));

    // Record what the egress and request ports offer in the last cycle before the reset
    $fdisplay(observed_fd, "RESET_PORTS %0d %b %b %0d %h %b %b", run_cycle, egress_tvalid, egress_tready,
              egress_tuser[1:0], egress_tuser[67:4], request_tvalid, request_tready);
    phase++;
    hold_reset = 1'b1;
    running = 1'b0;
    strict_reset = 1'b1;
    ports_ready = 1'b1;
    for (int source = 0; source < INPUTS; source++) begin
      bfm[source].through_reset = 1'b1;
      bfm[source].drop_queued(phase);
    end
    pending_answers.delete();
    held_answers.delete();
    end_seen = 0;
    egress_any = 1'b0;
    egress_reached = '0;
    awaddr = address;
    wdata = data;
    wstrb = 4'hF;
    awvalid = 1'b1;
    wvalid = 1'b1;
    bready = 1'b1;
    araddr = gz_feed_pkg::ADDR_ID;
    arvalid = 1'b1;
    rready = 1'b1;

    // A beat taken at the edge where rst_n falls still belongs to the run before
    @(posedge clk);
    @(negedge clk);
    $fdisplay(observed_fd, "RESET %0d %0d", run_cycle, length);
    if (length > 1) begin
      repeat (length - 1) @(posedge clk);
      @(negedge clk);
    end
    hold_reset = 1'b0;

    // An input whose last beat went out in the last cycle of reset is idle after it too
    for (int source = 0; source < INPUTS; source++) begin
      if (bfm[source].current == null || bfm[source].beat == bfm[source].current.beats() - 1) begin
        bfm[source].add(reset_frame(source));
      end
    end

    // Take both accesses, the write in the first cycle after reset
    @(posedge clk);
    forever begin
      @(posedge clk);
      if (first && (awready !== 1'b1 || wready !== 1'b1)) begin
        tb_fail($sformatf("control port did not take the write in the first cycle after reset (AWREADY %b WREADY %b)",
                          awready, wready));
      end
      first = 1'b0;
      if (awvalid && awready) awvalid <= 1'b0;
      if (wvalid && wready) wvalid <= 1'b0;
      if (arvalid && arready) arvalid <= 1'b0;
      if (bvalid === 1'b1 && bready) begin
        if (bresp !== 2'b00) tb_fail($sformatf("write after reset: response %0d", bresp));
        write_done = 1'b1;
      end
      if (rvalid === 1'b1 && rready) begin
        if (rresp !== 2'b00 || rdata !== gz_feed_pkg::BLOCK_ID) begin
          tb_fail($sformatf("read of ID after reset: 0x%08h, response %0d", rdata, rresp));
        end
        read_done = 1'b1;
      end
      if (write_done && read_done) break;
      if (++waited > 1000) begin
        tb_fail("control port accesses after reset got no response within 1000 cycles");
        axil_dead = 1'b1;
        break;
      end
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    ports_ready = 1'b0;
    axil_busy = 1'b0;
    axil_read(address, readback, response);
    if (readback !== data && !axil_dead) begin
      tb_fail($sformatf("register 0x%03h written in the first cycle after reset reads 0x%08h, expected 0x%08h", address,
                        readback, data));
    end

    // Configure and enable again
    tb_note($sformatf("reset over at cycle %0d, writing %0d registers", cycle, setup_writes.size()));
    foreach (setup_writes[index]) write_logged(setup_writes[index]);
    $fdisplay(observed_fd, "START %0d %h", cycle, time_ns);
    @(negedge clk);
    running = 1'b1;
  endtask

  // Control-port script
  task automatic run_step(script_step step);
    logic [31:0] data;
    logic [1:0] response;
    logic [11:0] address = step.argument[0][11:0];
    longint deadline;
    case (step.kind)
      "WRITE": begin
        axil_write_strobe(address, step.argument[1], step.argument[2][3:0], response);
        $fdisplay(observed_fd, "WRITE %0d %03h %08h %0d %0d", run_cycle, address, step.argument[1], response,
                  last_write_accept);
        if (response !== step.argument[3][1:0] && !axil_dead) begin
          tb_fail($sformatf("write 0x%03h = 0x%08h strobe %h: response %0d, expected %0d", address,
                            step.argument[1], step.argument[2][3:0], response, step.argument[3]));
        end
      end
      "READ": begin
        axil_read(address, data, response);
        $fdisplay(observed_fd, "READ %0d %03h %08h %0d %s", run_cycle, address, data, response, step.tag);
        if (!axil_dead && step.argument[3] != 32'hF && response !== step.argument[3][1:0]) begin
          tb_fail($sformatf("read 0x%03h (%s): response %0d, expected %0d", address, step.tag, response,
                            step.argument[3]));
        end
        if (!axil_dead && (data & step.argument[2]) !== (step.argument[1] & step.argument[2])) begin
          tb_fail($sformatf("read 0x%03h (%s): 0x%08h, expected 0x%08h under mask 0x%08h", address, step.tag, data,
                            step.argument[1], step.argument[2]));
        end
      end
      "IRQ": begin
        repeat (3) @(posedge clk);
        $fdisplay(observed_fd, "IRQ %0d %b", run_cycle, irq);
        if (irq !== step.argument[0][0]) begin
          tb_fail($sformatf("irq is %b at cycle %0d, expected %0d", irq, run_cycle, step.argument[0][0]));
        end
      end
      "POLL": begin
        deadline = cycle + longint'(step.argument[3]);
        forever begin
          axil_read(address, data, response);
          if ((data & step.argument[1]) === step.argument[2]) break;
          if (cycle > deadline || axil_dead) begin
            tb_fail($sformatf("0x%03h did not reach 0x%08h under mask 0x%08h within %0d cycles (reads 0x%08h)",
                              address, step.argument[2], step.argument[1], step.argument[3], data));
            break;
          end
          repeat (16) @(posedge clk);
        end
        $fdisplay(observed_fd, "READ %0d %03h %08h %0d poll", run_cycle, address, data, response);
      end
      "WAIT": repeat (int'(step.argument[0])) @(posedge clk);
      "WAIT_REQUEST": begin
        while (request_tvalid !== 1'b1) @(posedge clk);
        $fdisplay(observed_fd, "REQUEST_SEEN %0d", run_cycle);
      end
      "WAIT_DONE": while (!(goal_met() && inputs_quiet())) @(posedge clk);
      "COUNTERS": read_counters({"SNAP ", step.tag});
      "RESET": reset_in_traffic(int'(step.argument[0]), step.argument[1][11:0], step.argument[2]);
      default: tb_fail($sformatf("script step %s not understood", step.kind));
    endcase
  endtask

  initial begin
    wait (running);
    foreach (steps[index]) begin
      while (run_cycle < steps[index].cycle || axil_busy) @(posedge clk);
      run_step(steps[index]);
    end
    script_done = 1'b1;
  end

  // Main sequence
  initial begin
    string stim_path;
    string observed_path;
    longint last_progress;
    bit watchdog_fired;
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] response;

    rst_n = 1'b0;
    hold_reset = 1'b1;
    time_ns = 64'd1000;
    cycle = 0;
    run_cycle = 0;
    running = 1'b0;
    in_tvalid = '0;
    in_tdata = '0;
    in_tkeep = '0;
    in_tlast = '0;
    in_tuser = '0;
    request_tready = 1'b0;
    egress_tready = 1'b0;
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    reset_edges = 0;
    axil_busy = 1'b0;
    axil_dead = 1'b0;
    done_at = '1;
    egress_reached = '0;
    for (int source = 0; source < INPUTS; source++) bfm[source] = new(source);

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "feed";
    if (!$value$plusargs("OBSERVED=%s", observed_path)) observed_path = "observed.txt";
    observed_fd = $fopen(observed_path, "w");
    if (!$value$plusargs("STIM=%s", stim_path)) begin
      tb_fail("no case given (+STIM=)");
    end else begin
      read_case(stim_path);
    end
    time_ns = time_start;
    script_done = steps.size() == 0;
    void'($value$plusargs("WATCHDOG_CYCLES=%d", watchdog_cycles));

    // Reset, with a frame in the first cycle after it on every input. The
    // inputs discard that frame and count it nowhere, so every later frame is
    // received normally whichever way a design treats an idle input after reset.
    for (int source = 0; source < INPUTS; source++) bfm[source].add(reset_frame(source));
    repeat (8) @(posedge clk);
    @(negedge clk);
    hold_reset = 1'b0;
    repeat (40) @(posedge clk);
    tb_note($sformatf("reset done at cycle %0d, writing %0d registers", cycle, setup_writes.size()));
    foreach (setup_writes[index]) write_logged(setup_writes[index]);
    $fdisplay(observed_fd, "START %0d %h", cycle, time_ns);
    running = 1'b1;
    tb_note($sformatf("feed enabled at cycle %0d", cycle));

    // Run until the egress reaches its goal and every input is quiet
    last_progress = 0;
    watchdog_fired = 1'b0;
    forever begin
      @(posedge clk);
      if (run_cycle - last_progress >= 20000) begin
        last_progress = run_cycle;
        tb_note($sformatf("cycle %0d: %0d beats, %0d requests, %0d answer frames, frames sent %0d/%0d/%0d",
                          run_cycle, beats_seen, requests_seen, answers_sent, bfm[0].sent, bfm[1].sent,
                          bfm[2].sent));
      end
      if (goal_met() && script_done && inputs_quiet()) break;
      if (run_cycle >= watchdog_cycles) begin
        watchdog_fired = 1'b1;
        break;
      end
    end
    if (watchdog_fired) begin
      tb_fail($sformatf("watchdog: no finish within %0d cycles (%0d beats, egress at %0d)", watchdog_cycles,
                        beats_seen, egress_reached));
    end else begin
      tb_note($sformatf("egress finished at cycle %0d with %0d beats", run_cycle, beats_seen));
      repeat (settle_cycles) @(posedge clk);
    end

    // Read the counters and status
    wait (!axil_busy);
    read_counters("COUNTER");
    foreach (register_names[index]) begin
      axil_read(register_addresses[index], low, response);
      $fdisplay(observed_fd, "REGISTER %s %h", register_names[index], low);
    end

    $fdisplay(observed_fd, "END %0d %s", run_cycle, watchdog_fired ? "watchdog" : "done");
    $fclose(observed_fd);
    observed_fd = 0;
    $display("FIGURES cycles=%0d", cycle);
    if (message_beats > 0) begin
      $display("FIGURES egress_rate=%.4f messages=%0d", real'(message_beats)
               / real'(last_message_cycle - first_message_cycle + 1), message_beats);
    end
    if (latency_count > 0 && latency_goal >= 0) begin
      $display("FIGURES latency_max=%0d latency_mean=%.2f frames=%0d", latency_worst,
               real'(latency_total) / real'(latency_count), latency_count);
    end
    if (backlog_beats > 0) begin
      $display("FIGURES backlog_rate=%.4f backlog_beats=%0d", real'(backlog_beats)
               / real'(backlog_last - backlog_first + 1), backlog_beats);
    end
    if (error_count == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d testbench errors", test_name, error_count);
      $error("testbench errors");
    end
    $finish;
  end

endmodule
