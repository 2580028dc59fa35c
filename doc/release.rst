Release notes
=============

Release 1.0
-----------

Release 1.0 is the first release of Khondalite-GW. It holds every feature of
the requirements' first release, and the ``VERSION`` register reads
``0x00010000`` (Interface specification, Register unit, Global registers). The features are listed
in the README, the measured results of this text in the README's Measured
results, and the sign-off record in the Sign-off document.

What you get
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Where
   * - RTL of ``kgw_top`` with its package, interfaces and units
     - ``rtl/kgw.f``
   * - Behavioural models of the RAM macros, for simulation only
     - ``rtl/kgw_macros_sim.f``
   * - Checker modules bound to the units, for simulation and lint
     - ``rtl/kgw_chk.f``
   * - Register header for software
     - ``include/kgw_regs.h``
   * - Constraints of the block, and the layout configuration per unit
     - ``syn/constraints.sdc``, ``syn/pnr/``
   * - Interface specification, design description and the other documents
     - ``doc/``
   * - Testbenches, reference model, proofs and protocol models
     - ``dv/``, ``formal/``, ``model/``

The RAMs are instantiated through the wrappers in ``rtl/common`` as ASAP7
``fakeram7_*`` and ``fakeregfile_*`` macros. Their behavioural models leave
the read data unknown after a write, as the macros do. For a target
library you replace the macros behind the wrappers. The macro count per unit
is given in the Synthesis document, Figures by unit.

Integrating the block
~~~~~~~~~~~~~~~~~~~~~

The block has one clock, ``clk``, at 333 MHz and one synchronous active-low
reset, ``rst_n``. Every port is synchronous to ``clk``. After reset the block
runs an init sweep, and every input refuses transfers until it ends (design
description, Clock, reset and time). The constraints give the logic outside
the block 40 % of the period on every port, with a 50 ps minimum delay
(Synthesis document, Constraints). Keep your own paths to and from the
block within that budget.

Not in this release
~~~~~~~~~~~~~~~~~~~

The later work of the requirements is not built: CAN XL channels, IEEE
802.1Qcr asynchronous traffic shaping, a credit-based shaper, a third port
for ring relay and per-container authentication tags.

Known issues
~~~~~~~~~~~~

The README's Known issues list what misses a target or is limited in this
release, each with its reason.
