-- FRER recovery pipeline model

const
  STREAM_COUNT : 1;
  CONTEXT_COUNT : 4;
  SEQ_SPACE : 8;
  HISTORY_MIN : 2;
  HISTORY_MAX : 4;
  HISTORY_AFTER_INIT : 2;
  TIME_SPACE : 2;

  -- Design switches, set to the specified design
  -- The counterexample runs of make model change them in copies of this file.
  -- FORWARD_DEPTH counts the forwarding sources used, nearest first, out of
  -- compute, write and retire.
  FORWARD_DEPTH : 3;
  WALKER_IN_PIPELINE : true;

  -- Rotate every stored sequence number after each step so that the
  -- newest passed number of stream 0 reads 0. Recovery depends only on
  -- differences, so this merges states that differ by a rotation. The
  -- counterexample runs turn it off to keep their traces readable.
  ROTATE_SEQUENCE : true;

  -- Register accesses enter the pipeline. The two-stream run turns them off
  -- to stay within its time budget.
  REGISTER_ACCESS : true;

type
  stream_t : 0..STREAM_COUNT-1;
  context_t : scalarset(CONTEXT_COUNT);
  seq_t : 0..SEQ_SPACE-1;
  delta_t : -(SEQ_SPACE / 2)..(SEQ_SPACE / 2) - 1;
  bit_t : 0..HISTORY_MAX-1;
  length_t : HISTORY_MIN..HISTORY_MAX;
  time_t : 0..TIME_SPACE-1;

  -- Only the passed counter is stored, modulo 2, which is enough to expose
  -- a lost increment. The other counters are checked per request.
  parity_t : 0..1;
  increment_t : 0..HISTORY_MAX;
  counter_t : enum { PASSED, DISCARDED, OUT_OF_ORDER, ROGUE, LOST, RESETS };
  op_t : enum { OP_FRAME, OP_WALK, OP_CLEAR, OP_CONFIG };
  verdict_t : enum { V_PASS, V_DUPLICATE, V_ROGUE };

  stream_state_t : record
    take_any : boolean;
    recov_seq : seq_t;
    history : array[bit_t] of boolean;
    length : length_t;
    stamp : time_t;
    passed_count : parity_t;
  end;

  request_t : record
    valid : boolean;
    op : op_t;
    stream : stream_t;
    seq : seq_t;
    context : context_t;
    length : length_t;
  end;

  outcome_t : record
    verdict : verdict_t;
    increments : array[counter_t] of increment_t;
    passed_read : parity_t;
  end;

  read_stage_t : record
    request : request_t;
    data : stream_state_t;
  end;

  compute_stage_t : record
    request : request_t;
    operand : stream_state_t;
  end;

  write_stage_t : record
    request : request_t;
    result : stream_state_t;
  end;

  walker_stage_t : record
    request : request_t;
    result : stream_state_t;
    outcome : outcome_t;
  end;

var
  now : time_t;
  ram : array[stream_t] of stream_state_t;

  -- Pipeline registers
  read_stage : read_stage_t;
  compute_stage : compute_stage_t;
  write_stage : write_stage_t;
  retire_stage : write_stage_t;
  walker_stage : walker_stage_t;

  -- Requesters
  context_busy : array[context_t] of boolean;
  register_busy : boolean;

  -- Reference state in admission order
  ref_take_any : array[stream_t] of boolean;
  ref_top : array[stream_t] of seq_t;
  ref_seen : array[stream_t] of array[seq_t] of boolean;
  ref_length : array[stream_t] of length_t;
  ref_idle : array[stream_t] of boolean;
  ref_passed_count : array[stream_t] of parity_t;

-- Helpers

function signed_delta(a : seq_t; b : seq_t) : delta_t;
var d : 0..SEQ_SPACE-1;
begin
  d := (a + SEQ_SPACE - b) % SEQ_SPACE;
  if d >= SEQ_SPACE / 2 then
    return d - SEQ_SPACE;
  else
    return d;
  endif;
end;

