// Top-level testbench package

package gz_tb_pkg;

  // Sizes from the interface specification
  localparam int NUM_VENUES = 16;
`ifdef GZ_NUM_SYMBOLS
  localparam int NUM_SYMBOLS = `GZ_NUM_SYMBOLS;
`else
  localparam int NUM_SYMBOLS = 8192;
`endif
  localparam int RECORD_W = 256;
  localparam int RESERVED_DEPTH = 16;
  localparam int SHARE_LIMIT = 224;
  localparam int MAX_BEAT_W = 1024;
`ifdef BUILD_MONTAGE
  localparam bit MONTAGE = 1'b1;
  localparam int BEAT_W = 1024;
  localparam string BUILD_NAME = "montage";
`else
  localparam bit MONTAGE = 1'b0;
  localparam int BEAT_W = 256;
  localparam string BUILD_NAME = "nbbo";
`endif
  localparam int BEAT_DIGITS = BEAT_W / 4;

  // Control registers
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_COMMIT = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_EPOCH = 12'h010;
  localparam bit [11:0] REG_HALT = 12'h014;
  localparam bit [11:0] REG_STALE = 12'h018;
  localparam bit [11:0] REG_GAP = 12'h01C;
  localparam bit [11:0] REG_COMMIT_ERROR = 12'h020;
  localparam bit [11:0] REG_RESYNC = 12'h024;
  localparam bit [11:0] REG_OUT_SEQ_LO = 12'h028;
  localparam bit [11:0] REG_OUT_SEQ_HI = 12'h02C;
  localparam bit [11:0] REG_COUNTER_CLEAR = 12'h030;
  localparam bit [11:0] SHADOW_BASE = 12'h400;
  localparam bit [11:0] ACTIVE_BASE = 12'h600;
  localparam bit [11:0] COUNTER_BASE = 12'h800;

  // Configuration set offsets
  localparam bit [11:0] CFG_VENUE_MASK = 12'h000;
  localparam bit [11:0] CFG_TIE_RULE = 12'h004;
  localparam bit [11:0] CFG_STALE_TIMEOUT = 12'h008;
  localparam bit [11:0] CFG_RANK = 12'h040;
  localparam bit [11:0] CFG_SHARE = 12'h080;
  localparam bit [11:0] CFG_CREDIT_MAX = 12'h0C0;
  localparam bit [11:0] CFG_POOL_LIMIT = 12'h100;

  // Counter offsets
  localparam bit [11:0] CNT_ACCEPTED_LO = 12'h00;
  localparam bit [11:0] CNT_REJECTED_LO = 12'h08;
  localparam bit [11:0] CNT_DROPPED_LO = 12'h10;
  localparam bit [11:0] CNT_MAX_DEPTH = 12'h18;

  localparam bit [31:0] ID_VALUE = 32'h475A_0100;
  localparam bit [31:0] BUILD_VALUE = {16'(NUM_SYMBOLS), 8'(NUM_VENUES), 7'd0, MONTAGE};

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;

  // STATUS bits
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_COMMIT_PENDING = 1;
  localparam int STATUS_SWEEP_ACTIVE = 2;
  localparam int STATUS_COMMIT_ERROR = 3;

  // Beat flags
  localparam int FLAG_BID_VALID = 0;
  localparam int FLAG_ASK_VALID = 1;
  localparam int FLAG_LOCKED = 2;
  localparam int FLAG_CROSSED = 3;
  localparam int FLAG_LIVE = 4;
  localparam int FLAG_SWEEP = 5;
  localparam int FLAG_GAP = 6;

  typedef bit [RECORD_W-1:0] record_t;
  typedef bit [MAX_BEAT_W-1:0] beat_t;

  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_W1S
  } access_e;

  typedef struct {
    access_e access;
    bit [31:0] reset_value;
    bit [31:0] write_mask;
  } reg_info_t;

  // Error reporting
  int unsigned error_count = 0;
  int unsigned error_print_limit = 30;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $display("ERROR: %s", message);
    if (error_count == error_print_limit) $display("ERROR: further errors are counted only");
  endfunction

  function automatic void tb_info(string message);
    $display("INFO: %s", message);
  endfunction

  // Configuration set layout
  function automatic reg_info_t config_info(bit [11:0] offset);
    reg_info_t info;
    info.access = ACCESS_RW;
    info.reset_value = '0;
    info.write_mask = '0;
    if (offset == CFG_VENUE_MASK) begin
      info.reset_value = 32'hFFFF;
      info.write_mask = 32'hFFFF;
    end else if (offset == CFG_TIE_RULE) begin
      info.write_mask = 32'h1;
    end else if (offset == CFG_STALE_TIMEOUT) begin
      info.write_mask = 32'hFFFF_FFFF;
    end else if (offset >= CFG_RANK && offset < CFG_RANK + 64) begin
      info.reset_value = 32'((offset - CFG_RANK) >> 2);
      info.write_mask = 32'hF;
    end else if (offset >= CFG_SHARE && offset < CFG_SHARE + 64) begin
      info.reset_value = 32'd14;
      info.write_mask = 32'h1FF;
    end else if (offset >= CFG_CREDIT_MAX && offset < CFG_CREDIT_MAX + 64) begin
      info.reset_value = 32'd8;
      info.write_mask = 32'h1F;
    end else if (offset >= CFG_POOL_LIMIT && offset < CFG_POOL_LIMIT + 64) begin
      info.reset_value = 32'd32;
      info.write_mask = 32'h3FF;
    end else begin
      info.access = ACCESS_NONE;
    end
    return info;
  endfunction

  // Register map
  function automatic reg_info_t reg_info(bit [11:0] address);
    reg_info_t info;
    bit [11:0] word;
    word = {address[11:2], 2'b00};
    info.access = ACCESS_NONE;
    info.reset_value = '0;
    info.write_mask = '0;
    case (word)
      REG_ID: begin
        info.access = ACCESS_RO;
        info.reset_value = ID_VALUE;
      end
      REG_BUILD: begin
        info.access = ACCESS_RO;
        info.reset_value = BUILD_VALUE;
      end
      REG_COMMIT: info.access = ACCESS_WO;
      REG_STATUS: info.access = ACCESS_RO;
      REG_EPOCH: info.access = ACCESS_RO;
      REG_HALT: begin
        info.access = ACCESS_RW;
        info.write_mask = 32'hFFFF;
      end
      REG_STALE: info.access = ACCESS_RO;
      REG_GAP: info.access = ACCESS_W1C;
      REG_COMMIT_ERROR: info.access = ACCESS_W1C;
      REG_RESYNC: info.access = ACCESS_W1S;
      REG_OUT_SEQ_LO: info.access = ACCESS_RO;
      REG_OUT_SEQ_HI: info.access = ACCESS_RO;
      REG_COUNTER_CLEAR: info.access = ACCESS_WO;
      default: begin
        if (word >= SHADOW_BASE && word < ACTIVE_BASE) begin
          info = config_info(word - SHADOW_BASE);
        end else if (word >= ACTIVE_BASE && word < COUNTER_BASE) begin
          info = config_info(word - ACTIVE_BASE);
          if (info.access != ACCESS_NONE) info.access = ACCESS_RO;
          info.write_mask = '0;
        end else if (word >= COUNTER_BASE && word < COUNTER_BASE + 32 * NUM_VENUES) begin
          info.access = ACCESS_RO;
        end
      end
    endcase
    return info;
  endfunction

  function automatic string access_name(access_e access);
    case (access)
      ACCESS_RO: return "RO";
      ACCESS_RW: return "RW";
      ACCESS_WO: return "WO";
      ACCESS_W1C: return "W1C";
      ACCESS_W1S: return "W1S";
      default: return "unmapped";
    endcase
  endfunction

  function automatic string resp_name(bit [1:0] resp);
    case (resp)
      2'd0: return "OKAY";
      2'd1: return "EXOKAY";
      2'd2: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic bit [11:0] counter_address(int venue, bit [11:0] offset);
    return COUNTER_BASE + 12'(32 * venue) + offset;
  endfunction

  // Quote records
  function automatic record_t make_update(int unsigned symbol, longint unsigned sequence_number,
                                          int unsigned bid_price, int unsigned ask_price,
                                          int unsigned bid_size, int unsigned ask_size);
    record_t record;
    record = '0;
    record[31:0] = symbol;
    record[95:32] = sequence_number;
    record[127:96] = bid_price;
    record[159:128] = ask_price;
    record[183:160] = bid_size[23:0];
    record[215:192] = ask_size[23:0];
    return record;
  endfunction

  function automatic record_t make_heartbeat(longint unsigned sequence_number);
    record_t record;
    record = '0;
    record[95:32] = sequence_number;
    record[225] = 1'b1;
    return record;
  endfunction

  // Beat of a symbol quoted by one venue alone, from the beat tables
  function automatic beat_t single_quote_beat(longint unsigned sequence_number, int unsigned epoch,
                                              int unsigned symbol, int venue,
                                              longint unsigned stamp, record_t record);
    beat_t beat;
    bit [31:0] bid_price;
    bit [31:0] ask_price;
    bit [23:0] bid_size;
    bit [23:0] ask_size;
    bit bid_valid;
    bit ask_valid;
    bit [7:0] flags;
    bid_price = record[127:96];
    ask_price = record[159:128];
    bid_size = record[183:160];
    ask_size = record[215:192];
    bid_valid = bid_size != 0;
    ask_valid = ask_size != 0;
    flags = '0;
    flags[FLAG_BID_VALID] = bid_valid;
    flags[FLAG_ASK_VALID] = ask_valid;
    flags[FLAG_LOCKED] = bid_valid && ask_valid && bid_price == ask_price;
    flags[FLAG_CROSSED] = bid_valid && ask_valid && bid_price > ask_price;
    flags[FLAG_LIVE] = 1'b1;
    beat = '0;
    beat[63:0] = sequence_number;
    beat[79:64] = epoch[15:0];
    beat[95:80] = symbol[15:0];
    beat[99:96] = 4'(venue);
    if (MONTAGE) begin
      beat[107:100] = flags;
      beat[191:128] = stamp;
      if (bid_valid) begin
        beat[192+:32] = bid_price;
        beat[192+32+:28] = 28'(bid_size);
        beat[192+60+:16] = 16'(1 << venue);
      end
      if (ask_valid) begin
        beat[572+:32] = ask_price;
        beat[572+32+:28] = 28'(ask_size);
        beat[572+60+:16] = 16'(1 << venue);
      end
    end else begin
      beat[103:100] = bid_valid ? 4'(venue) : 4'd0;
      beat[107:104] = ask_valid ? 4'(venue) : 4'd0;
      beat[115:108] = flags;
      beat[159:128] = bid_valid ? bid_price : 32'd0;
      beat[191:160] = ask_valid ? ask_price : 32'd0;
      beat[215:192] = bid_valid ? bid_size : 24'd0;
      beat[239:216] = ask_valid ? ask_size : 24'd0;
      beat[255:240] = stamp[15:0];
    end
    return beat;
  endfunction

  // Beat fields shared by both builds
  function automatic longint unsigned beat_sequence(beat_t beat);
    return beat[63:0];
  endfunction

  function automatic int unsigned beat_epoch(beat_t beat);
    return int'(beat[79:64]);
  endfunction

  function automatic int unsigned beat_symbol(beat_t beat);
    return int'(beat[95:80]);
  endfunction

  function automatic int beat_cause(beat_t beat);
    return int'(beat[99:96]);
  endfunction

  function automatic bit [7:0] beat_flags(beat_t beat);
    return MONTAGE ? beat[107:100] : beat[115:108];
  endfunction

  // Ready pattern generator, identical in every simulator
  function automatic int unsigned xorshift32(int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic string hex_beat(beat_t beat);
    string text;
    if (MONTAGE) text = $sformatf("%h", beat[1023:0]);
    else text = $sformatf("%h", beat[255:0]);
    return text;
  endfunction

`include "gz_trace_writer.svh"
`include "gz_venue_bfm.svh"
`include "gz_egress_bfm.svh"
`include "gz_axil_bfm.svh"
`include "gz_comparator.svh"
`include "gz_perf_monitor.svh"
`include "gz_stim_reader.svh"
`include "gz_env.svh"
`include "gz_directed_tests.svh"

endpackage
