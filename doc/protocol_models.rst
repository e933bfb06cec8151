Protocol models
===============

Per-line ordering, MSHR merging, WBB hits and overtakes, fill handling and
replay make up the slice's protocol. We check it with two Murphi models in
``dv/protocol``, run by ``make model`` from the top level (or ``make all`` in
``dv/protocol``). Both use the smallest size at which requests collide: two
lines that map to one set of one way, so every miss evicts the other line, two
upstream IDs, two MSHRs, two WBB entries, one fill slot, a bank queue of two
requests and two targets per MSHR. A line has two bytes, and every byte holds
the number of the write that last wrote it (0 for the initial contents), so a
stale or lost write shows up as a wrong number.

Each run first accepts a short request stream, chosen freely from demand
reads, prefetch reads, full-line writes and partial writes (one byte) to
either line and either ID. At most one request of the stream may be
no-allocate (its requester may allocate no way). Without that a second MSHR
could never be busy, because the second miss always finds the only way
holding a pending fill.

Checks
------

Both models check the same properties.

============================== =================================================
property                       how it is checked
============================== =================================================
read data                      every demand read returns the bytes of the
                               latest write before it in acceptance order,
                               checked when its R beat leaves
per-ID order                   an R beat leaves only when every older read of
                               its ID has left
no lost or duplicated write    when everything is idle, the cache (data and
                               dirty bit) and memory equal the sequential
                               reference
MSHRs retire                   every MSHR, fill slot and WBB entry is free when
                               the run ends
deadlock freedom               Murphi liveness: from every reachable state a
                               state in which every request has completed is
                               reachable; at the larger size, deadlock
                               detection (see below)
unexpected messages            a victim read for an entry not reserved, a
                               marker for a free MSHR or a second one, data for
                               a tracker not waiting, an R beat for an MSHR not
                               waiting, a B for an entry not sent, a fill into
                               a way holding another line, and a memory read
                               of a line with a write in flight are errors
WBB and MSHR tables            at most one unsent and one sent WBB entry per
                               line, at most one MSHR per line, and (message
                               model) no write merged behind a read target
============================== =================================================

Rumur's liveness pass is far slower than its search, so each model also runs
at a larger size with liveness off and deadlock detection on instead. The
message model uses ``stuck`` (a state with no enabled rule that is not the end
of the run) and the pipeline model uses ``stuttering`` (a state whose only
move is an idle cycle). A finished run has a rule of its own so that it is not
taken for a deadlock. Every step of either model that is not a replay or a
wake-up moves the run forward, and the run is finite, so a request that
sleeps for ever ends in such a state.

Message model
-------------

``crl_messages.m`` treats the tag pipeline outcome as one atomic step and
gives every other unit its own table of messages:

- Ingress accepts in order and holds a request while an older request to its
  line is still in the request table. Any eligible request may issue, which
  covers every arbitration order across partitions.
- The T3 outcome follows the priority and wait kinds of the microarchitecture. A fill slot
  or MSHR match, a WBB match (read hit, partial merge and full-line overtake
  on data-holding entries only, a wait on a reserved entry), a tag hit and a
  miss each produce the unit requests of the microarchitecture.
- The MSHR takes targets until its fill beat, merges writes into its buffer
  under their strobes, and hands its line to a fill slot after the beat. The
  fill slot writes the bank after the allocation's marker and delivers the
  read targets.
- The WBB holds RESERVED, DATA and SENT entries, drains any data entry whose
  line has no write in flight, and frees an entry on B.
- The bank executes its in-order queue (victim read, data read, data write,
  marker) one request at a time, and fill writes compete for it.
- Memory answers reads and writes after any delay and performs a write before
  its B.
- Wake-ups follow the table of wait kinds. The re-wake of a capacity class is a
  step that may happen whenever a free entry and a waiter exist.

Pipeline model
--------------

``crl_pipeline.m`` fires one rule per clock cycle. The cycle takes T0 to T3
and the T4 write register, the tag RAM (one port) and state RAM (the way's
dirty bit), and the MSHR, WBB, fill slot and bank queue tables. Within the
cycle we apply, in this order, the T0 RAM reads, the T2 tag and unit
compares, stale marking and state forwarding from T4, the T3 decision and its
unit requests, the units' own transitions computed from the status at the
start of the cycle, the cycle's wake-ups, the T4 RAM write and the pipeline
shift. Each cycle also chooses freely which eligible request ingress issues
(or none), whether a memory R beat arrives, whether a B arrives, whether the
bank runs its oldest request or a fill write, and whether a capacity re-wake
fires.

