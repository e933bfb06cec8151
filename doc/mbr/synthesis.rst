Synthesis and layout
====================

The regulator is synthesized and laid out whole, at its shipped size (16 partitions, four read
and four write entries each, 10-bit IDs), in ASAP7 against one 425 MHz clock (2,353 ps). The
beat RAM (64 words of 576 bits) is the only array over 4,096 bits, so the RAM wrapper maps it to
nine ``fakeregfile_64x64`` macros side by side, and everything else is standard cells. The tools
and their options are described in ``tools/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it does
   * - ``make synth-mbr``
     - Synthesis at the slow corner (RVT cells, SS libraries) with the macros, netlist and reports
       in ``build/syn/mbr``. Timing is grouped by unit.
   * - ``make pnr-mbr``
     - Layout of that netlist through the OpenROAD flow scripts, from ``syn/mbr_config.mk`` and
       ``syn/crl_mbr.sdc``, with setup and hold at both corners (WC and BC), in ``build/pnr-mbr``.
   * - ``make equivalence-mbr``
     - The routed netlist proved equal to the RTL, macros compared at their pins.
   * - ``make gate-mbr``, ``make gate-mbr-synth``
     - The routed or the synthesized netlist run in the simulator from unknown values.

None of these run in CI.

Constraints
-----------

``syn/crl_mbr.sdc`` gives every port a maximum and a minimum delay with its reason. The memory
network side gets 35% of the cycle each way, the controller side 30%, APB 40%, and the credits and
the interrupt 35% on the way out. Minimum delays are a bare clock-to-output (40 ps in, 10 ps out).
The reset is a false path until placement builds its buffer tree, and is timed from there on, as
in the slice. Once the clock tree is built, the layout sets every port delay again relative to the
earliest flop clock pin (175.8 ps after the clock root in the run below), on the same budget as
the slice: the neighbours are clocked no earlier than that pin.

Results
-------

These figures are from the RTL of the release, and the RTL has not changed since they were taken.
The regulator's synthesis runs at a higher build effort than the slice's and builds buffer trees
on nets of eight loads or more itself (settings in ``tools/``). At the default settings the
worst slack of the timing report moved by up to 200 ps between builds of RTL that differed in a
few gates, most of it on high fan-out nets that were left to layout.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Figure
     - Value
   * - Worst setup slack, slow corner (``make synth-mbr``)
     - +35 ps, no failing endpoint (the tool's own layout estimate gives +7 ps)
   * - Cells after synthesis
     - 101,364, of which 21,467 are flops, no latch, and 9 macros, 16,151 um²
   * - Synthesis run time
     - about 45 s

Worst slack by unit from ``make synth-mbr``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Endpoints
     - Worst slack (ps)
   * - ``u_read_queues``
     - 6,744
     - +56
   * - ``u_write_queues``
     - 9,092
     - +108
   * - ``u_read_arbiter``
     - 15
     - +511
   * - ``u_write_arbiter``
     - 15
     - +404
   * - ``u_budget``
     - 2,411
     - +75
   * - ``u_downstream``
     - 3,524
     - +35
   * - ``u_regs``
     - 944
     - +182
   * - ports
     - 1,365
     - +1,271

Timing work on the way there:

* The outstanding counts by ID hash take the issue's hash one-hot, and both next values of every
  count are ready before the late issue picks one.
* The hash blocks are registered, worked out from the next counts and the next slot state.
* Each queue checks its entries against the hash blocks first and selects the head last, with a
  one-hot head pointer.
* The free tail slot of the W order list is written in every cycle.
* The free entries of the AR and AW output queues take the push data in every cycle, so the
  payload outputs read zero while their valid is low.
* The APB read mux builds every partition's word side by side and picks one by a one-hot block
  match.
* The arbiter picks within classes 1 and 2 without the port bucket and gates the result with it,
  so the port bucket and the cross-channel hold arrive at the last gate.
* The cross-channel hold comes from registers: the stall of a class 0 head is registered, and the
  class 0 requests in each output queue are counted.
* The address and ID of a burst for ERR_ADDR and ERR_ID are staged for a cycle behind the issue
  bus, and a read in that cycle takes the staged value.

Layout
~~~~~~

``make pnr-mbr`` on 4 cores, at 50% utilization and a placement density of 0.65:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - WC
     - BC
   * - Setup, worst and total (ps)
     - +501, 0
     - +643, 0
   * - Hold, worst (ps)
     - +31
     - +26

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Figure
     - Value
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Standard cells
     - 109,200
   * - Macros
     - 9
   * - Core area
     - 32,296 um², 52.5% utilized
   * - Run time
     - 248 s for the layout, beside a layout of the slice and a CI run

Equivalence and gate-level runs
-------------------------------

``make equivalence-mbr`` proved the routed netlist equal to the RTL in 43 s on 4 threads, with the
nine macros compared at their pins and the registers free. The same job with ``MBR_EQUIV_NETLIST``
set to the synthesized netlist proved it equal in 45 s.

``make gate-mbr`` runs ``dv/mbr/tests/test_mbr_gate.py`` on the routed netlist, and
``make gate-mbr-synth`` on the synthesized one, with the platform's cell models and the macro
models of ``dv/macros``, from unknown values. The test checks that every gated valid and ready is
low during reset, that every control output is known from the first cycle after reset and every
payload while its valid is high, and the register values after reset. It then writes six lines,
reads them back, checks that each request reaches the controller unchanged with one credit per
freed entry, and sends a read burst that gets two SLVERR beats and sets ERR_STATUS, ERR_ID and
ERR_COUNT. Both runs pass, each in under half a minute per target (the test itself takes 5.4 s on
the routed netlist and 4.7 s on the synthesized one, for 63 cycles of simulated time).
