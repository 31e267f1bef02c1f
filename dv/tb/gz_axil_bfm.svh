// Control port master

class gz_axil_op;
  bit is_write;
  int segment;
  int cycle;
  bit [11:0] address;
  bit [31:0] data;
  bit [3:0] strobe = 4'hF;
  bit [1:0] expected_resp = RESP_OKAY;
  bit check_data;
  bit [31:0] expected_data;
  bit [31:0] mask = 32'hFFFF_FFFF;
  int data_delay;
  int ready_delay;
  bit start_with_next;

  // Results
  bit done;
  bit aborted;
  bit [1:0] resp;
  bit [31:0] read_data;
  longint start_absolute;
  longint address_absolute;
  longint data_absolute;
  longint done_absolute;

  function string describe();
    return $sformatf("%s 0x%03h", is_write ? "write" : "read", address);
  endfunction
endclass

class gz_axil_bfm;
  virtual gz_tb_if vif;
  gz_axil_op queue[$];
  int timeout_cycles = 1000;
  longint now;

  // Write channel
  gz_axil_op write_op;
  bit aw_done;
  bit w_done;
  bit b_wait;
  int write_age;
  int b_age;

  // Read channel
  gz_axil_op read_op;
  bit ar_done;
  bit r_wait;
  int read_age;
  int r_age;

  function new(virtual gz_tb_if vif);
    this.vif = vif;
  endfunction

  function void push(gz_axil_op op);
    queue.push_back(op);
  endfunction

  function bit idle();
    return write_op == null && read_op == null && queue.size() == 0;
  endfunction

  function bit due(gz_axil_op op, int segment, int cycle, bit initialized);
    return op.cycle < 0 || (initialized && op.segment == segment && op.cycle <= cycle);
  endfunction

  function void start(gz_axil_op op);
    op.start_absolute = now;
    if (op.is_write) begin
      write_op = op;
      aw_done = 1'b0;
      w_done = 1'b0;
      b_wait = 1'b0;
      write_age = 0;
      b_age = 0;
      vif.awaddr = op.address;
      vif.wdata = op.data;
      vif.wstrb = op.strobe;
    end else begin
      read_op = op;
      ar_done = 1'b0;
      r_wait = 1'b0;
      read_age = 0;
      r_age = 0;
      vif.araddr = op.address;
    end
  endfunction

  // Accesses run one at a time, unless an access asks to start together with the next one
  function void drive(int segment, int cycle, bit initialized, bit in_reset);
    if (write_op == null && read_op == null && queue.size() > 0 && !in_reset
        && due(queue[0], segment, cycle, initialized)) begin
      gz_axil_op first = queue.pop_front();
      start(first);
      if (first.start_with_next && queue.size() > 0 && queue[0].is_write != first.is_write) start(queue.pop_front());
    end

    // Write channel
    if (write_op != null) begin
      vif.awvalid = !aw_done;
      vif.wvalid = !w_done && write_age >= write_op.data_delay;
      vif.bready = b_wait && b_age >= write_op.ready_delay;
      write_age++;
      if (b_wait) b_age++;
    end else begin
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.bready = 1'b0;
    end

    // Read channel
    if (read_op != null) begin
      vif.arvalid = !ar_done;
      vif.rready = r_wait && r_age >= read_op.ready_delay;
      read_age++;
      if (r_wait) r_age++;
    end else begin
      vif.arvalid = 1'b0;
      vif.rready = 1'b0;
    end
  endfunction

  // Sample handshakes at the rising edge; returns up to two finished accesses
  function void sample(ref gz_axil_op finished[$]);
    if (write_op == null && vif.bvalid && vif.bready) tb_error("write response with no write open");
    if (read_op == null && vif.rvalid && vif.rready) tb_error("read response with no read open");

    if (write_op != null) begin
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        write_op.address_absolute = now;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        write_op.data_absolute = now;
      end
      if (vif.bvalid && vif.bready) begin
        write_op.resp = vif.bresp;
        write_op.done = 1'b1;
        write_op.done_absolute = now;
        finished.push_back(write_op);
        write_op = null;
      end else begin
        if (aw_done && w_done) b_wait = 1'b1;
        if (write_age > timeout_cycles) begin
          tb_error($sformatf("%s had no response within %0d cycles", write_op.describe(), timeout_cycles));
          write_op.aborted = 1'b1;
          write_op.done = 1'b1;
          write_op = null;
        end
      end
    end

    if (read_op != null) begin
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        read_op.address_absolute = now;
      end
      if (vif.rvalid && vif.rready) begin
        read_op.resp = vif.rresp;
        read_op.read_data = vif.rdata;
        read_op.done = 1'b1;
        read_op.done_absolute = now;
        finished.push_back(read_op);
        read_op = null;
      end else begin
        if (ar_done) r_wait = 1'b1;
        if (read_age > timeout_cycles) begin
          tb_error($sformatf("%s had no response within %0d cycles", read_op.describe(), timeout_cycles));
          read_op.aborted = 1'b1;
          read_op.done = 1'b1;
          read_op = null;
        end
      end
    end
  endfunction

  // Abandon open accesses and the earlier segments' queue at a reset
  function int flush(int new_segment);
    int dropped = 0;
    if (write_op != null) begin
      write_op.aborted = 1'b1;
      write_op.done = 1'b1;
      write_op = null;
      dropped++;
    end
    if (read_op != null) begin
      read_op.aborted = 1'b1;
      read_op.done = 1'b1;
      read_op = null;
      dropped++;
    end
    while (queue.size() > 0 && queue[0].segment < new_segment) begin
      gz_axil_op op = queue.pop_front();
      op.aborted = 1'b1;
      op.done = 1'b1;
      dropped++;
    end
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready = 1'b0;
    vif.rready = 1'b0;
    return dropped;
  endfunction
endclass
