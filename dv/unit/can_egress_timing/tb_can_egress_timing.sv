// CAN egress channel timing testbench

module tb;
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam time_t TICK_NS = 3;

  // Bounds of the CAN egress chapter, section Refill and exchange
  localparam int JOIN_BOUND = 15;
  localparam int REFILL_BOUND = 6;
  localparam int READY_BOUND = 16;
  localparam int EXCHANGE_BOUND = 40;

  logic clk;
  logic rst_n;
  int errors;
  string test_name;
  int unsigned seed;
  longint cycle;
  time_t now;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "unit_checks.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now <= rst_n ? now + TICK_NS : time_t'(1000);
  end

  // Channel under test
  logic arrive_valid;
  frame_t arrive_frame;
  logic arrive_ready;
  logic drop_valid;
  logic [1:0] drop_count;
  cell_t [FRAME_CELLS-1:0] drop_cells;
  logic release_valid;
  logic [1:0] release_count;
  cell_t [FRAME_CELLS-1:0] release_cells;
  logic read_request_valid;
  cell_t read_request_handle;
  logic [1:0] read_request_slot;
  logic tx_valid;
  logic tx_ready;
  logic tx_first;
  logic tx_last;
  logic [31:0] tx_data;
  can_header_t tx_header;
  logic [TX_TAG_W-1:0] tx_tag;
  logic tx_status_valid;
  logic [TX_TAG_W-1:0] tx_status_tag;
  logic tx_abort_request;
  logic event_frame_out;
  logic event_abort;
  logic event_stale;
  logic event_queue_full;
  logic [QUEUED_W-1:0] queued;
  logic [BACKLOG_W-1:0] backlog_count;
  logic [KEY_COUNT_W-1:0] key_count;
  logic [1:0] handover_state;
  logic [TX_TAG_W-1:0] next_tag;

  kgw_can_egress_channel u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(1'b1),
    .enable(1'b1),
    .now(now),
    .now_near(now + TICK_NS + time_t'(GIVEBACK_MARGIN_NS)),
    .limit(8'd255),
    .arrive_valid(arrive_valid),
    .arrive_frame(arrive_frame),
    .arrive_ready(arrive_ready),
    .drop_valid(drop_valid),
    .drop_count(drop_count),
    .drop_cells(drop_cells),
    .drop_ready(1'b1),
    .release_valid(release_valid),
    .release_count(release_count),
    .release_cells(release_cells),
    .release_ready(1'b1),
    .read_request_valid(read_request_valid),
    .read_request_handle(read_request_handle),
    .read_request_slot(read_request_slot),
    .read_request_accept(1'b0),
    .read_data_valid(1'b0),
    .read_data_slot(2'd0),
    .read_data('0),
    .tx_valid(tx_valid),
    .tx_ready(tx_ready),
    .tx_first(tx_first),
    .tx_last(tx_last),
    .tx_data(tx_data),
    .tx_header(tx_header),
    .tx_tag(tx_tag),
    .tx_status_valid(tx_status_valid),
    .tx_status_tag(tx_status_tag),
    .tx_status_done(1'b1),
    .tx_abort_request(tx_abort_request),
    .event_frame_out(event_frame_out),
    .event_abort(event_abort),
    .event_stale(event_stale),
    .event_queue_full(event_queue_full),
    .queued(queued),
    .backlog_count(backlog_count),
    .key_count(key_count),
    .handover_state(handover_state),
    .next_tag(next_tag)
  );

  // Controller model for frames without data: "done" a set number of clocks after the header beat
  int status_delay;
  int status_wait;
  logic status_pending;
  logic [TX_TAG_W-1:0] status_tag;
  int frames_done;

  assign tx_ready = 1'b1;
  assign tx_status_valid = status_pending && status_wait == 0;
  assign tx_status_tag = status_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_pending <= 1'b0;
      frames_done <= 0;
    end else begin
      if (tx_valid && tx_ready && tx_last) begin
        status_pending <= 1'b1;
        status_wait <= status_delay;
        status_tag <= tx_tag;
      end else if (status_pending && status_wait == 0) begin
        status_pending <= 1'b0;
        frames_done <= frames_done + 1;
      end else if (status_pending) begin
        status_wait <= status_wait - 1;
      end
    end
  end

  // Send one frame without data and wait until the channel takes it
  int next_cell;

  task automatic send(input logic [10:0] id, input time_t launch);
    arrive_frame = '0;
    arrive_frame.header.id = {18'd0, id};
    arrive_frame.launch = launch;
    arrive_frame.cell_count = 2'd1;
    arrive_frame.cells[0] = cell_t'(next_cell);
    next_cell = (next_cell + 1) % NUM_CELLS;
    arrive_valid = 1'b1;
    @(posedge clk);
    while (!arrive_ready) @(posedge clk);
    #1;
    arrive_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (4) @(posedge clk);
    while (!(u_dut.pipe_empty && !u_dut.backlog_busy)) @(posedge clk);
    #1;
  endtask

  // Clock stamps of the channel's steps
  longint arrive_cycle;
  longint job_end_cycle;
  longint remove_cycle;
  longint refill_insert_cycle;
  longint ready_cycle;
  longint giveback_cycle;
  logic job_seen;
  logic ready_before;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.arrive_go) arrive_cycle <= cycle;
      if (u_dut.u_backlog.job_start) job_seen <= 1'b1;
      if (job_seen && u_dut.u_backlog.job_state_q == 3'd0 && !u_dut.u_backlog.job_start) begin
        job_seen <= 1'b0;
        job_end_cycle <= cycle;
      end
      if (u_dut.remove_go) remove_cycle <= cycle;
      if (u_dut.apply_queue && u_dut.s4_op_q == OP_REFILL) refill_insert_cycle <= cycle;
      ready_before <= u_dut.ready_valid;
      if (u_dut.ready_valid && !ready_before) ready_cycle <= cycle;
      if (u_dut.giveback_go) giveback_cycle <= cycle;
    end
  end

  // Joins of new keys and appends behind a full queue
  task automatic test_join();
    int worst_new;
    int worst_append;
    int taken;
    worst_new = 0;
    worst_append = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) send(11'(i), now + 32'd1000000);
    settle();
    for (int i = 0; i < 20; i++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        job_seen = 1'b0;
        send(11'h400 + 11'(i), now + 32'd2000000 + 32'(i));
        settle();
        taken = int'(job_end_cycle - arrive_cycle);
        if (repeat_index == 0) begin
          if (taken > worst_new) worst_new = taken;
        end else if (taken > worst_append) begin
          worst_append = taken;
        end
      end
    end
    $display("[%0d] join of a new key: %0d clocks from the taken frame to the end of the join", cycle, worst_new);
    $display("[%0d] join behind a frame of its key: %0d clocks", cycle, worst_append);
    if (worst_new > JOIN_BOUND || worst_append > JOIN_BOUND) fail($sformatf("join over %0d clocks", JOIN_BOUND));
    if (backlog_count != 8'd40 || key_count != 9'd20) fail($sformatf("%0d frames of %0d keys in the backlog", backlog_count, key_count));
  endtask

  // Refills after "done" statuses, spaced and then back to back
  task automatic test_refill();
    int worst_refill;
    int worst_ready;
    int worst_gap;
    int refills;
    longint previous_insert;
    time_t due;
    worst_refill = 0;
    worst_ready = 0;
    due = now + 32'd3000;
    status_delay = 200;
    for (int i = 0; i < QUEUE_DEPTH; i++) send(11'(i), due);
    for (int i = 0; i < 48; i++) send(11'h100 + 11'(i % 24), due + 32'(i));
    settle();
    while (!time_reached(now, due)) @(posedge clk);

    // Spaced statuses leave the channel idle between removals
    for (int k = 0; k < 12; k++) begin
      @(posedge clk);
      while (!u_dut.remove_go) @(posedge clk);
      while (!(u_dut.apply_queue && u_dut.s4_op_q == OP_REFILL)) @(posedge clk);
      @(posedge clk);
      if (int'(refill_insert_cycle - remove_cycle) + 1 > worst_refill) worst_refill = int'(refill_insert_cycle - remove_cycle) + 1;
      while (!u_dut.ready_valid) @(posedge clk);
      if (int'(cycle - remove_cycle) > worst_ready) worst_ready = int'(cycle - remove_cycle);
    end
    $display("[%0d] refill: frame in the queue %0d clocks after the removal, next first frame ready after %0d", cycle,
             worst_refill, worst_ready);
    if (worst_refill > REFILL_BOUND) fail($sformatf("refill over %0d clocks", REFILL_BOUND));
    if (worst_ready > READY_BOUND) fail($sformatf("next first frame ready over %0d clocks", READY_BOUND));

    // A fast controller takes frames from the backlog in a row
    status_delay = 2;
    worst_gap = 0;
    refills = 0;
    previous_insert = -1;
    while (backlog_count != 0) begin
      @(posedge clk);
      if (u_dut.apply_queue && u_dut.s4_op_q == OP_REFILL) begin
        if (previous_insert >= 0 && int'(cycle - previous_insert) > worst_gap) worst_gap = int'(cycle - previous_insert);
        previous_insert = cycle;
        refills++;
      end
    end
    $display("[%0d] frames in a row: %0d refills, at most %0d clocks apart", cycle, refills, worst_gap);
    if (worst_gap > READY_BOUND) fail($sformatf("frames left the backlog over %0d clocks apart", READY_BOUND));
  endtask

  // Exchanges of a frame that joins behind a full queue of later frames
  task automatic test_exchange();
    int worst;
    int worst_arrival;
    time_t far;
    longint held_cycle;
    worst = 0;
    worst_arrival = 0;
    far = now + 32'd4000000;
    for (int i = 0; i < QUEUE_DEPTH; i++) send(11'(i), far + 32'(1000 * i));
    // Frames of the latest queued key wait in the backlog, so some give-backs join a chain
    send(11'd31, far + 32'd100000);
    settle();
    for (int k = 0; k < 16; k++) begin
      // The condition holds once the frame's join has set its key's leaf and the tree has settled
      send(11'h200 + 11'(k), now + 32'd2000000 - 32'(1000 * k));
      held_cycle = -1;
      while (!(u_dut.apply_queue && u_dut.s4_op_q == OP_REFILL)) begin
        @(posedge clk);
        if (held_cycle < 0 && u_dut.u_backlog.job_state_q == 3'd0 && u_dut.u_backlog.settled
            && backlog_count == 8'(k + 2)) begin
          held_cycle = cycle;
        end
      end
      @(posedge clk);
      if (int'(cycle - held_cycle) > worst) worst = int'(cycle - held_cycle);
      if (int'(cycle - arrive_cycle) > worst_arrival) worst_arrival = int'(cycle - arrive_cycle);
      settle();
    end
    $display("[%0d] exchange: frame in the queue %0d clocks after its condition first holds, %0d after it was taken",
             cycle, worst, worst_arrival);
    if (worst > EXCHANGE_BOUND) fail($sformatf("exchange over %0d clocks", EXCHANGE_BOUND));
    if (backlog_count != 8'd17 || queued != 6'(QUEUE_DEPTH)) fail($sformatf("%0d queued and %0d in the backlog", queued, backlog_count));
  endtask

  initial begin
    errors = 0;
    next_cell = 1;
    arrive_valid = 1'b0;
    arrive_frame = '0;
    status_delay = 20;
    job_seen = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb: test %s, seed %0d", test_name, seed);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    case (test_name)
      "join": test_join();
      "refill": test_refill();
      "exchange": test_exchange();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors, TEST FAILED", errors);
    end
    $finish;
  end

endmodule
