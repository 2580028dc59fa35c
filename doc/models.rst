Protocol models
===============

Two Murphi models check the protocols of the block where concurrent requests
meet on shared state. The first covers the cell fabric and the ownership of
buffer cells, as messages between producers, allocators and sinks. The second
covers the FRER recovery pipeline clock by clock, with its forwarding, its
walker and its register accesses. The decisions that the models forced are
part of the specification, and every counterexample they found is kept as a
configuration that must still fail and as a directed test for the unit
testbench.

Running the models
------------------

You need the model checker Rumur (Debian package ``rumur``, version
2025.02.02 here). The models run outside CI:

.. code-block:: sh

   apt-get install -y rumur
   make model

``make model`` runs ``make -C model``. For each configuration it copies the
model into ``build/model/``, applies the configuration's edits to the
constants at the top of the model, generates the verifier with Rumur,
compiles it with ``gcc -O2 -mcx16`` and runs it with a limit of five minutes.
A design configuration passes only when the verifier reports no error. A
counterexample configuration sets a design switch to a rejected alternative
and passes only when the verifier reports the expected error, so a change to
the model that hides a known failure is noticed. Each run leaves its log in
``build/model/NAME.log``, with the full trace for a counterexample. The
target stops with an error at the first configuration that gives another
result or runs out of time.

Cell fabric model
-----------------

``model/fabric.m`` describes the fabric at the smallest size at which
requests collide: two producers, two sinks, the scheduled (S) and best-effort
(BE) virtual channels (VCs), four cells, packets of one and two flits, and a
sink VC FIFO of two flits (one flit in the ``fabric_depth1`` run). It
contains these agents:

- A producer takes cells from the free list, writes a frame into them and
  queues the packet on its pending list for the frame's VC. Each list holds
  one packet. A completed BE frame that finds its list full is dropped as
  congested, a completed S frame waits in the producer, and a frame that
  finds too few free cells is dropped for lack of buffer. These drops leave
  no state behind.
- The head flit of a queued packet requests its sink VC. A round-robin
  arbiter per sink VC grants one requester, which owns the VC until its tail
  flit passes.
- A source sends one flit per step, and it needs a credit for the sink VC.
  It sends an S flit before a BE flit, and a BE flit into a sink waits while
  an S flit for that sink can go.
- The sink consumer pops one flit at a time, returns a credit at each pop and
  frees the packet's cells after its tail. The BE consumer of sink 0 can stop
  at any point and never pop again, as a host that stops reading would.

Every allocated cell carries a ghost record of its packet: head cell,
position, length, sink and VC. A message that the receiving state does not
expect is an error: a flit on a VC that its source does not own, a head flit
while another packet is open on the sink VC, a flit of another packet or out
of order inside an open packet, a tail mark that disagrees with the length, a
flit into a full FIFO, a credit above the FIFO depth, a head flit inside a
packet at the consumer, and a cell freed twice.

.. list-table:: Fabric properties
   :header-rows: 1

   * - Property
     - Check
   * - Every cell has exactly one owner: the free list, a producer, a sink
       FIFO or a sink consumer
     - invariant over all cells
   * - A sink VC carries the flits of one packet from head to tail
     - checks at flit arrival and at the consumer
   * - Credits never go below zero or above the FIFO depth, and the credits
       of a sink VC plus its queued flits equal the depth
     - checks at each spend and return, and an invariant
   * - Every packet is delivered once, whole, with its cells in order
     - consumer checks, the one-owner invariant and the drain property
   * - A sink VC is owned only by the source whose granted packet uses it
     - invariant
   * - S traffic drains although the BE consumer of sink 0 has stopped
       forever
     - liveness: from every reachable state a state without S cells is
       reachable
   * - All traffic drains when no consumer stops
     - liveness: from every reachable state a state with every cell free is
       reachable

The two liveness properties are the deadlock check. Rumur's own deadlock
check is turned off for this model, because a stopped BE consumer that holds
every cell rightly leaves nothing to do.

The fabric model leaves out:

- the full size of six sources, six sinks, four-flit FIFOs and packets of up
  to 48 flits
