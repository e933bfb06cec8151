Interface specification
=======================

Corrie-LLC is one slice of a shared last-level cache. It is a 2 MiB, 16-way, set-associative,
physically addressed cache with 64-byte lines that sits between the home-node directories and the
memory network. Requests arrive on an AXI4 slave port, misses and write-backs leave on an AXI4
master port, and software configures and observes the slice through APB4 registers. Everything
runs on one clock with one synchronous active-low reset.

This document says what can be seen at the ports and registers. The reference model and the tests
are written from it, and where the RTL and this document disagree, this document decides which one
is fixed. The internal structure is described in the microarchitecture document.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Parameter
     - Default
     - Layout build
     - Meaning
   * - SETS
     - 2048
     - 256
     - Number of sets (a power of two)
   * - MSHRS
     - 48
     - 16
     - Number of miss registers, which is also the range of downstream ARID
   * - PREDICTOR_EN
     - 1
     - 1
     - Insertion predictor built in
   * - JOIN_EN
     - 1
     - 1
     - Join partition built in
   * - FEEDBACK_EN
     - 1
     - 1
     - Prefetch feedback built in

The lean build clears PREDICTOR_EN, JOIN_EN and FEEDBACK_EN. SET_W is log2(SETS).

Ports
-----

Every port is synchronous to ``i_clk``. Inputs are sampled at the rising edge, and the AXI and APB
channels follow the AXI4 and APB4 handshake rules.

.. list-table:: Clock, reset and sideband
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk
     - in
     - 1
     - Clock, 425 MHz in the reference flow
   * - i_rst_n
     - in
     - 1
     - Synchronous active-low reset of the whole slice
   * - o_throttle_valid
     - out
     - 1
     - One-cycle strobe after each feedback evaluation
   * - o_throttle_level
     - out
     - 48
     - Prefetch level of core c at bits [3c+2:3c]
   * - o_irq
     - out
     - 1
     - Error interrupt, a level (see Registers)

.. list-table:: Upstream AXI4 slave (s)
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - i_s_awvalid, o_s_awready
     - in, out
     - 1
     - Write address handshake
   * - i_s_awid
     - in
     - 8
     - Write ID, returned on BID
   * - i_s_awaddr
     - in
     - 48
     - Byte address. Bits 5:0 are ignored, because a write always names one whole line.
   * - i_s_awlen
     - in
     - 8
     - Must be 0. Any other value gets an error response (see Errors).
   * - i_s_awsize, i_s_awburst, i_s_awcache, i_s_awprot, i_s_awqos
     - in
     - 3, 2, 4, 3, 4
     - Ignored
   * - i_s_awlock
     - in
     - 1
     - Ignored. An exclusive access is handled as a normal one and answered OKAY.
   * - i_s_awuser
     - in
     - 25
     - Request attributes (see AxUSER)
   * - i_s_wvalid, o_s_wready
     - in, out
     - 1
     - Write data handshake
   * - i_s_wdata, i_s_wstrb
     - in
     - 512, 64
     - Line data and byte strobes. Byte i of the line is wdata[8i+7:8i].
   * - i_s_wlast
     - in
     - 1
     - Ignored. The slice counts AxLEN+1 beats itself.
   * - o_s_bvalid, i_s_bready
     - out, in
     - 1
     - Write response handshake
   * - o_s_bid, o_s_bresp
     - out
     - 8, 2
     - Write ID and response (OKAY or SLVERR)
   * - i_s_arvalid, o_s_arready
     - in, out
     - 1
     - Read address handshake
   * - i_s_arid, i_s_araddr, i_s_arlen
     - in
     - 8, 48, 8
     - As on the AW channel
   * - i_s_arsize, i_s_arburst, i_s_arlock, i_s_arcache, i_s_arprot, i_s_arqos
     - in
     - 3, 2, 1, 4, 3, 4
     - Ignored, as on the AW channel
   * - i_s_aruser
     - in
     - 25
     - Request attributes (see AxUSER)
   * - o_s_rvalid, i_s_rready
     - out, in
     - 1
     - Read data handshake
   * - o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast
     - out
     - 8, 512, 2, 1
     - Read ID, the whole line, response and last flag

