MSHR file
---------

The MSHR file (``crl_mshr_file``) keeps one entry for every line that is missing in the cache and being read from memory. An entry holds the line, its set and way (or no-allocate), the owning partition and core, a prefetch flag and up to four targets in arrival order. A target is a read, with its read tracker index, or a write, whose bytes go into the entry's row of the line buffer. When the memory data arrives, the entry hands its merged line to one of four fill slots, which write the line into its way and return it to the read targets. The file has MSHRS entries (48, or 16 in the layout build).

The file is split into four modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``crl_mshr_file``
     - entries, line buffer, R input queue, fill beat, release, status
   * - ``crl_mshr_quota``
     - MSHRs held per partition, demand and prefetch permits
   * - ``crl_mshr_ar_queue``
     - memory read requests in allocation order
   * - ``crl_fill_slots``
     - the four fill slots, bank writes, read data, error fills

Allocation and merging
~~~~~~~~~~~~~~~~~~~~~~

The tag pipeline sends at most one command per cycle from T3, and the file applies it at the end of that cycle. It never refuses a command, so the tag pipeline must check the status first. ALLOC always names ``o_free_index``, the lowest free entry. It carries one read target, one write target, or none for a prefetch. MERGE adds one target to an open entry that has fewer than four. A write may only merge while the entry has no read target, because that read must not see the write. A demand target that merges into a prefetch entry sets ``promote`` and turns it into a demand entry.

A write target ORs its strobes into the entry's strobe mask at the end of the command cycle. Its data reaches the line buffer (a ``crl_ram_1r1w`` of MSHRS x 512 bits with bit enables) one cycle later, because we keep the late T3 command away from the RAM pins. The read trackers are kept in a list of four, in arrival order.

Every status output is built from registers, so it shows every command of earlier cycles and nothing of the current one.

.. list-table:: Status outputs
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Meaning
   * - ``o_status[m]``
     - valid, line, way, no-allocate, open for merges, has a read target, target count, prefetch, partition, core
   * - ``o_free_any``, ``o_free_index``
     - some entry is free, and the lowest free one
   * - ``o_demand_ok[p]``
     - partition p may allocate a demand MSHR
   * - ``o_prefetch_ok[p]``
     - ``o_demand_ok[p]`` and fewer than 12 entries hold prefetches
   * - ``o_freed[m]``
     - entry m is released at the end of this cycle (at most one bit per cycle)

Partition p may allocate when it holds fewer entries than ``mshr_reserve[p]``, or when the free entries outnumber the unmet reservations of all partitions. The second test is the usual "free entries outnumber the other partitions' unmet reservations", simplified for a partition that has no unmet reservation of its own. For example, with 48 entries, partition 0 reserving 8 and holding 2, and partition 1 reserving nothing, partition 0 may always allocate, while partition 1 needs more than 6 free entries. The permits are built from registers only. An allocation from T3 is stored as it comes and counted in the next cycle, and the permits of that cycle pick the compare that matches the stored event: the partition's count with or without the new entry, and the free entries against the unmet reservations with or without it. Those compares are made one cycle ahead on the counts of the next cycle, so a change of ``mshr_reserve`` through the registers shows in the permits one cycle late. The permits still count every allocation of an earlier cycle. A promotion is counted in the same cycle as an allocation would be, but we find it only then, from the merge that the entries apply and the entry's prefetch flag, which still holds its value from before the merge. The T3 index arrives too late to select that flag in the command cycle.

Memory reads
~~~~~~~~~~~~

Every allocation queues one memory read, no-allocate entries included. The read leaves on AR in the cycle after the allocation, unless older reads are still waiting, in which case the reads go out in allocation order. ARID is the entry index, ARADDR is the line address with six zero bits, and ARUSER is the entry's partition, which the queue carries beside the index. The AR outputs come from a register that holds its value until ARREADY.

Fill beat and release
~~~~~~~~~~~~~~~~~~~~~

R beats go into a two-entry input queue. RREADY is high whenever the queue has room, and low during reset. Each queue entry keeps its RID also as a one-hot MSHR select, decoded when the beat is queued, so the head select needs no decoder. The RID and select of the head entry are also kept in their own registers, which load the older entry on a pop or the new beat when the queue runs empty, so the take does not wait for the head pointer mux. An entry whose beat waits in the queue shows ``open`` low, so T3 stops merging into it from the cycle after the R handshake. The beat at the head of the queue, for entry m, is taken in a cycle when all of these hold:

* a fill slot is free,
* T3 did not merge into m in the previous cycle,
* m's victim marker has completed (``i_marker_valid[b]`` with ``i_marker_mshr[b] == m``, where b is set[1:0], in this cycle or earlier). No-allocate entries have no marker.

The second rule exists because the line buffer write of that merge happens in this cycle, and the beat reads m's row in the same cycle. T3 cannot merge into m in the cycle of the take, because m is already closed then, so the take depends on registers only.

