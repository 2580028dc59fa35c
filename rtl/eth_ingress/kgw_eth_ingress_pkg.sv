// Ethernet ingress definitions

package kgw_eth_ingress_pkg;
  import kgw_pkg::*;

  // Receive contexts of one port
  localparam int unsigned NUM_CONTEXTS = 2;
  localparam int unsigned CONTEXT_EXPRESS = 0;
  localparam int unsigned CONTEXT_PREEMPT = 1;

  // Header capture, the first 24 bytes of a frame
  localparam int unsigned HEADER_BEATS = 6;
  localparam int unsigned BEAT_W = 10;

  // Frames in the buffer
  localparam int unsigned MAX_FRAME_CELLS = 48;
  localparam int unsigned CELL_INDEX_W = 6;
  localparam int unsigned MAX_FRAME_BYTES = MAX_FRAME_CELLS * CELL_BYTES;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned HANDLE_DEPTH = NUM_SLOTS * 64;
  localparam int unsigned HANDLE_ADDR_W = SLOT_W + CELL_INDEX_W;
  localparam int unsigned STAGE_CELLS = 4;
  localparam int unsigned STAGE_W = 2;
  localparam int unsigned ALLOC_LATENCY = 6;

  // Stream identification
  localparam int unsigned NUM_WAYS = 4;
  localparam int unsigned WAY_SLOTS = 128;
  localparam int unsigned WAY_SLOT_W = 7;
  localparam int unsigned ID_ENTRIES = NUM_WAYS * WAY_SLOTS;
  localparam int unsigned KEY_W = 60;
  localparam int unsigned ID_WORD_W = KEY_W + 1 + STREAM_W;

  // Identification entry fields
  localparam int unsigned ID_VALID_BIT = 63;
  localparam int unsigned ID_STREAM_LSB = 64;

  // Stream filter entry fields
  localparam int unsigned FILTER_ENABLE_BIT = 0;
  localparam int unsigned FILTER_CONTAINER_BIT = 1;
  localparam int unsigned FILTER_SDU_LSB = 16;
  localparam int unsigned SDU_W = 12;
  localparam int unsigned FILTER_GATE_MODE_LSB = 32;
  localparam int unsigned FILTER_GATE_TC_LSB = 36;
  localparam int unsigned FILTER_STICKY_ENABLE_BIT = 40;
  localparam int unsigned FILTER_STICKY_CLOSED_BIT = 41;
  localparam int unsigned FILTER_METER_ENABLE_BIT = 48;
  localparam int unsigned FILTER_METER_LSB = 56;

  typedef enum logic [1:0] {
    GATE_OPEN   = 2'd0,
    GATE_CLOSED = 2'd1,
    GATE_FOLLOW = 2'd2
  } gate_mode_e;

  typedef struct packed {
    logic [7:0]       meter;
    logic             meter_enable;
    logic             sticky_enable;
    logic [TC_W-1:0]  gate_tc;
    logic [1:0]       gate_mode;
    logic [SDU_W-1:0] max_sdu;
    logic             container;
    logic             enable;
  } filter_t;

  localparam int unsigned FILTER_W = $bits(filter_t);

  // Flow meter entry fields
  // One token is 1/(1000 * 65536) byte.
  localparam int unsigned RATE_W = 24;
  localparam int unsigned BURST_W = 16;
  localparam int unsigned TOKEN_W = 42;
  localparam int unsigned TOKEN_FRACTION_W = 16;
  localparam int unsigned METER_CIR_LSB = 0;
  localparam int unsigned METER_CBS_LSB = 32;
  localparam int unsigned METER_EIR_LSB = 64;
  localparam int unsigned METER_EBS_LSB = 96;
  localparam int unsigned METER_WALK_PERIOD = 16;

  typedef struct packed {
    logic [RATE_W-1:0]  cir;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0]  eir;
    logic [BURST_W-1:0] ebs;
  } meter_config_t;

  typedef struct packed {
    meter_config_t       rates;
    logic [TOKEN_W-1:0]  committed;
    logic [TOKEN_W-1:0]  excess;
    time_t               last;
  } meter_state_t;

  typedef enum logic [1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2
  } color_e;

  typedef enum logic [1:0] {
    METER_OP_FRAME   = 2'd0,
    METER_OP_REFRESH = 2'd1,
    METER_OP_READ    = 2'd2,
    METER_OP_WRITE   = 2'd3
  } meter_op_e;

  // Parsed header of one frame
  typedef struct packed {
    logic [47:0]      destination;
    logic             vlan;
    logic [11:0]      vid;
    logic [2:0]       pcp;
    logic             rtag;
    logic [SEQ_W-1:0] sequence_number;
    logic [15:0]      ethertype;
    logic [4:0]       header_bytes;
  } header_t;

  // Lookup answer for one context
  typedef struct packed {
    logic    hit;
    stream_t stream;
    filter_t filter;
  } lookup_t;

  // Frame end, from a context to the verdict
  typedef struct packed {
    header_t                 header;
    lookup_t                 lookup;
    logic [FRAME_LEN_W-1:0]  length;
    logic                    mac_error;
    logic                    too_long;
    logic                    no_buffer;
    logic                    overrun;
    logic                    has_slot;
    logic [SLOT_W-1:0]       slot;
    logic [CELL_INDEX_W-1:0] cells;
    logic [NUM_TC-1:0]       gate_state;
    time_t                   rx_time;
    logic [SECONDS_W-1:0]    rx_seconds;
    logic [NANOS_W-1:0]      rx_nanos;
  } frame_end_t;

  // Work for the drain, in retire order
  typedef struct packed {
    logic                    context_index;
    logic [SLOT_W-1:0]       slot;
    logic [CELL_INDEX_W-1:0] cells;
    logic                    send;
    logic                    host;
    desc_t                   desc;
  } job_t;

  localparam int unsigned JOB_DEPTH = 4;

  // Best-effort pending list toward the host
  localparam int unsigned HOST_LIST_FRAMES = 4;
  localparam int unsigned HOST_LIST_CELLS = 64;
  localparam int unsigned EVENT_DEPTH = 8;

  // Registers
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_CONTROL = 10'h001;

  // Identification key, destination first byte in bits 59:52
  function automatic logic [63:0] stream_key(input logic [47:0] destination, input logic [11:0] vid);
    return {4'b0, destination, vid};
  endfunction

  // Tokens for a byte count, and the same count in units of 2^16 tokens
  function automatic logic [TOKEN_W-TOKEN_FRACTION_W-1:0] scale_bytes_whole(input logic [BURST_W-1:0] bytes);
    logic [TOKEN_W-TOKEN_FRACTION_W-1:0] wide;
    wide = (TOKEN_W - TOKEN_FRACTION_W)'(bytes);
    return (wide << 10) - (wide << 4) - (wide << 3);
  endfunction

  function automatic logic [TOKEN_W-1:0] scale_bytes(input logic [BURST_W-1:0] bytes);
    return {scale_bytes_whole(bytes), TOKEN_FRACTION_W'(0)};
  endfunction

endpackage
