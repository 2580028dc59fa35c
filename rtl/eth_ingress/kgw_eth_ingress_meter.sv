// Two-rate three-color flow meters

module kgw_eth_ingress_meter
  import kgw_pkg::*;
  import kgw_eth_ingress_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    hold,
  output logic                    busy,
  input  time_t                   now,

  // Init sweep
  input  logic                    sweep_valid,
  input  logic [STREAM_W-1:0]     sweep_index,

  // Frames from the verdict
  input  logic                    frame_valid,
  output logic                    frame_ready,
  input  logic                    frame_context,
  input  logic [7:0]              frame_meter,
  input  logic [FRAME_LEN_W-1:0]  frame_length,
  output logic                    result_valid,
  output logic                    result_context,
  output color_e                  result_color,

  // Table access
  input  logic                    table_valid,
  output logic                    table_ready,
  input  logic                    table_write,
  input  logic [7:0]              table_index,
  // Reserved entry bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [TABLE_DATA_W-1:0] table_data,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    table_resp_valid,
  output logic [TABLE_DATA_W-1:0] table_resp_data
);

  typedef struct packed {
    logic               valid;
    meter_op_e          op;
    logic [7:0]         index;
    logic               context_index;
    logic [TOKEN_W-1:0] cost;
    meter_config_t      written;
  } op_t;

  localparam int unsigned STATE_W = $bits(meter_state_t);

  op_t admit;
  op_t stage1;
  op_t stage2;
  op_t stage3;
  op_t stage4;
  logic hazard;
  logic walk_due;
  logic walk_admit;
  logic [3:0] walk_timer;
  logic [7:0] walk_index;
  logic grant_table;
  logic grant_frame;

  meter_state_t ram_state;
  meter_state_t selected;
  meter_state_t state2;
  meter_state_t state3;
  meter_state_t state4;
  meter_state_t result_state;
  meter_state_t retired_state;
  logic retired_valid;
  logic [7:0] retired_index;
  time_t stamp2;
  time_t stamp3;
  time_t stamp4;
  time_t elapsed2;
  logic [GAIN_W-1:0] committed_low3;
  logic [GAIN_W-1:0] committed_high3;
  logic [GAIN_W-1:0] excess_low3;
  logic [GAIN_W-1:0] excess_high3;
  logic [TOKEN_W-1:0] committed_cap3;
  logic [TOKEN_W-1:0] excess_cap3;
  logic [TOKEN_W:0] committed_sum4;
  logic [TOKEN_W:0] excess_sum4;
  logic [TOKEN_W-1:0] committed_cap4;
  logic [TOKEN_W-1:0] excess_cap4;
  logic [TOKEN_W-1:0] committed_level;
  logic [TOKEN_W-1:0] excess_level;
  color_e color;

  // Refuse an index still being computed, the write stage and the last write are forwarded
  function automatic logic same_index(input logic stage_valid, input logic [7:0] stage_index, input logic [7:0] index);
    return stage_valid && stage_index == index;
  endfunction

  always_comb begin
    admit = '0;
    grant_table = 1'b0;
    grant_frame = 1'b0;
    walk_admit = 1'b0;
    if (!sweep_valid) begin
      if (table_valid) begin
        admit.op = table_write ? METER_OP_WRITE : METER_OP_READ;
        admit.index = table_index;
        admit.written = '{
          cir: table_data[METER_CIR_LSB+:RATE_W],
          cbs: table_data[METER_CBS_LSB+:BURST_W],
          eir: table_data[METER_EIR_LSB+:RATE_W],
          ebs: table_data[METER_EBS_LSB+:BURST_W]
        };
        admit.valid = 1'b1;
      end else if (frame_valid && !hold) begin
        admit.op = METER_OP_FRAME;
        admit.index = frame_meter;
        admit.context_index = frame_context;
        admit.cost = scale_bytes(BURST_W'(frame_length));
        admit.valid = 1'b1;
      end else if (walk_due) begin
        admit.op = METER_OP_REFRESH;
        admit.index = walk_index;
        admit.valid = 1'b1;
      end
    end
    hazard = same_index(stage1.valid, stage1.index, admit.index) || same_index(stage2.valid, stage2.index, admit.index);
    if (hazard) begin
      admit.valid = 1'b0;
    end
    grant_table = admit.valid && (admit.op == METER_OP_READ || admit.op == METER_OP_WRITE);
    grant_frame = admit.valid && admit.op == METER_OP_FRAME;
    walk_admit = admit.valid && admit.op == METER_OP_REFRESH;
  end

  assign table_ready = grant_table;
  assign frame_ready = grant_frame;

  // Walker refreshes one meter every period so that idle buckets never see a wrapped time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_timer <= '0;
      walk_due <= 1'b0;
      walk_index <= '0;
    end else begin
      walk_timer <= walk_timer + 1'b1;
      if (walk_admit) begin
        walk_due <= 1'b0;
        walk_index <= walk_index + 1'b1;
      end else if (walk_timer == 4'(METER_WALK_PERIOD - 1) && !sweep_valid) begin
        walk_due <= 1'b1;
      end
    end
  end

  kgw_ram_1r1w #(
    .DEPTH(NUM_STREAMS),
    .WIDTH(STATE_W)
  ) u_state (
    .clk(clk),
    .rd_en(admit.valid),
    .rd_addr(admit.index),
    .rd_data(ram_state),
    .wr_en(sweep_valid || (stage4.valid && stage4.op != METER_OP_READ)),
    .wr_addr(sweep_valid ? sweep_index : stage4.index),
    .wr_data(sweep_valid ? '0 : result_state)
  );

  // Pick the newest state of the meter
  always_comb begin
    selected = ram_state;
    if (retired_valid && retired_index == stage1.index) begin
      selected = retired_state;
    end
    if (stage4.valid && stage4.op != METER_OP_READ && stage4.index == stage1.index) begin
      selected = result_state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1.valid <= 1'b0;
      stage2.valid <= 1'b0;
      stage3.valid <= 1'b0;
      stage4.valid <= 1'b0;
      retired_valid <= 1'b0;
    end else begin
      stage1.valid <= admit.valid;
      stage2.valid <= stage1.valid;
      stage3.valid <= stage2.valid;
      stage4.valid <= stage3.valid;
      retired_valid <= stage4.valid && stage4.op != METER_OP_READ;
    end
  end

  always_ff @(posedge clk) begin
    stage1.op <= admit.op;
    stage1.index <= admit.index;
    stage1.context_index <= admit.context_index;
    stage1.cost <= admit.cost;
    stage1.written <= admit.written;
    {stage2.op, stage2.index, stage2.context_index, stage2.cost, stage2.written} <=
        {stage1.op, stage1.index, stage1.context_index, stage1.cost, stage1.written};
    {stage3.op, stage3.index, stage3.context_index, stage3.cost, stage3.written} <=
        {stage2.op, stage2.index, stage2.context_index, stage2.cost, stage2.written};
    {stage4.op, stage4.index, stage4.context_index, stage4.cost, stage4.written} <=
        {stage3.op, stage3.index, stage3.context_index, stage3.cost, stage3.written};
    retired_index <= stage4.index;
    retired_state <= result_state;
  end

  // Measure elapsed time, a negative one counts as zero
  always_ff @(posedge clk) begin
    state2 <= selected;
    stamp2 <= time_reached(now, selected.last) ? now : selected.last;
    elapsed2 <= time_reached(now, selected.last) ? now - selected.last : '0;
  end

  // Form partial products of the refill
  always_ff @(posedge clk) begin
    state3 <= state2;
    stamp3 <= stamp2;
    committed_low3 <= GAIN_W'(state2.rates.cir) * GAIN_W'(elapsed2[15:0]);
    committed_high3 <= GAIN_W'(state2.rates.cir) * GAIN_W'(elapsed2[31:16]);
    excess_low3 <= GAIN_W'(state2.rates.eir) * GAIN_W'(elapsed2[15:0]);
    excess_high3 <= GAIN_W'(state2.rates.eir) * GAIN_W'(elapsed2[31:16]);
    committed_cap3 <= scale_bytes(state2.rates.cbs);
    excess_cap3 <= scale_bytes(state2.rates.ebs);
  end

  // Add the refill before the cap
  always_ff @(posedge clk) begin
    logic [GAIN_W:0] committed_gain;
    logic [GAIN_W:0] excess_gain;
    committed_gain = (GAIN_W + 1)'(committed_low3) + (GAIN_W + 1)'({committed_high3, 16'd0});
    excess_gain = (GAIN_W + 1)'(excess_low3) + (GAIN_W + 1)'({excess_high3, 16'd0});
    state4 <= state3;
    stamp4 <= stamp3;
    committed_cap4 <= committed_cap3;
    excess_cap4 <= excess_cap3;
    committed_sum4 <= (committed_gain >= (GAIN_W + 1)'(committed_cap3)) ? (TOKEN_W + 1)'(committed_cap3)
                    : (TOKEN_W + 1)'(state3.committed) + (TOKEN_W + 1)'(committed_gain);
    excess_sum4 <= (excess_gain >= (GAIN_W + 1)'(excess_cap3)) ? (TOKEN_W + 1)'(excess_cap3)
                 : (TOKEN_W + 1)'(state3.excess) + (TOKEN_W + 1)'(excess_gain);
  end

  // Cap, color and charge
  always_comb begin
    committed_level = (committed_sum4 > (TOKEN_W + 1)'(committed_cap4)) ? committed_cap4 : committed_sum4[TOKEN_W-1:0];
    excess_level = (excess_sum4 > (TOKEN_W + 1)'(excess_cap4)) ? excess_cap4 : excess_sum4[TOKEN_W-1:0];
    color = COLOR_RED;
    if (committed_level >= stage4.cost) begin
      color = COLOR_GREEN;
    end else if (excess_level >= stage4.cost) begin
      color = COLOR_YELLOW;
    end
    result_state = state4;
    result_state.committed = committed_level;
    result_state.excess = excess_level;
    result_state.last = stamp4;
    if (stage4.op == METER_OP_FRAME && color == COLOR_GREEN) begin
      result_state.committed = committed_level - stage4.cost;
    end
    if (stage4.op == METER_OP_FRAME && color == COLOR_YELLOW) begin
      result_state.excess = excess_level - stage4.cost;
    end
    if (stage4.op == METER_OP_WRITE) begin
      result_state.rates = stage4.written;
      result_state.committed = scale_bytes(stage4.written.cbs);
      result_state.excess = scale_bytes(stage4.written.ebs);
    end
  end

  assign result_valid = stage4.valid && stage4.op == METER_OP_FRAME;
  assign result_context = stage4.context_index;
  assign result_color = color;

  // Table answers one clock after the charge stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_resp_valid <= 1'b0;
    end else begin
      table_resp_valid <= stage4.valid && (stage4.op == METER_OP_READ || stage4.op == METER_OP_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    table_resp_data <= '0;
    if (stage4.op == METER_OP_READ) begin
      table_resp_data[METER_CIR_LSB+:RATE_W] <= state4.rates.cir;
      table_resp_data[METER_CBS_LSB+:BURST_W] <= state4.rates.cbs;
      table_resp_data[METER_EIR_LSB+:RATE_W] <= state4.rates.eir;
      table_resp_data[METER_EBS_LSB+:BURST_W] <= state4.rates.ebs;
    end
  end

  // Frames in flight, for the commit pause
  assign busy = (stage1.valid && stage1.op == METER_OP_FRAME) || (stage2.valid && stage2.op == METER_OP_FRAME)
                || (stage3.valid && stage3.op == METER_OP_FRAME) || (stage4.valid && stage4.op == METER_OP_FRAME);

endmodule
