Insertion predictor
-------------------

The insertion predictor (``crl_predictor``) holds the 16,384 saturating 3-bit counters that choose the insertion RRPV. Eight neighbouring counters share a 24-bit word, and the words are kept in two copies of a 2,048 x 24 1R1W RAM with bit write enables. The tag pipeline looks a counter up in the lookup copy at T0 and gets the answer at T1. Training at T3 reads the word from the training copy, changes one counter and writes the word to both copies, so lookups and training never compete for a read port. The unit also clears both copies after reset with its own init walk.

A counter index (``pred_index_t``) is the partition above the 10-bit signature fold. Its upper 11 bits (``addr``) select the word and its lower 3 bits (``slot``) the counter in the word, with counter k in word bits 3k+2 to 3k.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk, i_rst_n
     - in
     - 1
     - Clock and synchronous active-low reset
   * - o_init_done
     - out
     - 1
     - Set from the end of the init walk until the next reset, registered
   * - i_lookup_valid
     - in
     - 1
     - Lookup at T0
   * - i_lookup_index
     - in
     - 14
     - Counter to look up
   * - o_lookup_distant
     - out
     - 1
     - Counter is zero, valid in the cycle after the lookup (T1)
   * - i_train_valid
     - in
     - 1
     - Training update at T3, at most one per cycle and only once ``o_init_done`` is set
   * - i_train_index
     - in
     - 14
     - Counter to train
   * - i_train_increment
     - in
     - 1
     - Increment the counter (saturating at 7) when set, decrement it (saturating at 0) when clear

Lookup
~~~~~~

A lookup drives the read address of the lookup copy directly, like the other T0 RAM addresses. In the next cycle we pick the counter out of the word with the registered slot and compare it with zero. The result is not registered in the unit, because the tag pipeline registers it at T1 anyway.

If the lookup is made in the cycle that writes its word, the RAM returns unknown data. We then take the counter from the write data in the same cycle and register whether it is zero, and that bit replaces the RAM result at T1. The walk writes go through the same path, so a lookup during the walk never sees unknown data from a collision, although its result still means nothing until ``o_init_done`` is set.

Training
~~~~~~~~

An update passes three registered stages.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Cycle
     - Stage
     - Work
   * - c
     - input
     - ``i_train_*`` are registered, because they come out of the T3 decision and are too late for a RAM address
   * - c+1
     - request
     - Read of the training copy, forwarding selects found by comparing the word address with the update and write stages
   * - c+2
     - update
     - Word taken from the RAM or a forwarding register, counter incremented or decremented, word merged
   * - c+3
     - write
     - Merged word written to both copies, with the write enables of the changed counter only

The training read in cycle c+1 misses two older updates. The one in the update stage has not been written yet, and the one in the write stage is being written in the same cycle, which makes the read data unknown if the word is the same. We keep every merged word in the write register and, one cycle longer, in the last-word register. When the request stage finds that an older update is working on its word, the update stage takes the whole word from the write register (the newer one) or from the last-word register instead of the RAM. Both registers hold complete words, so a forwarded word also carries the other counters that older updates changed. Updates of one counter or one word in consecutive cycles therefore all count. For example, three increments of a counter at zero in cycles 10, 11 and 12 write 1, 2 and 3 in cycles 13, 14 and 15.

When a lookup sees an update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An update requested in cycle c is written in cycle c+3. A lookup made in cycle c+3 takes it from the write data, and a later lookup reads it from the RAM. A lookup made in cycle L therefore sees every update requested in cycle L-3 or earlier and none requested later. This holds exactly under any traffic, so the testbench checks every lookup against it.

In the slice, lookups are made at T0 and training at T3. The op at T0 in cycle 100 sees the training done at T3 up to cycle 97. It misses the training of at most five older ops, those at T3 in cycles 98 to 102, and it uses its counter at T3 in cycle 103.

Init walk
~~~~~~~~~

After reset the unit writes zero to word 0, 1 and so on up to word 2,047 of both copies, one word per cycle with every write enable set. The walk owns the write port, and training requests are ignored until it ends. ``o_init_done`` is set in the cycle after the last walk write, which is cycle 2,048 when the first cycle after reset is cycle 0. A reset in the middle of traffic drops the updates in flight, and the walk clears everything they could have written.

Timing
~~~~~~

The two paths out of the RAMs are short. The lookup path is the RAM output, an 8 to 1 mux of 3-bit counters, the forwarding mux and a zero compare. The training path is the RAM output, a 3 to 1 word mux with registered selects, the counter mux, a 3-bit saturating add and a 2 to 1 mux per counter for the merge. Every forwarding compare is made one cycle early between registers. The write enables are decoded from the registered slot.

Assertions
~~~~~~~~~~

The module checks that training never arrives before the walk has ended, that the walk starts at word 0 after reset, steps by one word per cycle, writes zero to the word it is on and ends on word 2,047, that ``o_init_done`` holds until reset, and that each training write enables exactly one counter. In simulation a shadow copy of the counters, updated in request order, checks that every written word equals the shadow word of its update, so no update is lost, and that every lookup after the walk returns the shadow counter as of three cycles earlier.

Unit test
~~~~~~~~~

The testbench in ``dv/unit/predictor`` runs the unit in Verilator against its own model of the 16,384 counters, which applies every update three cycles after its request. Run ``make test`` there. Each test ends with a sweep that looks up every counter through the port and compares both RAM copies with the model. The RAM contents start random, and unknown RAM data is random too, so a lookup that used the RAM data of a colliding write would fail. A run that passes two million cycles stops with an error, because a DUT that never ends its walk or never takes an update would otherwise hold a directed test forever.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it shows
   * - ``init_walk``
     - ``o_init_done`` rises 2,048 cycles after reset and every counter reads zero
   * - ``same_counter``
     - Updates of one counter in consecutive cycles, past both saturation limits, with a lookup of it in every cycle
   * - ``same_word``
     - Updates of all eight counters of a word in consecutive cycles, and of one word in every second cycle
   * - ``collisions``
     - Random traffic on three words, with lookups aimed at the updates in flight and the word being written
   * - ``random``
     - Four mixes of lookup and training rates, increment share and hot set size
   * - ``reset_traffic``
     - Four resets under traffic, each followed by the walk timing and a full sweep