- the head descriptor, the link RAM, the accounts and their reserved cells
  (here a stopped BE sink can hold every cell, and S frames then drop for
  lack of buffer)
- the order of the free list, since any free cell can be taken
- latency. A flit crosses the switch into the sink FIFO in one step, a grant
  takes effect at once and a credit returns in the step of its pop, so the
  sink's limit of one flit per clock appears only as the S priority.
- fairness over time. The liveness properties show that draining is always
  possible, not that round robin serves a waiting source within a bound,
  and this model does not check that bound.

FRER recovery pipeline model
----------------------------

``model/frer.m`` steps the recovery pipeline one clock per rule. In each
clock the arbiter admits at most one request, from one of the four receive
contexts (two per port), the walker or the register interface, and every
stage moves on. The recommended pipeline has three stages after admission
and a retire register, and the state RAM is a synchronous RAM that is
addressed at admission.

.. list-table:: Recovery pipeline, for a request admitted in clock t
   :header-rows: 1

   * - Clock
     - Stage
     - Work
   * - t
     - admit
     - The request is registered and its stream index addresses the state
       RAM. The RAM read misses the write made in this clock.
   * - t+1
     - read
     - The operand is the newest state of the stream: the state computed in
       this clock by the request admitted in t-1, else the state written in
       this clock by the request admitted in t-2, else the retire register
       (the state written in clock t by the request admitted in t-3), else
       the RAM data. Each source counts only if its stream matches.
   * - t+2
     - compute
     - Vector recovery on the operand gives the new state, the verdict and
       the counter increments.
   * - t+3
     - write
     - The new state is written, the verdict returns to the context and
       read data returns to the register interface.
   * - t+4
     - retire
     - The retire register holds the state written in t+3 for one clock.

The stream state holds the take-any flag, the recovery sequence number, the
history bits, the history length, the time of the last pass and the passed
counter. The requests are:

- a frame request (stream, sequence number) from a context, which has at
  most one request outstanding. The model lets the number be any value, so
  duplicates, reordering, rogue numbers and wrap all occur.
- a walker visit to a stream, in any clock
- a read-and-clear of the passed counter, and a write of the history length
  (2 to 4), one register access at a time

Time is abstract. A tick advances the time, and the reset timeout is one
tick. A stream is past its timeout when it is not in take-any and a tick has
come since its last pass. The time is kept modulo 2, which cannot tell one
tick from two, so a tick waits while a stream is past its timeout and not yet
reset. This stands for the rule that the walker resets every such stream
before its time difference can wrap.

The model keeps a reference of each stream in admission order. It holds the
set of numbers that passed and are still inside the history, the newest
passed number, the length, the take-any flag and whether the timeout has
passed. Every request is compared with it in the compute stage, where the
request takes effect:

.. list-table:: FRER properties
   :header-rows: 1

   * - Property
     - Check
   * - No sequence number passes twice within the history
     - a pass of a number that the reference holds is an error
   * - A number is lost only if every copy was lost or dropped
     - the first copy of a number inside the history must pass, a frame
       inside the history is never rogue, and the lost count must equal the
       numbers that leave the history without having passed
   * - Take-any after the timeout
     - the first frame after the timeout, a reset or a length write passes,
       and a stream is never reset before its timeout
   * - Counters consistent with the decisions
     - each request's increments of passed, discarded, out-of-order, rogue,
       lost and resets equal those the reference derives from the verdict,
       and a read-and-clear returns the passed count since the previous
       clear
   * - Replies match requests
     - a verdict to a context with no request, or a register reply with no
       access in progress, is an error

To keep the run short the model rotates every stored sequence number after
each step, so that the newest passed number of stream 0 reads 0
(``ROTATE_SEQUENCE``). Recovery depends only on differences of numbers, so
this only merges states that differ by a rotation. The counterexample runs
turn it off to keep their traces readable.

The ``frer`` run has one stream, four contexts, a sequence space of 8 and a
history length of 2 to 4. The ``frer_two_streams`` run has two streams, two
contexts, a sequence space of 4, a history length of 2 and no register
access. Its two contexts and the walker still fill the three stages with
requests of either stream, and the run checks that forwarding never takes
the state of another stream.