The model holds exactly the pipeline rules of the microarchitecture:

- An op in T0 that reads the state RAM in the cycle of a T4 write to it gets
  an unknown word. At the end of every cycle the ops in T0 to T2 take the T4
  word, and T3 uses it in place of its own. T3 acting on an unknown word is
  an error.
- A tag write in T4 marks every op in T0 to T3 stale, and a stale op replays
  at T3 with wait kind NONE. A tag RAM read in the cycle of a tag write is an
  error, so the grant bubble is checked, not assumed.
- The grant is low in the T3 cycle of an op that missed in T2.
- T3 reads the status of the entry matched in T2 and replays with NONE when
  the entry was freed in between.
- A fill beat is not taken in a cycle in which T3 merges into its MSHR or in
  the cycle after a merge, and the WBB neither launches nor frees an entry
  that T3 acts on in the same cycle.
- The wake-ups of a cycle also reach the replay that T3 reports in it.

What the models leave out
-------------------------

- Error responses (an error fill, its internal invalidate op and a write
  error), maintenance operations, and therefore internal and maintenance ops
  at T0.
- Partitions, beyond a requester that may allocate no way: no occupancy
  limits, reservations, way masks, join or stash partitions, and a prefetch
  quota of one MSHR.
- Victim choice, RRPV and the predictor, since the set has one way.
- More than one set or bank. The marker routing by bank is therefore not
  exercised.
- AxLEN errors, writes with no strobe set, the upstream B channel (writes are
  posted and answered in acceptance order) and W data arriving after its AW.
- Request table and read tracker capacity (neither fills at this size).
- The 8-cycle timer of the capacity re-wake, which is a free choice in any
  cycle instead.
- In the message model the WBB drains its data entries in any order. In the
  pipeline model the lowest index drains first, a memory write and its B are
  one step, and the whole stream is accepted before the first cycle.

Findings
--------

Each fix is modelled behind a constant at the top of its model. Setting the
constant to ``false`` gives the rule as first planned, and ``make
counterexamples`` checks that each of these variants still fails with the
expected error.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - id
     - failing case (rule as first planned)
     - fix
   * - PM-1
     - The WBB match has priority over the tag hit, and a read may act on a
       SENT entry. A full-line write that overtakes a SENT entry of line X
       allocates X in the cache, but the SENT entry still holds the old
       line. A later read of X matches the WBB first and returns the old
       data. Both models find it (constant ``FIX_TAG_FIRST``).
     - T3 priority becomes stale, fill slot match, MSHR match, tag hit, WBB
       match, miss. A line in the cache is always newer than any WBB copy of
       it. When a line has a SENT entry and a newer unsent one, the WBB
       match names the unsent one.
   * - PM-2
     - A beat is taken when some fill slot is free, but the line moves into
       the slot two cycles later. Two beats taken in consecutive cycles both
       count the same free slot, and the second hand-over finds none. Both
       models find it (constant ``FIX_SLOT_AT_BEAT``).
     - Taking a beat reserves a fill slot for its MSHR, and a beat is taken
       only while an unreserved slot is free. The hand-over uses the
       reserved slot.
   * - PM-3
     - The candidate mask (ways without a pending fill) is formed at T2. When
       the last pending fill of an op's candidate ways frees at the end of
       its T2 cycle, T3 replays it with FILL_ANY, but the wake-up was given a
       cycle earlier and none follows. The request and every later request
       to its line hang. Found by the pipeline model (constant
       ``FIX_FILL_ANY_WAKE``).
     - A FILL_ANY replay reported in cycle c is also woken by an MSHR or fill
       slot freed in cycle c-1. Checking the mask again at T3 against the
       status of its own cycle would do as well.

Directed tests
--------------

Each finding becomes a top-level test. The expected values come from the
reference model.