.. list-table:: Downstream AXI4 master (m)
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - o_m_arvalid, i_m_arready
     - out, in
     - 1
     - Read address handshake
   * - o_m_arid
     - out
     - 6
     - Index of the MSHR that owns the read, below MSHRS
   * - o_m_araddr
     - out
     - 48
     - Line address, bits 5:0 zero
   * - o_m_arlen, o_m_arsize, o_m_arburst
     - out
     - 8, 3, 2
     - Constant 0, 6 (64 bytes) and INCR
   * - o_m_arlock, o_m_arcache, o_m_arprot, o_m_arqos
     - out
     - 1, 4, 3, 4
     - Constant 0, 4'b0011, 0 and 0
   * - o_m_aruser
     - out
     - 4
     - Partition of the MSHR that owns the read. This is the partition of the request that
       allocated the MSHR: its requester's partition, the join partition for a join build, or the
       stash partition for any other stash write. Requests that merge later, a demand merge that
       promotes a prefetch among them, leave it unchanged.
   * - i_m_rvalid, o_m_rready
     - in, out
     - 1
     - Read data handshake. RREADY can be low while no fill slot is free.
   * - i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast
     - in
     - 6, 512, 2, 1
     - Fill ID, line, response and last flag
   * - o_m_awvalid, i_m_awready
     - out, in
     - 1
     - Write address handshake
   * - o_m_awid
     - out
     - 6
     - Index of the write-back buffer entry, below 16 (upper bits zero)
   * - o_m_awaddr
     - out
     - 48
     - Line address, bits 5:0 zero
   * - o_m_awlen, o_m_awsize, o_m_awburst
     - out
     - 8, 3, 2
     - Constant 0, 6 and INCR
   * - o_m_awlock, o_m_awcache, o_m_awprot, o_m_awqos
     - out
     - 1, 4, 3, 4
     - Constant 0, 4'b0011, 0 and 0
   * - o_m_awuser
     - out
     - 4
     - Partition of the write. A write-back of a victim or by maintenance carries the partition
       that owned the line. A noalloc write carries its requester's partition, chosen as for
       o_m_aruser. The write bytes of a failed fill carry the MSHR's partition, as its read did,
       whichever merged request wrote them.
   * - o_m_wvalid, i_m_wready
     - out, in
     - 1
     - Write data handshake
   * - o_m_wdata, o_m_wstrb, o_m_wlast
     - out
     - 512, 64, 1
     - Line, strobes and last flag (always 1)
   * - i_m_bvalid, o_m_bready
     - in, out
     - 1
     - Write response handshake
   * - i_m_bid, i_m_bresp
     - in
     - 6, 2
     - Write ID and response

.. list-table:: APB4 slave
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - i_apb_psel, i_apb_penable, i_apb_pwrite
     - in
     - 1
     - Transfer control
   * - i_apb_paddr
     - in
     - 12
     - Byte address
   * - i_apb_pwdata, i_apb_pstrb, i_apb_pprot
     - in
     - 32, 4, 3
     - Write data, byte strobes and protection (ignored)
   * - o_apb_pready, o_apb_prdata, o_apb_pslverr
     - out
     - 1, 32, 1
     - Ready, read data and error

AxUSER
~~~~~~

AWUSER and ARUSER have the same 25-bit layout.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - partition
     - Partition ID of the requester
   * - 7:4
     - core
     - Core ID of the requester
   * - 21:8
     - signature
     - PC signature, used by the insertion predictor
   * - 22
     - prefetch
     - A read with this bit set is a prefetch. Ignored on writes.
   * - 23
     - stash
     - A write with this bit set is a stash write. Ignored on reads.
   * - 24
     - join_build
     - The request builds the hash-join table

Addresses
~~~~~~~~~

The slice works on line addresses, addr[47:6]. The set is line[SET_W-1:0] (addr[16:6] at full size),
the tag is the rest of the line address, and the data bank is set[1:0]. Selecting the slice on the
mesh happens outside it, so every address presented is cached here. For example, addresses
0x0000_0000_0040 and 0x0000_0002_0040 fall in set 1 at full size and compete for its 16 ways.

Reset and initialization
------------------------

There is one clock domain and one reset, and ``i_rst_n`` resets all of the slice at once. A reset
discards all cached lines, dirty ones included, and all transactions in flight, clears the
counters and returns the registers to their reset values. Memory keeps whatever was written to it before the
reset. The slice must therefore be reset together with its AXI peers, and data that must survive
a reset has to be flushed to memory first.

While ``i_rst_n`` is low, no port accepts a transfer. AWREADY, WREADY, ARREADY, RREADY, BREADY and
PREADY are low, and BVALID, RVALID, AWVALID, WVALID and ARVALID are low. The throttle strobe and the
interrupt are low. The upstream readies are low already in the cycle in which ``i_rst_n`` first
goes low, so no upstream transfer completes on the edge that samples the reset. A request waiting in
a skid register (see Requests) is discarded by the reset like every other transaction in flight.

