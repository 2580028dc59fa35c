// CAN ingress operation dispatch

module kgw_can_ingress_dispatch
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         run,
  input  time_t                        now,

  // Intake heads
  input  logic [NUM_CAN-1:0]           frame_valid,
  input  intake_frame_t [NUM_CAN-1:0]  frame_data,
  output logic [NUM_CAN-1:0]           frame_pop,
  input  time_t [NUM_CAN-1:0]          floor_times,

  // Table operations
  input  logic                         table_valid,
  input  logic                         table_write,
  input  target_e                      table_target,
  input  logic [BUCKET_W-1:0]          table_index,
  output logic                         table_issue,

  // Commit pause
  input  logic                         pause_request,
  output logic                         paused,

  // Verdict queue credits
  input  logic                         verdict_pop,

  // Operation entering the pipeline, with the way slots of a frame's key
  output op_t                          issue_op,
  output logic [NUM_WAYS-1:0][SLOT_W-1:0] issue_slot
);

  localparam int unsigned FLOOR_INPUTS = NUM_CAN + 1;

  logic [RULE_STAGES:1] frame_stage;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [BUCKET_W-1:0] walk_bucket;
  logic [3:0] walk_wait;

  logic rule_stages_busy;
  logic credit_ok;
  logic walk_forced;
  logic frame_ready;
  logic table_go;
  logic frame_go;
  logic walk_go;
  logic [NUM_CAN-1:0] grant;
  logic [CAN_CH_W-1:0] grant_index;
  intake_frame_t granted_frame;
  logic [63:0] granted_key;
  // Only the slot bits of each hash are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] granted_crc32;
  logic [31:0] granted_crc32c;
  /* verilator lint_on UNUSEDSIGNAL */

  time_t floor_inputs[FLOOR_INPUTS];
  time_t floor_pairs[4];
  time_t floor_halves[2];
  time_t walk_time;

  target_e walk_target;
  logic [BUCKET_W-1:0] walk_index;

  // Earlier of two wrapping times
  function automatic time_t earlier(input time_t first, input time_t second);
    return time_reached(first, second) ? second : first;
  endfunction

  // Slot priority: table access, a starved walker, a frame, the walker
  assign rule_stages_busy = frame_stage != '0;
  assign credit_ok = occupancy < OCCUPANCY_W'(VERDICT_DEPTH);
  assign walk_forced = walk_wait >= 4'(WALK_PATIENCE);
  assign frame_ready = run && (frame_valid != '0) && !pause_request && credit_ok
                       && !(table_valid && table_write);
  assign table_go = run && table_valid && (!table_write || !rule_stages_busy);
  assign frame_go = !table_go && !walk_forced && frame_ready;
  assign walk_go = run && !table_go && !frame_go;

  assign table_issue = table_go;
  assign frame_pop = frame_go ? grant : '0;

  kgw_rr_arb #(
    .N(NUM_CAN)
  ) u_pick (
    .clk(clk),
    .rst_n(rst_n),
    .req(frame_valid),
    .advance(frame_go),
    .grant(grant),
    .grant_index(grant_index)
  );

  // Map the walker position to a rule
  always_comb begin
    if (walk_bucket < MASKED_BASE) begin
      walk_target = TARGET_EXACT;
      walk_index = walk_bucket;
    end else if (walk_bucket < DEFAULT_BASE) begin
      walk_target = TARGET_MASKED;
      walk_index = walk_bucket - MASKED_BASE;
    end else begin
      walk_target = TARGET_DEFAULT;
      walk_index = walk_bucket - DEFAULT_BASE;
    end
  end

  // Take the granted frame, keeping the index inside the array
  assign granted_frame = (grant_index < CAN_CH_W'(NUM_CAN)) ? frame_data[grant_index] : '0;

  // Hash the granted frame's key, so that the rule RAM addresses start from a register
  assign granted_key = {31'd0, rule_key(grant_index, granted_frame.header.ide, granted_frame.header.id)};

  assign granted_crc32 = hash_crc32(granted_key);
  assign granted_crc32c = hash_crc32c(granted_key);

  always_ff @(posedge clk) begin
    if (frame_go) begin
      issue_slot[0] <= granted_crc32[SLOT_W-1:0];
      issue_slot[1] <= granted_crc32[12+:SLOT_W];
      issue_slot[2] <= granted_crc32c[SLOT_W-1:0];
      issue_slot[3] <= granted_crc32c[12+:SLOT_W];
    end
  end

  // Issue one operation per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_op.valid <= 1'b0;
    end else begin
      issue_op.valid <= table_go || frame_go || walk_go;
    end
  end

  always_ff @(posedge clk) begin
    if (table_go) begin
      issue_op.kind <= table_write ? OP_WRITE : OP_READ;
      issue_op.target <= table_target;
      issue_op.index <= table_index;
      issue_op.op_time <= walk_time;
    end else if (frame_go) begin
      issue_op.kind <= OP_FRAME;
      issue_op.target <= TARGET_EXACT;
      issue_op.index <= '0;
      issue_op.channel <= grant_index;
      issue_op.frame <= granted_frame;
      issue_op.op_time <= granted_frame.intake_time;
    end else begin
      issue_op.kind <= OP_WALK;
      issue_op.target <= walk_target;
      issue_op.index <= walk_index;
      issue_op.op_time <= walk_time;
    end
  end

  // Walker position and starvation count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_bucket <= '0;
      walk_wait <= '0;
    end else if (walk_go) begin
      walk_bucket <= (walk_bucket == LAST_BUCKET) ? '0 : walk_bucket + 1'b1;
      walk_wait <= '0;
    end else if (run && !walk_forced) begin
      walk_wait <= walk_wait + 1'b1;
    end
  end

  // Frames in flight, and frames in the pipeline or the verdict queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_stage <= '0;
      occupancy <= '0;
    end else begin
      frame_stage <= {frame_stage[RULE_STAGES-1:1], frame_go};
      occupancy <= occupancy + OCCUPANCY_W'(frame_go) - OCCUPANCY_W'(verdict_pop);
    end
  end

  // Paused once no frame is left in the rule stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused <= 1'b0;
    end else begin
      paused <= pause_request && run && (frame_stage[3:1] == '0);
    end
  end

  // Walker time, the oldest stamp a frame not yet policed can carry
  // Refilling only up to it keeps the walker invisible to frames still in the intake.
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      floor_inputs[channel] <= floor_times[channel];
    end
    floor_inputs[NUM_CAN] <= now;
    floor_pairs[0] <= earlier(floor_inputs[0], floor_inputs[1]);
    floor_pairs[1] <= earlier(floor_inputs[2], floor_inputs[3]);
    floor_pairs[2] <= earlier(floor_inputs[4], floor_inputs[5]);
    floor_pairs[3] <= floor_inputs[6];
    floor_halves[0] <= earlier(floor_pairs[0], floor_pairs[1]);
    floor_halves[1] <= earlier(floor_pairs[2], floor_pairs[3]);
    walk_time <= earlier(floor_halves[0], floor_halves[1]);
  end

endmodule
