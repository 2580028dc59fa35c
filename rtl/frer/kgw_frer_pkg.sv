// FRER recovery definitions

package kgw_frer_pkg;
  import kgw_pkg::*;

  localparam int unsigned LENGTH_W = 6;
  localparam int unsigned TIMEOUT_W = 21;
  localparam int unsigned TICK_W = 22;
  localparam int unsigned TICK_SHIFT = 10;
  localparam int unsigned LOST_W = 6;
  localparam int unsigned CONTEXT_W = 2;
  localparam int unsigned WALK_PERIOD = 8;
  localparam logic [LENGTH_W-1:0] LENGTH_AFTER_INIT = 6'd2;

  typedef logic [TICK_W-1:0] tick_t;

  // Stream configuration, written through the stream table
  typedef struct packed {
    logic                 enable;
    logic [LENGTH_W-1:0]  length;
    logic [TIMEOUT_W-1:0] timeout;
  } frer_config_t;

  // One word of the state RAM
  typedef struct packed {
    frer_config_t           config_fields;
    logic                   take_any;
    logic [SEQ_W-1:0]       recov_seq;
    logic [HISTORY_MAX-1:0] history;
    tick_t                  stamp;
  } frer_state_t;

  typedef enum logic [2:0] {
    OP_FRAME       = 3'd0,
    OP_WALK        = 3'd1,
    OP_TABLE_READ  = 3'd2,
    OP_TABLE_WRITE = 3'd3,
    OP_STATE_READ  = 3'd4
  } frer_op_e;

  typedef struct packed {
    frer_op_e              op;
    stream_t               stream;
    logic [CONTEXT_W-1:0]  context_index;
    logic                  from_register;
    logic                  has_tag;
    logic [SEQ_W-1:0]      sequence_number;
    frer_config_t          config_fields;
  } frer_request_t;

  // Counter increments of one request
  typedef struct packed {
    stream_t             stream;
    logic                reset;
    logic                passed;
    logic                discarded;
    logic                out_of_order;
    logic                rogue;
    logic                tagless;
    logic [LOST_W-1:0]   lost;
  } frer_tally_t;

  // Table entry bit positions
  localparam int unsigned ENTRY_ENABLE = 0;
  localparam int unsigned ENTRY_LENGTH_LSB = 8;
  localparam int unsigned ENTRY_TIMEOUT_LSB = 32;

  // Recovery state after a reset or timeout
  function automatic frer_state_t recovery_reset(input frer_state_t state);
    frer_state_t result;
    result = state;
    result.take_any = 1'b1;
    result.recov_seq = '1;
    result.history = '0;
    return result;
  endfunction

endpackage