After reset the slice clears its tag and state arrays, and the predictor counters, in an init walk.
The walk takes SETS cycles (2,048 at full size), or 2,048 cycles in a smaller build with the
predictor, because the 16,384 counters are cleared eight a cycle. The upstream AW, W and AR channels
stay not ready and the downstream channels stay idle until the walk has ended. Counting the first
cycle after reset as cycle 0, STATUS.INIT_DONE reads 1 from cycle N, where N is the length of the
walk, and ARREADY and AWREADY are high from cycle N + 1 (cycles 2,048 and 2,049 at full size). A
request that is held valid from the first cycle after reset is accepted in the first cycle the
channel becomes ready and is handled exactly like any later one. From then on the slice behaves as
an empty cache. The registers work from the first cycle after reset, during the walk as well.

Requests
--------

Every upstream transfer names one line. A read returns the whole line in one beat with RLAST set,
whatever ARSIZE says. A write carries one beat of data with byte strobes. The request kinds are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Kind
     - Request
   * - demand read
     - AR with prefetch clear
   * - prefetch read
     - AR with prefetch set. Its R beat carries zero data and OKAY.
   * - full-line write
     - AW with all 64 strobes set
   * - partial write
     - AW with some but not all strobes set
   * - stash write
     - A full-line or partial write with stash set
   * - empty write
     - AW with no strobe set. It gets OKAY on B and has no other effect.

ARREADY, AWREADY and WREADY are driven from registers and gated only by ``i_rst_n``, so no other
input of the slice reaches an output in the same cycle. An accepted AR or AW request goes into the
request table, and the two channels share one place in it per cycle. When requests wait on both
channels they enter in turn. A request enters the table only if its partition may take a table
entry and, for a read, a read tracker entry (see Outstanding requests). A burst with AxLEN other
than zero takes no table entry, but it uses the same place in the cycle it enters.

Each address channel has a one-entry skid register behind its ready. A request that can enter the
table in its handshake cycle passes the skid register by, so it is not delayed at all. A request
that cannot enter waits in the skid register. Its channel's ready is then low from the next cycle
on, and rises again in the cycle after the request has entered the table. A request waiting on one
channel never holds up the other channel.

The order in which requests enter the table is the order in which the slice serializes requests to
one line, so a read that enters after a write to its line returns that write's data even when the
write's W beat arrives later. On one channel this is the handshake order. Between the channels the
order is free for requests whose handshakes are close together, and it is fixed as follows.

* A request accepted in a cycle where the other channel's ready is high enters after every request
  accepted earlier on the other channel.
* A read and a write accepted in the same cycle enter in either order.
* A request accepted while the other channel holds a request in its skid register (its ready is
  low) may enter before or after that request.

For example, a write to line A accepted in cycle 10 that must wait for its partition holds AWREADY
low. A read of A accepted in cycle 11 enters the table at once, before the write, and returns the
data that A held before the write.

WREADY is given only for a write whose AW has entered the request table, and the W beats follow
the AW order as AXI4 requires. While an AW waits in its skid register, WREADY stays low for its
beat even when the beat is already on the bus.

Writes are posted. The B response is sent once the AW and its W beat are both in the slice, and B
responses come back in acceptance order across all IDs.

Outcomes
~~~~~~~~

Each request gets one outcome, decided by the state of its line when the request reaches the tag
pipeline. A line can be valid in the tag array (a hit), waiting for a fill in an MSHR or fill slot,
waiting in the write-back buffer (WBB) to be written to memory, or absent (a miss).

.. list-table::
   :header-rows: 1
   :widths: 14 18 22 24 22

   * - Request
     - Hit
     - Line in an MSHR
     - Line in the WBB
     - Miss
   * - demand read
     - Data from the cache
     - Merges and gets the fill data
     - Data from the WBB entry, no allocation. A partial entry is waited for.
     - Allocates a way, reads memory, the fill is installed clean
   * - prefetch read
     - No change at all
     - Dropped
     - Dropped
     - Allocates and reads memory if the prefetch quota allows, else dropped
   * - full-line write
     - Written into the cache
     - Merges if the MSHR has no read target, else waits for the fill
     - Allocates a way, the unsent entry is cancelled
     - Allocates a way with no memory read
   * - partial write
     - Merged into the cached line
     - Merges if the MSHR has no read target, else waits for the fill
     - Merges into the unsent entry, else waits for its write to finish
     - Allocates a way, reads memory, the strobes are merged into the fill
   * - stash write
     - As a write, the owner is unchanged
     - As a write
     - As a write
     - As a write, allocated in the stash partition

