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
earliest flop clock pin (195.5 ps after the clock root in the run below), on the same budget as
the slice: the neighbours are clocked no earlier than that pin.

Results
-------

The figures below are from one run of each target on the current RTL, and the release 1.0
figures stand beside them for comparison. In the current RTL the credit outputs and the interrupt
are ANDed with the reset input, one gate on each output, and the APB read mux is built as
described below. The regulator's synthesis runs at a higher build effort than the slice's and
builds buffer trees on nets of eight loads or more itself (settings in ``tools/``). At the default
settings the worst slack of the timing report moved by up to 200 ps between builds of RTL that
differed in a few gates, most of it on high fan-out nets that were left to layout.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure (``make synth-mbr``)
     - Current RTL
     - Release 1.0
   * - Worst setup slack, slow corner
     - +59 ps, no failing endpoint (the tool's own layout estimate gives +4 ps)
     - +35 ps, no failing endpoint (layout estimate +7 ps)
   * - Cells after synthesis
     - 100,714, of which 21,467 are flops, no latch, and 9 macros, 16,124 um²
     - 101,364, of which 21,467 are flops, no latch, and 9 macros, 16,151 um²
   * - Synthesis run time
     - 164 s, beside a layout of the slice
     - about 45 s

Worst slack by unit from ``make synth-mbr``:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Unit
     - Endpoints
     - Worst slack (ps)
     - Release 1.0 (ps)
   * - ``u_read_queues``
     - 6,744
     - +129
     - +56
   * - ``u_write_queues``
     - 9,092
     - +133
     - +108
   * - ``u_read_arbiter``
     - 15
     - +522
     - +511
   * - ``u_write_arbiter``
     - 15
     - +438
     - +404
   * - ``u_budget``
     - 2,411
     - +59
     - +75
   * - ``u_downstream``
     - 3,524
     - +89
     - +35
   * - ``u_regs``
     - 944
     - +151
     - +182
   * - ports
     - 1,365
     - +1,232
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
* The APB read mux takes each partition register from the partition of the one-hot block match
  first, and the slot then picks one of the nine, so the slot decode drives nine words instead of
  one per partition and register. The earlier mux built every partition's word side by side and
  picked one by the block match, and with it and the reset gates of the current RTL
  ``u_regs.prdata_r`` missed by 36 ps from ``i_apb_paddr`` (``make synth-mbr``).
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
   :widths: 28 18 18 18 18

   * - Figure
     - WC
     - BC
     - Release 1.0, WC
     - Release 1.0, BC
   * - Setup, worst and total (ps)
     - +507, 0
     - +659, 0
     - +501, 0
     - +643, 0
   * - Hold, worst (ps)
     - +39
     - +29
     - +31
     - +26

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - Current RTL
     - Release 1.0
   * - Router DRC violations
     - 0
     - 0
   * - Unrouted nets
     - 0
     - 0
   * - Standard cells
     - 109,608
     - 109,200
   * - Macros
     - 9
     - 9
   * - Core area
     - 32,267 um², 52.7% utilized
     - 32,296 um², 52.5% utilized
   * - Run time
     - 445 s for the layout, beside a layout of the slice
     - 248 s for the layout, beside a layout of the slice and a CI run

Equivalence and gate-level runs
-------------------------------

``make equivalence-mbr`` proves the routed netlist of the current RTL equal to the RTL in 73 s
on 4 threads, with the nine macros compared at their pins and the registers free. The same job
with ``MBR_EQUIV_NETLIST`` set to the synthesized netlist proves it equal in 45 s. On the release
RTL the two took 43 s and 45 s.

``make gate-mbr`` runs ``dv/mbr/tests/test_mbr_gate.py`` on the routed netlist, and
``make gate-mbr-synth`` on the synthesized one, with the platform's cell models and the macro
models of ``dv/macros``, from unknown values. The test checks that every gated valid and ready is
low during reset, that every control output is known from the first cycle after reset and every
payload while its valid is high, and the register values after reset. It then writes six lines,
reads them back, checks that each request reaches the controller unchanged with one credit per
freed entry, and sends a read burst that gets two SLVERR beats and sets ERR_STATUS, ERR_ID and
ERR_COUNT. On the current RTL both runs pass, each in under half a minute per target (the test
itself takes 4.8 s on the routed netlist and 3.9 s on the synthesized one, for 63 cycles of
simulated time).
