Responses
---------

The response unit (``crl_responses``) returns read data on the upstream R channel. Every accepted read holds one of 128 read tracker entries from acceptance to its last R beat, and each entry owns one 512-bit line of the response buffer (a 128 x 512 1R1W RAM), so a producer never waits for buffer space. Reads with the same AXI ID go out in acceptance order, while reads of different IDs go out as their data arrives. A hit can therefore pass an older miss of another ID, but never one of its own.

The unit is split into two modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``crl_responses``
     - Source arbitration, response buffer, buffer read stage, R register and skid buffer
   * - ``crl_read_tracker``
     - Tracker entries, ID chains, allocation limits, issue pick, chain state lookups for the sources

Tracker entries and ID chains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ingress allocates an entry when it accepts a read. It takes the entry at ``o_free_index`` (the lowest free one, found from the registered valid bits) and passes the ID, partition, error flag and AxLEN. When an older read with the same ID is still waiting to issue, the new entry links behind it. Otherwise the new entry is the head of its chain.

A new read finds the tail of its chain by comparing its ID with every valid entry that has neither issued nor been linked. At most one entry matches, so the match is used as a one-hot mask and never encoded to an index. The search runs in every cycle whether or not a read is allocated, so the allocation, which comes late from the AR handshake, meets it only at the last gates. If that tail issues its last beat in the same cycle, the new read becomes a head at once. The head bit of the new read is decided from the search alone, though, because the issue pick is too late in the cycle to reach it. A tail found in the search stops the new head bit, and a second group register (``tail_issued_r``) records that the tail issued in the same cycle and makes the new read a head through ``head_now`` in the next cycle, so readers see no difference. If the tail takes the bypass in that cycle, the new read still links behind it and takes the head from the bypass hand-over described below.

Only a chain head may issue. We hand the head on when the last beat of the old head has been issued into the R path, not when RREADY takes it, because the path after issue is in order. A chain of buffered hits on one ID therefore leaves at one beat per cycle.

An entry keeps the index of the read linked behind it (``next_r``) and the index of the read it follows (``prev_r``). When a head issues its last beat, the one-hot pick selects its ``next_r``. Its group sets one of the group registers, and its place in the group is decoded into a one-hot register of eight bits, so neither the issue index nor a 128-way decoder sits at the end of the issue path. That register is kept in four copies, each set only for its own quarter of the groups, so that no copy drives more than four groups at the start of the next issue path. A bypass has no one-hot pick in time, so for a bypass every entry compares its ``prev_r`` with the tracker index of the line of every source instead. Both hand-overs are applied a cycle late in the same way, with one register per group of eight entries (see below), so the hand-over decision does not wait for a fan-out to 128 head bits. The issue updates (``issued_r``, ``last_r``, ``beats_r``) are taken per entry from the one-hot pick, so no flag of the picked entry is reduced before they are written.

The bypass decision and the link of a new read are settled late in the cycle, too late to reach the head and issued bits of all 128 entries through a fan-out tree. We therefore apply them a cycle late. The entry of the offered line, the successor mask of the line of every source (see Read data) and the lowest free entry are registered in every cycle without waiting for the decision. The successor masks of the four bank lines are merged by the bank pick, which comes earlier than the decision. The decision loads one register per group of eight entries for each source, set for the groups that its successor mask touches, so it only gates 16 register inputs per source and never selects among the 128-bit masks. The new read's head bit also loads one register per group. A new read that links behind a tail taking the bypass in the same cycle gets its head through that register, as if it had found no tail. In the next cycle ``head_now`` and ``issued_now`` merge these registers into ``head_r`` and ``issued_r``, and every reader (issue pick, hand-over compares, chain tail and head lookup) uses the merged bits, so the behaviour is that of an immediate update. The merged bits are written back into ``head_r`` and ``issued_r`` at the end of that cycle.

The allocation limits below are also registered ahead. Because the allocation and the release come late in the cycle, every count and compare is worked out for each step it can take (up, down or none, and a net step of -2 to +2 for the free count against the unmet sum), and the events only select among the results. The allocation comes last, from the AR user bits through the ingress acceptance, so the flags and the unmet sum are worked out for both of its values and the allocation only selects one of the two. For the same reason the lowest free entry takes the ID, partition and beat count of the offered read in every cycle, whether or not it is allocated, and the allocation only reaches the control bits. A tail likewise takes the free index into ``next_r`` in every cycle, since ``next_r`` is read only once the entry is linked. The index of the tail found for a new read is registered once (``new_prev_r``) and written into the entry's ``prev_r`` a cycle later, and ``prev_now`` shows it in that cycle. Written into all 128 entries at once, the index loaded the tail search that synthesis shares with the encoder and that the new head bit waits for.

