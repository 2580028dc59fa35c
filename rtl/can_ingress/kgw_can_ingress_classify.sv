// CAN ingress rule lookup

module kgw_can_ingress_classify
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // Init sweep clears one slot of every way per clock
  input  logic                          init_active,
  input  logic [SLOT_W-1:0]             init_slot,

  // Operation from dispatch, and the entry of a table write
  input  op_t                           s1_op,
  input  logic [NUM_WAYS-1:0][SLOT_W-1:0] s1_slot,
  input  logic [TABLE_DATA_W-1:0]       write_entry,

  // Third stage, read combinationally by the policer
  output op_t                           s3_op,
  output action_t                       s3_action,
  output logic [BUCKET_W-1:0]           s3_bucket,
  output logic                          s3_bucket_op,
  output logic                          s3_has_dest,
  output logic [NUM_CAN-1:0]            s3_forward,
  output logic                          s3_entry_read,
  output logic [TABLE_DATA_W-1:0]       s3_read_entry
);

  // Masked rules and channel defaults, in flops
  logic [NUM_MASKED-1:0] masked_valid;
  logic [NUM_MASKED-1:0][KEY_W-1:0] masked_value;
  logic [NUM_MASKED-1:0][KEY_W-1:0] masked_mask;
  action_t [NUM_MASKED-1:0] masked_action;
  action_t [NUM_CAN-1:0] default_action;

  // First stage
  logic [KEY_W-1:0] s1_key;
  logic [WAY_W-1:0] s1_way;
  logic s1_frame;
  logic s1_exact_op;
  logic [NUM_MASKED-1:0] s1_match;
  logic [NUM_WAYS-1:0] way_enable;
  logic [NUM_WAYS-1:0] way_write;
  logic [NUM_WAYS-1:0][SLOT_W-1:0] way_addr;
  exact_entry_t way_wdata;
  exact_entry_t [NUM_WAYS-1:0] way_rdata;
  logic [TABLE_DATA_W-1:0] s1_flop_entry;

  // Second stage
  op_t s2_op;
  logic [KEY_W-1:0] s2_key;
  logic [NUM_WAYS-1:0][SLOT_W-1:0] s2_slot;
  logic [NUM_MASKED-1:0] s2_match;
  logic [TABLE_DATA_W-1:0] s2_flop_entry;
  logic [NUM_WAYS-1:0] s2_hit;
  logic s2_exact_hit;
  logic [WAY_W-1:0] s2_hit_way;
  logic s2_masked_hit;
  logic [MASKED_W-1:0] s2_masked_index;
  exact_entry_t s2_addressed;

  // Third stage registers
  logic s3_exact_hit;
  action_t s3_exact_action;
  logic [BUCKET_W-1:0] s2_bucket;
  logic s3_masked_hit;
  logic [MASKED_W-1:0] s3_masked_index;
  exact_entry_t s3_addressed;
  logic [TABLE_DATA_W-1:0] s3_flop_entry;
  logic [MASKED_W-1:0] s3_masked_select;
  action_t s3_masked_selected;
  logic s3_rule_valid;

  // Exact entry as a table read returns it
  function automatic logic [TABLE_DATA_W-1:0] exact_to_entry(input exact_entry_t entry);
    logic [TABLE_DATA_W-1:0] result;
    result = action_entry(entry.action);
    result[ENTRY_KEY_LSB+:KEY_W] = entry.key;
    result[ENTRY_VALID_BIT] = entry.valid;
    return result;
  endfunction

  // Key of a frame, hashed by the dispatch
  assign s1_key = rule_key(s1_op.channel, s1_op.frame.header.ide, s1_op.frame.header.id);

  // Address every way for a frame, one way for a table or walker access
  assign s1_frame = s1_op.valid && s1_op.kind == OP_FRAME;
  assign s1_exact_op = s1_op.valid && s1_op.kind != OP_FRAME && s1_op.target == TARGET_EXACT;
  assign s1_way = s1_op.index[SLOT_W+:WAY_W];

  // Clear every way during the sweep
  always_comb begin
    way_wdata.valid = write_entry[ENTRY_VALID_BIT];
    way_wdata.key = write_entry[ENTRY_KEY_LSB+:KEY_W];
    way_wdata.action = entry_action(write_entry);
    if (init_active) begin
      way_wdata = '0;
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (init_active) begin
        way_enable[way] = 1'b1;
        way_write[way] = 1'b1;
        way_addr[way] = init_slot;
      end else begin
        way_enable[way] = s1_frame || (s1_exact_op && s1_way == WAY_W'(way));
        way_write[way] = s1_exact_op && s1_op.kind == OP_WRITE && s1_way == WAY_W'(way);
        way_addr[way] = s1_frame ? s1_slot[way] : s1_op.index[SLOT_W-1:0];
      end
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    kgw_ram_sp #(
      .DEPTH(WAY_SLOTS),
      .WIDTH($bits(exact_entry_t))
    ) u_way (
      .clk(clk),
      .en(way_enable[way]),
      .we(way_write[way]),
      .addr(way_addr[way]),
      .wdata(way_wdata),
      .rdata(way_rdata[way])
    );
  end

  // Compare every masked rule
  always_comb begin
    for (int rule = 0; rule < NUM_MASKED; rule++) begin
      s1_match[rule] = masked_valid[rule]
                       && (((s1_key ^ masked_value[rule]) & masked_mask[rule]) == '0);
    end
  end

  // Masked and default entries as a table read sees them
  always_comb begin
    if (s1_op.target == TARGET_MASKED) begin
      s1_flop_entry = action_entry(masked_action[s1_op.index[MASKED_W-1:0]]);
      s1_flop_entry[ENTRY_KEY_LSB+:KEY_W] = masked_value[s1_op.index[MASKED_W-1:0]];
      s1_flop_entry[ENTRY_MASK_LSB+:KEY_W] = masked_mask[s1_op.index[MASKED_W-1:0]];
      s1_flop_entry[ENTRY_VALID_BIT] = masked_valid[s1_op.index[MASKED_W-1:0]];
    end else begin
      s1_flop_entry = '0;
      if (s1_op.index[CAN_CH_W-1:0] < CAN_CH_W'(NUM_CAN)) begin
        s1_flop_entry = action_entry(default_action[s1_op.index[CAN_CH_W-1:0]]);
      end
    end
  end

  // Table writes to the flop rules land in the first stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      masked_valid <= '0;
      masked_value <= '0;
      masked_mask <= '0;
      masked_action <= '0;
      default_action <= '0;
    end else if (s1_op.valid && s1_op.kind == OP_WRITE) begin
      if (s1_op.target == TARGET_MASKED) begin
        masked_valid[s1_op.index[MASKED_W-1:0]] <= write_entry[ENTRY_VALID_BIT];
        masked_value[s1_op.index[MASKED_W-1:0]] <= write_entry[ENTRY_KEY_LSB+:KEY_W];
        masked_mask[s1_op.index[MASKED_W-1:0]] <= write_entry[ENTRY_MASK_LSB+:KEY_W];
        masked_action[s1_op.index[MASKED_W-1:0]] <= entry_action(write_entry);
      end else if (s1_op.target == TARGET_DEFAULT) begin
        default_action[s1_op.index[CAN_CH_W-1:0]] <= entry_action(write_entry);
      end
    end
  end

  // Stage 1 to 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_op.valid <= 1'b0;
    end else begin
      s2_op.valid <= s1_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_op.kind <= s1_op.kind;
    s2_op.target <= s1_op.target;
    s2_op.index <= s1_op.index;
    s2_op.channel <= s1_op.channel;
    s2_op.frame <= s1_op.frame;
    s2_op.op_time <= s1_op.op_time;
    s2_key <= s1_key;
    s2_slot <= s1_slot;
    s2_match <= s1_frame ? s1_match : '0;
    s2_flop_entry <= s1_flop_entry;
  end

  // Compare the four ways, lowest way first
  always_comb begin
    s2_exact_hit = 1'b0;
    s2_hit_way = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      s2_hit[way] = way_rdata[way].valid && way_rdata[way].key == s2_key;
      if (s2_hit[way]) begin
        s2_exact_hit = 1'b1;
        s2_hit_way = WAY_W'(way);
      end
    end
    s2_exact_hit = s2_exact_hit && s2_op.valid && s2_op.kind == OP_FRAME;
  end

  // Encode the lowest masked match
  always_comb begin
    s2_masked_hit = 1'b0;
    s2_masked_index = '0;
    for (int rule = NUM_MASKED - 1; rule >= 0; rule--) begin
      if (s2_match[rule]) begin
        s2_masked_hit = 1'b1;
        s2_masked_index = MASKED_W'(rule);
      end
    end
  end

  assign s2_addressed = way_rdata[s2_op.index[SLOT_W+:WAY_W]];

  // Choose the bucket a stage early, so that the bucket RAM address and the policer's
  // forwarding compares start from a register rather than from a mux with a large load
  always_comb begin
    if (s2_op.kind == OP_FRAME) begin
      s2_bucket = DEFAULT_BASE + BUCKET_W'(s2_op.channel);
      if (s2_exact_hit) begin
        s2_bucket = {1'b0, s2_hit_way, s2_slot[s2_hit_way]};
      end else if (s2_masked_hit) begin
        s2_bucket = MASKED_BASE + BUCKET_W'(s2_masked_index);
      end
    end else begin
      unique case (s2_op.target)
        TARGET_MASKED: s2_bucket = MASKED_BASE + s2_op.index;
        TARGET_DEFAULT: s2_bucket = DEFAULT_BASE + s2_op.index;
        default: s2_bucket = s2_op.index;
      endcase
    end
  end

  // Stage 2 to 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_op.valid <= 1'b0;
    end else begin
      s3_op.valid <= s2_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_op.kind <= s2_op.kind;
    s3_op.target <= s2_op.target;
    s3_op.index <= s2_op.index;
    s3_op.channel <= s2_op.channel;
    s3_op.frame <= s2_op.frame;
    s3_op.op_time <= s2_op.op_time;
    s3_exact_hit <= s2_exact_hit;
    s3_exact_action <= way_rdata[s2_hit_way].action;
    s3_bucket <= s2_bucket;
    s3_masked_hit <= s2_masked_hit;
    s3_masked_index <= s2_masked_index;
    s3_addressed <= s2_addressed;
    s3_flop_entry <= s2_flop_entry;
  end

  // Exact hit, then masked match, then the channel default
  assign s3_masked_select = (s3_op.kind == OP_FRAME) ? s3_masked_index
                                                     : s3_op.index[MASKED_W-1:0];
  assign s3_masked_selected = masked_action[s3_masked_select];

  always_comb begin
    s3_action = (s3_op.channel < CAN_CH_W'(NUM_CAN)) ? default_action[s3_op.channel] : '0;
    s3_rule_valid = 1'b1;
    unique case (s3_op.kind)
      OP_FRAME: begin
        if (s3_exact_hit) begin
          s3_action = s3_exact_action;
        end else if (s3_masked_hit) begin
          s3_action = s3_masked_selected;
        end
      end
      OP_WRITE: begin
        s3_action = entry_action(write_entry);
      end
      default: begin
        unique case (s3_op.target)
          TARGET_EXACT: begin
            s3_action = s3_addressed.action;
            s3_rule_valid = s3_addressed.valid;
          end
          TARGET_MASKED: begin
            s3_action = s3_masked_selected;
            s3_rule_valid = masked_valid[s3_op.index[MASKED_W-1:0]];
          end
          TARGET_DEFAULT: begin
            if (s3_op.index[CAN_CH_W-1:0] < CAN_CH_W'(NUM_CAN)) begin
              s3_action = default_action[s3_op.index[CAN_CH_W-1:0]];
            end
          end
          default: begin
            s3_rule_valid = 1'b0;
          end
        endcase
      end
    endcase
  end

  // Never send a local copy back to the frame's own channel
  assign s3_forward = s3_action.forward & ~(NUM_CAN'(1'b1) << s3_op.channel);
  assign s3_has_dest = s3_action.stream_valid || (s3_forward != '0);

  // Bucket work for a frame with a destination, a walker visit to a valid rule and a rule write
  always_comb begin
    s3_bucket_op = 1'b0;
    if (s3_op.valid) begin
      unique case (s3_op.kind)
        OP_FRAME: s3_bucket_op = s3_has_dest;
        OP_WALK: s3_bucket_op = s3_rule_valid;
        OP_WRITE: s3_bucket_op = s3_op.target != TARGET_POLICER;
        default: s3_bucket_op = 1'b0;
      endcase
    end
  end

  assign s3_entry_read = s3_op.valid && s3_op.kind == OP_READ && s3_op.target != TARGET_POLICER;
  assign s3_read_entry = (s3_op.target == TARGET_EXACT) ? exact_to_entry(s3_addressed)
                                                        : s3_flop_entry;

endmodule
