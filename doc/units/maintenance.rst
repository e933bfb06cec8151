Maintenance engine
------------------

The maintenance engine (``crl_maint``) runs the clean, invalidate and flush commands that software starts through MAINT_CMD. It does no cache work itself. It sends one op per set visit into the tag pipeline, which handles the lines and tells the engine which ways are left, and it decides when a command may start and when it is complete. Traffic goes on while a command runs, and the engine's ops take turns with ingress at T0. The walk finishes in bounded time whatever the traffic, and the bound is given under Maintenance operations in the interface specification.

Start
~~~~~

The register file decides a start in the access phase of the MAINT_CMD write, from the address, data and strobes it registered in the setup phase. It refuses the start while the init walk runs, while the engine is busy and for SCOPE 3, and otherwise passes the command and MAINT_TARGET to the engine with a one-cycle ``i_start``. BUSY is set from the next cycle.

A command must not overtake a write that was accepted before it. In the start cycle the engine therefore copies ``i_write_entries``, the request table entries that hold a write without a final outcome, and clears a bit whenever T3 reports a final result (``done`` set) for that entry. The walk begins once the copy is empty. The table frees an entry two cycles after T3 reported its result, and it drops the entry from ``o_write_entries`` already in the first of those cycles. A result reported in the start cycle itself is taken out of the copy as it is made. With both, every bit in the copy belongs to a write that has not been reported yet, so the next final result on that entry is always its own. A later write that reuses the entry is never in the copy and cannot hold the start.

A write can also be accepted and still wait in the AW skid register of the ingress, when its partition has used its table share. ``i_write_parked`` shows such a write in the start cycle, and the engine then also waits for the cycle in which the flag falls. The write has entered the table in that cycle, and the engine adds every write the table then holds to the copy. Writes accepted after the start may come along, which only delays the walk until their results. A write that parks after the start cycle is not waited for.

Walk
~~~~

The engine keeps exactly one op in flight. An op carries the kind, the scope, the set, the partition, a way mask and a first-visit flag. The first visit of a set has every way in the mask, or only the target way for a line command. The tag pipeline handles every clean line in scope and at most one dirty line in a pass, and reports on ``i_maint_done_valid`` the ways it has not finished in ``i_maint_remaining``, with ``i_maint_report`` telling whether the op reached a decision, which of those ways wait for a fill and whether the write-back was refused a WBB entry. A second dirty line and a line whose fill is still pending stay in the mask. A pass whose write-back is refused changes nothing and keeps every way in scope.

A partition or whole-slice command walks the sets from 0 to SETS - 1, and a line command visits only its target set, of which the bits above the build's set index are dropped.

Record
^^^^^^

The first visit that reaches a decision sets the record of the set. The engine keeps the ways it left as the mask for later visits, and ``crl_tag_maint`` keeps the tags that the visit read for all 16 ways. A later visit takes a way only while it is valid and its tag still equals the recorded one, so a way holding another line drops out of the record at that visit. The engine also watches the tag writes from T4 (``i_tag_write``) and clears a recorded way as soon as a tag write of its set names it, whether from an allocation, the invalidation after a fill error or the walk's own invalidation. We clear on the write rather than wait for the compare, because a line can come back into the same way with the same tag (after an error fill, for example), and that line arrived after the visit.

Replays do not count as visits here. A first visit that is replayed is sent again as a first visit and records the tags again, so the record always belongs to the visit that decided. A later visit that is replayed is sent again with the record as it stands. The report of a visit comes late in the cycle from T3, but it only changes the fields of a visit: the state, the set, the record, the first-visit flag, the fill and WBB waits and the settle count. The engine works out its whole next state once without the report, and the visit fields again for a replayed and for a decided op, so the report only selects among the results in the last gates.

Waits
^^^^^

After a decided visit that leaves ways, the engine waits before it sends the set again. Ways reported as waiting for a fill are held until no MSHR and no fill slot of the walked set names them any more. The engine compares every MSHR and fill slot against its set each cycle for this, one cycle late. A fill slot that frees for any reason ends the wait, an error fill included, and a new allocation into the way clears it from the record anyway. After a refused write-back the engine also waits until the WBB holds an entry for the walk (``i_walk_held``). When the record runs empty during a wait, for example because traffic reallocated every recorded way, the engine goes straight to the next set.