PM-1, read after an overtake of a sent write-back
   Fill set S with dirty lines so that a miss in S evicts dirty line X (at
   this size: partial write X, then a read of line Y in S). Hold the
   downstream B of X's write-back for about 200 cycles, so the entry stays
   SENT. Send a full-line write of X with new data, then a demand read of X.
   The read must return the new data, and after B and a flush memory must
   hold the new data. A second form uses a requester that may allocate no
   way for the first write of X, which puts X straight into the WBB.

PM-2, two fill beats for one free fill slot
   Keep three fill slots busy: three read misses to bank 0 whose markers sit
   behind a long queue of partial-write hits in bank 0. Then return the
   downstream R beats of two further read misses in consecutive cycles. Both
   reads must return the memory data. The second beat waits (R ready low)
   until a slot is reserved for it, and no beat is lost.

PM-3, FILL_ANY replay when the last pending fill frees
   Give partition p a one-way mask, so that its misses in a set have one
   candidate way. Send a read miss to line A of set S from p and answer it.
   Send a read of line B of set S from p so that it reaches T2 in the cycle
   in which A's fill slot frees, with no other traffic. Because the exact
   cycle depends on the pipeline, sweep B's issue over 0 to 20 cycles after
   A's R beat. Every read of B must complete with the memory data within
   500 cycles.

Rules the writer had to decide
------------------------------

The plan left these open. The models use the rules below, and the RTL
follows them except where a bullet says otherwise.

- A marker that completes after its MSHR has handed over goes to the fill
  slot that came from that MSHR in that bank and still waits for its marker.
  Only then does it go to the MSHR of that index, which may already hold a
  new miss. Only allocating slots wait for a marker. An early form that also
  matched no-allocate slots took the marker away from a new miss, and the
  liveness check failed. The RTL takes a stricter rule that the models do not
  hold: an MSHR hands over to its fill slot only once its marker has
  completed, so a marker always belongs to the current allocation of its
  index. This only removes orders that the models allow.
- A prefetch never waits. Wherever a demand would replay on a resource or an
  entry (fill slot, MSHR or WBB match, no MSHR, over quota, no WBB entry for
  a dirty victim, full bank queue, no candidate way), the prefetch is
  acknowledged and dropped. It still replays when stale or when its matched
  entry was freed before T3.
- A write that merges into an allocating MSHR sets the way's dirty bit at its
  own T3, because the fill never passes the tag pipeline.
- A WBB read returns the entry's data as of its T3. A later merge, cancel or
  B of that entry must not take effect before the read has its data.
- Every state change of a WBB entry (data arrives, sent, freed) wakes its
  WBB_IDX waiters.
- A full-line overtake cancels the data entry only in a T3 that also
  allocates, and that T3 does not reuse the cancelled entry.
- A no-allocate full-line write that finds an unsent data entry of its line
  cancels it and takes a new entry with its own data. The RTL writes the
  whole line into the unsent entry instead, which leaves memory with the same
  bytes and keeps one unsent entry per line.
- The grant bubble is given for every op that missed in T2, whether or not
  it ends up writing a tag.
- A no-allocate request has no candidate way, so it never waits with
  FILL_ANY.

Results
-------

Figures are from an 8-core machine that was shared with other jobs (load
average about 16), with ``--pack-state off``. Each run has a time limit of
five minutes (``TIMEOUT`` in the makefile), and a time-out fails the run. The
four runs take about six minutes together, and ``make model`` with the
counterexample builds about eleven. Four requests with a no-allocate request
took 214 seconds (17.1 million states), too close to the limit, so the larger
message run leaves the no-allocate request out.

=================== ========================================== ============ ========
run                 size and checks                            states       seconds
=================== ========================================== ============ ========
messages_live       3 requests, liveness                       371,614      16
messages_safety     4 requests without no-allocate, stuck      4,372,855    85
                    deadlock detection
pipeline_live       3 requests without no-allocate, liveness   305,457      96
pipeline_safety     3 requests, stuttering deadlock detection  953,576      76
=================== ========================================== ============ ========

``make counterexamples`` also builds the pipeline model without state
forwarding, without the grant bubble and without stale marking, and the
message model with fill writes that do not wait for the marker. Each of them
must fail (a wrong image, a tag RAM read during a write, a wrong image, and a
marker that finds its MSHR and fill slot gone), which shows that the models
depend on each rule.
