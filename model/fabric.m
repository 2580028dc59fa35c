-- Cell fabric protocol model

const
  PRODUCER_COUNT : 2;
  SINK_COUNT : 2;
  CELL_COUNT : 4;
  MAX_FLITS : 2;
  FIFO_DEPTH : 2;

  -- Design switches, set to the specified design
  -- The counterexample runs of make model change them in copies of this file.
  SHARED_CREDIT : true;
  VC_INTERLEAVE : true;

type
  producer_t : 0..PRODUCER_COUNT-1;
  sink_t : 0..SINK_COUNT-1;
  vc_t : enum { VC_S, VC_BE };
  cell_t : scalarset(CELL_COUNT);
  flit_index_t : 0..MAX_FLITS-1;
  flit_count_t : 0..MAX_FLITS;
  length_t : 1..MAX_FLITS;
  fifo_count_t : 0..FIFO_DEPTH;
  credit_t : 0..FIFO_DEPTH;
  phase_t : enum { WAITING, REQUESTING, GRANTED };

  pending_t : record
    valid : boolean;
    sink : sink_t;
    length : length_t;
    sent : flit_count_t;
    phase : phase_t;
    cells : array[flit_index_t] of cell_t;
  end;

  flit_t : record
    cell : cell_t;
    head : boolean;
    tail : boolean;
    source : producer_t;
  end;

  fifo_t : record
    count : fifo_count_t;
    entries : array[0..FIFO_DEPTH-1] of flit_t;
  end;

  arrival_t : record
    open : boolean;
    source : producer_t;
    head : cell_t;
    next : flit_index_t;
  end;

  consumer_t : record
    count : flit_count_t;
    cells : array[flit_index_t] of cell_t;
  end;

var
  -- Buffer manager
  free : array[cell_t] of boolean;

  -- Producers (fabric sources)
  pending : array[producer_t] of array[vc_t] of pending_t;
  active : array[producer_t] of boolean;

  -- Allocator per sink VC
  owned : array[sink_t] of array[vc_t] of boolean;
  owner : array[sink_t] of array[vc_t] of producer_t;
  last_grant : array[sink_t] of array[vc_t] of producer_t;

  -- Credits, shared per sink VC or kept per source
  credit : array[sink_t] of array[vc_t] of credit_t;
  source_credit : array[producer_t] of array[sink_t] of array[vc_t] of credit_t;

  -- Sinks
  fifo : array[sink_t] of array[vc_t] of fifo_t;
  arrival : array[sink_t] of array[vc_t] of arrival_t;
  consumer : array[sink_t] of array[vc_t] of consumer_t;
  stall_allowed : boolean;
  be_stalled : boolean;

  -- Ghost description of every allocated cell
  ghost_vc : array[cell_t] of vc_t;
  ghost_sink : array[cell_t] of sink_t;
  ghost_head : array[cell_t] of cell_t;
  ghost_position : array[cell_t] of flit_index_t;
  ghost_length : array[cell_t] of length_t;

-- Credit helpers

function has_credit(p : producer_t; k : sink_t; v : vc_t) : boolean;
begin
  if SHARED_CREDIT then
    return credit[k][v] > 0;
  else
    return source_credit[p][k][v] > 0;
  endif;
end;

procedure spend_credit(p : producer_t; k : sink_t; v : vc_t);
begin
  if SHARED_CREDIT then
    if credit[k][v] = 0 then error "credit spent below zero"; endif;
    credit[k][v] := credit[k][v] - 1;
  else
    if source_credit[p][k][v] = 0 then error "credit spent below zero"; endif;
    source_credit[p][k][v] := source_credit[p][k][v] - 1;
  endif;
end;

procedure return_credit(p : producer_t; k : sink_t; v : vc_t);
begin
  if SHARED_CREDIT then
    if credit[k][v] = FIFO_DEPTH then
      error "credit count above the FIFO depth";
    endif;
    credit[k][v] := credit[k][v] + 1;
  else
    if source_credit[p][k][v] = FIFO_DEPTH then
      error "credit count above the FIFO depth";
    endif;
    source_credit[p][k][v] := source_credit[p][k][v] + 1;
  endif;
end;

-- Source readiness