function step_back(a : seq_t; n : 0..SEQ_SPACE) : seq_t;
begin
  return (a + SEQ_SPACE - (n % SEQ_SPACE)) % SEQ_SPACE;
end;

procedure clear_request(var request : request_t);
begin
  request.valid := false;
  undefine request.op;
  undefine request.stream;
  undefine request.seq;
  undefine request.context;
  undefine request.length;
end;

procedure reset_recovery(var state : stream_state_t);
begin
  state.take_any := true;
  state.recov_seq := SEQ_SPACE - 1;
  for b : bit_t do state.history[b] := false; endfor;
  state.stamp := 0;
end;

procedure clear_outcome(var outcome : outcome_t);
begin
  undefine outcome.verdict;
  for k : counter_t do outcome.increments[k] := 0; endfor;
  undefine outcome.passed_read;
end;

-- Recovery function, one request on one stream state

procedure evaluate(request : request_t; operand : stream_state_t;
                   var result : stream_state_t; var outcome : outcome_t);
var d : delta_t;
var length : length_t;
begin
  result := operand;
  clear_outcome(outcome);
  length := operand.length;

  switch request.op
  case OP_FRAME:
    -- Apply a timeout the walker has not applied yet
    if !result.take_any & result.stamp != now then
      reset_recovery(result);
      outcome.increments[RESETS] := 1;
    endif;

    if result.take_any then
      result.take_any := false;
      result.recov_seq := request.seq;
      for b : bit_t do result.history[b] := b = 0; endfor;
      result.stamp := now;
      outcome.verdict := V_PASS;
      outcome.increments[PASSED] := 1;
    else
      d := signed_delta(request.seq, result.recov_seq);
      if d >= length | d <= -length then
        outcome.verdict := V_ROGUE;
        outcome.increments[ROGUE] := 1;
      elsif d <= 0 then
        if result.history[-d] then
          outcome.verdict := V_DUPLICATE;
          outcome.increments[DISCARDED] := 1;
        else
          result.history[-d] := true;
          result.stamp := now;
          outcome.verdict := V_PASS;
          outcome.increments[PASSED] := 1;
          outcome.increments[OUT_OF_ORDER] := 1;
        endif;
      else
        if d != 1 then
          outcome.increments[OUT_OF_ORDER] := 1;
        endif;
        for j : 1..HISTORY_MAX-1 do
          if j <= d then
            if !result.history[length - 1] then
              outcome.increments[LOST] := outcome.increments[LOST] + 1;
            endif;
            for b := HISTORY_MAX - 1 to 1 by -1 do
              if b < length then
                result.history[b] := result.history[b - 1];
              endif;
            endfor;
            result.history[0] := false;
          endif;
        endfor;
        result.history[0] := true;
        result.recov_seq := request.seq;
        result.stamp := now;
        outcome.verdict := V_PASS;
        outcome.increments[PASSED] := 1;
      endif;
    endif;

  case OP_WALK:
    if !result.take_any & result.stamp != now then
      reset_recovery(result);
      outcome.increments[RESETS] := 1;
    endif;

  case OP_CLEAR:
    outcome.passed_read := result.passed_count;
    result.passed_count := 0;

  case OP_CONFIG:
    result.length := request.length;
    reset_recovery(result);
    outcome.increments[RESETS] := 1;
  endswitch;

  result.passed_count := (result.passed_count + outcome.increments[PASSED]) % 2;
end;

-- Reference check at the point where a request takes effect

procedure reference_reset(s : stream_t);
begin
  ref_take_any[s] := true;
  undefine ref_top[s];
  for n : seq_t do ref_seen[s][n] := false; endfor;
  ref_idle[s] := false;
end;

