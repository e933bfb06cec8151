Known issues
============

Every missed target, failing test, missing feature and known weakness of this release stands here
with its reason. Figures name the make target that measured them. The top-level tests that fail for
a reason below are listed in ``dv/tests/known_failures.txt``. They run in every ``make test`` and
are reported as known failures, apart from the closing count.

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
     - 0.4553 lines per cycle against 0.4706 (12.8 GB/s at 425 MHz), default and lean builds. An ARID, and
       so its MSHR, is used again every 106 cycles on average, of which 102 pass between AR and
       fill beat.
     - An MSHR is held for the memory latency plus four cycles (AR output register, R input
       register and two cycles from fill beat to hand-over), so 48 MSHRs give 48 / 106 lines per
       cycle at best, and the reuse of a freed MSHR costs a little more. Even three cycles would
       leave 0.46, short of the requirement.
   * - Setup timing at 425 MHz, full size, slow corner
     - worst slack -282 ps, layout estimate +48 ps, ``make synth`` after the victim choice moved
       to T2
     - The tag pipeline now meets the clock (worst slack +35 ps, no failing endpoint). The worst
       paths are in the responses' read tracker (-282 ps), the WBB entry age (-80 ps), the
       registers (-65 ps) and the ingress (-19 ps). ``doc/synthesis.rst`` still has the per-unit
       figures of the run before the move.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - feature
     - state
   * - Layout (``make pnr``)
     - Not built, so there is no routed netlist, hold timing, equivalence check or gate-level run.

Verification gaps
-----------------

- Mutants: of the 30 drawn rows, 25 are killed, m02, m14, m23 and m27 survive and m28 is
  undecided (``make mutants``). The survivors need new tests or an equivalence proof, so mutants
  are not part of ``make ci`` yet.
- Coverage (``make coverage``, part of ``make ci``) measures 99.0% of lines and 97.5% of branch
  arms, with every cover-point bin hit or excluded. The maintenance walk is not reached, so
  ``crl_maint.sv`` stands at 68% of its lines, and the 12 bins that only a completed command fills
  are excluded while their tests are known failures. The bin of TP-1 at distance 1 is excluded
  without a proof that it cannot be reached.
- The proofs (``make formal``) are bounded, at 4 MSHRs and 4 tracker entries. Nothing is proved at
  4 ways, because the way count is a package constant.
- The R-1 test (``test_r1_clean_victim_refill_behind_queued_hit``) checks data, but with a
  four-entry bank queue the new fill arrives at most three cycles before the old line's read data
  leaves, so a design without the fill marker would probably still pass it.
- The reference model's exact view covers serialized traffic, with ``hold_fill`` for a miss kept in
  flight. Under concurrent traffic only data and order are checked.
- The isolation target is measured on the 256-set build (``make isolation``), because four slice
  capacities at full size take over half an hour in the simulator. Its MSHR wait is taken from the
  upstream AR to the downstream AR, an upper bound on the specified wait.
- Victims are exact only under serialized traffic, so the TP-1 test counts its case as reached
  when the written line left the cache and checks the data. On the landed RTL the miss one cycle
  behind the write hit takes another way, and the case is reached at distances 2 to 4.
- The TP-4 and TP-5 races are free at the ports. A request accepted around a setting write may see
  either setting, and an allocation that races an invalidate may be ordered before it, which leaves
  the same counts as the faulty order. The tests therefore check exact outcomes only for requests
  accepted after the write's access phase, or after a read has shown the partition on its minimum,
  and otherwise only that each outcome fits one of the two orders.
- The protocol models leave out error fills, maintenance, partitions beyond a requester with no
  allocatable way, replacement, and more than one set or bank.

Design weaknesses
-----------------

- ARREADY and AWREADY depend combinationally on the partition field of the request on offer,
  because both channels share one acceptance slot and the table share rule depends on the
  partition.
- At the 256-set size, Verilator ``-Wall`` warns of unused upper bits of the bank RAM address in
  ``crl_bank``. ``make lint`` covers the two shipped builds, which are clean.
- A line refilled into a way just as the way's previous fill frees is a new line of the set that the
  walk may have to handle too, so a partition with a one-way WAY_MASK that streams misses into one
  set can hold a flush of its partition for as long as the stream lasts.
  ``test_maint.test_mr3_refilled_way_during_partition_flush`` (every build) requires completion
  within the walk bound and is expected to fail until the walk stops following refilled ways.
- The synthesis lint warns of reads past the end of arrays whose size is not a power of two (48
  MSHRs, the three-entry bank result queue). The index never reaches those values, which the
  unit assertions check in simulation.
