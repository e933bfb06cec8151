Synthesis
=========

The slice is synthesized at full size (2,048 sets, 48 MSHRs) in ASAP7 at the slow corner
(RVT cells, SS libraries) against one 425 MHz clock. Every array over 4,096 bits becomes a tile of
ASAP7 fakeram macros, and everything else is standard cells. ``make synth`` runs it and writes the
netlist and reports to ``build/syn``. ``make synth-small`` does the same for the layout size (256
sets, 16 MSHRs) in ``build/syn/small``. The tool and its options are described in ``tools/``.

RAM mapping
-----------

The two RAM wrappers (``crl_ram_1p`` and ``crl_ram_1r1w``) hold a flop model that lint and
simulation use. When ``CRL_USE_MACROS`` is defined, which only the synthesis file list
``rtl/crl_ram_macros.f`` does, an array over 4,096 bits is built instead by ``crl_ram_tile_1p``
or ``crl_ram_tile_1r1w``. A tile picks one macro from a short table and places it in rows (depth)
and columns (width). One-port arrays use ``fakeram7_*`` macros, which have no write mask. 1R1W
arrays use ``fakeregfile_*`` macros, whose bit write mask carries the wrapper's mask.

The tile picks the macro with the lowest cost, where the cost is the macro area plus 150 um2 per
macro for its placement halo. That charge favours a few large macros over many small ones of
about the same area. For example the 2,048 x 55 tag array takes two ``fakeram7_2048x39`` rather
than sixteen ``fakeram7_256x32``, which would be 18% smaller but need an 8:1 read mux.

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Macro
     - Rows x columns
     - Instances
   * - Data bank (4)
     - 8,192 x 512 one-port
     - fakeram7_256x256
     - 32 x 2
     - 256
   * - Tag, per way (16)
     - 2,048 x 55 one-port
     - fakeram7_2048x39
     - 1 x 2
     - 32
   * - State
     - 2,048 x 64 1R1W
     - fakeregfile_128x64
     - 16 x 1
     - 16
   * - Response buffer
     - 128 x 512 1R1W
     - fakeregfile_128x64
     - 1 x 8
     - 8
   * - Request table write data
     - 32 x 576 1R1W
     - fakeregfile_32x46
     - 1 x 13
     - 13
   * - MSHR line buffer
     - 48 x 512 1R1W
     - fakeregfile_64x64
     - 1 x 8
     - 8
   * - WBB data
     - 16 x 512 1R1W
     - fakeregfile_32x46
     - 1 x 12
     - 12

The predictor arrays (2,048 x 24, 1R1W) will take 16 ``fakeregfile_128x64`` each once the
predictor is in the RTL.

A read enables only the row of macros that holds the word. The row number is registered with the
read, and the output mux behind the macros uses the registered row, so the read data still comes
one cycle after the read, as in the flop model. The mux of the deepest stack (32 rows of the data
bank) sits after the macros' 218 ps clock-to-output and is not registered, because the bank reads
are not on the failing paths below.

Synthesis leaves the nets to the macro pins unbuffered, so a one-port tile can take its inputs in
several copies, each driving only the rows of its own part of the address range. The data banks
drive their RAM from registers in four copies, so at full size each address register of a bank
drives 16 macros and each data register eight, instead of 64 and 32. Unused pad bits of the last column are never written, because
their mask bits are zero. The one-port macros give no data after a write, and the 1R1W macros give
unknown data when a word is read and written in the same cycle, which matches the wrappers.

