Bandwidth regulator interface
=============================

The memory-bandwidth regulator (``crl_mbr``) sits between the memory network and one port of a
DDR5 controller, and every request to that port passes through it. Each cycle it picks the held
request that goes next to the controller, so that each of the partitions gets its guaranteed
bandwidth while it has demand, never takes more than its limit when the limit is hard, and may use
idle bandwidth beyond its limit when it is not. The partition of a request comes with the request
in AxUSER.

This document says what can be seen at the ports, the credit outputs and the registers. The
testbench and the reference model are written from it. The register fields are listed in the
register map, and the internal structure is in the microarchitecture document. Everything runs on
one clock (``i_clk``, 425 MHz target) with one synchronous active-low reset (``i_rst_n``).

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ID_W
     - 10
     - AXI ID width, the same on both sides
   * - PARTS
     - 16
     - Number of partitions. The partition is AxUSER bits $clog2(PARTS)-1:0
   * - READ_DEPTH
     - 4
     - Read queue entries per partition
   * - WRITE_DEPTH
     - 4
     - Write queue entries per partition

Formal runs use PARTS = 2, depths of 2 and two IDs.

Ports
-----

Every port is synchronous to ``i_clk``. The AXI and APB channels follow the AXI4 and APB4
handshake rules. No input reaches an output in the same cycle.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk
     - in
     - 1
     - Clock, 425 MHz target
   * - i_rst_n
     - in
     - 1
     - Synchronous active-low reset
   * - o_irq
     - out
     - 1
     - Error interrupt, a level

.. list-table:: Upstream AXI4 slave, write
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - i_s_awvalid
     - in
     - 1
     - Write request valid
   * - o_s_awready
     - out
     - 1
     - Write request ready, registered and low during reset
   * - i_s_awid
     - in
     - ID_W
     - Write ID, passed on
   * - i_s_awaddr
     - in
     - 48
     - Byte address, passed on
   * - i_s_awlen
     - in
     - 8
     - 0 for a normal request, any other value is a burst
   * - i_s_awsize
     - in
     - 3
     - Passed on
   * - i_s_awburst
     - in
     - 2
     - Passed on
   * - i_s_awlock
     - in
     - 1
     - Passed on
   * - i_s_awcache
     - in
     - 4
     - Passed on
   * - i_s_awprot
     - in
     - 3
     - Passed on
   * - i_s_awqos
     - in
     - 4
     - Passed on
   * - i_s_awuser
     - in
     - 4
     - Partition (low bits), passed on
   * - i_s_wvalid
     - in
     - 1
     - Write beat valid
   * - o_s_wready
     - out
     - 1
     - Write beat ready, registered (see Write data)
   * - i_s_wdata
     - in
     - 512
     - Beat data
   * - i_s_wstrb
     - in
     - 64
     - Byte strobes, stored and sent with the beat
   * - i_s_wlast
     - in
     - 1
     - Not used
   * - o_s_bvalid
     - out
     - 1
     - Write response valid
   * - i_s_bready
     - in
     - 1
     - Write response ready
   * - o_s_bid
     - out
     - ID_W
     - Write response ID
   * - o_s_bresp
     - out
     - 2
     - Controller response, or SLVERR for a burst

