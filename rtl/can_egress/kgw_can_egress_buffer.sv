// CAN egress buffer access

module kgw_can_egress_buffer
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
#(
  parameter int unsigned FREE_SOURCES = 2 * NUM_CAN + 1
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  kgw_buf_if.client                               buffer,

  input  logic [FREE_SOURCES-1:0]                 free_request,
  input  logic [FREE_SOURCES-1:0][1:0]            free_count,
  input  cell_t [FREE_SOURCES-1:0][FRAME_CELLS-1:0] free_cells,
  output logic [FREE_SOURCES-1:0]                 free_ready,

  input  logic [NUM_CAN-1:0]                      payload_request_valid,
  input  cell_t [NUM_CAN-1:0]                     payload_request_handle,
  input  logic [NUM_CAN-1:0][1:0]                 payload_request_slot,
  output logic [NUM_CAN-1:0]                      read_accept,
  output logic [NUM_CAN-1:0]                      read_data_valid,
  output logic [1:0]                              read_data_slot
);

  // Free engine
  logic [FREE_SOURCES-1:0] free_grant;
  // The index is not needed beside the one-hot grant
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FREE_SOURCES)-1:0] free_grant_index;
  // verilator lint_on UNUSEDSIGNAL
  logic free_work_valid_q;
  logic [1:0] free_work_count_q;
  logic [1:0] free_work_index_q;
  cell_t [FRAME_CELLS-1:0] free_work_cells_q;
  logic free_load;

  // Select by the one-hot grant, so no index runs past the sources
  logic [1:0] picked_count;
  cell_t [FRAME_CELLS-1:0] picked_cells;
  always_comb begin
    picked_count = '0;
    picked_cells = '0;
    for (int source = 0; source < FREE_SOURCES; source++) begin
      picked_count = picked_count | ({2{free_grant[source]}} & free_count[source]);
      picked_cells = picked_cells | ({$bits(picked_cells){free_grant[source]}} & free_cells[source]);
    end
  end

  assign free_load = !free_work_valid_q && (|free_request);
  assign free_ready = free_load ? free_grant : '0;

  kgw_rr_arb #(
    .N(FREE_SOURCES)
  ) u_free_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(free_request),
    .advance(free_load),
    .grant(free_grant),
    .grant_index(free_grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_work_valid_q <= 1'b0;
      free_work_index_q <= '0;
    end else if (free_load) begin
      free_work_valid_q <= picked_count != 2'd0;
      free_work_index_q <= '0;
    end else if (free_work_valid_q && buffer.free_ready) begin
      if (free_work_index_q + 2'd1 == free_work_count_q) begin
        free_work_valid_q <= 1'b0;
      end
      free_work_index_q <= free_work_index_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (free_load) begin
      free_work_count_q <= picked_count;
      free_work_cells_q <= picked_cells;
    end
  end

  assign buffer.free_valid = free_work_valid_q;
  assign buffer.free_handle = (free_work_index_q == 2'd2) ? free_work_cells_q[2] :
                              (free_work_index_q == 2'd1) ? free_work_cells_q[1] : free_work_cells_q[0];

  // Cell reads, held once offered
  localparam int unsigned READERS = NUM_CAN;

  // Read request as queued toward the buffer manager
  typedef struct packed {
    cell_t                      handle;
    logic [$clog2(NUM_CAN)-1:0] channel;
    logic [1:0]                 slot;
  } read_job_t;

  logic [READERS-1:0] read_select;
  logic [READERS-1:0] read_lock_select_q;
  // One-hot grant is not needed beside its index
  // verilator lint_off UNUSEDSIGNAL
  logic [READERS-1:0] read_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [$clog2(READERS)-1:0] read_grant_index;
  logic [$clog2(READERS)-1:0] read_index;
  logic read_lock_q;
  logic [$clog2(READERS)-1:0] read_lock_index_q;
  logic read_push;
  logic read_job_ready;
  read_job_t read_job_in;
  read_job_t read_job_out;
  logic [2:0] flight_valid_q;
  logic [2:0][$clog2(NUM_CAN)-1:0] flight_channel_q;
  logic [2:0][1:0] flight_slot_q;

  assign read_push = |payload_request_valid && read_job_ready;

  kgw_rr_arb #(
    .N(READERS)
  ) u_read_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(payload_request_valid),
    .advance(read_push),
    .grant(read_grant),
    .grant_index(read_grant_index)
  );

  assign read_index = read_lock_q ? read_lock_index_q : read_grant_index;
  assign read_select = read_lock_q ? read_lock_select_q : read_grant;
  assign read_accept = read_push ? read_select : '0;
  always_comb begin
    read_job_in.handle = '0;
    read_job_in.slot = '0;
    for (int c = 0; c < NUM_CAN; c++) begin
      read_job_in.handle = read_job_in.handle | ({CELL_W{read_select[c]}} & payload_request_handle[c]);
      read_job_in.slot = read_job_in.slot | ({2{read_select[c]}} & payload_request_slot[c]);
    end
    read_job_in.channel = read_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_lock_q <= 1'b0;
      read_lock_index_q <= '0;
      read_lock_select_q <= '0;
    end else begin
      read_lock_q <= |payload_request_valid && !read_job_ready;
      read_lock_index_q <= read_index;
      read_lock_select_q <= read_select;
    end
  end

  // Queue the chosen read in flops before the buffer manager
  // The buffer manager arbitrates its clients in the clock of the request, so a request formed
  // from this unit's choice in that clock made a path through three units.
  kgw_fifo #(
    .WIDTH($bits(read_job_t)),
    .DEPTH(2),
    .REGISTERED_HEAD(1'b1)
  ) u_read_jobs (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(|payload_request_valid),
    .in_ready(read_job_ready),
    .in_data(read_job_in),
    .out_valid(buffer.read_valid),
    .out_ready(buffer.read_ready),
    .out_data(read_job_out),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign buffer.read_handle = read_job_out.handle;

  // Track each read until its data returns in the third clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[1:0], buffer.read_valid && buffer.read_ready};
    end
    flight_channel_q <= {flight_channel_q[1:0], read_job_out.channel};
    flight_slot_q <= {flight_slot_q[1:0], read_job_out.slot};
  end

  assign read_data_slot = flight_slot_q[2];
  always_comb begin
    read_data_valid = '0;
    if (flight_valid_q[2] && buffer.read_resp_valid) begin
      read_data_valid[flight_channel_q[2]] = 1'b1;
    end
  end

  // Unused buffer operations
  // Backlog chains are kept in the unit, so the link RAM is not used.
  assign buffer.link_read_valid = 1'b0;
  assign buffer.link_read_handle = '0;
  assign buffer.link_write_valid = 1'b0;
  assign buffer.link_write_handle = '0;
  assign buffer.link_write_next = '0;
  assign buffer.alloc_valid = 1'b0;
  assign buffer.alloc_account = '0;
  assign buffer.write_valid = 1'b0;
  assign buffer.write_handle = '0;
  assign buffer.write_data = '0;

endmodule
