Tag pipeline
------------

The tag pipeline decides every request of the slice. It takes one op per cycle, looks its line up in the tag array and in the status of the MSHRs, fill slots and WBB, chooses a victim for it in T2, and in T3 either finishes the op, with commands to those units and the banks, or sends it back to its request table entry to wait. T3 is the only stage that changes anything, and it never stalls.

The pipeline is built from these modules.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Work
   * - ``crl_tag_pipe``
     - T0 to T2 stage registers, forwarding, predictor lookup, the other modules
   * - ``crl_tag_decision``
     - T3 registers, the checks of the op ahead, command merge, T4 write register, feedback event register
   * - ``crl_tag_array``
     - tag and state RAMs, init walk
   * - ``crl_tag_match``
     - MSHR compares in T1, fill slot and WBB compares in T2, allocation order of the WBB entries
   * - ``crl_tag_choice``
     - T2 candidate mask, join rules, victim, aged state word, insertion RRPV
   * - ``crl_tag_ways``
     - T2 way compare and the fields of the hit and victim ways
   * - ``crl_victim_select``
     - SRRIP victim and ageing
   * - ``crl_tag_outcome``
     - the T3 decision, commands, predictor training and feedback event
   * - ``crl_tag_maint``
     - the T2 plan and the T3 decision of a maintenance op
   * - ``crl_tag_occupancy``
     - occupancy counts, partition limit flags, register-write detection, statistics events

Arrays
~~~~~~

Each way has its own one-port tag RAM, SETS words deep. The word holds the fields below, low bits first, so it is 55 bits wide at 2,048 sets with the predictor and 41 bits without it.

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
     - partition that owns the line (the stash or join partition where they allocated it)
   * - core
     - 4
     - core of the allocating request
   * - prefetched
     - 1
     - set when a prefetch allocated the line
   * - signature
     - 14
     - PC signature of the allocating request, only when PREDICTOR_EN is set

The state RAM is a 1R1W RAM with one 64-bit word per set, holding the RRPV, dirty and reuse bits of every way. After reset we walk the sets one per cycle, writing invalid tag words and zero state words, and raise ``o_init_done`` from a register after the last set. The walk takes SETS cycles, and no op enters T0 before it ends.

Stages
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T0
     - Pick the op (internal invalidate first, then a maintenance op, then ingress) and drive the tag, state and predictor read addresses.
   * - T1
     - Register the RAM outputs. Compare the line and set against every MSHR and the set against every fill slot. Take the allocating partition, its way mask and the join ways from the settings, and from the tag words the owner of every line (one-hot) and the lines of the allocating and join partitions.
   * - T2
     - 16-way tag compare, fill slot line and WBB compares, candidate mask, SRRIP victim with its valid, dirty, reuse and owner bits, aged state word, join-way mask, insertion RRPV. Write ops drive the request table read port (``o_wdata_rd_en``), so the write data arrives in T3.
   * - T3
     - Check the T2 choice against the op ahead, outcome, resource checks and every command out: result to ingress, MSHR command, WBB command, bank request, prefetch acknowledge, tag and state writes, counters, predictor training, feedback event. These outputs are valid in that cycle only.
   * - T4
     - Tag and state RAM writes from the register loaded by T3. Its set, mask and words are loaded in every cycle, and only the two write enables depend on the T3 decision.

T3 has room at 425 MHz for the outcome precedence, the resource checks and the command muxes only, so everything that can be worked out from the set's tag and state words is done in T2 and registered. T3 reads registered status of the other units and the registered T2 results.

Ingress issues in the cycle where ``o_grant`` is high, and the op is in T0 one cycle later. Grant is computed from registers only. It is low before init done, while an internal invalidate waits, and in the T3 cycle of an op that may write a tag, which is an internal op or a lookup that T2 found in no way, MSHR or fill slot. That op writes its tag from T4 in the next cycle, and the one-port tag RAMs cannot be read then, so the T0 slot of that cycle is left empty. An all-hit stream therefore keeps every slot, and an unloaded read hit takes 9 cycles from AR to RVALID.

