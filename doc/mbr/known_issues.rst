Known issues
============

Every open point of the regulator's release stands here with its reason. Figures name the make
target that measured them. Every target of the regulator is met, and no regulator test is listed
in ``dv/mbr/tests/known_failures.txt``.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - item
     - state
   * - Same-ID order and single issue in ``make formal``
     - Both are bounded proofs at two partitions, two IDs and two-entry queues, to a depth of 13
       cycles. Full proofs by property-directed reachability did not finish in about ten minutes,
       and k-induction would need invariants that tie the queues, links and skid register to the
       watched request, which are not written. The bucket bounds and the rule that a class NONE
       partition never issues are proved in full. Every property also runs as concurrent SVA in
       the simulator.
   * - Order model (``make model``)
     - The model checks at most four reads or three writes, and it leaves the budgets out (any
       eligible head may be granted). It does not hold the beat RAM, so it cannot show that the
       beat of a write entering a full queue in its head's issue cycle has to be written a cycle
       late. The queue unit testbench checks that case.
   * - Cross-channel hold in the reference model
     - The testbench judges a stalled class 0 head from what it sees at the ports. Where it cannot
       be sure (the W output queue full while the AW queue has room, an error slot that may have
       just freed, a parked request entering its queue) it accepts both outcomes for that term.
       In the random seeds this left between 1 and 130 cycles per run open, against thousands of
       cycles per channel in which the hold was decided. The term for a class 0 request in the other
       output queue is checked exactly.
   * - Counters and limits
     - No test runs a 32-bit counter to its wrap. No test of the suite reaches the limit of 255
       outstanding requests of one ID hash, which holds that hash. A trial run outside the suite
       held 300 reads of one hash at the controller and saw exactly 255 reach it.
   * - Coverage
     - ``make coverage`` misses one branch arm of ``rtl/mbr``: the write of the W order list's
       tail while the list is full, which needs all 64 write entries waiting for their beats. The
       top-level tests never fill every write queue with beats outstanding. It is not excluded.
   * - RG-2 margin
     - ``test_mbr_review.test_rg2_reads_against_writes`` passes with 0.4999 beats per cycle
       against 0.495, a small margin, with a controller that alternates between the reads and
       writes it holds (``make test``). Other controller policies are not tested.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - item
     - state
   * - Port bandwidth under the cross-channel hold
     - While a request granted in class 0 waits in one output queue, classes 1 and 2 of the other
       channel stop, so controller slots can stay empty. In the minimum-rate test the controller
       took 0.75 beats per cycle of the 0.94 it offers, while the guaranteed partition got its
       0.5 (``test_mbr_perf.test_min_rate_under_load``, ``make test``).
   * - Master that ignores credits
     - A request whose queue is full waits in the skid register and blocks its channel for every
       partition until an entry of its queue frees. With a hard limit at MAX_RATE 0 that is never
       (``test_mbr_review.test_rg1_master_ignoring_credits``). This is the documented behaviour.
   * - Shared IDs across partitions
     - A request linked to a held request of the same ID in another partition waits for it, so a
       partition that shares IDs with a throttled partition is throttled with it. With the
       aggressors' IDs shared, the minimum-rate partition got about 0.35 beats per cycle in a
       trial run. Masters give each partition its own IDs.
   * - WLAST
     - The beat count of a write comes from AWLEN, and WLAST is not looked at. A master whose beat
       count disagrees with AWLEN shifts beats onto the following writes.
   * - Error record
     - A burst that enters its error slot in the cycle in which software clears ERR_STATUS.ERROR is
       counted in ERR_COUNT but not recorded, as the register page says.
   * - Synthesis margin
     - ``make synth-mbr`` meets 425 MHz with 59 ps to spare. The margin of the timing report moved
       by up to 200 ps between builds of nearly identical RTL at the default settings, so the
       regulator is synthesized at a higher effort with buffer trees on nets of eight loads or
       more. Even so, ANDing the credit outputs and the interrupt with the reset input moved the
       worst path to -36 ps in the APB read mux, which then had to be restructured. The layout has over 500 ps of setup margin (``make pnr-mbr``).
   * - Repeated queue logic
     - ``crl_mbr_read_queues`` and ``crl_mbr_write_queues`` repeat their skid register, same-ID
       links, heads, credits and the assertions on them. One address-queue module would serve
       both, with the W beat handling beside it in the write side.
