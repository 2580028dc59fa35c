// Egress scheduler local types

package kgw_egress_sched_pkg;
  import kgw_pkg::*;

  // Sizes
  localparam int unsigned NUM_SLOTS = 256;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned BEST_EFFORT_SLOTS = 192;
  localparam int unsigned WIRE_OVERHEAD_BYTES = 24;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned DEFICIT_W = 18;
  localparam int unsigned GATE_ENTRY_W = 42;
  localparam int unsigned READ_TAG_DEPTH = 8;

  typedef logic [SLOT_W-1:0] slot_t;

  // Queued frame, one per descriptor slot
  typedef struct packed {
    cell_t head;
    logic [FRAME_LEN_W-1:0] length;
    time_t container_time;
    logic from_host;
    logic timestamp_request;
    logic [7:0] timestamp_tag;
    stream_t stream;
    logic best_effort;
  } frame_desc_t;

  // Traffic class configuration
  typedef struct packed {
    logic express;
    logic strict;
    logic [FRAME_LEN_W-1:0] max_length;
    logic [QUANTUM_W-1:0] quantum;
  } tc_config_t;

  // Buffer read owners
  typedef enum logic [1:0] {
    READER_EXPRESS = 2'd0,
    READER_PREEMPT = 2'd1,
    READER_STAGE   = 2'd2
  } reader_e;

  // Read tag
  typedef struct packed {
    reader_e reader;
    logic [TC_W-1:0] tc;
    cell_t handle;
  } read_tag_t;

  // Number of cells holding a frame
  function automatic logic [7:0] frame_cells(input logic [FRAME_LEN_W-1:0] length);
    return 8'(({1'b0, length} + 13'd31) >> 5);
  endfunction

endpackage
