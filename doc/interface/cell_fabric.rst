Cell fabric
===========

The cell fabric (``kgw_cell_fabric``) moves frames between the units as
packets of flits. A flit carries one cell handle, and a frame travels as one
packet with one flit per cell. Six sources and six sinks are joined by two
virtual channels (VCs), scheduled (S) and best-effort (BE). Each sink has a
buffer of ``FIFO_DEPTH`` flits per VC. A round-robin arbiter per sink VC
grants the VC to one source at a time, and that source owns it from the head
flit of a packet until its tail flit has passed (wormhole switching). Flits
are sent only against credits for the sink buffer, so a buffer never
overflows and a stalled consumer holds back only the VC it stalls.

The design follows the wormhole virtual-channel router in *Hardware Design,
Synthesis, and Verification of a Multicore Communications API* by B. Meakin
and G. Gopalakrishnan (section "Wormhole Router with Virtual Channels"): two
VCs per channel with their own buffers and flow control, round-robin channel
arbitration, and a VC that carries one packet at a time. Unlike that router,
the fabric is pipelined, with registers at the input and the output of the
switch.

Each source lane has a two-flit input buffer. The switch takes at most one
flit from each source and gives at most one flit to each sink in every clock.
The switch output is registered and written into the sink VC buffer in the
next clock, and the consumer sees the head of that buffer. The fabric has no
registers, no tables, no statistics events and no init sweep.

Ports and parameters
--------------------

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``
     - in
     - Block clock, 333 MHz.
   * - ``rst_n``
     - in
     - Synchronous reset, active low.
   * - ``sources[NUM_SRC]``
     - ``kgw_fabric_src_if.fabric``
     - One port per source, indexed by ``source_e``.
   * - ``sinks[NUM_DST]``
     - ``kgw_fabric_sink_if.fabric``
     - One port per sink, indexed by ``sink_e``.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_SRC``
     - 6 (``NUM_SOURCES``)
     - Number of sources, at most 8.
   * - ``NUM_DST``
     - 6 (``NUM_SINKS``)
     - Number of sinks, at most 8.
   * - ``FIFO_DEPTH``
     - 4 (``SINK_FIFO_DEPTH``)
     - Flits per sink VC buffer, and credits per sink VC.

Each port has two lanes, one per VC. Bit ``vc`` of ``valid`` and ``ready``
and element ``vc`` of ``flit`` belong to lane ``vc``, where 0 is
``VC_SCHEDULED`` and 1 is ``VC_BEST_EFFORT``. A flit passes on a lane in a
clock where ``valid`` and ``ready`` are both high at the rising edge.

.. list-table:: Endpoint numbers
   :header-rows: 1

   * - Number
     - Source (``source_e``)
     - Sink (``sink_e``)
   * - 0
     - ``SRC_CAN_INGRESS``
     - ``SINK_PACKER``
   * - 1
     - ``SRC_ETH_INGRESS_A``
     - ``SINK_CAN_EGRESS``
   * - 2
     - ``SRC_ETH_INGRESS_B``
     - ``SINK_UNPACKER``
   * - 3
     - ``SRC_HOST_INGRESS``
     - ``SINK_HOST_EGRESS``
   * - 4
     - ``SRC_PACKER``
     - ``SINK_ETH_EGRESS_A``
   * - 5
     - ``SRC_UNPACKER``
     - ``SINK_ETH_EGRESS_B``

Flit format
-----------

A flit is the 112-bit ``flit_t`` of the package.

.. list-table:: Flit fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 111:109
     - ``endpoint``
     - On a source lane, the sink the packet goes to. On a sink lane, the
       source it came from.
   * - 108
     - ``head``
     - First flit of a packet.
   * - 107
     - ``tail``
     - Last flit of a packet. A one-flit packet has ``head`` and ``tail``
       both set.
   * - 106:96
     - ``handle``
     - Cell handle.
   * - 95:0
     - ``desc``
     - Descriptor, in the layout of the sink (``desc_*_t``). It is
       meaningful in the head flit.

The fabric replaces ``endpoint`` with the source number and carries every
other bit of every flit unchanged. It never reads ``handle`` or ``desc``.

