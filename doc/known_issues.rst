Known issues
============

Every missed target, failing test, missing feature and known weakness of this release stands here
with its reason. Figures name the make target that measured them. The top-level tests that fail for
a reason below are listed in ``dv/tests/known_failures.txt``, each with the failure message it
gives. They run in every ``make test`` and are reported as known failures, apart from the closing
count. A listed test that fails with another message fails the run.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - item
     - figure
     - reason
   * - Streaming misses with a 102-cycle memory (``test_perf.test_streaming_misses``, default and
       lean builds)
     - 0.4528 lines per cycle against 0.4706 (12.8 GB/s at 425 MHz), over whole MSHR lives once
       every MSHR is in use. An ARID, and so its MSHR, is used again after 105 cycles three times in
       four and after 109 cycles once, 106 on average, of which 102 pass between AR and fill beat.
       ``make test``
     - 0.4706 lines per cycle from 48 MSHRs needs each MSHR back in use 102 cycles after its
       allocation, which is the memory latency alone, and 48/102 gives 0.47059, just under the
       0.4706 that the test asks for. An MSHR is held at least three cycles beyond the latency.
       Its beat waits one cycle in the R input register, the MSHR shows free only in the cycle
       after its take, and its next read leaves from the AR register one cycle after the
       allocation. In the test three of four freed MSHRs are allocated again in the cycle after
       their release and the fourth five cycles after it, because the waiting reads reach T3 in
       groups of four between the tag writes of their allocations. Showing the MSHR free in the
       cycle of its take removes that cycle and the groups, but the versions tried added failing
       paths through T3 in synthesis, so the RTL does not do it. Even then 48/104 is the most
       that a registered R input and AR output allow.
   * - Setup timing at 425 MHz, slow corner
     - Current RTL: worst slack -72 ps at full size (total -911 ps over 48 endpoints, layout
       estimate +38 ps), ``make synth``, and -57 ps at the layout size (total -270 ps over 11
       endpoints, layout estimate +3 ps), ``make synth-small``.
     - Five rounds of restructuring took the full-size worst slack from -423 ps to -120 ps at
       release 1.0. The fifth removed the two families that then led: a new read's head bit in
       the read tracker is decided from registers and corrected a cycle later, and the ingress
       takes its partition requests from a registered copy of each entry's eligible bit, with no
       cycle added (hit latency 9 cycles, 1.0 requests per cycle, ``make test``). The WBB
       prepares its next free entry a cycle ahead, but the path from the MSHR file's T3 command
       register (at full size) or allocation flag (at the layout size) into that preparation,
       ``u_wbb.u_entries.free_index_r``, still misses, by 72 ps over 12 endpoints and by 57 ps
       over 9. At full size three more families miss: the T4 state write enable into the
       maintenance op's partition counts (``u_maint.counts_r``) by 37 ps over 32 endpoints, the
       T3 command register into the MSHR file's AR queue count by 42 ps at one endpoint, and the
       APB address into the register read data (``u_regs.prdata_r``) by 20 ps over 3 endpoints.
       At the layout size the read tracker's bypass head into the buffer read stage of the
       responses (``u_responses.inflight_r``) misses by 12 ps at 2 endpoints. Every other unit
       meets timing at both sizes. The slack of the timing report moves by up to 200 ps between
       builds of nearly identical RTL, because the tool trades spare time for area against its
       own estimate of the layout. On an earlier RTL a build at higher effort with buffer trees
       from eight loads gave -183 ps and -118 ps, so the slice keeps the default. The Synthesis
       document has the figures per unit.

   * - CI run time, both blocks (``.ci/run``)
     - 49 minutes 30 seconds (2,970 s) on 8 cores with nothing else running, against about half an
       hour. ``.ci/run``
     - The steps take 22,131 s of CPU time together (mutants 9,833 s, coverage 5,878 s, tests
       4,752 s, proofs 1,635 s), which is 46 minutes on 8 cores even if perfectly packed. Every
       top-level test runs on the simulator in ``make test`` and again under Verilator in
       ``make coverage``, because the simulator counts no coverage, and the CI mutants build a
       Verilator model of a unit testbench for each unit row. Nothing was taken out to meet the
       aim, because each step is a check that the requirements ask for. The run has not been timed
       on 2 cores.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - feature
     - state
   * - Layout (``make pnr``)
     - Only the layout size (256 sets, 16 MSHRs) goes through place and route. On the current
       RTL it closes with no router DRC violation, no unrouted net, setup +416 ps at WC and hold
       +25 ps at WC and +17 ps at BC (``make pnr``, 29 minutes on four threads beside other
       runs), after hold is repaired to a margin of 20 ps. At a margin of 0, a run on an earlier
       RTL ended at -3 ps of hold at WC. Its
       routed netlist is proved equal to the RTL (``make equivalence``) and passes both
       gate-level tests (``make gate``). The full size, with 377 macros, has not been laid out.

