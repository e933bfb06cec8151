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
   * - Predictor (2 copies)
     - 2,048 x 24 1R1W
     - fakeregfile_128x64
     - 16 x 1
     - 32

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
The figures below were measured with one run each of ``make synth`` and ``make synth-small`` on
the current RTL, after its last change. Neither size meets the target of 0 ps. The release 1.0
columns are the runs of that release, for comparison.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size (``make synth``)
     - Layout size (``make synth-small``)
     - Release 1.0, full size
     - Release 1.0, layout size
   * - Cells
     - 408,778
     - 334,680
     - 406,055
     - 335,316
   * - Flops
     - 77,470
     - 71,855
     - 77,017
     - 71,402
   * - Latches
     - 0
     - 0
     - 0
     - 0
   * - Macros
     - 377
     - 143
     - 377
     - 143
   * - Area (um2)
     - 887,520
     - 160,997
     - 887,274
     - 160,876
   * - Worst slack (ps)
     - -72
     - -57
     - -120
     - -67
   * - Total negative slack (ps)
     - -911
     - -270
     - -1,421
     - -1,552
   * - Failing endpoints
     - 48
     - 11
     - 32
     - 36
   * - Layout estimate (ps)
     - +38
     - +3
     - +11
     - +25

Worst slack and failing endpoints of each unit. A path belongs to the unit of its endpoint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full size (ps)
     - Failing
     - Layout size (ps)
     - Failing
     - Release 1.0, full size (ps)
     - Release 1.0, layout size (ps)
   * - u_ingress
     - +47
     - 0
     - +362
     - 0
     - -97
     - +51
   * - u_tag_pipe
     - -37
     - 32
     - +94
     - 0
     - +105
     - +78
   * - u_mshr_file
     - -42
     - 1
     - +274
     - 0
     - +176
     - +51
   * - u_data_banks
     - +236
     - 0
     - +238
     - 0
     - -34
     - +43
   * - u_wbb
     - -72
     - 12
     - -57
     - 9
     - -51
     - -53
   * - u_responses
     - +46
     - 0
     - -12
     - 2
     - -120
     - -10
   * - u_regs
     - -20
     - 3
     - +251
     - 0
     - +210
     - +261
   * - top
     - +222
     - 0
     - +298
     - 0
     - +71
     - -67
   * - ports
     - +967
     - 0
     - +976
     - 0
     - +969
     - +966

The paths that fail on the current RTL are these:

* WBB, at both sizes. From the MSHR file's T3 command register (``cmd_r``, full size) or its
  allocation flag (``alloc_r``, layout size) through the reservation of a write-back slot into the
  WBB's preparation of its next free entry (``u_wbb.u_entries.free_index_r`` and
  ``free_onehot_r``), 12 endpoints down to -72 ps at full size and 9 down to -57 ps at the layout
  size.
* Tag pipeline, at full size. From the T4 state write enable (``t4_state_we_r``) into the
  maintenance op's count of the lines it invalidates in each partition, which T2 registers for T3
  (``u_tag_pipe.u_decision.u_maint.counts_r``), 32 endpoints down to -37 ps.
* MSHR file, at full size. From the T3 command register into the AR queue's count
  (``u_mshr_file.u_ar_queue.count_r``), one endpoint at -42 ps.
* Registers, at full size. From the APB address (``i_apb_paddr``) through the read mux into the
  read data register (``u_regs.prdata_r``), three endpoints down to -20 ps.
* Responses, at the layout size. From the read tracker's bypass head (``bypass_head_r``) into the
  buffer read stage (``u_responses.inflight_r``), two endpoints at -12 ps.

The read tracker's new-head path and the ingress issue choice, which led the release runs, meet
timing at both sizes, with at least 46 ps to spare at full size. On an earlier RTL, a build at a
higher effort with buffer trees on nets of eight loads or more, as the regulator uses, gave
-183 ps at full size and -118 ps at the layout size, so the slice keeps the default settings. The
slack of the report moves by up to 200 ps between builds of nearly identical RTL.

