Microarchitecture
=================

The slice is a 2 MiB, 16-way, set-associative cache with 64-byte lines on one 425 MHz clock. Requests
come in on the AXI4 slave, wait in the request table, and go one per cycle through a four-stage tag
pipeline. The pipeline decides every outcome and hands the data work to four data banks, the MSHR file
(48 miss registers and four fill slots) and the 16-entry write-back buffer (WBB). Read data goes back
through the response unit, which keeps reads of one ID in order. Fills never go through the tag
pipeline, because the tag of a missing line is written when its miss is allocated.

.. code-block:: text

                AXI4 slave (AR, AW, W)                              APB4
                       |                                              |
                 +-----v------+  issue   +------------+  config  +----v------+
                 |  ingress   |--------->|    tag     |<---------| registers |
                 | table, WRR |<-result--|  pipeline  |--stats-->|           |
                 +-----+------+          |  T0 .. T3  |          +-----------+
                       | B, trackers     +--+---+--+--+
                 +-----v------+  data       |   |  |
                 | responses  |<------------+   |  +------------+
                 |  (R)       |<--+       +-----v-----+   +-----v-----+
                 +------------+   |       |   MSHR    |   |    WBB    |--> AXI4 master AW, W, B
                                  +-------|  file and |   +-----^-----+
                                  |       | fill slots|<--+     | victims
                            +-----+-----+ +-----+-----+   |     |
                            |   data    |<------+ fill   +-----+
                            |   banks   |                 markers
                            +-----------+          AXI4 master AR, R

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - ingress
     - ``crl_ingress``
     - AR and AW acceptance behind registered readies and skid registers, 32-entry request table in
       per-partition queues, write data, B responses, same-line dependencies, weighted round-robin
       issue, replay waits
   * - tag pipeline
     - ``crl_tag_pipe``
     - init walk, tag and state RAMs, lookups, victim choice, outcome, occupancy and statistics,
       insertion predictor and join rules, feedback events
   * - MSHR file
     - ``crl_mshr_file``
     - misses with up to four targets, line buffer, memory reads, fill slots, error fills
   * - data banks
     - ``crl_data_banks``
     - four one-port banks with in-order queues, read-modify-write, fill writes, victim reads
   * - write-back buffer
     - ``crl_wbb``, ``crl_wbb_entries``, ``crl_wbb_drain``, ``crl_wbb_read_queue``
     - dirty victims and no-allocate writes to memory, read hits, merges, overtakes
   * - responses
     - ``crl_responses``
     - 128-entry read tracker with per-ID chains, response buffer, R channel
   * - registers
     - ``crl_regs``, ``crl_regs_config``, ``crl_regs_status``
     - APB4 register file: the access decode and read mux, the configuration with its write
       decode, and the counters with the error status

The pages of each unit are in ``doc/units``.

Addresses
---------

The line address is addr[47:6]. At full size the set index is addr[16:6] (2,048 sets), the tag is
addr[47:17] and the bank is the low two bits of the set. The 256 KiB layout build has 256 sets and a
34-bit tag from the same RTL. A bank RAM word is addressed by the set's upper bits and the way.

Pipeline timing
---------------

Ingress picks an entry in cycle c, in a cycle where the tag pipeline grants the next slot, and the op is
at T0 in cycle c+1. The grant comes from registered pipeline state only, so ingress never waits on a
combinational path from T3.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - T0
     - choose the op (internal invalidate first, then a maintenance op, then ingress), drive the tag,
       state and predictor read addresses
   * - T1
     - register the RAM outputs, start the MSHR and fill slot compares
   * - T2
     - 16-way tag compare, MSHR, fill-slot and WBB matches, candidate way mask, SRRIP victim and aged
       state word, insertion RRPV
   * - T3
     - check the T2 choice, outcome, MSHR and WBB requests, bank request, tag and state writes, counters
   * - T4
     - tag and state RAM writes from a registered write request

At 425 MHz T3 has room only for the outcome precedence, the resource checks and the command muxes.
Everything that can be worked out from the set's tag and state words is therefore done in T2 and
registered: the candidate mask, the victim way with its dirty, valid and reuse bits and owner, the aged
state word, the join-way mask and the insertion RRPV.

Every command from T3 is valid for that cycle only and is applied by its unit at the end of the cycle.
A unit never refuses a T3 command that its exported status allowed, and the status it exports is built
from registered state, so it shows every earlier T3 command. Where a unit would change an entry on its
own in the cycle T3 acts on it (the MSHR file taking a fill beat, the WBB launching a write), the T3
command goes first.

Hazards inside the pipeline
---------------------------

Requests to one line are serialized by ingress, so the pipeline never holds two ops of one line. Ops of
one set can overlap, though, and every change made at T3 must reach the younger ones.

The state RAM word of a set (RRPV, dirty and reuse bits of 16 ways) is forwarded. Every op carries its
set's word, and in every cycle the ops in T0, T1 and T2 of the set being written from the T4 register
take that word, so the word that T2 chooses from holds the changes of every op two or more ahead. We
never use a state RAM read made in the cycle of a write to the same word.

Tag writes are not forwarded. They happen only on allocation and invalidation, and an op of the same set
that is in the pipeline while one is pending is marked stale and replays. Because the tag RAM has one
port, a tag write takes the next T0 slot, so the grant is dropped in the T3 cycle of any op that may
write a tag.

