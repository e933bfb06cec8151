Bandwidth regulator microarchitecture
=====================================

The regulator holds every request in a small queue of its partition, decides each cycle from
registered bucket levels which partition may go next on each channel, and sends the winners to the
controller through short register queues. Reads and writes have their own queues, arbiter and
output path, and they meet only in the budget unit, where both charge the same buckets. The
behaviour seen at the ports is in the interface document. Here we describe how the units produce
it at 425 MHz (2.35 ns in the ASAP7 slow corner).

Block diagram
-------------

::

                   APB
                    |
              +-----------+  rates, BURST, limits   +-------------+
              | crl_mbr_  |------------------------>| crl_mbr_    |
              | regs      |<------------------------| budget      |
              +-----------+  levels, counters       +-------------+
                                                     class  |  ^ grants
                                                     port_ok|  |
       AR     +-------------+   eligible       +------------v--+--+
     -------->| crl_mbr_    |----------------->| crl_mbr_arbiter  | (read)
              | read_queues |<-----------------|                  |
              +-------------+   one-hot grant  +------------------+
                    | granted head                            AR, R
                    v                                  +--------------------+
              +--------------------------------------->| crl_mbr_downstream |<----> controller
              |                                        |  AR / AW queues    |
       AW, W  +-------------+   eligible       +-----+ |  W queue           |
     -------->| crl_mbr_    |----------------->| arb | |  error slots       |
              | write_queues|<-----------------|     | |  R / B slices      |
              |  beat RAM   |   one-hot grant  +-----+ +--------------------+
              +-------------+                                   |
                    | granted head and its beat                 | R, B
                    +-------------------------------------------+----> upstream

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Contents
   * - crl_mbr_pkg
     - Widths, level and rate types, the class type, reset values, MBR_ID, MBR_VERSION and
       ``id_hash()``
   * - crl_mbr_read_queues
     - AR skid register and ready, one queue per partition, same-ID links, eligibility,
       read credit pulses, and the AND-OR mux of the granted head
   * - crl_mbr_write_queues
     - The same for AW, plus the W order list, WREADY and the beat RAM (``crl_ram_1r1w``,
       PARTS x WRITE_DEPTH words of 576 bits holding data and strobes)
   * - crl_mbr_budget
     - Minimum, maximum and port buckets, class decode, the hold of classes 1 and 2 by the other
       channel, the charged-beat and THROTTLED counters
   * - crl_mbr_arbiter
     - One per channel. Lowest class that may issue, then round-robin from a pointer register
   * - crl_mbr_downstream
     - AR and AW output queues with a count of the class 0 requests in each, the W output queue,
       per-channel outstanding counts and error slot
       (``crl_mbr_error_slot``), and the R and B slices (``crl_mbr_slice``)
   * - crl_mbr_regs
     - APB slave, configuration registers, error record and interrupt
   * - crl_mbr
     - Top. Packs the address fields, marks each issue granted in class 0, connects the units

A read through the regulator
----------------------------

Take a read of partition 5 that is handshaken in cycle 0 with nothing else going on.

#. Cycle 0. ``crl_mbr_read_queues`` writes the request into the tail entry of partition 5's queue.
   If another held read of another partition has the same ID, the new entry records a link to the
   youngest such entry.
#. Cycle 1. The entry is at the head. Its eligible bit is formed from registers only: the head
   valid bit, its link bit, the hash block and slot busy bits of the downstream, and the downstream
   room bit. ``crl_mbr_budget`` decodes the class of every partition from the registered levels.
   The arbiter grants partition 5 (one-hot), the queue mux drives the head onto the issue bus, the
   entry frees and the three candidate next levels of partition 5's buckets and the port bucket are
   selected for a charge of one beat.
#. Cycle 2. The read is in the AR output queue, whose head drives ``o_m_arvalid`` from flops. The
   credit pulse of partition 5 is on ``o_rd_credit[5]``.
#. Later, the R beat from the controller enters the R slice, the outstanding count of its hash
   falls, and the slice head drives ``o_s_rvalid``.

A write takes the same path for its AW. Its W beat is written into the beat RAM at the index of its
queue entry at the end of the cycle in which both exist: the W handshake cycle when the AW is
already queued or enters in that cycle, or the AW's entry cycle for an early beat held in the
one-beat early register. The entry is eligible from the next cycle. Taking the beat with its AW
keeps a write's credit loop at four cycles, the same as a read's, so four entries carry one
partition at one write per cycle behind a two-cycle credit loop. In the AW grant
cycle the RAM is read at the granted index. Its output is valid in the next cycle, and the beat
enters the W output queue at the end of that cycle, one cycle behind its AW. The entry frees in the
grant cycle because its beat has been read out by then. W beats leave in AW issue order.

A burst goes through the same queues and arbiter. The grant moves it into the channel's error slot
in ``crl_mbr_downstream`` in place of the output queue, and the slot blocks its hash until the
SLVERR response has been written into the slice.

Timing
------

The critical loop is the arbiter. It runs from the class and eligible registers through the
lowest-class pick, the 16-way round-robin and the 3:1 mux that selects each bucket's next level.
We keep it short in these ways:

* Classes are decoded from the registered bucket levels and registered configuration, so no adder
  sits in front of the arbiter.
* Each bucket computes its next level for a charge of 0, 1 and 2 beats from registered values,
  including the cap and the floor. The grants only select one of the three.
* Grants are one-hot, so the queue mux and the budget select are AND-OR trees with no encoder.
* Eligibility uses only registered state. Downstream room is judged from the output queue
  registers, and the hash blocks from the outstanding count and slot registers.
* A queue entry frees at issue, because its beat is read out of the RAM in that cycle. The next
  head is therefore eligible in the following cycle, and one partition alone issues a request per
  cycle on each channel.

The output queues are sized for that rate with room judged from registers:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Queue
     - Entries
     - Reason
   * - AR, AW output
     - 2
     - With one entry an issue would need an empty register, which allows one issue every other
       cycle
   * - W output
     - 3
     - The room check counts the beat on its way from the RAM, which arrives one cycle behind its
       AW, and three entries still let a write issue every cycle
   * - R, B slices
     - 2
     - ``o_m_rready`` and ``o_m_bready`` come from the slice registers, so no controller input
       reaches an upstream output in the same cycle

Reset
-----

Every valid bit, pointer, counter, slot and ready register is reset, and the buckets reset to
full. The payloads behind a valid bit (queue entries, skid registers, link indices, the W order
list, the early beat) are not reset, because nothing reads them while their valid bit is clear. The beat RAM is not reset, because an entry is read only after its beat was written. Each
ready and valid towards a peer is its register ANDed with ``i_rst_n``.