The taken beat releases m at once. ``o_freed[m]`` pulses, and the lowest free fill slot takes m's line, way, partition, strobe mask, read trackers and the beat's error flag in the same cycle. From the next cycle m is free and the slot is valid in ``o_fill_status``, so a lookup of the line finds the slot instead. The line buffer row is read in the cycle of the take, and one cycle later we form the merged line (the memory data under the inverse of m's strobe mask and the written bytes under the mask) and load it into the slot, which then starts its jobs. A new allocation of m writes the line buffer at the earliest two cycles after the take, after that read. An entry is therefore held for the memory latency plus at least three cycles: the R input queue, the cycle in which it shows free before T3 can allocate it, and the AR register. With the 102-cycle memory of ``test_perf.test_streaming_misses`` the slice streams 0.4528 lines per cycle over whole entry lives once every entry is in use (``make test``), short of the 0.4706 required. In that test an entry is used again after 105 cycles three times in four and after 109 cycles once, 106 on average. Three of four freed entries are allocated in the cycle after their release, and the fourth five cycles after it, because the waiting reads reach T3 in groups of four between the tag writes of their allocations. The Known issues page, under Missed targets, gives the bound this sets.

Here is an example without back-pressure, with the ALLOC of entry 5 in cycle 10 and a memory latency of 100 cycles:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - 10
     - ALLOC of entry 5 from T3
   * - 11
     - AR with ARID 5
   * - 111
     - R beat with RID 5 enters the input queue
   * - 112
     - entry 5 closed in the status, beat taken, ``o_freed[5]`` pulses, slot taken, line buffer row read
   * - 113
     - entry 5 free, slot valid in ``o_fill_status``, merged line loaded into the slot
   * - 114
     - slot jobs start (bank write, read data)

Waiting for the marker before the take keeps a fill from overtaking an older queued hit on its way, and the R queue holds the beat meanwhile.

Fill slots
~~~~~~~~~~

A valid slot has up to three jobs. It offers ``o_fill_wr[f]`` (set, way, line) to the banks until ``i_fill_wr_ready[f]``, except for no-allocate and error fills. It returns the line to each read target in order, as ``read_data_t`` on the shared ``o_rdata`` port, one target per cycle over all slots. The port stays on one slot until that slot's last read target is taken and then moves on in round-robin order. The slot frees when its jobs are done, and ``o_fill_freed[f]`` pulses in that cycle.

Error fills
~~~~~~~~~~~

A beat with RRESP other than OKAY makes an error fill. It goes through the same take and load steps, but its slot does not write the bank. Instead:

* every read target gets SLVERR with zero data,
* if any strobe was merged, the written bytes go to the WBB as ``write_through_t`` with the strobe mask as strobes (``o_wt_valid`` until ``i_wt_ready``),
* unless the entry is no-allocate, the slot asks the tag pipeline to invalidate its way (``o_inval_valid`` until ``i_inval_ready``) and then waits for ``i_inval_done_valid`` with its slot index,
* ``o_fill_error_valid`` pulses with the line, one cycle after the merged line is loaded, for the error registers.

The slot stays valid until the invalidate has left T3, so a lookup of the line keeps replaying on the slot instead of hitting the stale way.

Timing
~~~~~~

The T3 command arrives late in its cycle, so the entries take it one cycle later from a register. In that cycle the status shows the waiting command as if it were applied (a new entry valid and open with its line, way and first target, a merged entry with one more target), and the memory read takes its line from the same view, so the tag pipeline and the AR channel see no difference. The free index leaves the waiting entry out at once. The command index is the matched MSHR whenever the op matched one and the free index otherwise, which T3 knows early, so only the command's valid bit and kind are late. Its write data waits in a register before the line buffer, and the strobe mask is updated with the entry one cycle late. A fill beat cannot be taken in the cycle of a merge or the one after, so it always finds the merged targets and strobes in place. The head of the input queue comes from registers, so the take, the release into the occupancy counts and the slot fields all start from registers, and the 48-way muxes of the head entry select by compare. The load stage copies the head beat whether or not it is taken, so no take signal steers the 512-bit enables. The timing results are in Synthesis, Results.

Assertions
~~~~~~~~~~

The file checks its inputs and its own state with concurrent assertions:

* ALLOC names ``o_free_index`` of a free entry, with at most one target.
* MERGE names an open entry with fewer than four targets, and a write merges only into an entry without read targets.
* At most 12 valid entries are prefetches, and at most one ``o_freed`` bit is set.
* An R beat names an open entry, and a marker names a valid entry of its bank whose marker is still due.
* The line buffer is never read and written at the same row when a beat is taken.
* A taken beat names a valid, closed entry whose marker is done and on which no command is being applied.
* The AR, read data, write-through, invalidate and fill write outputs hold steady while they wait for ready.

Unit testbench
~~~~~~~~~~~~~~

The testbench in ``dv/unit/mshr`` stands in for the tag pipeline, the memory, the banks and the other units, and checks every output against its own model of the allocations. ``make test`` runs every case in the full-size and the layout build with Verilator and ends with a line such as ``11 passed, 0 failed``. The window cases aim merges at entries whose R beat was just offered, and fail unless merges landed both in a cycle where the beat was offered and in the cycle of its handshake, or if any merge landed after the handshake.