An internal invalidate takes any T0 slot that ingress left empty and no tag write holds. ``o_inval_ready`` is asserted in the cycle it enters T0 and ``o_inval_done_valid`` in the cycle it leaves T3. A maintenance op takes such a slot when no internal op waits, with ``o_maint_grant`` in its T0 cycle. Each of them drops the grant for one cycle when it has waited a cycle, so it gets the slot after next, and a maintenance op and ingress take turns while both wait.

The T0 line drives the address of every tag and state macro, so it is chosen from the offers alone. The ingress op comes first, then a waiting internal invalidate, unless a maintenance op that goes round alone holds T0 (see Maintenance ops), and then the maintenance op. The init-done flag and the tag write check, which decide whether an op enters at all, stay off this select.

Forwarding
~~~~~~~~~~

Every op carries the state word of its set down the pipe. The ops in T0, T1 and T2 whose set matches the set of the T4 register take the T4 state word, and a T4 tag write of their set marks them stale. For T0 the word is held and replaces the RAM output in T1, because a state RAM read in the cycle of a write to the same word returns unknown data. The flag and the word are loaded in every cycle rather than with the T0 op, and T1 reads them only under its valid bit. For T2 the set compare is made in T1 against the op then in T3, so T2 only needs a 2-to-1 mux in front of the victim choice. The word that T2 works from therefore holds the changes of every op two or more ahead.

For example, a write hit to way 7 of set S in T3 in cycle 10 writes its state word in cycle 11. A miss to S that was in T0 in cycle 10, with two ops of other sets between them, is in T1 in cycle 11 and takes the word, so its victim choice in cycle 12 sees way 7 dirty.

The op directly ahead is in T3 while the younger op is in T2, so its changes are checked in T3 instead, from flags registered in T2.

T3 checks
~~~~~~~~~

Each check sends the op round again with wait kind NONE, and each such replay raises ``o_replay_event`` for the PIPE_REPLAYS counter. Replays that wait for a busy resource are not counted. These replays only happen for back-to-back ops of one set, a partition at a limit or a register write, so the all-hit rate is unaffected and, under serialized traffic, victims are exactly those of plain SRRIP.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Change since T2
     - Action in T3
   * - tag write of the op's set from T4
     - The op is stale and replays. An internal op ignores this, because it touches only its own way, which a fill slot holds and no other op can allocate.
   * - state write of the op's set from T4
     - The T4 word replaces the op's word, because it holds every change the op's word holds and the one change of the op ahead. An op that would allocate replays instead, because its victim and ageing were chosen from the older word.
   * - a partition moved onto its maximum or minimum by the op ahead
     - An allocation replays when the partition is its own (maximum) or owns a line that was a candidate in T2 (minimum). The occupancy unit reports the limit flags that tightened since the last cycle.
   * - a partition register write
     - An op that would allocate replays when the way masks, limits, stash partition or join setting differ from those of the cycle before or the one before that, so every allocation is decided under one configuration. This includes an op that found no allowed way, so that its no-allocate MSHR or WBB entry is charged under the new settings. We detect the write by comparing ``i_config`` with a registered copy.
   * - matched MSHR, fill slot or WBB entry freed
     - The op replays at once instead of waiting for the entry, because its wake has already been given.
   * - no victim, and a fill slot pending in T2 is free now
     - The op replays at once instead of waiting for any fill, for the same reason.
   * - a maintenance invalidate of several lines ahead
     - An allocation replays, because the limit flags could not follow the change (see Maintenance ops).

Victim choice
~~~~~~~~~~~~~

The candidate ways of an allocation are the ways its partition may allocate, less the pending-fill ways of the set (ways of valid MSHRs and fill slots that are not no-allocate), both from the T1 compares. A fill slot that takes a way over between T1 and T2 comes from an MSHR that was pending in T1, so the way stays pending, and one that frees in between leaves its way pending for one more op, which is the safe side. A way is allowed if it is in the partition's way mask, does not hold a line of another partition that is at or below its minimum, and, when the partition is at its maximum, holds a line of its own. The allocating partition is the join partition for a join build, the stash partition for a stash write, and the requester's partition otherwise.

