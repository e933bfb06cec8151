Registers
---------

The slice is configured and observed through an APB4 slave with a 12-bit byte address and 32-bit data. Every register is one aligned 32-bit word, and address bits 1:0 are ignored. PREADY is high except while reset is asserted, so every transfer after reset completes in its access phase with no wait state. Accesses work from the first cycle after reset, while the init walk is still running. PPROT is ignored.

A write takes effect at the end of its access phase, so the new value is seen by the rest of the slice from the next cycle on. PSTRB is honoured on every writable register: a byte lane whose strobe is clear keeps its old value. Reserved bits read as zero and ignore writes.

A read returns the value that the register held in the setup phase of the transfer.

An access gets PSLVERR in these cases:

* The address is unmapped or reserved. A read then returns zero.
* A write names a read-only register. The write is ignored.

A transfer that gets PSLVERR changes no state.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Offsets
     - Contents
   * - 0x000 to 0x02C
     - Global registers
   * - 0x030 to 0x0FF
     - Unmapped
   * - 0x100 to 0x10C
     - Maintenance engine
   * - 0x110 to 0x1FF
     - Unmapped
   * - 0x200 to 0x3FF
     - Partition configuration, 0x20 bytes per partition
   * - 0x400 to 0x5FF
     - Partition counters, 0x20 bytes per partition
   * - 0x600 to 0x6FF
     - Prefetch feedback settings and per-core levels
   * - 0x700 to 0x7FF
     - Prefetch feedback counts, 0x10 bytes per core
   * - 0x800 to 0xFFF
     - Unmapped

Every reserved offset answers with PSLVERR.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 15 45

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4352_4C4C
     - Identifies the block (ASCII "CRLL").
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - Release of the block, major in bits 31:16 and minor in bits 15:0 (1.0).
   * - 0x008
     - BUILD
     - RO
     - build
     - Build parameters, see below.
   * - 0x00C
     - STATUS
     - RO
     - 0x0
     - Bit 0 INIT_DONE is set once the init walk after reset has finished.
   * - 0x010
     - STASH_PART
     - RW
     - 0x0
     - Bits 3:0 PART name the partition in which stash writes allocate.
   * - 0x014
     - JOIN_CTRL
     - RW
     - 0x0
     - Bit 0 ENABLE turns the join partition on, and bits 7:4 PART name it.
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0x0
     - Bit 0 WRITE_ERROR and bit 1 FILL_ERROR enable the matching ERROR_STATUS bit onto the interrupt, and bit 2 MAINT_DONE enables MAINT_STATUS.DONE.
   * - 0x01C
     - COUNTER_CLEAR
     - WO
     - none
     - Any write, whatever its PSTRB, clears every partition counter. Reads return zero.
   * - 0x020
     - ERROR_STATUS
     - W1C
     - 0x0
     - Sticky error bits, see below.
   * - 0x024
     - ERROR_ADDR_LO
     - RO
     - 0x0
     - Bits 31:0 of the first failing line address. Bits 5:0 are always zero.
   * - 0x028
     - ERROR_ADDR_HI
     - RO
     - 0x0
     - Bits 15:0 hold bits 47:32 of the first failing line address.
   * - 0x02C
     - PIPE_REPLAYS
     - RO
     - 0x0
     - Ops that T3 sent round again because of the op directly ahead of them, see below.

The BUILD register lets software find out which build it runs on:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - SET_BITS
     - log2 of the number of sets (11 at full size, 8 in the layout build)
   * - 14:8
     - MSHRS
     - Number of MSHRs (48 at full size, 16 in the layout build)
   * - 16
     - PREDICTOR_EN
     - The insertion predictor is built in
   * - 17
     - JOIN_EN
     - The join partition is built in
   * - 18
     - FEEDBACK_EN
     - Prefetch feedback is built in

In a build without the join partition, JOIN_CTRL.ENABLE reads as zero and ignores writes, while JOIN_CTRL.PART is still stored.

The interrupt output is a level. It is high while any ERROR_STATUS bit, or MAINT_STATUS.DONE, is set whose IRQ_ENABLE bit is also set.