The paths that failed in the release 1.0 runs were these:

* Responses, at both sizes. From the read tracker's issue head (``issue_head_r``) through the
  bypass decision to the head bit of a new read (``new_head_r``).
* Ingress, at full size. From an entry's eligible register (``eligible_r``) through the issue
  choice into the issue register (``issue_op_r``).
* WBB, data banks and maintenance engine. From the WBB's registered free mask (``free_mask_r``)
  at full size, and from the walk entry flags (``walk_r``) at the layout size, through the T3
  decision into the state of the WBB entries, a bank's result queue and the engine's record of
  recorded fills (``fill_wait_r``).

The best figure of an earlier version of the RTL at the layout size was +6 ps, before the bounded
walk's WBB claim was added. The spread between versions is described below.

The units keep the late decisions away from wide logic. Counters that T3 changes store the T3
event in a register and count it one cycle later, while the limits are compared one cycle ahead
for each value that the stored event can take. The MSHR file and the WBB apply their commands
one cycle late and show the waiting command in their status, and the data banks drive their
macros from registers in copies. The read tracker applies a bypass, an issue hand-over and the
head bit of a new read one cycle late, through one register per group of eight entries, and
every reader merges them. The ingress works out the next state of every entry as if nothing
were accepted, so the slot choice only selects among prepared results, and the victim choice
finds the oldest SRRIP candidate from one candidate mask per RRPV value.

The changes measured above are these. Only one of them adds a cycle anywhere: a fill or WBB line
that reaches the responses in the same cycle as a bank line waits one cycle (see Responses and
banks below). The unloaded read hit still takes 9 cycles from the AR handshake to RVALID and an
all-hit stream still gets 1.0 requests per cycle (``test_perf`` in ``make test``, default and
lean builds).

* Responses and banks. The data banks show the tracker index of every bank's line beside the
  picked line, and the tracker looks up all four bank lines, the fill slot line and the WBB line
  in parallel, so the bank pick and the source pick only select among the results. The
  successor masks are registered per source, and the issue hand-over takes the successor's
  index from a ``next_r`` field and is applied a cycle late like the bypass. The bank ready of
  the responses is a register. It drops only in the cycle after a fill or WBB line was offered
  and not taken, and that line then goes before the banks, so the late fill and WBB valids no
  longer reach the banks' result queues. The banks work out the next queue count for a
  completing and a waiting line and set their sent flags without waiting for completion.
* Tag pipeline. T1 works out the allocating partition, its way mask without the join ways, the
  join partition, the owner of every line as a one-hot mask and the lines of the allocating and
  join partitions, and registers them. The T0 line is chosen from the offers alone, so the tag
  array's init-done flag no longer sits in front of the tag and state macro address pins. The
  T1 forwarding flag and the T4 write fields are loaded in every cycle, and only the two T4
  write enables depend on the T3 decision.
* Ingress. A read in its first cycle is offered to the issue as a 33rd candidate from the read
  stage register, with its own eligible bit, so the issue path starts at entry and stage
  registers. The spare count is a thermometer code whose next value is registered for an AR, an
  AW and no new entry, and the partition counts take a new entry one cycle late. The wait unit
  reads the replay from registers of its own.
* WBB. The T3 command reaches the WBB late, so the WBB works out every entry's next state for
  each way the command can act on it and lets the command only select at the end. The free mask
  is registered from the next states, and the line, partition and age row of every free entry
  are written in every cycle. The command's data is taken from T3's write data, so the late
  valid no longer gates 576 registers. The walk's hold is settled from registers and the write
  response, and an allocation in the same cycle only blocks it at the last gate.
* MSHR file. The promotion flag of the permits is found in the cycle after the merge from the
  entry's own flag, and a register copy of the R queue head takes the pointer mux off the take.
* Registers. Every statistics counter has its own incrementer. The APB address, write data and
  strobes are copied in the setup phase, and writes, the strobe merge and the maintenance start
  are decoded from those copies in the access phase, so no APB input reaches a write enable.
