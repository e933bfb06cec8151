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
  likes,
* the skid register and registered ready, with the partition queues issuing in order from their
  heads,
* the same-ID links across partitions,
* the W order list, the beat storage at the entry index, and eligibility once the beats are in,
* an arbiter that may grant any eligible head or none in a cycle, which covers every class and
  budget outcome,
* the outstanding counts by hash (blocking at 2), the error slot and its SLVERR response,
* AR and AW output queues of two, the W output queue of three and response slices of two,
* a controller that takes requests and W beats when it likes and answers the oldest request of
  any ID, so that responses of different IDs come back in any order.

Each run is made with a master that ignores credits, so the skid register is used, and once more
with a master that keeps to its credits, where a parked request is an error.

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
W data                              each W beat is taken for the write it belongs to, the stored
                                    beat is the one of the issued write, and the controller gets
                                    each beat with its own AW
outstanding counts                  equal to the requests between issue and response
no deadlock                         rumur's ``stuttering`` detection, in which a state whose only
                                    move is an idle cycle before the run has ended is an error
credits                             with the credit-keeping master, no request is parked
=================================== ==============================================================

``make mutants`` builds the model without the links, with an error slot that does not wait for its
hash, without the hash block while the slot is busy, with W beats given to the newest write, and
with a parked request that never moves. Each of them must fail with its expected error, which
shows that the checks can fail.

What it leaves out
------------------

* Budgets and classes, which the free arbiter stands for. Rates, buckets and the round-robin
  pointer are checked by the testbench.
* One channel per run. Reads and writes share no ordering state, so each is checked alone.
* Sizes beyond the ones above, longer bursts, and ID hashes shared by different IDs.
* A controller that takes a W beat before its AW.
* Registers, error recording, reset and the latency figures.

Results
-------

The model found no fault in the rules of the interface document. Figures are from the 8-core
machine while it was shared with other jobs, with one checker thread per run and ``-O1``. Compiling
each run takes about one minute, and ``make all`` takes about three minutes on a quiet machine
with ``-j3`` (five and a half minutes at a load average of 20).

============== =================================== ============ ==========
run            size                                states       seconds
============== =================================== ============ ==========
reads          4 reads                             40,075       40 to 72
writes         3 writes                            15,907       16 to 27
reads_credit   3 reads, credit-keeping master      7,847        7 to 11
writes_credit  3 writes, credit-keeping master     20,579       20 to 32
============== =================================== ============ ==========

Four writes give 178,459 states and took over four minutes, too close to the five-minute limit of each
run (``TIMEOUT``).
