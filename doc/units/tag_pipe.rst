Tag pipeline
------------

The tag pipeline decides every request of the slice. It takes one op per cycle, looks its line up in the tag array and in the status of the MSHRs, fill slots and WBB, and in T3 either finishes the op, with commands to those units and the banks, or sends it back to its request table entry to wait. T3 is the only stage that changes anything, and it never stalls. The pipeline is built from ``crl_tag_pipe`` (stages, forwarding, occupancy), ``crl_tag_array`` (RAMs and init walk), ``crl_tag_match`` (MSHR, fill slot and WBB compares), ``crl_victim_select`` (SRRIP) and ``crl_tag_outcome`` (the T3 decision).

Arrays
~~~~~~

Each way has its own one-port tag RAM, SETS words deep. The word holds the fields below, low bits first, so it is 55 bits wide at 2,048 sets.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Use
   * - tag
     - TAG_W
     - line[41:SET_W]
   * - valid
     - 1
     - line present
   * - owner
     - 4
     - partition that owns the line (the stash partition for a stash write)
   * - signature
     - 14
     - PC signature of the allocating request, kept for the predictor
   * - core
     - 4
     - core of the allocating request
   * - prefetched
     - 1
     - set when a prefetch allocated the line

The state RAM is a 1R1W RAM with one 64-bit word per set, holding the RRPV, dirty and reuse bits of every way. After reset we walk the sets one per cycle, writing invalid tag words and zero state words, and raise ``o_init_done`` from a register after the last set. The walk takes SETS cycles, and no op enters T0 before it ends.

The predictor is not built in this release. PREDICTOR_EN and JOIN_EN are kept as parameters but have no effect, every insertion is at RRPV 2, and the join-build flag is ignored.

Stages
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T0
     - Pick the op (internal invalidate first, then ingress) and drive the tag and state read addresses.
   * - T1
     - RAM outputs arrive and are registered.
   * - T2
     - 16-way tag compare, line compare against every MSHR, fill slot and WBB entry, pending-fill ways of the set. Write ops drive the request table read port (``o_wdata_rd_en``), so the write data arrives in T3.
   * - T3
     - Outcome, victim choice, and every command out: result to ingress, MSHR command, WBB command, bank request, prefetch acknowledge, statistics. These outputs are valid in that cycle only.
   * - T4
     - Tag and state RAM writes from the register loaded by T3.

Ingress issues in the cycle where ``o_grant`` is high, and the op is in T0 one cycle later. Grant is computed from registers only. It is low before init done, while an internal invalidate waits, and in the T3 cycle of an op that may write a tag, which is an internal op or a lookup that missed in T2 (no way, MSHR or fill slot match). That op writes its tag from T4 in the next cycle, and the one-port tag RAMs cannot be read then, so the T0 slot of that cycle is left empty. An all-hit stream therefore keeps every slot.

An internal invalidate takes any T0 slot that ingress left empty and no tag write holds. ``o_inval_ready`` is asserted in the cycle it enters T0 and ``o_inval_done_valid`` in the cycle it leaves T3.

Forwarding and stale replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every op carries the state word of its set down the pipe. At the end of each cycle the ops in T0, T1 and T2 whose set matches the set of the T4 register take the T4 state word. For T0 the word is held and replaces the RAM output in T1, because a state RAM read in the cycle of a write to the same word returns unknown data. In T3 the op uses the T4 word if the op directly ahead of it wrote its set, which T2 notes in a register, so T3 needs no set compare. This covers every older write, so the victim is chosen in T3 from a fully forwarded word and no op is replayed for a state write.

Tag writes are not forwarded. An op in T1, T2 or T3 whose set matches a tag write in T4 is marked stale and is replayed from T3 with wait kind NONE. For example, a miss to set 5 allocating way 3 in cycle 10 writes the tag in cycle 11. A second miss to set 5 that was in T2 in cycle 10 compared against the MSHRs before the new MSHR existed, so it is stale in cycle 11 and goes round again.

An internal op ignores the stale mark. The way it invalidates belongs to a fill slot that stays valid until the op has left T3, so no other op can allocate that way in the meantime, and the tag read in T0 is always current for it.

Victim choice
~~~~~~~~~~~~~