The macro simulation models are in ``dv/macros``. The testbench in ``dv/unit/ram`` runs the same
random traffic through both wrappers at every shape of the table (and the small build's shapes),
once with the flop model and once with the macros, against an array model in the testbench. It
also checks that every shape was tiled as listed above.

Constraints
-----------

``syn/crl_llc_slice.sdc`` has one clock, ``i_clk``, at 2,353 ps. Times are in ps because the
ASAP7 cell libraries are, and they are read before the macro libraries, which are in ns. Every
port except the clock has a maximum and a minimum delay.

.. list-table::
   :header-rows: 1

   * - Ports
     - Input max / min (ps)
     - Output max / min (ps)
     - Reason
   * - Upstream AXI (``i_s_*``, ``o_s_*``)
     - 700 / 40
     - 700 / 10
     - The mesh router is in the same tile. We leave it 30% of the cycle for its handshake
       logic and wire in each direction.
   * - Downstream AXI (``i_m_*``, ``o_m_*``)
     - 820 / 40
     - 820 / 10
     - The memory network port is across the tile, so the wires are longer (35%).
   * - APB (``i_apb_*``, ``o_apb_*``)
     - 940 / 40
     - 940 / 10
     - The tile's register bus decoder sits in front of the slice (40%).
   * - Throttle sideband and interrupt
     - none
     - 700 / 10
     - The core and interrupt controller register them first.
   * - Reset (``i_rst_n``)
     - 600 / 40
     - none
     - From the tile's reset synchronizer.

The minimum input delay is a bare clock-to-output of the launching flop, and the minimum output
delay stands for the receiving flop's hold time. Inputs are driven by a ``BUFx4`` and every output
drives 4 fF.

The reset fans out to every control register and stays unbuffered until placement. Its delays are
declared, but a false path from ``i_rst_n`` removes it from timing unless ``CRL_RESET_TIMED=1`` is
in the environment. The layout reads the SDC once, at the floorplan, and carries its constraints
from step to step, so ``syn/reset_timed.tcl`` takes the false path back before every placement
step and before the clock tree. From then on the reset is timed with its buffer tree.

Results
-------

Slacks are from the synthesis timer (ideal clock, wires estimated by fan-out) and the layout
estimate from the synthesis tool's model of placement and clock tree. Negative numbers are misses.
The figures below were measured with ``make synth`` and ``make synth-small`` on the RTL before the
last tag pipeline change, which sends a stopped maintenance op round alone and adds a few gates to
the grant. A later ``make synth`` on the final RTL gave a worst slack of -232 ps (total -28,637 ps,
layout estimate +18 ps), with the ingress at -61 ps, the tag pipeline at -198 ps, the responses at
-232 ps and the registers at -112 ps, which is within the run-to-run spread described below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size (``make synth``)
     - Layout size (``make synth-small``)
   * - Cells
     - 380,711
     - 310,378
   * - Flops
     - 73,865
     - 68,204
   * - Latches
     - 0
     - 0
   * - Macros
     - 377
     - 143
   * - Area (um2)
     - 883,980
     - 157,642
   * - Worst slack (ps)
     - -168
     - -275
   * - Total negative slack (ps)
     - -5,969
     - -194,842
   * - Layout estimate (ps)
     - +23
     - +3

Worst slack and failing endpoints of each unit. A path belongs to the unit of its endpoint. The
first two columns are from ``make synth`` on the tree before the changes described below, and
the others from ``make synth`` and ``make synth-small`` on the current RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before, full size (ps)
     - Failing before
     - Full size (ps)
     - Failing
     - Layout size (ps)
     - Failing
   * - u_ingress
     - -107
     - 31
     - -168
     - 21
     - -275
     - 988
   * - u_tag_pipe
     - -305
     - 84
     - -78
     - 55
     - -75
     - 24
   * - u_mshr_file
     - +82
     - 0
     - +12
     - 0
     - +8
     - 0
   * - u_data_banks
     - +171
     - 0
     - +59
     - 0
     - +23
     - 0
   * - u_wbb
     - +184
     - 0
     - +63
     - 0
     - -43
     - 4
   * - u_responses
     - -480
     - 219
     - -129
     - 35
     - -156
     - 37
   * - u_regs
     - +42
     - 0
     - -30
     - 20
     - -179
     - 611
   * - top
     - +257
     - 0
     - +228
     - 0
     - +173
     - 0
   * - ports
     - -39
     - 1
     - +224
     - 0
     - +3
     - 0

The units keep the late decisions away from wide logic. Counters that T3 changes store the T3
event in a register and count it one cycle later, while the limits are compared one cycle ahead
for each value that the stored event can take. The MSHR file and the WBB apply their commands
one cycle late and show the waiting command in their status, and the data banks drive their
macros from registers in copies.

The changes measured above are these. The read tracker applies a bypass, and the head bit of a
new read, one cycle late. The decision loads only one register per group of eight entries, and
in the next cycle the registered masks are merged into the head and issued bits that every
reader uses. Its head lookup is a one-hot compare instead of a 128:1 mux, and its allocation
limit flags are worked out for both values of the allocation. The ingress works out the next
state of every entry as if nothing were accepted, and prepares the tail bits and the spare count
step for an AR and for an AW, so the slot choice only selects among them. The victim choice
finds the oldest SRRIP candidate from one candidate mask per RRPV value instead of a compare
chain over the 16 ways.

The synthesis tool relaxes the whole clock once one path misses it by far, so the slack of a unit
moves by up to about 200 ps, and at the layout size by more, from one run to the next on nearly
the same RTL. For example, ``make synth`` and ``make synth-small`` on the RTL just before the
allocation limit change, with the same ingress RTL as above, gave the ingress +15 ps and +98 ps
with no failing endpoint. In the runs above the ingress misses on paths from the registered T3
result through the dependency release to the issue eligibility, and at the layout size from the
acceptance into the age matrix row of the new entry. The responses miss from the bank's read data
through the source pick and the bypass decision to the bypass group registers and the skid count.
The tag pipeline misses in its T3 choice on a path that starts at the join partition register,
whose fan-out into the T2 candidate mask takes about 600 ps. These are not fixed yet. The RTL of
``u_wbb`` and ``u_regs`` did not change in this round, and their misses above have not been
looked into.

Layout
------

The slice is laid out at the layout size (256 sets, 16 MSHRs, with the predictor, the join
partition and the prefetch feedback in), from the same RTL and file lists as ``make synth``.
At full size it has about 380,000 cells and 377 macros, so the layout size is the one that goes
through place and route. ``make pnr`` runs ``make synth-small`` and hands its netlist to the stock
OpenROAD-flow-scripts flow, which takes it from floorplan to GDS with the settings in
``syn/config.mk`` and the SDC above. The flow does not synthesize again. Every figure below is
from one ``make pnr`` run, which writes to ``build/pnr`` and prints the table with
``syn/pnr_table.py``. The target fails when a report is missing or unreadable, when a net is left
unrouted, on any router DRC violation and on negative setup or hold slack at either corner.

The floorplan is square at 45% core utilization, the macros are placed by the flow's macro
placer with a 2 um halo, and standard cells are placed at a density of 0.60. Every step works
at the slow corner (WC, the SS libraries), and the clock tree, routing and the final report time
setup and hold at both WC and the fast corner (BC, the FF libraries). The fakeram Liberty files
have one corner, so the macros have the same timing at both. ``syn/corner_report.tcl`` runs at
the end of the flow and writes the slack of each corner, the counts, the areas and the number of
unrouted nets to ``6_summary.rpt``, which the table script reads with the router's DRC report.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make pnr``)
     - Value
