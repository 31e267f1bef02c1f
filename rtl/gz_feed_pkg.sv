// Feed handler types and sizes

package gz_feed_pkg;

  // Product sizes
  localparam int WINDOW = 512;
  localparam int FRAME_WORDS = 1024;
  localparam int FRAME_DESCRIPTORS = 32;
  localparam int MAX_MESSAGE = 64;
  localparam int MIN_MESSAGE = 6;
  localparam int EGRESS_DEPTH = 8;

  // Inputs
  localparam int NUM_INPUTS = 3;
  localparam int INPUT_W = 2;

  typedef enum logic [INPUT_W-1:0] {
    INPUT_A = 2'd0,
    INPUT_B = 2'd1,
    INPUT_RECOVERY = 2'd2,
    INPUT_NONE = 2'd3
  } input_e;

  // Field widths
  localparam int SEQ_W = 64;
  localparam int TIME_W = 64;
  localparam int WORD_W = 64;
  localparam int KEEP_W = WORD_W / 8;
  localparam int GAP_COUNT_W = 16;
  localparam int LENGTH_W = $clog2(MAX_MESSAGE + 1);
  localparam int MESSAGE_W = MAX_MESSAGE * 8;
  localparam int FRAME_BYTES_W = 11;
  localparam int OFFSET_W = 7;
  localparam int TIMER_W = 32;
  localparam int RETRY_W = 8;
  localparam int REQUEST_COUNT_W = 16;
  localparam int COUNTER_W = 48;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [KEEP_W-1:0] keep_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [MESSAGE_W-1:0] message_data_t;
  typedef logic [GAP_COUNT_W-1:0] gap_count_t;
  typedef logic [TIMER_W-1:0] timer_t;

  // Frame limits, in bytes without FCS
  localparam int MIN_FRAME_BYTES = 60;
  localparam int MAX_FRAME_BYTES = 1518;
  localparam int VLAN_TAG_BYTES = 4;
  localparam int LARGEST_FRAME_BYTES = MAX_FRAME_BYTES + VLAN_TAG_BYTES;
  localparam int LARGEST_FRAME_FULL_WORDS = (LARGEST_FRAME_BYTES + KEEP_W - 1) / KEEP_W;

  // Largest frame in words of a buffer of the given size
  // A buffer too small for a real frame, as in the proofs, scales the largest
  // frame down to a quarter of itself so that its admission rule still admits
  // frames.
  function automatic int largest_frame_words(input int frame_words);
    if (frame_words >= 4 * LARGEST_FRAME_FULL_WORDS) begin
      return LARGEST_FRAME_FULL_WORDS;
    end
    return frame_words / 4;
  endfunction

  // Subtract sequence numbers by 16-bit parts
  // Each part's borrow selects between two precomputed differences of the
  // next part, so no carry ripples through 64 bits.
  function automatic seq_t subtract(input seq_t value, input seq_t base);
    seq_t result;
    logic borrow;
    logic [16:0] plain;
    logic [16:0] less;
    borrow = 1'b0;
    for (int part = 0; part < SEQ_W / 16; part++) begin
      plain = {1'b0, value[part*16+:16]} - {1'b0, base[part*16+:16]};
      less = {1'b0, value[part*16+:16]} + {1'b0, ~base[part*16+:16]};
      result[part*16+:16] = borrow ? less[15:0] : plain[15:0];
      borrow = borrow ? !less[16] : plain[16];
    end
    return result;
  endfunction

  // Compare sequence numbers as a log-depth tree of less and equal flags
  // Written out because synthesis builds a plain 64-bit less-than as a ripple
  // chain, which leaves the arbiter too little of its share between ports.
  function automatic logic sequence_below(input seq_t first, input seq_t second);
    seq_t less;
    seq_t same;
    less = ~first & second;
    same = ~(first ^ second);
    for (int span = 1; span < SEQ_W; span *= 2) begin
      for (int low = 0; low + span < SEQ_W; low += 2 * span) begin
        less[low] = less[low+span] | (same[low+span] & less[low]);
        same[low] = same[low+span] & same[low];
      end
    end
    return less[0];
  endfunction

  // Add one by 16-bit parts
  // A part steps when every part below it is all ones, so no carry ripples
  // through more than 16 bits.
  function automatic seq_t increment(input seq_t value);
    seq_t result;
    logic carry;
    carry = 1'b1;
    for (int part = 0; part < SEQ_W / 16; part++) begin
      result[part*16+:16] = carry ? value[part*16+:16] + 1'b1 : value[part*16+:16];
      carry = carry && (value[part*16+:16] == '1);
    end
    return result;
  endfunction

  // Ethernet, IPv4 and UDP constants
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] IP_PROTOCOL_UDP = 8'd17;
  localparam int ETHERNET_HEADER_BYTES = 14;
  localparam int IPV4_MIN_HEADER_BYTES = 20;
  localparam int UDP_HEADER_BYTES = 8;

  // Packet header, network byte order
  localparam int SESSION_BYTES = 10;
  localparam int PACKET_HEADER_BYTES = 20;
  localparam int LENGTH_FIELD_BYTES = 2;
  localparam logic [15:0] COUNT_HEARTBEAT = 16'h0000;
  localparam logic [15:0] COUNT_END_OF_SESSION = 16'hFFFF;

  typedef logic [SESSION_BYTES*8-1:0] session_t;

  typedef struct packed {
    session_t session;
    seq_t sequence_number;
    logic [15:0] count;
  } packet_header_t;

  // Request frame
  localparam int REQUEST_FRAME_BYTES = ETHERNET_HEADER_BYTES + IPV4_MIN_HEADER_BYTES
      + UDP_HEADER_BYTES + PACKET_HEADER_BYTES;
  localparam int REQUEST_FRAME_WORDS = (REQUEST_FRAME_BYTES + KEEP_W - 1) / KEEP_W;

  // Frame verdicts, in the order the checks are made
  typedef enum logic [3:0] {
    VERDICT_GOOD,
    VERDICT_MAC_ERROR,
    VERDICT_LENGTH,
    VERDICT_VERSION,
    VERDICT_HEADER_CHECKSUM,
    VERDICT_FRAGMENT,
    VERDICT_PROTOCOL,
    VERDICT_ADDRESS,
    VERDICT_PORT,
    VERDICT_UDP_LENGTH,
    VERDICT_UDP_CHECKSUM,
    VERDICT_SHORT,
    VERDICT_SESSION,
    VERDICT_DISABLED
  } verdict_e;

  // Frame end as it leaves the receiver
  typedef struct packed {
    verdict_e verdict;
    logic [OFFSET_W-1:0] payload_offset;
    logic [FRAME_BYTES_W-1:0] payload_bytes;
    stamp_t receive_time;
  } frame_end_t;

  // Stream event from a splitter
  // A stream head reads EVENT_NONE while its queue is empty.
  typedef enum logic [1:0] {
    EVENT_MESSAGE,
    EVENT_HEARTBEAT,
    EVENT_END_OF_SESSION,
    EVENT_NONE
  } event_kind_e;

  typedef struct packed {
    event_kind_e kind;
    seq_t sequence_number;
    length_t length;
    message_data_t data;
    stamp_t receive_time;
  } stream_event_t;

  // Message as held in the window
  typedef struct packed {
    input_e source;
    stamp_t receive_time;
    length_t length;
    message_data_t data;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // Egress beat
  typedef enum logic [1:0] {
    BEAT_MESSAGE = 2'd0,
    BEAT_GAP = 2'd1,
    BEAT_END_OF_SESSION = 2'd2
  } beat_kind_e;

  typedef struct packed {
    stamp_t time_ns;
    gap_count_t count;
    seq_t sequence_number;
    input_e source;
    beat_kind_e kind;
  } egress_user_t;

  localparam int EGRESS_DATA_W = MESSAGE_W;
  localparam int EGRESS_KEEP_W = EGRESS_DATA_W / 8;
  localparam int EGRESS_USER_W = $bits(egress_user_t);

  typedef struct packed {
    egress_user_t user;
    logic [EGRESS_KEEP_W-1:0] keep;
    message_data_t data;
  } egress_beat_t;


  // Per-input filter
  typedef struct packed {
    logic [31:0] address;
    logic [15:0] port;
  } filter_t;

  // Request header template
  typedef struct packed {
    logic [47:0] destination_mac;
    logic [47:0] source_mac;
    logic [31:0] source_address;
    logic [31:0] destination_address;
    logic [15:0] source_port;
    logic [15:0] destination_port;
    logic [7:0]  type_of_service;
    logic [7:0]  time_to_live;
  } template_t;

  // Configuration
  typedef struct packed {
    logic enable;
    logic recovery_enable;
    logic session_check;
    session_t session;
    filter_t [NUM_INPUTS-1:0] filter;
    seq_t start_sequence;
    template_t request_template;
    timer_t ab_wait;
    timer_t request_timeout;
    logic [RETRY_W-1:0] retry_limit;
    logic [REQUEST_COUNT_W-1:0] max_request;
    timer_t line_timeout;
  } config_t;

  // Control port
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PARAMETERS = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CONTROL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_INTERRUPT_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_INTERRUPT_MASK = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COUNTER_CLEAR = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_START_SEQ_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_START_SEQ_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EXPECTED_LO = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EXPECTED_HI = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HIGHEST_LO = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_HIGHEST_HI = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_WINDOW_PEAK = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_AB_WAIT = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REQUEST_TIMEOUT = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_RETRY_LIMIT = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_MAX_REQUEST = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINE_TIMEOUT = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SESSION_0 = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SESSION_1 = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SESSION_2 = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FILTER_BASE = 12'h080;
  localparam int FILTER_STRIDE = 16;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_FILTER_ADDRESS = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_FILTER_PORT = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TEMPLATE_BASE = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_DESTINATION_MAC_LO = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_DESTINATION_MAC_HI = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_SOURCE_MAC_LO = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_SOURCE_MAC_HI = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_SOURCE_ADDRESS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_DESTINATION_ADDRESS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_PORTS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] OFFSET_IP_FIELDS = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_INPUT_COUNTER_BASE = 12'h400;
  localparam int INPUT_COUNTER_STRIDE = 256;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_FEED_COUNTER_BASE = 12'h700;

  // Control and status bits
  localparam int CONTROL_ENABLE = 0;
  localparam int CONTROL_RECOVERY_ENABLE = 1;
  localparam int SESSION_CHECK_BIT = 16;

  localparam int STATUS_ENABLED = 0;
  localparam int STATUS_STARTED = 1;
  localparam int STATUS_ENDED = 2;
  localparam int STATUS_STALL = 3;
  localparam int STATUS_REQUEST_OUTSTANDING = 4;
  localparam int STATUS_LINE_A_UP = 8;
  localparam int STATUS_LINE_B_UP = 9;

  // Interrupt sources
  localparam int NUM_INTERRUPTS = 5;
  localparam int INTERRUPT_LINE_A_DOWN = 0;
  localparam int INTERRUPT_LINE_B_DOWN = 1;
  localparam int INTERRUPT_GAP_LOST = 2;
  localparam int INTERRUPT_END_OF_SESSION = 3;
  localparam int INTERRUPT_REFUSED_WRITE = 4;

  // Counters of each input, in the order of their addresses
  typedef enum logic [4:0] {
    INPUT_FRAMES,
    INPUT_ACCEPTED,
    INPUT_DROP_MAC_ERROR,
    INPUT_DROP_LENGTH,
    INPUT_DROP_VERSION,
    INPUT_DROP_HEADER_CHECKSUM,
    INPUT_DROP_FRAGMENT,
    INPUT_DROP_PROTOCOL,
    INPUT_DROP_ADDRESS,
    INPUT_DROP_PORT,
    INPUT_DROP_UDP_LENGTH,
    INPUT_DROP_UDP_CHECKSUM,
    INPUT_DROP_SHORT,
    INPUT_DROP_SESSION,
    INPUT_DROP_DISABLED,
    INPUT_DROP_NO_ROOM,
    INPUT_MALFORMED,
    INPUT_SKIPPED,
    INPUT_HEARTBEATS,
    INPUT_END_PACKETS,
    INPUT_MESSAGES,
    INPUT_DUPLICATES,
    INPUT_LAST_GOOD_TIME
  } input_counter_e;

  localparam int NUM_INPUT_COUNTERS = 23;

  // Counters of the feed
  typedef enum logic [3:0] {
    FEED_DELIVERED,
    FEED_GAPS_OPENED,
    FEED_GAPS_FILLED,
    FEED_REQUESTS,
    FEED_REPEATS,
    FEED_RECOVERED,
    FEED_LOST,
    FEED_FORCED
  } feed_counter_e;

  localparam int NUM_FEED_COUNTERS = 8;

  // Block code "GF" and release 1.0
  localparam logic [15:0] BLOCK_CODE = 16'h4746;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [31:0] BLOCK_ID = {BLOCK_CODE, VERSION_MAJOR, VERSION_MINOR};

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

endpackage