A request that must wait is held inside the slice and decided again later. This changes only its
timing, and it keeps its place in the line's order. A dropped prefetch leaves no trace except its R
beat. The outcome kinds that the reference model reports are hit, miss, wbb, noalloc, dropped and
prefetch_hit, where an MSHR merge counts as a miss.

Every allocation writes a whole line into the chosen way. An allocation by a read or prefetch is
clean, and an allocation by any write is dirty. A demand read or write that merges into an MSHR that
was allocated by a prefetch turns it into a demand miss. A line whose MSHR took a write is
installed dirty.

When a request has no way it may allocate (see Partitions), it does not allocate. A demand read still
reads memory and returns the data, and a prefetch is dropped. A write goes to memory with its own
strobes and no memory read. The reference model calls this outcome noalloc. With the reset values
of the registers every way may be allocated, so noalloc does not occur.

Replacement
~~~~~~~~~~~

Each way has a 2-bit re-reference prediction value (RRPV). Lines are chosen for eviction by static
RRIP (SRRIP) as follows.

* A demand read hit and every write hit set the way's RRPV to 0. A prefetch hit changes nothing.
  An MSHR merge or WBB hit is not a tag hit and changes no RRPV.
* A new line is inserted with RRPV 2, or with RRPV 3 when the insertion predictor expects it not to
  be reused (see below).
* The candidates are the ways the requester may allocate, less the ways of that set with a fill
  still pending. With the reset values of the registers every way is a candidate.
* The victim is the lowest-numbered invalid candidate. If every candidate is valid, it is the
  lowest-numbered candidate with RRPV 3. If there is none, every candidate's RRPV is increased by 3
  minus the largest candidate RRPV, and the lowest-numbered candidate that then has RRPV 3 is the
  victim. Ways that are not candidates never age.

For example, in the lean build, or with nonzero predictor counters, sixteen reads to different
lines of one empty set fill ways 0 to 15 in order, each at RRPV 2. If lines 0 and 5 are then read
again, ways 0 and 5 drop to RRPV 0. The next miss ages every way by 1, leaving ways 0 and 5 at 1 and
the rest at 3, and evicts way 1. The following thirteen misses take ways 2, 3, 4 and 6 to 15 without
further ageing.

A dirty victim is written back to memory as a full line. A clean victim is dropped without a
memory access.

Insertion predictor
~~~~~~~~~~~~~~~~~~~

The predictor has 16,384 3-bit counters, cleared by the init walk. The counter for a request is
indexed by a partition above a 10-bit fold of its signature (signature[9:0] XOR signature[13:10]).
The partition is the one that will own the line, which is the join partition for a join build and
the stash partition for any other stash write. An allocation inserts at RRPV 3 when that counter is
zero and at RRPV 2 otherwise. A line keeps the signature and owner it was allocated with, and they
index its counter from then on. The counter is incremented by the line's first demand hit and
decremented when the line is evicted by an allocation with its reuse bit clear. The build without
the predictor always inserts at RRPV 2.

Counters saturate at 0 and 7, and updates are applied in T3 order, so none is lost when ops train one
counter in consecutive cycles. An op's counter is read when the op is at T0. It reflects every update
made at T3 at least three cycles earlier and none made later. For example, an op at T0 in cycle 100
sees the updates from T3 up to cycle 97 but not those of the up to five older ops at T3 in cycles 98
to 102.

Line state and counters
~~~~~~~~~~~~~~~~~~~~~~~

Every valid line has an owner partition, which is the partition of the request that allocated it (or
the stash or join partition, see below). A write hit sets the line dirty, and a stash write hit on a
line of another partition leaves its owner unchanged. Each line also has a reuse bit that is cleared
on allocation and set by its first demand hit, and a prefetched bit that is set by a prefetch
allocation and cleared by the first demand hit. Neither is visible at the ports, but the reuse bit
trains the insertion predictor and the prefetched bit marks a line for the prefetch feedback.