* Feedback and maintenance engine. The feedback products are registered as sum and carry
  vectors, and their compare uses one carry chain. The engine works out its next state for no
  report, a replayed op and a decided op, and the late T3 report only selects one of the three.
* Outputs. RVALID, the downstream AWVALID and WVALID, the throttle strobe and the interrupt are
  ANDed with the reset input, which puts one gate on each of these outputs and adds no cycle.

A version that showed an MSHR free already in the cycle of its take, one cycle earlier than now,
was withdrawn. Its block register started most of the failing paths, and on that earlier RTL
``make synth`` gave -152 ps (total -21,550 ps) and ``make synth-small`` -176 ps (total
-26,478 ps). The Known issues document, under Missed targets, gives the streaming rate of the
current RTL and the bound that the MSHR release sets.

The synthesis tool relaxes the whole clock once one path misses it by far, so the slack of a unit
moves by up to about 200 ps from one version of the RTL to the next, even where that unit's RTL
did not change. Two runs on the same RTL gave the same figures. In earlier rounds the data
banks, whose RTL only gained two outputs, ranged from -203 ps to +116 ps, and the WBB, whose RTL
did not change, from -131 ps to +192 ps. Logic that equals other logic can also end up behind
the other logic's buffers. In one run a select of the lookups' tracker indices, which equals
the index in the picked line, was timed through the line mux's select tree, so the arriving
entry is taken from one-hot masks instead.

Ingress and upstream ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

For this release ARREADY and AWREADY now come from registers behind
one-entry skid registers, the fields of a new entry are staged for one cycle so that the channel
choice no longer drives the payload and age registers of every entry, the issue path starts from
one eligible register per entry, and the arbiter finds its next requester with the wrap as the
last mux. None of this adds a cycle to the hit path (``test_perf`` still gives 9 cycles and 1.0
requests per cycle).

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size (``make synth``)
     - Layout size (``make synth-small``)
   * - u_ingress worst slack (ps), before
     - -61 (43 failing, the issue path from the in-pipeline bits to the issue register)
     - -152 (692 failing, ARUSER through the channel choice to the age matrix row)
   * - u_ingress worst slack (ps), after the change alone
     - +67 (none failing, at the registered T3 result)
     - +15 (none failing)
   * - Worst endpoint of the ports group, before
     - ARREADY, +307 ps from ARUSER
     - AWREADY, +127 ps from ARUSER
   * - Worst endpoint of the ports group, after the change alone
     - BID, +975 ps from a register
     - WREADY, +918 ps from a register

No path is left from an input port to an output port. A path from an upstream input to an
upstream output could have at most 953 ps of slack (2,353 ps less 700 ps of input delay and 700 ps
of output delay, and less still for the memory and APB ports). On the current RTL every output
endpoint has more than that: at least 967 ps in ``make synth`` and 976 ps in ``make synth-small``,
both at ``o_s_bid`` from the write queue's response pointer (969 ps and 966 ps in the release
runs). WREADY and the valids and readies that the reset input holds low are made from registers
and ``i_rst_n``, whose paths are false paths in synthesis.

Layout
------

The slice is laid out at the layout size (256 sets, 16 MSHRs, with the predictor, the join
partition and the prefetch feedback in), from the same RTL and file lists as ``make synth``.
The full size has about 409,000 cells and 377 macros, so the layout size is the one that goes
through place and route. At about 335,000 cells it is still far past 40,000, and it is laid out
whole rather than unit by unit. ``make pnr`` runs ``make synth-small`` and hands its netlist to the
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

Two hooks of ours change the stock flow.

* ``syn/macro_pin_blockage.tcl`` runs after macro placement and puts an M5 routing blockage over
  the row of signal pins on every macro edge, 80 nm to each side of the pins. The macro pins are
  short M4 stubs at the edge, and the macros' own M4 supply rails start only 24 to 72 nm past
  the pins' inner ends. A via dropped from M5 onto a pin has an M4 pad that reaches past the pin
  into the spacing of the rails, which is where most router faults of the earlier runs were.
  With M5 blocked there, the router reaches the pins on M4 from outside the macro.