.. list-table:: Upstream AXI4 slave, read
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - i_s_arvalid
     - in
     - 1
     - Read request valid
   * - o_s_arready
     - out
     - 1
     - Read request ready, registered and low during reset
   * - i_s_arid
     - in
     - ID_W
     - Read ID, passed on
   * - i_s_araddr
     - in
     - 48
     - Byte address, passed on
   * - i_s_arlen
     - in
     - 8
     - 0 for a normal request, any other value is a burst
   * - i_s_arsize
     - in
     - 3
     - Passed on
   * - i_s_arburst
     - in
     - 2
     - Passed on
   * - i_s_arlock
     - in
     - 1
     - Passed on
   * - i_s_arcache
     - in
     - 4
     - Passed on
   * - i_s_arprot
     - in
     - 3
     - Passed on
   * - i_s_arqos
     - in
     - 4
     - Passed on
   * - i_s_aruser
     - in
     - 4
     - Partition (low bits), passed on
   * - o_s_rvalid
     - out
     - 1
     - Read data valid
   * - i_s_rready
     - in
     - 1
     - Read data ready
   * - o_s_rid
     - out
     - ID_W
     - Read data ID
   * - o_s_rdata
     - out
     - 512
     - Read data, zero in a SLVERR burst response
   * - o_s_rresp
     - out
     - 2
     - Controller response, or SLVERR for a burst
   * - o_s_rlast
     - out
     - 1
     - Last beat of a response

.. list-table:: Credits
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - o_rd_credit
     - out
     - PARTS
     - Read credit pulse of partition p at bit p
   * - o_wr_credit
     - out
     - PARTS
     - Write credit pulse of partition p at bit p

.. list-table:: Downstream AXI4 master, write
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - o_m_awvalid
     - out
     - 1
     - Write request valid
   * - i_m_awready
     - in
     - 1
     - Write request ready
   * - o_m_awid
     - out
     - ID_W
     - Upstream AWID
   * - o_m_awaddr
     - out
     - 48
     - Upstream AWADDR
   * - o_m_awlen
     - out
     - 8
     - Upstream AWLEN, always 0
   * - o_m_awsize
     - out
     - 3
     - Upstream AWSIZE
   * - o_m_awburst
     - out
     - 2
     - Upstream AWBURST
   * - o_m_awlock
     - out
     - 1
     - Upstream AWLOCK
   * - o_m_awcache
     - out
     - 4
     - Upstream AWCACHE
   * - o_m_awprot
     - out
     - 3
     - Upstream AWPROT
   * - o_m_awqos
     - out
     - 4
     - Upstream AWQOS
   * - o_m_awuser
     - out
     - 4
     - Upstream AWUSER (the partition)
   * - o_m_wvalid
     - out
     - 1
     - Write beat valid
   * - i_m_wready
     - in
     - 1
     - Write beat ready
   * - o_m_wdata
     - out
     - 512
     - Beat data
   * - o_m_wstrb
     - out
     - 64
     - Byte strobes of the beat
   * - o_m_wlast
     - out
     - 1
     - Always 1
   * - i_m_bvalid
     - in
     - 1
     - Write response valid
   * - o_m_bready
     - out
     - 1
     - Write response ready, registered
   * - i_m_bid
     - in
     - ID_W
     - Write response ID
   * - i_m_bresp
     - in
     - 2
     - Write response, passed on unchanged

.. list-table:: Downstream AXI4 master, read
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - o_m_arvalid
     - out
     - 1
     - Read request valid
   * - i_m_arready
     - in
     - 1
     - Read request ready
   * - o_m_arid
     - out
     - ID_W
     - Upstream ARID
   * - o_m_araddr
     - out
     - 48
     - Upstream ARADDR
   * - o_m_arlen
     - out
     - 8
     - Upstream ARLEN, always 0
   * - o_m_arsize
     - out
     - 3
     - Upstream ARSIZE
   * - o_m_arburst
     - out
     - 2
     - Upstream ARBURST
   * - o_m_arlock
     - out
     - 1
     - Upstream ARLOCK
   * - o_m_arcache
     - out
     - 4
     - Upstream ARCACHE
   * - o_m_arprot
     - out
     - 3
     - Upstream ARPROT
   * - o_m_arqos
     - out
     - 4
     - Upstream ARQOS
   * - o_m_aruser
     - out
     - 4
     - Upstream ARUSER (the partition)
   * - i_m_rvalid
     - in
     - 1
     - Read data valid
   * - o_m_rready
     - out
     - 1
     - Read data ready, registered
   * - i_m_rid
     - in
     - ID_W
     - Read data ID
   * - i_m_rdata
     - in
     - 512
     - Read data
   * - i_m_rresp
     - in
     - 2
     - Read response, passed on unchanged
   * - i_m_rlast
     - in
     - 1
     - Last beat, always 1 for the requests the regulator sends

