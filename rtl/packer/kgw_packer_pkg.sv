// Packer local definitions

package kgw_packer_pkg;
  import kgw_pkg::*;

  // Queues, one per stream and source channel
  localparam int unsigned QUEUE_W = STREAM_W + CAN_CH_W;
  localparam int unsigned NUM_QUEUE_SLOTS = 1 << QUEUE_W;

  // Calendar
  localparam int unsigned CAL_DEPTH = 512;
  localparam int unsigned CAL_INDEX_W = 9;
  localparam int unsigned CAL_LENGTH_W = 10;
  localparam int unsigned CAL_ENTRY_W = TIME_W + STREAM_W;

  // Intake allowance in ns
  // Slots fire this much later than the packing lead alone gives, so that a CAN frame handed over
  // up to the lead before its slot is eligible. It is 507 clocks, the worst-case intake of 501
  // clocks to the head flit, two more flits, 3 clocks of fabric and the clock after the tail.
  localparam int unsigned INTAKE_ALLOWANCE = 1_521;

  // Selection
  localparam int unsigned AGE_W = 28;
  localparam int unsigned QUANTUM_W = 11;
  localparam int unsigned QUANTUM_MIN = RECORD_MAX_BYTES;
  localparam int unsigned QUANTUM_RESET = 128;
  localparam int unsigned DEFICIT_W = 16;
  localparam int unsigned WINDOW_DEPTH = 4;
  localparam int unsigned RECORD_COUNT_W = 7;
  localparam int unsigned RECORD_BYTES_W = 11;

  // Container layout
  localparam int unsigned CONTAINER_TIME_WORD = 8;
  localparam int unsigned MIN_FRAME_WORDS = MIN_FRAME_BYTES / 4;
  localparam int unsigned MAX_FRAME_CELLS = (CONTAINER_MAX_FRAME + CELL_BYTES - 1) / CELL_BYTES;
  localparam int unsigned FRAME_WORD_W = 9;
  localparam int unsigned CELL_WORD_W = $clog2(CELL_WORDS);
  localparam int unsigned CELL_INDEX_W = 6;

  // Handle lists toward the fabric hold one container being sent and one being built,
  // rounded up to a power of two so that no list read reaches past its storage
  localparam int unsigned SEND_LIST_DEPTH = 128;

  typedef logic [QUEUE_W-1:0] queue_t;

  typedef enum logic [1:0] {
    QOP_ENQUEUE  = 2'd0,
    QOP_SNAPSHOT = 2'd1,
    QOP_POP      = 2'd2
  } queue_op_e;

  typedef struct packed {
    cell_t                   head;
    cell_t                   tail;
    logic [CELL_COUNT_W-1:0] count;
  } queue_state_t;

  // Build side queue operation
  typedef struct packed {
    queue_op_e op;
    queue_t    queue_index;
    cell_t     record;
  } queue_request_t;

  // Frame descriptor, stored at the record's first cell handle
  typedef struct packed {
    cell_t                   cell1;
    cell_t                   cell2;
    logic [RECORD_LEN_W-1:0] length;
    time_t                   intake_age;
  } record_desc_t;

  // A queued record as the builder sees it
  typedef struct packed {
    cell_t                   handle;
    cell_t                   cell1;
    cell_t                   cell2;
    logic [RECORD_LEN_W-1:0] length;
  } record_ref_t;

  // Prefetched queue head
  typedef struct packed {
    record_ref_t record;
    time_t       age;
    logic        expired;
    logic        aged;
  } window_entry_t;

  // Expired record on its way to be freed and counted
  typedef struct packed {
    record_ref_t record;
    stream_t     stream;
    can_ch_t     channel;
  } drop_entry_t;

  // Fired slot, with the restart counts of both ports as it fired
  typedef struct packed {
    logic [NUM_PORTS-1:0][2:0] restart_count;
    stream_t                   stream;
    logic [LINEAR_W-1:0]       container_time;
  } slot_fire_t;

  // Stream table entry as stored, reserved bits dropped
  typedef struct packed {
    logic [AGE_W-1:0] aging_threshold;
    logic [AGE_W-1:0] max_age;
    logic [TC_W-1:0]  tc;
    logic [1:0]       port_mask;
    logic [2:0]       pcp;
    logic [11:0]      vid;
    logic [47:0]      destination;
  } stream_config_t;

  // Container fields the builder needs
  typedef struct packed {
    logic [NUM_PORTS-1:0][2:0] restart_count;
    stream_t             stream;
    logic [LINEAR_W-1:0] container_time;
    logic [1:0]          port_mask;
    logic [TC_W-1:0]     tc;
    logic [2:0]          pcp;
    logic [11:0]         vid;
    logic [47:0]         destination;
  } container_info_t;

  // Container builder steps
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_TIME_HIGH,
    ST_TIME_LOW,
    ST_RECORDS,
    ST_PAD,
    ST_FLUSH,
    ST_WAIT,
    ST_CELL0,
    ST_PACKETS,
    ST_STATS,
    ST_DRAIN,
    ST_DONE
  } stream_state_e;

  // One copy of a finished container for the sender
  typedef struct packed {
    logic                   port;
    logic                   abandoned;
    logic [CELL_INDEX_W-1:0] cells;
    desc_eth_egress_t       desc;
  } packet_entry_t;

  // Deficit RAM word: round pointer and one deficit per channel
  typedef struct packed {
    can_ch_t                            pointer;
    logic [NUM_CAN-1:0][DEFICIT_W-1:0]  deficit;
  } drr_state_t;

  // Stream table field positions in the 128-bit entry
  // Reserved bits of the entry are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stream_config_t unpack_stream(input logic [TABLE_DATA_W-1:0] data);
    stream_config_t config_word;
    config_word.destination = data[47:0];
    config_word.vid = data[59:48];
    config_word.pcp = data[62:60];
    config_word.port_mask = data[65:64];
    config_word.tc = data[70:68];
    config_word.max_age = data[99:72];
    config_word.aging_threshold = data[127:100];
    return config_word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [TABLE_DATA_W-1:0] pack_stream(input stream_config_t config_word);
    logic [TABLE_DATA_W-1:0] data;
    data = '0;
    data[47:0] = config_word.destination;
    data[59:48] = config_word.vid;
    data[62:60] = config_word.pcp;
    data[65:64] = config_word.port_mask;
    data[70:68] = config_word.tc;
    data[99:72] = config_word.max_age;
    data[127:100] = config_word.aging_threshold;
    return data;
  endfunction

  // Cells a record occupies
  function automatic logic [1:0] record_cells(input logic [RECORD_LEN_W-1:0] length);
    if (length > RECORD_LEN_W'(2 * CELL_BYTES)) begin
      return 2'd3;
    end else if (length > RECORD_LEN_W'(CELL_BYTES)) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

endpackage
