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

  // Refill arithmetic
  // Caps and costs are whole bytes, and their lower 16 bits are zero.
  localparam int unsigned NUM_BUCKETS = 2;
  localparam int unsigned COMMITTED = 0;
  localparam int unsigned EXCESS = 1;
  localparam int unsigned NUM_RATE_PARTS = 2;
  localparam int unsigned RATE_PART_W = RATE_W / NUM_RATE_PARTS;
  localparam int unsigned NUM_ELAPSED_PARTS = 4;
  localparam int unsigned ELAPSED_PART_W = TIME_W / NUM_ELAPSED_PARTS;
  localparam int unsigned HALF_PARTS = NUM_ELAPSED_PARTS / 2;
  localparam int unsigned ELAPSED_LOW_W = TIME_W / 2;
  localparam int unsigned PART_W = RATE_PART_W + ELAPSED_PART_W;
  localparam int unsigned HALF_W = RATE_W + ELAPSED_LOW_W;
  localparam int unsigned FRACTION_W = TOKEN_FRACTION_W;
  localparam int unsigned WHOLE_W = TOKEN_W - FRACTION_W;
  localparam int unsigned DIFFERENCE_W = WHOLE_W + 2;

  op_t admit;
  op_t stage1;
  op_t stage2;
  op_t stage3;
  // The cost is used up by the third stage
  /* verilator lint_off UNUSEDSIGNAL */
  op_t stage4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hazard;
  logic walk_due;
  logic walk_admit;
  logic [3:0] walk_timer;
  logic [7:0] walk_index;
  logic grant_table;
  logic grant_frame;

  meter_state_t ram_state;
  meter_state_t selected;
  logic retired_hit;
  logic result_hit;
  meter_state_t state2;
  meter_state_t state3;
  meter_state_t state4;
  meter_state_t result_state;
  meter_state_t retired_state;
  time_t stamp2;
  time_t stamp3;
  time_t stamp4;
  time_t since2;
  time_t last2;
  time_t now2;

  logic [RATE_W-1:0] rate2[NUM_BUCKETS];
  logic [BURST_W-1:0] burst2[NUM_BUCKETS];
  logic [TOKEN_W-1:0] tokens3[NUM_BUCKETS];
  logic [TOKEN_W-1:0] tokens4[NUM_BUCKETS];
  logic [WHOLE_W-1:0] cost_whole3;
  logic [PART_W-1:0] parts3[NUM_BUCKETS][NUM_ELAPSED_PARTS][NUM_RATE_PARTS];
  logic [WHOLE_W-1:0] cap3[NUM_BUCKETS];
  logic [WHOLE_W-1:0] cap4[NUM_BUCKETS];
  logic [HALF_W-1:0] low_product4[NUM_BUCKETS];
  logic [HALF_W-1:0] high_product4[NUM_BUCKETS];
  logic [FRACTION_W-1:0] fraction4[NUM_BUCKETS];
  logic fraction_carry4[NUM_BUCKETS];
  logic [DIFFERENCE_W-1:0] to_cap4[NUM_BUCKETS];
  logic [DIFFERENCE_W-1:0] to_cost4[NUM_BUCKETS];
  logic [DIFFERENCE_W-1:0] cap_less_cost4[NUM_BUCKETS];

  logic [NUM_BUCKETS-1:0] covers;
  logic [TOKEN_W-1:0] level[NUM_BUCKETS];
  logic [TOKEN_W-1:0] charged[NUM_BUCKETS];
  color_e color;

  // Refuse an index still being computed
  // The write stage and the last write are forwarded instead.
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

  // Refresh one meter every period
  // The walk keeps an idle bucket from seeing a wrapped time.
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

  // Compare the admitted index with the stages it will meet a clock ahead
  // The forwarding select then starts from a register, because it fans out to the whole state in
  // front of the elapsed-time subtract.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_hit <= 1'b0;
      retired_hit <= 1'b0;
    end else begin
      result_hit <= stage3.valid && stage3.op != METER_OP_READ && stage3.index == admit.index;
      retired_hit <= stage4.valid && stage4.op != METER_OP_READ && stage4.index == admit.index;
    end
  end

  // Pick the newest state of the meter
  always_comb begin
    selected = ram_state;
    if (retired_hit) begin
      selected = retired_state;
    end
    if (result_hit) begin
      selected = result_state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1.valid <= 1'b0;
      stage2.valid <= 1'b0;
      stage3.valid <= 1'b0;
      stage4.valid <= 1'b0;
    end else begin
      stage1.valid <= admit.valid;
      stage2.valid <= stage1.valid;
      stage3.valid <= stage2.valid;
      stage4.valid <= stage3.valid;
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
    retired_state <= result_state;
  end

  // Measure the elapsed time, taking a negative one as zero
  // The difference is registered whole. Its sign picks the stamp and clears the partial products
  // as they are registered, so that it drives no select behind the carry chain or in front of the
  // multipliers.
  always_ff @(posedge clk) begin
    state2 <= selected;
    since2 <= now - selected.last;
    last2 <= selected.last;
    now2 <= now;
  end

  assign stamp2 = !since2[TIME_W-1] ? now2 : last2;

  // Split the state by bucket
  assign rate2[COMMITTED] = state2.rates.cir;
  assign rate2[EXCESS] = state2.rates.eir;
  assign burst2[COMMITTED] = state2.rates.cbs;
  assign burst2[EXCESS] = state2.rates.ebs;
  assign tokens3[COMMITTED] = state3.committed;
  assign tokens3[EXCESS] = state3.excess;
  assign tokens4[COMMITTED] = state4.committed;
  assign tokens4[EXCESS] = state4.excess;
  assign cost_whole3 = stage3.cost[TOKEN_W-1:FRACTION_W];

  always_ff @(posedge clk) begin
    state3 <= state2;
    stamp3 <= stamp2;
    state4 <= state3;
    stamp4 <= stamp3;
  end

  // The refill is split so that no stage ends in a carry chain longer than a half product. The
  // third stage forms the partial products, the fourth sums them by elapsed half and takes the
  // bucket's distances to its cap and to the cost, and the last adds the gain to each of them.
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_bucket
    logic [WHOLE_W:0] gain_whole;
    logic gain_over;
    logic [WHOLE_W-1:0] refill;
    logic [DIFFERENCE_W-1:0] to_cap;
    logic [DIFFERENCE_W-1:0] to_cost;
    logic full;

    // Form the eight partial products
    always_ff @(posedge clk) begin
      for (int elapsed_part = 0; elapsed_part < NUM_ELAPSED_PARTS; elapsed_part++) begin
        for (int rate_part = 0; rate_part < NUM_RATE_PARTS; rate_part++) begin
          parts3[bucket][elapsed_part][rate_part]
              <= since2[TIME_W-1] ? '0
                 : PART_W'(since2[elapsed_part*ELAPSED_PART_W+:ELAPSED_PART_W])
                   * PART_W'(rate2[bucket][rate_part*RATE_PART_W+:RATE_PART_W]);
        end
      end
      cap3[bucket] <= scale_bytes_whole(burst2[bucket]);
    end

    // Sum the products of each elapsed half, add the fraction bits, and take the whole-byte
    // distances to the cap and to the cost
    always_ff @(posedge clk) begin
      logic [HALF_W-1:0] low_product;
      logic [HALF_W-1:0] high_product;
      low_product = '0;
      high_product = '0;
      for (int elapsed_part = 0; elapsed_part < HALF_PARTS; elapsed_part++) begin
        for (int rate_part = 0; rate_part < NUM_RATE_PARTS; rate_part++) begin
          low_product = low_product + (HALF_W'(parts3[bucket][elapsed_part][rate_part])
                                       << (elapsed_part * ELAPSED_PART_W + rate_part * RATE_PART_W));
          high_product = high_product + (HALF_W'(parts3[bucket][elapsed_part+HALF_PARTS][rate_part])
                                         << (elapsed_part * ELAPSED_PART_W + rate_part * RATE_PART_W));
        end
      end
      low_product4[bucket] <= low_product;
      high_product4[bucket] <= high_product;
      {fraction_carry4[bucket], fraction4[bucket]} <= (FRACTION_W + 1)'(tokens3[bucket][FRACTION_W-1:0])
                                                      + (FRACTION_W + 1)'(low_product[FRACTION_W-1:0]);
      to_cap4[bucket] <= DIFFERENCE_W'(tokens3[bucket][TOKEN_W-1:FRACTION_W]) - DIFFERENCE_W'(cap3[bucket]);
      to_cost4[bucket] <= DIFFERENCE_W'(tokens3[bucket][TOKEN_W-1:FRACTION_W]) - DIFFERENCE_W'(cost_whole3);
      cap_less_cost4[bucket] <= DIFFERENCE_W'(cap3[bucket]) - DIFFERENCE_W'(cost_whole3);
      cap4[bucket] <= cap3[bucket];
    end

    // A gain of 2^42 or more fills any bucket, so only its bits 41:16 are added
    assign gain_whole = (WHOLE_W + 1)'(low_product4[bucket][HALF_W-1:FRACTION_W])
                        + (WHOLE_W + 1)'(high_product4[bucket][WHOLE_W-1:0]);
    assign gain_over = gain_whole[WHOLE_W] || high_product4[bucket][HALF_W-1:WHOLE_W] != '0;

    // Add the gain above the fraction bits, with their carry
    assign refill = tokens4[bucket][TOKEN_W-1:FRACTION_W] + WHOLE_W'(low_product4[bucket][HALF_W-1:FRACTION_W])
                    + high_product4[bucket][WHOLE_W-1:0] + WHOLE_W'(fraction_carry4[bucket]);
    assign to_cap = to_cap4[bucket] + DIFFERENCE_W'(low_product4[bucket][HALF_W-1:FRACTION_W])
                    + DIFFERENCE_W'(high_product4[bucket][WHOLE_W-1:0]) + DIFFERENCE_W'(fraction_carry4[bucket]);
    assign to_cost = to_cost4[bucket] + DIFFERENCE_W'(low_product4[bucket][HALF_W-1:FRACTION_W])
                     + DIFFERENCE_W'(high_product4[bucket][WHOLE_W-1:0]) + DIFFERENCE_W'(fraction_carry4[bucket]);

    // Cap the bucket, and check and take the cost
    assign full = gain_over || !to_cap[DIFFERENCE_W-1];
    assign level[bucket] = full ? {cap4[bucket], FRACTION_W'(0)} : {refill, fraction4[bucket]};
    assign covers[bucket] = full ? !cap_less_cost4[bucket][DIFFERENCE_W-1] : !to_cost[DIFFERENCE_W-1];
    assign charged[bucket] = full ? {cap_less_cost4[bucket][WHOLE_W-1:0], FRACTION_W'(0)}
                                  : {to_cost[WHOLE_W-1:0], fraction4[bucket]};
  end

  // Color and charge
  always_comb begin
    color = COLOR_RED;
    if (covers[COMMITTED]) begin
      color = COLOR_GREEN;
    end else if (covers[EXCESS]) begin
      color = COLOR_YELLOW;
    end
    result_state = state4;
    result_state.committed = level[COMMITTED];
    result_state.excess = level[EXCESS];
    result_state.last = stamp4;
    if (stage4.op == METER_OP_FRAME && color == COLOR_GREEN) begin
      result_state.committed = charged[COMMITTED];
    end
    if (stage4.op == METER_OP_FRAME && color == COLOR_YELLOW) begin
      result_state.excess = charged[EXCESS];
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

  // Answer table reads one clock after the charge stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_resp_valid <= 1'b0;
    end else begin
      table_resp_valid <= stage4.valid && stage4.op == METER_OP_READ;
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

  // Flag frames in flight for the commit pause
  assign busy = (stage1.valid && stage1.op == METER_OP_FRAME) || (stage2.valid && stage2.op == METER_OP_FRAME)
                || (stage3.valid && stage3.op == METER_OP_FRAME) || (stage4.valid && stage4.op == METER_OP_FRAME);

endmodule