.. list-table:: APB4 slave
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Description
   * - i_apb_psel
     - in
     - 1
     - Select
   * - i_apb_penable
     - in
     - 1
     - Access phase
   * - i_apb_pwrite
     - in
     - 1
     - Write
   * - i_apb_paddr
     - in
     - 12
     - Byte address
   * - i_apb_pwdata
     - in
     - 32
     - Write data
   * - i_apb_pstrb
     - in
     - 4
     - Write byte strobes
   * - i_apb_pprot
     - in
     - 3
     - Ignored
   * - o_apb_pready
     - out
     - 1
     - Ready, equal to i_rst_n
   * - o_apb_prdata
     - out
     - 32
     - Read data
   * - o_apb_pslverr
     - out
     - 1
     - Error response

Transfers
---------

Every transfer the regulator sends is one beat. A request with AxLEN = 0 is a normal request. It
is forwarded with its ID, address, AxLEN, AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT, AxQOS and
AxUSER unchanged, and a narrow beat costs one beat like a full one. ``o_m_wlast`` is always 1. The
upstream WLAST is not used, because the regulator counts the beats of a write from AWLEN.

A request with AxLEN other than 0 is a burst. It never reaches the controller and is answered by
the regulator with SLVERR (see Bursts below).

Error responses of the controller (SLVERR or DECERR on R or B) are passed on unchanged.

Queues and acceptance
---------------------

Every partition has a read queue of READ_DEPTH entries and a write queue of WRITE_DEPTH entries,
and each queue issues strictly in order from its head. A request is written into its partition's
queue in its handshake cycle if the queue has room in that cycle, counting an entry that frees in
the same cycle. The entry is valid from the next cycle.

ARREADY, AWREADY and WREADY come from registers that are ANDed with ``i_rst_n``. ARREADY and AWREADY
are high unless a request is parked. Each address channel has a one-entry skid register for a
request whose queue is full in its handshake cycle. The request is parked there, and the channel's
ready is low from the next cycle on, so no other request of that channel is accepted, whatever its
partition. The parked request moves into its queue at the end of the first cycle in which an entry
of that queue frees, and the ready is high again from the following cycle. For example, with
READ_DEPTH = 4 and partition 3 holding four reads, a fifth read of partition 3 accepted in cycle 10
is parked, ARREADY is low from cycle 11, and if the head of partition 3 issues in cycle 14 the
parked read enters the queue at the end of cycle 14 and ARREADY is high in cycle 15.

A parked request counts as accepted when it enters its queue. Acceptance order is the order in
which requests enter the queues of a channel, and it equals the handshake order.

Write data
~~~~~~~~~~

W beats are taken in AW acceptance order, and a master may send a beat together with its AW or
one beat ahead of it. WREADY is high while some accepted write still waits for beats, and also while
no write waits and the one-beat early register is empty. A beat that is taken goes to the oldest
accepted write that still waits for beats. If none waits, it goes to the write that enters its
queue in the same cycle. If no write enters, it is an early beat. It is held in the early register,
WREADY falls, and the beat belongs to the next write that enters a queue. A second beat ahead of its
AW therefore waits. For example, a master that sends AW and W of one write together in cycle 5 with
no write waiting has both taken in cycle 5, and the write can issue in cycle 6.

A normal write takes one beat, which is stored with its strobes. A burst write takes AWLEN + 1
beats, which are dropped, and an early beat counts as its first. WLAST is ignored, so a beat count
that disagrees with AWLEN shifts the beats onto the following writes.

