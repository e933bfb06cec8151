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
in the environment. The layout steps from placement on must set that variable so that the reset
is timed once it has a buffer tree.

Results
-------

Slacks are from the synthesis timer (ideal clock, wires estimated by fan-out) and the layout
estimate from the synthesis tool's model of placement and clock tree. Negative numbers are misses.
The figures are from the RTL with the insertion predictor and the prefetch feedback unit in. The full-size column is the run after the changes below, and the layout-size column is from the earlier RTL, because ``make synth-small`` was not run again.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size (``make synth``)
     - Layout size (``make synth-small``)
   * - Cells
     - 345,833
     - 280,144
   * - Flops
     - 65,934
     - 59,671
   * - Latches
     - 0
     - 0
   * - Macros
     - 345
     - 111
   * - Area (um2)
     - 870,128
     - 143,961
   * - Worst slack (ps)
     - -552
     - -366
   * - Layout estimate (ps)
     - 65
     - 5

Worst slack of each unit, measured by ``make synth`` at full size, once on the tree before the
changes described below and once after them. A path belongs to the unit of its endpoint. The
layout size was not run again for these changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack before (ps)
     - Failing before
     - Worst slack after (ps)
     - Failing after
   * - u_ingress
     - -39
     - 13
     - -159
     - 2,518
   * - u_tag_pipe
     - -158
     - 153
     - -176
     - 157
   * - u_mshr_file
     - -357
     - 1,024
     - -332
     - 939
   * - u_data_banks
     - -263
     - 8,434
     - -223
     - 7,348
   * - u_wbb
     - -272
     - 1,431
     - -552
     - 1,675
   * - u_responses
     - -117
     - 244
     - -239
     - 1,074
   * - u_regs
     - -117
     - 39
     - -45
     - 6
   * - whole slice
     - -357
     - 
     - -552
     - 
   * - layout estimate
     - -27
     - 
     - +65
     - 

Nearly every remaining miss starts in the T3 decision of the tag pipeline, which takes most of
the 2.35 ns cycle before its commands leave the pipeline. The worst paths end in the
state that a command changes in the same cycle: the WBB entry age and free state, the tag
pipeline's own T4 state word, the MSHR file's memory read register, the bank request queues and
the ingress result register. The read tracker in the responses misses on a path of its own.
These figures also move by a few hundred picoseconds from one run to the next on nearly the same
RTL, because the synthesis tool relaxes the whole clock once one path misses it by far. A run of
``make synth`` on RTL that differed only in when a WBB cancel releases the other entries of its
line gave a worst slack of -319 ps and a layout estimate of -73 ps.

The units keep the late T3 decision away from wide logic. The data banks drive their macros from
registers in copies, as described above. Counters that T3 changes (partition occupancy, MSHR and
WBB partition counts) store the T3 event in a register and count it one cycle later, while the
limits are compared one cycle ahead for each value that the stored event can take, so T3 reads a
registered bit. The MSHR file takes its commands from a register one cycle later and shows the
waiting command in its status. The WBB writes its RAM and strobes one cycle after a command, reads
its RAM for a read hit one cycle after the command, and sends its wake and free events from
registers. The issue stage of the banks makes the unloaded read-hit latency 9 cycles.

The bank queue entries are written with the request port in every cycle the queue has room,
so the request valid from T3 only moves the pointers. The bank result mux takes its selects
from registers of its own, so the path from a bank's result queue to the read tracker no longer
waits for the fan-out of the 512-bit line mux, and the tracker hands the head of an ID chain to
the entry whose predecessor is being bypassed by a compare in every entry instead of a 128-way
mux. The MSHR file takes its fill beat from registered state only (see the MSHR file page), and
every read of an MSHR, bank result queue or flop RAM entry selects by compare, so the synthesis
lint no longer warns of reads past the end of these arrays.

In the run after these changes most failing paths still start in T3 (``t3_op_r``) and end in
state that a T3 command changes in the same cycle: the WBB entry state (-552 ps), the MSHR
quota's promotion register and AR port register, and the bank result queue flags through the
WBB's victim ready. Three paths of the units' own remain: the ingress result register to the
wait state of the table entries (-159 ps, fan-out of the registered result), the read tracker's
issue pick to its beat counts (-239 ps), and the register file's statistics (-45 ps). These are
not fixed yet.