procedure check_outcome(request : request_t; outcome : outcome_t);
var s : stream_t;
var n : seq_t;
var d : delta_t;
var expected : array[counter_t] of increment_t;
var expired : boolean;
var oldest : seq_t;
begin
  s := request.stream;
  for k : counter_t do expected[k] := 0; endfor;
  expired := !ref_take_any[s] & ref_idle[s];

  switch request.op
  case OP_FRAME:
    n := request.seq;
    if expired then
      expected[RESETS] := 1;
      reference_reset(s);
    endif;
    if ref_take_any[s] then
      if outcome.verdict != V_PASS then
        error "first frame after a reset or timeout is not taken";
      endif;
      expected[PASSED] := 1;
      ref_take_any[s] := false;
      ref_top[s] := n;
      ref_seen[s][n] := true;
      ref_idle[s] := false;
    else
      d := signed_delta(n, ref_top[s]);
      if d >= ref_length[s] | d <= -ref_length[s] then
        if outcome.verdict = V_PASS then
          error "frame outside the history passes";
        elsif outcome.verdict = V_DUPLICATE then
          error "frame outside the history counted as a duplicate";
        endif;
        expected[ROGUE] := 1;
      elsif ref_seen[s][n] then
        if outcome.verdict = V_PASS then
          error "sequence number passes twice within the history";
        elsif outcome.verdict = V_ROGUE then
          error "duplicate inside the history counted as rogue";
        endif;
        expected[DISCARDED] := 1;
      else
        if outcome.verdict != V_PASS then
          error "first copy of a number inside the history is discarded";
        endif;
        expected[PASSED] := 1;
        if d != 1 then expected[OUT_OF_ORDER] := 1; endif;

        -- Count numbers pushed out of the history unseen as lost
        if d > 0 then
          for j : 1..HISTORY_MAX-1 do
            if j <= d then
              oldest := step_back(ref_top[s], ref_length[s] - j);
              if !ref_seen[s][oldest] then
                expected[LOST] := expected[LOST] + 1;
              endif;
              ref_seen[s][oldest] := false;
            endif;
          endfor;
          ref_top[s] := n;
        endif;
        ref_seen[s][n] := true;
        ref_idle[s] := false;
      endif;
    endif;

  -- A walker visit that misses an expired stream is harmless, because the
  -- next frame applies the timeout itself.
  case OP_WALK:
    if outcome.increments[RESETS] > 0 then
      if !expired then
        error "stream reset before its timeout expired";
      endif;
      expected[RESETS] := 1;
      reference_reset(s);
    endif;

  case OP_CLEAR:
    if outcome.passed_read != ref_passed_count[s] then
      error "counter read differs from the decisions since the last clear";
    endif;
    ref_passed_count[s] := 0;

  case OP_CONFIG:
    expected[RESETS] := 1;
    ref_length[s] := request.length;
    reference_reset(s);
  endswitch;

  for k : counter_t do
    if outcome.increments[k] != expected[k] then
      if k = LOST then
        error "lost count differs from the numbers that left the history unseen";
      else
        error "counter increment differs from the decision";
      endif;
    endif;
  endfor;
  ref_passed_count[s] := (ref_passed_count[s] + expected[PASSED]) % 2;
end;

-- Sequence rotation

function rotated(n : seq_t; shift : seq_t) : seq_t;
begin
  return (n + SEQ_SPACE - shift) % SEQ_SPACE;
end;

procedure rotate_state(var state : stream_state_t; shift : seq_t);
begin
  if !isundefined(state.take_any) then
    if !state.take_any then
      state.recov_seq := rotated(state.recov_seq, shift);
    endif;
  endif;
end;

procedure rotate_request(var request : request_t; shift : seq_t);
begin
  if request.valid then
    if request.op = OP_FRAME then
      request.seq := rotated(request.seq, shift);
    endif;
  endif;
end;