One case takes a cycle more. When a write enters a full queue in the cycle in which that queue's
head issues (only a master that ignores credits can do this), the new entry is the slot whose beat
is being read out. Its own beat, if it came with the AW or was the early beat, is written one cycle
later, and WREADY is low for that cycle. This applies to a normal write. The beats of a burst are
dropped, and WREADY stays high.

Eligibility
~~~~~~~~~~~

A read can issue from the cycle after it entered its queue, and a write from the cycle after its
last W beat was stored, which is the cycle after the later of its AW entering the queue and its
last beat being taken (one cycle later in the case above). A queue head is eligible when all of the following hold:

* it can issue by the rule above,
* its same-ID link is resolved (see Ordering),
* its ID hash is not blocked on its channel (the error slot holds a burst of that hash, or the
  hash has the maximum number of requests outstanding),
* the downstream can take an issue on that channel,
* for a burst, the channel's error slot is free.

When the head issues, the next entry of the queue can be eligible in the next cycle, so one
partition alone issues one request per cycle on each channel.

Credits
-------

After reset the master holds READ_DEPTH read credits and WRITE_DEPTH write credits for every
partition. When an entry of partition p's read queue frees, ``o_rd_credit[p]`` is high for exactly
one cycle, the cycle after the entry frees, and ``o_wr_credit[p]`` does the same for the write
queue. At most one entry per channel frees in a cycle, so pulses never merge.

An entry frees in these cycles:

* a read, in the cycle it issues,
* a write, in the cycle its AW issues, because its beat is read out of the beat buffer then,
* a burst, in the cycle the arbiter picks it for the error slot.

A master that sends a partition's request only while it holds a credit for it never has a request
parked, and then a partition that the regulator holds back never delays another partition. A master
that ignores credits is still served, but while its request is parked the whole channel waits for
that partition. A partition with a hard limit and MAX_RATE = 0 then blocks the channel until its
rate is raised.

Budgets
-------

Every partition p has a minimum bucket MINB[p], refilled by MIN_RATE[p], and a maximum bucket
MAXB[p], refilled by MAX_RATE[p], both capped at BURST[p]. A port bucket PORTB is refilled by
PORT_RATE and capped at 4 beats. Every bucket is floored at -2 beats.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Quantity
     - Format
     - Range
   * - Bucket level
     - 25-bit signed, 12 fraction bits (s12.12), beats
     - -2.0 to the cap
   * - Rate
     - 14-bit unsigned, 12 fraction bits (2.12), beats per cycle
     - 0 to 3.99976
   * - BURST
     - 12-bit unsigned, beats
     - 1 to 4095

In every cycle each bucket B with refill R and cap C is updated at the clock edge to

   B_next = min(C, max(-2.0, B + R - k))

where k is the number of beats charged to the bucket in that cycle. The sum is exact. A full bucket
of 4095 beats plus a refill of nearly 4 beats lies outside the 25-bit level range, and it must be
cut to the cap, never wrap. Every request that issues on AR or AW charges one beat
to both buckets of its partition and to the port bucket, and a burst picked for the error slot is
charged the same way. k is therefore 0, 1 or 2 (a read and a write in one cycle). The buckets keep
refilling and being charged while regulation is disabled. After reset every bucket is full: MINB and
MAXB at 64.0 (the reset BURST) and PORTB at 4.0.

For example, a partition with MIN_RATE = 0.5 (0x0800) that issues one read every cycle from a full
bucket loses half a beat per cycle, so MINB first falls below zero after 129 cycles, at -0.5.

A hard-limited partition issues only while MAXB is at or above zero, and each cycle charges it at
most 2 beats, so the floor never clips MAXB. Over any N cycles with constant MAX_RATE it
therefore issues at most BURST + 2 + N x MAX_RATE beats on both channels together.

Classes and arbitration
-----------------------

