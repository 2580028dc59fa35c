// Egress gate list walker and lookahead

module kgw_egress_sched_gate_list
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input time_t now,

  input logic entry_write,
  input logic [8:0] entry_write_addr,
  input logic [GATE_ENTRY_W-1:0] entry_write_data,
  input logic entry_read,
  input logic [8:0] entry_read_addr,
  output logic entry_read_ready,
  output logic entry_read_valid,
  output logic [GATE_ENTRY_W-1:0] entry_read_data,
  input logic walk_read,
  input logic [8:0] walk_read_addr,
  output logic walk_read_grant,
  output logic [GATE_ENTRY_W-1:0] walk_read_data,

  input logic [1:0][8:0] entry_count,
  input logic running,
  input logic admin_bank,
  input logic [31:0] oper_cycle_time,
  input logic [31:0] admin_cycle_time,
  input logic [31:0] oper_hold_advance,
  input logic [31:0] oper_release_advance,
  input logic [31:0] admin_hold_advance,
  input logic [31:0] admin_release_advance,
  input time_t swap_time,
  input logic swap_near,
  input logic swap_near_rise,
  input logic step_pending,
  input logic restarting,
  input logic rebuild,
  input time_t rebuild_start,
  input logic last_event_known,
  input logic last_event_hold,

  output logic swap_event,
  output logic [NUM_TC-1:0] gate_state,
  output logic settled,
  output time_t [NUM_TC-1:0] close_time,
  output logic [NUM_TC-1:0] close_infinite,
  output logic hold_request,
  output logic [7:0] current_index,
  output logic current_bank
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned FRESH_CLOCKS = 4;

  typedef struct packed {
    logic valid;
    logic endless;
    logic swaps;
    logic fired;
    time_t end_time;
    time_t event_time;
    logic [NUM_TC-1:0] gates;
    gate_op_e op;
    logic bank;
    logic [7:0] index;
    logic next_bank;
    logic [7:0] next_index;
    time_t next_cycle_end;
  } lookahead_t;

  lookahead_t [DEPTH-1:0] window;
  lookahead_t [DEPTH-1:0] window_next;
  lookahead_t pushed;
  lookahead_t virtual_entry;
  lookahead_t cut_entry;
  logic resume_bank;
  logic [7:0] resume_index;
  time_t resume_start;
  time_t resume_cycle_end;
  logic [$clog2(DEPTH)-1:0] cut_slot;
  logic [$clog2(DEPTH)-1:0] last_slot;

  logic freeze;
  logic flush_pending;
  logic outputs_follow;
  logic hold_follow;
  logic hold_tracking;
  logic head_cut;
  time_t [NUM_TC-1:0] close_time_next;
  logic [NUM_TC-1:0] close_infinite_next;
  logic advance;
  logic overdue;
  logic flush;
  logic hold_level;
  logic [2:0] fresh_count;
  logic [$clog2(DEPTH+1)-1:0] valid_count;
  logic [$clog2(DEPTH)-1:0] push_slot;

  // Scanner position, the entry after the last one pushed
  logic scan_active;
  logic scan_bank;
  logic [7:0] scan_index;
  time_t scan_start;
  time_t scan_cycle_end;
  logic scan_crossed;
  logic scan_issue;
  logic scan_data;
  logic scan_push;

  logic [GATE_ENTRY_W-1:0] ram_read_data;
  logic ram_read_enable;
  logic [8:0] ram_read_addr;
  logic table_read_pending;

  // Decoded entry, registered
  time_t decoded_end;
  time_t decoded_event;
  logic [NUM_TC-1:0] decoded_gates;
  gate_op_e decoded_op;
  logic decoded_wraps;
  logic decoded_cut;
  logic decoded_reaches_swap;
  logic decoded_empty;

  time_t raw_end;
  time_t remaining;
  logic scan_admin;
  logic scan_admin_held;
  time_t admin_release_event;
  time_t admin_hold_event;
  time_t oper_release_event;
  time_t oper_hold_event;
  time_t admin_wrap_cycle_end;
  time_t oper_wrap_cycle_end;
  time_t cut_cycle_end;
  time_t swap_time_held;
  time_t start_less_swap;
  time_t raw_less_swap;
  time_t overshoot;
  logic reaches_cycle_end;
  time_t clipped_end;
  logic [31:0] interval;
  logic [NUM_TC-1:0] entry_gates;
  gate_op_e entry_op;

  // Freeze the scan during a step, restart or rebuild
  assign freeze = step_pending || restarting || rebuild;
  assign flush = (swap_near_rise || flush_pending) && !freeze;

  // Keep a flush that arrives during a freeze
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
    end else if (rebuild) begin
      flush_pending <= 1'b0;
    end else begin
      flush_pending <= (swap_near_rise || flush_pending) && freeze;
    end
  end

  // Gate RAM, two banks of 256 entries
  kgw_ram_1r1w #(
    .DEPTH(512),
    .WIDTH(GATE_ENTRY_W)
  ) u_entries (
    .clk(clk),
    .rd_en(ram_read_enable),
    .rd_addr(ram_read_addr),
    .rd_data(ram_read_data),
    .wr_en(entry_write),
    .wr_addr(entry_write_addr),
    .wr_data(entry_write_data)
  );

  // Count the filled slots
  always_comb begin
    valid_count = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      valid_count = valid_count + ($clog2(DEPTH+1))'(window[slot].valid);
    end
  end

  // Issue one scan read at a time, and only with room left for its push
  assign scan_issue = scan_active && !scan_data && !scan_push && !freeze && !flush
    && valid_count < ($clog2(DEPTH+1))'(DEPTH);
  assign entry_read_ready = !scan_issue;

  // Let the window walker read when neither the scanner nor a table read does
  assign walk_read_grant = walk_read && !scan_issue && !entry_read;
  assign walk_read_data = ram_read_data;

  // Share the read port
  assign ram_read_enable = scan_issue || entry_read || walk_read_grant;
  always_comb begin
    if (scan_issue) begin
      ram_read_addr = {scan_bank, scan_index};
    end else if (entry_read) begin
      ram_read_addr = entry_read_addr;
    end else begin
      ram_read_addr = walk_read_addr;
    end
  end

  // Answer table reads a clock later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_pending <= 1'b0;
    end else begin
      table_read_pending <= entry_read && !scan_issue;
    end
  end

  assign entry_read_valid = table_read_pending;
  assign entry_read_data = ram_read_data;

  // Per-bank schedule values for the entry being scanned
  assign scan_admin = scan_bank == admin_bank;


  // Entry fields
  assign interval = ram_read_data[31:0];
  assign entry_gates = ram_read_data[39:32];
  assign entry_op = gate_op_e'(ram_read_data[41:40]);

  // Register the time left, the event times and the next cycle ends of both banks a clock
  // ahead, so each result meets one adder, and pick the bank after the register to keep the
  // compare off the carry chains. The scan start, cycle end and bank values hold from the
  // read to the push.
  always_ff @(posedge clk) begin
    remaining <= scan_cycle_end - scan_start;
    admin_release_event <= scan_start - admin_release_advance;
    admin_hold_event <= scan_start - admin_hold_advance;
    oper_release_event <= scan_start - oper_release_advance;
    oper_hold_event <= scan_start - oper_hold_advance;
    scan_admin_held <= scan_admin;
    admin_wrap_cycle_end <= scan_cycle_end + admin_cycle_time;
    oper_wrap_cycle_end <= scan_cycle_end + oper_cycle_time;
    cut_cycle_end <= swap_time + admin_cycle_time;
    swap_time_held <= swap_time;
    start_less_swap <= scan_start - swap_time;
  end

  // Clip the entry at the cycle end
  assign raw_end = scan_start + interval;
  assign raw_less_swap = interval + start_less_swap;
  assign overshoot = interval - remaining;
  assign reaches_cycle_end = ({1'b0, scan_index} == entry_count[scan_bank] - 9'd1) || !overshoot[TIME_W-1];
  assign clipped_end = reaches_cycle_end ? scan_cycle_end : raw_end;

  // Decode stage
  always_ff @(posedge clk) begin
    if (scan_data) begin
      decoded_end <= clipped_end;
      decoded_wraps <= reaches_cycle_end;
      decoded_gates <= entry_gates;
      decoded_op <= entry_op;
      if (entry_op == GATE_OP_SET_RELEASE) begin
        decoded_event <= scan_admin_held ? admin_release_event : oper_release_event;
      end else begin
        decoded_event <= scan_admin_held ? admin_hold_event : oper_hold_event;
      end
      decoded_empty <= reaches_cycle_end ? (remaining == '0) : (interval == '0);
      decoded_reaches_swap <= reaches_cycle_end ? time_reached(scan_cycle_end, swap_time_held)
                                                : !raw_less_swap[TIME_W-1];
    end
  end

  // Cut at the adjusted base time in the push stage. The compare with the swap time is made
  // in the decode stage, which is safe because swap_near rises at least three clocks after
  // the timer writes the adjusted base time.
  assign decoded_cut = swap_near && !scan_crossed && decoded_reaches_swap;

  // Entry to push, with its successor
  always_comb begin
    pushed = '0;
    pushed.valid = 1'b1;
    pushed.gates = decoded_gates;
    pushed.op = decoded_op;
    pushed.bank = scan_bank;
    pushed.index = scan_index;
    pushed.event_time = decoded_event;
    if (decoded_cut) begin
      pushed.end_time = swap_time;
      pushed.swaps = 1'b1;
      pushed.next_bank = admin_bank;
      pushed.next_index = '0;
      pushed.next_cycle_end = cut_cycle_end;
    end else if (decoded_wraps) begin
      pushed.end_time = decoded_end;
      pushed.next_bank = scan_bank;
      pushed.next_index = '0;
      pushed.next_cycle_end = scan_admin_held ? admin_wrap_cycle_end : oper_wrap_cycle_end;
    end else begin
      pushed.end_time = decoded_end;
      pushed.next_bank = scan_bank;
      pushed.next_index = scan_index + 1'b1;
      pushed.next_cycle_end = scan_cycle_end;
    end
  end

  // Entry shown while no schedule runs: every gate open
  always_comb begin
    virtual_entry = '0;
    virtual_entry.valid = 1'b1;
    virtual_entry.gates = '1;
    virtual_entry.op = GATE_OP_SET;
    virtual_entry.bank = admin_bank;
    virtual_entry.next_bank = running ? !admin_bank : admin_bank;
    virtual_entry.next_index = '0;
    if (running) begin
      virtual_entry.end_time = rebuild_start;
      virtual_entry.next_cycle_end = rebuild_start + oper_cycle_time;
    end else begin
      virtual_entry.endless = 1'b1;
    end
  end

  // Find the entry that reaches the adjusted base time. Earlier entries stay, and later ones go.
  always_comb begin
    logic found;
    found = 1'b0;
    cut_slot = '0;
    last_slot = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (window[slot].valid) begin
        last_slot = ($clog2(DEPTH))'(slot);
        if (!found && (window[slot].endless || time_reached(window[slot].end_time, swap_time))) begin
          found = 1'b1;
          cut_slot = ($clog2(DEPTH))'(slot);
        end
      end
    end
    head_cut = found;
    cut_entry = window[cut_slot];
    cut_entry.endless = 1'b0;
    cut_entry.end_time = swap_time;
    cut_entry.swaps = 1'b1;
    cut_entry.next_bank = admin_bank;
    cut_entry.next_index = '0;
    cut_entry.next_cycle_end = swap_time + admin_cycle_time;
    resume_bank = found ? cut_entry.next_bank : window[last_slot].next_bank;
    resume_index = found ? cut_entry.next_index : window[last_slot].next_index;
    resume_start = found ? cut_entry.end_time : window[last_slot].end_time;
    resume_cycle_end = found ? cut_entry.next_cycle_end : window[last_slot].next_cycle_end;
  end

  // A read is issued only with a slot free, so the push lands inside the window
  assign push_slot = ($clog2(DEPTH))'(valid_count - ($clog2(DEPTH+1))'(advance));

  // Walker
  assign overdue = window[0].valid && !window[0].endless && time_reached(now, window[0].end_time);
  assign advance = overdue && window[1].valid && !freeze && !flush;

  // Shift the window and mark fired events
  always_comb begin
    window_next = window;
    if (advance) begin
      for (int slot = 0; slot < DEPTH - 1; slot++) begin
        window_next[slot] = window[slot+1];
      end
      window_next[DEPTH-1] = '0;
    end
    for (int slot = 1; slot < DEPTH; slot++) begin
      if (window_next[slot].valid && window_next[slot].op != GATE_OP_SET && time_reached(now, window_next[slot].event_time)) begin
        window_next[slot].fired = 1'b1;
      end
    end
    if (scan_push && !decoded_empty) begin
      window_next[push_slot] = pushed;
      window_next[push_slot].fired = pushed.op != GATE_OP_SET && time_reached(now, pushed.event_time);
    end
  end

  // Rebuild, flush or step the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window <= '0;
      window[0] <= virtual_entry;
      scan_data <= 1'b0;
      scan_push <= 1'b0;
      scan_active <= 1'b0;
      scan_crossed <= 1'b0;
      swap_event <= 1'b0;
      hold_level <= 1'b0;
      fresh_count <= '0;
    end else begin
      swap_event <= 1'b0;
      if (rebuild) begin
        window <= '0;
        window[0] <= virtual_entry;
        scan_data <= 1'b0;
        scan_push <= 1'b0;
        scan_active <= running;
        scan_crossed <= 1'b0;
        scan_bank <= virtual_entry.next_bank;
        scan_index <= '0;
        scan_start <= virtual_entry.end_time;
        scan_cycle_end <= virtual_entry.next_cycle_end;
        fresh_count <= 3'(FRESH_CLOCKS);

        // Start from the last event of the previous cycle, because the walk from the cycle
        // start applies only the events of the restarted cycle
        if (running && last_event_known) begin
          hold_level <= last_event_hold;
        end
      end else if (flush) begin
        for (int slot = 0; slot < DEPTH; slot++) begin
          if (head_cut && ($clog2(DEPTH))'(slot) > cut_slot) begin
            window[slot] <= '0;
          end
        end
        if (head_cut) begin
          window[cut_slot] <= cut_entry;
        end
        scan_data <= 1'b0;
        scan_push <= 1'b0;
        scan_active <= 1'b1;
        scan_crossed <= head_cut;
        scan_bank <= resume_bank;
        scan_index <= resume_index;
        scan_start <= resume_start;
        scan_cycle_end <= resume_cycle_end;
        fresh_count <= 3'(FRESH_CLOCKS);
      end else begin
        window <= window_next;
        scan_data <= scan_issue;
        scan_push <= scan_data;
        if (fresh_count != '0) begin
          fresh_count <= fresh_count - 1'b1;
        end
        if (scan_push) begin
          scan_bank <= pushed.next_bank;
          scan_index <= pushed.next_index;
          scan_start <= pushed.end_time;
          scan_cycle_end <= pushed.next_cycle_end;
          if (decoded_cut) begin
            scan_crossed <= 1'b1;
          end
        end
        if (advance) begin
          swap_event <= window[0].swaps;
          if (window[1].op == GATE_OP_SET_HOLD) begin
            hold_level <= 1'b1;
          end else if (window[1].op == GATE_OP_SET_RELEASE) begin
            hold_level <= 1'b0;
          end
        end
      end
    end
  end

  // Report the walk settled once it is current
  assign settled = !overdue && !freeze && fresh_count == '0;

  // Show gates and hold once the walker has caught up and the lookahead holds the next entry
  assign outputs_follow = !overdue && !freeze && (window[0].endless || window[1].valid);

  // Keep hold updating through advances once the outputs have followed, to show an event
  // reached in the clock before an advance on time. A freeze stops it until the walk catches up.
  assign hold_follow = outputs_follow || (hold_tracking && !freeze);

  // Hold tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_tracking <= 1'b0;
    end else begin
      hold_tracking <= hold_follow;
    end
  end

  // Gate outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_state <= '1;
    end else if (outputs_follow) begin
      gate_state <= window[0].gates;
    end
  end

  // Hold request, from the last fired event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_request <= 1'b0;
    end else if (hold_follow) begin
      hold_request <= hold_level;
      for (int slot = 1; slot < DEPTH; slot++) begin
        if (window[slot].valid && window[slot].fired) begin
          hold_request <= window[slot].op == GATE_OP_SET_HOLD;
        end
      end
    end
  end

  // Current entry
  assign current_index = window[0].index;
  assign current_bank = window[0].bank;

  // Close each class at the end of the entry before the first one that closes it
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      logic found;
      found = 1'b0;
      close_infinite_next[tc] = window[0].endless;
      close_time_next[tc] = window[0].end_time;
      for (int slot = 1; slot < DEPTH; slot++) begin
        if (!found && window[slot].valid) begin
          if (!window[slot].gates[tc]) begin
            found = 1'b1;
            close_time_next[tc] = window[slot-1].end_time;
            close_infinite_next[tc] = 1'b0;
          end else begin
            close_time_next[tc] = window[slot].end_time;
            close_infinite_next[tc] = window[slot].endless;
          end
        end
      end
    end
  end

  // Register the close times
  always_ff @(posedge clk) begin
    close_time <= close_time_next;
    close_infinite <= close_infinite_next;
  end

endmodule
