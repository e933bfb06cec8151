Maintenance engine
------------------

The maintenance engine (``crl_maint``) runs the clean, invalidate and flush commands that software starts through MAINT_CMD. It does no cache work itself. It sends one op per set visit into the tag pipeline, which handles the lines and tells the engine which ways are left, and it decides when a command may start and when it is complete. Traffic goes on while a command runs, and the engine's ops take turns with ingress at T0.

Start
~~~~~

The register file decides a start in the access phase of the MAINT_CMD write. It refuses the start while the init walk runs, while the engine is busy and for SCOPE 3, and otherwise passes the command and MAINT_TARGET to the engine with a one-cycle ``i_start``. BUSY is set from the next cycle.

A command must not overtake a write that was accepted before it. In the start cycle the engine therefore copies ``i_write_entries``, the request table entries that hold a write without a final outcome, and clears a bit whenever T3 reports a final result (``done`` set) for that entry. The walk begins once the copy is empty. The table frees an entry two cycles after T3 reported its result, and it drops the entry from ``o_write_entries`` already in the first of those cycles. A result reported in the start cycle itself is taken out of the copy as it is made. With both, every bit in the copy belongs to a write that has not been reported yet, so the next final result on that entry is always its own. A later write that reuses the entry is never in the copy and cannot hold the start.

Walk
~~~~

The engine keeps exactly one op in flight. An op carries the kind, the scope, the set, the partition and a way mask. The first visit of a set has every way in the mask, or only the target way for a line command. The tag pipeline notes the ways in scope at that visit, handles every clean line and at most one dirty line in a pass, and reports on ``i_maint_done_valid`` the ways it has not finished in ``i_maint_remaining``. A dirty line that finds no free WBB entry, a second dirty line and a line whose fill is still pending all stay in the mask. The engine sends the same set again with that mask until it comes back empty, and then moves on to the next set.

A partition or whole-slice command walks the sets from 0 to SETS - 1, and a line command visits only its target set, of which the bits above the build's set index are dropped. For example, a flush of a partition that owns 16 dirty lines of set 9 visits set 9 at least 16 times, one write-back per pass, so it never needs more WBB entries than are free. While a clean or flush is busy the engine raises ``o_maint_keep_wbb``, and no full-line write may then cancel a write-back waiting in the WBB.

Completion
~~~~~~~~~~

When the last set comes back empty, the engine waits two cycles and then copies the WBB entries that are not free. The wait is there because the write-back chosen by the last pass appears in ``i_wbb_status`` one cycle after the op left T3, or two cycles if the command to the WBB is registered once more on its way. A bit of the copy clears when its entry is seen free. An entry is freed by its write response, or during an invalidate also by a full-line write that cancels it. Once the copy is empty the engine raises ``o_complete`` for one cycle and goes idle, and the register file clears BUSY and sets DONE in the next cycle.

A reset ends a command at any point. The engine returns to idle, and BUSY and DONE read zero.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``i_start``
     - in
     - Accepted start, one cycle, never while busy
   * - ``i_kind``, ``i_scope``
     - in
     - OP and SCOPE of the command, valid with ``i_start``
   * - ``i_set``, ``i_way``, ``i_part``
     - in
     - MAINT_TARGET fields, taken with ``i_start``
   * - ``o_busy``
     - out
     - A command runs (MAINT_STATUS.BUSY)
   * - ``o_complete``
     - out
     - The command completes in this cycle
   * - ``i_write_entries``
     - in
     - Request table entries that hold a write without a final outcome
   * - ``i_result_valid``, ``i_result``
     - in
     - T3 results, used for their entry and ``done`` flag
   * - ``o_maint_valid``, ``o_maint_op``
     - out
     - Op waiting for T0, held until granted
   * - ``i_maint_grant``
     - in
     - The op enters T0 in this cycle
   * - ``i_maint_done_valid``, ``i_maint_remaining``
     - in
     - The op left T3, with the ways of its set still to handle
   * - ``o_maint_keep_wbb``
     - out
     - A clean or flush is busy, so no overtake may cancel a WBB entry
   * - ``i_wbb_status``
     - in
     - WBB entry states, used to tell free entries

Assertions
~~~~~~~~~~

The engine checks that a start comes only while it is idle and names a kind and a legal scope, that an op is offered only while busy and after the start gate has emptied, that an op is held until granted, that a grant only meets an offered op and a done only an op in flight, that the remaining mask lies within the ways sent, and that sets are visited in ascending order with every way at a first visit and one way for a line command. It also checks that the keep flag is up for a busy clean or flush and that completion is reported once. The register file checks that a start is passed on only while the engine is idle and the init walk is done.

Unit test
~~~~~~~~~

The testbench in ``dv/unit/maint`` runs the register file and the engine together on the simulator, with 32 sets and with 256 sets. A stand-in tag pipeline grants at random and computes the remaining ways from its own model of the set contents, with pending fills, random traffic and a stand-in WBB whose entries drain after a random time. A stand-in request table opens writes and reports results and replays at random. The testbench drives the registers over APB. Run ``make test`` there. It prints one line per test and ends with the pass and fail counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it shows
   * - ``registers``
     - VERSION, PSLVERR on unmapped offsets, refusal during the init walk and for SCOPE 3, writes that ask for nothing, MAINT_TARGET under strobes, REFUSED clear rules, PIPE_REPLAYS and its clear, the IRQ_ENABLE bits
   * - ``line_commands``
     - Clean, flush and invalidate of one line touch only that line, a pending fill holds the line, high SET bits are dropped, and the write-back of the last pass delays completion when it shows two cycles late
   * - ``dirty_set``
     - A set with 16 dirty lines of one partition and one with 13, with only three WBB entries free, take one write-back per pass and are fully handled
   * - ``write_gate``
     - The walk starts no earlier than the last result of the writes open in the start cycle and at most two cycles after it, also when a result comes in the start cycle itself and its entry is reused
   * - ``completion``
     - Completion waits for a held write-back, a DONE clear in the cycle DONE is set leaves it set, and DONE drives the interrupt
   * - ``random_walks``
     - Partition and whole-slice commands of every kind under traffic, fills, write gating and WBB traffic visit every set in order, and every line noted at a first visit is handled
   * - ``busy_and_reset``
     - A start while busy is refused and changes nothing, a reset in the middle of a walk leaves the engine idle with BUSY and DONE clear, and the next command runs normally