Sending
-------

A producer offers a flit by raising ``valid`` on a lane. Once ``valid`` is
high, the producer must hold it and the flit unchanged until the flit is
taken. On each lane the packets must follow these rules:

* The first flit after reset, and the first flit after a tail, has ``head``
  set.
* Every later flit of the packet has ``head`` clear and the same
  ``endpoint`` as the head flit.
* ``endpoint`` is below ``NUM_DST``.
* A packet has at most 48 flits, the cells of a 1,522-byte frame. The grant
  bound below depends on this limit.

A flit that breaks these rules can stay at the head of its lane and block
it until reset. The bound checker reports every such flit.

The two lanes of a source are independent. A producer can send the flits of
a scheduled packet between the flits of a best-effort packet, and it should
keep one pending list per VC, because a full best-effort VC then never
delays its scheduled flits.

The fabric takes at most one flit per source in each clock. The scheduled
lane comes first. Its ``ready`` is high whenever its input buffer has room.
``ready`` of the best-effort lane is low in any clock where the scheduled
lane has ``valid`` and ``ready`` both high, so it depends on ``valid`` of
the scheduled lane in the same clock. ``ready`` never depends on ``valid``
of its own lane.

Allocation
----------

A head flit at the front of its input buffer requests its sink VC. When the
VC has no owner and has a credit, the round-robin arbiter of that VC grants
one of the requesting sources. The arbiter starts its search at the source
after the last one whose head flit it passed, so every requester is served
within one round. The granted source owns the VC until its tail flit passes,
and only the owner's flits enter the VC meanwhile. The next head flit for
the VC can pass in the clock after the tail, so packets follow each other
without an idle clock.

Each sink VC has one credit counter, which starts at ``FIFO_DEPTH``. A flit
passes only with a credit, which it spends as it passes, and the credit
returns in the clock after the consumer pops a flit from that VC. One
counter per sink VC is enough because a sink VC has one owner at a time.

In every clock each sink takes at most one flit. A scheduled flit that can
pass (owner or granted head, with credit) always goes, and the best-effort
VC of that sink waits. Each source sends at most one flit. Its best-effort
lane takes part in arbitration only in clocks where its scheduled lane
cannot send, because the scheduled lane has no flit, its sink VC has no
credit, or its sink VC is owned by another source. A scheduled head flit
that requests a free VC keeps the best-effort lane out of that clock even
when it loses the arbitration. The arbiter pointer moves only when the
granted head flit passes, so a best-effort head that loses its clock to
scheduled traffic at the sink keeps its turn.

Because the scheduled VC has its own buffers and credits, best-effort
traffic never delays scheduled traffic, at the source or at the sink.

Receiving
---------

Each sink lane presents the flit at the head of its VC buffer with ``valid``
high, and holds it until the consumer pops it with ``ready``. The consumer
can pop both lanes in the same clock, and it can keep ``ready`` low on a
lane for as long as it needs. The flits of one packet reach a sink lane in
order and without flits of other packets between them. The buffer can hold
the tail of one packet followed by the head of the next.

Packets from one source lane to one sink VC arrive in the order sent.
Packets from different sources reach a sink VC in the order the arbiter
grants them, and that order is free.

Latency and throughput
----------------------

.. list-table:: Timing
   :header-rows: 1

   * - Quantity
     - Value
   * - Source handshake to earliest pop at the sink
     - 3 clocks
   * - Grant to earliest pop at the sink
     - 2 clocks
   * - Credit round trip (spent at a grant, usable again)
     - 3 clocks
   * - Input buffer per source lane
     - 2 flits
   * - Sustained rate of one VC
     - FIFO_DEPTH / 3 flits per clock, at most 1
   * - Per source and per sink without contention
     - 1 flit per clock

A flit that passes the source handshake at rising edge *n* is granted at
edge *n* + 1 at the earliest and can be popped at edge *n* + 3. The credit
it spends at its grant is returned by the pop, and a grant at edge *n* + 4
can use it again. The round trip of 3 clocks is shorter than the four-flit
buffer, so one VC carries one flit per clock while its consumer pops every
clock. With a two-flit buffer a VC carries at most two flits in three
clocks.

