// Unpacker fan-out

module kgw_unpacker_fanout
  import kgw_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    record_valid,
    output logic                    record_ready,
    input  logic [3*CELL_BITS-1:0]  record_cells,
    input  logic [RECORD_LEN_W-1:0] record_length,
    input  can_header_t             record_header,
    input  logic [NUM_CAN-1:0]      channel_mask,
    input  time_t                   launch_time,
    input  stream_t                 stream,
    output logic                    alloc_valid,
    input  logic                    alloc_ready,
    output account_t                alloc_account,
    input  logic                    alloc_resp_valid,
    input  logic                    alloc_resp_ok,
    input  cell_t                   alloc_resp_handle,
    output logic                    write_valid,
    input  logic                    write_ready,
    output cell_t                   write_handle,
    output logic [CELL_BITS-1:0]    write_data,
    output logic                    free_valid,
    input  logic                    free_ready,
    output cell_t                   free_handle,
    output logic                    flit_valid,
    input  logic                    flit_ready,
    output flit_t                   flit,
    output logic                    refused_valid,
    input  logic                    refused_ready,
    output can_ch_t                 refused_channel,
    output stream_t                 refused_stream,
    output logic                    copy_sent,
    output logic                    idle
);

  localparam int PENDING_DEPTH = 10;
  localparam int PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int SEND_DEPTH = 4;

  typedef struct packed {
    desc_can_egress_t       desc;
    logic                   last;
    logic [1:0]             part;
    logic [CELL_BITS-1:0]   data;
  } pending_t;

  typedef struct packed {
    logic                   ok;
    cell_t                  handle;
  } answer_t;

  typedef struct packed {
    desc_can_egress_t       desc;
    logic [1:0]             last_part;
    cell_t [2:0]            handles;
  } packet_t;

  logic work_valid;
  logic [3*CELL_BITS-1:0] work_cells;
  logic [RECORD_LEN_W-1:0] work_length;
  can_header_t work_header;
  logic [NUM_CAN-1:0] work_mask;
  time_t work_launch;
  stream_t work_stream;
  logic [1:0] work_part;
  logic [1:0] work_last_part;
  can_ch_t channel;
  logic [CELL_BITS-1:0] cell_data;
  logic issue;
  logic finishing;
  pending_t request;
  pending_t pending_head;
  answer_t answer_head;
  logic pending_in_ready;
  logic pending_valid;
  logic [PENDING_COUNT_W-1:0] pending_count;
  logic answer_in_ready;
  logic answer_valid;
  logic [PENDING_COUNT_W-1:0] answer_count;
  logic take_answer;
  logic send_in_valid;
  logic send_in_ready;
  logic send_valid;
  logic send_pop;
  packet_t send_in;
  packet_t send_head;
  logic [$clog2(SEND_DEPTH+1)-1:0] send_count;
  cell_t [2:0] copy_handles;
  logic [2:0] copy_written;
  logic copy_refused;
  logic freeing;
  logic [1:0] free_index;
  logic free_written;
  logic [1:0] flit_part;
  logic reporting;

  // Pick the lowest channel still to serve
  always_comb begin
    channel = '0;
    for (int c = NUM_CAN - 1; c >= 0; c--) begin
      if (work_mask[c]) channel = can_ch_t'(c);
    end
  end

  // Select the cell, then patch the destination into record byte 1
  always_comb begin
    case (work_part)
      2'd0: cell_data = work_cells[0+:CELL_BITS];
      2'd1: cell_data = work_cells[CELL_BITS+:CELL_BITS];
      2'd2: cell_data = work_cells[2*CELL_BITS+:CELL_BITS];
      default: cell_data = '0;
    endcase
    if (work_part == 2'd0) cell_data[15:13] = channel;
  end

  // Issue a cell while the pending queue has room for two more
  assign issue = work_valid && (!alloc_valid || alloc_ready) && (pending_count <= PENDING_COUNT_W'(PENDING_DEPTH - 2));
  assign finishing = issue && (work_part == work_last_part) && ((work_mask & ~(NUM_CAN'(1) << channel)) == '0);
  assign record_ready = !work_valid || finishing;
  assign alloc_account = account_t'(work_stream);

  // Take the next record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_valid <= 1'b0;
      work_part <= '0;
      work_mask <= '0;
    end else begin
      if (record_valid && record_ready) begin
        work_valid <= channel_mask != '0;
        work_cells <= record_cells;
        work_length <= record_length;
        work_header <= record_header;
        work_mask <= channel_mask;
        work_launch <= launch_time;
        work_stream <= stream;
        work_part <= '0;
        work_last_part <= 2'((32'(record_length) - 1) >> 5);
      end else if (issue) begin
        if (work_part == work_last_part) begin
          work_part <= '0;
          work_mask[channel] <= 1'b0;
          if ((work_mask & ~(NUM_CAN'(1) << channel)) == '0) work_valid <= 1'b0;
        end else begin
          work_part <= work_part + 2'd1;
        end
      end
    end
  end

  // Request one cell per clock from a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
    end else if (issue) begin
      alloc_valid <= 1'b1;
      request.data <= cell_data;
      request.part <= work_part;
      request.last <= work_part == work_last_part;
      request.desc.reserved <= '0;
      request.desc.local_forward <= 1'b0;
      request.desc.stream <= work_stream;
      request.desc.channel <= channel;
      request.desc.length <= work_length;
      request.desc.header <= work_header;
      request.desc.launch_time <= work_launch;
    end else if (alloc_ready) begin
      alloc_valid <= 1'b0;
    end
  end

  // Requested cells waiting for their answers
  // Both queues present their heads from registers, because the write to the buffer manager is
  // formed from the heads and its arbitration answers other clients in the same clock.
  kgw_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(PENDING_DEPTH),
      .REGISTERED_HEAD(1'b1)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alloc_valid && alloc_ready),
      .in_ready(pending_in_ready),
      .in_data(request),
      .out_valid(pending_valid),
      .out_ready(take_answer),
      .out_data(pending_head),
      .count(pending_count)
  );

  // Allocation answers
  kgw_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(PENDING_DEPTH),
      .REGISTERED_HEAD(1'b1)
  ) u_answers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(alloc_resp_valid),
      .in_ready(answer_in_ready),
      .in_data({alloc_resp_ok, alloc_resp_handle}),
      .out_valid(answer_valid),
      .out_ready(take_answer),
      .out_data(answer_head),
      .count(answer_count)
  );

  // Write granted cells, then queue the copy for sending
  assign write_valid = answer_valid && pending_valid && answer_head.ok && !freeing && !reporting &&
                       !(pending_head.last && !copy_refused && !send_in_ready);
  assign write_handle = answer_head.handle;
  assign write_data = pending_head.data;
  assign take_answer = answer_valid && pending_valid && !freeing && !reporting &&
                       (answer_head.ok ? (write_valid && write_ready) : (!pending_head.last || copy_refused || send_in_ready));

  // Queue a copy whose cells were all granted
  assign send_in_valid = take_answer && pending_head.last && answer_head.ok && !copy_refused;
  assign send_in.desc = pending_head.desc;
  assign send_in.last_part = pending_head.part;
  always_comb begin
    send_in.handles = copy_handles;
    send_in.handles[pending_head.part] = answer_head.handle;
  end
  assign copy_sent = send_in_valid;

  // Track the cells of the copy in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_refused <= 1'b0;
      copy_written <= '0;
      freeing <= 1'b0;
      reporting <= 1'b0;
      free_index <= '0;
    end else begin
      if (take_answer) begin
        if (answer_head.ok) begin
          copy_handles[pending_head.part] <= answer_head.handle;
        end
        if (pending_head.last) begin
          copy_refused <= 1'b0;
          copy_written <= '0;
          if (copy_refused || !answer_head.ok) begin
            freeing <= 1'b1;
            reporting <= 1'b1;
            free_index <= '0;
            copy_written <= copy_written | (3'(answer_head.ok) << pending_head.part);
            refused_channel <= pending_head.desc.channel;
            refused_stream <= pending_head.desc.stream;
          end
        end else begin
          copy_written[pending_head.part] <= answer_head.ok;
          if (!answer_head.ok) copy_refused <= 1'b1;
        end
      end

      // Free the cells of a refused copy
      if (freeing) begin
        if (!free_written) begin
          if (free_index == 2'd2) freeing <= 1'b0;
          free_index <= free_index + 2'd1;
        end else if (free_ready) begin
          copy_written[free_index] <= 1'b0;
          if (free_index == 2'd2) freeing <= 1'b0;
          free_index <= free_index + 2'd1;
        end
      end

      // Report the refused copy once its cells are freed
      if (reporting && !freeing && refused_ready) begin
        reporting <= 1'b0;
      end
    end
  end

  // Read zero past the third cell, where the 2-bit indices can point
  assign free_written = (free_index <= 2'd2) ? copy_written[free_index] : 1'b0;
  assign free_valid = freeing && free_written;
  assign free_handle = (free_index <= 2'd2) ? copy_handles[free_index] : '0;
  assign refused_valid = reporting && !freeing;

  // Copies ready for the fabric
  kgw_fifo #(
      .WIDTH($bits(packet_t)),
      .DEPTH(SEND_DEPTH)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(send_in_valid),
      .in_ready(send_in_ready),
      .in_data(send_in),
      .out_valid(send_valid),
      .out_ready(send_pop),
      .out_data(send_head),
      .count(send_count)
  );

  // Send one flit per cell, head flit first
  assign flit_valid = send_valid;
  assign flit.endpoint = SINK_CAN_EGRESS;
  assign flit.head = flit_part == 2'd0;
  assign flit.tail = flit_part == send_head.last_part;
  assign flit.handle = (flit_part <= 2'd2) ? send_head.handles[flit_part] : '0;
  assign flit.desc = send_head.desc;
  assign send_pop = flit_valid && flit_ready && (flit_part == send_head.last_part);

  // Step through the cells of the copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_part <= '0;
    end else if (flit_valid && flit_ready) begin
      flit_part <= send_pop ? 2'd0 : flit_part + 2'd1;
    end
  end

  // Report idle once no copy is in progress
  assign idle = !work_valid && !alloc_valid && !pending_valid && !answer_valid && !freeing && !reporting && !send_valid;

  // Unused status
  logic unused_status;
  assign unused_status = ^{pending_in_ready, answer_in_ready, answer_count, send_count};

endmodule
