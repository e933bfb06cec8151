Bandwidth regulator registers
=============================

Software sets the rates and limits of the regulator and reads its levels, counters and error
record through an APB4 slave with a 12-bit byte address and 32-bit data. Every register is one
aligned 32-bit word, and address bits 1:0 are ignored. PPROT is ignored.

PREADY equals ``i_rst_n``, so every transfer completes in its access phase with no wait state from
the first cycle after reset. The APB master is reset with the regulator, and the setup phase of a
transfer falls in the first cycle after reset or later. A write takes effect at the end of its
access phase, and a read returns the value held in the setup phase. PSTRB is honoured on writable
registers, so a byte lane whose strobe is clear keeps its value. Reserved bits read as zero.

PSLVERR is returned in two cases:

* the address is unmapped or reserved, and a read then returns zero,
* a write names a read-only register, and the write is ignored.

Counters are 32 bits wide and wrap. Any write to a counter clears it, whatever its data and
strobes. When a counter would increment in the cycle of a clearing write, the clear wins and the
increment is lost.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Offsets
     - Contents
   * - 0x000 to 0x034
     - Global registers
   * - 0x038 to 0x0FF
     - Unmapped
   * - 0x100 + 0x40 x p
     - Registers of partition p, for p below PARTS
   * - 0x100 + 0x40 x PARTS and above
     - Unmapped

With the default 16 partitions the partition registers fill 0x100 to 0x4FF, and 0x500 to 0xFFF is
unmapped.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 14 53

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4D42_5247
     - Identifies the block (ASCII "MBRG")
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - Release, major in bits 31:16 and minor in bits 15:0 (1.0)
   * - 0x008
     - CTRL
     - RW
     - 0x0000_0001
     - Bit 0 ENABLE turns regulation on
   * - 0x00C
     - PORT_RATE
     - RW
     - 0x0000_2000
     - Bits 13:0, refill of the port bucket in beats per cycle (2.12, reset 2.0)
   * - 0x010
     - DEPTHS
     - RO
     - 0x0010_0404
     - Bits 7:0 READ_DEPTH, bits 15:8 WRITE_DEPTH, bits 23:16 PARTS (value with the default
       parameters)
   * - 0x014
     - PORT_LEVEL
     - RO
     - 0x0000_4000
     - Port bucket level, s12.12 sign-extended to 32 bits (reset 4.0)
   * - 0x020
     - ERR_STATUS
     - W1C
     - 0x0
     - Error record, see below
   * - 0x024
     - ERR_ADDR_LO
     - RO
     - 0x0
     - Bits 31:0 of the recorded burst's address
   * - 0x028
     - ERR_ADDR_HI
     - RO
     - 0x0
     - Bits 15:0 hold address bits 47:32 of the recorded burst
   * - 0x02C
     - ERR_ID
     - RO
     - 0x0
     - Bits ID_W-1:0 hold the ID of the recorded burst
   * - 0x030
     - ERR_COUNT
     - CNT
     - 0x0
     - Bursts answered with SLVERR by the regulator
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0x0
     - Bit 0 ERROR drives ERR_STATUS.ERROR onto ``o_irq``

Offsets 0x018 and 0x01C are reserved.

ERR_STATUS holds the first burst that the regulator answered since it was last cleared:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Bit
     - Field
     - Meaning
   * - 0
     - ERROR
     - Set when a burst enters an error slot while ERROR is clear. Sticky, and a write of 1
       clears it.
   * - 1
     - WRITE
     - The recorded burst was a write. Cleared together with ERROR.

ERR_ADDR_LO, ERR_ADDR_HI and ERR_ID are captured with ERROR and keep their values until the next
burst is recorded. A burst that enters its slot in the cycle of a write that clears ERROR is
counted in ERR_COUNT but not recorded, because ERROR was still set in that cycle.

Partition registers
-------------------

The registers of partition p start at 0x100 + 0x40 x p.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 14 53

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x00
     - MIN_RATE
     - RW
     - 0x0
     - Bits 13:0, refill of the minimum bucket in beats per cycle (2.12)
   * - +0x04
     - MAX_RATE
     - RW
     - 0x0000_2000
     - Bits 13:0, refill of the maximum bucket in beats per cycle (2.12, reset 2.0)
   * - +0x08
     - BURST
     - RW
     - 0x0000_0040
     - Bits 11:0, cap of both buckets in beats (reset 64). A written 0 is stored as 1.
   * - +0x0C
     - LIMIT
     - RW
     - 0x0
     - Bit 0 HARD_LIMIT keeps the partition at or below MAX_RATE
   * - +0x10
     - READ_BEATS
     - CNT
     - 0x0
     - Read requests charged, bursts included
   * - +0x14
     - WRITE_BEATS
     - CNT
     - 0x0
     - Write requests charged, bursts included
   * - +0x18
     - THROTTLED
     - CNT
     - 0x0
     - Cycles in which the regulator held the partition back, see below
   * - +0x1C
     - MIN_LEVEL
     - RO
     - 0x0004_0000
     - Minimum bucket level, s12.12 sign-extended (reset 64.0)
   * - +0x20
     - MAX_LEVEL
     - RO
     - 0x0004_0000
     - Maximum bucket level, s12.12 sign-extended (reset 64.0)
   * - +0x24 to +0x3C
     - reserved
     - none
     - none
     - PSLVERR

THROTTLED counts a cycle when the partition has an eligible head on at least one channel and that
channel's arbiter cannot issue it because of the partition's class. That is the case when the
class is NONE, or when it is 1 or 2 while regulation is enabled and either the port bucket is below
zero or the other channel holds classes 1 and 2 (see the Interface specification, section Classes
and arbitration).
A cycle counts once even when both channels are held back. A head that only loses the round-robin
to another partition of the same or a lower class is not counted.
