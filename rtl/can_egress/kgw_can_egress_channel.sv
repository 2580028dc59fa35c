// CAN egress channel

module kgw_can_egress_channel
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     operational,
  input  logic                     enable,
  input  time_t                    now,
  input  time_t                    now_near,
  input  logic [BACKLOG_W-1:0]     limit,

  input  logic                     arrive_valid,
  input  frame_t                   arrive_frame,
  output logic                     arrive_ready,

  output logic                     drop_valid,
  output logic [1:0]               drop_count,
  output cell_t [FRAME_CELLS-1:0]  drop_cells,
  input  logic                     drop_ready,

  output logic                     release_valid,
  output logic [1:0]               release_count,
  output cell_t [FRAME_CELLS-1:0]  release_cells,
  input  logic                     release_ready,

  output logic                     read_request_valid,
  output cell_t                    read_request_handle,
  output logic [1:0]               read_request_slot,
  input  logic                     read_request_accept,
  input  logic                     read_data_valid,
  input  logic [1:0]               read_data_slot,
  input  logic [CELL_BITS-1:0]     read_data,

  output logic                     tx_valid,
  input  logic                     tx_ready,
  output logic                     tx_first,
  output logic                     tx_last,
  output logic [31:0]              tx_data,
  output can_header_t              tx_header,
  output logic [TX_TAG_W-1:0]      tx_tag,
  input  logic                     tx_status_valid,
  input  logic [TX_TAG_W-1:0]      tx_status_tag,
  input  logic                     tx_status_done,
  output logic                     tx_abort_request,

  output logic                     event_frame_out,
  output logic                     event_abort,
  output logic                     event_stale,
  output logic                     event_queue_full,
  output logic [QUEUED_W-1:0]      queued,
  output logic [BACKLOG_W-1:0]     backlog_count,
  output logic [KEY_COUNT_W-1:0]   key_count,
  output logic [1:0]               handover_state,
  output logic [TX_TAG_W-1:0]      next_tag
);

  // Operation pipeline
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  op_e s1_op_q;
  op_e s2_op_q;
  op_e s3_op_q;
  op_e s4_op_q;
  frame_t s1_frame_q;
  frame_t s2_frame_q;
  frame_t s3_frame_q;
  frame_t s4_frame_q;
  logic s4_to_backlog_q;

  // Queue and backlog links
  time_t merged_launch;
  logic remove_pending;
  logic remove_go;
  logic victim_found;
  logic victim_settled;
  frame_t victim_frame;
  logic ready_valid;
  frame_t ready_frame;
  logic job_ready;
  logic backlog_busy;
  logic holds_frames;

  logic queue_full;
  logic pipe_empty;
  logic refill_pending;
  logic giveback_wanted;
  logic giveback_go;
  logic refill_go;
  logic arrive_go;
  logic to_backlog;
  logic apply_queue;
  logic apply_backlog;
  logic apply_drop;
  logic apply_join;
  logic apply_giveback;
  logic stall;

  // Choose the next operation
  // Removal needs only an empty pipeline. The other operations also wait for the backlog, whose
  // tree walk may still run after the pipeline has emptied.
  assign queue_full = queued == QUEUED_W'(QUEUE_DEPTH);
  assign pipe_empty = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;
  assign refill_pending = holds_frames && !queue_full;
  assign giveback_wanted = queue_full && ready_valid && victim_found;

  assign remove_go = operational && remove_pending && pipe_empty;
  assign giveback_go = operational && !remove_pending && pipe_empty && !backlog_busy && giveback_wanted;
  assign refill_go = operational && !remove_pending && pipe_empty && !backlog_busy && ready_valid && !queue_full;
  // Hold arrivals while the give-back choice catches up with a new root, so an exchange goes first
  assign arrive_ready = operational && pipe_empty && !remove_pending && !backlog_busy && !refill_pending
                        && !giveback_wanted && !(queue_full && ready_valid && !victim_settled);
  assign arrive_go = arrive_valid && arrive_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= giveback_go || refill_go || arrive_go;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      if (s3_valid_q) begin
        s4_valid_q <= 1'b1;
      end else if (!stall) begin
        s4_valid_q <= 1'b0;
      end
    end
  end

  // Carry the frame down the pipeline
  always_ff @(posedge clk) begin
    if (giveback_go) begin
      s1_op_q <= OP_GIVEBACK;
      s1_frame_q <= victim_frame;
    end else if (refill_go) begin
      s1_op_q <= OP_REFILL;
      s1_frame_q <= ready_frame;
    end else begin
      s1_op_q <= OP_ARRIVE;
      s1_frame_q <= arrive_frame;
    end
    s2_op_q <= s1_op_q;
    s2_frame_q <= s1_frame_q;
    s3_op_q <= s2_op_q;
    s3_frame_q <= s2_frame_q;
    if (s2_op_q != OP_GIVEBACK) begin
      s3_frame_q.launch <= merged_launch;
    end
    if (s3_valid_q) begin
      s4_op_q <= s3_op_q;
      s4_frame_q <= s3_frame_q;
      s4_to_backlog_q <= to_backlog;
    end
  end

  // Route an arriving frame
  always_comb begin
    unique case (s3_op_q)
      OP_REFILL: to_backlog = 1'b0;
      OP_GIVEBACK: to_backlog = 1'b1;
      default: to_backlog = queue_full || holds_frames;
    endcase
  end

  // Apply the operation
  // A frame for the backlog is refused at the limit. One that joins, and an entry given back, wait
  // for the backlog to take the job, and a refused frame waits for the free engine to take the last.
  assign apply_queue = s4_valid_q && !s4_to_backlog_q;
  assign apply_backlog = s4_valid_q && s4_to_backlog_q;
  assign apply_giveback = apply_backlog && s4_op_q == OP_GIVEBACK && job_ready;
  assign apply_join = apply_backlog && s4_op_q == OP_ARRIVE && backlog_count < limit && job_ready;
  assign apply_drop = apply_backlog && s4_op_q == OP_ARRIVE && backlog_count >= limit && !drop_valid;
  assign stall = apply_backlog && !apply_giveback && !apply_join && !apply_drop;

  kgw_can_egress_queue u_queue (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .enable(enable),
    .now(now),
    .now_near(now_near),
    .probe_valid(s1_valid_q && s1_op_q != OP_GIVEBACK),
    .probe_key(id_key(s1_frame_q.header.id, s1_frame_q.header.ide)),
    .probe_launch(s2_frame_q.launch),
    .probe_merged_launch(merged_launch),
    .insert_valid(apply_queue),
    .insert_frame(s4_frame_q),
    .queued(queued),
    .remove_pending(remove_pending),
    .remove_go(remove_go),
    .release_valid(release_valid),
    .release_count(release_count),
    .release_cells(release_cells),
    .release_ready(release_ready),
    .root_valid(ready_valid),
    .root_launch(ready_frame.launch),
    .victim_found(victim_found),
    .victim_settled(victim_settled),
    .victim_frame(victim_frame),
    .victim_take(giveback_go),
    .read_request_valid(read_request_valid),
    .read_request_handle(read_request_handle),
    .read_request_slot(read_request_slot),
    .read_request_accept(read_request_accept),
    .read_data_valid(read_data_valid),
    .read_data_slot(read_data_slot),
    .read_data(read_data),
    .tx_valid(tx_valid),
    .tx_ready(tx_ready),
    .tx_first(tx_first),
    .tx_last(tx_last),
    .tx_data(tx_data),
    .tx_header(tx_header),
    .tx_tag(tx_tag),
    .tx_status_valid(tx_status_valid),
    .tx_status_tag(tx_status_tag),
    .tx_status_done(tx_status_done),
    .tx_abort_request(tx_abort_request),
    .event_frame_out(event_frame_out),
    .event_abort(event_abort),
    .event_stale(event_stale),
    .handover_state(handover_state),
    .next_tag(next_tag)
  );

  kgw_can_egress_backlog u_backlog (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(s1_valid_q && s1_op_q != OP_REFILL),
    .lookup_key(id_key(s1_frame_q.header.id, s1_frame_q.header.ide)),
    .join_valid(apply_backlog && s4_op_q == OP_ARRIVE && backlog_count < limit),
    .giveback_valid(apply_backlog && s4_op_q == OP_GIVEBACK),
    .job_frame(s4_frame_q),
    .job_ready(job_ready),
    .busy(backlog_busy),
    .ready_valid(ready_valid),
    .ready_frame(ready_frame),
    .pop_valid(refill_go),
    .backlog_count(backlog_count),
    .holds_frames(holds_frames),
    .key_count(key_count)
  );

  // Hold a refused frame for the free engine
  logic drop_valid_q;
  logic [1:0] drop_count_q;
  cell_t [FRAME_CELLS-1:0] drop_cells_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
    end else if (apply_drop) begin
      drop_valid_q <= 1'b1;
    end else if (drop_ready) begin
      drop_valid_q <= 1'b0;
    end
    if (apply_drop) begin
      drop_count_q <= s4_frame_q.cell_count;
      drop_cells_q <= s4_frame_q.cells;
    end
  end

  assign drop_valid = drop_valid_q;
  assign drop_count = drop_count_q;
  assign drop_cells = drop_cells_q;
  assign event_queue_full = apply_drop;

endmodule
