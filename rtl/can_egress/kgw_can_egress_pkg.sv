// CAN egress local definitions

package kgw_can_egress_pkg;
  import kgw_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned QUEUED_W = 6;
  localparam int unsigned FRAME_CELLS = 3;
  localparam int unsigned KEY_W = 30;
  localparam int unsigned LIST_COUNT = 8;
  localparam int unsigned LISTS_W = 4;
  localparam int unsigned HASH_BUCKETS = 16;
  localparam int unsigned HASH_W = 4;
  localparam int unsigned BACKLOG_W = 8;
  localparam logic [BACKLOG_W-1:0] BACKLOG_LIMIT_RESET = 8'd96;
  localparam time_t EXCHANGE_LEAD_NS = 32'd4096;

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

  // Backlog list, one per launch time
  typedef struct packed {
    logic                 valid;
    time_t                launch;
    cell_t                head;
    cell_t                tail;
    logic [BACKLOG_W-1:0] count;
  } list_t;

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

  // Filter bucket of a key
  function automatic logic [HASH_W-1:0] key_hash(input logic [KEY_W-1:0] key);
    return key[3:0] ^ key[7:4] ^ key[11:8] ^ key[15:12] ^ key[19:16] ^ key[23:20] ^ key[27:24] ^ {2'b00, key[29:28]};
  endfunction

  // Payload words of a frame
  function automatic logic [4:0] payload_beats(input logic [DLC_W-1:0] dlc, input logic fdf);
    logic [6:0] bytes;
    bytes = dlc_to_bytes(dlc, fdf);
    return bytes[6:2] + 5'(bytes[1:0] != 2'd0);
  endfunction

  // Cells of a record of the given length
  function automatic logic [1:0] record_cells(input logic [7:0] length);
    if (length > 8'd64) begin
      return 2'd3;
    end else if (length > 8'd32) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

endpackage