The candidate ways of an allocation are the ways its partition may allocate, less the pending-fill ways of the set (ways of valid MSHRs that are not no-allocate, and of valid fill slots). A way is allowed if it is in the partition's way mask, does not hold a line of another partition that is at or below its minimum, and, when the partition is at its maximum, holds a line of its own. The limits are checked in T3 against the occupancy counters and hold every older allocation. The counters take a T3 change one cycle later from a register, so the limits are compared one cycle ahead for each change that the register can hold (one more line, none, one fewer) and T3 picks the matching result. A change of ``min_lines`` or ``max_lines`` therefore shows one cycle late. The MSHR part of the pending mask is taken in T2 and the fill slot part is rechecked in T3, so a fill slot freed in between no longer blocks its way. An MSHR freed in between has moved into a fill slot, so its way stays pending.

The lowest invalid candidate wins. Otherwise every candidate ages by 3 minus the largest candidate RRPV, and the lowest candidate that then has RRPV 3 wins. Other ways keep their RRPV. For example, with candidate RRPVs 1, 2, 0 and 2 on ways 0 to 3 every candidate ages by 1, the word becomes 2, 3, 1, 3, and way 1 is the victim.

The new line is inserted at RRPV 2 with its reuse bit clear, and it is dirty when a write allocated it. A demand read hit sets RRPV 0 and the reuse bit, a write hit also sets dirty, and a prefetch hit changes nothing. An internal invalidate clears the valid, dirty and reuse bits of its way and keeps its RRPV.

Outcomes
~~~~~~~~

T3 checks the cases in this order: a write with no strobe set, stale, fill slot match, MSHR match, tag hit, WBB match, miss. An MSHR, fill slot or WBB entry that matched in T2 but is no longer valid in T3 makes the op replay with wait kind NONE.

.. list-table::
   :header-rows: 1
   :widths: 18 27 27 28

   * - Case
     - Demand read
     - Write
     - Prefetch
   * - fill slot match
     - replay FILL_IDX
     - replay FILL_IDX
     - dropped
   * - MSHR match
     - merge as read target if open and under 4 targets, else replay MSHR_IDX
     - merge if open, under 4 targets and no read target, else replay MSHR_IDX
     - dropped
   * - tag hit
     - bank read
     - bank write (read-modify-write when partial)
     - done, no state change
   * - WBB match, entry reserved
     - replay WBB_IDX
     - replay WBB_IDX
     - dropped
   * - WBB match, data or sent
     - WBB read
     - partial: merge if unsent, else replay WBB_IDX. Full line: allocate as a miss and cancel the entry if unsent
     - dropped
   * - miss
     - MSHR with a way, memory read
     - partial: MSHR with a way and the write as target. Full line: bank write, no MSHR
     - prefetch MSHR, or dropped
   * - miss, no allowed way
     - no-allocate MSHR
     - WBB entry with the data (a merge if the line has an unsent entry)
     - dropped
   * - miss, every candidate pending
     - replay FILL_ANY
     - replay FILL_ANY
     - dropped

An allocation needs a free MSHR that its partition may take (``i_mshr_demand_ok``, or ``i_mshr_prefetch_ok`` for a prefetch) unless it is a full-line write, a free WBB entry within the victim owner's cap when the victim is dirty, and room in the bank queue. A demand op missing one of them replays with MSHR_ANY, WBB_ANY or BANK, checked in that order, and a prefetch is dropped. A hit that finds its bank queue full replays with BANK.

Every allocation sends one bank request. It carries the victim read to the new WBB entry when the victim is dirty, the full-line data write for a full-line write, and the marker for the new MSHR whenever there is one, so a clean or invalid victim still gets its marker.

Every prefetch that finishes, whether hit, allocated or dropped, is acknowledged once with ``o_prefetch_ack_valid`` in the cycle its result is sent. A demand op that merges into a prefetch MSHR sets ``promote`` in its merge.

Counters and occupancy
~~~~~~~~~~~~~~~~~~~~~~

The occupancy counter of a partition is incremented by each of its allocations and decremented for each of its lines that is evicted or invalidated, in the cycle after T3. The count that the registers read lags by that cycle. The statistics event of a finished op counts a hit for a demand read or write that hit the tag array and a miss for every other finished demand op, except a write with no strobe set. Prefetches count in neither. An eviction, and a write-back when the victim was dirty, is counted against the victim's owner.

The event has a single partition field. When the victim's owner differs from the requester, we send the eviction four cycles after the hit or miss, in the T3 slot left empty behind the allocation's tag write.

Assertions
~~~~~~~~~~

The modules check that ingress issues only after a grant, that no lookup reads the tag RAMs in a tag-write cycle, that way hits and MSHR, fill slot and WBB matches are one-hot, that T3 never allocates a pending or non-candidate way and never allocates an MSHR or WBB entry when none is free, that occupancy never underflows, and that grant returns within 16 cycles of going low.
