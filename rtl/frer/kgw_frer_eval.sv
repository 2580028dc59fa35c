// FRER vector recovery function

module kgw_frer_eval
  import kgw_pkg::*;
  import kgw_frer_pkg::*;
(
  // The context and register marks ride along for the write stage only
  /* verilator lint_off UNUSEDSIGNAL */
  input frer_request_t request,
  /* verilator lint_on UNUSEDSIGNAL */
  input frer_state_t operand,
  input tick_t now,
  output frer_state_t result,
  output frer_verdict_e verdict,
  output frer_tally_t tally
);

  typedef struct packed {
    frer_state_t   result;
    frer_verdict_e verdict;
    frer_tally_t   tally;
  } outcome_t;

  logic expired;
  tick_t age;
  outcome_t kept;
  outcome_t restarted;

  // Evaluate a request against one state of the stream
  // The context and register marks of the request are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic outcome_t evaluate(input frer_request_t job, input frer_state_t base, input tick_t tick_now);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SEQ_W-1:0] delta;
    logic [SEQ_W-1:0] back;
    logic [SEQ_W-1:0] span;
    logic [HISTORY_MAX-1:0] length_mask;
    logic [HISTORY_MAX-1:0] leaving_mask;
    logic [HISTORY_MAX-1:0] leaving_empty;
    logic [LOST_W-1:0] lost_count;
    logic [4:0] back_index;
    logic [4:0] shift;
    outcome_t outcome;

    // Distance from the recovery sequence number
    delta = job.sequence_number - base.recov_seq;
    back = -delta;
    span = delta[SEQ_W-1] ? back : delta;
    back_index = back[4:0];
    shift = delta[4:0];

    // Numbers leaving the history unseen
    length_mask = ~({HISTORY_MAX{1'b1}} << base.config_fields.length);
    leaving_mask = length_mask & ~(length_mask >> shift);
    leaving_empty = leaving_mask & ~base.history;

    // Count the numbers lost
    lost_count = '0;
    for (int bit_index = 0; bit_index < HISTORY_MAX; bit_index++) begin
      lost_count = lost_count + LOST_W'(leaving_empty[bit_index]);
    end

    outcome.result = base;
    outcome.verdict = FRER_PASS;
    outcome.tally = '0;
    outcome.tally.stream = job.stream;

    unique case (job.op)
      OP_FRAME: begin
        if (!base.config_fields.enable) begin
          outcome.verdict = FRER_PASS;
        end else if (!job.has_tag) begin
          outcome.tally.tagless = 1'b1;
        end else if (base.take_any) begin
          outcome.result.take_any = 1'b0;
          outcome.result.recov_seq = job.sequence_number;
          outcome.result.history = HISTORY_MAX'(1);
          outcome.result.stamp = tick_now;
          outcome.tally.passed = 1'b1;
        end else if (span >= SEQ_W'(base.config_fields.length)) begin
          outcome.verdict = FRER_ROGUE;
          outcome.tally.rogue = 1'b1;
        end else if (delta[SEQ_W-1] || delta == '0) begin
          if (base.history[back_index]) begin
            outcome.verdict = FRER_DISCARD;
            outcome.tally.discarded = 1'b1;
          end else begin
            outcome.result.history[back_index] = 1'b1;
            outcome.result.stamp = tick_now;
            outcome.tally.passed = 1'b1;
            outcome.tally.out_of_order = 1'b1;
          end
        end else begin
          outcome.result.history = ((base.history << shift) | HISTORY_MAX'(1)) & length_mask;
          outcome.result.recov_seq = job.sequence_number;
          outcome.result.stamp = tick_now;
          outcome.tally.passed = 1'b1;
          outcome.tally.out_of_order = (delta != SEQ_W'(1));
          outcome.tally.lost = lost_count;
        end
      end

      OP_TABLE_WRITE: begin
        outcome.result = recovery_reset(base);
        outcome.result.config_fields = job.config_fields;
        outcome.tally.reset = 1'b1;
      end

      default: begin
      end
    endcase
    return outcome;
  endfunction

  // Apply the reset timeout first
  // The request is evaluated against the stored state and against its reset in parallel, and
  // the timeout compare only picks the outcome, which keeps the age difference off the
  // sequence number chain.
  assign age = now - operand.stamp;
  assign expired = operand.config_fields.enable && !operand.take_any
      && operand.config_fields.timeout != '0 && age >= tick_t'(operand.config_fields.timeout);

  assign kept = evaluate(request, operand, now);
  assign restarted = evaluate(request, recovery_reset(operand), now);

  always_comb begin
    result = expired ? restarted.result : kept.result;
    verdict = expired ? restarted.verdict : kept.verdict;
    tally = expired ? restarted.tally : kept.tally;
    tally.reset = expired || tally.reset;
  end

endmodule
