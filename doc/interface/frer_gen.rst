FRER sequence generator
=======================

The sequence generator (``kgw_frer_gen``) gives every container of a stream
its IEEE 802.1CB sequence number. It keeps one 16-bit counter per stream
(256 streams) in a RAM and sits inside the FRER unit, which owns the FRER
register window. The packer asks for one number per container and writes
that number into every copy of the container, so both ports carry the same
number.

Ports
-----

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset
   * - ``operational``
     - in
     - Block out of init. No request is taken before it
   * - ``init_done``
     - out
     - The counter sweep has ended
   * - ``request``
     - ``kgw_frer_gen_if.generator``
     - ``req_valid``, ``req_ready`` and ``req_stream`` from the packer, and
       ``resp_valid`` and ``resp_sequence`` back

Numbering
---------

A request for stream ``s`` returns the stream's current counter, and the
counter then increments. It wraps from 65,535 to 0. The first container of
a stream after reset gets 0.

The unit takes one request in every clock while ``operational`` and
``init_done`` are high, so ``req_ready`` depends on no other condition. The
answer comes as ``resp_valid`` with ``resp_sequence`` exactly two clocks
after the request is accepted, and answers keep the order of the requests.
The requester must take every answer in the clock it is presented. Once
``req_valid`` is high it stays high, with ``req_stream`` unchanged, until
``req_ready`` is high.

Requests for one stream in consecutive clocks get consecutive numbers. The
counter update is one read-modify-write per request, and a request that
follows another on the same stream takes the value written by it instead
of the RAM word, which the write has not yet reached.

Reset and init
--------------

``rst_n`` resets the control state. After reset the unit writes zero into
all 256 counters, one per clock, and raises ``init_done`` 256 clocks after
``rst_n`` rises. Until then ``req_ready`` is low. A request in the first
clock after ``operational`` rises is accepted and sees a cleared counter.

Verification
------------

The unit testbench (``dv/unit/frer_gen``) checks every answer against a
counter model per stream.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it does
   * - ``back_to_back``
     - One stream in every clock for 65,836 requests, across the wrap
   * - ``random``
     - 40,000 requests in runs of one to four on one stream. One run in
       four uses streams 0 to 3 and the others any stream. One to three idle
       clocks follow a third of the runs
   * - ``wrap``
     - Streams 5 and 250 alternating for 65,540 requests each, across the
       wrap of both counters
   * - ``reset_traffic``
     - Reset while requests flow, a request in the first clock after init,
       then random traffic