.. list-table:: Entry state
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``valid_r``
     - Entry holds a read, cleared when the last beat is taken on R
   * - ``head_r``
     - Entry heads its ID chain, not counting a hand-over, bypass or allocation of the previous cycle
   * - ``ready_r``
     - Data, prefetch completion or error state is present
   * - ``zero_r``, ``error_r``
     - Beats carry zero data, beats carry SLVERR
   * - ``issued_r``
     - Last beat has entered the R path, so the entry has left its chain, not counting a bypass of the previous cycle
   * - ``bypass_issued_r``, ``bypass_entry_r``
     - A bypass was taken in the previous cycle (one copy per group of eight entries), and its entry
   * - ``issue_head_r``, ``issue_member_r``
     - The group of the entry that takes over the head of a read whose last beat issued in the previous cycle, and the entry's place in the group (one copy per quarter of the groups)
   * - ``bypass_head_r``, ``bypass_next_r``
     - Per source, the groups of the entry that takes over the head of a line bypassed in the previous cycle, and the successor mask of the source's line
   * - ``new_head_r``, ``new_entry_r``
     - The read allocated in the previous cycle heads its chain (one copy per group), and the entry it took
   * - ``tail_issued_r``
     - The tail that the read allocated in the previous cycle found issued its last beat in that cycle (one copy per group)
   * - ``linked_r``, ``next_r``, ``prev_r``
     - A younger read of the same ID follows, its index, and the index of the read this one follows, not counting an allocation of the previous cycle
   * - ``new_prev_r``
     - The index of the tail that the read allocated in the previous cycle follows, shown through ``prev_now`` until it is in ``prev_r``
   * - ``beats_r``, ``last_r``
     - Beats still to issue after the current one (error bursts only), and whether that count is zero

Allocation limits
~~~~~~~~~~~~~~~~~

Entries are shared by the 16 partitions with a minimum of four each. ``o_part_ok[p]`` is set when partition p holds fewer than four entries, or when the free entries outnumber the sum over the other partitions q of max(0, 4 - held_q). For example, if partition 2 fills the tracker alone it stops at 128 - 15 x 4 = 68 entries, and the other 60 stay free for the minimums of the rest. ``o_part_ok`` is a register, so ARREADY in the ingress does not wait for the sum over 16 partitions. We load it with the rule applied to the counts of the next cycle, which already include the allocation and the release of the current one, so it holds exactly the value the rule gives for the registered counts. The sum itself is also kept in a register and moves by at most one per cycle. An entry freed in a cycle can be allocated from the next cycle on.

Read data
~~~~~~~~~

Data comes from the banks (hits), the fill slots (read targets of a fill) and the WBB (read hits on a buffered line). Each source is a valid/ready port carrying ``read_data_t``, and one line per cycle is taken over all three in round-robin order. The fill and WBB readies depend on the valid inputs. The bank ready is a register instead, because the fill and WBB valids come late in the cycle and would otherwise reach the result queues of all four banks. It is low only in the cycle after a fill or WBB line was offered and not taken, when that line comes before the banks in the round robin, and that line is then taken. A fill or WBB line that arrives in the same cycle as a bank line therefore loses that cycle to the bank and is taken in the next one, and an unloaded line of any source is still taken in the cycle it arrives. A fill with the error flag set makes its entry return SLVERR with zero data, and nothing is written to the buffer. A prefetch acknowledge from the tag pipeline makes its entry return one OKAY beat with zero data, also without a buffer write.

A line whose entry heads its chain goes straight to the R path (the bypass) when no buffer read is in flight and at most one beat is waiting in the path. An unloaded hit taken in cycle c is therefore valid on R in cycle c+1. Any other line is read back from the buffer at its tracker index when the entry issues.