Verification gaps
-----------------

- Mutants (``make mutants-ci``): 39 live rows of the slice, of which 37 are killed and m23 and m27
  are proved equivalent, with none waived, in ``.ci/run`` on the current RTL. Reset values can still be drawn,
  because the draw script leaves out only lines that name the reset input (m02 and m50 were such
  rows). The Verification document, under Mutants, has the results.
- The formal proofs (``make formal``) cover the MSHR file and the read tracker alone, at 4 MSHRs,
  4 ways and 4 tracker entries. The MSHR file proofs rest on invariants of the unit's own state,
  and the AR queue, the MSHR permits and the tag pipeline around the unit have none. The
  Verification document, under Formal, lists what is not proved.
- The top-level R-1 test (``test_r1_clean_victim_refill_behind_queued_hit``) checks data, but with
  a four-entry bank queue a design without the fill marker would probably still pass it. The bank
  testbench covers the case (``clean_victim_refill``), and it fails when its fill is driven before
  the marker, on its data check and on the bank assertion ``a_fill_after_older_access``.
- ``test_coverage_corners.test_wbb_unsent_entries`` no longer reaches the partial write into an
  unsent WBB entry that it was written for, since lines are inserted by the predictor. The case is
  still reached by ``test_review.test_dr4_victim_with_bank_contention`` and the random tests.
- The reference model's exact view covers serialized traffic, with ``hold_fill`` for a miss kept in
  flight. Under concurrent traffic only data, order and the invariants are checked.
- The TP-4 and TP-5 races are free at the ports. A request accepted around a setting write may see
  either setting, and an allocation that races an invalidate may be ordered before it, which leaves
  the same counts as the faulty order. The tests therefore check exact outcomes only for requests
  accepted after the write's access phase, or after a read has shown the partition on its minimum,
  and otherwise only that each outcome fits one of the two orders.
- The isolation target is measured on the 256-set build (``make isolation``), because four slice
  capacities at full size take over half an hour in the simulator. The victim's wait for an MSHR
  is not measured, since no port or register shows it. The test times instead each cold victim
  miss from its upstream AR handshake to its downstream AR, less the smallest such time without
  the aggressor. That time holds the MSHR wait and also any queueing in ingress, the tag pipeline
  and the downstream AR queue, so its 99th percentile bounds the specified wait from above, and a
  figure over 8 cycles does not show that the target is missed.
- The maintenance walk has no specified rate, so its tests only bound completion generously
  (16 cycles a set plus a margin).
- The walk tests (``test_walk``) hold MAINT_VISITS to its specified bound exactly, but their time
  budget allows 8 cycles for each op of that bound, and every walk ends well inside it (see the
  measurements of ``make test``), so the budget only catches a walk held far beyond its bound.
- At the ports a maintenance write-back looks like an eviction, so the four-entry limit of the walk
  is checked only on lines that no request evicts (WK-2 and MR-4). Against the walk without its
  WBB claim, MR-4 failed on that limit but its walk still finished within the budget, so no test
  shows requests taking every freed entry from the walk.