Each partition has four event counters and an occupancy count, read through the partition counter
registers.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Counter
     - Charged to
     - Counts
   * - HITS
     - The request's partition (AxUSER)
     - Demand reads and writes, stash writes included, that hit in the tag array
   * - MISSES
     - The request's partition (AxUSER)
     - Demand reads and writes that did not (MSHR merge, WBB hit, new miss, noalloc)
   * - EVICTIONS
     - The owner of the evicted line
     - Valid lines replaced by an allocation
   * - WRITEBACKS
     - The owner of the evicted line
     - Dirty victims sent to the WBB
   * - OCCUPANCY
     - The owner of the lines
     - Valid lines owned now

A request is counted once, when its outcome is final. Prefetches, empty writes and requests with
AxLEN other than zero count in neither HITS nor MISSES, but an allocation by a prefetch still counts
its victim's eviction. Under serialized traffic (one request at a time, with the slice idle and
every write-back drained before the next) the outcomes, victims, memory traffic and counters are
exactly those given here, and the reference model reproduces them. Under concurrent traffic the
data returned and the ordering rules still hold, while which requests hit depends on timing.

Ordering
--------

The slice keeps these orders, and no others may be relied on.

* Requests to one line take effect in the order they enter the request table (see Requests), which
  on one channel is the acceptance order. Every read returns the data of the latest write to its
  line that entered the table before it, merged over the line's earlier value.
* Reads with the same ID return in acceptance order, prefetches and error responses included.
  Reads with different IDs return in any order, and a hit can pass an older miss.
* B responses return in acceptance order, whatever their IDs.
* A register write applies to the allocations and arbitration decisions made from the cycle after
  its access phase. Whether a request accepted around that time sees the old or the new setting is
  free.

Where requests meet
~~~~~~~~~~~~~~~~~~~

These cases are the ones where two requests, or a request and the slice's own work, meet on one line
or one resource. The outcome is fixed by the rules above unless the table says the order is free.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A read hit is queued for a line, and a later miss evicts that line
     - The read returns the line's data from before the eviction. A fill never overwrites a way
       before every earlier access to that way has been done.
   * - A write hit is queued for a line, and a later operation discards it
     - The write lands before the fill of the new line. The discarded data never reappears.
   * - A read of a line that was just evicted dirty
     - The data comes from the WBB. Memory is not read for that line until the write-back has
       finished.
   * - A line is both in the WBB and back in the cache (a full-line write overtook a sent entry)
     - Reads get the cache's data. Memory receives the old line and later the new one.
   * - A partial write to a line whose write-back has been sent
     - The write waits for the B of that write-back, then misses and reads the line from memory.
   * - A write to a line whose MSHR already has a read target
     - The write waits for the fill, and the read returns the data without the write.
   * - A demand read or write to a line with a prefetch in flight
     - The demand merges and gets the fill data. The prefetch becomes a demand miss.
   * - A read, partial write or full-line write in the cycles around the fill of its line
     - Each one either merges before the fill is taken or waits until the line is installed.
       The boundary is timing and is free.
   * - Two misses to one set in consecutive cycles
     - They never pick the same way, and a way with a pending fill is never a victim.
   * - Two allocations by one partition near its maximum occupancy
     - Only as many allocate as the maximum allows, counting every older allocation.
   * - Every candidate way of the set has a pending fill
     - The request waits until one of the fills lands.
   * - Many requests wait for one MSHR, WBB entry or fill slot to finish
     - All of them resume when it finishes.
   * - Many requests wait for a free MSHR or WBB entry
     - Each free entry resumes the oldest waiter whose partition may take it.
   * - A prefetch miss while 12 MSHRs hold prefetches, or while its partition may not take an MSHR
     - The prefetch is dropped. Whether a given prefetch meets this is timing and is free.
   * - Downstream R and B responses for different lines
     - Their order is free, and the slice accepts them in any order.

Outstanding requests
~~~~~~~~~~~~~~~~~~~~

Requests wait in a 32-entry request table from the cycle they enter it until the tag pipeline has
given them a final outcome. A partition may take an entry when it holds none, or when the free entries outnumber the
partitions that hold none. Outstanding reads also hold one of 128 read tracker entries from the
cycle they enter the table until their last R beat. A partition may take a tracker entry when it holds fewer than
four, or when the free entries outnumber the other partitions' unused guarantees (four minus what
each holds, where positive).

The upstream port is one AXI channel pair. A request that cannot enter the table waits in its
channel's skid register and holds ARREADY or AWREADY low, and so holds up the requests behind it on
that channel, whatever their partitions.
A request is only refused when its own partition has used its share, so the wait lasts until one of
that partition's own requests has progressed.