function can_send(p : producer_t; v : vc_t) : boolean;
begin
  return pending[p][v].valid
       & pending[p][v].phase = GRANTED
       & has_credit(p, pending[p][v].sink, v);
end;

function scheduled_flit_waiting_for(k : sink_t) : boolean;
begin
  return exists q : producer_t do
           can_send(q, VC_S) & pending[q][VC_S].sink = k
         end;
end;

-- Cell ownership

function holder_count(c : cell_t) : 0..16;
var n : 0..16;
begin
  n := 0;
  if free[c] then n := n + 1; endif;
  for p : producer_t do
    for v : vc_t do
      if pending[p][v].valid then
        for i : flit_index_t do
          if i >= pending[p][v].sent & i < pending[p][v].length then
            if pending[p][v].cells[i] = c then n := n + 1; endif;
          endif;
        endfor;
      endif;
    endfor;
  endfor;
  for k : sink_t do
    for v : vc_t do
      for i : 0..FIFO_DEPTH-1 do
        if i < fifo[k][v].count then
          if fifo[k][v].entries[i].cell = c then n := n + 1; endif;
        endif;
      endfor;
      for i : flit_index_t do
        if i < consumer[k][v].count then
          if consumer[k][v].cells[i] = c then n := n + 1; endif;
        endif;
      endfor;
    endfor;
  endfor;
  return n;
end;

procedure allocate_cell(c : cell_t; v : vc_t; k : sink_t; head : cell_t;
                        position : flit_index_t; n : length_t);
begin
  if !free[c] then error "allocated cell is not free"; endif;
  free[c] := false;
  ghost_vc[c] := v;
  ghost_sink[c] := k;
  ghost_head[c] := head;
  ghost_position[c] := position;
  ghost_length[c] := n;
end;

procedure free_cell(c : cell_t);
begin
  if free[c] then error "cell freed twice"; endif;
  free[c] := true;
  undefine ghost_vc[c];
  undefine ghost_sink[c];
  undefine ghost_head[c];
  undefine ghost_position[c];
  undefine ghost_length[c];
end;

procedure queue_packet(p : producer_t; v : vc_t; k : sink_t; n : length_t);
begin
  pending[p][v].valid := true;
  pending[p][v].sink := k;
  pending[p][v].length := n;
  pending[p][v].sent := 0;
  if VC_INTERLEAVE then
    pending[p][v].phase := REQUESTING;
  else
    pending[p][v].phase := WAITING;
  endif;
end;

procedure clear_pending(p : producer_t; v : vc_t);
begin
  pending[p][v].valid := false;
  undefine pending[p][v].sink;
  undefine pending[p][v].length;
  pending[p][v].sent := 0;
  pending[p][v].phase := WAITING;
  undefine pending[p][v].cells;
end;

-- Start states
-- The best-effort consumer of sink 0 either never stalls, or may stop at any
-- point and never pop again.

ruleset mode : boolean do
  startstate "reset"
  begin
    for c : cell_t do
      free[c] := true;
      undefine ghost_vc[c];
      undefine ghost_sink[c];
      undefine ghost_head[c];
      undefine ghost_position[c];
      undefine ghost_length[c];
    endfor;
    for p : producer_t do
      active[p] := false;
      for v : vc_t do
        clear_pending(p, v);
      endfor;
      for k : sink_t do
        for v : vc_t do
          if SHARED_CREDIT then
            source_credit[p][k][v] := 0;
          else
            source_credit[p][k][v] := FIFO_DEPTH;
          endif;
        endfor;
      endfor;
    endfor;
    for k : sink_t do
      for v : vc_t do
        owned[k][v] := false;
        undefine owner[k][v];
        last_grant[k][v] := PRODUCER_COUNT - 1;
        if SHARED_CREDIT then
          credit[k][v] := FIFO_DEPTH;
        else
          credit[k][v] := 0;
        endif;
        fifo[k][v].count := 0;
        undefine fifo[k][v].entries;
        arrival[k][v].open := false;
        undefine arrival[k][v].source;
        undefine arrival[k][v].head;
        undefine arrival[k][v].next;
        consumer[k][v].count := 0;
        undefine consumer[k][v].cells;
      endfor;
    endfor;
    stall_allowed := mode;
    be_stalled := false;
  end;
