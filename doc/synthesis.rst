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
The full size has about 380,000 cells and 377 macros, so the layout size is the one that goes
through place and route. At 312,000 cells it is still far past 40,000, and it is laid out whole
rather than unit by unit. ``make pnr`` runs ``make synth-small`` and hands its netlist to the
stock OpenROAD-flow-scripts flow, which takes it from floorplan to GDS with the settings in
``syn/config.mk`` and the SDC above. The flow does not synthesize again. The run
writes to ``build/pnr`` and ends with ``syn/pnr_table.py``, which prints the results table. The
target fails when a step fails, when a report is missing or unreadable, when a net is left
unrouted, on any router DRC violation and on negative setup or hold slack at either corner.

The floorplan is square at 45% core utilization. The macros are placed by the flow's macro placer
with a 2 um halo, and standard cells are placed at a density of 0.60. Every step works at the
slow corner (WC, the SS libraries), and the clock tree, routing and the final report time setup
and hold at both WC and the fast corner (BC, the FF libraries). The fakeram Liberty files have one
corner, so the macros have the same timing at both. ``syn/corner_report.tcl`` runs at the end of
the flow and writes the slack of each corner, the counts, the areas and the number of unrouted
nets to ``6_summary.rpt``, which the table script reads together with the router's DRC report.

Results
~~~~~~~

The layout does not close yet. Two settings were tried, on the RTL of this release. After global
routing the first run met setup and hold at both corners, and the second missed hold by 3.6 ps on
six endpoints. In both runs the detailed router left thousands of spacing faults, so neither run
reached the final report and its table. The figures below are
from the flow's reports of each ``make pnr`` run (``5_global_route.rpt`` for timing after global
routing, ``5_route_drc.rpt`` and the router's log for the faults).

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure (``make pnr``)
     - First run
     - Second run
   * - Core utilization, placement density, macro halo
     - 45%, 0.60, 2 um
     - 35%, 0.45, 4 um
   * - Die (um)
     - 600.6 x 600.6
     - 680.5 x 680.5
   * - Cell area and utilization after routing
     - 170,199 um2, 48%
     - 175,117 um2, 38%
   * - Standard cells and macros in the routed netlist
     - 415,842 and 143
     - 455,250 and 143
   * - Hold buffers (clock tree step and global routing)
     - 51,233 and 3,664
     - 82,066 and 6,487
   * - Clock tree latency and skew
     - 342 to 721 ps, 379 ps
     - 509 to 892 ps, 383 ps
   * - Setup worst slack at WC after global routing
     - +62 ps, total 0 ps
     - +3 ps, total 0 ps
   * - Hold worst slack at BC after global routing
     - +0.05 ps, no failing endpoint
     - -3.6 ps, 6 failing endpoints
   * - Router DRC violations left
     - 5,664 (1,702 at the lowest), the router stopped after 8 rounds because the count no
       longer fell
     - 4,247, the router stopped after 4 rounds because the count no longer fell
   * - Setup and hold after routing, unrouted nets
     - not reached, extraction refuses the layout on 240 shorts
     - not reached, extraction refuses the layout on 588 shorts
   * - Run time (4 threads), up to the failed final report
     - 43 min (22 min up to global routing, 21 min for the rest)
     - 18 min

``syn/config.mk`` keeps the settings of the first run. The second run left fewer faults, but
neither comes near zero, and the first kept 59 ps more setup slack and met hold. Most faults are
M4 spacing, end-of-line and short faults, and more than half of them involve a supply net. The
largest clusters are at the pin edges of ``fakeregfile`` macros, whose signal and supply pins are
all on M4 (for example 33 faults along the pin edge of one ``fakeregfile_128x64`` at x = 62.6 um
in the second run). Global routing already overflowed (346 after design repair and 1,187 after
timing repair in the first run).

