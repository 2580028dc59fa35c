// CAN egress channel queue and handover

module kgw_can_egress_queue
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     operational,
  input  logic                     enable,
  input  time_t                    now,

  input  logic                     probe_valid,
  input  logic [KEY_W-1:0]         probe_key,
  input  time_t                    probe_launch,
  output time_t                    probe_merged_launch,

  input  logic                     insert_valid,
  input  frame_t                   insert_frame,
  output logic [QUEUED_W-1:0]      queued,

  output logic                     remove_pending,
  input  logic                     remove_go,
  output logic                     release_valid,
  output logic [1:0]               release_count,
  output cell_t [FRAME_CELLS-1:0]  release_cells,
  input  logic                     release_ready,

  input  time_t                    earliest_launch,
  output logic                     victim_found,
  output frame_t                   victim_frame,
  input  logic                     victim_take,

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

  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);

  typedef enum logic [1:0] {
    HAND_IDLE    = 2'd0,
    HAND_OFFER   = 2'd1,
    HAND_PAYLOAD = 2'd2,
    HAND_WAIT    = 2'd3
  } hand_state_e;

  logic [QUEUE_DEPTH-1:0] valid_q;
  logic [QUEUE_DEPTH-1:0] due_q;
  logic [QUEUE_DEPTH-1:0] chosen_q;
  logic [QUEUE_DEPTH-1:0] retired_q;
  frame_t frame_q[QUEUE_DEPTH];
  entry_t [QUEUE_DEPTH-1:0] store_q;

  logic [QUEUE_DEPTH-1:0] due_updated;
  logic [QUEUE_DEPTH-1:0] chosen_updated;
  logic [QUEUE_DEPTH-1:0] retired_updated;
  logic [QUEUE_DEPTH-1:0] insert_here;
  logic [QUEUE_DEPTH-1:0] move_up;
  logic [QUEUE_DEPTH-1:0] keep;
  logic [QUEUE_DEPTH-1:0] valid_next;
  logic [QUEUE_DEPTH-1:0] due_next;
  logic [QUEUE_DEPTH-1:0] chosen_next;
  logic [QUEUE_DEPTH-1:0] retired_next;
  logic [QUEUE_DEPTH-1:0][KEY_W-1:0] keys;
  logic [QUEUED_W-1:0] queued_q;

  logic [QUEUE_DEPTH-1:0] eligible;
  logic [QUEUE_DEPTH-1:0] below_chosen;
  logic [QUEUE_DEPTH-1:0] retired_flags;
  logic [QUEUE_DEPTH-1:0] below_retired;
  logic [QUEUE_DEPTH-1:0] below_retired_next;
  logic [QUEUE_DEPTH-1:0] below_other;
  logic [QUEUE_DEPTH-1:0] below_done;
  logic [QUEUE_DEPTH-1:0] below_other_done;
  logic select_found;
  logic [INDEX_W-1:0] select_index;
  logic [QUEUE_DEPTH-1:0] retired_onehot;

  logic [QUEUE_DEPTH-1:0] probe_below_q;
  logic [QUEUE_DEPTH-1:0] probe_equal_q;
  logic [QUEUE_DEPTH-1:0] previous_select;
  time_t previous_launch;
  logic previous_later;

  logic [QUEUE_DEPTH-1:0] candidate_q;
  logic candidate_fresh_q;
  logic [QUEUE_DEPTH-1:0] candidate_next;
  logic [QUEUE_DEPTH-1:0] below_victim_next;
  logic [QUEUE_DEPTH-1:0] launch_reached;
  logic [QUEUE_DEPTH-1:0] below_victim;
  logic [QUEUE_DEPTH-1:0] victim_onehot;
  logic shift_now;

  logic insert_due;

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

  logic choose_now;
  logic header_taken;
  logic status_match;
  logic status_done_now;
  logic status_abort_now;
  logic [4:0] word_index;
  logic [CELL_BITS-1:0] word_cell;
  logic [4:0] select_beats;
  logic abort_condition;

  // Derive keys and eligibility
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      launch_reached[i] = time_reached(now, frame_q[i].launch);
      keys[i] = id_key(frame_q[i].header.id, frame_q[i].header.ide);
    end
  end

  assign eligible = valid_q & due_q & ~retired_q & ~chosen_q;
  assign retired_flags = valid_q & retired_q;

  // Find the first eligible entry
  always_comb begin
    select_found = 1'b0;
    select_index = '0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (eligible[i]) begin
        select_found = 1'b1;
        select_index = INDEX_W'(i);
      end
    end
  end

  // Mark entries ahead of the chosen and the first retired entry
  always_comb begin
    logic [QUEUE_DEPTH-1:0] chosen_flags;
    chosen_flags = valid_q & chosen_q;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      below_chosen[i] = !(|(chosen_flags & ((QUEUE_DEPTH)'(2) << i) - 1'b1));
      retired_onehot[i] = retired_flags[i] && (i == 0 || below_retired[(i + QUEUE_DEPTH - 1) % QUEUE_DEPTH]);
    end
  end

  // Track the entries ahead of the first retired one a clock ahead
  // The flags follow the entries written this clock but are formed from prefixes of registers. A "done"
  // status retires the chosen entry, a removal takes out the first retired entry and leaves the
  // prefix of the others, and an insert or a give-back shifts the prefix with the entries.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      below_other[i] = !(|(retired_flags & ~retired_onehot & ((QUEUE_DEPTH)'(2) << i) - 1'b1));
      below_done[i] = below_retired[i] && (below_chosen[i] || !status_done_now);
      below_other_done[i] = below_other[i] && (below_chosen[i] || !status_done_now);
    end
    below_retired_next = below_done;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (insert_valid) begin
        below_retired_next[i] = probe_below_q[i] ? below_done[i]
                                                 : (i == 0 || below_done[(i + QUEUE_DEPTH - 1) % QUEUE_DEPTH]);
      end else if (victim_take) begin
        below_retired_next[i] = below_victim[i] ? below_done[i] : below_done[(i == QUEUE_DEPTH - 1) ? i : i + 1];
      end else if (remove_go) begin
        below_retired_next[i] = below_retired[i] ? below_done[i]
                                                 : below_other_done[(i == QUEUE_DEPTH - 1) ? i : i + 1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      below_retired <= '1;
    end else begin
      below_retired <= below_retired_next;
    end
  end

  // Compare the probe key with every entry
  always_ff @(posedge clk) begin
    if (probe_valid) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        probe_below_q[i] <= valid_q[i] && (keys[i] <= probe_key);
        probe_equal_q[i] <= keys[i] == probe_key;
      end
    end
  end

  // Read the launch of the last entry with the probe key
  // The key compare is registered above, so only a one-hot select and one
  // subtraction remain in this clock.
  always_comb begin
    previous_launch = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      previous_select[i] = probe_below_q[i] && (i == QUEUE_DEPTH - 1 || !probe_below_q[(i + 1) % QUEUE_DEPTH]) && probe_equal_q[i];
      previous_launch = previous_launch | ({TIME_W{previous_select[i]}} & frame_q[i].launch);
    end
    previous_later = (|previous_select) && !time_reached(probe_launch, previous_launch);
    probe_merged_launch = previous_later ? previous_launch : probe_launch;
  end

  // Pick the give-back victim one clock ahead
  // Without a shift, which clears candidate_fresh_q, an idle entry that is not due can change
  // only by reaching its launch, and a launch reached now makes the entry due in the next clock.
  // Excluding it here keeps the candidates exact, so the whole choice is registered.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      candidate_next[i] = valid_q[i] && !chosen_q[i] && !retired_q[i] && !due_q[i]
                          && !launch_reached[i]
                          && !time_reached(earliest_launch, frame_q[i].launch)
                          && (i == QUEUE_DEPTH - 1 || !valid_q[(i + 1) % QUEUE_DEPTH] || keys[(i + 1) % QUEUE_DEPTH] != keys[i]);
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      below_victim_next[i] = |(candidate_next >> (i + 1));
    end
  end

  always_ff @(posedge clk) begin
    candidate_q <= candidate_next;
    below_victim <= below_victim_next;
    victim_onehot <= candidate_next & ~below_victim_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_fresh_q <= 1'b0;
    end else begin
      candidate_fresh_q <= !shift_now;
    end
  end

  // Take the highest-key candidate
  always_comb begin
    victim_frame = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      victim_frame = victim_frame | ({$bits(frame_t){victim_onehot[i]}} & frame_q[i]);
    end
  end

  assign victim_found = candidate_fresh_q && (|candidate_q);
  assign remove_pending = !below_retired[QUEUE_DEPTH-1] && !release_valid_q;
  assign queued = queued_q;

  // Handover decisions
  assign choose_now = (state_q == HAND_IDLE) && operational && enable && select_found;
  assign header_taken = tx_valid && tx_ready && tx_first;
  assign status_match = (state_q == HAND_WAIT) && (tx_status_tag == sitting_tag_q);
  assign status_done_now = operational && tx_status_valid && status_match && tx_status_done;
  assign status_abort_now = operational && tx_status_valid && status_match && !tx_status_done;
  assign select_beats = payload_beats(frame_q[select_index].header.dlc, frame_q[select_index].header.fdf);

  // Update flags in place
  // Keep due once set, because the wrap-safe compare turns false again 2^31 ns after the launch.
  assign insert_due = time_reached(now, insert_frame.launch);
  assign due_updated = valid_q & (due_q | launch_reached);
  assign retired_updated = retired_q | (chosen_q & {QUEUE_DEPTH{status_done_now}});
  always_comb begin
    chosen_updated = chosen_q & ~{QUEUE_DEPTH{status_done_now || status_abort_now}};
    if (choose_now) begin
      chosen_updated[select_index] = 1'b1;
    end
  end

  // Place an insert and close a removal
  assign shift_now = insert_valid || remove_go || victim_take;
  assign insert_here = ~probe_below_q & {probe_below_q[QUEUE_DEPTH-2:0], 1'b1};
  assign move_up = ~probe_below_q & ~{probe_below_q[QUEUE_DEPTH-2:0], 1'b1};
  assign keep = victim_take ? below_victim : below_retired;

  always_comb begin
    valid_next = valid_q;
    due_next = due_updated;
    chosen_next = chosen_updated;
    retired_next = retired_updated;
    if (insert_valid) begin
      valid_next = probe_below_q & valid_q | insert_here | move_up & {valid_q[QUEUE_DEPTH-2:0], 1'b0};
      due_next = probe_below_q & due_updated | insert_here & {QUEUE_DEPTH{insert_due}}
                 | move_up & {due_updated[QUEUE_DEPTH-2:0], 1'b0};
      chosen_next = probe_below_q & chosen_updated | move_up & {chosen_updated[QUEUE_DEPTH-2:0], 1'b0};
      retired_next = probe_below_q & retired_updated | move_up & {retired_updated[QUEUE_DEPTH-2:0], 1'b0};
    end else if (remove_go || victim_take) begin
      valid_next = keep & valid_q | ~keep & {1'b0, valid_q[QUEUE_DEPTH-1:1]};
      due_next = keep & due_updated | ~keep & {due_updated[QUEUE_DEPTH-1], due_updated[QUEUE_DEPTH-1:1]};
      chosen_next = keep & chosen_updated | ~keep & {chosen_updated[QUEUE_DEPTH-1], chosen_updated[QUEUE_DEPTH-1:1]};
      retired_next = keep & retired_updated | ~keep & {retired_updated[QUEUE_DEPTH-1], retired_updated[QUEUE_DEPTH-1:1]};
    end
  end

  // Flags and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      due_q <= '0;
      chosen_q <= '0;
      retired_q <= '0;
      queued_q <= '0;
    end else begin
      valid_q <= valid_next;
      due_q <= due_next;
      chosen_q <= chosen_next;
      retired_q <= retired_next;
      queued_q <= queued_q + QUEUED_W'(insert_valid) - QUEUED_W'(remove_go || victim_take);
    end
  end

  // Move only the frames that change
  // The frames have no reset, and none is written while the reset is asserted.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (insert_valid) begin
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (insert_here[i]) begin
            frame_q[i] <= insert_frame;
          end else if (move_up[i]) begin
            frame_q[i] <= frame_q[(i + QUEUE_DEPTH - 1) % QUEUE_DEPTH];
          end
        end
      end else if (remove_go || victim_take) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
          if (!keep[i]) begin
            frame_q[i] <= frame_q[i + 1];
          end
        end
      end
    end
  end

  // Show the entries to the bound checker
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      store_q[i] = {valid_q[i], due_q[i], chosen_q[i], retired_q[i], frame_q[i]};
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
  end

  always_ff @(posedge clk) begin
    if (remove_go) begin
      release_count_q <= '0;
      release_cells_q <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (retired_onehot[i]) begin
          release_count_q <= frame_q[i].cell_count;
          release_cells_q <= frame_q[i].cells;
        end
      end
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
      chosen_header_q <= frame_q[select_index].header;
      chosen_cells_q <= frame_q[select_index].cells;
      chosen_key_q <= keys[select_index];
      beats_q <= select_beats;
    end
    if (read_data_valid) begin
      payload_q[read_data_slot] <= read_data;
    end
  end

  // Fetch the payload cells once a frame is chosen
  assign read_request_valid = (state_q != HAND_IDLE) && (reads_issued_q < reads_needed_q);
  assign read_request_handle = (reads_issued_q == 2'd2) ? chosen_cells_q[2] :
                               (reads_issued_q == 2'd1) ? chosen_cells_q[1] : chosen_cells_q[0];
  assign read_request_slot = reads_issued_q;

  // Drive the controller
  assign word_index = beat_q + 5'd3;
  assign word_cell = (word_index[4:3] == 2'd2) ? payload_q[2] : (word_index[4:3] == 2'd1) ? payload_q[1] : payload_q[0];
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
        // Gate with the choice, because the fields of an empty entry have no reset
        tx_last = choose_now && select_beats == 5'd0;
        tx_header = frame_q[select_index].header;
      end
      HAND_OFFER: begin
        tx_valid = 1'b1;
        tx_first = 1'b1;
        tx_last = beats_q == 5'd0;
      end
      HAND_PAYLOAD: begin
        tx_valid = (word_index[4:3] == 2'd2) ? arrived_q[2] : (word_index[4:3] == 2'd1) ? arrived_q[1] : arrived_q[0];
        tx_last = (beat_q + 5'd1) == beats_q;
        tx_data = word_cell[32*word_index[2:0] +: 32];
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
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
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