Without contention, every source sends one flit per clock and every sink
receives one flit per clock, across packet boundaries. The ``throughput``
test of the unit testbench (``make test``) measures this over 3,000 clocks
per pattern, and every flit in it took exactly 3 clocks from handshake to
pop.

A consumer that stalls a VC holds at most ``FIFO_DEPTH`` flits of it in the
sink buffer and two more in the input buffer of the source lane that owns
it. With four-flit buffers a stalled VC therefore takes 6 flits of a packet
before ``ready`` of the sending lane stays low.

Grant bound
-----------

A head flit at the front of its input buffer is granted within

   N = (NUM_SRC - 1) x L\ :sub:`max`

counted clocks, where L\ :sub:`max` is the longest packet (48 flits). With
six sources, N = 240 clocks. In the worst case the arbiter serves every
other source once, each with a packet of L\ :sub:`max` flits, before the
waiting head.

A clock counts unless one of these holds:

* the sink VC has no credit,
* the sink VC is owned and its owner has no flit for it ready to send in
  that clock (for the best-effort VC, this includes clocks in which the
  owner sends a scheduled flit),
* for the best-effort VC, a scheduled flit can pass to the same sink.

For the best-effort VC the bound also requires that the source of the
waiting head sends no scheduled flit while it waits. Such a flit takes
priority and the head can lose its turn to a later source.

When every consumer pops in every clock and every producer sends its
packets without gaps, no clock is excused and N is the wait in clocks. The
``fairness`` test of the unit testbench (``make test``) runs six sources
into one sink VC with 48-flit packets, and the longest wait it measured was
240 clocks on each VC, exactly the bound.

Reset
-----

``rst_n`` is sampled at the rising edge of ``clk``. In the clock after every
edge with ``rst_n`` low, ``ready`` is low on every source lane and ``valid``
is low on every sink lane, so no flit is taken or offered in reset. Reset
empties every buffer and discards the flits in them, fills every credit
counter to ``FIFO_DEPTH``, clears every VC owner and returns every arbiter
pointer to source 0. ``ready`` rises in the clock after the first edge with
``rst_n`` high, so a flit offered in that clock passes at the next edge.

The producers and consumers are reset with the fabric. A producer must
start again with a head flit, and a consumer must expect a head flit on
each lane.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Head flits of several sources for one sink VC in one clock
     - The round-robin arbiter grants one, starting after the last source
       it served.
   * - Head flit for a sink VC owned by another source
     - It waits until the owner's tail flit has passed.
   * - Scheduled and best-effort flit for one sink in one clock
     - The scheduled flit passes.
   * - Scheduled and best-effort flit of one source in one clock
     - The scheduled flit passes if it can. Otherwise the best-effort flit
       can.
   * - Grant and consumer pop on one sink VC in one clock
     - Both take effect, and the credit count is unchanged.
   * - Tail flit of one packet and head flit of the next on one sink VC
     - The head flit can pass in the clock after the tail.
   * - Pops of both lanes of a sink in one clock
     - Both are taken.
   * - Packets of different sources for one sink VC
     - Their order at the sink is free.

Verification
------------

The bound checker ``kgw_cell_fabric_chk`` is bound into every instance of
the fabric and holds the concurrent assertions listed below.

.. list-table:: Bound checker
   :header-rows: 1

   * - Group
     - Assertions
   * - Handshakes
     - Offers held until taken on every source and sink lane, at most one
       flit taken per source per clock.
   * - Producer rules
     - Head first, body flits to the same sink, sink in range, at most 48
       flits per packet.
   * - Ownership
     - Only the owner enters an owned VC, a free VC opens only with a head
       flit, and each sink lane shows one packet between head and tail.
   * - Flit count
     - Flits in and out of every input buffer and every sink VC balance
       with the buffer fill, so none is lost or duplicated.
   * - Credits
     - Never above ``FIFO_DEPTH``, spent only when non-zero, equal to
       ``FIFO_DEPTH`` less the flits in the buffer and the output register,
       and no push into a full buffer.
   * - Priority
     - A best-effort flit passes to a sink only when no scheduled flit can,
       and leaves a source only when its scheduled lane cannot send.
   * - Reset
     - No ``ready`` or sink ``valid`` in the clock after a reset edge, full
       credits and no owner after reset.
   * - Grant bound
     - The counted wait of every head flit stays within N.

