Prefetch feedback
-----------------

The feedback unit (``crl_feedback``) turns the tag pipeline's prefetch events into one 3-bit throttle level per core. It counts prefetch fills, used prefetches, late prefetches and pollution misses per core, keeps a Bloom filter per core of the lines that the core's prefetches evicted, and at the end of every interval sets each level by the rules under Prefetch feedback in the interface specification. The counters are 16 bits wide and saturate.

Events
~~~~~~

The tag pipeline registers one ``feedback_event_t`` per T3 decision and hands it over with ``i_event_valid`` one cycle later. An event can carry several kinds at once (a prefetch fill of ``core``, a demand miss of ``core`` on ``line``, a used prefetch of ``used_core`` and a late prefetch of ``late_core``), so each count kind has its own saturating incrementer and all of them can fire in one cycle. The event is counted in the cycle it arrives, and nothing is held back.

The filters are 16 rows of 256 flops. A prefetch fill with ``victim_valid`` sets the two hashed bits of ``victim_line`` in its core's row, and a demand miss reads the two bits of ``line`` in the same row. In one event the lookup sees the filter before the event's own insertion. Both hashes (``filter_hash_a`` and ``filter_hash_b`` in the package) are shallow XOR trees, which lets the lookup, the 4,096-to-1 bit select and the 16-bit increment share one cycle.

Intervals
~~~~~~~~~

A 32-bit timer counts the cycles of the current interval. The interval ends in the cycle where the timer has reached ``i_config.interval`` and no evaluation is running. In that cycle the working counts are copied to the last-interval registers and restart from the event of that same cycle, and the filters are cleared before that event's insertion. The event that arrives in that cycle, and every event during the following evaluation, therefore belongs to the next interval. To keep the lookup consistent with that, a demand miss in the end cycle never counts as pollution. With ``i_config.interval`` at zero the timer, counts and filters are held clear.

Evaluation
~~~~~~~~~~

One evaluator is shared by all cores and takes one core per cycle through three register stages. Nothing in it divides, and the largest product is 16 x 7 bits. Each product is registered as a sum and a carry vector of 24 bits, formed from the shifted rows of the count with full adders only, so the select stage holds no carry chain. The compare stage adds the negated sum and carry of one product to the other with two more rows of full adders, and one carry chain gives the sign of the difference.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Work
   * - select
     - Steps a core index from 0 to 15 and registers the products of that core's last-interval counts and the percentages, together with a flag for no fills
   * - compare
     - Compares the products and registers the four rule conditions
   * - level
     - Applies the first rule that holds to the core's working level
   * - send
     - After core 15, copies every working level to ``o_throttle_level`` and raises ``o_throttle_valid`` for one cycle

The strobe comes 20 cycles after the cycle in which the interval ended. The next interval may end in the same cycle as the strobe, but not earlier, so intervals shorter than 20 cycles stretch to 20. The working levels are kept apart from the sent ones, so the sideband only changes with the strobe. ``o_status`` gives the last-interval counts and the sent levels to the register file.

With FEEDBACK_EN clear the unit is only constants: the strobe stays low, every level is 7 and the counts are zero.

Assertions
~~~~~~~~~~

The unit checks that every interval end is followed by exactly one strobe 20 cycles later and no strobe comes otherwise, that the sideband levels change only with the strobe, that an evaluated level stays, moves by one or goes to the minimum, and that no working count ever decreases within an interval, which rules out a wrap.

Unit test
~~~~~~~~~

The testbench in ``dv/unit/feedback`` runs the unit in Verilator against its own model of the counts, the filters, the interval timing and the level rules, and compares every output after every clock edge. A second instance with FEEDBACK_EN clear runs on the same inputs and must never move. Run ``make test`` there. It prints one line per test and ends with the pass and fail counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it shows
   * - ``reset_values``
     - Levels are 7 after reset, and nothing is sent while the interval is zero
   * - ``hashes``
     - The package hashes match the model and the example in the interface specification
   * - ``filter``
     - A victim line is found only by its own core's misses and is gone after the interval end
   * - ``random_intervals``
     - Twelve phases of random events, settings and interval lengths, with every kind of level step seen
   * - ``drop_to_minimum``
     - Accuracy falls at a random point of an interval, and the level reaches the minimum within two intervals
   * - ``saturation``
     - All four counts stop at 65,535 over a 70,535-cycle interval
   * - ``short_interval``
     - The first strobe comes 21 cycles after the interval's last cycle, and short intervals stretch to 20 cycles
   * - ``reset_and_disable``
     - A reset during an evaluation and a zero interval in mid-run
