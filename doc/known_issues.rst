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
     - 0.439 lines per cycle against 0.47 (12.8 GB/s), with MSHRs held 105 cycles, ``make test``
     - An MSHR is held for the memory latency plus four cycles (AR output register, R input
       register and two cycles from fill beat to hand-over), so 48 MSHRs give 48 / 106 lines per
       cycle at best, and the reuse of a freed MSHR costs a little more. Even three cycles would
       leave 0.46, short of the requirement.
   * - Setup timing at 425 MHz, full size, slow corner
     - worst slack -423 ps, layout estimate -72 ps (best runs: -319 ps, and +70 ps), ``make synth``
     - Two rounds of RTL fixes took the worst slack from -5,534 ps to these figures. Nearly every
       remaining path starts in the T3 decision of the tag pipeline and ends in state that a T3
       command changes. Closing it needs the T3 decision itself split, which is not done.
       ``doc/synthesis.rst`` has the per-unit figures.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - feature
     - state
   * - Join partition
     - Not built. ``JOIN_EN`` has no effect and ``join_build`` is ignored, so the four
       ``test_join`` tests of the default build fail.
   * - Insertion predictor
     - ``crl_predictor`` is built and passes its own testbench (``dv/unit/predictor``), but the tag
       pipeline does not use it, so every build inserts at RRPV 2 and the four ``test_predictor``
       tests of the default build fail.
   * - Prefetch feedback
     - ``crl_feedback``, its registers and the throttle sideband are in the slice and the unit
       meets the two-interval target in its own testbench (``dv/unit/feedback``), but the tag
       pipeline sends it no events, so counts stay zero and the two ``test_feedback`` tests of the
       default build fail.
   * - Maintenance operations
     - Not built: clean, invalidate and flush, their registers, and the review cases that depend on
       them (DR-5, DR-11, DR-13, R-2, R-4).
   * - Layout (``make pnr``)
     - Not built, so there is no routed netlist, hold timing, equivalence check or gate-level run.

Verification gaps
-----------------

- Mutants: of the 30 drawn rows, 27 are killed and m23 and m27 are waived as equivalent, proved
  by eqy (``make mutants``). m02, the reset value of the ingress freed-MSHR register, survives.
  It cannot reach an output, because in the first cycle after reset no entry is valid and nobody
  waits, but eqy cannot prove an equivalence that holds only from reset, and with two rows waived
  it cannot be waived. ``make mutants`` and ``make ci`` therefore fail on m02.
- Coverage (``make coverage``) measures 98.9% of lines and 98.2% of branch arms, but fails on 26
  empty cover-point bins of the join partition, predictor and feedback, which are not connected
  yet, so it is not part of ``make ci``.
- The MSHR file proofs (``make formal``) are bounded, at depth 16 and 14 with 4 MSHRs and 4 ways,
  because PDR did not finish on them within 20 minutes. The read tracker proofs are unbounded.
- The top-level R-1 test (``test_r1_clean_victim_refill_behind_queued_hit``) checks data, but with
  a four-entry bank queue the new fill arrives at most three cycles before the old line's read
  data leaves, so a design without the fill marker would probably still pass it. The bank
  testbench covers the case (``clean_victim_refill``), and it fails when its fill is driven before
  the marker, on its data check and on the bank assertion ``a_fill_after_older_access``.
- The reference model's exact view covers serialized traffic, with ``hold_fill`` for a miss kept in
  flight. Under concurrent traffic only data and order are checked.
- The isolation target is measured on the 256-set build (``make isolation``), because four slice
  capacities at full size take over half an hour in the simulator. Its MSHR wait is taken from the
  upstream AR to the downstream AR, an upper bound on the specified wait.
- The protocol models leave out error fills, maintenance, partitions beyond a requester with no
  allocatable way, replacement, and more than one set or bank.

Design weaknesses
-----------------

- ARREADY and AWREADY depend combinationally on the partition field of the request on offer,
  because both channels share one acceptance slot and the table share rule depends on the
  partition.
- ``crl_tag_pipe.sv`` is past the 600 lines of logic at which a module should be split.
- At the 256-set size, Verilator ``-Wall`` warns of unused upper bits of the bank RAM address in
  ``crl_bank``. ``make lint`` covers the two shipped builds, which are clean.
- The synthesis lint warns of reads past the end of arrays whose size is not a power of two (48
  MSHRs, the three-entry bank result queue). The index never reaches those values, which the
  unit assertions check in simulation.