.. list-table:: Unit tests (``dv/unit/cell_fabric``)
   :header-rows: 1

   * - Test
     - What it does
   * - ``random``
     - Packets of 1 to 48 flits from all six sources to all sinks on both
       VCs, with random gaps at the producers and random back-pressure at
       the consumers. It also requires that scheduled flits were taken
       inside best-effort packets of the same source.
   * - ``hotspot``
     - As ``random``, with every packet aimed at two sinks.
   * - ``be_stall``
     - The best-effort consumer of the host egress sink stops popping while
       scheduled packets from all sources to that sink and others keep
       flowing. Every scheduled packet must arrive, and every scheduled head
       flit must be granted within N, while the best-effort lane stays full.
       The consumer then resumes and every best-effort packet must arrive.
   * - ``throughput``
     - One flit per clock per source and per sink without contention, on
       each VC and both together, and 3 clocks from handshake to pop.
   * - ``fairness``
     - Six sources into one sink VC, on each VC, with 48-flit and mixed
       packets. The longest head wait must not exceed N.
   * - ``reset``
     - Reset in mid-traffic while a sink VC is owned, then a flit for that
       VC offered in the first clock after reset. It must pass at the next
       edge and arrive, and a stalled consumer must hold exactly 6 flits.
   * - ``source_credit``
     - On each VC, the unpacker's consumer stops while Ethernet ingress A
       sends a packet of 1 to 4 flits to it and Ethernet ingress B then
       sends 12. Ingress B may take only the 2 flits of its input lane and
       the credits left by ingress A, so exactly 12 - 2 - (4 - *k*) of its
       flits stay at the source for a first packet of *k* flits. Both packets
       must then arrive whole once the consumer resumes.
   * - ``one_packet_per_source``
     - The host's best-effort consumer stops, ingress B fills that FIFO and
       ingress A starts an 8-flit best-effort packet for the host that gets
       no credit. Forty scheduled flits from ingress A, to the unpacker and
       then to the host's scheduled VC, must all be taken inside that
       packet and arrive within 400 clocks while it keeps waiting.

The testbench checks every popped flit against a model that keeps, per sink
VC and source, the flits sent in order. Run the tests with ``make test``
(``TEST_ARGS="--only cell_fabric"``). All 11 tests of ``tests.txt`` passed.

The proof harness in ``formal/cell_fabric`` drives a fabric of 2 sources, 2
sinks and two-flit buffers from free inputs that follow the producer rules,
with packets of at most 3 flits. One flit, marked by a free choice, is
tracked from source to sink. Run the proofs with ``make -C formal
cell_fabric``, which fails on any failed or undecided task.

.. list-table:: Proofs (``make -C formal cell_fabric``)
   :header-rows: 1

   * - Task
     - Properties
     - Method
     - Result
   * - ``ownership``
     - One packet per sink VC between head and tail, owner-only transfers,
       one flit per sink per clock, credits within 0 to the buffer depth and
       equal to the free buffer space, grant bound (N = 3 counted clocks)
     - Unbounded proof (PDR)
     - Proved
   * - ``tracking``
     - The marked flit is held in exactly one place until it is popped, is
       popped at most once, at its own sink and VC, with the source number
       and its head and tail marks
     - Unbounded proof (k-induction, depth 8)
     - Proved
   * - ``bound``
     - Grant bound (N = 3 counted clocks)
     - Bounded check, depth 16
     - No failure
   * - ``reach``
     - The marked flit arrives, a credit counter reaches 0, and a head waits
       the full bound on each VC
     - Cover, depth 24
     - All reached

Each task finished in under three minutes with the four tasks running at
once. The proofs cover the fabric at this small size only, and the harness
applies reset in the first clock alone. The ``tracking`` task shows that the
marked flit is never lost or copied, but not that it always arrives. Arrival
rests on the grant bound and on consumers that keep popping, and the
``reach`` task shows only that it can arrive.
