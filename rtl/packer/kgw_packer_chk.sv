// Packer checker

module kgw_packer_chk
  import kgw_pkg::*;
  import kgw_packer_pkg::*;
(
  input logic           clk,
  input logic           rst_n,
  input logic           operational,

  // Queue pipeline
  input logic           p1_valid,
  input queue_op_e      p1_op,
  input cell_t          p1_record,
  input queue_state_t   current,
  input logic           p2_valid,
  input queue_op_e      p2_op,
  input queue_t         p1_queue,
  input queue_t         p2_queue,
  input queue_state_t   p2_state,

  // Fabric
  input logic           in_valid,
  input logic           in_ready,
  input flit_t          in_flit,
  input logic [1:0]     in_cells,
  input logic           out_valid,
  input logic           out_ready,
  input flit_t          out_flit,

  // Buffer, sequence and statistics handshakes
  input logic           alloc_valid,
  input logic           alloc_ready,
  input account_t       alloc_account,
  input logic           alloc_resp_valid,
  input logic           alloc_resp_ok,
  input cell_t          alloc_resp_handle,
  input logic           write_valid,
  input logic           write_ready,
  input cell_t          write_handle,
  input logic [CELL_BITS-1:0] write_data,
  input logic           read_valid,
  input logic           read_ready,
  input cell_t          read_handle,
  input logic           free_valid,
  input logic           free_ready,
  input cell_t          free_handle,
  input logic           frer_valid,
  input logic           frer_ready,
  input stream_t        frer_stream,
  input logic           stat_valid,
  input logic           stat_ready,
  input stat_event_t    stat_event,

  // FIFOs whose pushes are not gated by their own ready
  input logic [NUM_PORTS-1:0] handle_push,
  input logic [NUM_PORTS-1:0] handle_room,
  input logic           data_push,
  input logic           data_room,
  input logic [NUM_PORTS-1:0] list_push,
  input logic [NUM_PORTS-1:0] list_room,

  // Cell writer steps around its unreset data registers
  input stream_state_e  build_state,
  input logic           writer_valid,
  input logic           container_start,
  input logic           emit,
  input logic           cell_end,
  input logic [CELL_WORD_W-1:0] cell_word,
  input logic           staging_busy,
  input logic           cell0_copy,
  input logic           response_copy,
  input logic [NUM_PORTS-1:0] have_cell0
);

  logic [NUM_CELLS-1:0] queued;
  // Only the length and the channel of the descriptor are checked
  /* verilator lint_off UNUSEDSIGNAL */
  desc_packer_t         in_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CELLS-1:0] owned;
  logic                 out_in_packet;
  logic [CELL_INDEX_W:0] out_flits;

  // Writes and reads of the cell writer's unreset registers
  logic                 staging_load;
  logic                 staging_read;
  logic [CELL_WORDS-1:0] words_read;
  logic                 cell0_write;
  logic                 cell0_read;
  logic [CELL_WORDS-1:0] words_since_reset;
  logic [CELL_WORDS-1:0] words_since_cell;
  logic                 staging_since_reset;
  logic [NUM_PORTS-1:0] cell0_since_reset;
  logic [NUM_PORTS-1:0] cell0_since_start;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Queue state stays consistent
  a_pop_nonempty: assert property (p1_valid && p1_op == QOP_POP |-> current.count != '0)
    else $error("pop from an empty queue");
  a_pop_head: assert property (p1_valid && p1_op == QOP_POP |-> current.head == p1_record)
    else $error("pop of a record that is not the queue head");
  a_pop_last: assert property (p1_valid && p1_op == QOP_POP && current.count == CELL_COUNT_W'(1)
                               |-> current.tail == p1_record)
    else $error("last record popped is not the queue tail");
  a_enqueue_bound: assert property (p1_valid && p1_op == QOP_ENQUEUE
                                    |-> current.count < CELL_COUNT_W'(NUM_CELLS))
    else $error("queue count overflow");
  a_single_entry: assert property (p2_valid && p2_op != QOP_SNAPSHOT
                                   && p2_state.count == CELL_COUNT_W'(1)
                                   |-> p2_state.head == p2_state.tail)
    else $error("one-record queue with head and tail apart");

  // Each record is queued once and dequeued once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else if (p1_valid) begin
      if (p1_op == QOP_ENQUEUE) begin
        if (queued[p1_record]) begin
          $error("record %0d queued twice", p1_record);
        end
        queued[p1_record] <= 1'b1;
      end else if (p1_op == QOP_POP) begin
        if (!queued[p1_record]) begin
          $error("record %0d dequeued twice", p1_record);
        end
        queued[p1_record] <= 1'b0;
      end
    end
  end

  // One owner per cell, held by the packer from arrival or allocation to send or free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      logic [NUM_CELLS-1:0] next_owned;
      next_owned = owned;
      if (in_valid && in_ready) begin
        if (next_owned[in_flit.handle]) begin
          $error("cell %0d arrived while already held", in_flit.handle);
        end
        next_owned[in_flit.handle] = 1'b1;
      end
      if (alloc_resp_valid && alloc_resp_ok) begin
        if (next_owned[alloc_resp_handle]) begin
          $error("cell %0d allocated while already held", alloc_resp_handle);
        end
        next_owned[alloc_resp_handle] = 1'b1;
      end
      if (free_valid && free_ready) begin
        if (!next_owned[free_handle]) begin
          $error("cell %0d freed while not held", free_handle);
        end
        next_owned[free_handle] = 1'b0;
      end
      if (out_valid && out_ready) begin
        if (!next_owned[out_flit.handle]) begin
          $error("cell %0d sent while not held", out_flit.handle);
        end
        next_owned[out_flit.handle] = 1'b0;
      end
      if (write_valid && write_ready && !owned[write_handle]) begin
        $error("cell %0d written while not held", write_handle);
      end
      if (read_valid && read_ready && !owned[read_handle]) begin
        $error("cell %0d read while not held", read_handle);
      end
      owned <= next_owned;
    end
  end

  // Nothing moves before the block is operational
  a_in_quiet: assert property (!operational |-> !in_ready);
  a_out_quiet: assert property (!operational |-> !out_valid);

  // Outputs hold until taken
  a_out_stable: assert property (out_valid && !out_ready |=> out_valid && $stable(out_flit));
  a_alloc_stable: assert property (alloc_valid && !alloc_ready
                                   |=> alloc_valid && $stable(alloc_account));
  a_write_stable: assert property (write_valid && !write_ready |=> write_valid && $stable(write_handle)
                                   && $stable(write_data));
  a_read_stable: assert property (read_valid && !read_ready |=> read_valid && $stable(read_handle));
  a_free_stable: assert property (free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_frer_stable: assert property (frer_valid && !frer_ready |=> frer_valid && $stable(frer_stream));
  a_stat_stable: assert property (stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));

  // The fabric holds its flit too
  a_in_stable: assert property (in_valid && !in_ready |=> in_valid && $stable(in_flit));

  // Records arrive well formed: one to three cells, a valid length and channel
  assign in_desc = desc_packer_t'(in_flit.desc);

  a_record_length: assert property (in_valid && in_ready && in_flit.head |->
                                    in_desc.length >= RECORD_LEN_W'(RECORD_HEADER_BYTES)
                                    && in_desc.length <= RECORD_LEN_W'(RECORD_MAX_BYTES)
                                    && in_desc.length[1:0] == 2'b00
                                    && in_desc.channel < CAN_CH_W'(NUM_CAN))
    else $error("malformed record descriptor");
  a_record_cells: assert property (in_valid && in_ready && !in_flit.tail |-> in_cells < 2'd2)
    else $error("record of more than three cells");

  // Packets toward the egress: head first, tail last, at most one frame of cells
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_in_packet <= 1'b0;
      out_flits <= '0;
    end else if (out_valid && out_ready) begin
      if (out_flit.head == out_in_packet) begin
        $error("flit out of packet order");
      end
      if (out_flit.endpoint != SINK_ETH_EGRESS_A && out_flit.endpoint != SINK_ETH_EGRESS_B) begin
        $error("container sent to sink %0d", out_flit.endpoint);
      end
      out_in_packet <= !out_flit.tail;
      out_flits <= out_flit.tail ? '0 : out_flits + 1'b1;
      if (out_flits >= (CELL_INDEX_W + 1)'(MAX_FRAME_CELLS)) begin
        $error("container longer than the largest frame");
      end
    end
  end

  // Unguarded FIFO pushes must find room
  a_handle_room: assert property ((handle_push & ~handle_room) == '0)
    else $error("handle list overflow");
  a_data_room: assert property (data_push |-> data_room)
    else $error("cell data buffer overflow");
  a_list_room: assert property ((list_push & ~list_room) == '0)
    else $error("send list overflow");

  // Name the writes and reads of cell_words, staging and cell0_handle
  // A full cell takes words 0 to 6 from cell_words and word 7 from the emit itself, and a flush
  // takes the words below cell_word.
  assign staging_load = (emit && cell_end) || (build_state == ST_FLUSH && !staging_busy);
  assign staging_read = writer_valid && build_state != ST_CELL0;
  assign cell0_write = alloc_resp_valid && alloc_resp_ok && !have_cell0[response_copy];
  assign cell0_read = writer_valid && build_state == ST_CELL0;

  always_comb begin
    words_read = '0;
    if (emit && cell_end) begin
      words_read = {1'b0, {(CELL_WORDS - 1) {1'b1}}};
    end else if (build_state == ST_FLUSH && !staging_busy) begin
      words_read = (CELL_WORDS'(1) << cell_word) - 1'b1;
    end
  end

  // Track what was written since reset, since the cell began and since the container began
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_since_reset <= '0;
      words_since_cell <= '0;
      staging_since_reset <= 1'b0;
      cell0_since_reset <= '0;
      cell0_since_start <= '0;
    end else begin
      if (emit) begin
        words_since_reset[cell_word] <= 1'b1;
      end
      if (staging_load) begin
        words_since_cell <= '0;
        staging_since_reset <= 1'b1;
      end else if (emit) begin
        words_since_cell[cell_word] <= 1'b1;
      end
      if (cell0_write) begin
        cell0_since_reset[response_copy] <= 1'b1;
      end
      if (container_start) begin
        cell0_since_start <= '0;
      end else if (cell0_write) begin
        cell0_since_start[response_copy] <= 1'b1;
      end
    end
  end

  // Unreset data registers are written before they are read
  a_cell_words_written: assert property ((words_read & ~words_since_reset) == '0)
    else $error("cell word read before its first write since reset");
  a_cell_words_current: assert property ((words_read & ~words_since_cell) == '0)
    else $error("cell word read that the current cell did not write");
  a_staging_written: assert property (staging_read |-> staging_since_reset)
    else $error("staged cell written out before the first staging since reset");
  a_cell0_handle_written: assert property (cell0_read |-> cell0_since_reset[cell0_copy])
    else $error("header cell handle read before its first write since reset");
  a_cell0_handle_current: assert property (cell0_read |-> cell0_since_start[cell0_copy])
    else $error("header cell handle read that the current container did not write");

  // Enqueue and pop of one queue in adjacent clocks
  c_enqueue_pop_adjacent: cover property (@(posedge clk) disable iff (!rst_n)
    p1_valid && p2_valid && p1_queue == p2_queue
    && ((p1_op == QOP_ENQUEUE && p2_op == QOP_POP)
        || (p1_op == QOP_POP && p2_op == QOP_ENQUEUE)));

endmodule

bind kgw_packer kgw_packer_chk u_packer_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .p1_valid(u_queue.p1_valid),
  .p1_op(u_queue.p1_op),
  .p1_record(u_queue.p1_record),
  .current(u_queue.current),
  .p2_valid(u_queue.p2_valid),
  .p2_op(u_queue.p2_op),
  .p1_queue(u_queue.p1_queue),
  .p2_queue(u_queue.p2_queue),
  .p2_state(u_queue.p2_state),
  .in_valid(fabric_in.valid[VC_SCHEDULED]),
  .in_ready(fabric_in.ready[VC_SCHEDULED]),
  .in_flit(fabric_in.flit[VC_SCHEDULED]),
  .in_cells(u_queue.cells_seen),
  .out_valid(fabric_out.valid[VC_SCHEDULED]),
  .out_ready(fabric_out.ready[VC_SCHEDULED]),
  .out_flit(fabric_out.flit[VC_SCHEDULED]),
  .alloc_valid(buffer.alloc_valid),
  .alloc_ready(buffer.alloc_ready),
  .alloc_account(buffer.alloc_account),
  .alloc_resp_valid(buffer.alloc_resp_valid),
  .alloc_resp_ok(buffer.alloc_resp_ok),
  .alloc_resp_handle(buffer.alloc_resp_handle),
  .write_valid(buffer.write_valid),
  .write_ready(buffer.write_ready),
  .write_handle(buffer.write_handle),
  .write_data(buffer.write_data),
  .read_valid(buffer.read_valid),
  .read_ready(buffer.read_ready),
  .read_handle(buffer.read_handle),
  .free_valid(buffer.free_valid),
  .free_ready(buffer.free_ready),
  .free_handle(buffer.free_handle),
  .frer_valid(frer.req_valid),
  .frer_ready(frer.req_ready),
  .frer_stream(frer.req_stream),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data),
  .handle_push(u_build.u_write.handle_push),
  .handle_room({u_build.u_write.g_copy[1].u_handles.in_ready,
                u_build.u_write.g_copy[0].u_handles.in_ready}),
  .data_push(buffer.read_resp_valid),
  .data_room(u_build.u_cell_data.in_ready),
  .list_push(u_send.list_push),
  .list_room({u_send.g_list[1].u_list.in_ready, u_send.g_list[0].u_list.in_ready}),
  .build_state(u_build.state),
  .writer_valid(u_build.write_valid),
  .container_start(u_build.container_start),
  .emit(u_build.emit),
  .cell_end(u_build.cell_end),
  .cell_word(u_build.u_write.cell_word),
  .staging_busy(u_build.staging_busy),
  .cell0_copy(u_build.cell0_copy),
  .response_copy(u_build.u_write.response_copy),
  .have_cell0(u_build.u_write.have_cell0)
);
