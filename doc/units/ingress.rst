Ingress
-------

The ingress unit (``crl_ingress``) is where upstream requests enter the slice. It accepts AR and AW transfers behind registered readies and takes them into a shared 32-entry request table, keeps the write data of each entry in a small RAM, and hands one entry per granted cycle to the tag pipeline. An entry stays in the table until the tag pipeline reports a final outcome for it at T3. Until then it is either queued, in the pipeline or asleep after a replay, so the table is also where replayed requests wait.

The unit is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``crl_ingress``
     - Connects the parts below, and holds the write data RAM
   * - ``crl_ingress_accept``
     - Registered readies, the skid registers and the choice of the channel that enters the table
   * - ``crl_ingress_table``
     - Request table, age matrices, partition counts, same-line dependencies and the registered T3 result
   * - ``crl_ingress_wait``
     - Wait kind of every replayed entry, the registered wake events and the wake decision
   * - ``crl_ingress_issue``
     - Partition requests, the arbiter, the oldest-entry pick and the issue register
   * - ``crl_ingress_write_queue``
     - Accepted writes in AW order, matched to W beats and answered on B
   * - ``crl_ingress_wake``
     - One capacity wake class (instantiated for MSHR_ANY and WBB_ANY)
   * - ``crl_wrr_arbiter``
     - Weighted round-robin over the 16 partitions

Acceptance
~~~~~~~~~~

ARREADY and AWREADY are registers, and the port sees them ANDed with ``i_rst_n``. The AND matters in the cycle in which reset first goes low. The ready register still holds its old value then, and without the AND a request could be handshaken on the edge that resets the slice and be lost. WREADY is made from the write queue pointers, the init-done flag and ``i_rst_n`` only. No upstream input therefore reaches an upstream output in the same cycle.

Each address channel has a one-entry skid register. In every cycle the request of a channel is the one in its skid register if there is one, and otherwise the one being handshaken. Both requests go to the table, and one of them enters in that cycle:

* A read needs ``i_tracker_part_ok`` for its partition (AxUSER[3:0]) and a request table entry for that partition.
* A write needs a request table entry for its partition and room in the write queue (32 writes between entering the table and their B).
* A burst with AxLEN other than zero takes no table entry. A read burst still takes a read tracker entry with the error flag set, and the response unit answers it with AxLEN+1 SLVERR beats. A write burst only needs room in the write queue. All its W beats are absorbed, and it gets one SLVERR B in its place among the writes.

When both requests fit they enter in turn, and when only one fits it enters, so a request held up by its own partition never blocks the other channel. A handshaken request that does not enter is written into its skid register, and the ready register is loaded with the inverse of the next skid valid bit. The ready is therefore low from the cycle after the handshake until the cycle after the parked request enters. A request that enters in its handshake cycle passes the skid register by, which keeps the hit latency at 9 cycles and the acceptance rate at one request per cycle.

Say both channels present a request to a partition with room in every cycle. In cycle 1 both are handshaken, the read enters and the write is parked. In cycle 2 AWREADY is low, the parked write enters, and the next read is parked. In cycle 3 the parked read enters and the next write is parked, and so on. One request enters the table in every cycle, and each channel is ready every other cycle.

The ready registers load only after ``i_init_done``, so they rise in the cycle after the init walk ends. Nothing enters the table while reset is asserted or before the walk has ended.

Every read that enters, including an error burst, drives ``o_tracker_alloc_valid`` with its ID, partition, error flag and AxLEN, and the entry keeps ``i_tracker_free_index`` as its tracker. A write enters the write queue in the same cycle as the table, so WREADY is never given for an AW that waits in its skid register.

The per-partition "may take" flags come from registers, and the room of the parked and of the presented request of each channel is checked apart, so the port inputs meet the skid mux only at the end. The same holds for AxLEN, which decides whether a taken request also takes a table entry. How the table keeps the channel choice away from its payload registers is described under Request table.

Request table
~~~~~~~~~~~~~

The table has 32 entries shared by the 16 partitions. A partition may take an entry if it holds none, or if the free entries outnumber the partitions that hold none. For example, with 20 entries free and 16 partitions empty, a partition that already holds an entry can take another, but with 16 free and 16 empty it must wait, because the 16 free entries are kept for the empty partitions. The counts are taken from registered state, so an entry freed in a cycle can be taken from the next cycle on.