The port accepts every request while each partition has at most two requests in the request table
and at most eight reads outstanding. A read leaves the table before its R beat, so a mesh that keeps
each partition at two outstanding reads is not held up. A write leaves the table when its outcome is
final, which can be after its B response, because B is sent as soon as the data has arrived. We
expect the mesh to keep each partition's outstanding requests at two and to accept the rare bounded
hold that a slow write can cause.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Response
   * - Read with ARLEN other than zero
     - ARLEN+1 beats with SLVERR and zero data in the ID's order, RLAST on the last. No state is
       touched and nothing is counted.
   * - Write with AWLEN other than zero
     - Every W beat is taken and one SLVERR B is returned in acceptance order. No state is touched.
   * - Fill with RRESP other than OKAY
     - Every demand read waiting for the fill gets SLVERR with zero data. Write bytes merged into the
       miss are written to memory with those strobes. The line is not installed and its way is left
       invalid. The victim it replaced stays evicted. FILL_ERROR and the line address are recorded.
   * - Downstream BRESP other than OKAY
     - WRITE_ERROR and the line address are recorded. Nothing else changes, because the write was
       already acknowledged upstream.

A prefetch whose fill fails has already had its OKAY beat and sees nothing. A write that merged into a
failing fill has already had its OKAY B. The recording rules and the interrupt are given with the
registers.

Downstream protocol
-------------------

The slice reads and writes memory only in whole lines, each as one single-beat transfer.

* A read is issued for a demand miss that needs the line (a read or partial write miss, or a noalloc
  read) and for an allocating prefetch. ARID is the index of the MSHR, so no two reads in flight share
  an ID.
* A write carries a dirty victim with all strobes set, a noalloc write with its own strobes, or the
  write bytes of a failed fill with their strobes. Bytes whose strobe is clear carry no meaning. AWID
  is the index of the WBB entry. AW and W of a write may be presented in either order.
* A line never has two downstream transactions in flight. A line's write waits for the B of its
  earlier write, and a read of a line waits for the B of its write.
* Writes of one line reach memory in the order of the upstream writes they carry, so once the WBB
  has drained, memory holds the latest value written back for each line. Across lines the order of
  reads and writes is free.

Partitions
----------

Every line is owned by one partition, and each partition has its own way mask, minimum and maximum
occupancy, MSHR reservation and arbitration weight (see the register map). A requester of partition p
may allocate way w only if w is set in p's WAY_MASK and w holds no line of another partition q that
owns MIN_LINES or fewer lines. If p owns MAX_LINES lines or more, only ways holding p's own lines
qualify, so no allocation takes a partition above its maximum. When no way qualifies the request
does not allocate (see Outcomes). A change of these registers applies to allocations decided after
the write, while misses in flight fill the ways they were given.

A partition may take an MSHR while it holds fewer than MSHR_RESERVE, or while the free MSHRs
outnumber the other partitions' unmet reservations. The MSHR_RESERVE values must add up to less than
MSHRS. A demand miss waits for an MSHR from the first decision at T3 that finds no free MSHR its
partition may take until its MSHR is allocated. A miss of a partition that holds fewer MSHRs than
its MSHR_RESERVE never waits, as long as no MSHR_RESERVE has been raised since every MSHR was last
free. At most 12 MSHRs hold prefetches, and no partition holds more than 12 WBB entries. WEIGHT sets
the partition's share of issue slots, and a weight of zero counts as one.

A stash write that misses allocates in the partition named by STASH_PART, and that partition owns
the line. A stash write with join_build set allocates as a join build. A full-line stash write
reads nothing from memory. A stash write that hits updates the line in place and leaves its owner
unchanged.

Join partition
~~~~~~~~~~~~~~

When JOIN_CTRL.ENABLE is set, the partition it names is the join partition and its WAY_MASK names the
join ways. Only requests with join_build set allocate in join ways, and their lines are owned by the
join partition whatever their AxUSER partition. No other allocation uses a join way, and no allocation
of any kind evicts a join line, so a join build that finds the join ways of its set full does not
allocate. The other partition rules apply to a join build as to a request of the join partition, and
its hits and misses are still counted against its AxUSER partition. Software releases join lines with
an invalidate or flush of the join partition. While JOIN_CTRL.ENABLE is clear, and in a build
without the join partition, join_build is ignored.

For example, with partition 9 as the join partition and its WAY_MASK at 0xF000, a join build from
partition 2 that misses in an empty set allocates way 12, owned by partition 9. An ordinary miss of
partition 2 in the same set takes way 0 even if partition 2's WAY_MASK includes ways 12 to 15.

