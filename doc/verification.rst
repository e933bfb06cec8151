Verification
============

Mutants
-------

A mutant is one RTL line changed on purpose, to check that our tests notice. We keep at least 30
live ones in ``dv/mutants/mutants.tsv``, half in control logic and half in the data path, spread
over the units. Each row gives the file and line, the unit, the class, the operator, the old and the new
text of the line, and the test that should catch the fault. A mutant is only ever applied to a
copy of ``rtl/`` under ``build/mutants``, never to the RTL itself.

The table is committed before any mutant is run. Later draws only add rows, and a row is taken out
only when its mutant does not build or its line is no longer in the RTL.

Drawing
~~~~~~~

``dv/mutants/draw.sh`` draws the lines. It lists every logic line of the units (every
``rtl/*.sv`` except the package, the RAM wrappers and the RAM tiles) and shuffles the list once
with ``shuf``, whose random source is a byte stream made from a fixed seed, so the same RTL always
gives the same draw. These lines are never drawn: comments, blank lines, declarations, instance
ports, loop headers, assertions and everything inside ``ifndef SYNTHESIS``. Reset conditions are
left out too, because every test fails at once without a working reset.

A line is control logic when it assigns or tests a name containing valid, ready, state, enable,
count, grant, wait or done, or when it is part of an ``if`` or ``case`` condition. Every other
logic line is data path. The script walks the shuffled list and takes a line while its class
still needs rows, its unit has no more than a fair share (the count divided by the number of
units, plus one), and at least one operator applies to it. It picks the operator with the fewest
uses so far in the draw, so the faults spread over the whole list. Running ``draw.sh 10`` adds ten
more rows to an existing table and skips lines that are already in it.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
     - Example
   * - ``invert_condition``
     - Negates an ``if`` condition, or the value given to a control signal
     - ``if (push)`` becomes ``if (!(push))``
   * - ``swap_and_or``
     - Swaps the first ``&&`` and ``||``, or ``&`` and ``|``
     - ``a && b`` becomes ``a || b``
   * - ``eq_ne``
     - Swaps the first ``==`` and ``!=``
     - ``count == '0`` becomes ``count != '0``
   * - ``swap_lt_le``
     - Swaps ``<`` with ``<=``, or ``>`` with ``>=``, in an expression
     - ``count_r < DEPTH`` becomes ``count_r <= DEPTH``
   * - ``off_by_one``
     - Adds one to the first decimal constant
     - ``line[SET_W-1:0]`` becomes ``line[SET_W-2:0]``
   * - ``drop_or_term``
     - Removes the term after the first ``||`` or ``|``
     - ``a || b`` becomes ``a``
   * - ``stuck_value``
     - Replaces the assigned value with ``'0``, or with ``'1`` where it was zero
     - ``x_r <= x_nxt`` becomes ``x_r <= '0``
   * - ``delete_increment``
     - Removes a ``+ 1`` or ``- 1``
     - ``tail_r + 1'b1`` becomes ``tail_r``

The test of a row comes from the unit. The ingress, MSHR file, response, bank, feedback and
predictor units have their own testbenches, which run whole (``unit/mshr``, for example). A line
of another unit names one top-level test, written as module and test name
(``test_serial.test_random_serial``). For the tag pipeline that is the serial random test, because
it compares every outcome with the model. The registers use the register map test, or the serial
random test for a line of the statistics counters. The write-back buffer uses the colliding-sets
random test and the top level the basic traffic test. A top-level line that names errors,
prefetches, the init walk, or replays and forwarding goes to the test written for that case
instead.

Running
~~~~~~~

``make mutants`` runs every live row, one a core (``MUTANT_JOBS`` changes that). For each
row the runner copies ``rtl/`` to ``build/mutants/<id>/rtl``, changes the line and runs the named
test on the copy. The top-level and unit testbench makefiles take their RTL folder from
``RTL_DIR`` for this. Each named test also runs once on an unchanged copy, and a row whose test
fails there is undecided rather than killed.

Other changes to the RTL move lines, so the runner finds the line by its text. It changes the
recorded line when that still holds the old text, and otherwise the one line of the file that
holds exactly the old text (the result then notes ``moved to line N``). When the text is gone, or
stands on more than one line, the row is ``line gone``. A row that is line gone or not built
leaves the table through ``dv/mutants/retired.tsv``, which holds its id and the reason.
``run.py --retire`` appends those rows there, and the row itself stays in ``mutants.tsv`` as it
was drawn. After a retirement, ``draw.sh`` adds rows with the same script to keep 30 live rows.
``run.py --check`` only looks for the line of every live row and runs no test, which is the quick
way to see what a change to the RTL did to the table, and ``run.py --check --retire`` records the
rows whose line is gone.

A mutant is killed when its test fails on a check, an assertion or the cycle watchdog of the
testbench. For the top-level tests a check is a ``CheckError`` of the scoreboard, a failed Python
``assert``, or an ``APBSlvErr`` from the APB driver, which raises it when PSLVERR differs from the
response the test expects. For a unit testbench it is a ``FAIL`` line, an ``error at cycle`` line
or a failed assertion. The other results are:

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - survived
     - The test passed with the fault in place
   * - not built
     - The copy did not compile, and the row leaves the table
   * - line gone
     - The old text is no longer on exactly one line, and the row leaves the table
   * - timed out
     - The run passed its wall-clock limit, which is not a kill
   * - undecided
     - The testbench failed in another way (a crash, or an end without a check), the test fails
       without the fault too, or the eqy proof of a waived row did not pass

A survivor gets a new test, or is proved equivalent, or is waived. A row proved equivalent stands
in ``dv/mutants/equivalent.tsv`` with its reason, and holds only while eqy proves the changed copy
of the row's module equal to the unchanged one. The runner runs that proof for every such row that
survives, with the module of the row's file as the top of the default build and its assertions
left out, and a proof that fails or does not finish leaves the row undecided. The proof of m23
takes about two and a half minutes. A waived row stands in ``dv/mutants/waivers.tsv`` with the
reason it cannot be killed or proved, and at most two rows may be waived.

The runner writes ``build/mutants/results.tsv`` with one row per mutant and prints a line such as
``27 killed, 3 survived (2 proved equivalent, 1 waived), 0 not built``. It fails when a row ends neither killed nor
waived, when a named test fails on the unchanged RTL, when a row is line gone or not built and not
yet retired, or when more than two rows are waived. ``dv/mutants/run.py m17 m40`` runs only the
rows named.

``make ci`` runs ``make mutants-ci``, which is the same run restricted to the units listed in
``MUTANT_UNITS`` in the top makefile. A unit joins that list in the change where its own tests
first pass. All ten units with rows (ingress, MSHR file, tag pipeline, banks, WBB, responses,
registers, feedback, the maintenance engine and the predictor) are listed. Under ``make ci`` the
runner takes a job slot from make for every run beyond its first, so the mutants share the cores
with the other steps.

Results
~~~~~~~

The first 30 rows were drawn and committed, then run with ``make mutants``. When the tag pipeline
was split into stage modules, the read tracker's hand-over was rewritten and the global register
range grew, the lines of m04, m06, m09, m12, m15 and m28 left the RTL, and those rows are retired
with their reasons in ``dv/mutants/retired.tsv``. m33, drawn later, does not build and is retired
too. Seven rows (m31 to m37) were drawn afterwards to keep 30 live rows. When every statistics
counter got its own incrementer, the line of m10 left ``crl_regs.sv``.

The ingress was then split into acceptance, table, wait and issue units. The text of m02 now stands
in ``crl_ingress_wait.sv``, that of m03 in ``crl_ingress_issue.sv`` and that of m22 in
``crl_ingress_table.sv``, so it is gone from ``crl_ingress.sv``, the file these rows name. The AW
line compare of m19 moved to ``crl_ingress_table.sv`` and now also selects the parked AW line, so
its text is in no file. The WBB line of m29 was realigned when the entry state came to be written
from a one-hot allocation mask. These five rows were found with ``run.py --check`` and retired with
``--retire``. With 24 live rows left, ``draw.sh 16`` added m38 to m53. It draws across all units
from the same seeded order, and this count brought rows into the changed units: the ingress table
(m45), the WBB (m46), the maintenance engine (m51 to m53), the tag pipeline's maintenance stage
(m41) and the read tracker (m48). The WBB's held flag for the walk then went back to the held
register alone, which took the line of m49 away, so m49 was retired and ``draw.sh 1`` added m54 in
the read tracker. m02 was the only waived row, and its waiver went with it. When the WBB came to
write the age row and column of every free entry instead of only the lowest free one and the held
one, the line of m46 left the RTL and m46 was retired. The feedback products moved to carry-save
form and the maintenance engine came to work out its next state for each outcome of a report,
which took the lines of m24, m37, m51 and m53 away. m24 was retired, and m37, m51 and m53 were
planted again on the new lines as m55 to m57.

Where the test named at the draw never reaches the changed line, the row names the test that does
and that kills it: m11 (``test_review.test_dr4_victim_with_bank_contention``), m29
(``test_errors.test_fill_errors``), m31 (``test_maint.test_mr2_slice_flush_beside_hits``, through
the assertion that a maintenance op sent alone keeps the grant until it enters T0), m34
(``test_perf.test_hit_throughput``, which sees the acceptance rate halve) and m40
(``test_walk.test_wk3_partition_flush_with_error_fill``). m40 sets the way of an internal
invalidate to 0, which only an error fill makes, and the serial random test has none.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Rows
   * - killed
     - 36: m01, m05, m07, m08, m11, m13, m14, m16 to m18, m20, m21, m25, m26, m30 to m32, m34 to
       m36, m38 to m45, m47, m48, m50, m52, m54 to m57
   * - survived, proved equivalent
     - 2: m23, m27
   * - survived, waived
     - none
   * - retired
     - 19: m02 to m04, m06, m09, m10, m12, m15, m19, m22, m24, m28, m29, m37, m46, m49, m51, m53
       (line gone), m33 (not built)
   * - undecided, timed out
     - none

The figures are from ``make mutants-ci`` in the last ``.ci/run``, which covers the 54 live rows of
both blocks (39 of the slice, 15 of the regulator) and closed with ``51 killed, 3 survived (3 proved
equivalent, 0 waived), 0 not built``, in 2,023 s of wall time beside the other steps. The release
run covered the slice's 38 rows of then in 1,183 s. Every unit with rows is in ``MUTANT_UNITS``, so
``make mutants`` runs the same rows. Each mutant's build is deleted once its outcome is known,
and only its logs and results are kept, so the step leaves about 0.8 GB.

m14 mixes up the bank's contest between a fill write and the queue head, so a lone head or a lone
fill waits every other cycle. No data goes wrong, and the ``issue_rate`` test of the bank testbench
kills it by checking that a bank starts a read, and writes a fill, in every cycle. m23 and m27
widen an address slice that is then cut back to the same four bits of a ``core_t``, and eqy proves
both copies of ``crl_regs`` equal.

Two of the new rows needed more from their testbench. m50 starts the partition arbiter with
partition 1 holding the turn after reset. The grant only differs when several partitions are
eligible in the first issue after reset, which the random ingress testbench never arranges, and
it survived. The ingress ``test`` target now also runs a directed arbiter testbench that checks
the weighted example of the ingress document from reset, and it kills m50 on the first grant. m43
inverts the predictor's init done flag, so no directed update is ever taken and the predictor
testbench waited forever, which would have ended only at the runner's wall-clock limit. The testbench now
stops with an error after two million cycles, and m43 is killed by that cycle watchdog.

Formal
------

We prove the MSHR file and the read tracker with SymbiYosys at small sizes, because merge
windows, ID order and slot hand-over are where random simulation most easily misses a case. Each
proof has its own harness in ``dv/formal``, which wraps the unit, builds a reference state from
the ports alone and constrains the inputs to the unit's contract. The unit itself is not changed
for the proof. ``make formal`` runs every proof (``make -C dv/formal prove``) and then the same
properties in simulation (``make -C dv/formal sim``). Each half prints a line such as
``6 passed, 0 failed`` and fails on any failed, undecided or timed-out run.

Every proved property is written twice. The proof takes a clocked assertion of one expression,
with registers in the harness for anything that spans cycles, and the simulation also checks a
concurrent SVA form of the same rule. The simulator runs each harness under a random testbench of
6,000 cycles on two seeds.

Every task is proved unbounded (sby mode ``prove``), so it holds in every state reachable from
reset. Reset is applied in the first cycle of every trace. The read tracker tasks use ABC's PDR
engine (``abc pdr``). The MSHR file tasks use k-induction of depth 2 with the SMT solver
Bitwuzla (``smtbmc bitwuzla``). The base case checks that no assertion fails in the first two
cycles of a run, of which the first is reset, and the induction step checks that no assertion can fail in the cycle after
any two cycles in which all of them held, whether or not reset can reach those cycles. The
properties alone are not inductive, because the step may start from a state that no run reaches,
such as a queued beat whose MSHR is free. The MSHR file harness therefore adds the invariants
below, which tie every unit register that a property reads to the reference state or to the
unit's other registers. Each invariant is an assertion of its own and is proved with the rest.
The step does not close at a depth of 1. PDR did not finish on the MSHR file within 20 minutes
per task, and with Yices in place of Bitwuzla each delivery task took three to four minutes.

The result of each task names its mode and engine, for example ``PASS prove (abc pdr) in 57s`` or
``PASS prove depth 2 (smtbmc bitwuzla) in 24s``. A run of ``make formal`` with three proofs at a
time took 295 s on the shared 8-core machine at a load average of about 35. The MSHR file tasks
took 21 to 32 s each, the read tracker tasks 159 to 261 s and the simulation half a few seconds.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 22 16 62

   * - Task
     - Mode
     - Properties
   * - MSHR ``control``
     - prove, k-induction depth 2
     - ALLOC lands only in a free MSHR. The status (valid, target count, has-read) matches the
       reference and never shows more than four targets. A merge lands in an MSHR that is still
       valid and is not released in the cycle the merge is applied. No write merges behind a read
       target. An MSHR shows closed from the cycle after its R handshake until it is released.
       The fill beat is never taken in the cycle of a merge into its MSHR or the cycle after.
       MSHRs are released in the order of their R beats. The MSHR of the oldest waiting beat,
       with its marker done, is released within 2 cycles in which a fill slot is free (cycles
       with every slot busy are not counted). A bound of 1 fails.
   * - MSHR ``delivery_low``, ``delivery_high``
     - prove, k-induction depth 2
     - One read target, picked by a symbolic tracker index, is delivered on ``o_rdata`` exactly
       once, and only after its MSHR was handed over. Its slot is not freed and its MSHR is not
       allocated again before that. Exactly one slot turns valid after each hand-over. The
       delivered byte, and the byte written to the bank, is the last merged write of that byte
       if there was one and the memory byte otherwise, or zero with SLVERR for an error fill.
       Every fill write goes to the set and way that its MSHR was allocated with.
   * - Tracker ``order``
     - prove, PDR
     - Two reads of one ID never send (issue or bypass) out of acceptance order. An entry issues
       only once its data, prefetch acknowledge or error state is present. Allocation never
       takes a valid entry. An entry never sends more beats than its count (one, or AxLEN+1 for an
       error burst), sets the last flag on its last beat, and carries its own ID, partition and
       response.
   * - Tracker ``bound``
     - prove, PDR
     - An entry that may send is issued within 4 cycles while issue stays enabled. A bound of 3
       fails.
   * - Tracker ``state``
     - prove, PDR
     - The tracker's own state (valid, head, link and predecessor index, beat counts, partition
       counts and ``o_part_ok``) matches the reference. The head and issued bits are compared as
       the tracker reads them, with a bypass or a new head of the last cycle already merged in.
       The ``order`` task checks these too.

We checked that the new checks can fail. With the MSHR's stored way taken from the line address
instead of the command, a bounded run of ``delivery_low`` fails ``ap_entry_data`` at step 4, ahead
of the fill write's set and way, which failed at step 8 before the invariants were added. Mutant
m12 made PDR fail ``order`` at step 6, but its line went away when the tracker changed from a
successor to a predecessor index. With the predecessor index of a new tracker entry pointing one
entry off, on a copy of the RTL, ``order`` fails the chain check at step 6 and ``state`` fails it
at step 7.

Each MSHR rule that follows the release at the fill beat was also run against a one-line change
of the MSHR file on a copy of the RTL, in a bounded run of ``control`` and on seed 1 of the
simulation. With the invariants in place the same rules still fail at the same steps:

.. list-table:: Changed MSHR file against the restated rules
   :header-rows: 1
   :widths: 40 30 30

   * - Change
     - ``control``
     - Simulation
   * - Beat taken in the cycle a merge is applied
     - merge lands and take after merge fail at step 5
     - merge lands and take after merge fail
   * - ``open`` kept high while the beat is queued
     - closed after the beat fails at step 5
     - closed after the beat fails
   * - Release names the queue tail instead of the head
     - release order fails at step 5
     - release order fails
   * - Take held back by a merge into any MSHR
     - retire bound fails at step 7
     - retire bound fails

Invariants of the MSHR file
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit applies a command one cycle after the tag pipeline sends it, so most invariants compare
the reference with the unit's registers plus the command still pending in ``cmd_r``. The
``control`` task proves the first four, and the delivery tasks prove all but ``ap_retire_wait``.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Holds in every reachable state
   * - ``ap_pending_command``
     - A pending ALLOC names a free MSHR and a way below ``WAY_COUNT``. A pending MERGE names a
       valid MSHR with fewer than four targets, and a write only while the MSHR has no read
       target. The merge flag and index kept for the fill beat, the reference's merge of the last
       cycle and the line buffer write all match the pending command.
   * - ``ap_beat_queue``
     - The R input queue's head, tail and valid bits agree, its two beats name different MSHRs,
       each row's one-hot select matches its index, and it holds the reference's beats in arrival
       order.
   * - ``ap_entry_state``
     - An MSHR is busy in the reference exactly when it is valid or its ALLOC is pending, and a
       queued beat belongs to a valid MSHR. The read count never passes the target count, which
       never passes four. A busy MSHR shows the reference's target count, has-read flag and
       marker state, and its beat is queued exactly when the reference has seen its R beat.
   * - ``ap_retire_wait``
     - An MSHR whose retire wait has started is still the oldest beat and had no merge in the
       last cycle.
   * - ``ap_entry_data``
     - A busy MSHR holds the set, way and bank of its ALLOC. Its strobe bit for the tracked byte
       is set exactly when a merged write covered that byte, and the line buffer row (or the
       buffer write still on its way) holds the last such byte. A queued beat holds the memory
       byte and error that the reference saw at its R handshake.
   * - ``ap_line_load``
     - The merged line is loaded exactly one cycle after each hand-over, with the byte that the
       reference expected at the hand-over.
   * - ``ap_slot_state``
     - A fill slot is valid but not loaded exactly in the cycle after it was taken, which is the
       cycle its status turns valid. It has no job before its load, an invalidate still to send
       is also awaited, and the next read never passes the read count, which never passes four.
       A valid slot holds the error, set and way of its fill, and a loaded slot holds the
       expected byte.
   * - ``ap_track_place``
     - The tracked target is listed exactly once, in the MSHR or the fill slot that the reference
       names and among the reads not yet sent, and nowhere else.

A released MSHR keeps its target count, strobes and tracker list until the next ALLOC overwrites
them, and its status shows it as free, so no invariant constrains those fields of a free MSHR.
The parts of these invariants that concern the unit alone are also assertions at the end of the
MSHR file (``a_pending_alloc``, ``a_pending_merge``, ``a_merge_prev``, ``a_buffer_pending``,
``a_input_order``, ``a_input_distinct``, ``a_input_select``, ``a_queued_valid`` and the fill slot
checks ``a_slot_phase``, ``a_slot_loaded``, ``a_slot_jobs``, ``a_slot_inval_wait`` and
``a_slot_reads``), so every simulation of the unit checks them. The simulation half of
``make formal`` checks all of them through the harness as concurrent SVA.

Each invariant fails on a one-line change of a copy of the RTL, in a bounded run of depth 12 of
the task named and on seed 1 of the simulation. The assertions listed for the simulation are the
first to fail, in order.

.. list-table:: Changed RTL against the invariants
   :header-rows: 1
   :widths: 34 30 36

   * - Change
     - Proof
     - Simulation
   * - Merge flag for the fill beat registered from every command
     - ``control``: ``ap_pending_command`` at step 3
     - ``a_pending_command``, ``a_merge_prev``
   * - Input queue tail never advances
     - ``control``: ``ap_beat_queue`` at step 5
     - ``a_beat_queue``, ``a_input_order``, then ``a_entry_state`` and ``a_retire_wait``
   * - Marker seen in the cycle the ALLOC is applied is dropped
     - ``control``: ``ap_entry_state`` at step 4
     - ``a_entry_state``, then ``a_retire``
   * - ``open`` kept high while the beat is queued
     - ``control``: ``ap_retire_wait`` at step 6, run with only that assertion kept, because
       ``ap_closed_after_beat`` fails first at step 5
     - ``a_closed_after_beat`` first, ``a_retire_wait`` later
   * - Strobes of a read or prefetch ALLOC taken from its unused write data
     - ``delivery_low``: ``ap_entry_data`` at step 4
     - ``a_entry_data``, then ``a_line_load``, ``a_slot_state`` and ``a_bank_data``
   * - Beat of the merged line read from the queue tail
     - ``delivery_low``: ``ap_line_load`` at step 6
     - ``a_line_load``, then ``a_slot_state`` and ``a_bank_data``
   * - Fill slot never waits for its invalidate to complete
     - ``delivery_low``: ``ap_slot_state`` at step 7
     - ``a_slot_state``, ``a_slot_inval_wait``
   * - Merged read tracker written at the target count instead of the read count
     - ``delivery_low``: ``ap_track_place`` at step 5
     - ``a_track_mshr``, ``a_track_slot``, then ``a_track_not_lost``

Under ``make formal`` itself such a change shows as an induction step that fails, so the task
ends undecided and counts as failed. The bounded runs give the shortest trace from reset instead.

The unit's own assertions were run the same way on seed 1 of the simulation. Each fails on one
of the changes above or on one of these:

.. list-table:: Changed RTL against the unit's assertions
   :header-rows: 1
   :widths: 50 50

   * - Change
     - Fails
   * - Free index still offered while its ALLOC is pending
     - ``a_pending_alloc``, and ``a_input_distinct`` once both MSHRs get a beat
   * - Line buffer write flag registered from every command
     - ``a_buffer_pending``
   * - Row select of a new beat decoded from the row's old index
     - ``a_input_select``
   * - A marker also clears the MSHR's valid bit
     - ``a_queued_valid``
   * - Fill slot stays loaded after it is done
     - ``a_slot_loaded``
   * - Fill slot done while its bank write is still due
     - ``a_slot_jobs``
   * - Next read of a fill slot not cleared at the load
     - ``a_slot_reads``

``a_pending_merge`` fails with ``open`` kept high, ``a_merge_prev`` and ``a_slot_phase`` with the
merge flag registered from every command, ``a_input_order`` with the tail that never advances and
``a_slot_inval_wait`` with the slot that never waits for its invalidate.

Sizes and assumptions
~~~~~~~~~~~~~~~~~~~~~

The MSHR file is proved with 4 MSHRs, 4 ways and 16 sets. The way count is the file's
``WAY_COUNT`` parameter, which defaults to the 16 ways of the package and sets the width of the
way that each MSHR stores for its fill. Its data path is 512 bits wide, so each
delivery task follows one byte lane (0 and 63), which is enough because every lane is built by
the same loop. The MSHR reservations are zero in the proof. The tag pipeline commands follow the
status outputs of the same cycle: ALLOC names ``o_free_index`` with the permit of its partition,
ALLOC names a way below ``WAY_COUNT``, MERGE names an open MSHR with fewer than four targets and
no read target before a write, and a tracker index is not reused while its read is in flight. Memory returns one beat per AR after the
AR, holding it until RREADY. A marker comes once per allocating MSHR from the bank of its set, and
an invalidate is completed only after it was requested.

The read tracker is proved with 4 entries, through its ``ENTRIES`` parameter, which defaults to
the 128 entries of the slice. Allocation follows ``o_part_ok``, with IDs 0 to 3, partitions 0
and 1 and error bursts of up to four beats, which with four entries still covers every pattern of
equal and distinct IDs. Data and prefetch acknowledges come once for a waiting entry, the bypass is
offered only for a chain head, and the R path frees an entry only after its last beat was sent,
in any order. The simulation drops the domain limits. The tracker holds no way, so it needs no
way count.

What is not proved
~~~~~~~~~~~~~~~~~~

The fill slots' bank write, read data and write-through ports are checked only for the tracked
byte and target and the set and way. The error write-through data and the AR order are not
checked, and the AR queue and the MSHR permits enter the proof only through the input contract,
with no invariant of their own. The tag pipeline, banks and WBB around these units are not part
of any proof. Progress of a fill slot after hand-over depends on the ready inputs and is not
bounded. For the same reason the retire bound does not count cycles in which every fill slot is
busy, and an MSHR whose beat waits behind an older beat with a late marker is bounded only once
it is at the head.

Tag pipeline hazard tests
-------------------------

The victim choice sits at T2, so every younger op of a set must take the T4 write of the op ahead
and T3 must replay the op directly behind when the change came too late. These top-level tests
place requests on exact cycles and check data against the model, memory after the set has been
forced out by sixteen held misses, and the partition limits. Where the specification leaves the
order of a race free, they check only that each outcome fits one of the legal orders.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reaches
   * - ``test_review.test_tp1_write_hit_then_same_set_miss``
     - A full or partial write hit to way 7, then a miss of a partition that may only take ways 7
       to 15, 1 to 4 cycles later with hits of another set between
   * - ``test_review.test_tp2_write_hit_ahead_of_hit_and_error_invalidate``
     - A partial write hit to way 3, then a hit of the set, or the invalidate of a failed fill of
       the set in each cycle around its fill beat
   * - ``test_review.test_tp2_write_hit_ahead_of_maintenance_clean``
     - A partial write hit to a dirty line in each cycle around a line clean of it
   * - ``test_review.test_tp3_requests_around_fill_slot_release``
     - A read and a partial write of a missing line in consecutive cycles, swept from 4 cycles
       before to 18 cycles after its fill beat, with a fixed memory latency
   * - ``test_review.test_tp4_limit_and_mask_writes_around_allocation``
     - MAX_LINES lowered to the occupancy, or WAY_MASK moved, in each cycle around six write misses
   * - ``test_review.test_tp5_invalidate_ahead_of_allocation_at_minimum``
     - An allocation that may only evict a line of a partition one above its minimum, swept around
       the invalidate of that partition's failed fill
   * - ``test_review.test_pipe_replays_counted``
     - PIPE_REPLAYS at zero after serialized traffic, counting four back-to-back misses to one set,
       and cleared by COUNTER_CLEAR
   * - ``test_random.test_random_pipeline_hazards``
     - Bursts of two to five ops to one set, partitions at their maximum and minimum, and setting
       writes under traffic, with the occupancy limits polled throughout
   * - ``test_random.test_random_pipeline_hazards_with_join``
     - The same with join builds, checking that the join partition never loses a line
   * - ``test_coverage_regs.test_version_and_replay_count``
     - VERSION and PIPE_REPLAYS, and the unmapped words around them

Maintenance walk and upstream ready tests
-----------------------------------------

``test_walk`` puts the maintenance walk under contention for WBB entries and fill slots and
checks that it ends within its bound. Every test reads MAINT_VISITS after DONE and holds it to
the sum over the walked sets of 2(1 + 2R), or 2(2 + 3R) for a whole-slice command, where R is the
number of ways that hold or await a line in scope at the start. We take R from the model, and count
all 16 ways in a set whose lines race the walk. The time from the MAINT_CMD access to DONE is held
to a cycle budget made from the same bound. No walk rate is specified, so the budget allows 8
cycles for each op of the bound, the memory latency for each recorded way, and one write-back drain
(the longest B delay the test's memory can give) for each write-back and one more for completion.
After the walk the memory image of every line that only the walk touched is compared with the
model, and every line is read back through the scoreboard. Both figures of every case are listed
with their limits in the measurements of ``make test``. The walk ends well inside the budget in
every case, so the budget only catches a walk that is held far beyond its bound.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reaches
   * - ``test_walk.test_mr4_partition_flush_with_contested_entries``
     - A partition flush while two other partitions keep all 16 WBB entries busy with dirty
       evictions. B responses are held and let out one every 64 cycles, then four every 200
       cycles, so every freed entry is contested.
   * - ``test_walk.test_wk1_flush_of_partition_at_wbb_limit``
     - A partition flush while the partition itself holds 12 entries with its own dirty evictions
       (B after 300 cycles)
   * - ``test_walk.test_wk2_slice_flush_beside_dirty_misses``
     - A slice flush of 288 dirty lines beside another partition's read and write misses, whose
       requests must be accepted and answered in every window of the walk. Only the walk writes the
       dirty lines back, so their writes in flight must never exceed four. The walk's write-backs of
       the other partition's lines cannot be told apart from its evictions at the ports, so this
       check does not count them.
   * - ``test_walk.test_wk3_partition_flush_with_error_fill``,
       ``test_walk.test_wk3_partition_invalidate_with_error_fill``
     - A recorded way whose fill is held at the start and then fails, then a write that may only
       take that way. The write arrived after the visit, so it must stay in the cache, dirty.
   * - ``test_walk.test_wk1_partition_flush_beside_waiting_evictions``
     - A partition flush of 96 dirty lines in eight quiet sets while the same partition holds 12
       entries with its own dirty evictions (each B delayed by 200 to 400 cycles) and keeps its
       table share full of misses that wait for an entry, so every entry it frees has a waiting
       request. The misses run until DONE. The budget also allows the writes accepted before the
       start to take their entries, and memory is compared with the model after a final flush of
       the quiet slice.
   * - ``test_walk.test_partition_flush_with_r_stalled``,
       ``test_walk.test_slice_clean_with_r_stalled``
     - A partition flush and a whole-slice clean started while upstream RREADY is held low for
       6,000 cycles, with more reads sent than the read trackers hold and the memory reads of
       partition 1's misses held for the first 2,000 cycles. DONE must not come while those fills
       wait for memory, and the budget is counted from the release. Every read must return the
       model's data in order per ID, and memory must match the model after a final flush.

MR-4, WK-2 and both WK-1 tests also count each partition's writes in flight at every edge (at most
12), and every test watches the upstream readies as ``test_ready`` does.

In ``make test`` on this RTL the walk beside waiting evictions ends after 11,004 cycles of its
65,184-cycle budget on the small build (17,694 of 93,856 at full size), with MAINT_VISITS at 498
against a bound of 1,024, and the partition at 12 writes in flight in 55% of the walk's cycles.
With RREADY low, the small build's partition flush is done 2,271 cycles after its start, soon
after the held fills return. At full size the walk alone outlasts the stall and ends 2,268 cycles
after the release.

``test_ready`` covers the registered readies and the skid registers. A monitor fails when ARREADY,
AWREADY or WREADY is high at an edge where reset is low or inside the init walk.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reaches
   * - ``test_ready.test_parked_read_beside_write``
     - Reads of one partition with R held until its tracker share of 68 is used. Exactly one more
       handshake completes and waits in the skid register, while writes of another partition are
       accepted and answered on AW.
   * - ``test_ready.test_parked_write_beside_read``
     - Writes of one partition waiting for a held fill until its table share of 17 is used and one
       more waits in the skid register with its W beat on the bus. WREADY must stay low for that
       beat, reads of another partition go through, and the write lands once the fill returns.
   * - ``test_ready.test_reset_with_parked_requests``
     - A reset with a read miss and a write miss in the skid registers. Memory sees neither after
       the reset, and both lines read back as memory holds them.
   * - ``test_ready.test_requests_on_the_reset_edge``
     - AR, AW and the W beat of an accepted AW all raised in the cycle reset falls. No ready may be
       high at that edge, and none of them is acted on after the reset.
   * - ``test_ready.test_every_port_in_first_cycle_after_walk``
     - AR, AW with its W beat, and an APB write, all in the first cycle the channels are ready
       after the init walk, twice
   * - ``test_ready.test_maint_waits_for_parked_write``
     - A write to a dirty line of partition 1 waits in the AW skid register, because the partition's
       17 table entries hold reads that wait for an MSHR behind a held fill (partition 2 reserves
       every MSHR but one). A clean or flush of the line, of partition 1 or of the slice is then
       written, and the fill is released 400 cycles later. The command must not be done before the
       write has entered the table, and at DONE memory must hold the write merged over the line.
       The six cases also send the W beat only after the command, or place the AW handshake in the
       MAINT_CMD setup phase
   * - ``test_ready.test_parked_write_after_maint_start``
     - The same set-up with the write accepted after the MAINT_CMD access phase, so its order
       against the visit is free. A line command must complete while the write is still parked.
       Memory must hold the line's value at the command or the write, and a later read returns the
       write (from memory after a flush exactly when memory holds it)

Both modules run on the default, lean and small builds. The tests with waiting evictions and with
RREADY low have not been run against any earlier RTL, so it is not known whether they fail on the
walk without its WBB claim. We also ran the other tests against the RTL as it was
before the walk record and the skid registers. Against the walk without its record and WBB claim
(small build), MR-4 and WK-2 fail on the four-entry check, and WK-1 and WK-3 fail on the read of
MAINT_VISITS, which was not mapped. Against the ingress without skid registers (all three builds),
the two parked-request tests fail because the channel took no request beyond the partition's share.
Against the maintenance start that waited only for writes in the request table (all three builds),
every case of ``test_maint_waits_for_parked_write`` fails, because memory keeps the line's old value,
and the line commands are done while the write still waits in the skid register.

Coverage
--------

The simulator counts no line or branch coverage, so we measure it with Verilator. ``make coverage``
runs the whole top-level cocotb suite under Verilator on the default, lean and small builds. These
are the runs of ``make -C dv test-verilator``, whose models are built with ``--coverage-line`` and
``--coverage-user``. Each run writes its own ``coverage.dat``, ``verilator_coverage`` merges them
into one lcov tracefile, and ``dv/coverage/coverage.py`` sums that tracefile per file of ``rtl/``.
The testbench top and the RAM macro models are not counted.

Verilator has no separate switch for branch coverage. ``--coverage-line`` gives a point to every
block of statements and to each arm of every ``if``/``else``, ``case`` item and ``?:``, and we
report those arms as the branches. A line is covered when a point on it was hit. Points are merged
over instances and builds, so a line counts once it is reached in any instance of any build.

The target fails when any of these holds:

* lines or branches of ``rtl/`` in total are below 90%
* a bin of a test plan cover point (``dv/tests/crl_cov.py``) is empty and not excluded
* a top-level run failed, unless its test is listed in ``dv/tests/known_failures.txt`` and failed
  with the message listed there, which the testbench summary checks in the same way for ``make test``
* a run left no coverage data or no cover point data, an exclusion matches nothing, or the
  tracefile holds a line that the script cannot read

``make ci`` runs the target beside its other steps. Each Verilator
run may take 30 minutes (``VL_RUN_TIMEOUT``), twice the simulator's limit, because the coverage
models run slower and the maintenance tests wait out their walk limit until the tag pipeline takes
maintenance ops.

The report goes to ``build/coverage/report.txt`` (``COVERAGE_DIR`` moves it). It lists every file,
every missed line and branch arm with its source text, the cover points and the exclusions that
were applied. The merged tracefile and sources annotated with their counts are placed beside it.

Cover points
~~~~~~~~~~~~

The test plan's cover points are sampled by the tests that reach each case, after the checks of
that case have passed, so a failing test leaves its bin empty. The maintenance points are sampled
by ``test_maint``. ``top.maint.command`` has one bin for every OP and SCOPE, filled when DONE has
been seen and MAINT_STATUS and MAINT_CMD match the model. ``top.maint.case`` holds the refusals
(while busy, for SCOPE 3 and during the init walk), the DONE interrupt and the release of the join
partition by a flush. The predictor's distant insertion is ``top.predictor.insertion_rrpv``, and
the feedback level rules (step up, step down, low accuracy to the minimum) are
``top.feedback.level_rule``. ``top.feedback.limit`` holds a step up at the maximum and a step down
at the minimum, where the level stays.

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line with its reason, and the script
applies them. A target finds its lines by their text (a line holding some text, the lines from one
text to the next, or the first line holding some text after an anchor), or gives a line range that
must name the text of its first line. An exclusion therefore cannot drift onto other code as the
RTL changes, and one that matches nothing fails the run. We exclude only what cannot be reached
from the ports of a correct design, and points that Verilator does not count although they run.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Reason
   * - Every ```ifndef SYNTHESIS`` region
     - Assertions, and the shadow logic that only feeds them, are left out of synthesis. Verilator
       also gives the body of a property with ``$stable`` a line point that it never counts.
   * - ``crl_ingress_wait.sv``, ``default`` arm of the wait kind ``case``
     - The wait kind is a 3-bit enum with all eight values listed.
   * - ``crl_regs.sv``, ``default`` arm of the partition register write
     - A write to a reserved partition word gets PSLVERR and never reaches the write.
   * - ``crl_regs.sv``, ``default`` arm of the feedback count read
     - The count word is two address bits, and all four values are listed.
   * - ``crl_regs.sv``, ``default`` arm of the feedback settings write
     - A write to a settings word above FB_MIN_LEVEL gets PSLVERR and never reaches the write.
   * - ``crl_pkg.sv``, the join and stash arms of ``alloc_part_of``
     - Verilator counts no arm that ends in a ``return``. The merged counts enter the function
       16,037,532 times and take the else of the join test 15,969,816 times, so the join arm ran
       67,716 times but reads zero. The join and stash tests check the owner these arms return.

A bin can also be excluded only while the tests that fill it fail, written as
``bin POINT=BIN while TEST...``. The script fails when a named test no longer fails with the
message listed for it in ``dv/tests/known_failures.txt``, and, like any other exclusion, when the
bin is no longer empty.
Every such exclusion holds a bin that only a maintenance command can fill, and goes once commands
complete.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Bins
     - Filled by (known failures)
   * - ``top.maint.command``, every OP and SCOPE
     - ``test_maint.test_clean_idle``, ``test_invalidate_idle`` and ``test_flush_idle``, and
       ``test_maint_registers`` for three of them
   * - ``top.maint.case``, DONE interrupt
     - ``test_maint.test_maint_registers``
   * - ``top.maint.case``, join release
     - ``test_maint.test_dr5_join_release_full_set``
   * - ``top.review.case``, TP-2 maintenance clean
     - ``test_review.test_tp2_write_hit_ahead_of_maintenance_clean``

One bin is excluded for good without being shown unreachable. ``TP-1 distance 1`` of
``top.review.case`` stays empty because, on this RTL, the miss one cycle behind the write hit
takes another way (see Known issues, Verification gaps). The TP-1 test still checks the data at
that distance. The exclusion should be revisited whenever the victim choice changes.

Tests for coverage
~~~~~~~~~~~~~~~~~~

The first measurement left the registers, the write-back buffer and the noalloc paths of the tag
pipeline short of the goal. Two test modules reach them from the ports, with expected values from
the reference model. They run on the default and lean builds.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reaches
   * - ``test_coverage_regs.test_register_map``
     - Every register and reserved offset, read and written with random byte strobes, and writes
       to read-only registers
   * - ``test_coverage_corners.test_every_partition``
     - Reads and partial writes from all 16 partitions, with their counters
   * - ``test_coverage_corners.test_way_mask_noalloc``
     - Noalloc reads and writes and a dropped prefetch of a partition with an empty way mask
   * - ``test_coverage_corners.test_wbb_unsent_entries``
     - Reads served from unsent WBB entries, a partial write merged into one, a full-line write
       that cancels one, a full WBB, and WBB hits behind a stalled R channel
   * - ``test_coverage_corners.test_wbb_sent_entry_overtaken``
     - A full-line write over a sent entry, and a second write-back of the line held until the
       first one has its B
   * - ``test_coverage_corners.test_all_ways_pending``
     - A miss to a set whose 16 ways all wait for fills
   * - ``test_coverage_corners.test_noalloc_read_with_mshrs_busy``
     - A noalloc read while every MSHR is busy
   * - ``test_coverage_corners.test_random_noalloc_partitions``
     - Random traffic in which two of four partitions allocate nowhere
   * - ``test_coverage_corners.test_read_behind_partial_noalloc_write``
     - A read of a line whose partial noalloc write is still in the WBB
   * - ``test_coverage_corners.test_feedback_levels_held_at_limits``
     - A step up at the maximum level and a step down at the minimum, both held, checked against
       the model's levels and the throttle sideband

The last two failed when they were written: a read of a line whose partial noalloc write waited
in the WBB got the entry's bytes, with stale data where the strobes were clear, although the
outcome table says a partial entry is waited for. The tag pipeline now makes such a read wait, and
both tests pass.

Results
~~~~~~~

``make coverage``, in the last ``.ci/run``, measured 99.6% of lines (3,280 of 3,292) and 99.1%
of branch arms (1,826 of 1,842) of the slice's RTL, and the target passed. Every bin of the test
plan's cover points was hit, except TP-1 at distance 1, which is excluded as listed above. The
misses are in the WBB's entry state (a walk cancel and the wake on a drained read, 3 lines and 5
arms), the maintenance engine's unreachable default and last-set arms, the ingress table's spare
count (a function whose arms end in a return) and two saturation arms of the feedback and the
ingress wake. The regulator's RTL is measured apart and is described in its own Verification
document. The figures below are from the release run, for files that were then under 100%.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24

   * - File
     - Lines
     - Branches
   * - ``crl_feedback.sv``
     - 173/173 (100.0%)
     - 53/55 (96.4%)
   * - ``crl_ingress_table.sv``
     - 196/199 (98.5%)
     - 71/72 (98.6%)
   * - ``crl_ingress_wake.sv``
     - 37/38 (97.4%)
     - 29/31 (93.5%)
   * - ``crl_maint.sv``
     - 134/136 (98.5%)
     - 116/118 (98.3%)
   * - ``crl_regs.sv``
     - 274/275 (99.6%)
     - 254/255 (99.6%)
   * - ``crl_wbb.sv``
     - 337/340 (99.1%)
     - 150/154 (97.4%)
   * - Total of ``rtl/``
     - 3210/3220 (99.7%)
     - 1802/1814 (99.3%)

The step took 1,685 s of wall time beside the other steps of ``.ci/run``.

The misses are not excluded. The wake credit of the ingress (``crl_ingress_wake.sv``) saturates
only when more than 15 frees are owed to waiters at once, and the wake on a draining WBB read
queue (``crl_wbb.sv``) needs that queue full. The feedback counts saturate only after 65,535
events in one interval, and the interval timer only after 2^32 cycles. The spare count of the
ingress table steps in a function whose arms end in a return, which Verilator does not count, as
in ``crl_pkg.sv``. The spare count itself moves in every test that fills the table. The default
arms of the maintenance engine's state case and of the register write merge's feedback word case
cannot be reached, because every state and every writable feedback word is listed.

Maintenance and reset
---------------------

The maintenance tests (``dv/tests/test_maint.py``) run on the default, lean and small builds, and
take their expected values from the maintenance part of the reference model
(``dv/model/crl_maint_model.py``). The model holds MAINT_CMD, MAINT_TARGET and MAINT_STATUS with
their access rules, refuses a start while its init walk flag is set or a command is busy, and
applies a command's walk to its tags when the command starts. It stays busy until the test has seen
DONE on the slice. MAINT_VISITS reads zero in the model until the first start and has no model value
after it, because the number of visits depends on timing. A test that reads it checks it against
the bound given under Maintenance operations in the interface specification.

With traffic stopped the model knows every line, so a test checks the exact lines and data written
back, the partition counters, and, through serial reads afterwards, which lines hit and which go to
memory. The lines are installed by requests sent together, with few enough lines a set that none
is evicted, so the model's outcome does not depend on their order. Only the line commands use sets
installed one request at a time, because there the way matters.

Under traffic the model follows data only. A racing image keeps, for every line, the values that a
read may return. Clean and flush never lose data, so each line keeps one value, and memory must
afterwards hold the value the line had at the start or a later one. While an invalidate runs, a line
in its scope has two sets of values, because the order of a request against the visit of its set is
free. One holds the values for a visit still to come, and the other the values for a visit already
made, which start from what memory can hold and take every later write. Once DONE has been seen only
the second set remains. The invalidate tests keep every set below 16 lines, so nothing is evicted
and memory holds only what it held before the command. Lines in scope that no request
touched must then be gone from the cache (or kept, for a clean), and lines out of scope must stay.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``test_maint_registers``
     - Reset values, MAINT_TARGET under byte strobes, OP 0 and a cleared lane 0 ignored, SCOPE 3
       refused, W1C of DONE and REFUSED, BUSY read only, a start while busy refused, IRQ_ENABLE bit 2
       and ``o_irq``
   * - ``test_flush_idle``, ``test_clean_idle``, ``test_invalidate_idle``
     - Line, partition (stash lines included) and slice scope on a quiet slice: memory writes,
       counters, and hits and misses afterwards
   * - ``test_flush_partition_under_traffic``, ``test_flush_slice_under_traffic``,
       ``test_clean_partition_under_traffic``
     - Memory and cache contents after a command with traffic in other partitions, or on half the
       lines in scope
   * - ``test_invalidate_partition_under_traffic``, ``test_invalidate_slice_under_traffic``
     - Every read returns an allowed value while the invalidate races the traffic
   * - ``test_dr5_slice_flush_full_set``, ``test_dr5_join_release_full_set``
     - A set of 16 dirty lines flushed, and 13 dirty join lines of one set released, under traffic
       and within a bounded time
   * - ``test_dr11_flush_with_victim_in_wbb``, ``test_dr11_flush_after_held_write``
     - DONE only after a victim with a slow B was written, and a write held behind a fill before the
       command reaches memory
   * - ``test_r2_overtake_during_clean``, ``test_r2_overtake_during_flush``
     - A full-line write over an unsent WBB entry during a command: memory receives the old line, then
       the new one
   * - ``test_r4_busy_set_does_not_hold_walk``
     - A command completes in bounded time under a stream of misses to one set
   * - ``test_mr3_refilled_way_during_partition_flush``
     - A partition flush completes, with every dirty line written back, while the partition streams
       misses into the one way its WAY_MASK allows in one set, each sent right after the last fill
   * - ``test_walk_holds_four_wbb_entries``
     - A partition flush of six sets with six dirty lines each, against 300-cycle B responses,
       never has more than four write-backs in flight and reaches four. MAINT_VISITS lies between
       one pass per write-back and the bound of the interface specification
   * - ``test_flush_partition_at_its_wbb_cap``
     - A partition flush completes, with its dirty lines written back, while the same partition keeps
       its 12 WBB entries busy with dirty evictions against 400-cycle B responses. The flush also
       completed on the RTL before the WBB claim, so the test shows the claim at work but cannot
       tell that it is there
   * - ``test_pending_fills_in_scope``
     - Lines whose fills are held when a flush or invalidate starts are handled once the fills land,
       and the command is not done before
   * - ``test_read_behind_eviction_of_cleaned_line``
     - A read of a line one to four cycles behind the miss that evicts it into a second WBB entry,
       while the clean's write-back of the line waits for its B: read data, both write-backs in
       order, and ``a_newest_unsent_first`` on the lookup in the new entry's first cycle
   * - ``test_invalidate_keeps_wbb_entries``
     - Victims waiting in the WBB, one sent and one unsent, still reach memory during an invalidate
   * - ``test_dr13_start_during_init_walk``
     - A start in the first cycle after reset and one later in the init walk are refused, BUSY
       stays clear, and a start after the walk is taken
   * - ``test_reset.test_reset_during_maintenance``
     - Reset halfway through a partition flush with traffic: the maintenance registers read zero,
       memory holds old or written data only, and every line misses afterwards
   * - ``test_reset.test_apb_first_cycle_after_reset``
     - APB reads and writes whose setup phase is the first cycle after reset, with no wait state
   * - ``test_reset.test_axi_first_cycle_after_reset_and_walk``
     - A read and a write held valid from the first cycle after reset, and from the first cycle
       after the init walk, accepted exactly when the channel becomes ready. ARREADY and AWREADY
       must rise in the same cycle, within three cycles of the walk's length.
   * - ``test_reset.test_reset_first_cycle_*``
     - One test each for upstream R, upstream B, downstream AR, the write-back's AW and W, the
       interrupt and the throttle strobe (not in the lean build, which has no feedback): the
       output is held high behind a low ready, the reset falls with the peer's ready raised, and
       every valid and ready must be low in that first reset cycle, with no transfer on the edge
       that samples the reset and memory unchanged after the walk
   * - ``test_reset.test_one_cycle_reset_with_reads_outstanding``
     - Resets of exactly one cycle with 24 or more reads outstanding (waiting for fills, or with
       R stalled) and with writes waiting, each followed by 400 random requests checked against
       the model rebuilt from memory at the reset, and a flush compared with the model's image

``test_reset`` runs on the default, lean and small builds. Its walk length is SETS cycles, or 2,048
cycles in the small build, whose predictor clears its counters eight a cycle. ``test_smoke`` takes
the same walk length from the build and runs whole on the small build too.

The register accesses of these tests are driven on the APB pins directly, so that a setup phase
falls on a chosen cycle. A WBB entry presented on a stalled AW channel already counts as sent, so
the R-2 tests hold the channel with an earlier write-back and overtake the entry queued behind it.

Downstream partition
--------------------

Every downstream AR and AW carries a partition in AxUSER (see the interface specification,
Ports). The serial tests (``test_serial``) compare it with the reference model, which gives every
memory read the partition of its MSHR and every write the owner of its line, or the partition of
the writer for a noalloc write and the bytes of a failed fill. The partition of a request is the
one it would allocate in, so a join build carries the join partition and any other stash write
STASH_PART.
A merge keeps the partition of the
request that allocated the MSHR, so a prefetch promoted by a demand read still reads memory with
the prefetch's partition. ``test_promoted_prefetch_partition`` holds ARREADY low so that a write
and a read of another partition merge before the prefetch's AR is sent, and then evicts the line.
``test_partition_of_each_memory_request`` goes through the other rules from partitions other than
zero: a failed fill with write bytes, a stash miss, noalloc reads and writes, a stash write that
cannot allocate, join builds and the flush of the join partition, and the write-backs of all
their lines.

Under concurrent traffic (``test_random`` and the soak) the model cannot say which request missed,
so ``dv/tests/crl_part_check.py`` works it out from the port traffic. The request that allocated
the MSHR of an AR entered the table before the AR, after the one that allocated the line's
previous AR, and after every demand read of the line that was answered before the fill, since that
read would otherwise have merged and waited for the fill. A write of a whole line carries the
partition of the line's last AR, or of a full-line write that entered after it but no later than
the last write whose bytes the line still holds. A partial write is known by its bytes, which must
be those of a write to the line, and after a failed fill it may carry the partition of that fill's
MSHR instead. The partition of each of these requests comes from its AxUSER, STASH_PART and
JOIN_CTRL as they were while it was in the slice. Where requests of several partitions meet on one
line more than one partition can remain, and any of them is accepted. Prefetches and posted writes
are the usual cause, because their responses do not show when they reached the tag pipeline.

Random soak
-----------

The soak (``dv/tests/test_soak.py``) puts every feature of the slice to work at once, on every
build. Six partitions send demand reads, prefetches, full and partial writes, writes with no
strobe, stash writes, join builds and bursts with AxLEN from 1 to 3 to six sets of one random
choice of sets, with a few lines scattered over the rest of the slice. Each partition has its own
lines in those sets, and one request in ten goes to another partition's lines. A run sends 14,000
requests, which takes 35,000 to 55,000 cycles. The memory gives every read and every write
response its own latency, fails a quarter of the fills of an eighth of the ordinary lines, and
answers one write in fifty with SLVERR. Every 2,500 cycles the soak
draws new ready and valid gaps for all five channels on both sides, a new latency range and a new
limit on outstanding requests, from 4 to 40.

Meanwhile the APB port changes the way masks, minimum and maximum occupancies, MSHR reservations
and weights of the six partitions, STASH_PART and JOIN_CTRL.ENABLE, and starts maintenance
commands of every OP and SCOPE. A line command names one of the six sets and a random way, and a
partition command names the join partition three times in ten. While a command runs, the soak also
tries to start another one, and while none runs it asks for SCOPE 3. The settings a run writes, and
the maintenance registers, are kept by the reference model, whose maintenance part decides each
start. Each run also reads every line back, flushes the whole slice and compares memory.

Data is checked against an image of the lines in ``dv/model/crl_soak_model.py``. Requests to one
line take effect in acceptance order, so a line has one value as long as no invalidate races it,
and a read must return it. While an invalidate runs, a line that it may cover has more than one
value, because the visit of its set may come before any of the writes accepted since the start.
Values for a visit already made start from any value memory held for the line since the start,
and take the writes that followed the visit. After DONE a line that the command surely covered
keeps only those, and a line it may have covered keeps both. A partition command surely covers a
line only if that partition is the only one that can have owned it, counting the stash and join
partitions of the requests to it, and a line command never surely covers a line, because the way
of a line is not known under traffic. A read that nothing raced narrows its line back to the one
value it returned. A read may get SLVERR only if a fill of its line failed after it was accepted.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Rule
   * - Read data and order
     - Every OKAY read returns a value its line may hold at its place in the line's order, a
       prefetch returns zero data, error bursts return AxLEN+1 SLVERR beats of zero data, reads of
       one ID return in acceptance order and B responses in acceptance order
   * - No write lost or doubled
     - After the closing flush, memory holds each line's value, and every full-line write to memory
       during the run carried a value that its line held at some time
   * - Maximum occupancy
     - OCCUPANCY, polled through the run, never exceeds MAX_LINES (or, for 16 cycles after a lowered
       maximum, the old one)
   * - Join lines
     - The join partition never holds more lines than its four join ways in the three join sets, and
       its occupancy never falls between two polls unless a maintenance command or a change of
       JOIN_CTRL came between them
   * - Downstream order
     - A line never has two downstream transactions in flight, and ARID and AWID stay in range and
       are never reused while in flight
   * - Write order at memory
     - The writes of one line reach memory in the order of the versions they carry, where version k
       is the line after the k-th write to it in table order. A full-line write carries the versions
       whose value it holds and a partial one the writes whose bytes it holds, and each must carry
       a newer version than the write of the line before it
   * - Downstream partition
     - Every AR and AW carries a partition that one of the requests that may have caused it gives
       (see Downstream partition)
   * - MSHR retirement
     - The first R beat of a read that a fill served comes within 256 cycles with RREADY high of
       that fill beat and of the R beat of the read ahead of it on its ID. A fill serves a read when
       it is the last fill of the line before the read's R beat and the read entered the table
       before it, whether ahead of the fill's AR or after it.
   * - Maintenance
     - DONE within 16 cycles a set plus 20,000 cycles, MAINT_STATUS as the model says after DONE is
       cleared, and for a clean or flush memory holds a value that each line surely in scope had
       since the start
   * - Refusals
     - A start while a command runs sets REFUSED and keeps MAINT_CMD, unless the running command
       completed just before, in which case the new one must be running. SCOPE 3 is refused.
   * - Errors
     - ERROR_STATUS shows exactly the kinds of error seen downstream, ERROR_ADDR names one of the
       errors taken within four cycles of the first, and ``o_irq`` follows IRQ_ENABLE
   * - Occupancy after the closing flush
     - Zero in all 16 partitions

The specification gives no cycle figure from a fill to the R beats it serves, so the bound of the
MSHR retirement check is the soak's own. The worst wait of a run is recorded in its measurements.
The ports do not show which request allocated an MSHR, so a read that entered ahead of the fill's
AR counts as primary and one that entered after it as merged. The log of a run gives the number of
each that was checked, and a run in which either number is zero fails. A read is left out when a
write of its line may have entered ahead of it while the fill was pending, because that write waits
for the fill and then perhaps for a WBB entry, and the read waits behind it (see the interface
specification, Where requests meet). The allocating request entered before the AR and after every
demand read of the line answered before the fill beat, since such a read would otherwise have
merged. A write with strobes set therefore counts when a read, prefetch or partial write of the
line entered after that demand read, before both the AR and the write. A partial write that
allocated the MSHR itself holds nothing back, so it does not count on its own. No partition's
minimum occupancy is checked, because maintenance and failed fills lower the occupancy of any
partition.

Cover points
~~~~~~~~~~~~

``top.soak.maint_meets`` has a bin for every OP, SCOPE and request kind (demand read, prefetch,
partial write, full write, stash write, join build). The ports do not show when the walk visits a
set, so the soak spreads the run of a partition or slice command evenly over the sets from the
start to DONE and takes a request as meeting the walk when it was in flight in its set's stretch,
widened by 16 cycles on either side for the time a request spends in the request table and the
tag pipeline. A write counts as in flight until its B. A line command has its set for the whole
run. The join bins are filled only on the builds with the join partition. ``top.soak.case`` holds the other cases the soak must reach: a way mask or a
maximum written while a miss of that partition is in flight downstream, a release of the join
partition (a flush or invalidate of it with join enabled) after join writes with requests
outstanding, a demand read accepted while the downstream read of a prefetch of its line is in
flight, a request to a line whose write-back is in flight downstream, both refusals, both error
kinds, both error bursts and a change of each other setting.

``make test`` hands these points to the testbench summary with ``--require-cover``, which fails the
summary when any of their bins is empty over the soak runs of the list. The CI seeds also run under
Verilator, so the coverage target sees the same bins.

Seeds and cases
~~~~~~~~~~~~~~~

``make test`` runs seeds 1 to 4 on each of the default, lean and small builds. ``make soak
SEEDS=N`` runs N further seeds on each build, from seed 1001, and fails in the same way. A case
file ``dv/tests/cases/soak-BUILD-NAME.txt`` holds the seed and the knobs of a run that found a
fault, one ``name value`` pair a line (the knobs are listed in ``KNOBS`` of the test), and
``make test`` runs every case file on its build. A run that fails only on an RTL assertion, and so
only in the simulator's exit status, is listed in ``dv/tests/known_failures.txt`` by its run name
alone (``default/soak-1001`` for seed 1001 on the default build), with a pattern that a line of its
``sim.log`` must hold. With ``CRL_SOAK_TRACE=1`` a run
writes every accepted request and register write, with its cycle, to ``soak_trace.txt`` in its run
folder.

Results
~~~~~~~

``make soak SEEDS=10`` was run from seeds 1001, 1011 and 1021 on the RTL before the registered
readies, the bounded maintenance walk and the last timing changes, which makes 30 seeds on each
build and 90 runs of 14,000 requests. Every check of the soak passed in every run, and every bin of the
soak's cover points was hit in each batch of 30. Two runs failed only on the tag pipeline assertion
``a_newest_unsent_first``, seed 1008 on the default build and seed 1015 on the lean build, both
while a partition clean or flush ran. The cause was the tag match's age order of the WBB entries,
which took a newly allocated entry one cycle late, so a lookup in that cycle could pick an older,
already sent entry of its line. It is fixed, both runs are kept as cases that ``make test`` runs,
and ``test_maint.test_read_behind_eviction_of_cleaned_line`` reproduces it directly. An
earlier form of the soak met the same assertion on the default build at seed 1. A batch of 30
runs took 7.5 to 9.5 minutes with three jobs on a shared machine, and the soak part of ``make
test`` (then six seeds and two cases) took one to two minutes with three jobs. The six CI seeds of
that time also passed under Verilator and fill every bin there, which was checked with the testbench summary. A whole
``make coverage`` run with the soak has not been made.

Seeds 3 and 4 joined the CI seeds when a merge of other changes left seeds 1 and 2 without a
whole-slice invalidate meeting requests. Seed 3 on the small build then found a hang: a maintenance
op that had replayed alone was withdrawn by the engine to wait for a fill or a WBB entry, and the
tag pipeline kept the ingress grant low for an op that was no longer offered. The alone mode now
holds the grant only while the engine offers its op, the run is kept as the case
``soak-small-alone-wait.txt``, and seeds 1 to 4 pass on every build with every bin of the soak's
cover points hit (``make soak SEEDS=4 SOAK_FIRST_SEED=1``).

On the RTL before the last round of timing changes, ``make soak SEEDS=10`` (seeds 1001 to 1010
on each build, 30 runs) first passed 29 runs. Seed 1008 on the small build failed the check on full-line writes to memory: a
write-back carried the value its line held after a partial write and before a later full write,
with a partition invalidate visiting the set between an earlier write and the partial one. That
value is allowed, but the soak image kept only the values a line can end with after such a race,
not the ones it passes through. The image now keeps those too, its unit test
``test_invalidate_history_holds_values_between_writes`` fails without the change, and the run is
kept as the case ``soak-small-writeback-history.txt``. After the change ``make soak SEEDS=10`` passed
all 30 runs on that RTL, with every bin of the soak's cover points hit.

On the release RTL, ``make soak SEEDS=10 JOBS=4`` (seeds 1001 to 1010 on each build) passed all
30 runs in 8 minutes, with every bin of the soak's cover points hit, and ``make test`` in the
release ``.ci/run`` passed seeds 1 to 4 and the four cases on every build.

We checked that the soak can fail by running it on copies of the RTL with three rows of the
mutant table. m11 fails the downstream check (a read of a line while its write-back is in flight),
m29 fails the read data check, and m31 trips RTL assertions while the soak's own checks pass.

Continuous integration
----------------------

CI runs ``.ci/run`` on a clean clone. The script installs the Python packages into ``build/venv``
and calls ``make ci``, which runs lint, the testbenches (``make test``), the synthesis lint
(``make elab``), the proofs, the CI mutants and the Verilator coverage.

These steps run side by side and share one pool of job slots, one a core. ``nproc`` gives the
number, and ``JOBS=N`` on the make command line overrides it. Every make below ``make ci`` takes
its slots from that pool rather than opening its own, and the mutant runner takes a slot for each
run beyond its first. The load therefore stays near one job a core, which matters because every
run has a wall-clock limit. A step's output is held back until the step ends and is then printed
in one piece, so the log reads as if the steps had run one after another in the order they
finished. Inside a step every run goes on after a failure, as before, and a failed step fails
``make ci`` whatever the others did. The log ends with a table of the steps, each with its result,
wall time and CPU time (summed over every process the step started), followed by
``steps: 6 passed, 0 failed``.

A long test module runs in parts, so that no single run holds up the suite. ``test_maint`` is split
into four runs on every build, in the simulator and under Verilator (``test_maint_PARTS`` in
``dv/Makefile``). Part K runs every fourth test of the file from the Kth, selected through
``COCOTB_TEST_FILTER``, and the last part runs every test that the other parts do not name, so a
new test is never left out. The parts report under the module's name (for example
``default/test_maint.test_flush_idle``), so the known failures and the coverage merge see no
difference. cocotb seeds each test from its own name, so a test draws the same values in a part
as in the whole module. The whole module stays a make target for single runs, such as the
mutants'. Another module is split by adding its own ``_PARTS`` line.

Each Verilator build is compiled once and shared by all of its runs. The simulator compiles the
slice at every run, in well under a second of CPU time against several seconds to a minute or more
of simulation, so a compiled image is not reused.

Run time
~~~~~~~~

The last ``.ci/run``, on a clean clone of main with both blocks and an empty HOME, passed in
49 minutes 30 seconds (2,970 s) on 8 cores with nothing else running, which misses the half hour
that CI aims at (see the known issues). Its closing table gave:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Step
     - Wall time (s)
     - CPU time (s)
   * - ``coverage``
     - 2,937
     - 5,878
   * - ``test``
     - 2,550
     - 4,752
   * - ``mutants-ci``
     - 2,794
     - 9,833
   * - ``formal``
     - 1,246
     - 1,635
   * - ``lint``
     - 14
     - 29
   * - ``elab``
     - 2
     - 4
   * - ``.ci/run`` in all
     - 2,970
     - 22,131

The slice's release run, before the regulator was added, took 28 minutes 25 seconds (1,705 s,
11,716 s of CPU time).

The CPU time is the better guide on a shared machine. Its 369 minutes would come to about three
hours of wall time on 2 cores, plus the package install, because the longest single runs take
only a few minutes of CPU time. The mutants take the largest share, much of it in the Verilator
builds of a unit testbench for every unit row. A new step, such as a soak, is added to
``CI_STEPS`` in the top makefile and shares the same slots.
