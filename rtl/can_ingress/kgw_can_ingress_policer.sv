// CAN ingress token buckets

module kgw_can_ingress_policer
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // Init sweep of the profiles and of the masked and default buckets
  input  logic                          init_active,
  input  logic [SLOT_W-1:0]             init_slot,
  input  time_t                         now,

  // Third stage from the rule lookup
  input  op_t                           s3_op,
  input  action_t                       s3_action,
  input  logic [BUCKET_W-1:0]           s3_bucket,
  input  logic                          s3_bucket_op,
  input  logic                          s3_has_dest,
  input  logic [NUM_CAN-1:0]            s3_forward,
  input  logic [TABLE_DATA_W-1:0]       write_entry,

  // Profile as a table read sees it, in the fourth stage
  output logic                          s4_profile_read,
  output logic [TABLE_DATA_W-1:0]       s4_read_entry,

  // Last stage
  output logic                          s8_table_done,
  output logic                          verdict_push,
  output verdict_t                      verdict_data
);

  localparam int unsigned HISTORY = 4;
  localparam int unsigned SUM_W = TOKEN_W + 2;
  localparam int unsigned NUM_ELAPSED_PARTS = 4;
  localparam int unsigned ELAPSED_PART_W = TIME_W / NUM_ELAPSED_PARTS;
  localparam int unsigned NUM_RATE_PARTS = 2;
  localparam int unsigned RATE_PART_W = RATE_W / NUM_RATE_PARTS;
  localparam int unsigned PRODUCT_W = ELAPSED_PART_W + RATE_PART_W;

  typedef struct packed {
    op_t                 op;
    logic [BUCKET_W-1:0] bucket;
    logic                has_dest;
    action_t             action;
    logic [NUM_CAN-1:0]  forward;
  } carry_t;

  // Bucket write, kept for forwarding
  typedef struct packed {
    logic                write;
    logic [BUCKET_W-1:0] bucket;
    bucket_t             value;
  } update_t;

  profile_t profile_rdata;
  profile_t profile_wdata;
  logic profile_rd_en;
  logic [PROFILE_W-1:0] profile_rd_addr;
  logic profile_wr_en;
  logic [PROFILE_W-1:0] profile_wr_addr;

  bucket_t bucket_rdata;
  logic bucket_wr_en;
  logic [BUCKET_W-1:0] bucket_wr_addr;
  bucket_t bucket_wdata;

  // Stage registers
  carry_t s4;
  carry_t s5;
  carry_t s6;
  carry_t s7;
  logic s8_valid;
  op_kind_e s8_kind;
  can_ch_t s8_channel;
  intake_frame_t s8_frame;
  logic s8_has_dest;
  logic s8_stream_valid;
  stream_t s8_stream;
  logic [NUM_CAN-1:0] s8_forward;
  logic s5_write;
  logic s6_write;
  logic s7_write;
  logic s5_unlimited;
  logic s6_unlimited;
  logic s7_unlimited;
  time_t s5_last;
  time_t s5_last_in;
  time_t s5_difference;
  logic s5_ahead;
  time_t s6_last;
  time_t s7_last;
  time_t s5_elapsed;
  logic [TOKEN_W-1:0] s5_tokens;
  logic [TOKEN_W-1:0] s6_tokens;
  logic [TOKEN_W-1:0] s7_tokens_in;
  logic [RATE_W-1:0] s5_rate;
  logic [BURST_W-1:0] s5_burst;
  logic [RECORD_LEN_W-1:0] s5_bytes;
  logic [PRODUCT_W-1:0] s6_products[NUM_ELAPSED_PARTS][NUM_RATE_PARTS];
  logic [SCALED_BURST_W-1:0] s6_burst_scaled;
  logic [SCALED_COST_W-1:0] s6_cost_scaled;
  logic [TOKEN_W-1:0] s7_gain;
  logic s7_gain_over;
  logic [TOKEN_W-1:0] s7_cap;
  logic [SUM_W-1:0] s7_gain_less_cap;
  logic [SUM_W-1:0] s7_gain_less_cost;
  logic [SUM_W-1:0] s7_cap_minus_cost;
  update_t s8_update;
  logic s8_pass;
  update_t [HISTORY:1] history;

  // Fourth stage
  logic s4_bucket_op;
  logic [4:0] s3_last_hit;
  logic [4:0] s4_last_hit;
  logic s4_write;
  time_t s4_last_in;
  time_t s4_difference;
  time_t [5:0] s4_sources;
  time_t [5:0] s4_differences;
  logic [5:0] s4_source_select;
  logic [RECORD_LEN_W-1:0] s4_bytes;

  // Sixth stage
  logic [GAIN_W-1:0] s6_gain_full;
  logic [SUM_W-1:0] s6_gain_sum;
  logic [SUM_W-1:0] s6_gain_less_cap;
  logic [SUM_W-1:0] s6_gain_less_cost;
  logic [TOKEN_W-1:0] s6_cap;
  logic [TOKEN_W-1:0] s6_cost;
  logic [HISTORY:0] s6_forward_hit;
  logic [HISTORY:0] s6_newest_hit;
  logic [TOKEN_W-1:0] s6_tokens_older;

  // Seventh stage
  logic s7_pass;
  logic [TOKEN_W-1:0] s7_tokens_out;

  // Profile RAM, cleared by the sweep with profile 0 unlimited
  always_comb begin
    profile_rd_en = s3_op.valid
                    && (s3_bucket_op || (s3_op.kind == OP_READ && s3_op.target == TARGET_POLICER));
    profile_rd_addr = (s3_op.kind == OP_READ) ? s3_op.index[PROFILE_W-1:0] : s3_action.profile;
    if (init_active) begin
      profile_wr_en = init_slot < SLOT_W'(NUM_PROFILES);
      profile_wr_addr = init_slot[PROFILE_W-1:0];
      profile_wdata = '0;
      profile_wdata.unlimited = init_slot == '0;
    end else begin
      profile_wr_en = s3_op.valid && s3_op.kind == OP_WRITE && s3_op.target == TARGET_POLICER;
      profile_wr_addr = s3_op.index[PROFILE_W-1:0];
      profile_wdata = entry_profile(write_entry);
    end
  end

  kgw_ram_1r1w #(
    .DEPTH(NUM_PROFILES),
    .WIDTH($bits(profile_t))
  ) u_profiles (
    .clk(clk),
    .rd_en(profile_rd_en),
    .rd_addr(profile_rd_addr),
    .rd_data(profile_rdata),
    .wr_en(profile_wr_en),
    .wr_addr(profile_wr_addr),
    .wr_data(profile_wdata)
  );

  // Bucket RAM, masked and default buckets emptied by the sweep
  always_comb begin
    if (init_active) begin
      bucket_wr_en = init_slot < SLOT_W'(NUM_BUCKETS - NUM_EXACT);
      bucket_wr_addr = MASKED_BASE + BUCKET_W'(init_slot);
      bucket_wdata = '{tokens: '0, last: now};
    end else begin
      bucket_wr_en = s8_update.write;
      bucket_wr_addr = s8_update.bucket;
      bucket_wdata = s8_update.value;
    end
  end

  kgw_ram_1r1w #(
    .DEPTH(NUM_BUCKETS),
    .WIDTH($bits(bucket_t))
  ) u_buckets (
    .clk(clk),
    .rd_en(s3_op.valid && s3_bucket_op),
    .rd_addr(s3_bucket),
    .rd_data(bucket_rdata),
    .wr_en(bucket_wr_en),
    .wr_addr(bucket_wr_addr),
    .wr_data(bucket_wdata)
  );

  // Stage 3 to 4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4.op.valid <= 1'b0;
    end else begin
      s4.op.valid <= s3_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    s4.op.kind <= s3_op.kind;
    s4.op.target <= s3_op.target;
    s4.op.index <= s3_op.index;
    s4.op.channel <= s3_op.channel;
    s4.op.frame <= s3_op.frame;
    s4.op.op_time <= s3_op.op_time;
    s4.bucket <= s3_bucket;
    s4_bucket_op <= s3_op.valid && s3_bucket_op;
    s4.has_dest <= s3_has_dest;
    s4.action <= s3_action;
    s4.forward <= s3_forward;
  end

  // Match the third stage's bucket against the writes that the fourth stage will see, newest
  // first, so the fourth stage selects the forwarded time by registered one-hot flags
  always_comb begin
    s3_last_hit[0] = s4.op.valid && s4_write && s4.bucket == s3_bucket;
    s3_last_hit[1] = s5.op.valid && s5_write && s5.bucket == s3_bucket && !s3_last_hit[0];
    s3_last_hit[2] = s6.op.valid && s6_write && s6.bucket == s3_bucket && (s3_last_hit[1:0] == '0);
    s3_last_hit[3] = s7.op.valid && s7_write && s7.bucket == s3_bucket && (s3_last_hit[2:0] == '0);
    s3_last_hit[4] = s8_update.write && s8_update.bucket == s3_bucket && (s3_last_hit[3:0] == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_last_hit <= '0;
    end else begin
      s4_last_hit <= s3_last_hit;
    end
  end

  assign s4_profile_read = s4.op.valid && s4.op.kind == OP_READ && s4.op.target == TARGET_POLICER;
  assign s4_read_entry = profile_entry(profile_rdata);

  // An unlimited frame leaves its bucket alone
  assign s4_write = s4_bucket_op && !(s4.op.kind == OP_FRAME && profile_rdata.unlimited);

  // Take the newest last-update time of this bucket still in flight
  // The difference to the stamp is formed for every source and selected afterwards, to keep the
  // one-hot select off the subtraction.
  always_comb begin
    s4_sources[0] = bucket_rdata.last;
    s4_sources[1] = s5_last;
    s4_sources[2] = s6_last;
    s4_sources[3] = s7_last;
    s4_sources[4] = s8_update.value.last;
    s4_sources[5] = history[1].value.last;
    s4_source_select = {s4_last_hit, s4_last_hit == '0};
    s4_last_in = '0;
    s4_difference = '0;
    for (int source = 0; source < 6; source++) begin
      s4_differences[source] = s4.op.op_time - s4_sources[source];
      s4_last_in = s4_last_in | ({TIME_W{s4_source_select[source]}} & s4_sources[source]);
      s4_difference = s4_difference | ({TIME_W{s4_source_select[source]}} & s4_differences[source]);
    end
  end

  assign s4_bytes = record_bytes(s4.op.frame.header.dlc, s4.op.frame.header.fdf);

  // Stage 4 to 5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5.op.valid <= 1'b0;
      s5_write <= 1'b0;
    end else begin
      s5.op.valid <= s4.op.valid;
      s5_write <= s4.op.valid && s4_write;
    end
  end

  always_ff @(posedge clk) begin
    s5.op.kind <= s4.op.kind;
    s5.op.target <= s4.op.target;
    s5.op.index <= s4.op.index;
    s5.op.channel <= s4.op.channel;
    s5.op.frame <= s4.op.frame;
    s5.op.op_time <= s4.op.op_time;
    s5.bucket <= s4.bucket;
    s5.has_dest <= s4.has_dest;
    s5.action <= s4.action;
    s5.forward <= s4.forward;
    s5_unlimited <= profile_rdata.unlimited;
    s5_last_in <= s4_last_in;
    s5_difference <= s4_difference;
    s5_tokens <= bucket_rdata.tokens;
    s5_rate <= profile_rdata.rate;
    s5_burst <= profile_rdata.burst;
    s5_bytes <= s4_bytes;
  end

  // A stamp older than the last update counts as no elapsed time
  // The sign is taken from the registered difference, so that it does not drive the wide
  // selects at the end of the read stage's carry chain.
  assign s5_ahead = !s5_difference[TIME_W-1];
  assign s5_elapsed = s5_ahead ? s5_difference : '0;
  assign s5_last = (s5.op.kind == OP_WRITE || s5_ahead) ? s5.op.op_time : s5_last_in;

  // Stage 5 to 6 with partial products and scaled limits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6.op.valid <= 1'b0;
      s6_write <= 1'b0;
    end else begin
      s6.op.valid <= s5.op.valid;
      s6_write <= s5.op.valid && s5_write;
    end
  end

  always_ff @(posedge clk) begin
    s6.op.kind <= s5.op.kind;
    s6.op.target <= s5.op.target;
    s6.op.index <= s5.op.index;
    s6.op.channel <= s5.op.channel;
    s6.op.frame <= s5.op.frame;
    s6.op.op_time <= s5.op.op_time;
    s6.bucket <= s5.bucket;
    s6.has_dest <= s5.has_dest;
    s6.action <= s5.action;
    s6.forward <= s5.forward;
    s6_unlimited <= s5_unlimited;
    s6_last <= s5_last;
    s6_tokens <= s5_tokens;
    for (int elapsed_part = 0; elapsed_part < NUM_ELAPSED_PARTS; elapsed_part++) begin
      for (int rate_part = 0; rate_part < NUM_RATE_PARTS; rate_part++) begin
        s6_products[elapsed_part][rate_part]
            <= PRODUCT_W'(s5_elapsed[elapsed_part*ELAPSED_PART_W+:ELAPSED_PART_W])
               * PRODUCT_W'(s5_rate[rate_part*RATE_PART_W+:RATE_PART_W]);
      end
    end
    s6_burst_scaled <= burst_thousands(s5_burst);
    s6_cost_scaled <= cost_thousands(s5_bytes);
  end

  // Place the partial products at their weights
  always_comb begin
    s6_gain_full = '0;
    s6_gain_sum = '0;
    for (int elapsed_part = 0; elapsed_part < NUM_ELAPSED_PARTS; elapsed_part++) begin
      for (int rate_part = 0; rate_part < NUM_RATE_PARTS; rate_part++) begin
        s6_gain_full = s6_gain_full + (GAIN_W'(s6_products[elapsed_part][rate_part])
                                       << (elapsed_part * ELAPSED_PART_W + rate_part * RATE_PART_W));
        s6_gain_sum = s6_gain_sum + (SUM_W'(s6_products[elapsed_part][rate_part])
                                     << (elapsed_part * ELAPSED_PART_W + rate_part * RATE_PART_W));
      end
    end
  end

  assign s6_cap = {s6_burst_scaled, 16'd0};
  assign s6_cost = {{(TOKEN_W - SCALED_COST_W - 16) {1'b0}}, s6_cost_scaled, 16'd0};

  // Subtract the cap and the cost from the gain here, each in its own sum of the products, so
  // that the seventh stage adds only two operands in its loop through the forwarded tokens.
  // These differences are exact whenever the gain is below 2^42, and a larger gain fills the
  // bucket without them.
  assign s6_gain_less_cap = s6_gain_sum - SUM_W'(s6_cap);
  assign s6_gain_less_cost = s6_gain_sum - SUM_W'(s6_cost);

  // Match the bucket against the writes the seventh stage will see
  always_comb begin
    s6_forward_hit[0] = s7_write && s7.bucket == s6.bucket;
    s6_forward_hit[1] = s8_update.write && s8_update.bucket == s6.bucket;
    for (int age = 2; age <= HISTORY; age++) begin
      s6_forward_hit[age] = history[age-1].write && history[age-1].bucket == s6.bucket;
    end
  end

  // Keep only the newest hit, so the seventh stage selects with a one-hot AND-OR
  always_comb begin
    for (int age = 0; age <= HISTORY; age++) begin
      s6_newest_hit[age] = s6_forward_hit[age]
                           && ((s6_forward_hit & ((HISTORY + 1)'(1) << age) - 1'b1) == '0);
    end
  end

  // Take the tokens of an older write a stage early
  // The writes of age 1 and older are already known here, so only the write of the seventh
  // stage itself is picked in its loop.
  always_comb begin
    s6_tokens_older = (s6_newest_hit == '0) ? s6_tokens : '0;
    s6_tokens_older = s6_tokens_older | ({TOKEN_W{s6_newest_hit[1]}} & s8_update.value.tokens);
    for (int age = 2; age <= HISTORY; age++) begin
      s6_tokens_older = s6_tokens_older
                        | ({TOKEN_W{s6_newest_hit[age]}} & history[age-1].value.tokens);
    end
  end

  // Stage 6 to 7
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7.op.valid <= 1'b0;
      s7_write <= 1'b0;
    end else begin
      s7.op.valid <= s6.op.valid;
      s7_write <= s6.op.valid && s6_write;
    end
  end

  always_ff @(posedge clk) begin
    s7.op.kind <= s6.op.kind;
    s7.op.target <= s6.op.target;
    s7.op.index <= s6.op.index;
    s7.op.channel <= s6.op.channel;
    s7.op.frame <= s6.op.frame;
    s7.op.op_time <= s6.op.op_time;
    s7.bucket <= s6.bucket;
    s7.has_dest <= s6.has_dest;
    s7.action <= s6.action;
    s7.forward <= s6.forward;
    s7_unlimited <= s6_unlimited;
    s7_last <= s6_last;
    s7_tokens_in <= s6_newest_hit[0] ? s7_tokens_out : s6_tokens_older;
    s7_gain <= s6_gain_full[TOKEN_W-1:0];
    s7_gain_over <= s6_gain_full[GAIN_W-1:TOKEN_W] != '0;
    s7_cap <= s6_cap;
    s7_gain_less_cap <= s6_gain_less_cap;
    s7_gain_less_cost <= s6_gain_less_cost;
    s7_cap_minus_cost <= SUM_W'(s6_cap) - SUM_W'(s6_cost);
  end

  // Refill to the cap, then take the frame's cost if it fits
  // The tokens come from a register that takes this stage's own result when the next operation
  // uses the same bucket, so the forwarding select sits at the end of the back-to-back loop, in
  // front of a register, and not ahead of its carry chains.
  // Add with the upper half formed for both carries, to halve the carry chain
  function automatic logic [SUM_W-1:0] split_sum(input logic [SUM_W-1:0] left, input logic [SUM_W-1:0] right);
    localparam int unsigned LOW_W = SUM_W / 2;
    logic [LOW_W:0] low;
    logic [SUM_W-LOW_W-1:0] high_plain;
    logic [SUM_W-LOW_W-1:0] high_carried;
    low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
    high_plain = left[SUM_W-1:LOW_W] + right[SUM_W-1:LOW_W];
    high_carried = left[SUM_W-1:LOW_W] + right[SUM_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_carried : high_plain, low[LOW_W-1:0]};
  endfunction

  function automatic logic [TOKEN_W:0] refill(input logic [TOKEN_W-1:0] tokens_in,
                                              input op_kind_e kind,
                                              input logic [TOKEN_W-1:0] gain,
                                              input logic gain_over,
                                              input logic [TOKEN_W-1:0] cap,
                                              input logic [SUM_W-1:0] gain_less_cap,
                                              input logic [SUM_W-1:0] gain_less_cost,
                                              input logic [SUM_W-1:0] cap_minus_cost);
    logic [TOKEN_W-1:0] sum;
    logic [SUM_W-1:0] over_cap;
    logic [SUM_W-1:0] after_cost;
    logic full;
    logic pass;
    logic [TOKEN_W-1:0] capped;
    logic [TOKEN_W-1:0] tokens_out;
    sum = TOKEN_W'(split_sum(SUM_W'(tokens_in), SUM_W'(gain)));
    over_cap = split_sum(SUM_W'(tokens_in), gain_less_cap);
    after_cost = split_sum(SUM_W'(tokens_in), gain_less_cost);
    full = gain_over || !over_cap[SUM_W-1];
    capped = full ? cap : sum;
    pass = full ? !cap_minus_cost[SUM_W-1] : !after_cost[SUM_W-1];
    unique case (kind)
      OP_FRAME: begin
        if (!pass) begin
          tokens_out = capped;
        end else if (full) begin
          tokens_out = cap_minus_cost[TOKEN_W-1:0];
        end else begin
          tokens_out = after_cost[TOKEN_W-1:0];
        end
      end
      OP_WRITE: tokens_out = cap;
      default: tokens_out = capped;
    endcase
    return {pass, tokens_out};
  endfunction

  assign {s7_pass, s7_tokens_out} = refill(s7_tokens_in, s7.op.kind, s7_gain, s7_gain_over, s7_cap,
                                           s7_gain_less_cap, s7_gain_less_cost, s7_cap_minus_cost);

  // Stage 7 to 8
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s8_valid <= 1'b0;
      s8_update.write <= 1'b0;
    end else begin
      s8_valid <= s7.op.valid;
      s8_update.write <= s7.op.valid && s7_write;
    end
  end

  always_ff @(posedge clk) begin
    s8_kind <= s7.op.kind;
    s8_channel <= s7.op.channel;
    s8_frame <= s7.op.frame;
    s8_has_dest <= s7.has_dest;
    s8_stream_valid <= s7.action.stream_valid;
    s8_stream <= s7.action.stream;
    s8_forward <= s7.forward;
    s8_pass <= s7_unlimited || s7_pass;
    s8_update.bucket <= s7.bucket;
    s8_update.value <= '{tokens: s7_tokens_out, last: s7_last};
  end

  // Writes of the last four clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= {history[HISTORY-1:1], s8_update};
    end
  end

  assign s8_table_done = s8_valid && (s8_kind == OP_READ || s8_kind == OP_WRITE);

  // Verdict of a frame
  always_comb begin
    verdict_push = s8_valid && s8_kind == OP_FRAME;
    verdict_data.channel = s8_channel;
    verdict_data.frame = s8_frame;
    verdict_data.stream_valid = s8_stream_valid;
    verdict_data.stream = s8_stream;
    verdict_data.forward = s8_forward;
    if (!s8_has_dest) begin
      verdict_data.reason = DROP_NO_RULE;
    end else if (!s8_pass) begin
      verdict_data.reason = DROP_POLICED;
    end else begin
      verdict_data.reason = DROP_NONE;
    end
  end

endmodule
