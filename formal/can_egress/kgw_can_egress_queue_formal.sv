// CAN egress queue proof harness

module kgw_can_egress_queue_formal
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input logic clk,
  input logic operational,
  input logic enable,
  input time_t time_advance,
  input time_t now_near,
  input logic start_insert,
  input logic start_giveback,
  input logic to_queue,
  input frame_t arrive_frame,
  input logic root_valid,
  input time_t root_launch,
  input logic release_ready,
  input logic read_request_accept,
  input logic read_data_valid,
  input logic [1:0] read_data_slot,
  input logic [CELL_BITS-1:0] read_data,
  input logic tx_ready,
  input logic tx_status_valid,
  input logic [TX_TAG_W-1:0] tx_status_tag,
  input logic tx_status_done
);

  logic rst_n;
  time_t now;
  logic probe_valid;
  logic [KEY_W-1:0] probe_key;
  time_t probe_launch;
  time_t probe_merged_launch;
  logic insert_valid;
  frame_t insert_frame;
  logic [QUEUED_W-1:0] queued;
  logic remove_pending;
  logic remove_go;
  logic release_valid;
  logic [1:0] release_count;
  cell_t [FRAME_CELLS-1:0] release_cells;
  logic victim_found;
  logic victim_settled;
  frame_t victim_frame;
  logic victim_take;
  logic read_request_valid;
  cell_t read_request_handle;
  logic [1:0] read_request_slot;
  logic tx_valid;
  logic tx_first;
  logic tx_last;
  logic [31:0] tx_data;
  can_header_t tx_header;
  logic [TX_TAG_W-1:0] tx_tag;
  logic tx_abort_request;
  logic event_frame_out;
  logic event_abort;
  logic event_stale;
  logic [1:0] handover_state;
  logic [TX_TAG_W-1:0] next_tag;

  kgw_can_egress_queue u_queue (.*);

  // Reset in the first clock only
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  assign rst_n = !first_clock;

  // Let the count advance by less than 2^16 ns a clock and never step
  always_ff @(posedge clk) begin
    now <= now + time_t'(time_advance);
  end

  // Look ahead by at least the give-back margin from the next count, and by less than 2^16 ns more
  always_comb begin
    assume (time_reached(now_near, now + time_advance + time_t'(GIVEBACK_MARGIN_NS))
            && time_reached(now + time_advance + time_t'(GIVEBACK_MARGIN_NS + 32'h10000), now_near));
  end

  always_comb begin
    assume (time_advance < 32'h10000);
  end

  // Keep operational high once it has risen
  logic operational_before;

  always_ff @(posedge clk) begin
    operational_before <= rst_n && operational;
  end

  always_comb begin
    if (operational_before) begin
      assume (operational);
    end
  end

  // Run one channel operation at a time in four stages, as the channel does
  logic [3:0] stage_valid;
  logic [3:0] stage_insert;
  frame_t [3:0] stage_frame;
  logic applied_before;
  logic idle;

  assign idle = stage_valid == '0;
  assign remove_go = operational && remove_pending && idle;
  assign victim_take = operational && !remove_pending && idle && !applied_before && start_giveback
                       && victim_found && queued == QUEUED_W'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      applied_before <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[2:0],
                      victim_take || (operational && !remove_pending && idle && start_insert && !start_giveback)};
      applied_before <= stage_valid[3];
    end
    stage_insert <= {stage_insert[2:0], !victim_take};
    stage_frame[0] <= arrive_frame;
    stage_frame[1] <= stage_frame[0];
    stage_frame[2] <= stage_frame[1];
    stage_frame[2].launch <= probe_merged_launch;
    stage_frame[3] <= stage_frame[2];
  end

  assign probe_valid = stage_valid[0] && stage_insert[0];
  assign probe_key = id_key(stage_frame[0].header.id, stage_frame[0].header.ide);
  assign probe_launch = stage_frame[1].launch;

  // Insert at the last stage unless the frame joins the backlog
  assign insert_valid = stage_valid[3] && stage_insert[3] && to_queue && queued != QUEUED_W'(QUEUE_DEPTH);
  assign insert_frame = stage_frame[3];

  // Follow the controller side of the handover
  logic offer_held;
  logic sitting;
  logic last_taken;
  can_header_t sitting_header;
  logic [TX_TAG_W-1:0] sitting_tag;
  logic header_taken;
  logic status_taken;
  logic handover_idle;

  assign header_taken = tx_valid && tx_ready && tx_first;
  assign status_taken = operational && sitting && last_taken && tx_status_valid && tx_status_tag == sitting_tag;
  assign handover_idle = !offer_held && !sitting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
      sitting <= 1'b0;
      last_taken <= 1'b0;
    end else begin
      offer_held <= tx_valid && tx_first && !tx_ready;
      if (header_taken) begin
        sitting <= 1'b1;
        sitting_header <= tx_header;
        sitting_tag <= tx_tag;
        last_taken <= tx_last;
      end else if (status_taken) begin
        sitting <= 1'b0;
        last_taken <= 1'b0;
      end else if (tx_valid && tx_ready && tx_last) begin
        last_taken <= 1'b1;
      end
    end
  end

  // Mark two inserted frames of one key by their ESI and BRS bits, which the queue only carries
  logic [1:0] marked;
  can_header_t [1:0] marked_header;
  time_t [1:0] marked_launch;
  logic [1:0] marked_due;
  logic [1:0] marked_done;
  logic [1:0] marked_given_back;
  logic [1:0] marked_offered;
  logic [1:0] marked_sitting;
  logic [1:0] mark_now;
  logic [KEY_W-1:0] marked_key;
  logic [KEY_W-1:0] insert_key;
  logic [KEY_W-1:0] offer_key;

  assign insert_key = id_key(insert_frame.header.id, insert_frame.header.ide);
  assign offer_key = id_key(tx_header.id, tx_header.ide);
  assign marked_key = id_key(marked_header[0].id, marked_header[0].ide);
  assign mark_now[0] = insert_valid && insert_frame.header.esi && !insert_frame.header.brs && !marked[0];
  assign mark_now[1] = insert_valid && insert_frame.header.esi && insert_frame.header.brs && marked[0] && !marked[1]
                       && insert_key == marked_key;

  // Draw IDs from the three low bits, as base or extended frames
  always_comb begin
    assume (arrive_frame.header.id[CAN_ID_W-1:3] == '0);
  end

  always_comb begin
    if (insert_valid && insert_frame.header.esi) begin
      assume (mark_now != '0);
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_marked
    logic in_queue;

    assign in_queue = marked[m] && !marked_done[m] && !marked_given_back[m];
    assign marked_offered[m] = tx_valid && tx_first && tx_header.esi && tx_header.brs == 1'(m);
    assign marked_sitting[m] = sitting && sitting_header.esi && sitting_header.brs == 1'(m);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        marked[m] <= 1'b0;
        marked_done[m] <= 1'b0;
        marked_given_back[m] <= 1'b0;
      end else begin
        if (mark_now[m]) begin
          marked[m] <= 1'b1;
          marked_header[m] <= insert_frame.header;
          marked_launch[m] <= insert_frame.launch;
        end
        if (in_queue && status_taken && tx_status_done && marked_sitting[m]) begin
          marked_done[m] <= 1'b1;
        end
        if (in_queue && victim_take && victim_frame.header.esi && victim_frame.header.brs == 1'(m)) begin
          marked_given_back[m] <= 1'b1;
        end
      end
      if (mark_now[m]) begin
        marked_due[m] <= time_reached(now, insert_frame.launch);
      end else begin
        marked_due[m] <= marked_due[m] || time_reached(now, marked_launch[m]);
      end
    end
  end

  // Keep launch times within 2^30 ns of the count when a frame enters the queue
  always_comb begin
    if (insert_valid) begin
      assume (time_reached(insert_frame.launch + 32'h4000_0000, now)
              && !time_reached(insert_frame.launch, now + 32'h4000_0000));
    end
  end

  logic first_in_queue;
  logic second_in_queue;
  logic first_eligible;

  assign first_in_queue = g_marked[0].in_queue;
  assign second_in_queue = g_marked[1].in_queue;
  assign first_eligible = first_in_queue && marked_due[0] && !marked_sitting[0] && !(offer_held && marked_offered[0]);

`ifdef PROVE_ORDER
  // The later frame of a key is never offered while the earlier one is queued
  always_comb begin
    if (rst_n && second_in_queue && first_in_queue) begin
      assert (!marked_offered[1]);
      assert (!(victim_take && victim_frame.header.esi && !victim_frame.header.brs));
    end
  end
`endif

`ifdef PROVE_OFFER
  // A due frame is offered in the first clock the controller is idle, unless a frame no later in ID order is
  always_comb begin
    if (rst_n && operational && enable && handover_idle && first_eligible) begin
      assert (tx_valid && tx_first && offer_key <= marked_key);
    end
  end
`endif

`ifdef PROVE_GIVEBACK
  // Change the backlog's first frame only through a clock without it, as the backlog does
  time_t now_before;
  time_t root_before;
  logic root_valid_before;

  always_ff @(posedge clk) begin
    now_before <= now;
    root_before <= root_launch;
    root_valid_before <= rst_n && root_valid;
  end

  always_comb begin
    if (root_valid_before && root_valid) begin
      assume (root_launch == root_before);
    end
  end

  // Give back only an entry that is not due or near it, not with the controller, and launching after
  // the backlog's first frame
  always_comb begin
    if (rst_n && victim_take) begin
      assert (root_valid);
      assert (!time_reached(now_before, victim_frame.launch));
      assert (!time_reached(now + time_t'(GIVEBACK_MARGIN_NS), victim_frame.launch));
      assert (!time_reached(root_launch, victim_frame.launch));
      if (first_in_queue && victim_frame.header.esi && !victim_frame.header.brs) begin
        assert (!marked_due[0]);
        assert (!marked_sitting[0] && !(offer_held && marked_offered[0]));
      end
      if (second_in_queue && victim_frame.header.esi && victim_frame.header.brs) begin
        assert (!marked_due[1]);
        assert (!marked_sitting[1] && !(offer_held && marked_offered[1]));
      end
    end
  end
`endif

`ifdef REACH
  always_comb begin
    if (rst_n) begin
      cover (marked[1] && marked_done[0] && marked_offered[1]);
      cover (first_in_queue && victim_take && !marked_given_back[0]);
      cover (marked_done[0] && marked_header[0].dlc != '0);
    end
  end
`endif

endmodule