procedure rotate_all();
var shift : seq_t;
var seen : array[seq_t] of boolean;
begin
  if ROTATE_SEQUENCE & !ref_take_any[0] then
    shift := ref_top[0];
    for s : stream_t do
      rotate_state(ram[s], shift);
      if !ref_take_any[s] then
        ref_top[s] := rotated(ref_top[s], shift);
      endif;
      for n : seq_t do seen[rotated(n, shift)] := ref_seen[s][n]; endfor;
      ref_seen[s] := seen;
    endfor;
    if read_stage.request.valid then
      rotate_request(read_stage.request, shift);
      rotate_state(read_stage.data, shift);
    endif;
    if compute_stage.request.valid then
      rotate_request(compute_stage.request, shift);
      rotate_state(compute_stage.operand, shift);
    endif;
    if write_stage.request.valid then
      rotate_request(write_stage.request, shift);
      rotate_state(write_stage.result, shift);
    endif;
    if retire_stage.request.valid then
      rotate_state(retire_stage.result, shift);
    endif;
    if walker_stage.request.valid then
      rotate_state(walker_stage.result, shift);
    endif;
  endif;
end;

-- One clock of the pipeline. The request admitted by the arbiter this
-- clock addresses the state RAM, which returns the value from before this
-- clock's write.

procedure clock(incoming : request_t);
var outcome : outcome_t;
var computed : stream_state_t;
var operand : stream_state_t;
var admitted_data : stream_state_t;
var walker_result : stream_state_t;
var walker_outcome : outcome_t;
var next_write : write_stage_t;
var next_compute : compute_stage_t;
var s : stream_t;
var forwarded : boolean;
begin
  -- Read the RAM at admission
  -- The data is kept only if no older request of the same stream will forward
  -- its state.
  forwarded := false;
  if incoming.valid then
    s := incoming.stream;
    forwarded := (FORWARD_DEPTH >= 1 & read_stage.request.valid
                  & read_stage.request.stream = s)
               | (FORWARD_DEPTH >= 2 & compute_stage.request.valid
                  & compute_stage.request.stream = s)
               | (FORWARD_DEPTH >= 3 & write_stage.request.valid
                  & write_stage.request.stream = s);
  endif;
  if incoming.valid & !forwarded then
    admitted_data := ram[incoming.stream];
  else
    undefine admitted_data;
  endif;

  -- Compute stage
  if compute_stage.request.valid then
    evaluate(compute_stage.request, compute_stage.operand, computed, outcome);
    check_outcome(compute_stage.request, outcome);
    next_write.request := compute_stage.request;
    next_write.result := computed;
  else
    clear_request(next_write.request);
    undefine next_write.result;
  endif;

  -- Read stage, taking the newest state of the stream from compute, write or
  -- retire before the RAM data
  if read_stage.request.valid then
    s := read_stage.request.stream;
    if FORWARD_DEPTH >= 1 & compute_stage.request.valid
       & compute_stage.request.stream = s then
      operand := computed;
    elsif FORWARD_DEPTH >= 2 & write_stage.request.valid
       & write_stage.request.stream = s then
      operand := write_stage.result;
    elsif FORWARD_DEPTH >= 3 & retire_stage.request.valid
       & retire_stage.request.stream = s then
      operand := retire_stage.result;
    else
      operand := read_stage.data;
    endif;
    next_compute.request := read_stage.request;
    next_compute.operand := operand;
  else
    clear_request(next_compute.request);
    undefine next_compute.operand;
  endif;

  -- Let a walker outside the pipeline read the RAM directly (switch only)
  if incoming.valid & incoming.op = OP_WALK & !WALKER_IN_PIPELINE then
    evaluate(incoming, ram[incoming.stream], walker_result, walker_outcome);
  endif;

  -- Write stage, updating the RAM and replying
  if write_stage.request.valid then
    ram[write_stage.request.stream] := write_stage.result;
    switch write_stage.request.op
    case OP_FRAME:
      if !context_busy[write_stage.request.context] then
        error "verdict returned to a context with no request";
      endif;
      context_busy[write_stage.request.context] := false;
    case OP_CLEAR, OP_CONFIG:
      if !register_busy then
        error "register reply with no access in progress";
      endif;
      register_busy := false;
    else
    endswitch;
  endif;

  -- Let a walker outside the pipeline write one clock after its read, and
  -- only when it resets the stream
  if walker_stage.request.valid then
    if walker_stage.outcome.increments[RESETS] > 0 then
      ram[walker_stage.request.stream] := walker_stage.result;
    endif;
    check_outcome(walker_stage.request, walker_stage.outcome);
  endif;

  -- Advance the stages, keeping the retire copy only for a request that uses it
  if FORWARD_DEPTH >= 3 & write_stage.request.valid & incoming.valid
     & incoming.stream = write_stage.request.stream then
    retire_stage := write_stage;
    undefine retire_stage.request.op;
    undefine retire_stage.request.seq;
    undefine retire_stage.request.context;
    undefine retire_stage.request.length;
  else
    clear_request(retire_stage.request);
    undefine retire_stage.result;
  endif;
  write_stage := next_write;
  compute_stage := next_compute;
  if incoming.valid & incoming.op = OP_WALK & !WALKER_IN_PIPELINE then
    walker_stage.request := incoming;
    walker_stage.result := walker_result;
    walker_stage.outcome := walker_outcome;
    clear_request(read_stage.request);
    undefine read_stage.data;
  else
    clear_request(walker_stage.request);
    undefine walker_stage.result;
    undefine walker_stage.outcome;
    read_stage.request := incoming;
    read_stage.data := admitted_data;
  endif;
  rotate_all();