- The random soak (``test_soak``) cannot see when the maintenance walk visits a set, so its
  cover points for requests meeting the walk rest on an even spread of the run over the sets. It
  checks no partition counters, no minimum occupancy and no prefetch feedback. The
  specification gives no bound from a fill to its R beats, so the soak's bound of 256 cycles with
  RREADY high is its own. With mutant m31, which breaks the tag pipeline's path for maintenance
  ops, only RTL assertions fail the soak and its own checks pass.
- The protocol models leave out error fills, maintenance, partitions beyond a requester with no
  allocatable way, replacement, and more than one set or bank.

Design weaknesses
-----------------

- The maintenance walk's bound on visits holds whatever the traffic, but its time depends on the
  downstream and upstream channels. A recorded fill waits for memory and for the return of its read
  targets, and an op refused a bank queue slot waits until that queue has room, which a stalled R
  channel can delay for as long as it lasts. ``test_walk.test_partition_flush_with_r_stalled`` and
  ``test_walk.test_slice_clean_with_r_stalled`` (``make test``) hold RREADY low for 6,000 cycles
  with every read tracker in use. On this RTL the walk went on during the stall and ended inside
  it on the small build, so a stall of that kind did not hold it. Which stall could hold it is not
  known.
- A claim whose refused line leaves the record before the entry is held still takes the next
  entry to free, and the walk keeps that entry idle until its next decided op or the end of the
  command. Requests then have one entry fewer for that time. No test measures it.
- The starvation that the WBB claim removes, where a partition at its cap takes every entry it
  frees for its own misses while its flush waits, is aimed at by
  ``test_walk.test_wk1_partition_flush_beside_waiting_evictions`` (``make test``). The partition
  there holds 12 entries, has a miss waiting for every entry it frees, and keeps sending misses
  until DONE. The test passes on this RTL. On a copy of the RTL without the claim (the WBB never
  holds an entry and the engine retries at once) it failed on the small build, where the flush
  took 1,977 visits against its bound of 1,024, and passed on the default build, so at full size it
  does not show the starvation (seed 1, ``make test`` with that copy as ``RTL_DIR``).
  ``test_maint.test_flush_partition_at_its_wbb_cap`` completes on the RTL with and without the
  claim, because the walk's op often reaches T3 first.
- The bound on a whole-slice walk is 2 + 3R decided visits per set, not 1 + 2R, because a recorded
  line of another partition can turn dirty between a refused pass and the next one, and the held
  entry serves only its own partition. The figure comes from reasoning, and no test reaches it.
- On every write response the WBB unblocks every later entry of the response's line, not only the
  next one, so three entries of one line could put two writes of it in flight. By reasoning the
  rules that keep an entry while a clean or flush runs and that let a full-line write overtake only
  an unsent entry hold a line to two entries, so this cannot happen. The bound rests on those rules
  of the tag pipeline, not on the WBB itself. The WBB asserts it (``a_two_entries_per_line``), and
  asserts that no line has two writes sent and unanswered, both in its entry states
  (``a_one_sent_per_line``) and at its AW and B channels (``a_one_write_per_line``). No test
  drives three entries of one line at the slice's ports.
- The maintenance engine keeps one op in flight, so a walk takes at least five cycles a set, about
  10,000 cycles for the whole slice at full size.
- The layout times the ports from the earliest flop clock pin of the slice (361.6 ps after the clock
  root in the last ``make pnr``), not from the ideal clock. This is a budget for the tile: a neighbour that
  the tile's clock tree reaches earlier loses the difference in hold margin on the inputs and in
  setup margin on the outputs. Timed from the ideal clock, every input path missed hold by the
  tree latency, and the hold buffers put on them crowded the routing. The Synthesis document,
  under Layout, has the reasoning.
- At the 256-set size, Verilator ``-Wall`` warns of unused upper bits of the bank RAM address in
  ``crl_bank``. ``make lint`` covers the two shipped builds, which are clean.