The allocating partition (as a number and one-hot), its way mask with the join ways taken out and the join partition are worked out in T1 and registered, so the fan-out of the settings into the candidate mask stays out of T2. T1 also finds which lines belong to the allocating partition and to the join partition, and registers the owner of every valid line as a one-hot mask, so T2 looks up the protected flag of an owner with an AND-OR rather than a 16:1 mux. An assertion checks these flags against the T2 tag words. T2 therefore sees the settings of the cycle before, which is also the cycle whose settings the limit flags were compared with. The register-write replay above covers exactly those cycles: the one before T2, T2's and T3's. For example, a write of MAX_LINES that lands at the end of cycle 10 makes the settings differ between cycles 10 and 11. An op in T1 in cycle 10 and in T3 in cycle 12 was chosen from the old settings and replays in cycle 12, and so does the op in T3 in cycle 11. The op in T1 in cycle 11 is chosen from the new settings only.

The limits are checked in T2 against flags that hold every older allocation except the one in T3, which T3 checks. The counters take a T3 change one cycle later from a register, so the flags are compared one cycle ahead for each change that the register can hold (one more line, none, one fewer) and the flag of the change actually made is picked.

The lowest invalid candidate wins. Otherwise every candidate ages by 3 minus the largest candidate RRPV, and the lowest candidate that then has RRPV 3 wins. Other ways keep their RRPV. For example, with candidate RRPVs 1, 2, 0 and 2 on ways 0 to 3 every candidate ages by 1, the word becomes 2, 3, 1, 3, and way 1 is the victim. The largest candidate RRPV is not searched way by way. Each of the four RRPV values has its own candidate mask, the largest value with a candidate picks its mask, and the lowest way of the chosen mask is found in parallel for all 16 ways, so the candidate mask reaches the victim through a few gates rather than a compare chain.

The new line is inserted with its reuse bit clear, and it is dirty when a write allocated it. A demand read hit sets RRPV 0 and the reuse bit, a write hit also sets dirty, and a prefetch hit changes nothing. An internal invalidate clears the valid, dirty and reuse bits of its way and keeps its RRPV.

Join partition
~~~~~~~~~~~~~~

With JOIN_EN built and JOIN_CTRL.ENABLE set, the join ways are the WAY_MASK of the join partition. A join build allocates as a request of the join partition, so its mask is the join ways, and the line is owned by the join partition. Every other allocation has the join ways taken out of its mask. No allocation may take a valid line owned by the join partition, and an assertion checks that no such line is ever a victim.

Insertion predictor
~~~~~~~~~~~~~~~~~~~

With PREDICTOR_EN built, ``crl_predictor`` is looked up for every ingress op at T0 with the allocating partition and the op's signature, and the answer arrives in T1. T2 turns it into the insertion RRPV, 3 for a zero counter and 2 otherwise. T3 trains at most one counter per cycle. A demand hit on a line whose reuse bit is clear increments the counter of the line's owner and signature, and an allocation whose valid victim has a clear reuse bit decrements the victim's counter. Without the predictor every insertion is at RRPV 2 and the tag word has no signature field.

The predictor's init walk takes 2,048 cycles whatever SETS is, so at fewer sets ``o_init_done`` waits for it after the tag walk has ended.

Maintenance ops
~~~~~~~~~~~~~~~

The maintenance engine sends one op per visit of a set, with the kind, scope and the ways still to handle, and keeps one op in flight. T2 finds the ways of the op that hold a valid line in scope (any valid line for a line or slice command, a line owned by the named partition for a partition command) and leaves those with a pending fill, from the same pending mask that allocations use. At the first visit of a set ``crl_tag_maint`` keeps the tags of all 16 ways, and at later visits a way counts only while its tag still equals the kept one. It then plans the op on the rest, and T3 carries the plan out.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Work in one op
   * - clean
     - Write back the lowest dirty line and clear its dirty bit. The line stays valid.
   * - invalidate
     - Invalidate every line, dirty ones included, with no write-back.
   * - flush
     - Invalidate every clean line, and write back and invalidate the lowest dirty line.

