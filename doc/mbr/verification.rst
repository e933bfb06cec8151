Verification
============

The regulator is verified at its top against one transaction-level reference model,
``dv/mbr/model/crl_mbr_model.py``, written from the Interface specification alone. The model
follows the buckets cycle by cycle from the grants it sees, works out every partition's class and
the hold of classes 1 and 2 by the other channel, and checks each grant: no grant to class NONE,
no lower class passed over while a higher one may issue on that channel, classes 1 and 2 held
while the port bucket is below zero or the other channel holds them, and round-robin order within
a class. It also holds the register map, the counters and the error record. The two grant vectors
and the two eligible vectors of the top are the only internal signals the testbench reads. The
testbench predicts eligibility itself and checks it both ways, so a head that must be eligible and
is not is an error too.

The environment, ``dv/mbr/tests/mbr_env.py``, drives the upstream AXI port with cocotbext-axi
drivers in a mode that keeps to the credits and one that ignores them, and can send W beats with,
before or after their AW. A controller model with random latency and backpressure on every channel
answers downstream, and can take at most a given number of beats per cycle over AR and AW
together. APB goes through cocotbext-apb. Every cycle it checks the readies, credits, interrupt
and every APB read against the model. At the ports it checks that every read returns the
controller's bytes, every write lands once with its data and strobes, every field and AxUSER passes
through unchanged, bursts never reach the controller and get their SLVERR beats, and responses of
one ID come back in request order. cocotb-coverage collects the test plan's cover points: each
class issuing on each channel, the port bucket holding classes 1 and 2, a hard limit holding a
head, credits exhausted, the error slot busy with a second burst waiting, rate and BURST writes
around an issue, and the cross-channel hold.

Tests
-----

``make test`` runs every module below on the simulator, the random test on four seeds, the model's
own unit tests and the two unit testbenches. ``make coverage`` runs the same modules under
Verilator. In the last ``.ci/run`` all 40 tests passed on both, and coverage of ``rtl/mbr`` was
100.0% of lines (731 of 731) and 99.5% of branch arms (220 of 221), with every cover-point bin
hit. The arm missed is the write of the W order list's tail while the list is full, which needs
every write entry waiting for its beat.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - What it runs
   * - ``test_mbr_smoke``
     - Reads and writes on a few partitions, and a sweep of the register map with PSLVERR.
   * - ``test_mbr_random``
     - All partitions on both channels, bursts, rate and BURST changes, hard limits, controller
       stalls and phases that ignore credits or send W early, on fixed seeds.
   * - ``test_mbr_perf``
     - The performance targets of the README: issue rates, latencies, the hard-limit window, the
       minimum rate under load and the isolation of an error burst's hash.
   * - ``test_mbr_review``
     - One test for each design review row RG-1 to RG-6 (RG-7 is covered by the RG-2 test).
   * - ``test_mbr_directed``
     - A master keeping to credits and one ignoring them, W beats before their AW, rate and BURST
       writes in each order during traffic, regulation disabled and enabled in mid-traffic, the
       cross-channel hold, the error slot busy with a second burst, and the error registers and
       interrupt.
   * - ``test_mbr_reset``
     - A reset alone in mid-traffic, and an AR, an AW with its W and an APB access in the first
       cycle after reset. Each valid towards a peer, both credit pulses and the interrupt in the
       first cycle of reset with the peer's ready high, and the credits held after it. One-cycle
       resets in mid-traffic at five points (plain traffic, a read or a write burst in its error
       slot, a W beat ahead of its AW, a parked request), each followed by traffic checked by the
       model.
   * - ``test_mbr_gate``
     - The gate-level test of ``make gate-mbr``, outside the suite.

Unit testbenches
~~~~~~~~~~~~~~~~

``dv/mbr/unit/queues`` runs the read and write queues against a model of their own, comparing
readies, credits, eligibility, the issue bus and the W beats in every cycle, at the default size and
at two partitions with two-entry queues. ``dv/mbr/unit/budget`` checks every bucket level, class,
port flag and counter against an integer model, including a BURST of 4,095 at the highest rate and
the cross-channel hold.

Proofs and models
-----------------

``make formal`` proves, at two partitions, two IDs and two-entry queues, that requests of one ID
reach the controller in acceptance order, that each request is issued or answered once, that
every bucket stays between minus two beats and its BURST, and that a class NONE partition never
issues. The first two are bounded proofs to a depth of 13 cycles, and the last two are proved in
full. The same properties run as concurrent SVA in the simulator on two seeds. ``make model``
checks the ordering rules in a Murphi model, described in the Protocol model document.

Mutants
-------

Fifteen one-line faults drawn over the regulator's units stand in ``dv/mutants/mutants.tsv``
beside the slice's, and ``make mutants-ci`` runs them. Fourteen are killed by their tests, and one
(m72, a compare at the bucket's cap that gives the same level either way) is proved equivalent.