Prefetch feedback
-----------------

The slice measures, per core and per interval, how useful that core's prefetches are, and at the
end of every interval sets the core's 3-bit prefetch level on the throttle sideband. The cores decide what a level means. Seven is the
most aggressive level, and every level is 7 after reset.

Four kinds of event are counted, each decided when its request reaches T3 of the tag pipeline.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Count
     - Event
     - Credited to
   * - FB_FILLS
     - A prefetch allocates an MSHR
     - The prefetch's core
   * - FB_USED
     - The first demand hit on a line that a prefetch allocated
     - The core of that prefetch
   * - FB_LATE
     - A demand request merges into an MSHR that a prefetch allocated
     - The core of that prefetch
   * - FB_POLLUTION
     - A demand miss that allocates a new MSHR, whose line is in the filter of the requesting core
     - The requesting core

Every core has a 256-bit Bloom filter of the lines that its prefetches pushed out of the cache.
When a prefetch of core c allocates and evicts a valid line, bits A and B of that line address are
set in filter c. A demand miss of core c is a pollution miss when both bits of its line are set in
filter c. The bit positions are two XOR folds of the 42-bit line address (addr[47:6]):

* A is the XOR of the 8-bit fields line[7:0], line[15:8] and so on up to line[41:40].
* B starts from the XOR of the 9-bit fields line[8:0], line[17:9] and so on up to line[41:36],
  and its bit 8 is then XORed into bit 0, leaving 8 bits.

For example, line 0x12_3456_789A (address 0x48D_159E_2680) sets bits A = 0x92 and B = 0xF4. The
filter can report a line that was never evicted when other lines have set both of its bits, and
such a miss is counted as pollution, so a model must keep the same filter to match the counts.

An interval is FB_INTERVAL cycles long. The first one starts in the cycle after FB_INTERVAL is
written with a nonzero value, and each further one starts right after the previous one. Events
are counted in the interval in which the feedback unit receives them, one cycle after their T3
decision. At the end of every interval the counts are copied to the FB_FILLS, FB_USED, FB_LATE and
FB_POLLUTION registers, and the working counts and all filters are cleared. Each count stops at
65,535 rather than wrapping.

The level of every core is then set from the counts just copied, by the first rule that applies,
where fills, used, late and pollution are that core's counts and the percentages are the register
values. Ratios are compared by multiplying, so an accuracy of used/fills below 25% is found as
used x 100 < fills x 25.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - New level
   * - fills = 0
     - Unchanged
   * - used x 100 < fills x FB_ACCURACY_LOW
     - FB_MIN_LEVEL
   * - used x 100 >= fills x FB_ACCURACY_HIGH and late x 100 >= used x FB_LATE_HIGH
     - One higher, at most 7
   * - pollution x 100 >= fills x FB_POLLUTION_HIGH
     - One lower, but never below FB_MIN_LEVEL
   * - Otherwise
     - Unchanged

A core whose accuracy falls below FB_ACCURACY_LOW therefore reaches FB_MIN_LEVEL at the end of the
first whole interval after the fall, which is within two intervals. All levels are driven on
``o_throttle_level`` with ``o_throttle_valid`` high for one cycle, 21 cycles after the last cycle
of the interval, and FB_LEVEL shows them from the same cycle. The sideband levels do not change
at any other time. For example, when FB_INTERVAL is written with 10,000 in an access phase in
cycle w, the first interval covers cycles w+1 to w+10,000, the second starts in cycle w+10,001,
and the first strobe comes in cycle w+10,021.

The following special cases apply:

* The evaluation takes 20 cycles, and an interval cannot end while one is running, so after the
  first interval an FB_INTERVAL below 20 behaves as 20.
* A new nonzero FB_INTERVAL applies to the interval in progress, which ends as soon as it has
  lasted the new length. If it already has, it ends with the access-phase cycle of the write.
* While FB_INTERVAL is zero, nothing is counted, the filters stay empty and the levels and
  the copied counts keep their values. A nonzero value written later starts a new first interval.
* The percentages and FB_MIN_LEVEL are read during the evaluation, so a change within 20 cycles
  after an interval ends may apply to only some of the cores in that evaluation.
* FB_MIN_LEVEL may lie above a core's level. A low accuracy then raises the core to it, while a
  pollution step leaves the level alone.
* In a build without feedback nothing is counted, the strobe never fires and every level stays 7.

