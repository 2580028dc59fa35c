// CAN egress channel queue and handover

module kgw_can_egress_channel
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     operational,
  input  logic                     enable,
  input  time_t                    now,
  input  logic                     step_valid,
  input  time_t                    step_offset,

  input  logic                     insert_valid,
  input  frame_t                   insert_frame,
  output logic                     insert_ready,
  output logic [HELD_W-1:0]        held_count,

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
  output logic [1:0]               handover_state,
  output logic [TX_TAG_W-1:0]      next_tag
);

  localparam int unsigned INDEX_W = $clog2(STORE_DEPTH);

  typedef enum logic [1:0] {
    HAND_IDLE    = 2'd0,
    HAND_OFFER   = 2'd1,
    HAND_PAYLOAD = 2'd2,
    HAND_WAIT    = 2'd3
  } hand_state_e;

  entry_t [STORE_DEPTH-1:0] store_q;
  entry_t [STORE_DEPTH-1:0] store_updated;
  entry_t [STORE_DEPTH-1:0] store_next;
  logic [STORE_DEPTH-1:0][KEY_W-1:0] keys;
  logic [HELD_W-1:0] held_q;

  logic [STORE_DEPTH-1:0] eligible;
  logic [STORE_DEPTH-1:0] below_chosen;
  logic [STORE_DEPTH-1:0] below_retired;
  logic select_found;
  logic [INDEX_W-1:0] select_index;
  logic retired_found;
  logic [INDEX_W-1:0] retired_index;

  logic [KEY_W-1:0] insert_key;
  logic [STORE_DEPTH-1:0] at_or_below;
  logic [STORE_DEPTH-1:0] previous_select;
  logic [STORE_DEPTH-1:0] launch_later;
  logic previous_later;
  time_t previous_launch;
  time_t merged_launch;

  logic stage_valid_q;
  logic [STORE_DEPTH-1:0] stage_mask_q;
  frame_t stage_frame_q;
  entry_t stage_entry;

  hand_state_e state_q;
  can_header_t chosen_header_q;
  cell_t [FRAME_CELLS-1:0] chosen_cells_q;
  logic [KEY_W-1:0] chosen_key_q;
  logic [4:0] beats_q;
  logic [4:0] beat_q;
  logic [1:0] reads_needed_q;
  logic [1:0] reads_issued_q;
  logic [FRAME_CELLS-1:0] arrived_q;
  logic [FRAME_CELLS-1:0][CELL_BITS-1:0] payload_q;
  logic [TX_TAG_W-1:0] tag_counter_q;
  logic [TX_TAG_W-1:0] sitting_tag_q;
  logic abort_request_q;

  logic release_valid_q;
  logic [1:0] release_count_q;
  cell_t [FRAME_CELLS-1:0] release_cells_q;

  logic remove_wanted;
  logic remove_go;
  logic choose_now;
  logic header_taken;
  logic status_match;
  logic status_done_now;
  logic status_abort_now;
  logic [4:0] word_index;
  logic [4:0] select_beats;
  logic abort_condition;

  // Derive keys and eligibility
  always_comb begin
    for (int i = 0; i < STORE_DEPTH; i++) begin
      keys[i] = id_key(store_q[i].frame.header.id, store_q[i].frame.header.ide);
      eligible[i] = store_q[i].valid && store_q[i].due && !store_q[i].retired && !store_q[i].chosen;
    end
  end

  // Find the first eligible and the first retired entry
  always_comb begin
    select_found = 1'b0;
    select_index = '0;
    retired_found = 1'b0;
    retired_index = '0;
    for (int i = STORE_DEPTH - 1; i >= 0; i--) begin
      if (eligible[i]) begin
        select_found = 1'b1;
        select_index = INDEX_W'(i);
      end
      if (store_q[i].valid && store_q[i].retired) begin
        retired_found = 1'b1;
        retired_index = INDEX_W'(i);
      end
    end
  end

  // Mark entries ahead of the chosen and the retired entry
  // The chosen mark is a reduction over the entries up to each one rather than a running OR,
  // which keeps it off a 64-gate chain.
  always_comb begin
    logic seen_retired;
    logic [STORE_DEPTH-1:0] chosen_flags;
    seen_retired = 1'b0;
    for (int i = 0; i < STORE_DEPTH; i++) begin
      chosen_flags[i] = store_q[i].valid && store_q[i].chosen;
    end
    for (int i = 0; i < STORE_DEPTH; i++) begin
      seen_retired = seen_retired || (INDEX_W'(i) == retired_index);
      below_chosen[i] = !(|(chosen_flags & (((STORE_DEPTH)'(2) << i) - 1'b1)));
      below_retired[i] = !seen_retired;
    end
  end

  // Locate the insert position and the last entry with the same key
  // Every held launch time is compared with the new one in parallel with the key compare, so
  // only a one-hot select follows the compares.
  always_comb begin
    insert_key = id_key(insert_frame.header.id, insert_frame.header.ide);
    for (int i = 0; i < STORE_DEPTH; i++) begin
      at_or_below[i] = store_q[i].valid && (keys[i] <= insert_key);
      launch_later[i] = !time_reached(insert_frame.launch, store_q[i].frame.launch);
    end
    previous_later = 1'b0;
    previous_launch = '0;
    for (int i = 0; i < STORE_DEPTH; i++) begin
      previous_select[i] = at_or_below[i] && (i == STORE_DEPTH - 1 || !at_or_below[(i + 1) % STORE_DEPTH])
                           && keys[i] == insert_key;
      previous_later = previous_later || (previous_select[i] && launch_later[i]);
      previous_launch = previous_launch | ({TIME_W{previous_select[i]}} & store_q[i].frame.launch);
    end
    merged_launch = previous_later ? previous_launch : insert_frame.launch;
  end

  // Let removals go first so a retired entry cannot be starved by inserts
  assign remove_wanted = retired_found && !release_valid_q;
  assign remove_go = remove_wanted && !stage_valid_q;
  // Refuse an insert in the clock of a time step, which keeps the step adder off the
  // insert path. The arrival stage applies the step to the waiting frame.
  assign insert_ready = !stage_valid_q && !remove_wanted && !step_valid;
  assign held_count = held_q;

  // Hold the insert position for one clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= insert_valid && insert_ready;
    end
    if (insert_valid && insert_ready) begin
      stage_mask_q <= at_or_below;
      stage_frame_q <= insert_frame;
      stage_frame_q.launch <= merged_launch;
    end else if (step_valid) begin
      stage_frame_q.launch <= stage_frame_q.launch + step_offset;
    end
  end

  // Build the entry being inserted
  always_comb begin
    stage_entry.valid = 1'b1;
    stage_entry.chosen = 1'b0;
    stage_entry.retired = 1'b0;
    stage_entry.frame = stage_frame_q;
    if (step_valid) begin
      stage_entry.frame.launch = stage_frame_q.launch + step_offset;
    end
    stage_entry.due = time_reached(now, stage_entry.frame.launch);
  end

  // Handover decisions
  assign choose_now = (state_q == HAND_IDLE) && operational && enable && select_found;
  assign header_taken = tx_valid && tx_ready && tx_first;
  assign status_match = (state_q == HAND_WAIT) && (tx_status_tag == sitting_tag_q);
  assign status_done_now = operational && tx_status_valid && status_match && tx_status_done;
  assign status_abort_now = operational && tx_status_valid && status_match && !tx_status_done;
  assign select_beats = payload_beats(store_q[select_index].frame.header.dlc, store_q[select_index].frame.header.fdf);

  // Apply flag updates and the time step in place
  always_comb begin
    store_updated = store_q;
    for (int i = 0; i < STORE_DEPTH; i++) begin
      if (step_valid) begin
        store_updated[i].frame.launch = store_q[i].frame.launch + step_offset;
      end
      store_updated[i].due = store_q[i].valid && time_reached(now, store_updated[i].frame.launch);
      if (store_q[i].chosen && status_done_now) begin
        store_updated[i].chosen = 1'b0;
        store_updated[i].retired = 1'b1;
      end
      if (store_q[i].chosen && status_abort_now) begin
        store_updated[i].chosen = 1'b0;
      end
    end
    if (choose_now) begin
      store_updated[select_index].chosen = 1'b1;
    end
  end

  // Shift for an insert or a removal
  always_comb begin
    store_next = store_updated;
    if (stage_valid_q) begin
      for (int i = 0; i < STORE_DEPTH; i++) begin
        if (stage_mask_q[i]) begin
          store_next[i] = store_updated[i];
        end else if (i == 0 || stage_mask_q[(i + STORE_DEPTH - 1) % STORE_DEPTH]) begin
          store_next[i] = stage_entry;
        end else begin
          store_next[i] = store_updated[(i + STORE_DEPTH - 1) % STORE_DEPTH];
        end
      end
    end else if (remove_go) begin
      for (int i = 0; i < STORE_DEPTH; i++) begin
        if (below_retired[i]) begin
          store_next[i] = store_updated[i];
        end else if (i == STORE_DEPTH - 1) begin
          store_next[i] = store_updated[i];
          store_next[i].valid = 1'b0;
        end else begin
          store_next[i] = store_updated[i + 1];
        end
      end
    end
  end

  // Store and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STORE_DEPTH; i++) begin
        store_q[i].valid <= 1'b0;
        store_q[i].due <= 1'b0;
        store_q[i].chosen <= 1'b0;
        store_q[i].retired <= 1'b0;
      end
      held_q <= '0;
    end else begin
      store_q <= store_next;
      held_q <= held_q + HELD_W'(stage_valid_q) - HELD_W'(remove_go);
    end
  end

  // Hand the removed frame's cells back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else if (remove_go) begin
      release_valid_q <= 1'b1;
    end else if (release_ready) begin
      release_valid_q <= 1'b0;
    end
    if (remove_go) begin
      release_count_q <= store_q[retired_index].frame.cell_count;
      release_cells_q <= store_q[retired_index].frame.cells;
    end
  end

  assign release_valid = release_valid_q;
  assign release_count = release_count_q;
  assign release_cells = release_cells_q;

  // Handover state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= HAND_IDLE;
      tag_counter_q <= '0;
      sitting_tag_q <= '0;
      beat_q <= '0;
      reads_issued_q <= '0;
      reads_needed_q <= '0;
      arrived_q <= '0;
    end else begin
      unique case (state_q)
        HAND_IDLE: begin
          if (choose_now) begin
            beat_q <= '0;
            reads_issued_q <= '0;
            reads_needed_q <= (select_beats == 5'd0) ? 2'd0 : 2'(((7'(select_beats) + 7'd2) >> 3) + 7'd1);
            arrived_q <= '0;
            if (tx_ready) begin
              state_q <= (select_beats == 5'd0) ? HAND_WAIT : HAND_PAYLOAD;
            end else begin
              state_q <= HAND_OFFER;
            end
          end
        end
        HAND_OFFER: begin
          if (tx_ready) begin
            state_q <= (beats_q == 5'd0) ? HAND_WAIT : HAND_PAYLOAD;
          end
        end
        HAND_PAYLOAD: begin
          if (tx_valid && tx_ready) begin
            if (tx_last) begin
              state_q <= HAND_WAIT;
            end else begin
              beat_q <= beat_q + 5'd1;
            end
          end
        end
        HAND_WAIT: begin
          if (status_done_now || status_abort_now) begin
            state_q <= HAND_IDLE;
          end
        end
        default: state_q <= HAND_IDLE;
      endcase
      if (header_taken) begin
        sitting_tag_q <= tag_counter_q;
        tag_counter_q <= tag_counter_q + 1'b1;
      end
      if (read_request_valid && read_request_accept) begin
        reads_issued_q <= reads_issued_q + 2'd1;
      end
      if (read_data_valid) begin
        arrived_q[read_data_slot] <= 1'b1;
      end
    end
  end

  // Capture the chosen frame
  always_ff @(posedge clk) begin
    if (choose_now) begin
      chosen_header_q <= store_q[select_index].frame.header;
      chosen_cells_q <= store_q[select_index].frame.cells;
      chosen_key_q <= keys[select_index];
      beats_q <= select_beats;
    end
    if (read_data_valid) begin
      payload_q[read_data_slot] <= read_data;
    end
  end

  // Prefetch the payload cells once a frame is chosen
  assign read_request_valid = (state_q != HAND_IDLE) && (reads_issued_q < reads_needed_q);
  assign read_request_handle = chosen_cells_q[reads_issued_q];
  assign read_request_slot = reads_issued_q;

  // Drive the controller
  assign word_index = beat_q + 5'd3;
  always_comb begin
    tx_valid = 1'b0;
    tx_first = 1'b0;
    tx_last = 1'b0;
    tx_data = '0;
    tx_header = chosen_header_q;
    tx_tag = tag_counter_q;
    unique case (state_q)
      HAND_IDLE: begin
        tx_valid = choose_now;
        tx_first = 1'b1;
        tx_last = select_beats == 5'd0;
        tx_header = store_q[select_index].frame.header;
      end
      HAND_OFFER: begin
        tx_valid = 1'b1;
        tx_first = 1'b1;
        tx_last = beats_q == 5'd0;
      end
      HAND_PAYLOAD: begin
        tx_valid = arrived_q[word_index[4:3]];
        tx_last = (beat_q + 5'd1) == beats_q;
        tx_data = payload_q[word_index[4:3]][32*word_index[2:0] +: 32];
        tx_tag = sitting_tag_q;
      end
      default: begin
        tx_tag = sitting_tag_q;
      end
    endcase
  end

  // Request an abort while a lower ID waits behind the sitting frame
  always_comb begin
    abort_condition = 1'b0;
    for (int i = 0; i < STORE_DEPTH; i++) begin
      if (eligible[i] && below_chosen[i] && keys[i] != chosen_key_q) begin
        abort_condition = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_request_q <= 1'b0;
    end else begin
      abort_request_q <= ((state_q == HAND_PAYLOAD) || (state_q == HAND_WAIT)) && !status_done_now && !status_abort_now && abort_condition;
    end
  end

  assign tx_abort_request = abort_request_q;

  // Report status outcomes
  assign event_frame_out = status_done_now;
  assign event_abort = status_abort_now;
  assign event_stale = operational && tx_status_valid && !status_match;
  assign handover_state = state_q;
  assign next_tag = tag_counter_q;

endmodule
