Regulator order model
=====================

We check the ordering rules of the regulator with a Murphi model, ``crl_mbr_order.m`` in
``dv/mbr/protocol``, run by ``make model`` from the top level (or ``make all`` in
``dv/mbr/protocol``). One rule firing is one clock cycle of a channel, and the updates within the
cycle follow the registered timing of the interface document.

What it models
--------------

The size is two partitions, two IDs (each ID is its own hash) and queues of two entries. Each
channel has:

* the upstream master, which sends a bounded number of requests with any partition, ID and length
  (a burst has ARLEN or AWLEN 1), presents W beats in AW order and takes responses whenever it
  likes (a write's first beat may come one beat ahead of its AW, with it or after it),
* the skid register and registered ready, with the partition queues issuing in order from their
  heads,
* the same-ID links across partitions,
* the W order list, the one-beat early register, the registered WREADY, the beat storage at the
  entry index, and eligibility once the beat is stored,
* an arbiter that may grant any eligible head or none in a cycle, which covers every class and
  budget outcome,
* the outstanding counts by hash (blocking at 2), the error slot and its SLVERR response,
* AR and AW output queues of two, the W output queue of three and response slices of two,
* a controller that takes requests and W beats when it likes and answers the oldest request of
  any ID, so that responses of different IDs come back in any order.

Each run is made with a master that ignores credits, so the skid register is used, and once more
with a master that keeps to its credits, where a parked request is an error.

A W beat is given to the oldest accepted write that still waits for beats. If none waits, it goes
to the write that enters its queue in that cycle (by handshake or from the skid register), and
otherwise it is held in the early register until the next write enters a queue. WREADY is high
while a write waits, or while none waits and the early register is empty.

The credit-ignoring master also reaches the one case that takes a cycle more. Take partition 0
with both entries full and its head issuing in cycle 8, while a parked write of partition 0 moves
in and its beat is in the early register. The new entry reuses the slot that is read out in cycle
8, so the beat stays in the early register for cycle 8 and is stored at the end of cycle 9. WREADY
is low in cycle 9, and the write can issue from cycle 10. The model applies the same delay to the
first beat of a burst, which is dropped one cycle later. The RTL drops that beat at once and keeps
WREADY high, so the model holds WREADY low for one cycle where the RTL does not.

Checks
------

=================================== ==============================================================
property                            how it is checked
=================================== ==============================================================
same-ID order                       each response taken upstream must be the next one of its ID
                                    in request order, SLVERR responses included
error burst beats                   no other R beat comes between the beats of a SLVERR burst
nothing lost or duplicated          a response to a request never sent or answered before is an
                                    error, and every accepted request is answered once the
                                    regulator is empty
W data                              each W beat, an early or delayed one included, is taken for
                                    the write it belongs to, the stored beat is the one of the
                                    issued write, and the controller gets each beat with its own AW
early register                      no beat is taken while the early register is full and no
                                    write waits
outstanding counts                  equal to the requests between issue and response
no deadlock                         rumur's ``stuttering`` detection, in which a state whose only
                                    move is an idle cycle before the run has ended is an error
credits                             with the credit-keeping master, no request is parked
=================================== ==============================================================

``make mutants`` builds the model without the links, with an error slot that does not wait for its
hash, without the hash block while the slot is busy, with W beats given to the newest write, with a
parked request that never moves, with a delayed beat stored in the entry at the queue head instead
of its own, and with a WREADY that ignores the early register. Each of them must fail with its
expected error, which shows that the checks can fail.

What it leaves out
------------------

* Budgets and classes, which the free arbiter stands for. Rates, buckets and the round-robin
  pointer are checked by the testbench.
* One channel per run. Reads and writes share no ordering state, so each is checked alone.
* Sizes beyond the ones above, longer bursts, and ID hashes shared by different IDs.
* A controller that takes a W beat before its AW.
* A master that offers a second beat ahead of its AW. The regulator would not take it, because
  WREADY is low while the early register is full and no write waits.
* The beat RAM itself. The delayed beat is modelled, but not the read and write of one address in
  the same cycle that it avoids.
* Registers, error recording, reset and the latency figures.

Results
-------

The model found no fault in the rules of the interface document, the write data rule with its
early register and its one-cycle exception included. Figures are from the 8-core machine while it
was shared with other jobs (load average 9 to 14), with one checker thread per run. The reads run
is compiled with ``-O1``, which takes about one minute. The smaller runs and the mutants are
compiled with ``-O0`` in about 12 seconds, because at that size ``-O1`` costs more compile time
than it saves in checking. ``make all`` with ``-j3`` took 197 to 211 seconds, and 297 seconds
when every run was compiled with ``-O1``.

============== =================================== ============ ==========
run            size                                states       seconds
============== =================================== ============ ==========
reads          4 reads                             40,075       34 to 55
writes         3 writes                            16,702       53 to 61
reads_credit   3 reads, credit-keeping master      7,847        24 to 27
writes_credit  3 writes, credit-keeping master     21,314       65 to 69
============== =================================== ============ ==========

A run with four writes (credit-ignoring master, ``-O1``) found no error in 192,114 states and took
180 seconds to check after a minute of compiling. That would take ``make all`` past five minutes,
so the write runs keep three writes.
