Data banks
----------

The data array is split into four banks (``crl_data_banks``, one ``crl_bank`` each). Bank b holds the sets with set[1:0] = b in one one-port RAM of SETS/4 x 16 words of 512 bits. A line sits at word {set[SET_W-1:2], way}, so the full-size bank has 8,192 words and the layout build 1,024. A bank makes one RAM access per cycle, and read data appears in the cycle after the read. The RAM inputs come straight from registers, so a bank decides each access one cycle before it is made.

Requests
~~~~~~~~

The tag pipeline sends at most one ``bank_req_t`` per cycle, routed by ``bank_of(set)``, and only to a bank whose ``o_space`` bit was set at the start of the cycle. Each bank queues up to four requests in order. ``o_space`` comes from the queue count register, and ``o_freed[b]`` pulses when bank b frees a queue entry. The request arrives late in its cycle, so the queue slot at the push pointer is written with the request port in every cycle that the queue has room (or frees its oldest entry), and the request valid only moves the pointers and counts.

A request can name several actions, and they run in this order:

#. Victim read. The way is read and the line goes to the WBB as ``victim_data_t``.
#. Data read. The way is read and the line goes to the responses as ``read_data_t`` for the request's tracker.
#. Data write. A full-line write is one RAM write. A partial write reads the way, merges the new bytes under the strobes and writes the line back.
#. Marker. ``o_marker_valid[b]`` pulses with ``o_marker_mshr[b]`` once every earlier action of the request and every earlier request of the bank is done.

The reads of one request share a single RAM read, because they all name the same word and come before the write. For example, a full-line write miss with a dirty victim reads the way once, sends the old line to the WBB and writes the new one back.

Pipeline
~~~~~~~~

A request moves through three stages. In the issue stage the bank picks what uses the RAM in the next cycle (a partial-write write-back first, then a fill write, then the queue head) and loads the RAM address, enable and write data into registers. In the access stage the RAM is read or written from those registers. In the result stage the RAM data is valid. A partial write is merged in this cycle and its write-back is loaded into the RAM registers, and the line is offered to the WBB or the responses. The queue entry is freed when the request leaves the access stage, so the result stage keeps its own copy of a partial write's bytes and strobes for the merge. The fields that go out with the line (tracker, WBB entry, marker) also travel with the request in stage registers.

The RAM registers come in four copies, and each copy drives only the macros of its own quarter of the words. A copy loads only when its quarter is accessed. At full size an address register then drives 16 macros and a data register eight, which matters because synthesis does not buffer the nets to the macro pins. Loading only on its own quarter also keeps synthesis from merging the copies into one register. The read-modify-write of a partial write spans four cycles, from the read decision to the write-back, so a queue head on the same word waits while the partial write is in the access stage. A head on another word goes on.

Read lines leave through a three-entry result queue. When that queue is empty the line is offered straight from the RAM output, so a hit read costs three bank cycles. If the line is not taken at once it moves into the result queue and waits there, and the bank holds back its next request. The line is written into the free queue entry in every result cycle whether it is taken or not, so the enable of the 512 data bits does not wait for the ready inputs. Only the queue pointers and the flags that record which outputs already took the line depend on ready. The WBB's victim ready comes late, from the T3 command of the same cycle, so the next result queue count is worked out both for a front line that completes and for one that waits, and completion only selects one of them. The 512-bit line mux in front of the outputs takes its select from a register of its own, a copy of "the result queue is not empty", so the high fan-out of that select does not delay the valid, tracker and marker fields that the responses and the WBB decide on. The issue stage starts a request only when the result queue, the result stage and the access stage together hold at most two requests. This check uses registers only, and with the outputs taken every cycle a bank still starts one request per cycle.

A request leaves the result queue once all of its lines have been taken. Its marker pulses in the next cycle, so a marker is never seen before the lines of the same or of any earlier request.

.. list-table:: Bank cycles per request
   :header-rows: 1
   :widths: 50 25 25

   * - Request
     - RAM accesses
     - Cycles before the next request
   * - Data read, victim read, or full-line write alone
     - 1
     - 1
   * - Partial write, or a write together with a read
     - 2
     - 2, or 3 when the next request names the same word
   * - Marker only
     - 0
     - 1

Fill writes
~~~~~~~~~~~

