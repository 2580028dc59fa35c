FRER recovery
=============

The FRER unit (``kgw_frer``) holds the sequence generator described in the
FRER sequence generator chapter and the sequence recovery shared by both
Ethernet ports. Recovery follows the vector recovery algorithm of IEEE
802.1CB-2017 (clause 7.4.3.4) for every one of the 256 streams. Four receive
contexts send requests. Contexts 0 and 1 are the express and preemptable
receive contexts of port A, and 2 and 3 those of port B. Each request names a
stream, says whether the frame carried an R-TAG, and gives its sequence
number. The unit answers with a verdict.

Ports
-----

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset
   * - ``operational``
     - in
     - Block out of init. No port accepts a transfer before it is high.
   * - ``init_done``
     - out
     - Both the generator sweep and the recovery sweep have ended
   * - ``csr``
     - ``kgw_csr_if.unit``
     - FRER register window (0x5000)
   * - ``tables``
     - ``kgw_table_if.unit``
     - Table 8 ``TABLE_FRER_STREAM``
   * - ``stat``
     - ``kgw_stat_if.reporter``
     - Recovery counter events
   * - ``time_bus``
     - ``kgw_time_if.sink``
     - ``monotonic_ns`` for the reset timeout
   * - ``generate_port``
     - ``kgw_frer_gen_if.generator``
     - Sequence generation for the packer
   * - ``contexts[4]``
     - ``kgw_frer_rec_if.recovery``
     - Recovery requests and verdicts
   * - ``timeout_reset``
     - out
     - High in the compute clock of every request that finds its stream
       expired and resets it, table writes excepted. It sets the
       ``FRER_TIMEOUT`` interrupt bit.

Recovery
--------

A stream whose ``ENABLE`` bit is clear passes every frame with
``FRER_PASS``, keeps no state and counts nothing. For an enabled stream the
unit first applies the reset timeout (below) and then decides as follows,
where ``delta`` is the signed 16-bit difference between the frame's sequence
number and the stream's recovery sequence number, and ``L`` is the stream's
history length.

.. list-table:: Verdicts of an enabled stream
   :header-rows: 1

   * - Case
     - Verdict
     - State change
     - Counters
   * - ``req_tagged`` low
     - Pass
     - None
     - ``STAT_FRER_TAGLESS``
   * - Take-any set
     - Pass
     - Take-any cleared, recovery number set to the frame's, history holds
       only bit 0, stamp set
     - ``STAT_FRER_PASSED``
   * - ``delta >= L`` or ``delta <= -L``
     - Rogue
     - None
     - ``STAT_FRER_ROGUE``
   * - ``-L < delta <= 0`` and history bit ``-delta`` set
     - Discard
     - None
     - ``STAT_FRER_DISCARDED``
   * - ``-L < delta <= 0`` and history bit ``-delta`` clear
     - Pass
     - History bit ``-delta`` set, stamp set
     - ``STAT_FRER_PASSED``, ``STAT_FRER_OUT_OF_ORDER``
   * - ``0 < delta < L``
     - Pass
     - History shifted up by ``delta`` and bit 0 set, recovery number set to
       the frame's, stamp set
     - ``STAT_FRER_PASSED``, ``STAT_FRER_OUT_OF_ORDER`` when ``delta`` is
       not 1, and one ``STAT_FRER_LOST`` for every history bit that leaves
       position ``L-1`` clear

History bit ``k`` stands for the number ``k`` below the recovery sequence
number. Only bits 0 to ``L-1`` are kept. A rogue or discarded frame leaves
the stamp alone, so it does not keep a stream alive.

Both rogue and discard verdicts mean that the receive context drops the
frame. The Ethernet ingress counts that drop as ``DROP_FRER_DISCARD``, and
the FRER unit never counts it.

A recovery reset sets take-any, sets the recovery sequence number to 65,535
and clears the history. It is counted with ``STAT_FRER_RESETS``.

Reset timeout
~~~~~~~~~~~~~