Each cycle every partition gets a class from the bucket levels registered at the start of the
cycle. Its class is the first row of the table whose condition holds:

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - Class
     - Condition
     - Issues
   * - NONE
     - HARD_LIMIT set and MAXB < 0
     - never
   * - 0
     - MINB >= 0
     - first, whatever the port bucket
   * - 1
     - MAXB >= 0
     - when no class 0 head of that channel is eligible, PORTB >= 0, and the other channel does
       not hold classes 1 and 2 (see below)
   * - 2
     - otherwise
     - when no class 0 or 1 head of that channel is eligible, PORTB >= 0, and the other channel
       does not hold classes 1 and 2

Because NONE is decided first, a hard-limited partition with MIN_RATE above MAX_RATE still keeps
its limit. With CTRL.ENABLE clear every partition is class 1 and PORTB is taken as non-negative.

AR and AW each have their own arbiter and round-robin pointer. Among the partitions whose head is
eligible, the arbiter takes the lowest class that may issue in this cycle and, within that class,
the first partition at or after the pointer, wrapping round. After a grant to partition p the
pointer becomes p + 1. There is at most one grant per channel per cycle, and a read and a write of
one partition may issue in the same cycle.

The port bucket ties the two channels together. Every issue on either channel charges it, and
classes 1 and 2 stop while it is below zero, so idle bandwidth beyond the guarantees is shared
across reads and writes. PORT_RATE is meant to be set to the beats per cycle that the controller
sustains. Its reset value of 2.0 is one beat per channel per cycle, which never stops anything.

Classes 1 and 2 of one channel are also held by the other channel. Every request in the AR and
AW output queues carries the class in which it was granted. A class 0 head is stalled when it
meets every condition of eligibility except room downstream (its output queue is full, or for AW
the W output queue has no room). In a cycle, classes 1 and 2 do not issue on one channel while
the other channel's output queue holds a request granted in class 0, or when a class 0 head of
the other channel was stalled in the cycle before. Class 0 still issues. Both terms come from
registers, so they add no depth in front of the arbiter.

The hold is needed because a controller that shares its bandwidth between the reads and writes it
holds would otherwise keep serving the other channel. For example, with partition V reading at
MIN_RATE 0.5, partition A writing at full demand, PORT_RATE 0.94 and a controller that takes 0.94
beats per cycle and alternates between pending reads and writes, the port bucket alone let A's
writes fill every other controller slot, and V got 0.47 beats per cycle. With the hold, A's
writes stop while V's read waits downstream, the controller drains its writes and takes V's
reads, and V gets 0.5. The price is port bandwidth: the held writes leave controller slots empty
while a class 0 read waits. The hold does not apply with CTRL.ENABLE clear.

MIN_RATE is guaranteed to a partition with demand as long as the sum of MIN_RATE over all
partitions is at most PORT_RATE and the controller sustains PORT_RATE.

Ordering
--------

Requests of one ID on one channel leave to the controller in acceptance order, and their responses
come back upstream in that order. Within a partition the queue keeps this order. Across
partitions, a request whose ID equals the ID of a held (not yet issued) request of another
partition on the same channel is linked to the youngest such request, and it is not eligible
until that request has issued. No link is made to a request that issues in the cycle of the
acceptance. The controller must keep the order of requests of one ID, as AXI requires.

Requests of different IDs are not ordered, and neither are a read and a write, even with the same
ID or address. The regulator does not compare addresses. A master that needs a write to be seen by
a later read, or one request to complete before another of a different ID, must wait for the
response of the first. The table below gives the outcome wherever two requests meet.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Same ID, same channel, any partitions
     - Sent and answered in acceptance order
   * - Same ID, read against write
     - Free
   * - Different IDs, any channel, same address or not
     - Free
   * - Different IDs with the same ID hash
     - Free. The hash blocks below may delay one behind the other, but nothing is promised
   * - Two partitions with eligible heads on one channel
     - Lowest class first, then round-robin
   * - Read and write of one partition in one cycle
     - Both may issue
   * - Responses of different IDs
     - In the order the controller returns them, except that the beats of one SLVERR read burst
       are never split

