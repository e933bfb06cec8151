Write-back buffer
-----------------

The write-back buffer (``crl_wbb``) holds lines on their way to memory until memory has acknowledged them. It has 16 entries, and each entry holds a dirty victim, the bytes of a noalloc write or the write bytes of a failed fill, with its line, its partition and its strobes. The line data sits in a 16 x 512 ``crl_ram_1r1w`` with bit enables. Entries drain oldest first, and a line never has two writes in flight. While an entry holds its data, the tag pipeline can read it for a request that hits it, merge a partial write into it or cancel it for a full-line write that overtakes it.

The unit is split into four modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``crl_wbb``
     - Command decode, data RAM and its write registers, strobes, status towards the tag pipeline
   * - ``crl_wbb_entries``
     - Entry states, lines and partitions, age order, blocking of later entries of a line, allocation and the free entry, partition caps, the entries of the maintenance walk, wake-ups
   * - ``crl_wbb_drain``
     - Drain pick, launch into the AW and W registers, write responses and write errors
   * - ``crl_wbb_read_queue``
     - Read hits on their way to the responses

Entries
~~~~~~~

An entry is free, reserved, holding data or sent.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - FREE
     - Unused. Its line and partition are written in every cycle and mean nothing.
   * - RESERVED
     - Allocated for a victim whose data the bank has not sent yet
   * - DATA
     - Holds its data and waits for the drain. Reads, merges and cancels act on it.
   * - SENT
     - AW and W issued, waiting for B. Reads still act on it.

The tag pipeline allocates at most one entry per cycle from T3. A victim allocation reserves the entry and the bank sends the line later, while a noalloc write allocates straight into DATA with its own bytes. A write-through of a failed fill takes the free entry only in a cycle where T3 neither allocates nor writes data, and only below its partition's cap. Every command is applied at the end of its cycle, and the data RAM is written one cycle later from registers.

Each entry keeps an age row, so the drain can find the oldest entry that is ready. An entry whose line still has an older entry in the buffer is blocked until the write response of that older entry, or until it is cancelled.

Free entry
~~~~~~~~~~

``o_free_index`` is the lowest free entry that is not hidden. An entry freed in the cycle of a read hit on it stays hidden for one cycle, until its data has been read, and the entry held for the walk is never handed out. ``o_free_any`` says whether such an entry exists.

Both outputs come straight from registers, because T3 needs them early. We prepare them one cycle ahead. An entry that is free and not held stays free in the next cycle, unless T3 allocates it, and only the current free entry can be allocated. So we find the lowest of those entries twice, once with the current free entry and once without it. Three more entries can join them: the entry of a write response (unless a read hit waits on it or the walk holds it), the entry that T3 cancels and the held entry when the walk gives it back. Their positions are known early, so we compare them with the two candidates early too, and the late T3 command only enables them and selects the lowest.

For example, with entries 2 and 5 free, ``o_free_index`` is 2. Suppose entry 1 gets its write response in the same cycle as T3 allocates entry 2. Entry 1 then wins over entry 5, which was the lowest free entry without entry 2, and ``o_free_index`` is 1 in the next cycle. If T3 had read entry 1 in that cycle instead of allocating, entry 1 would stay hidden and ``o_free_index`` would stay 2.

Partition caps and the walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~

No partition holds more than 12 entries. ``o_part_ok[p]`` is set while some entry is free and partition p is below its cap. The count of a partition takes an allocation one cycle late, and the cap is compared one cycle ahead with and without that allocation, so T3 sees the count of every earlier allocation.

The walk of the maintenance engine holds at most four entries, its write-backs and its held entry together. A walk write-back refused an entry claims the next entry to be freed by a write response, and that entry is then held for it. The rules of the claim are given in Maintenance engine, under WBB entries of the walk. The walk's room flag (``o_walk_wbb.room``) is a register as well. We count the walk entries one cycle ahead, compare the count for each change that the write response and T3 can make, and T3's walk write-back or cancel only selects the result.

Drain and write responses
~~~~~~~~~~~~~~~~~~~~~~~~~

The drain picks the oldest entry in DATA that is not blocked and whose RAM write is not pending. It reads the entry from the RAM in a cycle where no read hit needs the port and the AW and W registers can take a new write, and it loads AW and W from the RAM output one cycle later. A T3 command on the picked entry in the same cycle wins, and the entry is picked again later. AWID is the entry index and AWUSER is the entry's partition.

The partition is the one the entry was allocated for. A victim write-back, including one made by maintenance, carries the partition that owned the line, and a noalloc write or a write-through carries the partition that the request allocated for.

BREADY is high in every cycle after reset. A write response frees its entry and unblocks the later entries of its line. A response other than OKAY is passed on to the error registers with the entry's line.

Read hits
~~~~~~~~~

A read hit reads the RAM in the cycle after its command, before a later merge can reach the entry, and its line enters a four-entry queue towards the responses one cycle later. The queue counts every read already accepted, so it shows full early. While it is full, every entry shows its full flag low and read hits replay, and they are all woken when it drains.

Assertions
~~~~~~~~~~

Each module checks its own part:

* ``crl_wbb`` checks that a read hit never meets a pending RAM write of its entry, that the pending and all-strobes flags match the RAM write register and the strobes, and that the free one-hot matches the free index.
* ``crl_wbb_entries`` checks the free entry registers against a free mask built by the plain rule, the held entry and the walk limit, the partition caps, the state of every entry that a command or a victim names, and that no line has more than two live entries or two sent ones.
* ``crl_wbb_drain`` checks that AW and W hold until ready, that a write response names a sent entry and an ID below 16, that at most one entry is picked, and that no line has two writes between AW and B.
* ``crl_wbb_read_queue`` checks that the read data holds until ready and that the queue never overflows.

The unit has no testbench of its own. The top-level tests and the random soak cover it.
