// Egress class window walker

module kgw_egress_sched_window
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic start,
  input logic bank,
  input logic [8:0] count,
  input logic [31:0] cycle_time,

  output logic read_valid,
  output logic [8:0] read_addr,
  input logic read_grant,
  input logic [GATE_ENTRY_W-1:0] read_data,

  input logic change_taken,
  output logic [NUM_TC-1:0] window_check,
  output logic [NUM_TC-1:0][31:0] window_limit,
  output logic last_event_known,
  output logic last_event_hold,
  output logic last_event_pending
);

  // A run is counted over the entries that the guard band lookahead can see
  localparam int unsigned RUN_DEPTH = 8;
  localparam logic [31:0] START_MARGIN_NS = 32'd64;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_DATA,
    WALK_ADD,
    WALK_LAST
  } walk_state_e;

  walk_state_e state;

  logic walk_bank;
  logic [8:0] walk_count;
  logic [7:0] index;
  logic wrapped;
  logic [2:0] extra;
  logic [31:0] remaining;
  logic [RUN_DEPTH-1:0][31:0] lengths;
  logic [NUM_TC-1:0][3:0] run_count;
  logic [NUM_TC-1:0][31:0] run_sum;
  logic [NUM_TC-1:0][31:0] longest;

  // Decoded entry
  logic [31:0] interval;
  logic [NUM_TC-1:0] gates;
  gate_op_e op;
  logic last_entry;
  logic covers;
  logic [31:0] effective;
  logic [31:0] delta;
  logic [31:0] interval_delta;
  logic [31:0] remaining_delta;
  logic effective_nonzero;
  logic reaches_end;

  logic next_ready;
  logic oper_pending;
  logic [NUM_TC-1:0][31:0] next_limit;
  logic [NUM_TC-1:0] next_check;
  logic cycle_event_seen;
  logic cycle_event_hold;
  logic event_pending;

  // Read one entry at a time
  assign read_valid = state == WALK_READ;
  assign read_addr = {walk_bank, index};

  // Length of the entry as it runs, clipped or stretched to the cycle end
  assign last_entry = {1'b0, index} == walk_count - 9'd1;
  assign covers = read_data[31:0] >= remaining;
  assign delta = reaches_end ? remaining_delta : interval_delta;

  // Walk the list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      next_ready <= 1'b0;
    end else if (start) begin
      state <= WALK_READ;
      next_ready <= 1'b0;
    end else begin
      unique case (state)
        WALK_IDLE: begin
        end

        WALK_READ: begin
          if (read_grant) begin
            state <= WALK_DATA;
          end
        end

        WALK_DATA: begin
          state <= WALK_ADD;
        end

        // Stop once seven entries past the first cycle end have been counted
        WALK_ADD: begin
          if (wrapped && effective_nonzero && extra == 3'(RUN_DEPTH - 2)) begin
            state <= WALK_LAST;
          end else begin
            state <= WALK_READ;
          end
        end

        WALK_LAST: begin
          state <= WALK_IDLE;
          next_ready <= 1'b1;
        end

        default: begin
          state <= WALK_IDLE;
        end
      endcase
    end
  end

  // Decode the entry in the clock after its read. The run length and the end flag are
  // registered here, so the adds in WALK_ADD start from registers.
  always_ff @(posedge clk) begin
    if (state == WALK_DATA) begin
      interval <= read_data[31:0];
      gates <= read_data[39:32];
      op <= gate_op_e'(read_data[41:40]);
      interval_delta <= read_data[31:0] - lengths[RUN_DEPTH-1];
      remaining_delta <= remaining - lengths[RUN_DEPTH-1];
      reaches_end <= last_entry || covers;
      if (last_entry || covers) begin
        effective <= remaining;
        effective_nonzero <= remaining != '0;
      end else begin
        effective <= read_data[31:0];
        effective_nonzero <= read_data[31:0] != '0;
      end
    end
  end

  // Runs of open entries, each summed over its last eight entries
  always_ff @(posedge clk) begin
    if (start) begin
      walk_bank <= bank;
      walk_count <= count;
      index <= '0;
      wrapped <= 1'b0;
      extra <= '0;
      remaining <= cycle_time;
      lengths <= '0;
      run_count <= '0;
      run_sum <= '0;
      longest <= '0;
      cycle_event_seen <= 1'b0;
      cycle_event_hold <= 1'b0;
    end else begin
      if (state == WALK_ADD) begin
        if (effective_nonzero && !wrapped && (op == GATE_OP_SET_HOLD || op == GATE_OP_SET_RELEASE)) begin
          cycle_event_seen <= 1'b1;
          cycle_event_hold <= op == GATE_OP_SET_HOLD;
        end
        if (effective_nonzero) begin
          lengths <= {lengths[RUN_DEPTH-2:0], effective};
          for (int tc = 0; tc < NUM_TC; tc++) begin
            if (!gates[tc]) begin
              run_count[tc] <= '0;
              run_sum[tc] <= '0;
            end else if (run_count[tc] == 4'(RUN_DEPTH)) begin
              run_sum[tc] <= run_sum[tc] + delta;
            end else begin
              run_count[tc] <= run_count[tc] + 1'b1;
              run_sum[tc] <= run_sum[tc] + effective;
            end
          end
          if (wrapped) begin
            extra <= extra + 1'b1;
          end
        end
        if (reaches_end) begin
          index <= '0;
          remaining <= cycle_time;
          wrapped <= 1'b1;
        end else begin
          index <= index + 1'b1;
          remaining <= remaining - interval;
        end
      end

      // Keep the longest sum, a clock after each add
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (run_sum[tc] > longest[tc]) begin
          longest[tc] <= run_sum[tc];
        end
      end
    end
  end

  // Limits on the wire time. A class that no entry opens is not judged, so its frames
  // wait for a list that opens it.
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      next_check[tc] = longest[tc] != '0;
      next_limit[tc] = (longest[tc] > START_MARGIN_NS) ? longest[tc] - START_MARGIN_NS : '0;
    end
  end

  // Take the limits into force with the list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_check <= '0;
      oper_pending <= 1'b0;
    end else if (change_taken) begin
      window_check <= next_ready ? next_check : '0;
      oper_pending <= !next_ready;
    end else if (start) begin
      oper_pending <= 1'b0;
    end else if (oper_pending && next_ready) begin
      window_check <= next_check;
      oper_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if ((change_taken && next_ready) || (oper_pending && next_ready)) begin
      window_limit <= next_limit;
    end
  end

  // Keep the last hold or release event of a cycle of the list in force, for restarts. It is
  // final once the walk has passed the first cycle end, so a list taken before that waits for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_event_known <= 1'b0;
      last_event_hold <= 1'b0;
      event_pending <= 1'b0;
    end else if (change_taken) begin
      last_event_known <= wrapped && cycle_event_seen;
      last_event_hold <= cycle_event_hold;
      event_pending <= !wrapped;
    end else if (event_pending && wrapped) begin
      last_event_known <= cycle_event_seen;
      last_event_hold <= cycle_event_hold;
      event_pending <= 1'b0;
    end
  end

  // Flag a list in force whose last event is still being walked, from the clock it is taken
  assign last_event_pending = event_pending || (change_taken && !wrapped);

endmodule