Outstanding counts are kept per channel for each 4-bit ID hash (the XOR of the ID's 4-bit
nibbles). A count rises when a request of that hash issues and falls when its response (the R beat
with RLAST, or the B) is taken from the controller. A hash with 255 requests outstanding on a
channel does not issue on it until one returns.

Bursts
------

A burst takes a queue entry like any request, so later requests of its ID link behind it, and a
burst write takes and drops its AWLEN + 1 W beats. It becomes eligible like a normal request (a
write once all its beats are in), is picked by its class and charged one beat, and then moves to
its channel's one-entry error slot, which frees its queue entry and gives a credit pulse. A second
burst on the same channel waits at its queue head while the slot is busy.

While the slot holds a burst, no request with its ID hash issues on that channel. Requests of other
hashes and other partitions keep issuing. Once the hash has nothing outstanding on that channel,
the regulator returns the error response:

* for a read, ARLEN + 1 beats with RRESP SLVERR, RDATA zero, RID the burst's ID and RLAST on the
  last beat, back to back with no other R beat between them,
* for a write, one B with BRESP SLVERR and the burst's ID.

The response follows every response of the burst's hash that was already taken from the controller,
and the slot frees when its last beat (or the B) has been passed on towards the master. The SLVERR
therefore comes after every earlier request of its ID and before every later one.

When a burst enters its error slot, ERR_COUNT is incremented. If ERR_STATUS.ERROR is clear, it is
set, and ERR_ADDR, ERR_ID and ERR_STATUS.WRITE record the burst. When a read burst and a write
burst enter their slots in the same cycle, the read is recorded. ``o_irq`` is ERR_STATUS.ERROR AND
IRQ_ENABLE.ERROR outside reset.

Register writes during traffic
------------------------------

A write to MIN_RATE, MAX_RATE, BURST or PORT_RATE at the end of an APB access phase (clock edge e)
is used from the bucket update at edge e+1 on. A bucket above a new BURST is cut to it by that same
update, through the formula above. A write to CTRL.ENABLE or LIMIT.HARD_LIMIT changes the classes
from the cycle after edge e. Traffic is not stopped for any of these writes.

Software can change MIN_RATE and MAX_RATE in either order. Lowering MAX_RATE below MIN_RATE on a
hard-limited partition leaves it limited by MAX_RATE, because class NONE is decided before class 0.

Latency
-------

The figures hold for an idle regulator whose partition may issue, with the controller ready.
Cycle 0 is the cycle of the handshake.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - First cycle with the request at the controller port
   * - AR handshake in cycle 0
     - ``o_m_arvalid`` high in cycle 2
   * - Later of the AW and W handshakes in cycle 0, W with, before or after its AW
     - ``o_m_awvalid`` high in cycle 2
   * - AW issued
     - ``o_m_wvalid`` high one cycle after ``o_m_awvalid`` rises, or later

W beats are sent in AW issue order, and a beat may reach the controller before, with or after its
AW handshake there, as AXI allows.

Reset
-----

Reset drops every held and outstanding request, the skid registers, the error slots and the
outstanding counts, and restores every credit. It must therefore be applied together with the AXI
peers. The registers return to their reset values and the buckets start full.

While ``i_rst_n`` is low, ARREADY, AWREADY, WREADY, PREADY, every valid towards a peer
(``o_m_arvalid``, ``o_m_awvalid``, ``o_m_wvalid``, ``o_s_rvalid``, ``o_s_bvalid``), the credit
pulses and ``o_irq`` are low, including the first cycle of reset, because each is a register ANDed
with ``i_rst_n``. Nothing is taken on the reset edge, and a credit freed in the cycle before the
reset is not pulsed, because the reset restores every credit.

In the first cycle after reset ARREADY and AWREADY are high, so a request presented then is
accepted in that cycle. WREADY is high too, so a write and its beat can be taken in that cycle. The first downstream request
can appear two cycles after reset at the earliest.