PIPE_REPLAYS counts the ops that the tag pipeline decided again because a change made by the op directly ahead of them reached them too late: a tag write to their set, a state change to their set that they could not merge, an occupancy change that moved a partition onto its maximum or minimum, a partition register write, or an MSHR, fill slot or WBB entry that they matched and that was freed in the meantime. Waits for a busy resource are not counted. The count is 32 bits wide, wraps, and is cleared by COUNTER_CLEAR like the partition counters. Under serialized traffic it stays zero.

Error status
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Set when
   * - 0
     - WRITE_ERROR
     - A downstream write response was not OKAY
   * - 1
     - FILL_ERROR
     - A downstream read response for a fill was not OKAY

Writing 1 to a bit clears it, and writing 0 leaves it alone. Only byte lane 0 matters for the clear. An error reported in the same cycle as the clear wins, so the bit stays set and no error is lost.

The failing line address is captured only when no ERROR_STATUS bit stays set, so it always belongs to the first error since the status was last cleared. An error in the cycle of a clear that leaves no other bit set is the first since the clear, and its address is captured. If a write error and a fill error arrive in the same cycle, the write error's address is taken. For example, after a fill error at 0x1234_5680 and a later write error, ERROR_STATUS reads 0x3 and the address registers still read 0x1234_5680 until both bits are cleared.

Maintenance engine
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 15 45

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x100
     - MAINT_CMD
     - RW
     - 0x0
     - Bits 1:0 OP and bits 5:4 SCOPE. A write starts a command, see below. Reads return the last command started.
   * - 0x104
     - MAINT_TARGET
     - RW
     - 0x0
     - Bits 10:0 SET and bits 19:16 WAY name the line of a line command, and bits 27:24 PART the partition of a partition command. All 11 bits of SET are stored and read back, but only bits SET_W-1:0 are used.
   * - 0x108
     - MAINT_STATUS
     - RO, W1C
     - 0x0
     - Bit 0 BUSY (read only) is set while a command runs. Bit 1 DONE is set when a command completes, and bit 2 REFUSED when a start was refused. Writing 1 clears DONE or REFUSED, and only byte lane 0 matters for the clear.
   * - 0x10C
     - MAINT_VISITS
     - RO
     - 0x0
     - Number of ops the engine has sent into the tag pipeline for the command last started, replayed ops sent again included. Cleared when a start is accepted, and wraps at 32 bits.

OP is 1 for clean, 2 for invalidate and 3 for flush, and SCOPE is 0 for one line (set and way), 1 for one partition and 2 for the whole slice. A write to MAINT_CMD with byte lane 0 enabled and OP not zero asks for a start. The start is refused when the init walk is still running, when a command is busy or when SCOPE is 3. A refused start sets REFUSED and changes nothing else, and MAINT_CMD keeps the command last started. An accepted start stores OP and SCOPE, takes MAINT_TARGET as it is at that moment, clears DONE and sets BUSY from the next cycle. When the command completes, BUSY clears and DONE is set in the same cycle. A write with OP zero, or without byte lane 0, does nothing. A write of 1 to DONE or REFUSED in the cycle in which the engine sets it leaves it set. BUSY is also set while the command waits for the writes accepted before it.

MAINT_VISITS counts an op in the cycle after it enters T0, so it is final once DONE is set. A refused start leaves it alone, and an accepted start clears it whatever its value.

The operation itself is described under Maintenance operations in the interface specification.

Partition configuration
~~~~~~~~~~~~~~~~~~~~~~~

Partition p has its registers at 0x200 + 0x20 * p. Offsets 0x14 to 0x1C of each block are reserved.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 15 45

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - WAY_MASK
     - RW
     - 0xFFFF
     - Bits 15:0, one per way, name the ways that the partition may allocate.
   * - 0x04
     - MIN_LINES
     - RW
     - 0x0
     - Bits 15:0. Lines of this partition are protected from other partitions while it owns no more than this many.
   * - 0x08
     - MAX_LINES
     - RW
     - SETS x 16
     - Bits 15:0. No allocation takes the partition above this many lines. The reset value is 32,768 at full size and 4,096 in the layout build.
   * - 0x0C
     - MSHR_RESERVE
     - RW
     - 0x0
     - Bits 5:0. MSHRs kept free for demand misses of this partition.
   * - 0x10
     - WEIGHT
     - RW
     - 0x1
     - Bits 3:0. Weight of the partition's queue in the ingress arbiter.