Time is kept in ticks of 1,024 ns, taken as ``monotonic_ns[31:10]`` (22
bits). The stamp is the tick of the last passed frame. An enabled stream
with take-any clear and a nonzero ``TIMEOUT`` has expired when
``(tick - stamp) mod 2^22 >= TIMEOUT``. An expired stream is reset before
the frame is decided, so the first frame after a timeout is taken. Every
request of the pipeline applies the timeout in the same way, table and
register reads included. The tick
used for a request is the one of the clock two clocks after the request is
accepted (the compute clock).

A background walker visits one stream every 8 clocks, in index order, and
resets an expired stream, so every stream is visited within 2,048 clocks.
Because a frame applies the timeout itself, the walker changes only when a
reset is counted, never a verdict. A ``TIMEOUT`` of 0 turns the timeout
off. ``TIMEOUT`` is at most 2,097,151 ticks (about 2.15 s), which keeps the
22-bit age from wrapping before the walker resets the stream.

Pipeline and shared state
-------------------------

All stream state lives in one RAM word per stream. Every agent that reads or
writes it (context requests, walker visits, register accesses and table
accesses) goes through one read-modify-write pipeline. An arbiter admits at
most one request per clock, in this priority order:

1. a table access,
2. a register access that enters the pipeline (``STREAM_STATE`` read,
   ``STREAM_VISIT`` write),
3. a due walker visit,
4. the contexts, in round-robin order.

A request sees the effect of every request admitted before it, on any
stream, in admission order. Two requests on one stream in the same clock are
ordered by the arbiter. Requests in adjacent clocks take the newer state by
forwarding. The pipeline is the one checked by the FRER model in the
protocol models chapter, with read, compute and write stages and forwarding
from the compute and write stages. The RAM read issued in the admission clock
misses the write of that same clock, so the result written in the previous
clock is forwarded too.

The verdict comes back on ``resp_valid`` of the requesting context exactly
three clocks after the request is accepted. ``req_ready`` is high only in a
clock where the request is admitted, so a context must hold ``req_valid`` and
its fields until then. Admission also waits while fewer than five places
are free in the eight-entry event buffer, so the statistics port can stall
the contexts but never loses an event.

Frames of one stream on different contexts are judged in the order in which
their recovery requests are admitted, which is free for frames whose last
beats are less than 14 clocks apart. The Ethernet ingress raises a request
11 or 12 clocks after a frame's last beat, or 16 to 21 clocks when the port
meters the stream, and the arbiter can then hold it up to 4 clocks behind a
walker visit and the three other contexts. These figures assume frames
longer than 24 bytes, MACs that deliver at no more than line rate, a buffer
manager, fabric and statistics port that take every request when it is
offered, and no table or register access, and the spread can be larger
otherwise.

Counter events
--------------

Events go out in the stream set (``STAT_SET_STREAM``) with the stream as
index, one per clock. The events of one request are sent together, in this
order: resets, passed, discarded, out-of-order, rogue, tagless, then the lost
events. A table write counts one reset.

Registers
---------

Offsets are word offsets inside the FRER window. Every other offset answers
``resp_error``.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - Bit 0 is ``init_done``
   * - 0x001
     - ``STREAM_SELECT``
     - RW
     - 0
     - Bits 7:0 select the stream read by ``STREAM_STATE``
   * - 0x002
     - ``STREAM_STATE``
     - RO
     - none
     - Reads the selected stream through the pipeline: bit 0 take-any,
       bit 1 enable, bits 13:8 history length, bits 31:16 recovery sequence
       number. The timeout is applied first, as for a frame, and the
       history is captured for ``STREAM_HISTORY``.
   * - 0x003
     - ``STREAM_HISTORY``
     - RO
     - 0
     - The history captured by the last ``STREAM_STATE`` read
   * - 0x004
     - ``STREAM_VISIT``
     - WO
     - none
     - Writing a stream index in bits 7:0 makes one walker visit on that
       stream through the pipeline. Reads answer ``resp_error``.

``STREAM_STATE`` and ``STREAM_VISIT`` answer one clock after their pipeline
write stage, the other registers one clock after they are accepted. Only one
register access is in progress at a time. A request that arrives while a
``STREAM_STATE`` read or a ``STREAM_VISIT`` write is in the pipeline waits
with ``req_ready`` low until that access has been answered.