The FRER model leaves out:

- the full size of 256 streams, 16-bit sequence numbers and a 32-bit
  history
- three frame requests of two streams in flight at once, since the
  two-stream run has two contexts
- the stored values of every counter but the passed counter, which is kept
  modulo 2 (the other five are checked per request), and the tagless
  counter, since every request carries a sequence number
- sequence generation for the packer
- the arbiter's policy, since any waiting requester may win in any clock,
  which covers round robin and every fixed priority
- where the counters live. The model keeps the passed counter in the stream
  state. Where the specification keeps the FRER counters in the statistics
  unit, the read-and-clear rule below applies to that unit's pipeline, and
  this model does not check it there.

Results
-------

The figures below were measured by ``make model`` on an 8-core machine that
was running other jobs at the same time, so the times vary with load. A
design run explores every reachable state. A counterexample run stops at its
first error, except ``fabric_one_packet_per_source``, whose liveness check
needs the whole state space first. The whole target took 12 minutes 11
seconds.

.. list-table:: Model runs measured by ``make model``
   :header-rows: 1

   * - Run
     - Configuration
     - Result
     - States
     - Time
   * - ``fabric``
     - as described, FIFO depth 2
     - no error
     - 286,716
     - 54 s
   * - ``fabric_depth1``
     - FIFO depth 1
     - no error
     - 188,604
     - 33 s
   * - ``frer``
     - one stream, four contexts, sequence space 8, history length 2 to 4
     - no error
     - 847,136
     - 196 s
   * - ``frer_two_streams``
     - two streams, two contexts, sequence space 4, history length 2, no
       register access
     - no error
     - 1,311,960
     - 63 s
   * - ``fabric_source_credit``
     - credit counters per source
     - flit arrives at a full sink FIFO
     - 15,069
     - 3 s
   * - ``fabric_one_packet_per_source``
     - one packet in progress per source
     - S traffic fails to drain (liveness)
     - 581,424
     - 119 s
   * - ``frer_no_forwarding``
     - no forwarding
     - number passes twice
     - 2,588
     - under 1 s
   * - ``frer_forward_from_compute``
     - forwarding from the compute stage only
     - number passes twice
     - 25,467
     - 1 s
   * - ``frer_forward_from_compute_and_write``
     - forwarding from the compute and write stages, no retire register
     - number passes twice
     - 132,448
     - 7 s
   * - ``frer_walker_outside``
     - walker with its own read and write, outside the pipeline
     - stream reset before its timeout
     - 506,191
     - 34 s

These times are those of the run made when the models were added. A later
run of ``frer`` on two shared cores took longer (README, Known issues).

Decisions for the specification
-------------------------------

Cell fabric
~~~~~~~~~~~

1. The credits of a sink VC belong to the sink VC. One counter per sink VC
   holds its free FIFO slots, and only the source that owns the VC spends
   from it. Counters kept per source, each starting at the FIFO depth,
   overflow the FIFO when ownership passes while the previous packet's flits
   are still queued (``fabric_source_credit``).
2. A source has one packet in progress per VC and interleaves their flits,
   sending an S flit first in every clock. A source with one packet in
   progress at a time lets a BE packet that waits for credit block every S
   packet behind it, although its pending lists serve S first
   (``fabric_one_packet_per_source``).
3. The VC is released in the clock its tail flit crosses the switch, and the
   next head flit can be granted in the following clock. This keeps packet
   order because every flit reaches the sink FIFO a fixed number of clocks
   after it crosses the switch.
4. A completed S frame that finds the S pending list full waits in its
   producer. The specification must size the S list so that this cannot
   happen at the stated loads, or name a drop reason for it.
5. A BE consumer that stops keeps its cells. The accounts' reserved cells
   must keep S producers supplied while it does, which this model does not
   check.

FRER recovery
~~~~~~~~~~~~~