We don't count the empty partitions in every cycle. A spare register holds the free entries minus the empty partitions (16 after reset) and moves by at most one per cycle. A new entry takes a spare one unless its partition was empty, and a freed entry becomes spare unless it leaves its partition empty. A partition may take an entry when it is empty or when the spare count is not zero.

The spare register is kept as a 16-bit thermometer code, with bit k set while the count is above k, so a step is a shift. The next count is worked out for the parked and the presented request of each channel, from partitions decoded before the skid mux, and for no new entry. All three are registered, and in the next cycle the registered slot choice selects the count of the cycle. The partition count registers likewise take a new entry one cycle late, from its registered partition, and the counts seen in a cycle add it back. The acceptance therefore loads only registers and reaches no adder. For example, a read that enters partition 3 in cycle 10, while partition 3 is empty, leaves partition 3's count register at zero in cycle 11, but the count seen in cycle 11 is one and partition 3 is no longer empty.

Each entry holds the issue fields of its request (``issue_op_t``), a one-hot copy of its partition and the state bits below. Queues per partition are not stored as lists. Instead an age matrix records, for every pair of entries, which one is older, and the oldest member of any subset of entries is found with one AND-OR per entry. A second matrix holds the same order restricted to pairs of one partition. It gives the oldest eligible entry of every partition at once, in parallel with the arbiter, which keeps the age compare off the issue path. The global matrix serves the capacity wakes, which pick the oldest waiter across partitions.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - valid
     - The entry holds a request
   * - data
     - The write data has arrived (set at acceptance for a read)
   * - tail
     - The entry is the youngest in the table for its line
   * - dependency
     - The entry waits for the entry named by its dependency index to finish
   * - in pipeline
     - The entry was issued and its T3 result has not been applied yet
   * - wait kind, wait index
     - The event a replayed entry sleeps on (WAIT_NONE when awake)

An entry is eligible when it is valid, has its data, has no dependency, is not in the pipeline and is awake. The eligible bit of every entry is a register of its own, loaded from the next state together with the issue pick of the cycle, so the issue path starts from one register per entry. A second flag holds all of these but the pipeline bit. The eligible bit is registered once more in the column of the entry's partition (``part_eligible_r``, 32 x 16 bits with at most one bit set in a row), and the partition requests are taken from that copy. The eligible register itself then only feeds the age compare, so neither register has to drive both the 16 partition requests and the 32 rows of the compare.

The acceptance depends on the address channel inputs, which arrive late in the cycle, so it must not reach the hundreds of payload and age registers of every entry. The fields of the new entry (``issue_op_t``, the partition copy and its row of the partition age matrix) are therefore built for an AR and for an AW in every cycle and loaded into two stage registers, and the acceptance only loads a one-hot register that names the new entry and a bit that names its channel. In the next cycle the staged fields are written into the entry. The hazard compare, the partition counts, the capacity wakes and the write list for maintenance see the entry through a view that takes the staged fields for the entry named by the one-hot register. The issue works differently, as described under Issue, so that a read that enters in cycle c can still issue in cycle c+1 without the channel bit on its path. The row and column of the global age matrix only depend on the valid bits and are written directly. The staged row may still name an entry that was freed in the meantime, so the columns of free entries are cleared after the staged row is written.

The control bits follow the same rule. The next valid, data, dependency, wait and issue-eligibility bits of every entry are first worked out as if nothing were accepted, and the tail bits and the spare count step are prepared once for an AR and once for an AW, so the slot choice only selects the result for the lowest free entry. The same-line hazard is compared for both channels, and for the parked and the presented request of each channel, so the skid mux and the slot choice come after the compare.

Everything that asks which partition an entry belongs to uses the one-hot copy, written with the entry's other fields. The request of partition p to the arbiter is the OR of the eligible entries whose copy has bit p set, and the same AND-OR gives the partition flags that the capacity wakes look at. This keeps the issue path free of any logic that indexes a vector with a field of each entry in turn, which would build a chain through all 32 entries.

Write data and B
~~~~~~~~~~~~~~~~

