// Khondalite-GW shared definitions

package kgw_pkg;

  // Clock and time
  localparam int unsigned TIME_W = 32;
  localparam int unsigned LINEAR_W = 64;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned SECONDS_W = 48;
  localparam int unsigned NANOS_W = 30;
  localparam int unsigned INIT_SWEEP_CYCLES = 2112;

  // Block dimensions
  localparam int unsigned NUM_CAN = 6;
  localparam int unsigned CAN_CH_W = 3;
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned PORT_W = 1;
  localparam int unsigned NUM_STREAMS = 256;
  localparam int unsigned STREAM_W = 8;
  localparam int unsigned NUM_TC = 8;
  localparam int unsigned TC_W = 3;

  // Shared buffer
  localparam int unsigned NUM_CELLS = 2048;
  localparam int unsigned CELL_W = 11;
  localparam int unsigned CELL_BYTES = 32;
  localparam int unsigned CELL_BITS = 256;
  localparam int unsigned CELL_WORDS = 8;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned CELL_COUNT_W = 12;

  // Accounts of 256 streams, then eight system accounts
  localparam int unsigned NUM_ACCOUNTS = 264;
  localparam int unsigned ACCOUNT_W = 9;
  localparam logic [ACCOUNT_W-1:0] ACCOUNT_HOST_TO_PORT = 9'd256;
  localparam logic [ACCOUNT_W-1:0] ACCOUNT_PORT_TO_HOST = 9'd257;
  localparam logic [ACCOUNT_W-1:0] ACCOUNT_LOCAL_FWD_BASE = 9'd258;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [ACCOUNT_W-1:0] account_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [CAN_CH_W-1:0] can_ch_t;
  typedef logic [TIME_W-1:0] time_t;

  // Cell class recorded per cell in the link RAM
  typedef enum logic {
    CLASS_RESERVED = 1'b0,
    CLASS_SHARED   = 1'b1
  } cell_class_e;

  // CAN frame limits
  localparam int unsigned CAN_ID_W = 29;
  localparam int unsigned DLC_W = 4;
  localparam int unsigned TX_TAG_W = 4;

  typedef struct packed {
    logic [CAN_ID_W-1:0] id;
    logic                ide;
    logic                fdf;
    logic                brs;
    logic                esi;
    logic [DLC_W-1:0]    dlc;
  } can_header_t;

  // Data length code to byte count
  function automatic logic [6:0] dlc_to_bytes(input logic [DLC_W-1:0] dlc, input logic fdf);
    logic [6:0] bytes;
    if (!fdf || dlc <= 4'd8) begin
      bytes = (dlc > 4'd8) ? 7'd8 : {3'd0, dlc};
    end else begin
      unique case (dlc)
        4'd9:    bytes = 7'd12;
        4'd10:   bytes = 7'd16;
        4'd11:   bytes = 7'd20;
        4'd12:   bytes = 7'd24;
        4'd13:   bytes = 7'd32;
        4'd14:   bytes = 7'd48;
        default: bytes = 7'd64;
      endcase
    end
    return bytes;
  endfunction

  // CAN record, as stored in cells and carried in containers
  localparam int unsigned RECORD_HEADER_BYTES = 12;
  localparam int unsigned RECORD_MAX_BYTES = 76;
  localparam int unsigned RECORD_LEN_W = 7;

  function automatic logic [RECORD_LEN_W-1:0] record_bytes(input logic [DLC_W-1:0] dlc,
                                                           input logic fdf);
    logic [6:0] data_bytes;
    data_bytes = dlc_to_bytes(dlc, fdf);
    return RECORD_LEN_W'(RECORD_HEADER_BYTES)
        + RECORD_LEN_W'({data_bytes[6:2] + 5'(data_bytes[1:0] != 2'd0), 2'b00});
  endfunction

  // Record word 0, most significant byte first on the wire
  typedef struct packed {
    logic [7:0]       length;
    logic [2:0]       channel;
    logic             ide;
    logic             fdf;
    logic             brs;
    logic             esi;
    logic             reserved_flag;
    logic [DLC_W-1:0] dlc;
    logic [3:0]       reserved_nibble;
    logic [7:0]       reserved_byte;
  } record_word0_t;

  // Container frame
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_RTAG = 16'hF1C1;
  localparam logic [15:0] ETHERTYPE_CONTAINER = 16'h88B5;
  localparam logic [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [7:0] CONTAINER_VERSION = 8'h01;
  localparam int unsigned CONTAINER_PREFIX_BYTES = 24;
  localparam int unsigned CONTAINER_HEADER_BYTES = 16;
  localparam int unsigned CONTAINER_MAX_RECORD_BYTES = 1476;
  localparam int unsigned CONTAINER_MAX_FRAME =
      CONTAINER_PREFIX_BYTES + CONTAINER_HEADER_BYTES + CONTAINER_MAX_RECORD_BYTES;
  localparam int unsigned CONTAINER_MAX_RECORDS = 123;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned FRAME_LEN_W = 12;

  // Fabric endpoints
  localparam int unsigned NUM_SOURCES = 6;
  localparam int unsigned NUM_SINKS = 6;
  localparam int unsigned ENDPOINT_W = 3;
  localparam int unsigned NUM_VCS = 2;
  localparam int unsigned SINK_FIFO_DEPTH = 4;

  typedef enum logic [ENDPOINT_W-1:0] {
    SRC_CAN_INGRESS = 3'd0,
    SRC_ETH_INGRESS_A = 3'd1,
    SRC_ETH_INGRESS_B = 3'd2,
    SRC_HOST_INGRESS = 3'd3,
    SRC_PACKER = 3'd4,
    SRC_UNPACKER = 3'd5
  } source_e;

  typedef enum logic [ENDPOINT_W-1:0] {
    SINK_PACKER = 3'd0,
    SINK_CAN_EGRESS = 3'd1,
    SINK_UNPACKER = 3'd2,
    SINK_HOST_EGRESS = 3'd3,
    SINK_ETH_EGRESS_A = 3'd4,
    SINK_ETH_EGRESS_B = 3'd5
  } sink_e;

  typedef enum logic {
    VC_SCHEDULED   = 1'b0,
    VC_BEST_EFFORT = 1'b1
  } vc_e;

  // Head-flit descriptors, one layout per sink, all DESC_W wide
  localparam int unsigned DESC_W = 96;
  typedef logic [DESC_W-1:0] desc_t;

  // Packer sink, one CAN record from CAN ingress
  typedef struct packed {
    logic [13:0]             reserved;
    stream_t                 stream;
    can_ch_t                 channel;
    logic [RECORD_LEN_W-1:0] length;
    time_t                   sof_time;
    time_t                   intake_age;
  } desc_packer_t;

  // CAN egress sink, one CAN record for one channel
  typedef struct packed {
    logic [7:0]              reserved;
    logic                    local_forward;
    stream_t                 stream;
    can_ch_t                 channel;
    logic [RECORD_LEN_W-1:0] length;
    can_header_t             header;
    time_t                   launch_time;
  } desc_can_egress_t;

  // Unpacker sink, one received container
  typedef struct packed {
    logic [26:0]            reserved;
    logic                   port;
    stream_t                stream;
    logic [FRAME_LEN_W-1:0] length;
    logic [15:0]            sequence_number;
    time_t                  rx_time;
  } desc_unpacker_t;

  // Ethernet egress sink, one frame for one port
  typedef struct packed {
    logic [13:0]            reserved;
    logic [2:0]             restart_count;
    logic                   from_host;
    logic                   timestamp_request;
    logic [7:0]             timestamp_tag;
    logic [TC_W-1:0]        tc;
    stream_t                stream;
    logic [FRAME_LEN_W-1:0] length;
    logic [13:0]            reserved_low;
    time_t                  container_time;
  } desc_eth_egress_t;

  // Host egress sink, one frame for the host
  typedef struct packed {
    logic [3:0]             reserved;
    logic                   rx_context;
    logic                   port;
    logic [FRAME_LEN_W-1:0] length;
    logic [SECONDS_W-1:0]   rx_seconds;
    logic [NANOS_W-1:0]     rx_nanos;
  } desc_host_egress_t;

  // Flit
  // The endpoint field names the sink on a source port and the source on a sink port.
  typedef struct packed {
    logic [ENDPOINT_W-1:0] endpoint;
    logic                  head;
    logic                  tail;
    cell_t                 handle;
    desc_t                 desc;
  } flit_t;

  // Cell bytes, byte k of a frame or record at bits [8k+7:8k]
  function automatic logic [31:0] swap32(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Drop reasons, one statistics counter each
  typedef enum logic [4:0] {
    DROP_NONE          = 5'd0,
    DROP_NO_RULE       = 5'd1,
    DROP_MALFORMED     = 5'd2,
    DROP_POLICED       = 5'd3,
    DROP_NO_BUFFER     = 5'd4,
    DROP_CONGESTED     = 5'd5,
    DROP_EXPIRED       = 5'd6,
    DROP_TX_QUEUE_FULL = 5'd7,
    DROP_MAC_ERROR     = 5'd8,
    DROP_LENGTH        = 5'd9,
    DROP_FILTERED      = 5'd10,
    DROP_GATE_CLOSED   = 5'd11,
    DROP_METER_RED     = 5'd12,
    DROP_FRER_DISCARD  = 5'd13,
    DROP_BAD_VERSION   = 5'd14,
    DROP_BAD_LENGTH    = 5'd15,
    DROP_BAD_COUNT     = 5'd16,
    DROP_BAD_DLC       = 5'd17,
    DROP_TRUNCATED     = 5'd18,
    DROP_OVERSIZE      = 5'd19,
    DROP_NO_HOST       = 5'd20,
    DROP_LATE          = 5'd21,
    DROP_LAUNCH_RANGE  = 5'd22,
    DROP_TIME_STEP     = 5'd23
  } drop_reason_e;

  // Statistics events
  typedef enum logic [1:0] {
    STAT_SET_STREAM  = 2'd0,
    STAT_SET_CHANNEL = 2'd1,
    STAT_SET_PORT    = 2'd2
  } stat_set_e;

  localparam int unsigned STAT_COUNTER_W = 6;

  // Counters of each set, drop reasons from 0 to 31 and events after them
  typedef enum logic [STAT_COUNTER_W-1:0] {
    STAT_FRAMES_IN         = 6'd32,
    STAT_FRAMES_OUT        = 6'd33,
    STAT_FRER_PASSED       = 6'd34,
    STAT_FRER_DISCARDED    = 6'd35,
    STAT_FRER_OUT_OF_ORDER = 6'd36,
    STAT_FRER_ROGUE        = 6'd37,
    STAT_FRER_LOST         = 6'd38,
    STAT_FRER_RESETS       = 6'd39,
    STAT_FRER_TAGLESS      = 6'd40,
    STAT_METER_YELLOW      = 6'd41,
    STAT_LATE              = 6'd42,
    STAT_STALE_STATUS      = 6'd43,
    STAT_ABORTS            = 6'd44,
    STAT_CONTAINERS        = 6'd45,
    STAT_EMPTY_CONTAINERS  = 6'd46,
    STAT_BACKLOG           = 6'd47
  } stat_counter_e;

  typedef struct packed {
    stat_set_e                 set;
    logic [STREAM_W-1:0]       index;
    logic [STAT_COUNTER_W-1:0] counter;
  } stat_event_t;

  // Table access bus
  localparam int unsigned TABLE_ID_W = 6;
  localparam int unsigned TABLE_INDEX_W = 12;
  localparam int unsigned TABLE_DATA_W = 128;
  localparam int unsigned STAGE_DEPTH = 16;

  typedef enum logic [TABLE_ID_W-1:0] {
    TABLE_CAN_EXACT       = 6'd0,
    TABLE_CAN_MASKED      = 6'd1,
    TABLE_CAN_POLICER     = 6'd2,
    TABLE_CAN_DEFAULT     = 6'd3,
    TABLE_ACCOUNT         = 6'd4,
    TABLE_PACKER_STREAM   = 6'd5,
    TABLE_CALENDAR_A      = 6'd6,
    TABLE_CALENDAR_B      = 6'd7,
    TABLE_FRER_STREAM     = 6'd8,
    TABLE_STREAM_ID_A     = 6'd9,
    TABLE_STREAM_ID_B     = 6'd10,
    TABLE_STREAM_FILTER_A = 6'd11,
    TABLE_STREAM_FILTER_B = 6'd12,
    TABLE_METER_A         = 6'd13,
    TABLE_METER_B         = 6'd14,
    TABLE_RX_MAP          = 6'd15,
    TABLE_GATE_LIST_A     = 6'd16,
    TABLE_GATE_LIST_B     = 6'd17,
    TABLE_TC_CONFIG_A     = 6'd18,
    TABLE_TC_CONFIG_B     = 6'd19
  } table_id_e;

  // Unit register window
  localparam int unsigned CSR_ADDR_W = 10;

  // Gate list entry operations
  typedef enum logic [1:0] {
    GATE_OP_SET         = 2'd0,
    GATE_OP_SET_HOLD    = 2'd1,
    GATE_OP_SET_RELEASE = 2'd2
  } gate_op_e;

  // FRER
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned HISTORY_MAX = 32;
  localparam int unsigned NUM_RX_CONTEXTS = 4;

  typedef enum logic [1:0] {
    FRER_PASS    = 2'd0,
    FRER_DISCARD = 2'd1,
    FRER_ROGUE   = 2'd2
  } frer_verdict_e;

  // Lookup key hashes
  localparam logic [31:0] HASH_CRC32_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] HASH_CRC32C_POLY = 32'h1EDC_6F41;

  // Shift a key in from bit 63 down, starting from all ones
  function automatic logic [31:0] hash_shift(input logic [63:0] key, input logic [31:0] poly);
    logic [31:0] state;
    state = '1;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      state = {state[30:0], 1'b0} ^ ((state[31] ^ key[bit_index]) ? poly : '0);
    end
    return state;
  endfunction

  // Key bits that each CRC bit depends on
  function automatic logic [31:0][63:0] hash_masks(input logic [31:0] poly);
    logic [31:0][63:0] masks;
    logic [31:0] column;
    for (int key_bit = 0; key_bit < 64; key_bit++) begin
      column = hash_shift(64'd1 << key_bit, poly) ^ hash_shift('0, poly);
      for (int crc_bit = 0; crc_bit < 32; crc_bit++) begin
        masks[crc_bit][key_bit] = column[crc_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0][63:0] HASH_CRC32_MASKS = hash_masks(HASH_CRC32_POLY);
  localparam logic [31:0][63:0] HASH_CRC32C_MASKS = hash_masks(HASH_CRC32C_POLY);
  localparam logic [31:0] HASH_CRC32_ZERO = hash_shift('0, HASH_CRC32_POLY);
  localparam logic [31:0] HASH_CRC32C_ZERO = hash_shift('0, HASH_CRC32C_POLY);

  // Form each CRC bit as the parity of its key bits
  // Written as one parity per bit, the hash is a shallow XOR tree rather than the chain of
  // 64 shift steps that synthesis keeps from the loop form.
  function automatic logic [31:0] hash_parity(input logic [63:0] key,
                                              input logic [31:0][63:0] masks,
                                              input logic [31:0] zero);
    logic [31:0] crc;
    for (int crc_bit = 0; crc_bit < 32; crc_bit++) begin
      crc[crc_bit] = zero[crc_bit] ^ (^(key & masks[crc_bit]));
    end
    return crc;
  endfunction

  function automatic logic [31:0] hash_crc32(input logic [63:0] key);
    return hash_parity(key, HASH_CRC32_MASKS, HASH_CRC32_ZERO);
  endfunction

  function automatic logic [31:0] hash_crc32c(input logic [63:0] key);
    return hash_parity(key, HASH_CRC32C_MASKS, HASH_CRC32C_ZERO);
  endfunction

  // Wrap-safe test that now is at or after target
  function automatic logic time_reached(input time_t now, input time_t target);
    time_t difference;
    difference = now - target;
    return !difference[TIME_W-1];
  endfunction

endpackage