end;

-- Start state after the init sweep

startstate "init sweep done"
begin
  now := 0;
  for s : stream_t do
    ram[s].length := HISTORY_AFTER_INIT;
    reset_recovery(ram[s]);
    ram[s].passed_count := 0;
    ref_length[s] := HISTORY_AFTER_INIT;
    reference_reset(s);
    ref_passed_count[s] := 0;
  endfor;
  clear_request(read_stage.request);
  undefine read_stage.data;
  clear_request(compute_stage.request);
  undefine compute_stage.operand;
  clear_request(write_stage.request);
  undefine write_stage.result;
  clear_request(retire_stage.request);
  undefine retire_stage.result;
  clear_request(walker_stage.request);
  undefine walker_stage.result;
  undefine walker_stage.outcome;
  for c : context_t do context_busy[c] := false; endfor;
  register_busy := false;
end;

-- Arbiter choices, one per clock

rule "clock, nothing admitted"
  true
==>
var incoming : request_t;
begin
  clear_request(incoming);
  clock(incoming);
end;

ruleset c : context_t; s : stream_t; n : seq_t do
  rule "clock, frame request admitted"
    !context_busy[c]
  ==>
  var incoming : request_t;
  begin
    clear_request(incoming);
    incoming.valid := true;
    incoming.op := OP_FRAME;
    incoming.stream := s;
    incoming.seq := n;
    incoming.context := c;
    context_busy[c] := true;
    clock(incoming);
  end;
end;

ruleset s : stream_t do
  rule "clock, walker visit admitted"
    true
  ==>
  var incoming : request_t;
  begin
    clear_request(incoming);
    incoming.valid := true;
    incoming.op := OP_WALK;
    incoming.stream := s;
    clock(incoming);
  end;

  rule "clock, counter read-and-clear admitted"
    REGISTER_ACCESS & !register_busy
  ==>
  var incoming : request_t;
  begin
    clear_request(incoming);
    incoming.valid := true;
    incoming.op := OP_CLEAR;
    incoming.stream := s;
    register_busy := true;
    clock(incoming);
  end;

  ruleset l : length_t do
    rule "clock, history length write admitted"
      REGISTER_ACCESS & !register_busy
    ==>
    var incoming : request_t;
    begin
      clear_request(incoming);
      incoming.valid := true;
      incoming.op := OP_CONFIG;
      incoming.stream := s;
      incoming.length := l;
      register_busy := true;
      clock(incoming);
    end;
  end;
end;

-- Reset timeout. One tick is the timeout, and the walker must visit every
-- stream within a tick, so a tick waits while a stream is past its timeout
-- and not yet reset.

rule "tick"
  forall s : stream_t do ref_take_any[s] | !ref_idle[s] end
==>
begin
  now := (now + 1) % TIME_SPACE;
  for s : stream_t do
    if !ref_take_any[s] then
      ref_idle[s] := true;
    endif;
  endfor;
end;