end;

-- Frame completes at a producer

-- A frame is written into cells as it arrives and joins its pending list
-- at frame end. A full best-effort list drops the frame (congested), a
-- full scheduled list holds it back, and a frame that finds too few free
-- cells is dropped (no buffer). None of these drops leaves state behind,
-- so only the queued frame is a rule.
ruleset p : producer_t; v : vc_t; k : sink_t; first : cell_t do
  rule "one-flit frame queued"
    !pending[p][v].valid & free[first]
  ==>
  begin
    allocate_cell(first, v, k, first, 0, 1);
    queue_packet(p, v, k, 1);
    pending[p][v].cells[0] := first;
  end;

  ruleset second : cell_t do
    rule "two-flit frame queued"
      !pending[p][v].valid & free[first] & free[second] & first != second
    ==>
    begin
      allocate_cell(first, v, k, first, 0, 2);
      allocate_cell(second, v, k, first, 1, 2);
      queue_packet(p, v, k, 2);
      pending[p][v].cells[0] := first;
      pending[p][v].cells[1] := second;
    end;
  end;
end;

-- One packet in progress per source (switch VC_INTERLEAVE off only)

ruleset p : producer_t; v : vc_t do
  rule "source starts its next packet"
    !VC_INTERLEAVE & !active[p]
    & pending[p][v].valid & pending[p][v].phase = WAITING
    & (v = VC_S | !pending[p][VC_S].valid)
  ==>
  begin
    pending[p][v].phase := REQUESTING;
    active[p] := true;
  end;
end;

-- Round-robin grant per sink VC

ruleset k : sink_t; v : vc_t do
  rule "sink VC granted"
    !owned[k][v]
    & exists p : producer_t do
        pending[p][v].valid & pending[p][v].phase = REQUESTING
        & pending[p][v].sink = k
      end
  ==>
  var winner : producer_t;
  var found : boolean;
  var q : producer_t;
  begin
    found := false;
    q := last_grant[k][v];
    for step : producer_t do
      if !found then
        q := (q + 1) % PRODUCER_COUNT;
        if pending[q][v].valid & pending[q][v].phase = REQUESTING
           & pending[q][v].sink = k then
          found := true;
          winner := q;
        endif;
      endif;
    endfor;
    owned[k][v] := true;
    owner[k][v] := winner;
    last_grant[k][v] := winner;
    pending[winner][v].phase := GRANTED;
  end;
end;

-- Flit crosses the switch into the sink VC FIFO

ruleset p : producer_t; v : vc_t do
  rule "flit sent"
    can_send(p, v)
    & (v = VC_S | !can_send(p, VC_S))
    & (v = VC_S | !scheduled_flit_waiting_for(pending[p][v].sink))
  ==>
  var k : sink_t;
  var i : flit_index_t;
  var c : cell_t;
  var slot : fifo_count_t;
  var head : boolean;
  var tail : boolean;
  begin
    k := pending[p][v].sink;
    i := pending[p][v].sent;
    c := pending[p][v].cells[i];
    head := i = 0;
    tail := i = pending[p][v].length - 1;

    if !(owned[k][v] & owner[k][v] = p) then
      error "flit sent on a sink VC the source does not own";
    endif;
    spend_credit(p, k, v);

    -- Check the arrival against the open packet
    if ghost_sink[c] != k | ghost_vc[c] != v then
      error "flit delivered to the wrong sink VC";
    endif;
    if head then
      if arrival[k][v].open then
        error "head flit arrives while another packet is open on the sink VC";
      endif;
      if ghost_position[c] != 0 then
        error "head flit does not carry the first cell";
      endif;
      if !tail then
        arrival[k][v].open := true;
        arrival[k][v].source := p;
        arrival[k][v].head := c;
        arrival[k][v].next := 1;
      endif;
    else
      if !arrival[k][v].open then
        error "body flit arrives with no open packet";
      endif;
      if arrival[k][v].source != p | ghost_head[c] != arrival[k][v].head then
        error "flit of another packet arrives inside an open packet";
      endif;
      if ghost_position[c] != arrival[k][v].next then
        error "cells of a packet arrive out of order";
      endif;
      if tail then
        arrival[k][v].open := false;
        undefine arrival[k][v].source;
        undefine arrival[k][v].head;
        undefine arrival[k][v].next;
      else
        arrival[k][v].next := arrival[k][v].next + 1;
      endif;
    endif;
    if tail != (ghost_position[c] = ghost_length[c] - 1) then
      error "tail mark does not match the packet length";
    endif;

    -- Push into the sink FIFO
    if fifo[k][v].count = FIFO_DEPTH then
      error "flit arrives at a full sink FIFO";
    endif;
    slot := fifo[k][v].count;
    fifo[k][v].entries[slot].cell := c;
    fifo[k][v].entries[slot].head := head;
    fifo[k][v].entries[slot].tail := tail;
    fifo[k][v].entries[slot].source := p;
    fifo[k][v].count := slot + 1;

    -- Advance the source, releasing the VC at the tail
    undefine pending[p][v].cells[i];
    pending[p][v].sent := i + 1;
    if tail then
      owned[k][v] := false;
      undefine owner[k][v];
      clear_pending(p, v);
      active[p] := false;
    endif;
  end;
