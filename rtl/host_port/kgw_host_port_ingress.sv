// Host ingress intake and store

module kgw_host_port_ingress
  import kgw_pkg::*;
  import kgw_host_port_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     operational,

  // Host stream
  input  logic [31:0]              host_in_tdata,
  input  logic [3:0]               host_in_tkeep,
  input  logic                     host_in_tlast,
  input  logic                     host_in_tvalid,
  output logic                     host_in_tready,
  output logic                     synced,

  // Cell allocation and write
  output logic                     alloc_valid,
  input  logic                     alloc_ready,
  output account_t                 alloc_account,
  input  logic                     alloc_resp_valid,
  input  logic                     alloc_resp_ok,
  input  cell_t                    alloc_resp_handle,
  output logic                     write_valid,
  input  logic                     write_ready,
  output cell_t                    write_handle,
  output logic [CELL_BITS-1:0]     write_data,

  // Stored frames and their cells, per port
  output logic                     record_valid,
  input  logic                     record_ready,
  output frame_record_t            record,
  output logic [NUM_PORTS-1:0]     handle_valid,
  input  logic [NUM_PORTS-1:0]     handle_ready,
  output cell_t [NUM_PORTS-1:0]    handle
);

  // Queue outputs not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_cell_count;
  logic [2:0] unused_info_count;
  logic [2:0] unused_request_count;
  logic unused_answer_in_ready;
  logic [3:0] unused_answer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned MAX_BEATS = (HOST_MAX_FRAME + 3) / 4;
  localparam int unsigned BUFFER_QUEUE_DEPTH = 2;

  typedef struct packed {
    cell_t                handle;
    logic [CELL_BITS-1:0] data;
  } cell_write_t;

  // Intake state
  logic beat;
  logic at_header;
  frame_info_t header;
  logic [CELL_BITS-1:0] assembly;
  logic [2:0] word_index;
  logic [BEATS_W-1:0] beats;
  logic storing;
  logic room;

  // Queues between intake, allocation and writer
  logic cell_push;
  cell_entry_t cell_in;
  logic cell_in_ready;
  logic cell_valid;
  logic cell_pop;
  cell_entry_t cell_head;
  logic info_push;
  frame_info_t info_in;
  logic info_in_ready;
  logic info_valid;
  logic info_pop;
  frame_info_t info_head;
  logic request_in_ready;
  logic request_valid;
  logic request_pop;
  logic [1:0] request_head;
  logic [1:0] request_issued;
  logic [1:0] request_pending;
  logic [$clog2(ANSWER_DEPTH+1)-1:0] outstanding;
  logic alloc_offer;
  logic alloc_taken;
  logic answer_valid;
  logic answer_pop;
  logic answer_ok;
  cell_t answer_handle;

  // Writer state
  logic [1:0] copies_done;
  logic copy;
  logic copy_needed;
  logic refused;
  logic [CELL_COUNT_FIELD_W-1:0] cells_a;
  logic [CELL_COUNT_FIELD_W-1:0] cells_b;
  logic answer_taken;
  logic write_offer;
  logic write_taken;
  cell_write_t write_in;
  cell_write_t write_head;
  logic [$clog2(BUFFER_QUEUE_DEPTH+1)-1:0] writes_queued;

  // Accept beats while every queue a beat can fill has room
  assign room = cell_in_ready && info_in_ready && request_in_ready;
  assign host_in_tready = operational && (!synced || room);
  assign beat = host_in_tvalid && host_in_tready;

  // Decode the tlast beat of a body
  function automatic logic [2:0] keep_bytes(input logic [3:0] keep);
    unique case (keep)
      4'h1: return 3'd1;
      4'h3: return 3'd2;
      4'h7: return 3'd3;
      4'hF: return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  // Build the cell and frame entries of this beat
  always_comb begin
    logic [FRAME_LEN_W-1:0] length;
    logic keep_bad;
    logic [CELL_BITS-1:0] filled;

    filled = assembly;
    filled[32*word_index+:32] = host_in_tdata & {{8{host_in_tkeep[3] || !host_in_tlast}},
                                                 {8{host_in_tkeep[2] || !host_in_tlast}},
                                                 {8{host_in_tkeep[1] || !host_in_tlast}},
                                                 {8{host_in_tkeep[0] || !host_in_tlast}}};
    length = FRAME_LEN_W'({beats, 2'b00})
             + FRAME_LEN_W'(host_in_tlast ? keep_bytes(host_in_tkeep) : 3'd4);
    keep_bad = host_in_tlast && host_in_tkeep != 4'h0 && keep_bytes(host_in_tkeep) == 3'd0;

    cell_in = '{data: filled, has_cell: 1'b0, last: host_in_tlast, ports: header.ports};
    info_in = header;
    info_in.length = length;
    cell_push = 1'b0;
    info_push = 1'b0;

    if (beat && synced) begin
      if (at_header) begin
        // A header beat with tlast is a message without a frame
        info_in = '{reason: DROP_MALFORMED, header_bad: 1'b1, ports: host_in_tdata[5:4],
                    tc: host_in_tdata[10:8], timestamp: host_in_tdata[15],
                    tag: host_in_tdata[23:16], length: '0};
        cell_in.last = 1'b1;
        cell_push = host_in_tlast;
        info_push = host_in_tlast;
      end else begin
        cell_in.has_cell = storing && length <= FRAME_LEN_W'(HOST_MAX_FRAME) && !keep_bad
                           && (!host_in_tlast || host_in_tkeep != 4'h0 || word_index != '0);
        cell_push = host_in_tlast || (word_index == 3'd7 && cell_in.has_cell);
        info_push = host_in_tlast;
        if (header.header_bad || keep_bad) begin
          info_in.reason = DROP_MALFORMED;
        end else if (host_in_tlast && host_in_tkeep == 4'h0) begin
          info_in.reason = DROP_MAC_ERROR;
        end else if (!storing || length > FRAME_LEN_W'(HOST_MAX_FRAME)
                     || length < FRAME_LEN_W'(HOST_MIN_FRAME)) begin
          info_in.reason = DROP_LENGTH;
        end else begin
          info_in.reason = DROP_NONE;
        end
      end
    end
  end

  // Intake: resynchronize, read the header, gather cells
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synced <= 1'b0;
      at_header <= 1'b1;
      header <= '0;
      word_index <= '0;
      beats <= '0;
      storing <= 1'b0;
    end else if (beat) begin
      if (!synced) begin
        synced <= host_in_tlast;
      end else if (at_header) begin
        at_header <= host_in_tlast;
        header <= info_in;
        header.header_bad <= host_in_tdata[3:0] != MESSAGE_SEND || host_in_tdata[5:4] == 2'b00;
        header.reason <= DROP_NONE;
        word_index <= '0;
        beats <= '0;
        storing <= host_in_tdata[3:0] == MESSAGE_SEND && host_in_tdata[5:4] != 2'b00;
      end else begin
        at_header <= host_in_tlast;
        word_index <= word_index + 1'b1;
        if (beats != BEATS_W'(MAX_BEATS)) begin
          beats <= beats + 1'b1;
        end
        if (!cell_in.has_cell) begin
          storing <= 1'b0;
        end
      end
    end
  end

  // Gather the words of a cell
  always_ff @(posedge clk) begin
    if (beat && synced && !at_header) begin
      assembly <= (word_index == 3'd7 || host_in_tlast) ? '0 : cell_in.data;
    end else if (beat && synced) begin
      assembly <= '0;
    end
  end

  kgw_fifo #(
    .WIDTH($bits(cell_entry_t)),
    .DEPTH(CELL_QUEUE_DEPTH)
  ) u_cells (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cell_push),
    .in_ready(cell_in_ready),
    .in_data(cell_in),
    .out_valid(cell_valid),
    .out_ready(cell_pop),
    .out_data(cell_head),
    .count(unused_cell_count)
  );

  kgw_fifo #(
    .WIDTH($bits(frame_info_t)),
    .DEPTH(CELL_QUEUE_DEPTH)
  ) u_infos (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(info_push),
    .in_ready(info_in_ready),
    .in_data(info_in),
    .out_valid(info_valid),
    .out_ready(info_pop),
    .out_data(info_head),
    .count(unused_info_count)
  );

  // Allocation requests, one per copy of a stored cell
  kgw_fifo #(
    .WIDTH(2),
    .DEPTH(CELL_QUEUE_DEPTH)
  ) u_requests (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cell_push && cell_in.has_cell),
    .in_ready(request_in_ready),
    .in_data(cell_in.ports),
    .out_valid(request_valid),
    .out_ready(request_pop),
    .out_data(request_head),
    .count(unused_request_count)
  );

  assign request_pending = request_head & ~request_issued;
  assign alloc_offer = operational && request_valid && request_pending != 2'b00
                       && 32'(outstanding) < ANSWER_DEPTH;
  assign request_pop = alloc_offer && alloc_taken && request_pending != 2'b11;

  // Track the first copy and the answers due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_issued <= '0;
      outstanding <= '0;
    end else begin
      if (request_pop) begin
        request_issued <= '0;
      end else if (alloc_offer && alloc_taken) begin
        request_issued[0] <= 1'b1;
      end
      outstanding <= outstanding + ($bits(outstanding))'(alloc_offer && alloc_taken)
                     - ($bits(outstanding))'(answer_pop);
    end
  end

  // Queue allocations in flops before the buffer manager
  // The buffer manager arbitrates its clients in the clock of the request, so a request formed
  // here from the queue heads made a path through its arbiters into the other clients.
  kgw_fifo #(
    .WIDTH($bits(account_t)),
    .DEPTH(BUFFER_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_alloc_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(alloc_offer),
    .in_ready(alloc_taken),
    .in_data(ACCOUNT_HOST_TO_PORT),
    .out_valid(alloc_valid),
    .out_ready(alloc_ready),
    .out_data(alloc_account),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Answers come back in request order, six clocks later
  kgw_fifo #(
    .WIDTH(1 + CELL_W),
    .DEPTH(ANSWER_DEPTH)
  ) u_answers (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(alloc_resp_valid),
    .in_ready(unused_answer_in_ready),
    .in_data({alloc_resp_ok, alloc_resp_handle}),
    .out_valid(answer_valid),
    .out_ready(answer_pop),
    .out_data({answer_ok, answer_handle}),
    .count(unused_answer_count)
  );

  // Writer: store each copy, then close the frame at its last entry
  assign copy_needed = cell_valid && cell_head.has_cell
                       && (cell_head.ports & ~copies_done) != 2'b00;
  assign copy = !(cell_head.ports[0] && !copies_done[0]);
  assign write_offer = copy_needed && answer_valid && answer_ok && handle_ready[copy];
  assign answer_taken = copy_needed && answer_valid
                        && (!answer_ok || (write_taken && handle_ready[copy]));
  assign answer_pop = answer_taken;

  // Pass the handle to the port of this copy
  always_comb begin
    handle_valid = '0;
    handle_valid[copy] = write_offer && write_taken;
    handle = {answer_handle, answer_handle};
  end

  // Queue cell writes in flops before the buffer manager
  assign write_in = '{handle: answer_handle, data: cell_head.data};

  kgw_fifo #(
    .WIDTH($bits(cell_write_t)),
    .DEPTH(BUFFER_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_write_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(write_offer),
    .in_ready(write_taken),
    .in_data(write_in),
    .out_valid(write_valid),
    .out_ready(write_ready),
    .out_data(write_head),
    .count(writes_queued)
  );

  assign write_handle = write_head.handle;
  assign write_data = write_head.data;

  // Close the frame, marked if a cell was refused
  always_comb begin
    record = '{info: info_head, cells_a: cells_a, cells_b: cells_b};
    if (info_head.reason == DROP_NONE && refused) begin
      record.info.reason = DROP_NO_BUFFER;
    end
  end

  // Hold the record until the frame's writes have left the queue, so that the sender can neither
  // send nor free a cell whose write has not reached the buffer manager
  assign record_valid = cell_valid && !copy_needed && cell_head.last && info_valid
                        && writes_queued == '0;
  assign info_pop = record_valid && record_ready;
  assign cell_pop = cell_valid && !copy_needed && (!cell_head.last || (record_valid && record_ready));

  // Count the stored copies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copies_done <= '0;
      refused <= 1'b0;
      cells_a <= '0;
      cells_b <= '0;
    end else begin
      if (answer_taken) begin
        copies_done[copy] <= 1'b1;
        if (!answer_ok) begin
          refused <= 1'b1;
        end else if (copy) begin
          cells_b <= cells_b + 1'b1;
        end else begin
          cells_a <= cells_a + 1'b1;
        end
      end
      if (cell_pop) begin
        copies_done <= '0;
        if (cell_head.last) begin
          refused <= 1'b0;
          cells_a <= '0;
          cells_b <= '0;
        end
      end
    end
  end

endmodule