A write-back allocates a WBB entry like a dirty victim, charged to the line's owner and counted in its WRITEBACKS, and sends a victim read to the bank. The invalidated ways are written with one tag write under a way mask, since every way is its own RAM, and their dirty and reuse bits are cleared while the RRPV stays. Each owner's occupancy falls by the number of its lines invalidated. The op leaves T3 with ``o_maint_done_valid`` and ``o_maint_remaining``, which holds the ways with a pending fill and the dirty lines not yet written back, and zero ends the visit. For example, a flush of a set with clean lines in ways 0 and 1 and dirty ones in ways 2 and 5 invalidates ways 0, 1 and 2, writes way 2 back and leaves way 5, and the next op writes way 5 back and leaves nothing.

A maintenance op replays as a whole, with every way of the op left, when it is stale, when the op directly ahead changed its set in any way, and when its write-back finds no room in the bank queue. Only the first two count as pipeline replays. After any of the three the op goes round again alone, once the pipeline is empty and its bank has room. A write-back finds its WBB entry in the entry held for the walk when the line belongs to the held entry's partition, and otherwise needs a free entry below the owner's cap and below the walk's limit of four entries. When it finds none, the op still reaches a decision but changes nothing, reports every way in scope as left and claims the next entry to free (``o_walk_claim``), as described in the maintenance engine's page. A decided op that does not use the held entry gives it back. Maintenance counts no hit, miss or eviction, trains no predictor counter and sends no feedback event.

Every T4 tag write is also offered to the maintenance engine on ``o_tag_write``, which takes the written ways out of the record of the set it walks.

An invalidate of several lines of one partition moves its count by more than one in a cycle, which the limit flags of the next cycle were not compared for. For that cycle the occupancy unit marks the partition protected and reports the flags as unsure, and an allocation in T2 or T3 then replays.

While a clean or flush runs, ``i_maint_keep_wbb`` is high, and a full-line write that would allocate over an unsent WBB entry holding data replays with WBB_IDX instead of cancelling it. It allocates once that entry has been sent, so memory receives the old line first and the new one when it is written back.

A line can still have several WBB entries. For example, a line that a clean has written back stays valid, and when it is written again and evicted before that write-back was sent, it has two unsent entries. ``crl_tag_match`` keeps the allocation order of the WBB entries, taken from the entries that leave the free state, and a lookup uses the newest entry of its line, which holds its latest data. The order registers take a new entry one cycle after it leaves the free state, so in that cycle the compare adds the entry itself as the newest. A read two ops behind the miss that evicts its line compares in that cycle. The WBB already sends the entries of one line in allocation order, each after the B of the one before.

Prefetch feedback
~~~~~~~~~~~~~~~~~

Every op that finishes in T3 produces one ``feedback_event_t``, registered and sent to ``crl_feedback`` in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Set when
   * - prefetch_alloc
     - a prefetch allocates (with ``core``, the prefetch's core)
   * - victim_valid, victim_line
     - that allocation evicts a valid line
   * - demand_miss
     - a demand op allocates a new MSHR, no-allocate ones included
   * - used, used_core
     - a demand hit on a line whose prefetched bit is set and reuse bit clear, credited to the core stored with the line
   * - late, late_core
     - a demand op merges into an MSHR allocated by a prefetch, credited to that MSHR's core

Outcomes
~~~~~~~~

T3 checks the cases in this order: a write with no strobe set, stale, fill slot match, MSHR match, tag hit, WBB match, miss.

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

The modules check that ingress issues only after a grant, that no lookup reads the tag RAMs in a tag-write cycle, that way hits and MSHR, fill slot and WBB matches are one-hot, that T3 never allocates a pending or non-candidate way, a join line or a join way for an ordinary request, that it never allocates after a state change, limit move or register write that it should have replayed for, and never allocates an MSHR or WBB entry when none is free. The occupancy unit checks that counts never underflow, that an allocation adding a line was decided below its partition's maximum and that a line taken from another partition left that partition above its minimum. Grant must return within 16 cycles of going low. The deferred checks of T2 and T3 (``crl_tag_choice`` and ``crl_tag_outcome``) start at the first reset, because every input may be unknown before it.
