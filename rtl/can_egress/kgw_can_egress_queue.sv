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
  input  time_t                    now_near,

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

  input  logic                     root_valid,
  input  time_t                    root_launch,
  output logic                     victim_found,
  output logic                     victim_settled,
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
  logic [QUEUE_DEPTH-1:0] chosen_flags;
  logic select_found;
  logic [INDEX_W-1:0] select_index;
  logic [QUEUE_DEPTH-1:0] retired_onehot;

  logic [QUEUE_DEPTH-1:0] probe_below_q;
  logic [QUEUE_DEPTH-1:0] probe_equal_q;
  logic [QUEUE_DEPTH-1:0] previous_select;
  time_t previous_launch;
  logic previous_later;

  logic [QUEUE_DEPTH-1:0] near_q;
  logic [QUEUE_DEPTH-1:0] near_updated;
  logic [QUEUE_DEPTH-1:0] near_next;
  logic [QUEUE_DEPTH-1:0] launch_reached;
  logic [QUEUE_DEPTH-1:0] near_reached;
  logic [QUEUE_DEPTH-1:0] last_of_key;
  logic [QUEUE_DEPTH-1:0] qualify;
  logic [QUEUE_DEPTH-1:0] below_victim;
  logic [INDEX_W-1:0] victim_index;
  logic victim_ready;
  logic shift_now;
  logic insert_near;

  logic insert_due;

  logic [QUEUE_DEPTH-1:0] waiting;
  logic [QUEUE_DEPTH-1:0] reached_waiting;
  logic [QUEUE_DEPTH-1:0] eligible_moved;
  logic [QUEUE_DEPTH-1:0] reached_moved;
  logic [QUEUE_DEPTH-1:0] chosen_moved;
  logic [QUEUE_DEPTH-1:0] eligible_before;
  logic [QUEUE_DEPTH-1:0] reached_before;
  logic [QUEUE_DEPTH-1:0] chosen_before;
  logic [QUEUE_DEPTH-1:0] first_candidate;
  logic [QUEUE_DEPTH-1:0] first_candidate_abort;
  logic idle_next;
  logic offer_found_q;
  logic [QUEUE_DEPTH-1:0] offer_onehot_q;
  can_header_t offer_header;
  logic [4:0] offer_beats;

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
  logic abort_condition;

  // Test the count against a launch in a tree of bit compares
  // The count comes late and the offer is chosen behind this test, so the borrow into the top bit
  // is formed in a tree rather than along the width.
  localparam int unsigned TREE_W = 1 << $clog2(TIME_W);

  function automatic logic launch_passed(input time_t count, input time_t launch);
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] equal;
    less = '0;
    equal = '1;
    for (int b = 0; b < TIME_W - 1; b++) begin
      less[b] = !count[b] && launch[b];
      equal[b] = count[b] == launch[b];
    end
    for (int width = TREE_W / 2; width >= 1; width = width / 2) begin
      for (int p = 0; p < width; p++) begin
        less[p] = less[2*p+1] || (equal[2*p+1] && less[2*p]);
        equal[p] = equal[2*p+1] && equal[2*p];
      end
    end
    return !(count[TIME_W-1] ^ launch[TIME_W-1] ^ less[0]);
  endfunction

  // Derive keys and eligibility
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      launch_reached[i] = launch_passed(now, frame_q[i].launch);
      near_reached[i] = time_reached(now_near, frame_q[i].launch);
      keys[i] = id_key(frame_q[i].header.id, frame_q[i].header.ide);
    end
  end

  assign eligible = valid_q & due_q & ~retired_q & ~chosen_q;
  assign retired_flags = valid_q & retired_q;
  assign chosen_flags = valid_q & chosen_q;

  // Find the entries that are eligible in the next clock
  // The offer is registered, so it is chosen a clock ahead from the flags that this clock writes,
  // moved with the entries as an insert, a removal or a give-back moves them. The count reaches
  // the unit late, so the entries that its compare makes due are kept apart from those already due
  // until the last gate.
  assign waiting = valid_q & ~retired_q & ~chosen_q;
  assign reached_waiting = waiting & ~due_q & launch_reached;

  always_comb begin
    eligible_moved = eligible;
    reached_moved = reached_waiting;
    chosen_moved = chosen_flags;
    if (insert_valid) begin
      eligible_moved = probe_below_q & eligible | move_up & {eligible[QUEUE_DEPTH-2:0], 1'b0};
      reached_moved = probe_below_q & reached_waiting | insert_here & {QUEUE_DEPTH{insert_due}}
                      | move_up & {reached_waiting[QUEUE_DEPTH-2:0], 1'b0};
      chosen_moved = probe_below_q & chosen_flags | move_up & {chosen_flags[QUEUE_DEPTH-2:0], 1'b0};
    end else if (remove_go || victim_take) begin
      eligible_moved = keep & eligible | ~keep & {1'b0, eligible[QUEUE_DEPTH-1:1]};
      reached_moved = keep & reached_waiting | ~keep & {1'b0, reached_waiting[QUEUE_DEPTH-1:1]};
      chosen_moved = keep & chosen_flags | ~keep & {1'b0, chosen_flags[QUEUE_DEPTH-1:1]};
    end
  end

  // Find the first of them, and the first if the frame with the controller is aborted
  // Both are found ahead of the status, which then only picks one.
  always_comb begin
    logic [QUEUE_DEPTH-1:0] eligible_span;
    logic [QUEUE_DEPTH-1:0] reached_span;
    logic [QUEUE_DEPTH-1:0] chosen_span;
    eligible_span = eligible_moved;
    reached_span = reached_moved;
    chosen_span = chosen_moved;
    for (int span = 1; span < QUEUE_DEPTH; span = span * 2) begin
      eligible_span = eligible_span | (eligible_span << span);
      reached_span = reached_span | (reached_span << span);
      chosen_span = chosen_span | (chosen_span << span);
    end
    eligible_before = eligible_span << 1;
    reached_before = reached_span << 1;
    chosen_before = chosen_span << 1;
    select_found = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      first_candidate[i] = (eligible_moved[i] || reached_moved[i]) && !eligible_before[i] && !reached_before[i];
      first_candidate_abort[i] = (eligible_moved[i] || reached_moved[i] || chosen_moved[i]) && !eligible_before[i]
                                 && !reached_before[i] && !chosen_before[i];
      if (eligible_moved[i] || reached_moved[i]) begin
        select_found = 1'b1;
      end
    end
  end

  // Register the entry offered in the next idle clock
  assign idle_next = ((state_q == HAND_IDLE) && !choose_now) || status_done_now || status_abort_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_found_q <= 1'b0;
    end else begin
      offer_found_q <= idle_next && (select_found || status_abort_now);
    end
  end

  always_ff @(posedge clk) begin
    offer_onehot_q <= status_abort_now ? first_candidate_abort : first_candidate;
  end

  // Read the offered entry's header and length
  // The entry is registered as one-hot beside the frames, so only this select lies between the
  // registers and the transmit ports.
  always_comb begin
    select_index = '0;
    offer_header = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (offer_onehot_q[i]) begin
        select_index = select_index | INDEX_W'(i);
      end
      offer_header = offer_header | ({$bits(can_header_t){offer_onehot_q[i]}} & frame_q[i].header);
    end
    offer_beats = payload_beats(offer_header.dlc, offer_header.fdf);
  end

  // Mark entries ahead of the chosen and the first retired entry
  always_comb begin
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

  // Find the entries that may be given back
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      last_of_key[i] = i == QUEUE_DEPTH - 1 || !valid_q[(i + 1) % QUEUE_DEPTH] || keys[(i + 1) % QUEUE_DEPTH] != keys[i];
    end
    qualify = valid_q & ~due_q & ~near_q & ~chosen_q & ~retired_q & last_of_key;
  end

  // Choose the latest launch in three registered rounds of four, then compare it with the root
  // Qualifying entries are not near their launch, so their launches lie within half the time range and
  // compare exactly. A shift restarts the rounds, because they name entries by position.
  typedef struct packed {
    logic              valid;
    time_t             launch;
    logic [INDEX_W-1:0] index;
  } pick_t;

  localparam int unsigned ROUND1 = (QUEUE_DEPTH + 3) / 4;
  localparam int unsigned ROUND2 = (ROUND1 + 3) / 4;

  function automatic pick_t latest_of_four(input pick_t [3:0] pick);
    logic [3:0] wins;
    pick_t result;
    for (int m = 0; m < 4; m++) begin
      wins[m] = pick[m].valid;
      for (int o = 0; o < 4; o++) begin
        if (o < m && pick[o].valid && !time_reached(pick[m].launch, pick[o].launch)) begin
          wins[m] = 1'b0;
        end
        if (o > m && pick[o].valid && time_reached(pick[o].launch, pick[m].launch)) begin
          wins[m] = 1'b0;
        end
      end
    end
    result = '0;
    for (int m = 0; m < 4; m++) begin
      if (wins[m]) begin
        result = pick[m];
      end
    end
    return result;
  endfunction

  pick_t [4*ROUND1-1:0] pick_entry;
  pick_t [ROUND1-1:0] round1_q;
  pick_t [ROUND2-1:0] round2_q;
  pick_t [4*ROUND2-1:0] round1_padded;
  pick_t [3:0] round2_padded;
  pick_t round3_q;
  logic round1_clean_q;
  logic round2_clean_q;
  logic round3_clean_q;
  logic victim_clean_q;
  logic victim_later_q;
  logic root_seen_q;
  logic [INDEX_W-1:0] victim_index_q;

  always_comb begin
    pick_entry = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      pick_entry[i] = '{valid: qualify[i], launch: frame_q[i].launch, index: INDEX_W'(i)};
    end
  end

  assign round1_padded = (4 * ROUND2 * $bits(pick_t))'(round1_q);
  assign round2_padded = (4 * $bits(pick_t))'(round2_q);

  always_ff @(posedge clk) begin
    for (int g = 0; g < ROUND1; g++) begin
      round1_q[g] <= latest_of_four(pick_entry[4*g +: 4]);
    end
    for (int g = 0; g < ROUND2; g++) begin
      round2_q[g] <= latest_of_four(round1_padded[4*g +: 4]);
    end
    round3_q <= latest_of_four(round2_padded);
    victim_later_q <= round3_q.valid && root_valid && !time_reached(root_launch, round3_q.launch);
    victim_index_q <= round3_q.index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round1_clean_q <= 1'b0;
      round2_clean_q <= 1'b0;
      round3_clean_q <= 1'b0;
      victim_clean_q <= 1'b0;
      root_seen_q <= 1'b0;
    end else begin
      root_seen_q <= root_valid;
      round1_clean_q <= !shift_now;
      round2_clean_q <= round1_clean_q && !shift_now;
      round3_clean_q <= round2_clean_q && !shift_now;
      victim_clean_q <= round3_clean_q && !shift_now;
    end
  end

  // Check the choice again in the clock it is taken
  // Nothing has shifted since it was made, so the entry is still the last of its key, and an entry
  // that is not near its launch can be neither due nor offered.
  assign victim_index = victim_index_q;
  assign victim_ready = valid_q[victim_index] && !due_q[victim_index] && !near_q[victim_index]
                        && !chosen_q[victim_index] && !retired_q[victim_index];
  assign victim_settled = victim_clean_q && root_seen_q && root_valid;
  assign victim_found = victim_settled && victim_later_q && victim_ready;
  assign victim_frame = frame_q[victim_index];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      below_victim[i] = INDEX_W'(i) < victim_index;
    end
  end

  assign remove_pending = !below_retired[QUEUE_DEPTH-1] && !release_valid_q;
  assign queued = queued_q;

  // Handover decisions
  assign choose_now = (state_q == HAND_IDLE) && operational && enable && offer_found_q;
  assign header_taken = tx_valid && tx_ready && tx_first;
  assign status_match = (state_q == HAND_WAIT) && (tx_status_tag == sitting_tag_q);
  assign status_done_now = operational && tx_status_valid && status_match && tx_status_done;
  assign status_abort_now = operational && tx_status_valid && status_match && !tx_status_done;

  // Update flags in place
  // Keep due once set, because the wrap-safe compare turns false again 2^31 ns after the launch.
  assign insert_due = launch_passed(now, insert_frame.launch);
  assign insert_near = time_reached(now_near, insert_frame.launch);
  assign due_updated = valid_q & (due_q | launch_reached);
  assign near_updated = valid_q & (near_q | near_reached);
  assign retired_updated = retired_q | (chosen_q & {QUEUE_DEPTH{status_done_now}});
  always_comb begin
    chosen_updated = chosen_q & ~{QUEUE_DEPTH{status_done_now || status_abort_now}};
    if (choose_now) begin
      chosen_updated = chosen_updated | offer_onehot_q;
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
    near_next = near_updated;
    chosen_next = chosen_updated;
    retired_next = retired_updated;
    if (insert_valid) begin
      valid_next = probe_below_q & valid_q | insert_here | move_up & {valid_q[QUEUE_DEPTH-2:0], 1'b0};
      due_next = probe_below_q & due_updated | insert_here & {QUEUE_DEPTH{insert_due}}
                 | move_up & {due_updated[QUEUE_DEPTH-2:0], 1'b0};
      near_next = probe_below_q & near_updated | insert_here & {QUEUE_DEPTH{insert_near}}
                  | move_up & {near_updated[QUEUE_DEPTH-2:0], 1'b0};
      chosen_next = probe_below_q & chosen_updated | move_up & {chosen_updated[QUEUE_DEPTH-2:0], 1'b0};
      retired_next = probe_below_q & retired_updated | move_up & {retired_updated[QUEUE_DEPTH-2:0], 1'b0};
    end else if (remove_go || victim_take) begin
      valid_next = keep & valid_q | ~keep & {1'b0, valid_q[QUEUE_DEPTH-1:1]};
      due_next = keep & due_updated | ~keep & {due_updated[QUEUE_DEPTH-1], due_updated[QUEUE_DEPTH-1:1]};
      near_next = keep & near_updated | ~keep & {near_updated[QUEUE_DEPTH-1], near_updated[QUEUE_DEPTH-1:1]};
      chosen_next = keep & chosen_updated | ~keep & {chosen_updated[QUEUE_DEPTH-1], chosen_updated[QUEUE_DEPTH-1:1]};
      retired_next = keep & retired_updated | ~keep & {retired_updated[QUEUE_DEPTH-1], retired_updated[QUEUE_DEPTH-1:1]};
    end
  end

  // Flags and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      due_q <= '0;
      near_q <= '0;
      chosen_q <= '0;
      retired_q <= '0;
      queued_q <= '0;
    end else begin
      valid_q <= valid_next;
      due_q <= due_next;
      near_q <= near_next;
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
            reads_needed_q <= (offer_beats == 5'd0) ? 2'd0 : 2'(((7'(offer_beats) + 7'd2) >> 3) + 7'd1);
            arrived_q <= '0;
            if (tx_ready) begin
              state_q <= (offer_beats == 5'd0) ? HAND_WAIT : HAND_PAYLOAD;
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
      chosen_header_q <= offer_header;
      chosen_cells_q <= frame_q[select_index].cells;
      chosen_key_q <= keys[select_index];
      beats_q <= offer_beats;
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
        tx_last = choose_now && offer_beats == 5'd0;
        tx_header = offer_header;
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