Maintenance operations
----------------------

Software starts an operation through MAINT_CMD and
MAINT_TARGET (see the register map). Clean writes every dirty line in scope back to memory and
keeps it valid and clean. Invalidate makes every line in scope invalid, and dirty data is lost.
Flush writes the dirty lines in scope back and invalidates every line in scope. The scope is the
line held by one set and way, the lines owned by one partition, or every valid line of the slice.
Traffic goes on during the operation.

* A command starts only after every write accepted before its MAINT_CMD access phase has a final
  outcome, a write whose AW still waits in its skid register included. A start is refused while the
  init walk runs or another command is busy.
* The engine visits the sets in ascending order (one set for a line command). The operation covers
  the lines present in a set when the walk first visits it, pending fills included. A line whose
  fill is pending is handled once the fill has landed. The first visit records the ways that hold
  or await a line in scope, and later visits of the set take only those ways. A recorded way leaves
  the record when its line is handled, or when any tag write changes the way (an allocation, or the
  invalidation after a fill error), because the new line arrived after the visit and is ordered
  after the command. A line that arrives in a set after its first visit is therefore never
  handled, and a busy set cannot hold the walk.
* A pass over a set writes back at most one dirty line. A maintenance write-back counts against
  its line's partition limit of 12 WBB entries, and the walk holds at most four WBB entries at
  once, so at least twelve stay for requests. A write-back refused an entry claims the next entry
  to free, and requests cannot take that entry. While the line's partition holds 12 entries only an
  entry freed by that partition can serve the claim, and while the walk holds four only one of
  the walk's own.
* Lines already in the WBB when the command starts are written to memory as usual. Invalidate never
  discards a WBB entry.
* While a clean or flush runs, a full-line write does not cancel a write-back waiting in the WBB.
  It waits until that write-back has been sent and then allocates, so memory receives the old line
  and later, when the new line is written back, the new one.
* Completion is reported once the walk has ended and every WBB entry present at that moment has
  been written (its B has arrived). Memory then holds, for each line in scope, the value it had
  when its set was visited or a later one. After an invalidate or flush, a line in scope is in the
  cache only if a request brought it back after its set was visited.
* A write-back made by maintenance counts in WRITEBACKS of the line's owner, and every line it
  invalidates leaves its owner's OCCUPANCY. Maintenance counts no hits, misses or evictions, trains
  no predictor counter and sends no feedback event.
* A reset during an operation ends it with the rest of the slice. BUSY and DONE read zero after
  the reset.

The walk finishes in bounded time whatever the traffic. For a set, let R be the number of ways
recorded at its first visit (at most 16). The engine sends at most 1 + 2R ops that reach a decision
for the set in a line or partition command, and at most 2 + 3R in a whole-slice command. In a line
or partition command every pass refused a WBB entry is followed by one that takes the held entry.
In the whole slice the next pass may pick a line of another partition instead, when that line has
turned dirty or the refused line has been replaced, so a set may see one more refused pass per
recorded way. Any op that does not reach a decision (replayed by the op directly ahead, or refused
a bank queue slot) is followed by one that does, because that op goes round alone. MAINT_VISITS is
therefore at most the sum over the walked sets of 2(1 + 2R), or of 2(2 + 3R) for a whole-slice
command. For example, a partition flush of a 256-set slice in which one set holds four lines of the
partition and every other set holds none reads at most 255 x 2 + 2(1 + 8) = 528.

Between two visits of a set the walk waits only for these:

* the fill of a way recorded as pending, until that way's MSHR and then its fill slot have freed
  (the memory read latency after the MSHR's read is sent, plus the fill's bank write and the
  return of its read targets);
* a WBB entry after a refused write-back, until the claim is served, which takes one write-back
  drain (B response) at a time: the next one of any entry, of the line's partition while that
  partition holds 12, or of the walk's own while it holds four;
* a bank queue slot for an op that found the queue full, until the queue has room;
* its turn at T0, which it shares with ingress and with the invalidations after fill errors.

Requests that meet the walk on one line are ordered either before or after the visit of its set,
and which one is free. A read of a dirty line in scope of an invalidate may therefore return either
the latest data written to it or the data memory held before the invalidate, and a write accepted
before its set's visit may be discarded by it. Clean and flush never lose data, so every read
returns the latest data written whatever its order against the visit.

The join partition is released with a partition command naming it. Flush is the usual release. It
writes the dirty join lines back and frees their ways for the next build.

Registers
---------

.. include:: registers.rst