Each entry owns one line of a 32 x 576 RAM (``write_line_t``, data and strobes). The write queue keeps the writes in the order they entered the table, which is the AW order, and WREADY is high only while a write in the queue waits for its data. Because W beats arrive in AW order, the head of the queue names the table entry that the next beat belongs to. The beat is written whole into that entry's line, and the entry's ``full_line`` and ``no_strobe`` flags are set from the strobes.

Writes are posted. A B with OKAY is sent, in acceptance order, as soon as the AW and its W beat are both in the slice. The B does not wait for the write to pass the tag pipeline, because every later request to that line is ordered behind it by the hazard check.

The tag pipeline reads the data of the entry in T2 through ``i_wdata_rd_en`` and ``i_wdata_rd_entry``, and ``o_wdata`` holds the line in the next cycle.

Same-line hazards
~~~~~~~~~~~~~~~~~

A new request compares its line with every valid entry that has the tail bit set. At most one entry of a line has it, so at most one matches. The new request records that entry as its dependency, takes over the tail bit, and cannot issue until the older entry finishes. The requests to one line therefore form a chain in acceptance order, and each one waits only for the one before it.

Say a write to line A is accepted into entry 3, and a read of A follows into entry 9 and another write of A into entry 12. Entry 9 depends on 3 and entry 12 on 9. When entry 3 finishes, 9 is released, and 12 stays blocked until 9 finishes, whatever the partitions of the three requests.

Two cases need care. A request accepted in the cycle right after the older one already sees the older entry in the table, since the table is registered. A request accepted in the cycle where the older entry is being freed must not match it, because that entry releases its dependents in the same cycle and would never release a new one. The compare therefore leaves out the entry that is finishing.

Issue
~~~~~

A weighted round-robin arbiter picks one partition among those with an eligible entry, and that partition's oldest eligible entry issues. A partition keeps the grant for as many consecutive issues as its weight (``weight`` in the configuration, where 0 counts as 1), as long as it stays eligible. After that, or as soon as it has nothing eligible, the grant moves to the next eligible partition in index order. With weights 3, 1, 0 and 2 on partitions 0 to 3, all busy, the issue pattern is 0, 0, 0, 1, 2, 3, 3 and then repeats. After reset the turn starts at partition 0, so with all four busy from the first issue the pattern begins with partition 0.

An entry is issued only in a cycle where ``i_grant`` is high. The chosen fields go into the issue register, so ``o_issue_valid`` and ``o_issue_op`` are valid for exactly one cycle, the cycle after the grant. The arbiter only advances when an entry is actually issued.

The whole issue decision fits in the grant cycle. From the partition copy of the eligible registers it runs through the partition requests, the arbiter, the pick (the oldest eligible entry of a partition whose grant bit matches its one-hot copy) and a 33-way AND-OR of the entry fields into the issue register. The arbiter holds its current partition one-hot and finds the first requester above it and the first requester overall side by side with flat priority masks, so it contains no adder or decoder on the request path and the wrap only selects between the two.

The 33rd candidate is a read that entered the table in the cycle before, whose fields are still in the stage register. Only a read can be eligible in that cycle, because a write waits for its data, so the issue takes the fields, the partition copy and the age row from the read's stage register and never looks at the channel bit. The eligible bit of such a read is held in a register of its own, apart from the entry bits, and the candidate is younger than every entry. The issue therefore reads only entry and stage registers, with no per-entry mux between the stage and the entry fields in front of the arbiter. For example, a read that enters entry 5 in cycle 10 is picked in cycle 11 from the read stage register, and from cycle 12 on its fields come from entry 5.

T3 results and replay
~~~~~~~~~~~~~~~~~~~~~

The T3 result arrives on ``i_result_valid`` and ``i_result`` three cycles after ``o_issue_valid``, which is the op's T0 cycle, and so four cycles after the grant. For example, an entry picked in grant cycle 10 is at T0 in cycle 11 and its result arrives in cycle 14. We register it, together with every wake vector of the same cycle, and apply both one cycle later. This keeps the late T3 outputs away from the wake and age logic, and it gives the rule that a wake event in the cycle of a replay also applies to that replay for free. The wait unit takes the replayed entry, wait kind and index from registers of its own, loaded only in cycles with a result, so they are not merged with the result register that the table decodes for its entries. An entry that replays with WAIT_NONE in cycle c can issue again in cycle c + 2.