Only the op directly ahead, which is in T3 while the younger op is in T2, is checked in T3, from
registered flags of that op. A tag write of the set makes the younger op stale. A state change of the
set is taken by every younger op that only writes the word, because the word of the op ahead holds
every change of the younger op's word, but an op that would allocate replays, because its victim and
ageing came from the older word. An occupancy change that moves a partition onto its maximum or
minimum, and a partition register write, replay an allocation whose T2 choice depended on them. A
matched MSHR, fill slot or WBB entry that has freed since T2, and a fill slot pending in T2 that has
freed when no victim was found, send the op round again at once, because their wake has already been
given. These replays are counted in PIPE_REPLAYS. They happen only for back-to-back ops of one set, a
partition at a limit or a register write, so the all-hit rate is unaffected and serialized traffic
sees plain SRRIP victims. The pipeline never stalls at T3.

Outcomes and replay
-------------------

T3 looks for the line in this order: fill slots, MSHRs, the tag array, the WBB. A line can sit in the
tag array and in a WBB entry that is already on its way to memory (after a full-line write overtook
that entry), and then the tag array holds the newer data.

An op that cannot finish keeps its request table entry and waits there for the event that blocked it.

.. list-table::
   :header-rows: 1

   * - wait
     - cause
     - woken by
   * - none
     - stale, a change by the op ahead that the T2 choice could not take, or its matched entry was
       freed between T2 and T3
     - at once
   * - MSHR, any
     - no MSHR it may allocate
     - one waiter per freed MSHR, oldest allowed first
   * - MSHR i
     - MSHR i refuses the merge
     - MSHR i freed, every waiter
   * - WBB, any
     - no WBB entry for a dirty victim
     - one waiter per freed entry, oldest allowed first
   * - WBB entry i
     - entry i has no data yet, is partial, or is already sent
     - any state change of entry i, every waiter
   * - fill slot i
     - the line is being filled
     - slot i freed, every waiter
   * - fill, any
     - every candidate way holds a pending fill
     - any fill slot or MSHR freed
   * - bank
     - the bank queue is full
     - an entry of that bank's queue freed

A wake event in the cycle of the replay also counts, because the T3 decision saw the status from before
the event. Capacity waits also wake the oldest allowed waiter when the resource shows room and no wake
of that class was given for eight cycles, so a wake that its op did not use is never lost.

Fill path
---------

A downstream R beat for MSHR m is taken when T3 is not merging into m in that cycle or the one
before, and only while a fill slot is free, which the beat then reserves for m. From that beat m
refuses merges. The fill is written into m's line buffer under the inverse of the strobes its write
targets merged, and two cycles later the line, its way and its read targets move to the reserved
slot, provided the bank marker of m's allocation has completed. The slot writes the bank, sends the
line to each read target and frees. A lookup that finds the line in a fill slot replays until the
slot is free.

A write that merges into a miss allocated by a prefetch sets the way's dirty bit at its own T3,
because the fill never passes the tag pipeline.

Every allocation sends a request with a marker to its bank, whether the victim is dirty, clean or
invalid. The marker completes only when every request queued to that bank before it has finished, so a
fill can never overtake an older queued hit on the way it replaces.

Write-back buffer
-----------------

An entry is free, reserved (waiting for its victim data from a bank), holding data, or sent (AW and W
issued, waiting for B). Read hits, merges and overtakes act only on entries that hold data, and reads
also on sent entries. Entries drain oldest first, and an entry whose line already has a write in flight
waits for that write's B. The entry is read from its RAM in the cycle of a read hit, so a later merge
cannot change the bytes that were returned.

T3's command reaches the WBB late in the cycle, so the WBB prepares what it can without it. The
next state of every entry is worked out for each way the command can act on it, and the command
only selects among the results. The free entry that T3 may take comes from registers: a cycle
ahead, the WBB finds the lowest free entry that is not held, once with the current free entry and
once without it, and T3's command only picks between them and the entries that a write response,
a cancel or the walk's release frees in the same cycle. The walk's room is registered the same way. The line and partition of every free entry are written in every cycle whether it
is taken or not, so the line of a free entry means nothing, and every reader looks only at entries
that are not free. The hold of an entry for the maintenance walk is settled from registers and the
write response, and an allocation in the same cycle only blocks it at the last gate.

RAMs
----

Every RAM sits behind ``crl_ram_1p`` (one port) or ``crl_ram_1r1w`` (one read and one write port with
bit enables). Read data appears in the cycle after the read. A read of the word written in the same
cycle returns unknown data in simulation, and the design never relies on it.

.. list-table::
   :header-rows: 1

   * - array
     - shape at full size
     - wrapper
   * - data bank (4)
     - 8,192 x 512
     - one port
   * - tag, per way (16)
     - 2,048 x 55
     - one port
   * - state
     - 2,048 x 64
     - 1R1W
   * - response buffer
     - 128 x 512
     - 1R1W
   * - request table write data
     - 32 x 576
     - 1R1W
   * - MSHR line buffer
     - 48 x 512
     - 1R1W, bit enables
   * - WBB data
     - 16 x 512
     - 1R1W, bit enables
