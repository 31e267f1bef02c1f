// Egress port receiver with programmable backpressure

class gz_egress_bfm;
  virtual gz_tb_if vif;
  bit random_mode;
  bit level = 1'b1;
  int unsigned percent;
  int unsigned state;

  function new(virtual gz_tb_if vif);
    this.vif = vif;
  endfunction

  function void set_fixed(bit level);
    random_mode = 1'b0;
    this.level = level;
  endfunction

  function void set_random(int unsigned percent, int unsigned seed);
    random_mode = 1'b1;
    this.percent = percent;
    state = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  function void drive();
    if (random_mode) begin
      state = xorshift32(state);
      vif.egress_tready = (state % 100) < percent;
    end else begin
      vif.egress_tready = level;
    end
  endfunction
endclass