A done result frees the entry, returns it to its partition's count and clears the dependency of the entry that waits for it. A replay clears the in-pipeline bit and puts the entry to sleep on the named event:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Wait kind
     - Woken by
   * - NONE
     - Nothing to wait for, the entry is eligible again at once
   * - MSHR_IDX
     - Bit ``wait_index`` of ``i_mshr_freed``
   * - WBB_IDX
     - Bit ``wait_index`` of ``i_wbb_wake``
   * - FILL_IDX
     - Bit ``wait_index`` of ``i_fill_freed``
   * - FILL_ANY
     - Any bit of ``i_fill_freed`` or ``i_mshr_freed``
   * - BANK
     - Bit ``wait_index`` of ``i_bank_freed``
   * - MSHR_ANY
     - A capacity wake from ``i_mshr_freed``, allowed by ``i_mshr_demand_ok``
   * - WBB_ANY
     - A capacity wake from ``i_wbb_freed``, allowed by ``i_wbb_part_ok``

Every waiter on an index wakes when that index fires. The capacity kinds work differently, because waking every waiter for one freed MSHR would only make the others replay again and take issue slots from other partitions. Each set bit of the freed vector wakes one waiter, the oldest one whose partition's flag is high. If two bits are set in one cycle, the second wake is handed out in the next cycle. Owed wakes are dropped when no entry waits in that class, since a later replay sees the free resource in the unit status anyway.

A woken op may still fail to use the resource, for example when another op takes it first. To keep such a wake from being lost, the oldest allowed waiter of a class is also woken whenever no wake of that class was given in the previous 8 cycles.

Assertions
~~~~~~~~~~

The modules carry concurrent assertions for the invariants that the rest of the slice relies on:

* Only one of AR and AW enters the table per cycle, and neither ready is high before the init walk finishes or while reset is asserted.
* A parked request holds its channel's ready low and stays unchanged until it enters the table. Every handshake enters the table exactly once, checked by counting handshakes against entries for each channel.
* The partition counts add up to the number of valid entries, a new entry never lands on a valid one or in a partition that may not take it, and the spare count equals the free entries minus the empty partitions (which also means it never goes below zero).
* The one-hot partition copy of every valid entry matches its partition field.
* At most one entry of a line has the tail bit, and every dependency names a valid, older entry of the same line.
* The eligible register matches the state bits it is made from, its partition copy matches the eligible bit and the partition copy of the entry, and a picked entry is eligible. A staged candidate is a read, and its entry's own eligible bit is clear.
* Every T3 result names a valid entry that is in the pipeline, and a done entry has no dependency. A free entry is never asleep, so a new entry starts awake without a wake term of its own.
* The issue register is loaded only after a grant, and a write data read names an issued entry whose data has arrived.
* B is held stable while BREADY is low, and WLAST matches the last beat of each burst.
* ``i_mshr_freed`` has at most one bit set per cycle.

Unit testbench
~~~~~~~~~~~~~~

``dv/unit/ingress`` holds a short random testbench that runs under Verilator with assertions on (``make -C dv/unit/ingress test``). It drives AR, AW and W with random backpressure over six lines and four partitions, with some error bursts, for a quarter of the run at a light load and then at a heavy one, and models the tag pipeline as a four-cycle delay that replays 40% of its ops with random wait kinds while the wake vectors fire at random. It follows every handshake to the cycle its request enters the table, and checks that at most one request per channel is held at the port, that a channel with a parked request is not ready, and that requests both passed the skid registers by and waited in them during the run. It checks the tracker allocation against the AR, the issued fields against the accepted requests, the write data seen at T3, B order and responses, that no two ops of one line are in the pipeline together, that the ops of a line finish in the order they entered the table, and that an entry asleep on an index event issues only after that event. At the end every request must have finished and the table must be empty. The capacity wake order is not checked by this testbench.

The same ``test`` target also runs a directed testbench of the partition arbiter alone (``tb_wrr_arbiter.sv``). It first checks the example of weights 3, 1, 0 and 2 above from reset, four rounds of the pattern, and then compares every grant of 20,000 cycles of random requests, issues, weights and resets with a model of the rule in the Issue section. The issue share inside the full ingress is still not checked.
