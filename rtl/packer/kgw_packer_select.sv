// Slot build control and record selection

module kgw_packer_select
  import kgw_pkg::*;
  import kgw_packer_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   operational,
  output logic                   sweep_done,
  input  logic                   pause_request,
  output logic                   paused,
  output logic                   busy,

  // Fired slots of both ports
  input  logic [NUM_PORTS-1:0]   fire_valid,
  output logic [NUM_PORTS-1:0]   fire_ready,
  input  slot_fire_t             fire_data [NUM_PORTS],
  input  logic                   send_ready,

  // Stream table lookup, data one clock after the request
  output logic                   config_read,
  output stream_t                config_stream,
  input  stream_config_t         config_data,
  input  logic [QUANTUM_W-1:0]   quantum [NUM_CAN],
  input  time_t                  monotonic_ns,

  // Queue pipeline requests
  output logic                   request_valid,
  input  logic                   request_ready,
  output queue_request_t         request,
  output logic                   snapshot_hold,

  // Prefetch
  output logic                   build_start,
  output time_t                  build_now,
  output logic [AGE_W-1:0]       max_age,
  output logic [AGE_W-1:0]       aging_threshold,
  output logic                   flush,
  input  logic [NUM_CAN-1:0]     head_valid,
  input  window_entry_t          head [NUM_CAN],
  input  logic [NUM_CAN-1:0]     empty,
  output logic [NUM_CAN-1:0]     pop,

  // Selected and expired records
  output logic                   take_valid,
  input  logic                   take_ready,
  output record_ref_t            take_record,
  output logic                   drop_valid,
  input  logic                   drop_ready,
  output drop_entry_t            drop_data,

  // Container builder
  output logic                   container_start,
  output container_info_t        container_info,
  output logic                   selection_done,
  output logic [RECORD_COUNT_W-1:0] selected_count,
  output logic [RECORD_BYTES_W-1:0] selected_bytes,
  input  logic                   build_done
);

  typedef enum logic [2:0] {
    SEL_IDLE,
    SEL_CONFIG,
    SEL_SNAPSHOT,
    SEL_SELECT,
    SEL_WRITEBACK,
    SEL_WAIT_BUILD
  } sel_state_e;

  typedef enum logic {
    PHASE_AGING,
    PHASE_DRR
  } phase_e;

  sel_state_e state;
  phase_e     phase;

  logic       start;
  logic       pick_port;
  logic       pick_port_q;
  logic [NUM_PORTS-1:0] fire_valid_q;
  logic       fire_taken_q;
  logic       heads_settled;
  stream_t    stream;
  logic [LINEAR_W-1:0] container_time;
  logic [NUM_PORTS-1:0][2:0] restart_count;
  can_ch_t    snapshot_index;

  logic [NUM_CAN-1:0] blocked;
  logic [DEFICIT_W-1:0] deficit [NUM_CAN];
  can_ch_t    pointer;
  can_ch_t    current;
  logic       visiting;
  logic       last_take_valid;
  can_ch_t    last_take_channel;

  // Store deficits and round pointers
  logic       drr_en;
  logic       drr_we;
  stream_t    drr_addr;
  drr_state_t drr_wdata;
  drr_state_t drr_rdata;
  stream_t    sweep_stream;

  // Step decisions
  logic [NUM_CAN-1:0] resolved;
  logic [NUM_CAN-1:0] expired;
  logic [NUM_CAN-1:0] candidate;
  logic [NUM_CAN-1:0] oldest;
  logic [NUM_CAN-1:0] fits;
  logic [RECORD_BYTES_W:0] bytes_after [NUM_CAN];
  logic [RECORD_BYTES_W-1:0] step_bytes_after;
  logic [NUM_CAN-1:0] finished;
  logic       any_expired;
  can_ch_t    expired_channel;
  can_ch_t    oldest_channel;
  can_ch_t    next_channel;
  logic       step_drop;
  logic       step_take;
  can_ch_t    step_channel;
  logic       select_end;
  logic       current_valid;
  logic       current_fits;
  logic       current_finished;
  logic       current_longer;
  logic [DEFICIT_W-1:0] current_deficit;
  logic [QUANTUM_W-1:0] current_quantum;
  logic [RECORD_LEN_W-1:0] current_length;
  logic       oldest_fits;
  record_ref_t step_record;

  logic       fifo_in_valid;
  logic       fifo_in_ready;
  queue_request_t fifo_in_data;

  // Build the earlier container time first, port A on a tie
  assign pick_port = fire_valid[1] && (!fire_valid[0]
                     || fire_data[1].container_time < fire_data[0].container_time);
  // Compare the heads a clock before a build starts on them
  // A head that arrived or moved in the last clock waits one clock, so that the compare of the two
  // container times ends in a register and not in the fire queues' handshake.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_valid_q <= '0;
      fire_taken_q <= 1'b0;
    end else begin
      fire_valid_q <= fire_valid;
      fire_taken_q <= |fire_ready;
    end
  end

  always_ff @(posedge clk) begin
    pick_port_q <= pick_port;
  end

  assign heads_settled = (fire_valid == fire_valid_q) && !fire_taken_q;

  assign start = (state == SEL_IDLE) && operational && sweep_done && !pause_request
                 && send_ready && (|fire_valid) && heads_settled;
  assign fire_ready[0] = start && !pick_port_q;
  assign fire_ready[1] = start && pick_port_q;

  assign config_read = start;
  assign config_stream = fire_data[pick_port_q].stream;
  assign busy = (state != SEL_IDLE);

  // Hold new lookups during a commit pause, one may still be in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused <= 1'b0;
    end else begin
      paused <= pause_request && !start && (state != SEL_CONFIG);
    end
  end

  kgw_ram_sp #(
    .DEPTH(NUM_STREAMS),
    .WIDTH($bits(drr_state_t))
  ) u_drr_ram (
    .clk(clk),
    .en(drr_en),
    .we(drr_we),
    .addr(drr_addr),
    .wdata(drr_wdata),
    .rdata(drr_rdata)
  );

  // Deficit RAM port
  always_comb begin
    drr_en = 1'b0;
    drr_we = 1'b0;
    drr_addr = config_stream;
    drr_wdata = '0;
    if (!sweep_done) begin
      drr_en = 1'b1;
      drr_we = 1'b1;
      drr_addr = sweep_stream;
    end else if (start) begin
      drr_en = 1'b1;
    end else if (state == SEL_WRITEBACK) begin
      drr_en = 1'b1;
      drr_we = 1'b1;
      drr_addr = stream;
      drr_wdata.pointer = pointer;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        drr_wdata.deficit[channel] = deficit[channel];
      end
    end
  end

  // Clear the deficits once after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_stream <= '0;
      sweep_done <= 1'b0;
    end else if (!sweep_done) begin
      sweep_stream <= sweep_stream + 1'b1;
      if (sweep_stream == '1) begin
        sweep_done <= 1'b1;
      end
    end
  end

  // Evaluate the heads
  always_comb begin
    any_expired = 1'b0;
    expired_channel = '0;
    for (int channel = NUM_CAN - 1; channel >= 0; channel--) begin
      resolved[channel] = head_valid[channel] || empty[channel];
      expired[channel] = head_valid[channel] && head[channel].expired;
      candidate[channel] = head_valid[channel] && head[channel].aged && !blocked[channel];
      bytes_after[channel] = {1'b0, selected_bytes}
                             + (RECORD_BYTES_W + 1)'(head[channel].record.length);
      fits[channel] = (selected_count < RECORD_COUNT_W'(CONTAINER_MAX_RECORDS))
                      && (bytes_after[channel] <= (RECORD_BYTES_W + 1)'(CONTAINER_MAX_RECORD_BYTES));
      finished[channel] = empty[channel] || blocked[channel];
      if (expired[channel]) begin
        any_expired = 1'b1;
        expired_channel = CAN_CH_W'(channel);
      end
    end
  end

  // Find the oldest aged head, lowest channel on equal ages
  always_comb begin
    oldest_channel = '0;
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      oldest[channel] = candidate[channel];
      for (int other = 0; other < NUM_CAN; other++) begin
        if (other != channel && candidate[other]) begin
          if (head[other].age > head[channel].age
              || (head[other].age == head[channel].age && other < channel)) begin
            oldest[channel] = 1'b0;
          end
        end
      end
    end
    for (int channel = NUM_CAN - 1; channel >= 0; channel--) begin
      if (oldest[channel]) begin
        oldest_channel = CAN_CH_W'(channel);
      end
    end
  end

  assign next_channel = (current == CAN_CH_W'(NUM_CAN - 1)) ? '0 : current + 1'b1;

  // Pick the channel's fields by compare, so no index reaches past channel 5
  always_comb begin
    current_valid = 1'b0;
    current_fits = 1'b0;
    current_finished = 1'b1;
    current_deficit = '0;
    current_quantum = '0;
    current_length = '0;
    oldest_fits = 1'b0;
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      if (current == CAN_CH_W'(channel)) begin
        current_valid = head_valid[channel];
        current_fits = fits[channel];
        current_finished = finished[channel];
        current_deficit = deficit[channel];
        current_quantum = quantum[channel];
        current_length = head[channel].record.length;
      end
      if (oldest_channel == CAN_CH_W'(channel)) begin
        oldest_fits = fits[channel];
      end
    end
    current_longer = DEFICIT_W'(current_length) > current_deficit;
  end

  // Take one selection step per clock
  always_comb begin
    step_drop = 1'b0;
    step_take = 1'b0;
    step_channel = current;
    select_end = 1'b0;
    if (state == SEL_SELECT) begin
      if (any_expired) begin
        step_drop = drop_ready && fifo_in_ready;
        step_channel = expired_channel;
      end else if (phase == PHASE_AGING) begin
        if ((&resolved) && (|candidate) && oldest_fits) begin
          step_take = take_ready && fifo_in_ready;
          step_channel = oldest_channel;
        end
      end else if (&finished) begin
        select_end = 1'b1;
      end else if (visiting && current_valid && !current_finished && current_fits
                   && !current_longer) begin
        step_take = take_ready && fifo_in_ready;
      end
    end
  end

  // Pick the byte count from the per-channel sums of the fit check, so no adder follows the pick
  always_comb begin
    pop = '0;
    step_record = head[0].record;
    step_bytes_after = bytes_after[0][RECORD_BYTES_W-1:0];
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      if (step_channel == CAN_CH_W'(channel)) begin
        pop[channel] = step_drop || step_take;
        step_record = head[channel].record;
        step_bytes_after = bytes_after[channel][RECORD_BYTES_W-1:0];
      end
    end
  end

  assign take_valid = step_take;
  assign take_record = step_record;
  assign drop_valid = step_drop;
  assign drop_data.record = step_record;
  assign drop_data.stream = stream;
  assign drop_data.channel = step_channel;

  // Request snapshots first, then one pop per record taken or dropped
  always_comb begin
    fifo_in_valid = 1'b0;
    fifo_in_data.op = QOP_POP;
    fifo_in_data.queue_index = {stream, step_channel};
    fifo_in_data.record = step_record.handle;
    if (state == SEL_SNAPSHOT) begin
      fifo_in_valid = 1'b1;
      fifo_in_data.op = QOP_SNAPSHOT;
      fifo_in_data.queue_index = {stream, snapshot_index};
    end else if (step_drop || step_take) begin
      fifo_in_valid = 1'b1;
    end
  end

  kgw_fifo #(
    .WIDTH($bits(queue_request_t)),
    .DEPTH(4)
  ) u_request_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fifo_in_valid),
    .in_ready(fifo_in_ready),
    .in_data(fifo_in_data),
    .out_valid(request_valid),
    .out_ready(request_ready),
    .out_data(request),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Step through the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEL_IDLE;
      phase <= PHASE_AGING;
      snapshot_index <= '0;
      blocked <= '0;
      visiting <= 1'b0;
      last_take_valid <= 1'b0;
      selected_count <= '0;
      selected_bytes <= '0;
    end else begin
      unique case (state)
        SEL_IDLE: begin
          if (start) begin
            state <= SEL_CONFIG;
          end
        end

        SEL_CONFIG: begin
          snapshot_index <= '0;
          phase <= PHASE_AGING;
          blocked <= '0;
          visiting <= 1'b0;
          last_take_valid <= 1'b0;
          selected_count <= '0;
          selected_bytes <= '0;
          state <= (config_data.port_mask == '0) ? SEL_IDLE : SEL_SNAPSHOT;
        end

        SEL_SNAPSHOT: begin
          if (fifo_in_ready) begin
            snapshot_index <= snapshot_index + 1'b1;
            if (snapshot_index == CAN_CH_W'(NUM_CAN - 1)) begin
              state <= SEL_SELECT;
            end
          end
        end

        SEL_SELECT: begin
          if (step_take) begin
            selected_count <= selected_count + 1'b1;
            selected_bytes <= step_bytes_after;
          end

          if (!any_expired) begin
            if (phase == PHASE_AGING) begin
              if (&resolved) begin
                if (!(|candidate)) begin
                  phase <= PHASE_DRR;
                  visiting <= 1'b0;
                end else if (!oldest_fits) begin
                  blocked[oldest_channel] <= 1'b1;
                end
              end
            end else if (select_end) begin
              state <= SEL_WRITEBACK;
            end else if (current_finished) begin
              visiting <= 1'b0;
            end else if (current_valid) begin
              if (!visiting) begin
                if (!current_fits) begin
                  blocked[current] <= 1'b1;
                end else begin
                  visiting <= 1'b1;
                end
              end else if (current_longer) begin
                visiting <= 1'b0;
              end else if (!current_fits) begin
                blocked[current] <= 1'b1;
              end else if (step_take) begin
                last_take_valid <= 1'b1;
                last_take_channel <= current;
              end
            end
          end
        end

        SEL_WRITEBACK: begin
          state <= SEL_WAIT_BUILD;
        end

        SEL_WAIT_BUILD: begin
          if (build_done) begin
            state <= SEL_IDLE;
          end
        end

        default: begin
          state <= SEL_IDLE;
        end
      endcase
    end
  end

  // Move the round on after a visit ends
  always_ff @(posedge clk) begin
    if (state == SEL_CONFIG) begin
      current <= drr_rdata.pointer;
    end else if (state == SEL_SELECT && phase == PHASE_DRR && !any_expired && !select_end) begin
      if (current_finished) begin
        current <= next_channel;
      end else if (current_valid && visiting && current_longer) begin
        current <= next_channel;
      end
    end
  end

  // Update deficits and the round pointer, zeroing a queue left empty
  always_ff @(posedge clk) begin
    if (state == SEL_CONFIG) begin
      pointer <= drr_rdata.pointer;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        deficit[channel] <= drr_rdata.deficit[channel];
      end
    end else if (state == SEL_SELECT && phase == PHASE_DRR && !any_expired) begin
      if (select_end) begin
        for (int channel = 0; channel < NUM_CAN; channel++) begin
          if (empty[channel]) begin
            deficit[channel] <= '0;
          end
        end
        if (last_take_valid) begin
          pointer <= (last_take_channel == CAN_CH_W'(NUM_CAN - 1)) ? '0
                                                                    : last_take_channel + 1'b1;
        end
      end else if (current_valid && !current_finished) begin
        if (!visiting && current_fits) begin
          deficit[current] <= current_deficit + DEFICIT_W'(current_quantum);
        end else if (step_take) begin
          deficit[current] <= current_deficit - DEFICIT_W'(current_length);
        end
      end
    end
  end

  // Latch the slot
  always_ff @(posedge clk) begin
    if (start) begin
      stream <= fire_data[pick_port_q].stream;
      container_time <= fire_data[pick_port_q].container_time;
      restart_count <= fire_data[pick_port_q].restart_count;
    end
  end

  assign build_start = (state == SEL_CONFIG) && (config_data.port_mask != '0);
  assign build_now = monotonic_ns;
  assign max_age = config_data.max_age;
  assign aging_threshold = config_data.aging_threshold;
  assign flush = (state == SEL_WRITEBACK);
  assign snapshot_hold = (state == SEL_SNAPSHOT);

  assign container_start = build_start;
  assign container_info.restart_count = restart_count;
  assign container_info.stream = stream;
  assign container_info.container_time = container_time;
  assign container_info.port_mask = config_data.port_mask;
  assign container_info.tc = config_data.tc;
  assign container_info.pcp = config_data.pcp;
  assign container_info.vid = config_data.vid;
  assign container_info.destination = config_data.destination;
  assign selection_done = select_end;

endmodule
