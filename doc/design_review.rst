Design review
=============

Before the RTL was written, the plan was given to reviewers who had no part in it, with only the
requirements and the plan. They worked concrete cases through it and reported the faults they could
show. A second reading of the plan added cases R-1 to R-4, the move of the victim choice to T2
added TP-1 to TP-5, and the review of the maintenance walk through the tag pipeline added MR-1 to
MR-5. The bounded maintenance walk and the registered upstream readies were reviewed in the same
way, which added WK-1 to WK-4. Each row gives the failing case, its severity, the fix now in the
design (or the reason for none), and the test or run that covers it.
Test names are cocotb tests in ``dv/tests`` run by ``make test``, and model runs are ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A miss at T3 evicts dirty line B into a new WBB entry while a read of B is at T2. Its WBB
       compare ran before the entry existed, so it reads stale B from memory. A second miss to the
       set at T2 picks the same way.
     - critical
     - Every T3 change reaches younger ops. Tag writes mark younger ops of the set stale, and they
       replay. The state word is forwarded.
     - ``test_dr1_evicted_line_read``, pipeline model
   * - DR-2
     - A write hit sets a way dirty at T3 while a miss to the set reads the old state word, evicts
       the way clean and loses the write.
     - critical
     - State words are forwarded from the write register to every younger op of the set, and no
       state RAM read in the cycle of its write is used.
     - ``test_dr2_write_hit_then_miss``, pipeline model
   * - DR-3
     - A write merges into an MSHR after its merged line was read out, or a read merges and never
       gets data.
     - critical
     - An MSHR refuses merges from the cycle its fill beat is taken. A fill beat is not taken in a
       cycle where T3 merges into that MSHR or the cycle after. Lookups that find the line in a fill
       slot replay.
     - ``test_dr3_requests_around_fill_beat``, MSHR unit testbench, ``make formal``, message model
   * - DR-4
     - A partial write merges into a reserved WBB entry and is overwritten by the victim data, or a
       full write cancels an entry whose victim data then lands in another line's entry.
     - critical
     - Read hits, merges and overtakes act only on entries holding data. A lookup on a reserved
       entry waits for its data. Only an unsent entry holding data is cancelled.
     - ``test_dr4_victim_with_bank_contention``, message model
   * - DR-5
     - A maintenance pass over a set with 13 or more dirty lines needs more WBB entries than the cap
       and never completes.
     - critical
     - One pass handles every clean line in scope and at most one dirty line, then repeats the set.
     - ``test_dr5_slice_flush_full_set``, ``test_dr5_join_release_full_set``
   * - DR-6
     - Two allocations by one partition in back-to-back cycles both pass the maximum-occupancy check
       against the old count.
     - major
     - Occupancy is checked at T3 against counts that include every older allocation.
     - ``test_dr6_back_to_back_at_limits``, ``test_random_partition_invariants``
   * - DR-7
     - A shared replay queue fills with one partition's misses and shuts ingress for all, and waking
       every waiter steals the issue slots.
     - critical
     - No replay queue. Each op keeps its request table entry until a final outcome, and a freed
       capacity resource wakes one allowed waiter.
     - ``test_dr7_reserved_mshrs``, ``test_isolation`` (``make isolation``)
   * - DR-8
     - A read tracker without a per-partition bound fills with one partition's reads.
     - major
     - 128 tracker entries shared by the MSHR rule with four guaranteed per partition.
     - ``test_dr8_tracker_share``, read tracker unit test (``dv/unit/responses``)
   * - DR-9
     - Hit data written to the response buffer and read back takes 11 to 12 cycles.
     - major
     - Data for a chain head goes straight to the R register when R is idle.
     - ``test_hit_latency``
   * - DR-10
     - An MSHR held through the whole fill gives 0.45 lines per cycle, short of 0.47.
     - major
     - The MSHR frees two cycles after its fill beat, and a fill slot finishes the work. With a
       102-cycle memory 0.4528 lines per cycle remain (``make test``), which is stated in the
       known issues.
     - ``test_streaming_misses``
   * - DR-11
     - A flush reports done while a victim waits in the WBB, or before a held write reached T3.
     - major
     - A command starts after every earlier write left T3 and completes after the WBB entries
       present at the end of the walk drain.
     - ``test_dr11_flush_with_victim_in_wbb``, ``test_dr11_flush_after_held_write``
   * - DR-12
     - After an error fill the MSHR frees before the way is invalidated, so a read hits old bytes or a
       full write is discarded.
     - critical
     - The fill slot stays valid until the internal invalidate has left T3, and the invalidate checks
       that the way still holds the line.
     - ``test_dr12_error_fill_then_access``
   * - DR-13
     - A maintenance command starts during the init walk.
     - minor
     - A start is refused while the init walk runs.
     - ``test_dr13_start_during_init_walk``
   * - DR-14
     - Clearing 16K predictor counters takes 16,384 cycles.
     - minor
     - Eight counters per RAM word, cleared in 2,048 cycles.
     - predictor unit testbench (``dv/unit/predictor``, init walk test), ``test_predictor``
   * - R-1
     - A fill overwrites a clean victim's way before an older queued read hit of that way has read
       it, because only dirty victims were waited for.
     - critical
     - Every allocation queues a marker to its bank, and the fill is written only after the marker
       completed.
     - ``test_r1_clean_victim_refill_behind_queued_hit``
   * - R-2
     - During a flush, an overtaking full-line write cancels a flushed entry, so memory stays stale
       after completion.
     - major
     - While a clean or flush runs, an overtake does not cancel any WBB entry.
     - ``test_r2_overtake_during_clean``, ``test_r2_overtake_during_flush``
   * - R-3
     - All MSHRs busy. A write waits for MSHR 5 to finish, but the one wake of its release goes to a
       read waiting for any MSHR, and the write sleeps forever.
     - critical
     - Waits on one particular MSHR, WBB entry or fill slot are woken together. The one-wake rule
       applies only to waits for free capacity.
     - ``test_r3_same_line_waiter_with_all_mshrs_busy``
   * - R-4
     - A flush stays on one set forever while a core keeps missing into it or keeps dirtying lines.
     - major
     - At the first visit the in-scope ways of the set are recorded, and the engine moves on once
       each was handled or reallocated.
     - ``test_r4_busy_set_does_not_hold_walk``
   * - M-1
     - (message model) A full-line write overtakes a sent WBB entry and allocates the line. A later
       read finds the sent entry first and returns the old data.
     - critical
     - A tag hit takes precedence over a WBB match.
     - ``test_pm1_read_after_sent_overtake``, message model
   * - M-2
     - (message model) Two MSHRs take fill beats while one fill slot is free, and the second hand-over
       finds no slot with its merges already closed.
     - critical
     - A fill slot is reserved for an MSHR when its fill beat is taken.
     - ``test_pm2_beats_for_last_fill_slot``, message model
   * - PM-3
     - (pipeline model) The pending-fill mask is formed at T2. When the last pending fill of an op's
       candidate ways lands at the end of its T2 cycle, T3 makes it wait for any fill, but that wake
       was given a cycle earlier and no other follows. The request and every later one to its line
       hang.
     - critical
     - T3 checks the fill-slot mask again against the status of its own cycle.
     - ``test_pm3_replay_when_last_fill_frees``, pipeline model
   * - TP-1
     - A write hit to way 7 of set S is at T3 while a miss to S is at T0, with two ops of other
       sets between. If only T2 took the T4 write, the miss would see way 7 clean and drop it as a
       clean victim.
     - critical
     - T0, T1 and T2 all take the T4 tag and state write of their set.
     - ``test_tp1_write_hit_then_same_set_miss``
   * - TP-2
     - A partial write hit sets way 3 of S dirty at T3 while a maintenance clean, an error-fill
       invalidate or a hit of S is in T2. The younger op writes back its word with way 3 clean, and
       the write is later lost.
     - critical
     - The way changed by the op ahead is merged into the word of a younger op that only writes
       it. An op that would allocate, and a maintenance op, replays instead.
     - ``test_tp2_write_hit_ahead_of_hit_and_error_invalidate``,
       ``test_tp2_write_hit_ahead_of_maintenance_clean``
   * - TP-3
     - A read matches fill slot f in T2, f frees in that cycle and wakes its waiters before the read
       waits, so the read and every later request to its line hang.
     - critical
     - A matched MSHR, fill slot or WBB entry that has freed since T2 sends the op round at once.
     - ``test_tp3_requests_around_fill_slot_release``, ``test_pm3_replay_when_last_fill_frees``
   * - TP-4
     - An op in T2 picks an invalid way for partition p while an APB write lowers p's maximum to its
       occupancy, so p exceeds its new maximum. A mask write slips through the same way.
     - major
     - A change of the allocation settings replays an allocation decided from the old ones.
     - ``test_tp4_limit_and_mask_writes_around_allocation``, assertion
       ``a_allocation_below_maximum``
   * - TP-5
     - An invalidate of one line of q at T3 brings q to its minimum while an op of another set in T2
       picks a line of q, so q drops below its minimum.
     - major
     - Every occupancy change at T3 can tighten a limit flag, which replays the allocation behind it.
     - ``test_tp5_invalidate_ahead_of_allocation_at_minimum``, assertion
       ``a_eviction_above_minimum``
   * - MR-1
     - A clean writes dirty line L back into a WBB entry that stays unsent (downstream AW held) and
       leaves L valid and clean. A write hit makes L dirty again, and a miss of another partition
       that may only use L's way evicts it into a second unsent entry. The WBB compare then finds
       two entries of one line, and a read or merge picks the wrong one.
     - critical
     - The WBB keeps the allocation order of its entries, and the lookup takes the newest entry of
       the line. The older one drains first, and the newer waits for its B.
     - ``test_mr1_clean_then_eviction_of_one_way`` (line and partition commands),
       ``test_read_behind_eviction_of_cleaned_line``, assertions ``a_two_entries_per_line`` and
       ``a_one_write_per_line``
   * - MR-2
     - A steady stream of hits or misses to one set in scope puts a same-set op directly ahead of
       every visit, and the maintenance op, which replays on any change of its set ahead, never
       finishes the set.
     - major
     - A maintenance op stopped by the op ahead goes round again alone. The grant is held until
       nothing is left in T1 to T4, and ingress resumes once the op has entered T0.
     - ``test_mr2_slice_flush_beside_hits``, ``test_mr2_partition_clean_beside_hits``,
       ``test_mr2_partition_flush_beside_misses``, ``test_mr2_slice_clean_beside_misses``
   * - MR-3
     - A partition whose WAY_MASK has one way streams misses into one set, timed so that each new
       miss takes the way again just as the previous fill frees. The way is always pending, and a
       flush of the partition waits on it for as long as the stream lasts.
     - major
     - The first visit of a set records the ways that hold or await an in-scope line, with their
       tags, and later visits handle only those. A tag write to a recorded way takes it out of the
       record, because the new line is ordered after the command.
     - ``test_mr3_refilled_way_during_partition_flush``
   * - MR-4
     - Other partitions keep the WBB full with their own evictions, and each freed entry is taken by
       an ingress op before the maintenance op reaches T3, so a write-back by the walk keeps
       replaying. Needs B responses timed against the walk.
     - minor
     - A maintenance op refused a WBB entry claims the next entry to free, ahead of waiting
       requests.
     - ``test_mr4_partition_flush_with_contested_entries`` (visit bound and four-entry check),
       assertions ``a_held_only_for_walk`` and ``a_held_not_taken``
   * - MR-5
     - A flush or invalidate writes tags from T4 while an ingress op of another set reads the one-port
       tag RAMs in the same cycle.
     - critical
     - A maintenance op that may write tags keeps the T0 slot behind its T3 empty, like a miss.
     - ``test_mr5_partition_flush_beside_lookups``, ``test_mr5_partition_invalidate_beside_lookups``,
       assertion ``a_no_lookup_in_tag_write``
   * - WK-1
     - Partition p keeps 12 WBB entries busy with its own evictions while it is flushed. Entries are
       free, so the walk's op is refused by p's cap without claiming one, and each entry p frees is
       taken by p's own miss first. If the claim overrode the cap instead, two claims would take p
       to 14.
     - critical
     - Maintenance write-backs count against their line's partition cap. A refusal below the
       walk's limits claims the next entry to free, and while p is at 12 only an entry freed by p
       can serve the claim.
     - ``test_wk1_flush_of_partition_at_wbb_limit``, ``test_flush_partition_at_its_wbb_cap``,
       assertion ``a_part_cap``
   * - WK-2
     - A whole-slice flush of a mostly dirty slice under traffic issues a write-back about every
       five cycles while the WBB drains one line about every seven. With a claim on every freed
       entry the walk holds the whole WBB, other partitions' dirty misses fill their table shares
       and their next request blocks the AXI channel for everyone.
     - major
     - The walk holds at most four WBB entries at once, so twelve stay for requests.
     - ``test_wk2_slice_flush_beside_dirty_misses`` (the other partition's progress and the
       walk's write-backs in flight), assertion ``a_walk_limit``
   * - WK-3
     - The first visit records way 4 of set S, which awaits p's read miss. The fill errors and the
       way is invalidated, so the fill never lands and S never finishes. If a later write then
       allocates way 4, the revisit of an invalidate discards that acknowledged write.
     - major
     - The record keeps each way's tag. A tag write to a recorded way removes it, a visit drops a
       recorded way that is invalid or holds another line, and the wait for a pending fill ends when
       its fill slot frees for any reason.
     - ``test_wk3_partition_flush_with_error_fill``,
       ``test_wk3_partition_invalidate_with_error_fill``
   * - WK-4
     - Reset falls in a cycle where a registered ARREADY and ARVALID are both high, so the read is
       taken on the reset edge and dropped.
     - minor
     - Each ready register's output is gated by the reset input.
     - ``test_ready.test_requests_on_the_reset_edge``, assertion ``a_no_handshake_in_reset``

Bandwidth regulator
-------------------

The plan of the regulator was reviewed in the same way before its RTL was written, which gave
RG-1 to RG-5. RG-6 was found while the units were written, and RG-7 when the test of RG-2
failed. Tests named ``test_mbr_review`` are
cocotb tests in ``dv/mbr``, and the order model runs with ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RG-1
     - Partition A is hard-limited at MAX_RATE 0.01 and fills a request table of 64 entries shared
       by all partitions. Its next AR waits in the skid register and blocks the channel, so
       partition V (MIN_RATE 0.5) behind it gets about 0.01 beats per cycle. With MAX_RATE 0 every
       partition hangs.
     - critical
     - Each partition has its own read and write queue of four entries and its own credit pulses.
       A master that ignores credits is still served, and the blocking of the port while its
       request is parked is documented.
     - ``test_mbr_review.test_rg1_throttled_partition_with_credits`` (A at MAX_RATE 0 with a
       hard limit, V at MIN_RATE 0.5, master keeping to credits, V's rate),
       ``test_mbr_review.test_rg1_master_ignoring_credits`` (A's request parked at the port, V
       resumes once A's rate is raised)
   * - RG-2
     - V reads with MIN_RATE 0.5 while A writes at reset values. The AR arbiter never sees A and
       the AW arbiter never sees V, so class 0 never competes, and the controller's split between
       reads and writes gives V less than 0.5.
     - critical
     - A port bucket is refilled at PORT_RATE and charged by every issue on both channels.
       Classes 1 and 2 issue only while it is at or above zero. The guarantee holds while the sum
       of MIN_RATE is at most PORT_RATE.
     - ``test_mbr_review.test_rg2_reads_against_writes`` (controller sustaining 0.94
       beats per cycle mixed, A writing at full demand, V at least 0.5 within the stated
       tolerance)
   * - RG-3
     - The bucket loop (class decode, lowest class, 16-way round-robin, 24-bit add, cut and floor)
       takes about 3.9 ns against 2.35 ns. A 24-bit bucket also overflows at BURST above 2,047, so
       an idle hard-limited partition wraps negative.
     - major
     - Each bucket's next level for a charge of 0, 1 or 2 beats is computed, cut and floored from
       registered values, and the grants pick one. Buckets are 25 bits wide.
     - Synthesis of the regulator at 0 ps, ``test_mbr_review.test_rg3_long_burst_after_idle``
       (BURST 4,095 after a long idle time, the partition issues at once)
   * - RG-4
     - An ARLEN 15 read every 120 cycles is picked ahead of every class and charged nothing, and
       it stops the whole AR channel until every outstanding read has returned. Other partitions
       get about 3% of their guarantee.
     - major
     - Bursts go through their partition's class and are charged one beat. A one-entry error slot
       per channel waits only for outstanding requests of the burst's ID hash, and requests of
       that hash are held meanwhile.
     - ``test_mbr_review.test_rg4_error_bursts_beside_minimum`` (bursts from one partition every
       120 cycles beside a partition at MIN_RATE 0.5, whose rate holds),
       ``test_mbr_review.test_rg4_slverr_order`` (SLVERR against earlier and later reads of its
       ID), order model
   * - RG-5
     - A hard-limited partition with MIN_RATE 0.5 and MAX_RATE 0.25 is class 0 whenever its
       minimum bucket is non-negative, so it issues about 0.5 beats per cycle against a limit of
       0.25. The same happens for a while when software lowers MAX_RATE before MIN_RATE.
     - major
     - Class NONE (hard limit and maximum bucket below zero) is decided before class 0.
     - ``test_mbr_review.test_rg5_min_above_max_hard_limit`` (the limit bound holds over
       100,000 cycles), ``test_mbr_review.test_rg5_rate_writes_in_either_order``
   * - RG-6
     - The W beat is taken into an input register before the RAM, and an entry frees only after
       its beat was sent on W. One write entry is then busy for at least six cycles between
       issues under a two-cycle credit loop, so four entries give at most about 0.67 writes per
       cycle against the 0.95 required. With that fixed, WREADY still rose only after the AW was
       queued, so the beat came a cycle after its AW and the loop was five cycles (0.8 writes per
       cycle, measured).
     - major
     - The beat is written into the RAM at the end of the cycle in which both it and its entry
       exist, and read out into the W output queue in the AW issue cycle, so the entry frees at
       issue. WREADY is also high while no write waits, so a beat comes with its AW or one beat
       ahead of it in a one-beat early register, and the loop is four cycles.
     - ``test_mbr_review.test_rg6_one_partition_write_loop``,
       ``test_mbr_perf.test_issue_rate_one_partition``, queue unit testbench
   * - RG-7
     - The test of RG-2 failed: V reads at MIN_RATE 0.5, A writes at full demand, PORT_RATE 0.94 and
       the controller takes 0.94 beats per cycle, alternating between the reads and writes it
       holds. The port bucket held A to what V left, but every issue then filled the controller,
       so half of its slots went to A's writes and V got 0.47 beats per cycle.
     - critical
     - Classes 1 and 2 of one channel are held while the other channel's output queue holds a
       request granted in class 0, or a class 0 head of the other channel waited only for room in
       the cycle before. The controller then drains the first channel's requests and takes the
       class 0 request. A hold on the wait alone was tried first and left V at 0.47, because the
       alternating controller freed room in every other cycle.
     - ``test_mbr_review.test_rg2_reads_against_writes``,
       ``test_mbr_directed.test_cross_channel_hold``, budget unit testbench
