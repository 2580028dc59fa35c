// CAN egress checker

module kgw_can_egress_chk
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          operational,
  input logic                                          init_done,
  input logic [NUM_VCS-1:0]                            fabric_valid,
  input logic [NUM_VCS-1:0]                            fabric_ready,
  input flit_t [NUM_VCS-1:0]                           fabric_flit,
  input logic [NUM_CAN-1:0]                            can_tx_valid,
  input logic [NUM_CAN-1:0]                            can_tx_ready,
  input logic [NUM_CAN-1:0]                            can_tx_first,
  input logic [NUM_CAN-1:0]                            can_tx_last,
  input logic [NUM_CAN-1:0][31:0]                      can_tx_data,
  input logic [NUM_CAN-1:0][CAN_ID_W-1:0]              can_tx_id,
  input logic [NUM_CAN-1:0]                            can_tx_ide,
  input logic [NUM_CAN-1:0][TX_TAG_W-1:0]              can_tx_tag,
  input logic [NUM_CAN-1:0][1:0]                       handover_state,
  input logic [NUM_CAN-1:0][TX_TAG_W-1:0]              next_tag,
  input logic [NUM_CAN-1:0][QUEUED_W-1:0]              queued,
  input entry_t [NUM_CAN-1:0][QUEUE_DEPTH-1:0]         queue_entries,
  input logic [NUM_CAN-1:0][QUEUE_DEPTH-1:0]           near_flags,
  input time_t [NUM_CAN-1:0]                           root_launch,
  input logic [NUM_CAN-1:0][QUEUE_DEPTH-1:0]           retired_prefix,
  input logic [NUM_CAN-1:0]                            channel_enable,
  input logic [NUM_CAN-1:0]                            choose,
  input logic [NUM_CAN-1:0][$clog2(QUEUE_DEPTH)-1:0]   choose_index,
  input logic [NUM_CAN-1:0]                            giveback,
  input logic [NUM_CAN-1:0][$clog2(QUEUE_DEPTH)-1:0]   giveback_index,
  input logic                                          stat_valid,
  input logic                                          stat_ready,
  input stat_event_t                                   stat_event,
  input logic                                          free_valid,
  input logic                                          free_ready,
  input cell_t                                         free_handle,
  input logic                                          read_valid,
  input logic                                          read_ready,
  input cell_t                                         read_handle,
  input logic                                          link_read_valid,
  input logic                                          link_write_valid,
  input logic                                          csr_req_valid,
  input logic                                          csr_req_ready,
  input logic                                          csr_resp_valid
);

  // Sweep ends within the block budget
  // Time only the oldest open rise of rst_n with a counter, because the simulator keeps a window of
  // 2,112 clocks for the sequence form and copies it every clock. A later rise is answered by the same
  // init_done. The count is not cleared by reset, as the sequence form has no disable, so it starts
  // from an initial value, which needs a plain always block rather than always_ff.
  localparam int SWEEP_W = $clog2(INIT_SWEEP_CYCLES + 1);

  logic rst_n_q;
  logic sweep_open;
  logic [SWEEP_W-1:0] sweep_clocks;

  initial sweep_open = 1'b0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (init_done || (sweep_open && sweep_clocks == SWEEP_W'(INIT_SWEEP_CYCLES))) begin
      sweep_open <= 1'b0;
    end else if (!sweep_open && rst_n && !rst_n_q) begin
      sweep_open <= 1'b1;
      sweep_clocks <= SWEEP_W'(1);
    end else if (sweep_open) begin
      sweep_clocks <= sweep_clocks + 1'b1;
    end
  end

  a_sweep_bound: assert property (@(posedge clk)
    sweep_open && sweep_clocks == SWEEP_W'(INIT_SWEEP_CYCLES) |-> init_done);

  // Nothing moves before the block is operational
  a_fabric_idle: assert property (@(posedge clk) disable iff (!rst_n) |fabric_ready |-> operational);
  a_tx_idle: assert property (@(posedge clk) disable iff (!rst_n) |can_tx_valid |-> operational);
  a_csr_idle: assert property (@(posedge clk) disable iff (!rst_n) csr_req_ready |-> operational);

  // Register answers follow an accepted request
  a_csr_answer: assert property (@(posedge clk) disable iff (!rst_n) csr_req_valid && csr_req_ready |=> csr_resp_valid);
  a_csr_one_at_a_time: assert property (@(posedge clk) disable iff (!rst_n) csr_resp_valid |-> !csr_req_ready);

  // Held statistics events and buffer requests stay stable
  a_stat_stable: assert property (@(posedge clk) disable iff (!rst_n) stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));
  a_free_stable: assert property (@(posedge clk) disable iff (!rst_n) free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_read_stable: assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid && $stable(read_handle));

  // The backlog keeps its chains in the unit and never uses the link RAM
  a_no_link: assert property (@(posedge clk) disable iff (!rst_n) !link_read_valid && !link_write_valid);

  // Track the cells the unit holds
  logic [NUM_CELLS-1:0] held_q;
  logic [NUM_VCS-1:0] flit_taken;
  logic free_taken;

  assign free_taken = free_valid && free_ready;
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_flit
    assign flit_taken[vc] = fabric_valid[vc] && fabric_ready[vc];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (flit_taken[vc]) begin
          held_q[fabric_flit[vc].handle] <= 1'b1;
        end
      end
      if (free_taken) begin
        held_q[free_handle] <= 1'b0;
      end
    end
  end

  // Each cell is held once and freed once, and only held cells are touched
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_owner
    a_cell_taken_once: assert property (@(posedge clk) disable iff (!rst_n) flit_taken[vc] |-> !held_q[fabric_flit[vc].handle])
    else $error("cell %0d arrived while already held", fabric_flit[vc].handle);
  end
  a_two_vcs_one_cell: assert property (@(posedge clk) disable iff (!rst_n)
    &flit_taken |-> fabric_flit[0].handle != fabric_flit[1].handle);
  a_free_held: assert property (@(posedge clk) disable iff (!rst_n) free_taken |-> held_q[free_handle])
  else $error("free of cell %0d that the unit does not hold", free_handle);
  a_read_held: assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_ready |-> held_q[read_handle])
  else $error("read of cell %0d that the unit does not hold", read_handle);

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_channel
    logic [QUEUE_DEPTH-1:0] order_ok;
    logic victim_idle;
    logic [QUEUE_DEPTH-1:0] live_prefix;

    // Offered beats are held until taken
    a_tx_stable: assert property (@(posedge clk) disable iff (!rst_n)
      can_tx_valid[c] && !can_tx_ready[c] |=> can_tx_valid[c] && $stable(can_tx_first[c]) && $stable(can_tx_last[c]) &&
      $stable(can_tx_data[c]) && $stable(can_tx_id[c]) && $stable(can_tx_tag[c]));

    // One frame per tag, and no header while a frame sits in the controller
    a_header_alone: assert property (@(posedge clk) disable iff (!rst_n)
      can_tx_valid[c] && can_tx_first[c] |-> handover_state[c] == 2'd0 || handover_state[c] == 2'd1);
    a_tag_advances: assert property (@(posedge clk) disable iff (!rst_n)
      can_tx_valid[c] && can_tx_ready[c] && can_tx_first[c] |-> can_tx_tag[c] == next_tag[c] ##1 next_tag[c] == $past(next_tag[c]) + 1'b1);

    // The queue never overflows
    a_queue_bound: assert property (@(posedge clk) disable iff (!rst_n) queued[c] <= QUEUED_W'(QUEUE_DEPTH));

    // Keys ascend, and entries of one key keep their launch order
    always_comb begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        logic [KEY_W-1:0] key_low;
        logic [KEY_W-1:0] key_high;
        key_low = id_key(queue_entries[c][i].frame.header.id, queue_entries[c][i].frame.header.ide);
        key_high = id_key(queue_entries[c][i + 1].frame.header.id, queue_entries[c][i + 1].frame.header.ide);
        order_ok[i] = !queue_entries[c][i + 1].valid
                      || (queue_entries[c][i].valid && key_low < key_high)
                      || (queue_entries[c][i].valid && key_low == key_high
                          && time_reached(queue_entries[c][i + 1].frame.launch, queue_entries[c][i].frame.launch));
      end
      order_ok[QUEUE_DEPTH-1] = 1'b1;
    end
    a_queue_order: assert property (@(posedge clk) disable iff (!rst_n) &order_ok)
    else $error("channel %0d queue out of order: %b", c, order_ok);

    // Frames of one key are offered in queue order, and only the last of a key is given back
    logic [QUEUE_DEPTH-1:0][KEY_W-1:0] keys;
    logic [QUEUE_DEPTH-1:0] eligible;
    logic chosen_has_earlier;
    logic giveback_has_later;
    logic giveback_not_latest;
    logic [QUEUE_DEPTH-1:0] qualifies;
    time_t given_launch;
    logic [KEY_W-1:0] lowest_key;
    logic [KEY_W-1:0] offered_key;

    always_comb begin
      lowest_key = '1;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        keys[i] = id_key(queue_entries[c][i].frame.header.id, queue_entries[c][i].frame.header.ide);
        eligible[i] = queue_entries[c][i].valid && queue_entries[c][i].due && !queue_entries[c][i].retired
                      && !queue_entries[c][i].chosen;
        if (eligible[i] && keys[i] < lowest_key) begin
          lowest_key = keys[i];
        end
      end

      // Compare keys only in a clock that chooses or gives back, because a full compare of every pair
      // in every clock took a tenth of the top-level simulation time.
      chosen_has_earlier = 1'b0;
      if (choose[c]) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (queue_entries[c][j].valid && !queue_entries[c][j].retired && j < int'(choose_index[c])
              && keys[j] == keys[choose_index[c]]) begin
            chosen_has_earlier = 1'b1;
          end
        end
      end
      giveback_has_later = 1'b0;
      giveback_not_latest = 1'b0;
      qualifies = '0;
      given_launch = queue_entries[c][giveback_index[c]].frame.launch;
      if (giveback[c]) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (j > int'(giveback_index[c]) && queue_entries[c][j].valid && !queue_entries[c][j].retired
              && keys[j] == keys[giveback_index[c]]) begin
            giveback_has_later = 1'b1;
          end
          // Another qualifying entry launching later, or at the same time with a higher key
          qualifies[j] = queue_entries[c][j].valid && !queue_entries[c][j].due && !near_flags[c][j]
                      && !queue_entries[c][j].chosen && !queue_entries[c][j].retired
                      && (j == QUEUE_DEPTH - 1 || !queue_entries[c][(j + 1) % QUEUE_DEPTH].valid
                          || keys[(j + 1) % QUEUE_DEPTH] != keys[j]);
          if (qualifies[j] && j != int'(giveback_index[c]) && time_reached(queue_entries[c][j].frame.launch, given_launch)
              && (queue_entries[c][j].frame.launch != given_launch || j > int'(giveback_index[c]))) begin
            giveback_not_latest = 1'b1;
          end
        end
      end
      offered_key = id_key(can_tx_id[c], can_tx_ide[c]);
    end

    a_same_key_order: assert property (@(posedge clk) disable iff (!rst_n)
      choose[c] |-> !chosen_has_earlier)
    else $error("channel %0d offers entry %0d ahead of an earlier frame of its key", c, choose_index[c]);
    a_giveback_last: assert property (@(posedge clk) disable iff (!rst_n)
      giveback[c] |-> !giveback_has_later)
    else $error("channel %0d gives back an entry with a later frame of its key queued", c);
    a_giveback_latest: assert property (@(posedge clk) disable iff (!rst_n)
      giveback[c] |-> !giveback_not_latest)
    else $error("channel %0d gives back entry %0d while a qualifying entry launches later", c, giveback_index[c]);

    // Give back one idle entry that is not due, launching after the backlog's first frame
    entry_t victim;
    logic victim_near;

    always_comb begin
      victim = '0;
      victim_near = 1'b0;
      victim = queue_entries[c][giveback_index[c]];
      victim_near = near_flags[c][giveback_index[c]];
    end

    a_giveback_one: assert property (@(posedge clk) disable iff (!rst_n)
      giveback[c] |-> victim.valid && !victim.retired)
    else $error("channel %0d gives back entry %0d", c, giveback_index[c]);
    a_giveback_not_due: assert property (@(posedge clk) disable iff (!rst_n) giveback[c] |-> !victim.due)
    else $error("channel %0d gives back a due entry", c);
    a_giveback_idle: assert property (@(posedge clk) disable iff (!rst_n) giveback[c] |-> !victim.chosen)
    else $error("channel %0d gives back the entry in the controller", c);
    a_giveback_after_root: assert property (@(posedge clk) disable iff (!rst_n)
      giveback[c] |-> !time_reached(root_launch[c], victim.frame.launch))
    else $error("channel %0d gives back launch %0d, backlog's first frame %0d", c, victim.frame.launch,
                root_launch[c]);
    a_giveback_not_near: assert property (@(posedge clk) disable iff (!rst_n) giveback[c] |-> !victim_near)
    else $error("channel %0d gives back an entry within the margin of its launch", c);

    // A due entry is offered in the first clock the controller is idle, lowest key first
    a_offer_due: assert property (@(posedge clk) disable iff (!rst_n)
      operational && channel_enable[c] && handover_state[c] == 2'd0 && eligible != '0
          |-> can_tx_valid[c] && can_tx_first[c] && offered_key == lowest_key)
    else $error("channel %0d idle with a due entry of key %0h not offered", c, lowest_key);

    // The registered give-back choice names one entry that is still idle and not due
    // Read the entry from victim rather than from the queue, because the simulator otherwise samples
    // the whole queue of every channel at each clock edge for this assertion.
    assign victim_idle = victim.valid && !victim.chosen && !victim.due && !victim.retired;
    a_giveback_choice: assert property (@(posedge clk) disable iff (!rst_n)
      giveback[c] |-> victim_idle)
    else $error("channel %0d gives back an entry that is busy or due", c);

    // The registered retired prefix equals the one of the entries
    always_comb begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        live_prefix[i] = !(queue_entries[c][i].valid && queue_entries[c][i].retired);
        if (i > 0) begin
          live_prefix[i] = live_prefix[i] && live_prefix[i-1];
        end
      end
    end
    a_retired_prefix: assert property (@(posedge clk) disable iff (!rst_n) retired_prefix[c] == live_prefix)
    else $error("channel %0d retired prefix %b, entries give %b", c, retired_prefix[c], live_prefix);
  end

endmodule

bind kgw_can_egress kgw_can_egress_chk u_can_egress_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .init_done(init_done),
  .fabric_valid(fabric_in.valid),
  .fabric_ready(fabric_in.ready),
  .fabric_flit(fabric_in.flit),
  .can_tx_valid(can_tx_valid),
  .can_tx_ready(can_tx_ready),
  .can_tx_first(can_tx_first),
  .can_tx_last(can_tx_last),
  .can_tx_data(can_tx_data),
  .can_tx_id(can_tx_id),
  .can_tx_ide(can_tx_ide),
  .can_tx_tag(can_tx_tag),
  .handover_state(handover_state),
  .next_tag(next_tag),
  .queued(queued),
  .queue_entries({g_channel[5].u_channel.u_queue.store_q, g_channel[4].u_channel.u_queue.store_q,
                  g_channel[3].u_channel.u_queue.store_q, g_channel[2].u_channel.u_queue.store_q,
                  g_channel[1].u_channel.u_queue.store_q, g_channel[0].u_channel.u_queue.store_q}),
  .near_flags({g_channel[5].u_channel.u_queue.near_q, g_channel[4].u_channel.u_queue.near_q,
                g_channel[3].u_channel.u_queue.near_q, g_channel[2].u_channel.u_queue.near_q,
                g_channel[1].u_channel.u_queue.near_q, g_channel[0].u_channel.u_queue.near_q}),
  .root_launch({g_channel[5].u_channel.ready_frame.launch, g_channel[4].u_channel.ready_frame.launch,
                g_channel[3].u_channel.ready_frame.launch, g_channel[2].u_channel.ready_frame.launch,
                g_channel[1].u_channel.ready_frame.launch, g_channel[0].u_channel.ready_frame.launch}),
  .retired_prefix({g_channel[5].u_channel.u_queue.below_retired, g_channel[4].u_channel.u_queue.below_retired,
                   g_channel[3].u_channel.u_queue.below_retired, g_channel[2].u_channel.u_queue.below_retired,
                   g_channel[1].u_channel.u_queue.below_retired, g_channel[0].u_channel.u_queue.below_retired}),
  .channel_enable(channel_enable_q),
  .choose({g_channel[5].u_channel.u_queue.choose_now, g_channel[4].u_channel.u_queue.choose_now,
           g_channel[3].u_channel.u_queue.choose_now, g_channel[2].u_channel.u_queue.choose_now,
           g_channel[1].u_channel.u_queue.choose_now, g_channel[0].u_channel.u_queue.choose_now}),
  .choose_index({g_channel[5].u_channel.u_queue.select_index, g_channel[4].u_channel.u_queue.select_index,
                 g_channel[3].u_channel.u_queue.select_index, g_channel[2].u_channel.u_queue.select_index,
                 g_channel[1].u_channel.u_queue.select_index, g_channel[0].u_channel.u_queue.select_index}),
  .giveback({g_channel[5].u_channel.giveback_go, g_channel[4].u_channel.giveback_go,
             g_channel[3].u_channel.giveback_go, g_channel[2].u_channel.giveback_go,
             g_channel[1].u_channel.giveback_go, g_channel[0].u_channel.giveback_go}),
  .giveback_index({g_channel[5].u_channel.u_queue.victim_index, g_channel[4].u_channel.u_queue.victim_index,
                   g_channel[3].u_channel.u_queue.victim_index, g_channel[2].u_channel.u_queue.victim_index,
                   g_channel[1].u_channel.u_queue.victim_index, g_channel[0].u_channel.u_queue.victim_index}),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data),
  .free_valid(buffer.free_valid),
  .free_ready(buffer.free_ready),
  .free_handle(buffer.free_handle),
  .read_valid(buffer.read_valid),
  .read_ready(buffer.read_ready),
  .read_handle(buffer.read_handle),
  .link_read_valid(buffer.link_read_valid),
  .link_write_valid(buffer.link_write_valid),
  .csr_req_valid(csr.req_valid),
  .csr_req_ready(csr.req_ready),
  .csr_resp_valid(csr.resp_valid)
);

// CAN egress channel frame checker

// The channel checker is bound into every channel and kept beside the unit checker
/* verilator lint_off DECLFILENAME */
module kgw_can_egress_channel_chk
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic [BACKLOG_W-1:0]    limit,
  input logic                    arrive_go,
  input cell_t                   arrive_cell,
  input logic [CAN_ID_W-1:0]     arrive_id,
  input logic                    arrive_ide,
  input time_t                   arrive_launch,
  input logic [3:0]              stage_valid,
  input cell_t                   refused_cell,
  input logic                    apply_backlog,
  input logic                    apply_join,
  input logic                    arrive_op,
  input logic                    refill_go,
  input logic                    giveback_go,
  input logic                    exchange_open,
  input logic                    event_queue_full,
  input logic [QUEUED_W-1:0]     queued,
  input logic [BACKLOG_W-1:0]    backlog_count,
  input logic                    job_idle,
  input logic [SLOT_W:0]         slots_used,
  input logic [KEY_COUNT_W-1:0]  key_count,
  input logic                    pop_continues,
  input time_t                   pop_launch,
  input time_t                   next_launch,
  input logic                    release_valid,
  input logic                    release_ready,
  input cell_t                   release_cell,
  input logic                    drop_valid,
  input logic                    drop_ready,
  input cell_t                   drop_cell
);

  // Track each frame by its first cell
  logic [NUM_CELLS-1:0] held_q;
  logic [NUM_CELLS-1:0] dropped_q;
  logic [NUM_CELLS-1:0][KEY_W-1:0] key_q;
  time_t [NUM_CELLS-1:0] launch_q;
  logic [NUM_CELLS-1:0][31:0] number_q;
  logic [31:0] next_number_q;
  logic [15:0] held_count_q;
  logic release_taken;
  logic drop_taken;

  assign release_taken = release_valid && release_ready;
  assign drop_taken = drop_valid && drop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      dropped_q <= '0;
      next_number_q <= '0;
      held_count_q <= '0;
    end else begin
      if (arrive_go) begin
        held_q[arrive_cell] <= 1'b1;
        dropped_q[arrive_cell] <= 1'b0;
        key_q[arrive_cell] <= id_key(arrive_id, arrive_ide);
        launch_q[arrive_cell] <= arrive_launch;
        number_q[arrive_cell] <= next_number_q;
        next_number_q <= next_number_q + 1'b1;
      end
      if (event_queue_full) begin
        dropped_q[refused_cell] <= 1'b1;
      end
      if (release_taken) begin
        held_q[release_cell] <= 1'b0;
      end
      if (drop_taken) begin
        held_q[drop_cell] <= 1'b0;
      end
      held_count_q <= held_count_q + 16'(arrive_go) - 16'(release_taken) - 16'(drop_taken);
    end
  end

  // Look for an earlier frame of the key, with no later launch, still held when a frame leaves
  // Search only in a clock that releases a frame, because a search of every cell in every clock
  // would slow the simulation.
  logic order_broken_q;
  logic [CELL_W-1:0] order_cell_q;

  always_ff @(posedge clk) begin
    order_broken_q <= 1'b0;
    if (rst_n && release_taken) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (held_q[c] && !dropped_q[c] && number_q[c] < number_q[release_cell]
            && key_q[c] == key_q[release_cell] && time_reached(launch_q[release_cell], launch_q[c])) begin
          order_broken_q <= 1'b1;
          order_cell_q <= CELL_W'(c);
        end
      end
    end
  end

  // Count the frames inside the channel
  logic [15:0] inside_count;

  always_comb begin
    inside_count = 16'(queued) + 16'(backlog_count) + 16'(exchange_open) + 16'(release_valid) + 16'(drop_valid);
    for (int s = 0; s < 4; s++) begin
      inside_count = inside_count + 16'(stage_valid[s]);
    end
  end

  // Every frame taken leaves once, by a release after its done status or by a counted drop
  a_frame_fresh: assert property (@(posedge clk) disable iff (!rst_n) arrive_go |-> !held_q[arrive_cell])
  else $error("frame of cell %0d taken while already held", arrive_cell);
  a_release_once: assert property (@(posedge clk) disable iff (!rst_n)
    release_taken |-> held_q[release_cell] && !dropped_q[release_cell])
  else $error("release of cell %0d, which holds no frame waiting in the channel", release_cell);
  a_drop_once: assert property (@(posedge clk) disable iff (!rst_n) drop_taken |-> held_q[drop_cell] && dropped_q[drop_cell])
  else $error("drop of cell %0d, which holds no dropped frame", drop_cell);
  a_frames_counted: assert property (@(posedge clk) disable iff (!rst_n) inside_count == held_count_q)
  else $error("channel holds %0d frames, %0d taken and not yet left", inside_count, held_count_q);

  // Frames of one key with no earlier launch leave in arrival order across queue and backlog
  a_key_order_backlog: assert property (@(posedge clk) disable iff (!rst_n) !order_broken_q)
  else $error("frame left ahead of the earlier frame of its key in cell %0d", order_cell_q);

  // Slots and key entries in use match the frames and keys of the backlog between jobs
  a_slots_counted: assert property (@(posedge clk) disable iff (!rst_n)
    job_idle |-> slots_used == (SLOT_W + 1)'(backlog_count) + (SLOT_W + 1)'(exchange_open))
  else $error("backlog holds %0d frames in %0d slots", backlog_count, slots_used);
  a_keys_counted: assert property (@(posedge clk) disable iff (!rst_n)
    job_idle |-> (key_count == '0) == (slots_used == '0) && (SLOT_W + 1)'(key_count) <= slots_used)
  else $error("backlog holds %0d keys in %0d slots", key_count, slots_used);

  // Launches never fall along a chain
  a_chain_order: assert property (@(posedge clk) disable iff (!rst_n)
    refill_go && pop_continues |-> time_reached(next_launch, pop_launch))
  else $error("chain frame at %0d follows one at %0d", next_launch, pop_launch);

  // Refill only into room, and exchange only with a full queue
  a_refill_room: assert property (@(posedge clk) disable iff (!rst_n) refill_go |-> queued < QUEUED_W'(QUEUE_DEPTH));
  a_giveback_full: assert property (@(posedge clk) disable iff (!rst_n)
    giveback_go |-> queued == QUEUED_W'(QUEUE_DEPTH) && !exchange_open);

  // A frame for the backlog joins below the limit and is dropped at it
  a_join_limit: assert property (@(posedge clk) disable iff (!rst_n) apply_join |-> backlog_count < limit)
  else $error("join accepted with %0d frames in the backlog and a limit of %0d", backlog_count, limit);
  a_drop_limit: assert property (@(posedge clk) disable iff (!rst_n)
    event_queue_full |-> apply_backlog && arrive_op && backlog_count >= limit)
  else $error("drop counted with %0d frames in the backlog and a limit of %0d", backlog_count, limit);

  // The backlog stays within its limit, unless the limit was lowered below the frames it holds
  a_backlog_rise: assert property (@(posedge clk) disable iff (!rst_n)
    backlog_count > $past(backlog_count) |-> backlog_count <= $past(limit))
  else $error("backlog grew to %0d over its limit of %0d", backlog_count, $past(limit));
  a_backlog_limit: assert property (@(posedge clk) disable iff (!rst_n)
    backlog_count > limit
        |-> limit < $past(limit) || $past(backlog_count) > $past(limit) && backlog_count <= $past(backlog_count))
  else $error("backlog holds %0d frames over its limit of %0d, which was not lowered", backlog_count, limit);

endmodule
/* verilator lint_on DECLFILENAME */

bind kgw_can_egress_channel kgw_can_egress_channel_chk u_channel_chk (
  .clk(clk),
  .rst_n(rst_n),
  .limit(limit),
  .arrive_go(arrive_go),
  .arrive_cell(arrive_frame.cells[0]),
  .arrive_id(arrive_frame.header.id),
  .arrive_ide(arrive_frame.header.ide),
  .arrive_launch(arrive_frame.launch),
  .stage_valid({s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q}),
  .refused_cell(s4_frame_q.cells[0]),
  .apply_backlog(apply_backlog),
  .apply_join(apply_join),
  .arrive_op(s4_op_q == OP_ARRIVE),
  .refill_go(refill_go),
  .giveback_go(giveback_go),
  .exchange_open(u_backlog.exchange_open_q),
  .event_queue_full(event_queue_full),
  .queued(queued),
  .backlog_count(backlog_count),
  .job_idle(u_backlog.job_state_q == 3'd0),
  .slots_used(u_backlog.slots_used),
  .key_count(key_count),
  .pop_continues(!u_backlog.chain_ends),
  .pop_launch(u_backlog.fetch_frame_q.launch),
  .next_launch(u_backlog.fetch_successor_q.launch),
  .release_valid(release_valid),
  .release_ready(release_ready),
  .release_cell(release_cells[0]),
  .drop_valid(drop_valid),
  .drop_ready(drop_ready),
  .drop_cell(drop_cells[0])
);