1. The pipeline has three stages after admission (read, compute, write)
   and a retire register, and the verdict returns three clocks after
   admission. The operand is forwarded from the compute stage (request
   admitted one clock earlier), the write stage (two clocks earlier) and
   the retire register (three clocks earlier). A request admitted four or
   more clocks later reads the RAM, and the RAM's result for a read and a
   write of one address in the same clock is never used. Forwarding that
   stops at the write stage fails (``frer_forward_from_compute_and_write``),
   and so do forwarding from the compute stage alone
   (``frer_forward_from_compute``) and no forwarding
   (``frer_no_forwarding``).
2. Two copies of one number from two contexts in the same clock are admitted
   in consecutive clocks. Which context goes first is free. The first
   admitted copy gets the verdict that recovery gives the number, and the
   later copy is discarded as a duplicate. The same holds for copies in
   adjacent clocks or any number of clocks apart, as long as the number
   stays in the history and the timeout has not passed.
3. A frame request for a stream past its timeout applies the timeout itself:
   it counts one reset and passes as take-any, whether or not the walker has
   visited the stream.
4. A walker visit and a frame request for one stream are never admitted in
   the same clock. The one admitted first takes effect first, and the other
   sees its result. The walker resets a stream only if it is not in take-any
   and no frame passed within the timeout, judged on the forwarded state.
   A stream that received a frame in the clock before the walker's visit is
   therefore left alone, and a stream past its timeout counts exactly one
   reset whichever comes first.
5. A read-and-clear of a counter is one pipeline request. It returns the
   count including every increment of requests admitted before it, and
   clears it. Increments of requests admitted after it count from zero. A
   clear and an increment in the same clock therefore never lose the
   increment.
6. A write of the history length takes effect in pipeline order. It resets
   the stream (take-any, history cleared, recovery sequence number set to
   the largest value) and counts one reset. Writing the current length is
   the reset command.
7. A take-any pass counts passed only. A pass one ahead of the
   recovery number counts passed. A pass further ahead, or of a late number
   inside the history, counts passed and out-of-order. A duplicate counts
   discarded, and a rogue frame counts rogue only, not discarded. Lost
   counts, at each advance of the history, the numbers that leave it without
   having passed. After a reset the history holds only the taken number, so
   the following advances count up to the history length minus one of the
   numbers below it as lost, even where they passed before the reset.
8. The time of the last pass changes only on a pass. A discarded or rogue
   frame does not restart the timeout.
9. The walker must reset every stream past its timeout before the 32-bit
   time difference wraps. The specification must bound the reset timeout so
   that the timeout plus one full walker sweep stays within the 2.1 s range
   of a wrap-safe 32-bit nanosecond difference.

Directed tests from the counterexamples
---------------------------------------

Each counterexample below comes from a configuration of ``make model``. The
short trace is the model's, and the test is stated for the full design.

Duplicate pair at every distance (FRER)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Trace of ``frer_no_forwarding``, with stream 0 in take-any after the init
sweep:

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - 1
     - context 2 request (stream 0, number 0) admitted
   * - 2
     - context 0 request (stream 0, number 0) admitted
   * - 3
     - the first request is computed: take-any, it passes
   * - 4
     - the second request is computed on the RAM value read at its
       admission in clock 2, still take-any, and passes again

In the trace of ``frer_forward_from_compute`` the same pair is admitted in
clocks 1 and 3, with nothing in clock 2. In clock 4 the second request takes its
operand from the RAM data read in clock 3, while the first request's state
is being written, and in clock 5 it passes again.

In the trace of ``frer_forward_from_compute_and_write`` the same pair is
admitted in clocks 1 and 4, with nothing in clocks 2 and 3. The second request's RAM read
in clock 4 misses the first request's write in that clock, and without the
retire register it passes again in clock 6.

Stimulus: reset the stream with a history-length write. Then drive a request
(stream s, number n) on the port A express context and the same request on
the port B express context, g clocks apart, for g = 0 (same clock), 1, 2, 3,
4 and 5, with no other requests. The second request then takes its operand
from the compute stage (g = 0 and 1), the write stage (g = 2), the retire
register (g = 3) or the RAM (g = 4 and 5). Repeat every gap with the stream
out of take-any: first pass n-2 and n-1, then send the pair with number n.
Repeat the gaps of 1 to 3 with a request for another stream between the two.