Stream table
------------

``TABLE_FRER_STREAM`` (id 8) has 256 entries, one per stream.

.. list-table:: Stream table entry
   :header-rows: 1

   * - Bits
     - Field
     - After init
     - Description
   * - 0
     - ``ENABLE``
     - 0
     - Recovery is applied to the stream
   * - 13:8
     - ``LENGTH``
     - 2
     - History length, 1 to 32
   * - 52:32
     - ``TIMEOUT``
     - 0
     - Reset timeout in ticks of 1,024 ns, 0 for none

Every other bit is written as zero and reads as zero. A write stores the
fields and resets the stream's recovery, counting one ``STAT_FRER_RESETS``
event. A write with ``LENGTH`` of 0 or above 32, a table id other than 8
or an index above 255 answers ``resp_error`` and changes nothing. Reads and
writes go through the pipeline and answer one clock after its write stage.
The unit accepts table accesses at any time. During a commit
(``pause_request`` high) no context request is admitted, and ``paused``
rises once no context request is left in the pipeline, at most four clocks
after ``pause_request``.

Reset and init
--------------

After ``rst_n`` rises the unit writes the after-init entry into all 256
stream words, one per clock, while the generator clears its counters. Both
take 256 clocks. Until ``operational`` is high no context, register or table
request is accepted. The stream state is not kept across a reset.

Verification
------------

The unit testbench is in ``dv/unit/frer``. It holds its own model of
802.1CB vector recovery, written from the standard, and applies every
accepted request to it in admission order. Every verdict, table read and
state read is compared with the model, the answer to a table write or a
refused table access must carry zero data, and at the end of each test every
counter of every stream is compared. The statistics port is back-pressured
at random in every test. A background walker visit may count a reset that
the model has not yet applied, and the counter check allows exactly that one
extra reset on a stream that has expired. The number of clocks with
``timeout_reset`` high must equal the model's resets by timeout plus those
allowed walker resets.

The checker ``kgw_frer_chk`` keeps the last 64 passes of tagged frames of
every enabled stream since the stream's last table write, with the tick of
each pass, and reports a pass of a number among them unless the stream's
timeout could have expired since. Recovery is also proved at a small size
(``make formal``), as described in the Formal proofs chapter.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it does
   * - ``basic``
     - In-order, duplicate, out-of-order, rogue, lost, tagless and disabled
       cases on one stream, with the pass pattern also checked by hand
   * - ``acceptance``
     - Four streams over 20,000 sequence numbers each, 2% independent loss
       and 1% duplication on each link, one stream across the 16-bit wrap.
       No number passes twice, every number delivered by one link passes
       once, and no number lost on both links passes
   * - ``wrap_outage``
     - Both links out across the wrap for longer than the timeout, one link
       out across the wrap while the other carries on, and a jump past the
       history within the timeout (rogue, then taken after the timeout)
   * - ``pairs``
     - A duplicate pair on every ordered pair of contexts, zero to four
       clocks apart
   * - ``walker_pairs``
     - A stream expires and a duplicate pair meets a forced visit
       (``STREAM_VISIT``) at every offset from two clocks before to four
       after
   * - ``register``
     - Table writes, table reads and state reads meeting requests on the
       same stream, refused accesses, and the commit pause
   * - ``register_overlap``
     - A ``STATUS`` read or a second state read presented in the clock after
       a state read is taken, without waiting for its answer
   * - ``murphi_cex``
     - The FRER model's counterexamples: a duplicate pair one, two and
       three clocks apart (no forwarding, compute-only forwarding) and a
       walker visit on an expired stream followed by a duplicate pair
       (walker outside the pipeline)
   * - ``random``
     - 12,000 frames on eight streams near a moving window, random history
       lengths and timeouts, time jumps, table and register accesses
   * - ``reset_traffic``
     - Reset while all contexts request, a request and a register read in
       the first clock after init, then random traffic

The forwarding tests were checked against two copies of the unit with a
forwarding path removed (the compute stage, the retired result). The
``pairs`` and ``murphi_cex`` tests fail on both copies.