For example, a flush of a partition that owns 16 dirty lines of set 9 visits set 9 at least 16 times, one write-back per pass. If the same partition, limited to one way by its WAY_MASK, streams misses into set 9 meanwhile, the first visit records that way with its pending fill, and the first allocation after the fill frees takes the way out of the record, so the stream cannot hold the walk.

WBB entries of the walk
^^^^^^^^^^^^^^^^^^^^^^^

The WBB marks the entries allocated by maintenance write-backs and lets the walk hold at most four (``WBB_WALK_MAX``), counting the entry held for it. A maintenance write-back also counts against its line's partition limit of 12 entries like any victim. When a pass is refused an entry, the op claims the next entry to free, and the WBB holds the first entry freed by a write response that keeps both limits: any entry while the line's partition holds fewer than 12 and the walk fewer than four, otherwise one freed by that partition or by the walk. Apart from write responses, only cancels free entries, and no cancel happens while a clean or flush runs, the only commands that claim. The held entry is counted for the claiming partition from that cycle, so that partition's own misses cannot fill its share again. An entry of the same partition simply keeps its count. An entry of another partition adds one, so the WBB skips it in a cycle where a request allocates for the claiming partition, because a partition count takes one increment per cycle. Requests and write-throughs never see the held entry as free, and write-throughs of error fills wait below their partition's cap like every other allocation.

For example, while partition 3 keeps 12 entries busy with its own evictions and software flushes it, the walk's first dirty line of partition 3 is refused by the cap and claims. The next B response of a partition 3 entry frees it into the hold, partition 3 still counts 12, and its waiting misses stay capped while the walk's next pass takes the entry.

The next write-back of the walk whose line belongs to the held entry's partition takes it without counting again. A decided op that does not use it gives it back, and so does the end of the command. While a clean or flush is busy the engine raises ``o_maint_keep_wbb``, and no full-line write may then cancel a write-back waiting in the WBB.

An op whose write-back finds its bank queue full does not reach a decision and goes round alone, like an op replayed by a change ahead of it. The tag pipeline sends it once the pipeline is empty and its bank has room, so it reaches a decision.

Completion
~~~~~~~~~~

When the last set comes back empty, the engine waits two cycles and then copies the WBB entries that are not free. The wait is there because the write-back chosen by the last pass appears in ``i_wbb_status`` one cycle after the op left T3, or two cycles if the command to the WBB is registered once more on its way. A bit of the copy clears when its entry is seen free. An entry is freed by its write response, or during an invalidate also by a full-line write that cancels it. Once the copy is empty the engine raises ``o_complete`` for one cycle and goes idle, and the register file clears BUSY and sets DONE in the next cycle.

A reset ends a command at any point. The engine returns to idle, and BUSY and DONE read zero. The WBB drops the claim and gives back the held entry as soon as the engine is idle.

The register file counts every op that enters T0 (``o_maint_grant``) in MAINT_VISITS, one cycle late, and clears the count when it accepts a start.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``i_start``
     - in
     - Accepted start, one cycle, never while busy
   * - ``i_kind``, ``i_scope``
     - in
     - OP and SCOPE of the command, valid with ``i_start``
   * - ``i_set``, ``i_way``, ``i_part``
     - in
     - MAINT_TARGET fields, taken with ``i_start``
   * - ``o_busy``
     - out
     - A command runs (MAINT_STATUS.BUSY)
   * - ``o_complete``
     - out
     - The command completes in this cycle
   * - ``i_write_entries``
     - in
     - Request table entries that hold a write without a final outcome
   * - ``i_write_parked``
     - in
     - An accepted write waits in the AW skid register
   * - ``i_result_valid``, ``i_result``
     - in
     - T3 results, used for their entry and ``done`` flag
   * - ``o_maint_valid``, ``o_maint_op``
     - out
     - Op waiting for T0, held until granted
   * - ``i_maint_grant``
     - in
     - The op enters T0 in this cycle
   * - ``i_maint_done_valid``, ``i_maint_remaining``
     - in
     - The op left T3, with the ways of its set still to handle
   * - ``i_maint_report``
     - in
     - With the done: the op reached a decision, its ways waiting for a fill, and a refused write-back
   * - ``i_tag_write``
     - in
     - Tag write from T4 (set and ways), which clears recorded ways of the walked set
   * - ``i_mshr_status``, ``i_fill_status``
     - in
     - MSHRs and fill slots, used for the pending fills of the walked set
   * - ``i_walk_held``
     - in
     - The WBB holds an entry for the walk
   * - ``o_maint_keep_wbb``
     - out
     - A clean or flush is busy, so no overtake may cancel a WBB entry
   * - ``i_wbb_status``
     - in
     - WBB entry states, used to tell free entries

