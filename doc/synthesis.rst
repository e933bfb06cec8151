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
in the environment. The layout steps from placement on must set that variable so that the reset
is timed once it has a buffer tree.

Results
-------

Slacks are from the synthesis timer (ideal clock, wires estimated by fan-out) and the layout
estimate from the synthesis tool's model of placement and clock tree. Negative numbers are misses.
The figures below were measured with ``make synth`` and ``make synth-small`` on the final RTL.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size (``make synth``)
     - Layout size (``make synth-small``)
   * - Cells
     - 397,633
     - 326,082
   * - Flops
     - 75,548
     - 69,919
   * - Latches
     - 0
     - 0
   * - Macros
     - 377
     - 143
   * - Area (um2)
     - 885,881
     - 159,425
   * - Worst slack (ps)
     - -141
     - +6
   * - Total negative slack (ps)
     - -958
     - 0
   * - Layout estimate (ps)
     - +11
     - +35

Worst slack and failing endpoints of each unit. A path belongs to the unit of its endpoint. The
first two columns are from ``make synth`` on the RTL before the changes described below, and
the others from ``make synth`` and ``make synth-small`` on the final RTL.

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
     - -61
     - 43
     - -95
     - 5
     - +88
     - 0
   * - u_tag_pipe
     - -198
     - 56
     - +97
     - 0
     - +156
     - 0
   * - u_mshr_file
     - +301
     - 0
     - +82
     - 0
     - +62
     - 0
   * - u_data_banks
     - +382
     - 0
     - -141
     - 17
     - +57
     - 0
   * - u_wbb
     - +217
     - 0
     - +39
     - 0
     - +32
     - 0
   * - u_responses
     - -232
     - 179
     - -24
     - 4
     - +45
     - 0
   * - u_regs
     - -112
     - 62
     - +171
     - 0
     - +6
     - 0
   * - top
     - +245
     - 0
     - +26
     - 0
     - +203
     - 0
   * - ports
     - +307
     - 0
     - +390
     - 0
     - +254
     - 0

The units keep the late decisions away from wide logic. Counters that T3 changes store the T3
event in a register and count it one cycle later, while the limits are compared one cycle ahead
for each value that the stored event can take. The MSHR file and the WBB apply their commands
one cycle late and show the waiting command in their status, and the data banks drive their
macros from registers in copies. The read tracker applies a bypass, an issue hand-over and the
head bit of a new read one cycle late, through one register per group of eight entries, and
every reader merges them. The ingress works out the next state of every entry as if nothing
were accepted, so the slot choice only selects among prepared results, and the victim choice
finds the oldest SRRIP candidate from one candidate mask per RRPV value.

The changes measured above are these. None of them adds a cycle to a request, so the unloaded
read hit still takes 9 cycles from the AR handshake to RVALID and an all-hit stream still gets
1.0 requests per cycle (``test_perf`` in ``make test``, default build).

* Responses. The data banks show the tracker index of every bank's line beside the picked line,
  and the tracker looks up all four bank lines, the fill slot line and the WBB line in parallel.
  The bank pick, whose select also drives the 512-bit line mux, and the source pick then only
  select among the results. The entry of the arriving line is taken from the lookups' one-hot
  masks in the same way. The successor masks are registered per source, so the bypass decision
  gates 16 group registers per source instead of selecting among 128-bit masks, and the skid
  and path counts are worked out with and without a pushed beat. The issue hand-over takes the
  successor's index with the one-hot pick from a ``next_r`` field instead of comparing the
  issue index with every entry, and is applied a cycle late like the bypass. The next
  round-robin start is found from the eligible mask instead of from the pick, and the held
  counts of the allocation limits are stepped bit by bit ahead of the allocation select.
* Tag pipeline. T1 works out the allocating partition, its way mask without the join ways, the
  join partition, the owner of every line as a one-hot mask and the lines of the allocating and
  join partitions, and registers them. The register file's fan-out into T2 and the owner
  compares no longer sit in front of the victim choice. The register-write replay window is
  unchanged, as explained in the tag pipeline document.
* Registers. Every statistics counter has its own incrementer, so no 16:1 partition mux sits in
  front of a 32-bit carry chain, and a write merges its strobes with a copy of the old value
  taken in the setup phase instead of with the read mux of the access phase. A counter read
  still includes the events decided at T3 at least two cycles before the setup phase.

The synthesis tool relaxes the whole clock once one path misses it by far, so the slack of a unit
moves by up to about 200 ps from one run to the next on nearly the same RTL, and at the layout
size by more. Over the fourteen ``make synth`` runs made while these changes went in, the data
banks, whose RTL only gained two outputs, ranged from -203 ps to +116 ps, and the WBB, whose RTL
did not change, from -131 ps to +192 ps. The ``make synth-small`` runs on the last six
versions of the RTL gave worst slacks between -306 ps and +6 ps. Logic that equals other logic can also end up behind
the other logic's buffers. In one run a select of the lookups' tracker indices, which equals
the index in the picked line, was timed through the line mux's select tree, so the arriving
entry is taken from one-hot masks instead.

At the layout size every unit meets the clock, with 6 ps to spare. At full size the target of
0 ps is not met. The data banks miss on a path from the MSHR file's command register through
the fill slot's read line, the source pick of the responses and the ready back to a bank's
result queue, and the ingress misses from its T3 result register into the issue eligibility.
The responses miss by 24 ps on the issue pick through the link of a new read into
``new_head_r``. The tag pipeline and the registers pass at both sizes. Given the spread above,
none of these margins is safe. The ready path through the source pick, the issue pick and the
APB read mux (PADDR arrives 940 ps into the cycle), which missed in earlier runs at the layout
size, are where the next round of work should go.

Ingress and upstream ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress was changed after the runs above. ARREADY and AWREADY now come from registers behind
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
   * - u_ingress worst slack (ps), after
     - +67 (none failing, at the registered T3 result)
     - +15 (none failing)
   * - Worst endpoint of the ports group, before
     - ARREADY, +307 ps from ARUSER
     - AWREADY, +127 ps from ARUSER
   * - Worst endpoint of the ports group, after
     - BID, +975 ps from a register
     - WREADY, +918 ps from a register

No path is left from an input port to an output port. In the ``make synth-small`` run above, a
path from an upstream input to an upstream output could have at most 953 ps of slack (2,353 ps
less 700 ps of input delay and 700 ps of output delay, and less still for the memory and APB
ports), and every output endpoint but WREADY has at least 971 ps. WREADY is made from registers
and ``i_rst_n``, whose paths are false paths in synthesis. The same holds for the ``make synth``
run, where the worst output endpoint has 975 ps. The worst slack of the whole slice in these two
runs was -275 ps and -184 ps, in the tag pipeline, the MSHR file and the responses.
