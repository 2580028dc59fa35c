// Host port definitions

package kgw_host_port_pkg;
  import kgw_pkg::*;

  // Message types
  localparam logic [3:0] MESSAGE_SEND = 4'd1;
  localparam logic [3:0] MESSAGE_RECEIVED = 4'd2;
  localparam logic [3:0] MESSAGE_TIMESTAMP = 4'd3;

  // Frame limits
  localparam int unsigned HOST_MIN_FRAME = 14;
  localparam int unsigned HOST_MAX_FRAME = 1522;
  localparam int unsigned CELL_COUNT_FIELD_W = 6;

  // Queue sizes
  localparam int unsigned CELL_QUEUE_DEPTH = 4;
  localparam int unsigned ANSWER_DEPTH = 8;
  localparam int unsigned HANDLE_DEPTH = 64;
  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned REPORT_DEPTH = 8;
  localparam int unsigned TIMESTAMP_SOURCES = 4;
  localparam int unsigned OVERSIZE_SOURCE = TIMESTAMP_SOURCES;
  localparam int unsigned REPORT_SOURCES = TIMESTAMP_SOURCES + NUM_PORTS + 1;
  localparam int unsigned READ_DEPTH = 3;
  localparam int unsigned RELEASE_DEPTH = 4;

  // Latency registers
  localparam int unsigned LATENCY_W = 20;
  localparam logic [31:0] LATENCY_LIMIT = 32'd1_000_000;
  localparam logic [NANOS_W:0] NANOS_PER_SECOND = 31'd1_000_000_000;

  // Registers, word offsets
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_INGRESS_LATENCY_A = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_INGRESS_LATENCY_B = 10'h002;
  localparam logic [CSR_ADDR_W-1:0] REG_EGRESS_LATENCY_A = 10'h003;
  localparam logic [CSR_ADDR_W-1:0] REG_EGRESS_LATENCY_B = 10'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_TIMESTAMP_LOST = 10'h005;
  localparam logic [CSR_ADDR_W-1:0] REG_TIMESTAMP_OVERSIZE = 10'h006;

  // One cell of a frame from the host
  typedef struct packed {
    logic [CELL_BITS-1:0] data;
    logic                 has_cell;
    logic                 last;
    logic [1:0]           ports;
  } cell_entry_t;

  // Header and checks of a frame from the host
  typedef struct packed {
    drop_reason_e           reason;
    logic                   header_bad;
    logic [1:0]             ports;
    logic [TC_W-1:0]        tc;
    logic                   timestamp;
    logic [7:0]             tag;
    logic [FRAME_LEN_W-1:0] length;
  } frame_info_t;

  // Stored frame, ready to send or to free
  typedef struct packed {
    frame_info_t                   info;
    logic [CELL_COUNT_FIELD_W-1:0] cells_a;
    logic [CELL_COUNT_FIELD_W-1:0] cells_b;
  } frame_record_t;

  // PTP-view time
  typedef struct packed {
    logic [SECONDS_W-1:0] seconds;
    logic [NANOS_W-1:0]   nanos;
  } ptp_time_t;

  // Queued egress timestamp or drop report
  typedef struct packed {
    logic         port;
    logic         interface_preempt;
    logic [7:0]   tag;
    logic [4:0]   status;
    ptp_time_t    time_value;
  } report_t;

  // Add a correction below one second, keeping the nanoseconds in range
  function automatic ptp_time_t time_add(input ptp_time_t value,
                                         input logic [LATENCY_W-1:0] correction);
    logic [NANOS_W-1:0] sum;
    logic [NANOS_W+1:0] over;
    ptp_time_t result;
    sum = value.nanos + NANOS_W'(correction);
    over = (NANOS_W + 2)'(value.nanos) + (NANOS_W + 2)'(correction)
           - (NANOS_W + 2)'(NANOS_PER_SECOND);
    result = value;
    if (!over[NANOS_W+1]) begin
      result.nanos = over[NANOS_W-1:0];
      result.seconds = value.seconds + 1'b1;
    end else begin
      result.nanos = sum;
    end
    return result;
  endfunction

endpackage
