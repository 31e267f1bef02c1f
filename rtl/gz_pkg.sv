// Shared types and sizes

package gz_pkg;

  // Product sizes
  localparam int NUM_VENUES = 16;
  localparam int NUM_SYMBOLS = 8192;
  localparam int RESERVED_DEPTH = 16;
  localparam int POOL_DEPTH = 512;
  localparam int EGRESS_DEPTH = 64;

  // Field widths
  localparam int VENUE_W = 4;
  localparam int SYMBOL_W = 13;
  localparam int PRICE_W = 32;
  localparam int SIZE_W = 24;
  localparam int TIME_W = 64;
  localparam int SEQ_W = 64;
  localparam int EPOCH_W = 16;
  localparam int RANK_W = 4;
  localparam int SHARE_W = 9;
  localparam int CREDIT_MAX_W = 5;
  localparam int POOL_LIMIT_W = 10;
  localparam int RELEASE_COUNT_W = $clog2(RESERVED_DEPTH + 1);
  localparam int STALE_TIMEOUT_W = 32;
  localparam int LEVEL_SIZE_W = 28;
  localparam int NUM_LEVELS = 5;

  // Bus widths
  localparam int RECORD_W = 256;
  localparam int NBBO_BEAT_W = 256;
  localparam int MONTAGE_BEAT_W = 1024;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  // Configuration limits
  localparam int SHARE_UNIT = 256;
  localparam int SHARE_TOTAL_MAX = 224;
  localparam int SWEEP_PERIOD = 8;

  // Cycles from a venue port handshake to the entry showing as unreleased
  localparam int RELEASE_DELAY = 3;

  // Cycles from a venue port handshake to its ingress event pulses
  localparam int ALIVE_DELAY = 3;

  // Cycles from a result lookup to the matching result
  localparam int LOOKUP_LEAD = 2;

  typedef enum logic {
    BUILD_NBBO,
    BUILD_MONTAGE
  } build_e;

  typedef enum logic {
    TIE_SIZE_TIME_RANK = 1'b0,
    TIE_TIME_RANK = 1'b1
  } tie_rule_e;

  typedef logic [VENUE_W-1:0] venue_t;
  typedef logic [SYMBOL_W-1:0] symbol_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [SIZE_W-1:0] size_t;
  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [NUM_VENUES-1:0] venue_mask_t;
  typedef logic [RANK_W-1:0] rank_t;

  // Venue record as carried on a venue port (TDATA)
  typedef struct packed {
    logic [29:0] reserved_flags;
    logic heartbeat;
    logic clear;
    logic [7:0] reserved_ask_size;
    size_t ask_size;
    logic [7:0] reserved_bid_size;
    size_t bid_size;
    price_t ask_price;
    price_t bid_price;
    logic [SEQ_W-1:0] sequence_number;
    logic [31:0] symbol;
  } record_t;

  // Stored entry in a reserved queue or the pool
  typedef struct packed {
    stamp_t stamp;
    logic gap;
    logic clear;
    size_t ask_size;
    size_t bid_size;
    price_t ask_price;
    price_t bid_price;
    symbol_t symbol;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // One venue column of a quote table row
  typedef struct packed {
    stamp_t quote_time;
    size_t  ask_size;
    size_t  bid_size;
    price_t ask_price;
    price_t bid_price;
  } column_t;

  localparam int COLUMN_W = $bits(column_t);

  typedef column_t [NUM_VENUES-1:0] row_t;

  // Sequencer token
  typedef struct packed {
    stamp_t key;
    venue_t venue;
  } token_t;

  typedef enum logic [1:0] {
    OP_INIT,
    OP_SWEEP,
    OP_UPDATE,
    OP_CLEAR
  } op_kind_e;

  // Per-op configuration, attached at issue
  typedef struct packed {
    epoch_t epoch;
    rank_t [NUM_VENUES-1:0] rank;
    tie_rule_e tie_rule;
    venue_mask_t mask;
  } op_settings_t;

  // Operation from the issue stage onwards
  typedef struct packed {
    op_settings_t settings;
    stamp_t stamp;
    logic gap;
    column_t quote;
    venue_t venue;
    symbol_t symbol;
    op_kind_e kind;
  } op_t;

  // Best quote of one side
  typedef struct packed {
    venue_t venue;
    size_t  size;
    price_t price;
    logic   valid;
  } side_best_t;

  // Consolidated nbbo result, compared for change suppression
  typedef struct packed {
    side_best_t ask;
    side_best_t bid;
  } nbbo_result_t;

  localparam int NBBO_RESULT_W = $bits(nbbo_result_t);

  // One aggregated montage level, empty when venues is zero
  typedef struct packed {
    logic [NUM_VENUES-1:0] venues;
    logic [LEVEL_SIZE_W-1:0] size;
    price_t price;
  } level_t;

  typedef level_t [NUM_LEVELS-1:0] side_levels_t;

  // Consolidated montage result, compared for change suppression
  typedef struct packed {
    side_levels_t ask;
    side_levels_t bid;
  } montage_result_t;

  localparam int MONTAGE_RESULT_W = $bits(montage_result_t);

  // Beat flag byte
  typedef struct packed {
    logic reserved;
    logic gap;
    logic sweep;
    logic live;
    logic crossed;
    logic locked;
    logic ask_valid;
    logic bid_valid;
  } beat_flags_t;

  // nbbo egress beat
  typedef struct packed {
    logic [15:0] stamp_low;
    size_t ask_size;
    size_t bid_size;
    price_t ask_price;
    price_t bid_price;
    logic [11:0] reserved;
    beat_flags_t flags;
    venue_t ask_venue;
    venue_t bid_venue;
    venue_t cause_venue;
    logic [15:0] symbol;
    epoch_t epoch;
    logic [SEQ_W-1:0] sequence_number;
  } nbbo_beat_t;

  // montage egress beat
  typedef struct packed {
    logic [71:0] reserved_tail;
    side_levels_t ask;
    side_levels_t bid;
    stamp_t stamp;
    logic [19:0] reserved;
    beat_flags_t flags;
    venue_t cause_venue;
    logic [15:0] symbol;
    epoch_t epoch;
    logic [SEQ_W-1:0] sequence_number;
  } montage_beat_t;

  // Compare stamps as a log-depth tree of less and equal flags
  // Written out because synthesis builds a plain 64-bit less-than as a ripple
  // chain, which does not fit one stage together with the pop fan-out.
  function automatic logic stamp_before(input stamp_t first, input stamp_t second);
    stamp_t less;
    stamp_t same;
    less = ~first & second;
    same = ~(first ^ second);
    for (int span = 1; span < $bits(stamp_t); span *= 2) begin
      for (int low = 0; low + span < $bits(stamp_t); low += 2 * span) begin
        less[low] = less[low+span] | (same[low+span] & less[low]);
        same[low] = same[low+span] & same[low];
      end
    end
    return less[0];
  endfunction

  // Active configuration
  typedef struct packed {
    logic [STALE_TIMEOUT_W-1:0] stale_timeout;
    logic [NUM_VENUES-1:0][POOL_LIMIT_W-1:0] pool_limit;
    logic [NUM_VENUES-1:0][CREDIT_MAX_W-1:0] credit_max;
    logic [NUM_VENUES-1:0][SHARE_W-1:0] share;
    rank_t [NUM_VENUES-1:0] rank;
    tie_rule_e tie_rule;
    venue_mask_t venue_mask;
  } config_t;

  // Reset values of the shadow and active sets
  localparam venue_mask_t RESET_VENUE_MASK = '1;
  localparam int RESET_SHARE = 14;
  localparam int RESET_CREDIT_MAX = 8;
  localparam int RESET_POOL_LIMIT = 32;

  // Reset value of a configuration set
  function automatic config_t reset_config();
    config_t value;
    value.venue_mask = RESET_VENUE_MASK;
    value.tie_rule = TIE_SIZE_TIME_RANK;
    value.stale_timeout = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      value.rank[v] = rank_t'(v);
      value.share[v] = SHARE_W'(RESET_SHARE);
      value.credit_max[v] = CREDIT_MAX_W'(RESET_CREDIT_MAX);
      value.pool_limit[v] = POOL_LIMIT_W'(RESET_POOL_LIMIT);
    end
    return value;
  endfunction

  // Register map, byte addresses
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EPOCH = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HALT = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STALE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_GAP = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COMMIT_ERROR = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_RESYNC = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_OUT_SEQ_LO = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_OUT_SEQ_HI = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COUNTER_CLEAR = 12'h030;

  localparam logic [AXIL_ADDR_W-1:0] ADDR_SHADOW_BASE = 12'h400;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ACTIVE_BASE = 12'h600;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_VENUE_MASK = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_TIE_RULE = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_STALE_TIMEOUT = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_RANK = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_SHARE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_CREDIT_MAX = 12'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_POOL_LIMIT = 12'h100;

  localparam logic [AXIL_ADDR_W-1:0] ADDR_COUNTER_BASE = 12'h800;
  localparam int COUNTER_STRIDE = 32;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_ACCEPTED = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_REJECTED = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_DROPPED = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_MAX_DEPTH = 12'h018;

  // Registers as decoded from an address
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_COMMIT,
    REG_STATUS,
    REG_EPOCH,
    REG_HALT,
    REG_STALE,
    REG_GAP,
    REG_COMMIT_ERROR,
    REG_RESYNC,
    REG_OUT_SEQ_LO,
    REG_OUT_SEQ_HI,
    REG_COUNTER_CLEAR,
    REG_VENUE_MASK,
    REG_TIE_RULE,
    REG_STALE_TIMEOUT,
    REG_RANK,
    REG_SHARE,
    REG_CREDIT_MAX,
    REG_POOL_LIMIT,
    REG_COUNTER
  } register_e;

  // Block code "GZ" and release 1.0
  localparam logic [15:0] BLOCK_CODE = 16'h475A;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [31:0] BLOCK_ID = {BLOCK_CODE, VERSION_MAJOR, VERSION_MINOR};
  localparam int COUNTER_W = 48;
  localparam int DEPTH_W = 10;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

endpackage
