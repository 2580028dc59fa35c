// CAN egress local definitions

package kgw_can_egress_pkg;
  import kgw_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned QUEUED_W = 6;
  localparam int unsigned FRAME_CELLS = 3;
  localparam int unsigned KEY_W = 30;
  localparam int unsigned BACKLOG_W = 8;
  localparam logic [BACKLOG_W-1:0] BACKLOG_LIMIT_RESET = 8'd96;
  localparam int unsigned SLOTS = 256;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned KEY_ENTRIES = 256;
  localparam int unsigned KEY_INDEX_W = 8;
  localparam int unsigned KEY_COUNT_W = 9;
  localparam int unsigned GIVEBACK_MARGIN_NS = 256;

  // Register word offsets
  localparam logic [CSR_ADDR_W-1:0] REG_CONTROL = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_LATE_COUNT = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_BACKLOG_LIMIT_BASE = 10'h008;
  localparam logic [CSR_ADDR_W-1:0] REG_CHANNEL_STATUS_BASE = 10'h010;

  // Frame as it moves between queue and backlog
  typedef struct packed {
    can_header_t                  header;
    time_t                        launch;
    logic [1:0]                   cell_count;
    cell_t [FRAME_CELLS-1:0]      cells;
  } frame_t;

  // Queue entry, kept in flops
  typedef struct packed {
    logic   valid;
    logic   due;
    logic   chosen;
    logic   retired;
    frame_t frame;
  } entry_t;

  // Backlog chain of one key, kept per key entry
  typedef struct packed {
    logic [SLOT_W-1:0] head;
    logic [SLOT_W-1:0] tail;
    time_t             last;
  } chain_t;

  // Next frame of a key's chain, kept per slot
  typedef struct packed {
    logic [SLOT_W-1:0] next;
    time_t             launch;
  } successor_t;

  // Channel operations
  typedef enum logic [1:0] {
    OP_ARRIVE   = 2'd0,
    OP_REFILL   = 2'd1,
    OP_GIVEBACK = 2'd2
  } op_e;

  // Arbitration order: base ID, then IDE, then the 18-bit extension
  function automatic logic [KEY_W-1:0] id_key(input logic [CAN_ID_W-1:0] id, input logic ide);
    if (ide) begin
      return {id[28:18], 1'b1, id[17:0]};
    end
    return {id[10:0], 1'b0, 18'd0};
  endfunction

  // Payload words of a frame
  function automatic logic [4:0] payload_beats(input logic [DLC_W-1:0] dlc, input logic fdf);
    logic [6:0] bytes;
    bytes = dlc_to_bytes(dlc, fdf);
    return bytes[6:2] + 5'(bytes[1:0] != 2'd0);
  endfunction

endpackage