Assertions
~~~~~~~~~~

The engine checks that a start comes only while it is idle and names a kind and a legal scope, that an op is offered only while busy, after the start gate has emptied and with no fill wait left, that an op is held until granted (its ways may only shrink meanwhile), that a grant only meets an offered op and a done only an op in flight, that the record only shrinks between the visits of a set and holds every way waited for, and that sets are visited in ascending order with every way at a first visit, a first visit at every new set and at most one way for a line command. It also checks that the keep flag is up for a busy clean or flush and that completion is reported once. The tag pipeline checks that the remaining mask lies within the ways sent, that a write-back takes the held entry or a free entry within both limits, and that a refused op sends no command. The WBB checks that only a walk write-back takes the held entry, that no other allocation takes it, that the walk never holds more than four entries and that no partition holds more than 12. It also checks that no line has more than two live entries or two writes in flight, the bound that the keep flag and the overtake rule give. The register file checks that a start is passed on only while the engine is idle and the init walk is done.

Unit test
~~~~~~~~~

The testbench in ``dv/unit/maint`` runs the register file and the engine together on the simulator, with 32 sets and with 256 sets. A stand-in tag pipeline grants at random, replays ops at random and computes the remaining ways from its own model of the set contents, with pending fills shown in the MSHR status, random traffic that announces its tag writes, and a stand-in WBB whose entries drain after a random time. The stand-in WBB keeps the walk to four entries and serves a claim with the next entry to free. A stand-in request table opens writes and reports results and replays at random. The testbench drives the registers over APB. Run ``make test`` there. It prints one line per test and ends with the pass and fail counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it shows
   * - ``registers``
     - VERSION, MAINT_VISITS out of reset and PSLVERR on its write, PSLVERR on unmapped offsets, refusal during the init walk and for SCOPE 3, writes that ask for nothing, MAINT_TARGET under strobes, REFUSED clear rules, PIPE_REPLAYS and its clear, the IRQ_ENABLE bits
   * - ``line_commands``
     - Clean, flush and invalidate of one line touch only that line, a pending fill holds the line, high SET bits are dropped, and the write-back of the last pass delays completion when it shows two cycles late
   * - ``dirty_set``
     - A set with 16 dirty lines of one partition and one with 13, with only three WBB entries free, take one write-back per pass and are fully handled
   * - ``write_gate``
     - The walk starts no earlier than the last result of the writes open in the start cycle and at most two cycles after it, also when a result comes in the start cycle itself and its entry is reused. With a write parked in the start cycle it also waits for that write, which enters the table later and has its result held back for 2,000 cycles
   * - ``completion``
     - Completion waits for a held write-back, a DONE clear in the cycle DONE is set leaves it set, and DONE drives the interrupt
   * - ``random_walks``
     - Partition and whole-slice commands of every kind under traffic, fills, replays, write gating and WBB traffic visit every set in order with the expected record, never send a set again before its recorded fills have freed or its claim is held, stay within 1 + 2R decided visits per set (the stand-in WBB serves a claim for any partition), and handle every line noted at a first visit that traffic did not replace. MAINT_VISITS equals the grants counted by the testbench after every command.
   * - ``busy_and_reset``
     - A start while busy is refused and changes nothing, a reset in the middle of a walk leaves the engine idle with BUSY and DONE clear, and the next command runs normally