A change applies to the allocations and arbitration decisions made from the cycle after the write. Misses already in flight keep the ways they were given.

Partition counters
~~~~~~~~~~~~~~~~~~

Partition p has its counters at 0x400 + 0x20 * p. They are read only, and offsets 0x14 to 0x1C of each block are reserved.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Counts
   * - 0x00
     - HITS
     - RO
     - 0x0
     - Demand reads and writes that hit in the tag array
   * - 0x04
     - MISSES
     - RO
     - 0x0
     - Demand reads and writes that missed in the tag array
   * - 0x08
     - EVICTIONS
     - RO
     - 0x0
     - Valid lines of this partition replaced by an allocation
   * - 0x0C
     - WRITEBACKS
     - RO
     - 0x0
     - Dirty lines of this partition moved to the write-back buffer
   * - 0x10
     - OCCUPANCY
     - RO
     - 0x0
     - Bits 15:0 hold the number of valid lines the partition owns now

Each counter is 32 bits wide and wraps. Prefetches count in neither HITS nor MISSES, and a request is counted once, when its outcome is final. OCCUPANCY is not a counter of this block. It follows the tag pipeline's line count and is not affected by COUNTER_CLEAR.

Events pass through one register stage on their way to the counters, so a counter read includes the events decided at T3 at least two cycles before the setup phase of the read. A write to COUNTER_CLEAR clears every counter at the end of its access phase and discards the events decided before that cycle. Events decided in the access phase cycle and later are counted after the clear.

Prefetch feedback
~~~~~~~~~~~~~~~~~

The settings sit at 0x600 and the levels at 0x640 + 4 * c for core c. Offsets 0x618 to 0x63F and 0x680 to 0x6FF are reserved. The rules that use these registers are given under Prefetch feedback in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 15 45

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x600
     - FB_INTERVAL
     - RW
     - 0x0
     - Bits 31:0. Interval length in cycles. Zero stops the evaluation and keeps the levels.
   * - 0x604
     - FB_ACCURACY_LOW
     - RW
     - 25
     - Bits 6:0. Accuracy in percent below which a core drops to FB_MIN_LEVEL.
   * - 0x608
     - FB_ACCURACY_HIGH
     - RW
     - 75
     - Bits 6:0. Accuracy in percent at or above which a core may step up.
   * - 0x60C
     - FB_LATE_HIGH
     - RW
     - 10
     - Bits 6:0. Share of used prefetches in percent that must be late for a core to step up.
   * - 0x610
     - FB_POLLUTION_HIGH
     - RW
     - 10
     - Bits 6:0. Pollution misses per prefetch fill in percent at or above which a core steps down.
   * - 0x614
     - FB_MIN_LEVEL
     - RW
     - 0x0
     - Bits 2:0. Lowest level that the evaluation gives a core.
   * - 0x640 + 4 * c
     - FB_LEVEL
     - RO
     - 0x7
     - Bits 2:0. Level last sent to core c on the throttle sideband.

Core c has its counts at 0x700 + 0x10 * c. They hold the counts of the last complete interval, bits 15:0, and stop at 65,535 rather than wrap. COUNTER_CLEAR does not affect them.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Counts
   * - 0x00
     - FB_FILLS
     - RO
     - 0x0
     - Prefetches of the core that allocated an MSHR
   * - 0x04
     - FB_USED
     - RO
     - 0x0
     - First demand hits on lines that the core prefetched
   * - 0x08
     - FB_LATE
     - RO
     - 0x0
     - Demand requests that merged into an MSHR allocated by a prefetch of the core
   * - 0x0C
     - FB_POLLUTION
     - RO
     - 0x0
     - Demand misses of the core whose line was found in its filter

In a build without feedback the settings are stored as usual, the counts read zero and every FB_LEVEL reads 7.