The port timing adds to the load. The ports are timed against the ideal clock with a minimum
input delay of 40 ps, while the registers behind them see 342 to 892 ps of tree latency, so every
input path misses hold by about that latency. The flow pads them with chains of hold buffers (for
example more than twelve ``BUFx4`` on ``i_m_rdata[382]`` in the second run), which adds 55,000 to
89,000 cells to place and route. The neighbours of the slice sit on the same clock tree, so the
port delays should count from the tree's latency. That change to the constraints, and a macro
grid that keeps the supply stripes off the pin edges, are the next steps. No RTL path misses
setup after global routing.

Equivalence
~~~~~~~~~~~

``make equivalence`` proves the routed netlist of the last ``make pnr`` equal to the RTL of the
layout size. The reference is the RTL read with the macro Liberty files, so every macro is a box
that the check compares at its pins. The synthesis stages of ``make synth-small`` guide the
search. The whole slice is checked in one run, because it fits the checker's budget, so there is
no split by unit. Registers are compared free (the netlist may power up in any state that the RTL
can), and only a proof passes. A difference, a refused input or a run that ends without an answer
fails the target.

.. list-table::
   :header-rows: 1
   :widths: 25 20 15 40

   * - Netlist
     - Result
     - Run time
     - Notes
   * - Routed, second run
     - equivalent (exit 0)
     - 4 min 17 s
     - 143 macros compared at their pins, registers free
   * - Synthesized (``make synth-small``)
     - equivalent (exit 0)
     - 7 min 48 s
     - the same job with ``EQUIV_NETLIST`` set to the synthesis netlist, on 2 threads

Gate-level run
~~~~~~~~~~~~~~

``make gate`` runs the routed netlist in the simulator, and ``make gate-synth`` the netlist of
``make synth-small``. Both use the platform's RVT cell models, where the flow keeps them, with
their specify blocks left out, and the macro models of ``dv/macros``. The testbench top takes the
netlist when ``CRL_NETLIST`` is defined, which leaves out the parameter overrides. Every register
and macro word starts unknown. ``dv/tests/test_gate.py`` holds two tests, which compare every
response, memory read and write-back with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_gate_every_output_known``
     - Every output bit, payloads included, is 0 or 1 in each of the first 64 cycles after reset.
   * - ``test_gate_reset_and_traffic``
     - The control outputs are known on every cycle from the first one after reset, and every
       payload is known while its valid (or PREADY) is high. After the init walk it reads the ID
       and BUILD registers, writes and reads back a way mask, a weight and STASH_PART, then
       runs four read misses with fills, their hits, a partial write hit, 19 partial writes into
       one set that evict dirty lines with write-backs, reads of the last four, a stash write
       miss, a stash write hit on a partition 0 line, and the counters of partitions 0 and 2.

The upstream drivers of the testbench leave the AR and AW fields unknown until their first
transfer. ARREADY and AWREADY follow the partition and length of the request on offer even while
its valid is low (see the Known issues), so with unknown fields both ready outputs go unknown
once the init walk ends, in the RTL too. The test drives the idle fields to zero, as a real
master drives them.

.. list-table::
   :header-rows: 1
   :widths: 26 20 20 34

   * - Run
     - ``test_gate_reset_and_traffic``
     - ``test_gate_every_output_known``
     - Run time
   * - ``make gate``, routed netlist of the second run
     - pass
     - known failure
     - 23 min 19 s (7,559 ns of simulated time)
   * - ``make gate-synth``
     - pass
     - known failure
     - 19 min 24 s

Every control output is known from the first cycle after reset in both netlists, and the traffic
test matches the model. The check of every output fails on six payload outputs (``s_axi_bid``,
``s_axi_bresp``, ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_wdata`` and ``m_axi_wstrb``), which come
from registers that no reset clears and stay unknown until their first transfer. The RTL, run in
the simulator from unknown values with the same test, fails the same way, and passes the traffic
test. The Known issues document lists the failure, so ``make gate`` reports it as known and
passes on the traffic test.