Each of the four fill slots offers one fill write (set, way, line), and ``o_fill_wr_ready[f]`` is asserted in the cycle the bank writes it. Among the slots that target a bank, the bank picks in round-robin order. A fill write and the queue head compete for the issue stage only when the head needs the RAM. On a clash the side that lost the last clash goes first, so neither fills nor requests starve. A fill write never waits for the result queue, but it cannot use the cycle of a partial-write write-back.

A fill slot writes only after the marker of its miss has pulsed. Because the marker follows every request queued to the bank before the allocation, a read hit or write hit on the old line of that way always reaches the RAM before the fill overwrites it. This holds when the victim was clean or invalid too, because every allocating miss queues a marker.

The assertion ``a_fill_after_older_access`` checks this in the bank. A fill write must never issue while a RAM access of its word still waits in the queue, or while a partial write of that word is in the access stage, whose write-back would overwrite the fill. A younger access of the word cannot be queued yet, because lookups of the line replay while it sits in a fill slot.

Outputs
~~~~~~~

``o_victim`` and ``o_rdata`` each carry one line per cycle over the four banks, picked in round-robin order. Once a bank's line is offered, the pick stays on that bank until the line is taken, so the valid signal and payload stay stable. The valid outputs do not wait for the pick. While a line waits, each is the valid of the bank it waits in, and otherwise the OR of the four banks' valids, because the pick always finds a bank with a line when there is one. The pick drives the 512-bit line mux, so its select comes late, and the tracker indices of all four banks' lines go out beside the picked line for the responses to look up before the pick is known.

.. list-table:: Ports of crl_data_banks
   :header-rows: 1
   :widths: 30 15 55

   * - Port
     - Direction
     - Use
   * - ``i_req_valid``, ``i_req``
     - in
     - Request from T3
   * - ``o_space[3:0]``, ``o_freed[3:0]``
     - out
     - Queue has room (registered), queue entry freed
   * - ``i_fill_wr_valid[3:0]``, ``i_fill_wr``, ``o_fill_wr_ready[3:0]``
     - in, in, out
     - Fill writes per slot
   * - ``o_marker_valid[3:0]``, ``o_marker_mshr``
     - out
     - Marker done per bank (registered)
   * - ``o_victim_valid``, ``o_victim``, ``i_victim_ready``
     - out, out, in
     - Victim lines to the WBB
   * - ``o_rdata_valid``, ``o_rdata``, ``i_rdata_ready``
     - out, out, in
     - Read lines to the responses
   * - ``o_rdata_tracker[3:0]``, ``o_rdata_picked[3:0]``
     - out
     - Tracker index of every bank's read line, and the bank picked (one-hot), which the responses look up ahead of the pick

Assertions
~~~~~~~~~~

The modules check that a request is pushed only into a bank with space, that the result queue never overflows and has a free entry in every result cycle, that its count moves by exactly the push and pop of the previous cycle, that a fill ready goes only to a valid slot, that both outputs hold their valid signal and payload until ready, and that each valid output equals the valid of the picked bank.

Unit test
~~~~~~~~~

The testbench in ``dv/unit/banks`` runs ``crl_data_banks`` with 256 sets in Verilator against an in-order model of every bank. The model applies each request to its word when the request is pushed and each fill write when it is accepted, and it checks every victim and read line by entry or tracker and data, that a read line is shown as picked from its own bank with its tracker index there, every marker against the oldest marker request of its bank, and that no marker comes before the lines of an earlier request. Run ``make test`` there. It prints one line per test and ends with the pass and fail counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it shows
   * - ``random``
     - Three seeds of random requests on ways 0 to 7 and random fill writes on ways 8 to 15 of 16 sets, with the outputs ready 60, 100 and 20 percent of the cycles, then every word read back
   * - ``same_word``
     - 24 bursts of eight requests to one word (partial write, read, read with write, victim read with full-line write, victim read with read, full-line write, partial write, read with marker) queued behind each other under back-pressure
   * - ``fill_after_marker``
     - 32 rounds of a write and a marker to a word, then a fill write to it that competes with queued requests to other ways of the bank, then a read and a read with write of the filled word
   * - ``clean_victim_refill``
     - 32 rounds of a read hit (every second one with a partial write) of a clean victim held in the queue behind three reads of the set with the outputs stalled, the marker of the miss that replaces it, and the fill written once the marker is done. The read must return the old line. With the fill driven before the marker, the read returns the new line and ``a_fill_after_older_access`` fails.
   * - ``issue_rate``
     - 12 reads of one bank with the outputs always ready start in 12 consecutive cycles, and four fill writes to one bank with an empty queue are written in four consecutive cycles
