// CAN egress channel proof harness

module kgw_can_egress_channel_formal
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input logic clk,
  input logic operational,
  input logic enable,
  input logic [BACKLOG_W-1:0] limit,
  input logic arrive_valid,
  input logic [1:0] arrive_key,
  input logic [2:0] arrive_offset,
  input logic arrive_two_cells,
  input logic arrive_data,
  input logic drop_ready,
  input logic release_ready,
  input logic read_ready,
  input logic read_answer,
  input logic tx_ready,
  input logic tx_status_valid,
  input logic [TX_TAG_W-1:0] tx_status_tag,
  input logic tx_status_done
);

  localparam int unsigned FRAMES = 4;

  logic rst_n;
  time_t now;
  time_t now_near;
  logic arrive_ready;
  frame_t arrive_frame;
  logic drop_valid;
  logic [1:0] drop_count;
  cell_t [FRAME_CELLS-1:0] drop_cells;
  logic release_valid;
  logic [1:0] release_count;
  cell_t [FRAME_CELLS-1:0] release_cells;
  logic read_request_valid;
  cell_t read_request_handle;
  logic [1:0] read_request_slot;
  logic read_request_accept;
  logic read_data_valid;
  logic [1:0] read_data_slot;
  logic [CELL_BITS-1:0] read_data;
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
  logic event_queue_full;
  logic [QUEUED_W-1:0] queued;
  logic [BACKLOG_W-1:0] backlog_count;
  logic [KEY_COUNT_W-1:0] key_count;
  logic [1:0] handover_state;
  logic [TX_TAG_W-1:0] next_tag;

  kgw_can_egress_channel u_channel (.*);

  // Reset in the first clock only
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  assign rst_n = !first_clock;

  // Advance the count by 1 ns a clock from 0, and look ahead by the margin from the next count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + time_t'(1);
    end
  end

  assign now_near = now + time_t'(GIVEBACK_MARGIN_NS + 1);

  // Keep operational high once it has risen, and the limit fixed
  logic operational_before;
  logic [BACKLOG_W-1:0] limit_before;

  always_ff @(posedge clk) begin
    operational_before <= rst_n && operational;
    limit_before <= limit;
  end

  always_comb begin
    if (operational_before) begin
      assume (operational);
    end
    if (rst_n) begin
      assume (limit == limit_before);
    end
    assume (limit <= BACKLOG_W'(3));
  end

  // Number the frames 1 to 4 in arrival order
  // The number goes in the unused upper bits of a base ID and in the first cell's handle, and a
  // second cell takes the handle 8 above the first. The IDs are 0x000, 0x002, 0x020 and 0x022.
  logic [2:0] next_number;
  logic arrive_go;
  logic [10:0] arrive_id;
  time_t arrive_launch;

  assign arrive_id = {5'd0, arrive_key[1], 3'd0, arrive_key[0], 1'b0};
  assign arrive_launch = now - time_t'(4) + time_t'({arrive_offset, 4'd0});

  assign arrive_go = arrive_valid && arrive_ready;

  always_comb begin
    arrive_frame = '0;
    arrive_frame.header.id = {15'd0, next_number, arrive_id};
    arrive_frame.header.dlc = {3'd0, arrive_data};
    arrive_frame.launch = arrive_launch;
    arrive_frame.cell_count = arrive_two_cells ? 2'd2 : 2'd1;
    arrive_frame.cells[0] = cell_t'(next_number);
    arrive_frame.cells[1] = arrive_two_cells ? cell_t'(next_number) + cell_t'(8) : '0;
  end

  always_comb begin
    if (arrive_valid) begin
      assume (next_number != '0 && next_number <= 3'(FRAMES));
    end
  end

  // Frame table
  logic [FRAMES:1] held;
  logic [FRAMES:1] done_taken;
  logic [FRAMES:1] dropped;
  logic [FRAMES:1] waiting;
  logic [FRAMES:1] through_backlog;
  logic [FRAMES:1][1:0] frame_key;
  time_t [FRAMES:1] frame_launch;
  logic [FRAMES:1] frame_two_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_number <= 3'd1;
    end else if (arrive_go) begin
      next_number <= next_number + 3'd1;
    end
    if (arrive_go) begin
      frame_key[next_number] <= arrive_key;
      frame_launch[next_number] <= arrive_launch;
      frame_two_cells[next_number] <= arrive_two_cells;
    end
  end

  // Answer cell reads in order, one a clock, one to three clocks after acceptance
  typedef struct packed {
    logic       valid;
    logic [1:0] slot;
    logic [1:0] age;
  } read_t;

  read_t [2:0] pending;
  read_t [2:0] pending_next;
  logic read_answered;

  assign read_request_accept = read_ready && read_request_valid;
  assign read_answered = pending[0].valid && (read_answer || pending[0].age == 2'd2);

  always_comb begin
    pending_next = pending;
    if (read_answered) begin
      pending_next = {read_t'('0), pending[2:1]};
    end
    for (int e = 0; e < 3; e++) begin
      pending_next[e].age = pending_next[e].age + 2'd1;
    end
    if (read_request_accept) begin
      for (int e = 2; e >= 0; e--) begin
        if (!pending_next[e].valid && (e == 0 || pending_next[e - 1].valid)) begin
          pending_next[e] = '{valid: 1'b1, slot: read_request_slot, age: 2'd0};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= pending_next;
    end
  end

  assign read_data_valid = read_answered;
  assign read_data_slot = pending[0].slot;
  assign read_data = '0;

  // Follow the controller side of the handover
  logic [2:0] offered_number;
  logic [2:0] sitting_number;
  logic header_taken;

  assign offered_number = tx_header.id[13:11];
  assign header_taken = tx_valid && tx_ready && tx_first;

  always_ff @(posedge clk) begin
    if (header_taken) begin
      sitting_number <= offered_number;
    end
  end

  // Mark frames as they join the backlog, leave, or have their done status taken
  logic [2:0] release_number;
  logic [2:0] drop_number;
  logic [2:0] placed_number;
  logic [2:0] refused_number;
  logic release_taken;
  logic drop_taken;

  assign release_number = release_cells[0][2:0];
  assign drop_number = drop_cells[0][2:0];
  assign placed_number = u_channel.s4_frame_q.cells[0][2:0];
  assign refused_number = u_channel.s4_frame_q.cells[0][2:0];
  assign release_taken = release_valid && release_ready;
  assign drop_taken = drop_valid && drop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      done_taken <= '0;
      dropped <= '0;
      through_backlog <= '0;
    end else begin
      if (arrive_go) begin
        held[next_number] <= 1'b1;
      end
      if (event_frame_out) begin
        done_taken[sitting_number] <= 1'b1;
      end
      if (event_queue_full) begin
        dropped[refused_number] <= 1'b1;
      end
      if (u_channel.apply_join) begin
        through_backlog[placed_number] <= 1'b1;
      end
      if (release_taken) begin
        held[release_number] <= 1'b0;
      end
      if (drop_taken) begin
        held[drop_number] <= 1'b0;
      end
    end
  end

  // Count the frames held and those inside the channel
  logic [3:0] held_count;
  logic [3:0] inside_count;
  logic [2:0] in_flight;
  logic [3:0] drops_counted;
  logic [3:0] drops_freed;

  always_comb begin
    held_count = '0;
    for (int k = 1; k <= FRAMES; k++) begin
      held_count = held_count + 4'(held[k]);
    end
    in_flight = 3'(u_channel.s1_valid_q) + 3'(u_channel.s2_valid_q) + 3'(u_channel.s3_valid_q)
                + 3'(u_channel.s4_valid_q);
    inside_count = 4'(queued) + 4'(backlog_count) + 4'(u_channel.u_backlog.exchange_open_q) + 4'(in_flight)
                   + 4'(release_valid) + 4'(drop_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_counted <= '0;
      drops_freed <= '0;
    end else begin
      drops_counted <= drops_counted + 4'(event_queue_full);
      drops_freed <= drops_freed + 4'(drop_taken);
    end
  end

  // Keep the backlog count and give-back of the clock before
  logic [BACKLOG_W-1:0] backlog_before;
  logic giveback_before;

  always_ff @(posedge clk) begin
    backlog_before <= backlog_count;
    giveback_before <= rst_n && (u_channel.apply_giveback || u_channel.giveback_go);
  end

  // An earlier frame of the key with no later launch is still waiting, neither done nor dropped
  logic offered_has_earlier;
  logic released_has_earlier;

  always_comb begin
    offered_has_earlier = 1'b0;
    released_has_earlier = 1'b0;
    for (int k = 1; k <= FRAMES; k++) begin
      waiting[k] = held[k] && !done_taken[k] && !dropped[k];
      if (waiting[k] && 3'(k) < offered_number && frame_key[k] == frame_key[offered_number]
          && time_reached(frame_launch[offered_number], frame_launch[k])) begin
        offered_has_earlier = 1'b1;
      end
      if (waiting[k] && 3'(k) < release_number && frame_key[k] == frame_key[release_number]
          && time_reached(frame_launch[release_number], frame_launch[k])) begin
        released_has_earlier = 1'b1;
      end
    end
  end

`ifdef PROVE_BACKLOG
  always_comb begin
    if (rst_n) begin
      // Every frame leaves once, through a done status or a counted drop
      assert (inside_count == held_count);
      assert (drops_counted == drops_freed + 4'(drop_valid));
      if (release_taken) begin
        assert (release_number != '0 && release_cells[0] == cell_t'(release_number));
        assert (held[release_number] && done_taken[release_number] && !dropped[release_number]);
        assert (release_count == (frame_two_cells[release_number] ? 2'd2 : 2'd1));
        assert (!frame_two_cells[release_number] || release_cells[1] == cell_t'(release_number) + cell_t'(8));
      end
      if (drop_taken) begin
        assert (drop_number != '0 && drop_cells[0] == cell_t'(drop_number));
        assert (held[drop_number] && dropped[drop_number] && !done_taken[drop_number]);
        assert (drop_count == (frame_two_cells[drop_number] ? 2'd2 : 2'd1));
      end
      if (tx_valid && tx_first) begin
        assert (offered_number != '0 && waiting[offered_number]);
      end
      if (event_frame_out) begin
        assert (waiting[sitting_number]);
      end

      // Frames of one key with no earlier launch leave in arrival order
      if (tx_valid && tx_first) begin
        assert (!offered_has_earlier);
      end
      if (release_taken) begin
        assert (!released_has_earlier);
      end

      // A frame joins below the limit and is dropped at it, and nothing else is dropped
      if (u_channel.apply_join) begin
        assert (backlog_count < limit);
      end
      if (event_queue_full) begin
        assert (u_channel.apply_backlog && u_channel.s4_op_q == OP_ARRIVE && backlog_count >= limit);
        assert (waiting[refused_number]);
      end

      // Slots in use match the backlog's frames between jobs, and each key holds a frame
      if (u_channel.u_backlog.job_state_q == 3'd0) begin
        assert (u_channel.u_backlog.slots_used
                == (SLOT_W + 1)'(backlog_count) + (SLOT_W + 1)'(u_channel.u_backlog.exchange_open_q));
        assert ((key_count == '0) == (backlog_count == '0 && !u_channel.u_backlog.exchange_open_q));
      end

      // The backlog never holds more than the limit, and a give-back leaves its count unchanged
      assert (backlog_count <= limit);
      if (giveback_before) begin
        assert (backlog_count == backlog_before);
      end
    end
  end
`endif

`ifdef REACH
  always_comb begin
    if (rst_n) begin
      cover (u_channel.apply_queue && u_channel.s4_op_q == OP_REFILL
             && through_backlog[u_channel.s4_frame_q.cells[0][2:0]]);
      cover (u_channel.giveback_go && backlog_count >= limit);
      cover (drop_taken && backlog_count >= limit);
    end
  end
`endif

endmodule