end;

-- Sink consumer pops a flit and returns its credit

ruleset k : sink_t; v : vc_t do
  rule "consumer pops flit"
    fifo[k][v].count > 0 & !(v = VC_BE & k = 0 & be_stalled)
  ==>
  var entry : flit_t;
  var c : cell_t;
  var n : flit_count_t;
  begin
    entry := fifo[k][v].entries[0];
    for i : 0..FIFO_DEPTH-1 do
      if i + 1 < fifo[k][v].count then
        fifo[k][v].entries[i] := fifo[k][v].entries[i + 1];
      endif;
    endfor;
    undefine fifo[k][v].entries[fifo[k][v].count - 1];
    fifo[k][v].count := fifo[k][v].count - 1;
    return_credit(entry.source, k, v);

    c := entry.cell;
    n := consumer[k][v].count;
    if entry.head != (n = 0) then
      error "consumer sees a head flit inside a packet or a body flit first";
    endif;
    if ghost_position[c] != n then
      error "consumer receives the cells of a packet out of order";
    endif;
    if n > 0 then
      if ghost_head[c] != consumer[k][v].cells[0] then
        error "consumer receives cells of two packets as one";
      endif;
    endif;
    consumer[k][v].cells[n] := c;
    consumer[k][v].count := n + 1;

    -- Deliver the frame at the tail and free its cells
    if entry.tail then
      if n + 1 != ghost_length[c] then
        error "packet delivered with missing cells";
      endif;
      for i : flit_index_t do
        if i <= n then
          free_cell(consumer[k][v].cells[i]);
        endif;
      endfor;
      consumer[k][v].count := 0;
      undefine consumer[k][v].cells;
    endif;
  end;
end;

rule "best-effort consumer of sink 0 stalls forever"
  stall_allowed & !be_stalled
==>
begin
  be_stalled := true;
end;

-- Safety properties

invariant "every cell has exactly one owner"
  forall c : cell_t do holder_count(c) = 1 end;

invariant "credits and queued flits add up to the FIFO depth"
  !SHARED_CREDIT
  | forall k : sink_t do forall v : vc_t do
      credit[k][v] + fifo[k][v].count = FIFO_DEPTH
    end end;

invariant "a sink VC is owned only by a source with a packet for it"
  forall k : sink_t do forall v : vc_t do
    owned[k][v] ->
      (pending[owner[k][v]][v].valid
       & pending[owner[k][v]][v].sink = k
       & pending[owner[k][v]][v].phase = GRANTED)
  end end;

invariant "a granted packet owns its sink VC"
  forall p : producer_t do forall v : vc_t do
    (pending[p][v].valid & pending[p][v].phase = GRANTED) ->
      (owned[pending[p][v].sink][v] & owner[pending[p][v].sink][v] = p)
  end end;

-- Progress properties. Each must be reachable again from every reachable
-- state, which rules out deadlock and livelock of the named traffic.

liveness "scheduled traffic drains past a stalled best-effort consumer"
  forall c : cell_t do free[c] | ghost_vc[c] = VC_BE end;

liveness "all traffic drains when no consumer stalls"
  stall_allowed | forall c : cell_t do free[c] end;