* ``syn/io_latency.tcl`` runs once the clock tree is built. It finds the flop clock pin with the
  earliest clock arrival and sets every port delay of the SDC again, with the SDC's own values,
  relative to the clock at that pin (``set_input_delay`` and ``set_output_delay`` with
  ``-reference_pin``). At each corner the ports then count from that pin's tree latency instead
  of from the ideal clock edge. The flow's timing repair of the clock tree step is switched off
  (``SKIP_CTS_REPAIR_TIMING``) and runs in the hook after the change.

The second hook is a budget for the tile. The neighbours of the slice hang on the same tile clock
tree, and we assume that their flops are clocked no earlier than the earliest flop of the slice
(the hook found it 344 ps after the clock root in the fourth run). If the tile clocks a neighbour
earlier, the input paths lose that difference in hold margin and the output paths in setup
margin. Macros are left out of the search because the clock tree gives them early taps of their
own (182 ps for the earliest macro clock pin in the same run's latency report). With the ideal
clock at the ports, every input path missed hold by about the tree latency, and the hold repair
padded the inputs with chains of buffers (more than twelve ``BUFx4`` on ``i_m_rdata[382]`` in the
second run), which crowded the routing.

Results
~~~~~~~

One ``make pnr`` from a clean build folder was run on the current RTL, with the settings in
``syn/config.mk``. It routes with no DRC violation and no unrouted net and meets setup and hold at
both corners. The hold repair works to a margin of 20 ps (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), because a run on an earlier RTL with no margin ended with -3 ps of hold slack
at WC.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure (``make pnr``)
     - Current RTL
   * - Setup, worst and total, WC (ps)
     - +416, 0
   * - Setup, worst, BC (ps)
     - +674
   * - Hold, worst, WC (ps)
     - +25
   * - Hold, worst, BC (ps)
     - +17
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Standard cells
     - 387,343
   * - Macros
     - 143
   * - Core area, utilization
     - 363,045 um2, 46.3%
   * - Run time on 4 threads
     - 29 min 0 s (1,740 s), beside a layout of the regulator, a synthesis and several test runs

The hook found the earliest flop clock pin 361.6 ps after the clock root. The worst setup path at
WC runs from ``i_m_bid`` into the WBB's next free entry (``u_wbb.u_entries.free_index_r``), and
the worst hold path, at BC, from a data bank's write-data register into its macro.

The runs below were made on earlier RTL. The layout closed on the release RTL. The sixth run, one
``make pnr`` from a clean build folder with the settings now in ``syn/config.mk`` apart from the
hold margin, routes with no DRC violation and no unrouted net, and
meets setup and hold at both corners. The fourth and fifth runs had the same settings and closed
on the RTL before the last round of timing changes. The fourth stopped once at the clock tree step
on a fault in the new hook and was resumed from there after the fix. The first three runs had
neither hook. The first two were on an earlier RTL (before the bounded maintenance walk, the
registered readies and the last timing changes), and the third on the RTL before the alone mode
of the tag pipeline's grant. The figures after global routing are from ``5_global_route.rpt``
and the logs of each ``make pnr`` run, the router faults from ``5_route_drc.rpt`` and the
router's log, and the final slacks and counts from ``6_summary.rpt`` through the table that
``make pnr`` prints.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Figure (``make pnr``)
     - First run
     - Second run
     - Third run
     - Fourth run
     - Fifth run
     - Sixth run
   * - RTL
     - earlier
     - earlier
     - before the grant change
     - before the last timing changes
     - before the last timing changes
     - release
   * - Core utilization, placement density, macro halo
     - 45%, 0.60, 2 um
     - 35%, 0.45, 4 um
     - 45%, 0.60, 2 um
     - 45%, 0.60, 2 um
     - 45%, 0.60, 2 um
     - 45%, 0.60, 2 um
   * - M5 blockage on macro pin edges, ports from the earliest flop clock pin
     - no
     - no
     - no
     - yes
     - yes
     - yes
   * - Cell and macro area after global routing, utilization
     - 170,199 um2, 48% (after routing)
     - 175,117 um2, 38% (after routing)
     - 176,668 um2, 49%
     - 169,747 um2, 47%
     - 169,747 um2, 47%
     - 169,360 um2, 47%
   * - Hold buffers (clock tree step and global routing)
     - 51,233 and 3,664
     - 82,066 and 6,487
     - 71,960 and 1,509
     - 608 and 12,185
     - 608 and 12,185
     - 105 and 8,773
   * - Global routing overflow after timing repair (tracks)
     - 1,187
     - not recorded
     - 2,038
     - 969
     - 969
     - 474
   * - Setup worst slack at WC after global routing
     - +62 ps, total 0 ps
     - +3 ps, total 0 ps
     - +1.1 ps, total 0 ps
     - +572 ps, total 0 ps
     - +572 ps, total 0 ps
     - +509 ps, total 0 ps
   * - Hold worst slack after global routing
     - +0.05 ps, no failing endpoint
     - -3.6 ps, 6 failing endpoints
     - -7.45 ps at BC (from ``i_m_rdata``)
     - +13 ps
     - +13 ps
     - +18 ps
   * - Router DRC violations left
     - 5,664 after 8 rounds
     - 4,247 after 4 rounds
     - 3,953 after 4 rounds
     - 0 after 6 rounds
     - 0 after 6 rounds
     - 0 after 8 rounds
   * - Unrouted nets
     - not reached
     - not reached
     - some, the router stopped
     - 0
     - 0
     - 0
   * - Setup worst slack after routing, WC and BC (total 0 ps in both)
     - not reached
     - not reached
     - not reached
     - +569 ps and +710 ps
     - +569 ps and +710 ps
     - +541 ps and +702 ps
   * - Hold worst slack after routing, BC and WC
     - not reached
     - not reached
     - not reached
     - +17 ps and +29 ps
     - +17 ps and +29 ps
     - +17 ps and +45 ps
   * - Standard cells (without fillers and taps) and macros after routing
     - 415,842 and 143 (with taps)
     - 455,250 and 143 (with taps)
     - not reached
     - 393,688 and 143
     - 393,688 and 143
     - 383,653 and 143
   * - Run time (4 threads)
     - 43 min
     - 18 min
     - 20 min, up to the failed router step
     - 25 min 8 s (6 min 32 s up to the hook fault, 18 min 36 s resumed)
     - 44 min 33 s, on a machine loaded about four times over, at low priority from the clock
       tree step on
     - 17 min 22 s (1,042 s), beside a CI run

The fifth run gave the same routed netlist as the fourth, bit for bit, so the equivalence and
gate-level results below that were run on the fourth run's netlist hold for it too.

In the first three runs most router faults were M4 spacing, end-of-line and corner faults
between the router's shapes at the macro pins and the macros' supply rails (2,455 of the 3,953 in
the third run, and another 1,000 against the macros' obstruction), with the largest clusters
along the pin edges of the ``fakeregfile`` macros. A larger core (second run) did not clear
them. With M5 blocked over the pin edges, the router's first round in the fourth run left 34,316
faults and the sixth round none.

Timing the ports from the tree cut the hold buffers of the clock tree step from 71,960 to 608.
Global routing still adds 12,185, once the clock wires are timed from their global routes (the
worst hold slack before that repair was -71 ps, into ``buffer_wr_strb_r`` of the MSHR file). The
setup margin grew from +1.1 ps to +572 ps. The worst setup path of the third run, from
``i_rst_n`` to ``o_apb_pready``, carried 17 hold buffers (about 400 ps), which the reset input's
hold miss against the ideal clock had called for. In the fifth run the worst setup path goes from
``i_apb_paddr`` into the APB write merge, and the worst hold path from a data bank's write-data
register into a data macro. In the sixth run the hook found the earliest flop clock pin 411 ps
after the clock root, the worst setup path goes from ``i_apb_paddr`` into the register read data
(``prdata_r``), and the worst hold path is again a data bank's write data into its macro.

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
   * - Routed, current RTL
     - equivalent (exit 0)
     - 6 min 16 s
     - 143 macros compared at their pins, registers free, on 4 threads beside other runs
   * - Routed, sixth run (release RTL)
     - equivalent (exit 0)
     - 4 min 26 s
     - 143 macros compared at their pins, registers free, on 4 threads
   * - Routed, fourth run (RTL before the last timing changes)
     - equivalent (exit 0)
     - 22 min 16 s
     - 143 macros compared at their pins, registers free, on 3 threads while the machine was
       loaded about four times over, run on a copy of the netlist
       (``EQUIV_NETLIST=build/pnr_run1/6_final.v``)
   * - Routed, second run (earlier RTL)
     - equivalent (exit 0)
     - 4 min 17 s
     - 143 macros compared at their pins, registers free
   * - Synthesized (``make synth-small``), current RTL
     - equivalent (exit 0)
     - 4 min 24 s
     - the same job with ``EQUIV_NETLIST`` set to the synthesis netlist, on 4 threads beside
       other runs
   * - Synthesized (``make synth-small``), earlier RTL
     - equivalent (exit 0)
     - 7 min 48 s
     - the same job with ``EQUIV_NETLIST`` set to the synthesis netlist, on 2 threads
   * - Synthesized (``make synth-small``), release RTL
     - equivalent (exit 0)
     - 5 min 37 s
     - the same job on 2 threads, beside other runs
   * - Synthesized (``make synth-small``), RTL before the last timing changes
     - equivalent (exit 0)
     - 3 min 36 s
     - the same job on 3 threads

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
transfer, and the test drives the idle fields to zero, as a real master drives them. Before the
readies were registered, ARREADY and AWREADY followed the partition and length of the request on
offer even while its valid was low, so unknown fields made both ready outputs unknown.

.. list-table::
   :header-rows: 1
   :widths: 26 20 20 34

   * - Run
     - ``test_gate_reset_and_traffic``
     - ``test_gate_every_output_known``
     - Run time
   * - ``make gate-synth``, current RTL
     - pass
     - pass
     - 14 min 44 s (870 s for the two tests) beside other runs
   * - ``make gate-synth``, release RTL
     - pass
     - pass
     - 12 min 30 s (740 s for the two tests) beside other runs
   * - ``make gate-synth``, RTL before the last timing changes
     - pass
     - pass
     - 9 min 26 s
   * - ``make gate``, routed netlist of the current RTL
     - pass
     - pass
     - 14 min 56 s (883 s for the two tests, 7,711 ns of simulated time) beside other runs
   * - ``make gate``, routed netlist of the sixth run (release RTL)
     - pass
     - pass
     - 13 min 16 s (7,711 ns of simulated time)
   * - ``make gate``, routed netlist of the fourth run (RTL before the last timing changes)
     - pass
     - pass
     - 35 min 50 s (7,711 ns of simulated time) while the machine was loaded about four times
       over, run on a copy of the netlist (``PNR_RESULTS=build/pnr_run1``)
   * - ``make gate``, routed netlist of the second run (earlier RTL)
     - pass
     - fail
     - 23 min 19 s (7,559 ns of simulated time)
   * - ``make gate-synth``, earlier RTL
     - pass
     - fail
     - 19 min 24 s

On the earlier RTL the check of every output failed on six payload outputs (``s_axi_bid``,
``s_axi_bresp``, ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_wdata`` and ``m_axi_wstrb``), which came
from registers that no reset cleared. Those registers are reset in later RTL, whose synthesized and
routed netlists pass both tests.