Expected: in every case exactly one of the two requests passes and the other
is discarded as a duplicate. The passed and discarded counters each rise by
one for the pair, and no other counter changes. For g = 0 either context may
pass.

Walker visit against a frame after the timeout (FRER)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Trace of ``frer_walker_outside``, where the walker reads the RAM directly and
writes its reset one clock later:

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - 1
     - context 2 request (stream 0, number 0) admitted. It passes as
       take-any and is written in clock 4.
   * - 4
     - context 3 request (stream 0, number 0) admitted
   * - 4 to 5
     - the timeout expires
   * - 5
     - the walker reads stream 0 from the RAM, finds it past its timeout and
       decides to reset it. The context 3 request takes the same state from
       the retire register.
   * - 6
     - the context 3 request applies the timeout, counts a reset and passes
       number 0 as take-any. The walker's reset is written after it, so the
       stream is in take-any again and the next copy of 0 would pass as well.

Stimulus: on stream s, pass number n on port A, then send nothing for s until
its reset timeout has expired. Then admit a request (s, m) from port B in
clock c and force the walker's visit to s in clock c + d, for d = -2, -1, 1,
2 and 3. Three clocks after the port B verdict, send (s, m) from port A.

Expected: the port B request passes as take-any, the walker changes nothing
after it (for d < 0 the walker's reset comes first and the port B request
then takes any), and the port A copy of m is discarded as a duplicate. The
resets counter rises by exactly one, passed by one for m, and discarded by
one.

Credit hand-over between owners (fabric)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the trace of ``fabric_source_credit``, with per-source credit counters,
the S consumer of sink 0 does not pop. Source 0 queues a one-flit S packet and
source 1 a two-flit S packet, both for sink 0. Source 0 is granted the VC
and sends its flit, and its tail releases the VC. Source 1 is granted and,
with its own counter still at the full depth of two, sends both flits into a
FIFO that has one free slot, so a flit arrives at a full sink FIFO.

Stimulus: hold the S consumer of one sink (for example the unpacker) not
ready. Send a three-flit S packet to it from one source (Ethernet ingress A),
then a three-flit S packet to the same sink from another source (Ethernet
ingress B). Then release the consumer.

Expected: the second source is granted after the first source's tail and
sends exactly one flit, then waits. The S FIFO of that sink never holds more
than four flits. After the release the remaining flits follow one per
returned credit, both packets arrive whole and in order, and the sink VC's
credit count returns to four.

The fabric unit test ``source_credit`` runs this stimulus on both VCs with a
first packet of one to four flits and a second packet of 12 flits, so that the
flits the second source may not send stay visible at the source.

Scheduled traffic past a stalled best-effort packet (fabric)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the trace of ``fabric_one_packet_per_source``, with one packet in
progress per source, the run reports the liveness failure after a longer
trace, whose length varies from run to run because that run uses every
thread, and which ends in a stuck state. The shortest sequence to such a
state starts when the BE consumer of sink 0 stops. Source 1 sends a two-flit BE packet to sink
0, which fills its BE FIFO. Source 0 is granted the BE VC of sink 0 for its
next BE packet but has no credit. Source 0 then queues an S frame for sink 0,
which can never start because its BE packet never finishes.

Stimulus: the host stops reading. Fill the BE FIFO of the host sink from
Ethernet ingress B, then complete a BE frame of two or more cells for the
host at Ethernet ingress A, so that it is granted with no credit. Then
complete containers (S, for the unpacker) at Ethernet ingress A, and later
let the host read again.

Expected: every container is delivered while the BE packet at Ethernet
ingress A stays granted and waiting, and no container is dropped or delayed
by it. BE frames completed at Ethernet ingress A while its BE list is full
are dropped as congested. When the host reads again, the waiting BE packets
arrive whole and in order.

The fabric unit test ``one_packet_per_source`` runs the fabric's part of this
stimulus with the unpacker and the host's S VC as scheduled sinks. The
congested drop belongs to the producer and is not part of it.