The bypass decision is the tight path of the unit, so we keep the source pick and the bank pick out of it as far as we can. The data banks show the tracker index of the line of each of the four banks (``i_bank_trackers``) beside the picked line, and which bank was picked (``i_bank_picked``). The pick also selects the 512-bit line, so its select has a large fan-out and arrives too late for a lookup behind it. The tracker therefore runs six lookups in parallel, one per bank, one for the fill slots and one for the WBB, each giving the head bit, ID, partition and successor mask of its line. The bank pick and the source pick then only select among the six results. The entry whose data arrived, for the data, zero and error bits, is found in the same way from the six tracker indices rather than from the index in the picked line. The head bit is found by a one-hot compare of the tracker index with every entry rather than by a 128:1 mux, and the ID and partition are taken with the same one-hot mask. Every line without an error is written to the buffer, also when it takes the bypass, because the write enable then does not wait for the decision and a bypassed entry never reads its line back.

R path
~~~~~~

An eligible entry is a valid chain head with its data present that has beats left to issue. One eligible entry is picked per cycle in round-robin order over the 128 entries, starting after the entry picked last. The pick is a one-hot mask. The eligible entries after the last pick and all eligible entries are searched as one mask of 256 entries, the first part first, so the choice between the two is made per group of eight rather than per entry. We find the first group over groups of four groups, and the first entry in every group in parallel over its two halves, which keeps every OR chain short even where synthesis shares terms. The ID, partition and beat count of the picked entry are selected with the one-hot mask. The mask of entries after the pick, which starts the next search, is formed in the same way from the eligible mask itself, so it does not wait for the pick. If its data is in the buffer, the buffer is read in that cycle, and the next cycle the beat moves to the R register, or to a two-beat skid buffer behind it when the R register is busy. RVALID and the payload are held until RREADY.

The path holds at most three beats, counted from issue to the R handshake. Issue needs fewer than three, and a bypass also needs fewer than two and no buffer read in flight. The count is a register, so neither decision depends on RREADY, and with RREADY held high the unit still sends one beat per cycle. The next path count and skid count are worked out both with and without a pushed beat, and the bypass decision only selects one of them.

None of these changes adds a cycle. A line taken in cycle c is still valid on R in cycle c+1 (``unloaded_hit`` below), the unloaded read hit of the slice still takes 9 cycles from the AR handshake to RVALID, and an all-hit stream still gets one request per cycle (``test_perf`` in ``make test``, default build). The free skid entry is written in every cycle, so the enable of its 512 data bits comes from registers, and only the write pointer waits for the push.

Normal reads return one beat with RLAST set. An entry allocated with the error flag (an AxLEN other than zero) needs no data. It returns AxLEN+1 SLVERR beats with zero data and RLAST on the last, and it waits for its turn in its ID chain like any other read. Between its beats, other chains can issue.

Assertions
~~~~~~~~~~

The modules check that RVALID and the payload hold until RREADY, that the source inputs hold while waiting, that at most one source is taken per cycle, that the bank ready is low only in a cycle in which a fill or WBB line is taken, that exactly one bank is shown as picked with a line and that its tracker index is that of the line, that an allocation never lands on a valid entry or a partition without ``o_part_ok``, that the registered ``o_part_ok`` and the registered sum agree with the rule worked out from the counts, that at most one entry is the tail of an ID, that data arrives only for an entry waiting for it, that the path count matches its registers, that in every cycle the merged head bits equal those an immediate update of the previous cycle would have given, and that the pick and the start of the next search equal those of a plain search. A check model keeps the allocation order of every entry and asserts that no beat is issued while an older read of its ID has not issued.

Unit test
~~~~~~~~~

The testbench in ``dv/unit/responses`` runs the unit in Verilator against a small model of the ID order, the data and the allocation rule. The bank source shows its line at one of the four bank positions, chosen from its tracker index, and other tracker indices at the other three, so a lookup result of the wrong bank would be caught. Run ``make test`` there. It prints one line per test and ends with the pass and fail counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it shows
   * - ``unloaded_hit``
     - Data taken from each source in cycle c is valid on R in cycle c+1
   * - ``id_order``
     - A hit of another ID passes a miss, a hit of the same ID waits, and an error fill returns SLVERR
   * - ``error_burst``
     - A four-beat error read waits behind an older read of its ID and holds back a younger one
   * - ``prefetch``
     - Prefetch completions return zero data in ID order
   * - ``stream_rate``
     - 96 buffered beats, 64 on one ID, leave in at most 98 cycles
   * - ``part_limits``
     - One partition stops at 68 entries, the others still reach their four
   * - ``random``
     - Six seeds with random IDs, partitions, sources, errors, prefetches and RREADY
