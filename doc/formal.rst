Formal proofs
=============

Six units carry SymbiYosys proofs: the window (gbf_win), the focal point
issue (gbf_txd), the sequencer (gbf_seq), the memory writer's in-flight write
table (gbf_cmp_axi), the register file's fault queue (gbf_reg_fault) and the
link receiver's entry stream (gbf_lnk_rx). Each
proof is a small harness
under ``dv/formal/<unit>/`` that instantiates the unit, constrains its inputs
with assumptions and checks immediate assertions, with one ``.sby`` file that
holds its tasks. The same properties are written as concurrent SVA in the
unit's checker in ``dv/checkers/``, so they are also checked in every unit
test under Verilator. Every harness applies reset in the first clock only and
leaves it released after that. The reset fault proofs at the end of this page
have their own harnesses and assert reset at will.

Running the proofs
------------------

The targets are in ``dv/formal/formal.mk``, which the Makefile includes.
From the top of the repository you run every task with::

    make formal

A single task runs as ``formal.<unit>.<task>`` (for example
``formal.txd.order``). Each task writes its work directory and log to
``build/formal/``. A task fails when SymbiYosys reports anything other than
PASS, which includes a counterexample, an error, an undecided induction and a
run past ``FORMAL_TIMEOUT`` (600 s). The cover tasks pass only when every
cover statement is reached, which shows that the assumptions of the harness
leave the interesting behaviour reachable.

Results
-------

Every task passed in each of the runs below, on commit ``e162ffe``. The run
times are the minimum, median and maximum of ten runs of ``make formal``, in
seconds, as the target prints them. Both sets ran on two cores (``taskset -c
0,1``) of an eight-core machine whose other cores were idle. The first set
ran as CI runs the proofs on a two-core machine (``make -j2
--output-sync=target formal``).
The second started all tasks at once with
``make -j8 --output-sync=target formal``, four jobs to a core. The slowest
task stays below a tenth of the 600 s limit. Yosys writes the same model in
every run, and every task other than win.prove runs a solver that takes the
same steps on it each time, so its time only follows the share of the
processor that it gets. PDR proves win.prove in its first frame. The link
receiver tasks (lnk.stream, lnk.flow, lnk.cover and lnk.close) were added
after these runs, and their times are given under Link receiver entries. The
sequencer harness gained the read hold assertions after these runs too, so
the seq times predate them. Every task of the current harnesses, and every
reset fault run of ``make formal``, passed in one run of ``taskset -c 0,1
make formal JOBS=2`` on this revision, in 504 s on two cores that other jobs
shared.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Depth
     - ``-j2`` (s)
     - ``-j8`` (s)
   * - win.prove
     - Window safety of bank writes and erasures
     - abc pdr
     - unbounded
     - 1 / 1 / 2
     - 4 / 4 / 5
   * - win.cover
     - Reachability of the cases below
     - smtbmc
     - 12 steps
     - 2 / 2 / 3
     - 7 / 8 / 8
   * - txd.order
     - Every focal point issues once, in order (N = 3, L = 2)
     - smtbmc k-induction
     - unbounded (k = 80)
     - 7 / 8 / 9
     - 33 / 35 / 37
   * - txd.order_single
     - The same for an event of one point (N = L = 1)
     - smtbmc k-induction
     - unbounded (k = 80)
     - 5 / 5 / 6
     - 18 / 20 / 22
   * - txd.order_full
     - The same with a point queue that fills (N = 3, L = 11), and the
       generator takes every point once, in order
     - smtbmc k-induction
     - unbounded (k = 50)
     - 16 / 18 / 20
     - 51 / 54 / 59
   * - txd.pending
     - ``txd_lo_pending`` never falls within an event and never passes a
       point in flight
     - smtbmc k-induction
     - unbounded (k = 20)
     - 5 / 6 / 6
     - 30 / 31 / 32
   * - txd.progress
     - An event with open gates ends within 53 clocks
     - smtbmc k-induction
     - unbounded (k = 60)
     - 3 / 3 / 4
     - 11 / 11.5 / 13
   * - txd.cover
     - Reachability of the cases below
     - smtbmc
     - 80 steps
     - 6 / 7 / 7
     - 24 / 26 / 29
   * - txd.cover_full
     - Reachability of a full point queue
     - smtbmc
     - 66 steps
     - 13 / 14 / 15
     - 43 / 47 / 49
   * - seq.prove
     - Every attempt ends, at most three attempts per event, every event
       resolved within 72 clocks
     - smtbmc k-induction
     - unbounded (k = 40)
     - 9 / 10 / 11
     - 34 / 39 / 44
   * - seq.order
     - After each resolved event the next entry, entry 0 of the next pass or
       the volume end follows, and every transmit request carries the next
       event ID
     - smtbmc k-induction
     - unbounded (k = 40)
     - 5 / 5.5 / 7
     - 22 / 23.5 / 27
   * - seq.cover
     - Reachability of the cases below
     - smtbmc
     - 40 steps
     - 6 / 6 / 8
     - 21 / 23 / 28
   * - cmp.table
     - At most 16 bursts outstanding, each with its own table entry, and no
       two writes of one block in flight
     - smtbmc k-induction (bitwuzla)
     - unbounded (k = 1)
     - 1 / 2 / 2
     - 6 / 7 / 8
   * - cmp.chunk
     - Every accepted chunk gets one AW and 16 W beats, or is killed after an
       error of either engine
     - smtbmc k-induction
     - unbounded (k = 4)
     - 0 / 1 / 1
     - 4 / 4 / 5
   * - cmp.drain
     - Every burst outstanding at an AXI error is answered within 70 clocks
     - smtbmc k-induction (bitwuzla)
     - unbounded (k = 2)
     - 1 / 2 / 2
     - 7 / 8 / 9
   * - cmp.cover
     - Reachability of the cases below
     - smtbmc
     - 40 steps
     - 1 / 1 / 2
     - 4 / 4 / 5
   * - reg.prove
     - Every granted record is queued or counted as lost exactly once, and
       queued records leave in order
     - smtbmc k-induction (bitwuzla)
     - unbounded (k = 2)
     - 0 / 1 / 1
     - 3 / 3 / 4
   * - reg.cover
     - Reachability of the cases below
     - smtbmc
     - 40 steps
     - 1 / 1 / 2
     - 4 / 5 / 7

Window safety
-------------

The harness instantiates gbf_win in the 1x64 build with ``D = 256``, so one
port and its 64 banks are checked. In every clock after reset it asserts that:

* the write enable of each bank wrapper is only high for a sample index
  ``s < txd_lo_pending + D``;
* an erasure is only entered into the erasure map for a slot whose last index
  ``16 slot + 15`` is below ``txd_lo_pending + D``.

The only input rule assumed is the one that gbf_txd guarantees in the
``txd.pending`` task: ``txd_lo_pending`` falls only in the clock after
``seq_evt_start``. Words, slot events, event starts, reads and record
handshakes are free in every clock. The cover task reaches a bank write at
``s = txd_lo_pending + D - 1``.

The prove task runs abc pdr, which proves every property within its first
frame, in under 0.1 s. Five runs wrote the same AIG, and the task
time of 2 to 3 s is spent reading and preparing the design.

The checker assertions ``a_window_safety`` and ``a_erasure_safety`` state the
same rules but skip the clock of ``seq_evt_start``, because the unit
testbench moves ``txd_lo_pending`` in that clock.

Emission of every focal point
-----------------------------

The harness instantiates gbf_txd with N and L fixed by parameters (N = 3 and
L = 2, N = L = 1 in the order_single task, or N = 3 and L = 11 in the
order_full task). It models the sequencer as follows:

* ``seq_evt_start`` comes only between events;
* ``seq_evt_abort`` comes from the clock after a start up to the clock after
  ``txd_reads_done``, as gbf_seq raises it one clock after it sees a failure;
* the event fields are held from one start to the next;
* the configuration is constant, and the tables are never loaded.

The read data of the origin and line tables is cut and left free on every
read, which stands for any table contents while keeping the real read timing.
``win_commit``, ``rxd_row_ready`` and ``cmp_room`` are free in every clock, so
the issue gate can open and close at any time.

The order task keeps its own count of the points of the event and asserts,
for every ``txd_fp_valid``, that:

* an event was started and has not been aborted;
* its last point has not been issued yet;
* the nappe and line are the next ones in the order, nappe by nappe and line
  by line within a nappe;
* the event ID is the one given at the start;
* ``txd_fp_first`` and ``txd_fp_last`` are set on the first and the last
  point only.

It also asserts that ``txd_reads_done`` comes only after the last point of an
event that was not aborted, and at most once per event. Together with the
progress task this shows that an event that is not aborted issues each of its
``N x L`` points exactly once.

These properties are not inductive by themselves, so the order task also
asserts the following lemmas. Each one holds for the design, and together
they make the properties inductive in one step:

* the expected nappe and line and the unit's issue nappe and line
  (``txd_iss_nappe``, ``txd_iss_line``) stay below N and L, and the unit's
  event ID equals the one given at the start;
* while ``txd_running`` is high, the event has been started and not aborted,
  its last point has not been issued, and the origin setup is over
  (``txd_org_armed`` and ``txd_setup_done`` are low);
* while the origin setup is armed or done, nothing of the event has been
  issued, no point is on the port and the issue counters are at the first
  point;
* while ``txd_running`` is high, the issue counters equal the expected point,
  or the point after it when a point is on the port;
* a point on the port while ``txd_running`` is low is the last of the event;
* at most one bit of the last-point flags in the read pipeline
  (``txd_rd_last``) is set, and a set bit means that the last point of an
  event that was not aborted has been issued and its ``txd_reads_done`` has
  not come yet.

smtbmc with yices proves the order and order_single tasks by k-induction and
checks the first 80 clocks from reset as the base case. The base case reaches
the last point of an event that follows an aborted one (the cover task needs
70 clocks for it), so a fault in the issue order normally shows up as a
counterexample from reset rather than as a failed induction step. Note that
the lemmas are stricter than the properties. A change that keeps
``txd_running`` high after an abort, for example, fails a lemma although
nothing more is issued.

The order and order_single tasks run k-induction rather than abc pdr.
SymbiYosys calls PDR as ``pdr -v -l``, and ``-l`` makes it take the outputs
in turns that each get a slice of wall-clock time, so the clauses that it
learns depend on the load of the machine (three PDR runs on one model took
18 s, 84 s and 109 s). The k-induction does the same work in every run, so
its run time only follows the speed of the machine.

Point queue
~~~~~~~~~~~

The generator (gbf_txd_gen) takes a point only while the issue stage has a
place for it in the 32-entry point queue. The place is taken from the credit
``txd_q_space`` when the generator takes the point and given back when the
point is issued, so the credit also counts the points still in the 21 stages
of the generator. An event of six points never uses up the credit, so the
order task never holds the generator. The order_full task runs the same
harness with N = 3 and L = 11. With the issue gate closed, the generator takes
32 of the 33 points and then waits for a place.

The order_full task checks every assertion of the order task and also counts
the points that the generator takes in the event (``gen_take`` outside an
abort). It asserts that:

* the generator's counters (``txd_gen_nappe``, ``txd_gen_line``) point at the
  point that follows those already taken, so every point is taken once and in
  order;
* no point is taken after the last one of the event;
* no point is written into a queue that holds 32 points, unless one is read in
  the same clock.

The induction needs the following lemmas, which are checked as assertions in
the same task:

* the generator's line is below L and its nappe at most N, and its line is 0
  when the nappe equals N;
* the credit and the queue level are at most 32;
* while the event is aborted or its origin setup is armed or done, the
  generator is stopped (``txd_gen_active`` low), its stages hold no point, the
  queue is empty and the credit is 32;
* otherwise ``txd_gen_active`` is high exactly while ``txd_running`` is high
  and points of the event are left to take;
* the points taken and not yet issued equal both the places taken from the
  credit (32 less ``txd_q_space``) and the queue level plus the points in the
  generator stages. The generator's counters therefore lead the issue counters
  by the points in the generator and the queue.

The base case checks the first 50 clocks from reset, and the induction closes
in one step. The cover_full task, with the same sizes, reaches a generator
held by an empty credit at clock 41 and a queue level of 32 at clock 62. A
fault in the credit or in the generator counters while the credit is empty
therefore normally shows as a counterexample from reset. A level of 32 comes
after the base case, so the rule against a write into a full queue rests on
the induction. A base case of 80 clocks took 178 s in one run alone on two
cores, which is why the task stops at 50.

The queue assertions are switched on by the harness parameter
``QUEUE_PROOF``, in order_full and cover_full only. With them, the order task
took 36 s of processor time in one run, against 10 s without them.

The checker ``gbf_txd_chk`` carries the rule against a write into a full queue
(``a_queue_no_overflow``) and a bound on the credit (``a_queue_reserved``).
The count of the points that the generator takes is proved only formally.

Other properties
~~~~~~~~~~~~~~~~

The pending task asserts that ``txd_lo_pending`` never falls within an event,
and that it never exceeds ``lo`` of a point between its issue and its window
read or of the next nappe to issue. The induction needs a few more
invariants, which are checked as assertions in the same task: the next
nappe's limit equals the event base plus the accumulated step, the issue
limit is at most the next one, and the points in the read pipeline are in
increasing order of ``lo``.

The progress task holds every gate open and asserts that an event that is not
aborted reaches ``txd_reads_done`` within 53 clocks of its start. With the
gates open an event of six points takes 45 clocks, and a limit one clock
shorter fails. The
cover task reaches ``txd_reads_done`` and the last point of an event that
follows an event aborted after its first point.

The checker ``gbf_txd_chk`` carries the order, flag, event ID, abort and
pending properties (``a_order``, ``a_first``, ``a_first_after_start``,
``a_last``, ``a_none_after_last``, ``a_event_id``, ``a_abort_stops``,
``a_reads_done_whole``, ``a_pending_below`` and ``a_pending_grows``). The
progress bound is proved only formally, because it needs gates that are
always open.

Retry progress
--------------

The harness instantiates gbf_seq with small limits:

.. list-table::
   :header-rows: 1

   * - Setting
     - Range
   * - ``TRIG_TIMEOUT``
     - 0 to 3
   * - ``EVT_TIMEOUT``
     - 0 to 5
   * - ``SAMPLES``
     - 0 to 1
   * - ``SKEW``
     - 0 to 2
   * - Events
     - 0 to 2
   * - Passes
     - 0 to 2

The configuration is constant, and the tables are never loaded. The table
words, their error flags and the results of the configuration check are cut
and left free. The trigger, ``lnk_lost``, ``win_overrun``,
``txd_reads_done``, the AXI error, the table double-bit error, the volume
done pulse and the host controls are free in every clock, so the environment
can fail any attempt in any way. ``txd_fp_valid`` is free in the clock after
one spent running and low otherwise, as gbf_txd stops issuing at the abort
and at the last point. The sequencer's record output is assumed to
be taken in every clock (``seq_rec_ready`` high), so a full record queue never
holds the engine in these proofs. The harness asserts that:

* the trigger wait of an attempt lasts at most ``max(TRIG_TIMEOUT, 1)``
  clocks;
* a running event lasts at most ``EVT_TIMEOUT + 1`` clocks;
* at most three transmit requests are taken per event, and the sequencer
  never waits to request a fourth;
* after the third failure the retry counter is at its last value, so the
  sequencer moves to the next event or ends the volume;
* when the transmitter takes every request at once, each event is resolved
  within 72 clocks of its fetch;
* a transmit request rises only when no focal point was issued in the ten
  clocks before, so every issued point has read the window.

The event bound is not inductive by itself, so the prove task also asserts
helper invariants, each of which holds of the design:

* the retry counter never reaches 3, a transmit request is held only in the
  request state, and the quiet count never exceeds ``8 SAMPLES + SKEW``;
* the read hold count never exceeds 10, and a point issued ``k + 1`` clocks
  ago leaves a count of at least ``10 - k``;
* in the fetch state the step is at most 4, and from step 1 on no request of
  the event has been taken and the event has run for exactly the step less
  one clocks;
* the count of requests taken equals the retry counter in the request state
  and exceeds it by one while the sequencer is armed, running or resolving,
  and a held request has no quiet time left;
* while armed, the trigger timer plus the clocks spent armed equals
  ``TRIG_TIMEOUT``, and the timer is nonzero unless ``TRIG_TIMEOUT`` is 0;
  while running, the event timer plus the clocks spent running equals
  ``EVT_TIMEOUT``;
* when the transmitter takes every request at once, the clocks ``c`` that
  the event has run so far are bounded by the state of attempt ``a`` (the
  retry counter), as in the table below.

.. list-table::
   :header-rows: 1

   * - State
     - Bound
   * - Request, not yet held
     - ``c + max(quiet, hold) <= 4 + 22 a + 10``
   * - Request held
     - ``c <= 4 + 22 a + 11``
   * - Armed
     - ``c + timer <= 4 + 22 a + 15``
   * - Running
     - ``c + timer <= 4 + 22 a + 20``
   * - Resolving
     - ``c <= 4 + 22 a + 21``

With these invariants every property is inductive, and the task runs
smtbmc k-induction with yices. The induction closes with nine steps. The base
case runs 40 steps, which is longer than the shortest trace to a fourth
request (22 steps), so a fault that breaks an attempt or timer property
within 40 clocks gives a counterexample. A fault that breaks only the 72-clock bound may need a
longer trace than the base case holds, and it then shows as a failed
induction, which also fails the task.

Yosys writes the same model in every run and the solver is deterministic, so
every run does the same work and its time changes only with the processor
share it gets. Two copies of the task on one core took 44 s each, against
21 s for one copy alone.

The cover task reaches the fetch of the next event and the end of the volume
after a third failure, and the fetch of entry 0 of the second pass after the
second entry of the first pass. The checker ``gbf_seq_chk`` carries the
attempt bounds for any timeout values (``a_trigger_wait_ends``,
``a_event_ends``, ``a_attempts_per_event`` and ``a_no_fourth_request``). The
bound of 72 clocks is proved only formally, because it needs a transmitter
that never stalls.

The seq.order task reads the same harness with ``SEQ_ORDER``
defined, which replaces the attempt and event bounds and their invariants by
the properties below. The harness follows the current event in its own entry
and pass counters and counts the transmit requests taken since reset. An
event is resolved when the sequencer leaves the resolve state for anything
but a retry, which is after a completed attempt or after the third failure.
The task asserts that:

* an event is fetched only in the clock after the volume start or after the
  resolve state;
* the first fetch of a volume reads entry 0 in pass 0, and the fetch after a
  resolved event reads the next entry of the pass, or entry 0 of the next
  pass after entry ``EVENTS - 1``;
* nothing is fetched after the last entry of the last pass, and the volume
  ends from the resolve state only after that entry or when an abort is
  pending;
* every ``seq_evt_start`` gives the entry and pass of the current event in
  ``seq_evt_index`` and ``seq_evt_pass``, so a retry runs the entry of the
  failed attempt, and gives the ID of the request just taken in
  ``seq_evt_id``;
* while ``txr_valid`` is high, ``txr_event_id`` equals the number of requests
  taken since reset, modulo 256. Every attempt, a retry included, therefore
  carries the ID after the one of the attempt before, starting from 0, as
  doc/interface.rst requires.

An ``EVENTS`` or ``PASSES`` of 0 is refused by the configuration check, whose
result is free in this harness. The sequencer then runs one entry or one pass,
and the harness expects the same. The pending abort is taken from the
sequencer's own flag (``seq_abort_req``), so an abort without a cause is not
covered by this task.

The induction needs these lemmas, which are checked as assertions in the
same task:

* ``seq_next_id`` equals the count of requests taken, and ``seq_att_id``
  equals it in the request state and is one less while the sequencer is
  armed, running or resolving;
* a transmit request is held only in the request state;
* the followed entry and pass are 0 or below ``EVENTS`` and ``PASSES``;
* the clock after the volume start is the first fetch clock, and the clock
  after the resolve state is the first fetch clock, a retry request, another
  resolve clock or the volume end;
* from fetch step 1 until the event is resolved, ``seq_event`` and
  ``seq_pass`` equal the followed entry and pass;
* ``seq_evt_start`` is high only while the sequencer is running, and the
  fields it gives equal ``seq_att_id``, ``seq_event`` and ``seq_pass``.

smtbmc with yices proves the task by k-induction with a base case of 40
steps. The induction closes with five steps. The task runs apart from
seq.prove because both sets of assertions in one task took 23 s, against
10 s for seq.prove alone and 6 s for the order assertions alone, in single
runs on cores that other formal jobs may have shared. The checker
``gbf_seq_chk`` states the ID rule at every request handshake
(``a_id_step``). The order of entries and passes is proved only formally.

In-flight write table
---------------------

The harness instantiates gbf_cmp_axi alone. Its slot RAM is never written and
the RAM's read data is cut and left free, so the W data is arbitrary while the
W timing is real. Chunks close only into a free slot, which is the rule that
gbf_cmp_wr keeps, with any header flag and beat mask. The volume base is below
4 and the chunk offset below 4, so every chunk falls in one of eight blocks and
chunks of one block meet often. The error flag of the compounding pass, the
volume clear and the record handshake are free in every clock.

In the table and chunk tasks the memory is any slave: ``m_axi_awready``,
``m_axi_wready`` and ``m_axi_bvalid`` are free in every clock, with any
response code, and a B response is assumed only for a burst whose AW was
accepted and that has not been answered yet. The table task asserts that:

* at most 16 bursts are outstanding (AW accepted, B not yet received), and
  their number equals the count of accepted IDs;
* every outstanding burst holds its own valid table entry, and a presented AW
  holds a valid entry of its ID with no burst outstanding and with the AW's
  block;
* no two valid entries hold one block, so no two writes, and no two
  read-modify-writes, of one chunk are outstanding at once. The assertion
  names an arbitrary pair of entries that is fixed for the whole run, which
  stands for every pair.

The induction also needs every slot and every table entry to hold one of the
eight blocks, which is checked as an assertion in the same task. The harness
counts the accepted IDs in a balanced tree of adders, because with a chain of
16 adds the task took about three times the CPU time.

The chunk task follows one arbitrary accepted chunk from the clock it closes.
It asserts that its slot is not refilled while the chunk waits, that the
chunk passes the AW stage exactly once, and that it then has either:

* one AW with its own block, presented before its first W beat, followed by
  exactly 16 W beats of its slot with ``m_axi_wlast`` on the sixteenth; or
* a kill, only while the unit's own error flag or the compounding pass's
  error flag is set and only for a chunk that is not a header, with no W beat
  at all.

It also asserts that no chunk but a header has its AW presented for the first
time in the clock after either flag was high. So every accepted chunk is
written exactly once or the volume is aborted, and no chunk is written after
an error of either engine. The induction needs invariants on the ring pointers
(``fill = w + used``, ``fill = aw + wait_aw``), on where the followed chunk
sits in the ring and on the W beat counter, which are checked as assertions in
the same task.

The drain task replaces the slave by an in-order memory that holds AWREADY and
WREADY high and answers each burst in order after its WLAST, with at most one
stall clock before each response and a free response code. The table hit is
cut and left free, so any chunk may wait for any block, and the volume clear
comes only while the unit is idle, as gbf_cmp sends the header only then. From
the clock in which the unit's error flag rises, after its own SLVERR or DECERR
or one clock after the compounding pass's error flag, every burst that was
outstanding in that clock is answered within 70 clocks. New chunks
may still close after the error. The induction uses a bound of the time left
that falls by at least one in every clock: 17 clocks for each of those bursts
still in the W stage less the beats already sent, plus 2, or 2 clocks for each
of them still to be answered, whichever is larger. It holds because the bursts
are at most four slots deep in the W stage and no chunk is killed ahead of
them. A limit of 68 clocks leaves the induction undecided, so 70 is the bound
that is proved, not a measured worst case. The cover task reaches a burst in
flight from every slot, a chunk held back by a write of its block in flight
and the kill of a chunk after an error.

The checker ``gbf_cmp_axi_chk`` (dv/checkers/gbf_cmp_chk.sv) is bound to
gbf_cmp_axi and carries the same properties for every slave the testbenches
use: ``a_axi_outstanding``, ``a_axi_aw_entry``, ``a_axi_block_once``,
``a_axi_close_free``, ``a_axi_aw_once``, ``a_axi_kill_aborted``,
``a_axi_w_issued``, ``a_axi_kill_free`` and ``a_axi_drain``. It keeps the state
of all four slots instead of one followed chunk. ``a_axi_drain`` counts only
the clocks in which the memory holds no handshake and either owes no response
or answers one of the bursts outstanding at the error, so a memory that stalls
longer than the drain task's memory does not fail it.

Fault queue
-----------

The harness instantiates gbf_reg_fault with every record source free. The
link, window, delay-and-sum, sequencer, memory writer and health sources hold
an offer until it is taken, as their checkers assert. The table CRC mismatch
and double-bit error inputs, their rearm, the pop, the head read and the loss
clear are free in every clock. The queue RAM's read data is cut, so the proof
covers the arbiter, the pointers and the counts, and the RAM wrapper is
covered by its own tests. The prove task asserts that:

* at most one source is granted per clock, and only a source that requests;
* every grant reaches the queue stage in the next clock, where the record is
  either queued or dropped, never both and never neither;
* a dropped record adds exactly one to the loss count, which saturates at
  65535 and restarts from the drop of the clock in which it is cleared, and
  raises the dropped flag once;
* a table CRC mismatch that meets a pending one adds exactly one to the
  unit's own loss count;
* the queue holds at most 32 records and the pointers differ by exactly the
  count;
* a queued record, followed from its push, is never overwritten and leaves by
  the pop that finds it at the head, after exactly the records that were
  ahead of it, so records leave in the order they were queued.

The cover task reaches a full queue that drops a record, every source
requesting in one clock, a link record that waits while every other source
waits, and the pop of the followed record from a full queue. A table
double-bit record is always granted first, so it never waits. The checker
``gbf_reg_fault_chk`` (dv/checkers/gbf_reg_chk.sv, bound in
dv/checkers/gbf_reg_bind.sv) carries the same properties
(``a_fault_one_grant``, ``a_fault_grant_stage``, ``a_fault_push_or_drop``,
``a_fault_lost_count``, ``a_fault_dropped_flag``, ``a_fault_own_lost``,
``a_fault_pointers``, ``a_fault_pop_held`` and ``a_fault_push_free``).

Link receiver entries
---------------------

The harness instantiates gbf_lnk_rx with ``PORT`` = 0 on ``lnk_clk``. The
link word (``lnk_valid``, ``lnk_ctrl`` and all 112 bits of ``lnk_data``) and
both full flags are free in every clock. No part of the word is cut or
constrained. The CRC and the header checks feed only the verdict and header
fields, and the proof closes with them in place. The two input stages have no
reset, so the first word after reset is any word.

In gbf_lnk the receiver is reset by ``lnk_rst_n`` and also by the core reset
(``rst_n``) through its synchronizer, so it can be reset in the middle of a
frame. Reset in the first clock only still covers this case, because every
register other than the two input stages returns to its reset value and those
stages are free at the start. A run of the four tasks on a scratch copy of
the harness that leaves reset free after the first clock also passed. The
stream state of the harness is reset with the receiver, so the proof does
not follow a stream across a reset.

Every entry that reaches stage 3 (``lnk_push_s3``) is one of the kinds below.

.. list-table::
   :header-rows: 1

   * - Entry
     - ``has_data``
     - ``first``
     - ``last``
   * - Payload word of a frame (the first one with ``first``)
     - 1
     - 0 or 1
     - 0
   * - Lone first entry of a frame opened by a control word of another type
     - 0
     - 1
     - 0
   * - Close of a frame, with the held payload word if there is one
     - 0 or 1
     - 0 or 1
     - 1
   * - Stray-word marker
     - 0
     - 0
     - 0

An entry is refused when the FIFO has no room (``lnk_data_full``, or
``lnk_hdr_full`` for an entry with ``first`` set) or when a close waits in the
retry register (``lnk_retry``). The receiver handles a refused entry as
follows:

* A refused close is kept in the retry register without its payload word and
  is judged wrong length unless it is malformed. It goes to the FIFO ahead of
  every later entry, and every entry at stage 3 is refused while it waits.
* A close refused while an earlier close still waits is dropped. Its frame
  has no entry in the FIFO, because its first entry was refused too.
* A refused first entry, with or without a payload word, hands its first flag
  to the frame's next entry (``lnk_open_lost``), and the lone age restarts.
* A refused payload word damages the frame (``lnk_push_lost``), so its close
  carries the length verdict unless the frame is malformed.
* A refused stray-word marker is sent again with the next word of the run.

Entry stream
~~~~~~~~~~~~

The stream task follows the pushed entries as the FIFO sees them, with the
tracker gbf_lnk_rx_stream. A frame is open in the stream from a pushed entry
with ``first`` set and ``last`` clear to the next pushed entry with ``last``
set. The tracker's ``words`` counts the pushed entries with ``has_data`` set
since the last pushed first entry. The task asserts that:

* ``lnk_data_push`` is high exactly when the retry register or stage 3 holds
  an entry and the FIFO has room for the entry on the outputs;
* while a close waits, the outputs carry it, with ``last`` set and
  ``has_data`` clear;
* ``lnk_hdr_push`` is high exactly with a ``lnk_data_push`` whose entry has
  ``first`` set;
* at most one of the four entry sources (``lnk_push_word``, ``lnk_close``,
  ``lnk_push_stray`` and ``lnk_push_first``) is high in a clock, so no
  entry is merged into another and at most one entry is pushed per
  ``lnk_clk``;
* a pushed entry with ``first`` set comes only while no frame is open;
* a pushed entry with ``first`` clear and ``last`` or ``has_data`` set comes
  only while a frame is open;
* a pushed stray-word marker comes only while no frame is open;
* a pushed close with neither the malformed nor the length verdict ends a
  frame of exactly ``GBF_FRAME_WORDS`` pushed payload words, its own included;
* a frame opened by a control word of another type outside a frame has an
  entry with ``first`` set at stage 3, pushed or refused, at most
  ``LONE_WAIT + 1`` clocks after the word is at stage 2. It is the lone first
  entry (no data) after ``LONE_WAIT`` clocks without a payload entry or a
  close, and otherwise the payload entry or the close that comes first.
  ``LONE_WAIT`` is 8 in gbf_lnk_rx, so the bound is nine clocks.

The rules hold for every pushed entry, with no exception for a full FIFO.
The harness also follows the frame rule of the specification on the words at
stage 2 (a header opens a frame, a trailer closes it, and a control word of
another type toggles it) and asserts that the result equals
``lnk_in_frame``. It asserts that the class of the word at stage 2 is the
class of the word at the port two clocks before.

Lone first entries and runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow task runs the same harness with ``FULL_LOW`` set, which holds
``lnk_data_full`` and ``lnk_hdr_full`` low, so no entry is refused and the
retry register stays clear. On top of the stream task's assertions it
asserts that:

* a word that opens a frame as a control word of another type outside a
  frame, at stage 2 in clock ``c``, has its first entry pushed by clock
  ``c + LONE_WAIT + 1``, and the FIFO takes it at the end of that clock;
* in a run of ``n`` control words of another type that follow one another
  in consecutive clocks with no other word and no idle clock between them,
  at most ``ceil(n / 2)`` entries are pushed in the ``n`` clocks in which
  the entries of those words reach stage 3.

The harness counts the run with a balance that adds one for each of these
clocks with a push and takes one for each without, and it asserts that the
balance never exceeds 1. A run that starts inside a frame reaches the bound
(the first word closes the open frame, the second opens one, and so on). The
first entry of a frame that the last word of the run opens comes later, as
the first rule states. Note that an idle clock ends the run. A lone word
followed by eight clocks without a payload word or a close sends its first
entry alone, and a later word then closes the frame with an entry of its
own, so words spaced that far apart can give one entry each.

Lemmas and results
~~~~~~~~~~~~~~~~~~

The induction needs the following lemmas, which are checked as assertions in
the same tasks:

* while a close waits, the stream has a frame open exactly when the close has
  ``first`` clear, the close carries the malformed or the length verdict, an
  entry at stage 3 is a first entry or a stray-word marker, and the frame in
  progress still owes its first flag (``lnk_first_pending``) unless its first
  entry is at stage 3;
* with no close waiting, a frame entry at stage 3 has ``first`` set exactly
  when the stream has no frame open, a stray-word marker at stage 3 comes with
  no frame open, and with stage 3 empty the stream has a frame open exactly
  when ``lnk_in_frame`` is set and ``lnk_first_pending`` is clear;
* a close at stage 3 during a frame means that a header has started a new
  frame, which owes its first flag and holds no word. A close at stage 3
  without a payload word carries a verdict, and a close with ``first`` clear
  and no verdict completes ``GBF_FRAME_WORDS`` words in the stream with its
  own, with no close waiting ahead of it;
* a lone first entry or a payload entry at stage 3 belongs to the frame in
  progress, whose first flag is no longer owed, and a stray-word marker comes
  only outside a frame;
* in a frame, ``lnk_held_valid`` is set exactly when ``lnk_count`` is not
  zero, and the count never exceeds ``GBF_FRAME_WORDS``. In a frame that is
  not damaged (``lnk_damaged``), the count is the held word alone while the
  first flag is owed, the first entry's payload word plus the held word while
  a first entry is at stage 3, and after the first entry the stream's
  ``words`` plus a payload entry at stage 3 plus the held word;
* ``lnk_lone_age`` is not zero only while a frame owes its first flag, it
  never exceeds ``LONE_WAIT``, and until the first entry it equals the
  harness's own count of clocks since the lone word;
* with both full flags low no close waits, in a clock whose entry comes from
  a word of a run an entry is at stage 3 exactly when no frame is open, and
  the balance is 1 only with a push and -1 only without one.

smtbmc with yices proves the stream and flow tasks by k-induction with a
base case of 20 clocks. A close judged good needs a whole frame of payload
words, so the base case never reaches one and the word count rests on the
induction. lnk.close reaches such a close at clock 131. The cover task
reaches, within 16 clocks:

* a lone first entry that finds no room, followed by its first flag on a
  payload entry in the next clock or a later one, or on the close;
* a first entry with a payload word that finds no room, followed by its first
  flag on the frame's next payload entry or on its close;
* a close pushed from the retry register in the clock after it was refused,
  and one pushed after waiting two clocks;
* a close refused in the clock in which the waiting close is pushed, which
  then waits itself, and a close dropped while another close waits;
* a lone first entry pushed alone ``LONE_WAIT + 1`` clocks after its word;
* a run of three words that pushes two entries.

The times below are those of the ``make formal`` run on this revision that
is given under Results, in seconds as the target prints them.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Depth
     - Time (s)
   * - lnk.stream
     - Stream rule on every pushed entry with free full flags, one source
       per clock, header with every first entry, lone first entry at stage 3
       on time
     - smtbmc k-induction
     - unbounded (k = 20)
     - 5
   * - lnk.flow
     - The same with both full flags low, and the lone first entry pushed
       on time and at most ``ceil(n / 2)`` entries for a run of ``n`` words
     - smtbmc k-induction
     - unbounded (k = 20)
     - 5
   * - lnk.cover
     - Reachability of the cases above
     - smtbmc
     - 16 steps
     - 5
   * - lnk.close
     - Reachability of a pushed close judged good after ``GBF_FRAME_WORDS``
       pushed payload words
     - smtbmc
     - 140 steps
     - 59

The checker ``gbf_lnk_chk`` carries the stream rules for every port
(``a_rx_first_closed``, ``a_rx_last_open``, ``a_rx_marker_outside``,
``a_rx_lost_verdict``, ``a_rx_header_beside``, ``a_rx_one_source`` and
``a_rx_lone_first``) with the same tracker. The run bound is stated there for
each pair of words (``a_rx_run_entries``): of two back-to-back control words
of another type at stage 2, at most one makes an entry, whatever the full
flags. The frame rule and the lemmas are proved only formally.

The harness and the checker both read ``LONE_WAIT`` from the gbf_lnk_rx
instance by a hierarchical reference, so a change of the wait in the RTL
reaches the proof and the checker without an edit. With ``LONE_WAIT`` set to
9 in a scratch copy of the RTL, the four lnk tasks passed. On the earlier
revision of the receiver, the 1x64 ``lnk_*`` unit tests gave
the same results with that copy as on the clean RTL, and the earlier harness
and checker, which held the wait as constants, failed lnk.stream and lnk.flow
on it, and ``a_rx_lone_first`` failed five ``lnk_ctrl_*`` unit tests.

Planted faults
--------------

To check that the focal point, retry and link receiver proofs find faults, the one-line
faults below were applied to a scratch copy of the RTL, one at a time, and
each was reverted before the next. They are deliberate test faults and none
of them is part of the design. Each task ran alone on two cores of a shared
machine with::

    taskset -c 0,1 make formal.<unit>.<task>

and the time is the one that the target prints. The gbf_lnk_rx faults ran
the same tasks with ``sby`` on a scratch copy of ``dv/formal/lnk``, and their
time is the run time of ``sby``. The first six gbf_lnk_rx faults ran with
the earlier harness on the earlier revision of the receiver that sent the
lone first entry in the clock after its word, and the others with the
current harness on the receiver with the retry register. A FAIL names the first
assertion that the base case broke and the clock from reset. The clean RTL
passed every task of the table after the faults were reverted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Change
     - Task
     - Verdict
     - Time
   * - gbf_txd
     - ``txd_fp_valid`` held while ``rxd_row_ready`` is low, so a point
       is issued again when the gate reopens
     - txd.order
     - FAIL, order assertions, clock 33
     - 4 s
   * - gbf_txd
     - ``txd_last_line`` one line early, so the last line of each nappe
       is skipped
     - txd.order
     - FAIL, issue counter lemma, clock 32
     - 5 s
   * - gbf_txd
     - ``txd_evt_id`` loaded only while it is zero, so a later event
       keeps the first ID
     - txd.order
     - FAIL, event ID lemma, clock 4
     - 2 s
   * - gbf_txd
     - ``txd_rd_last`` no longer cleared by ``seq_evt_abort``, so an
       aborted event can raise ``txd_reads_done``
     - txd.order
     - FAIL, last flag lemma, clock 38
     - 4 s
   * - gbf_txd
     - ``txd_fp_first`` cleared on the last line of a nappe
     - txd.order_single
     - FAIL, first flag, clock 32
     - 5 s
   * - gbf_txd
     - ``gen_credit`` taken from the queue level instead of
       ``txd_q_space``, so the points in the generator stages hold no
       place
     - txd.order

       txd.order_full
     - PASS

       FAIL, credit lemma, clock 42
     - 7 s

       9 s
   * - gbf_txd_gen
     - ``txd_gen_line_end`` one line early, so each nappe generates one
       line too few
     - txd.order

       txd.progress

       txd.order_full
     - PASS

       FAIL, event bound, clock 54

       FAIL, generator position, clock 19
     - 11 s

       5 s

       2 s
   * - gbf_txd_gen
     - point counters advance on ``txd_gen_active`` instead of
       ``gen_take``, so points are skipped while the queue is full
     - txd.order

       txd.progress

       txd.order_full
     - PASS

       PASS

       FAIL, generator position and generator run lemma, clock 42
     - 10 s

       3 s

       9 s
   * - gbf_seq
     - ``LAST_ATTEMPT`` set to 3, so a fourth request is made
     - seq.prove
     - FAIL, no fourth request, clock 22
     - 13 s
   * - gbf_seq
     - ``seq_attempt`` not cleared at the fetch of an event
     - seq.prove
     - FAIL, request count lemma, clock 24
     - 13 s
   * - gbf_seq
     - trigger timer loaded with 16 times ``TRIG_TIMEOUT``
     - seq.prove
     - FAIL, trigger timer lemmas, clock 12
     - 4 s
   * - gbf_seq
     - ``seq_quiet`` counts down while ``txr_ready`` is low and wraps
       to 262143 after a stall
     - seq.prove
     - FAIL, quiet time lemma, clock 2
     - 2 s
   * - gbf_seq
     - ``seq_quiet`` restarts at ``seq_evt_abort``
     - seq.prove
     - PASS
     - 13 s
   * - gbf_seq
     - a failed event goes on to the next pass instead of the next
       event
     - seq.prove

       seq.order
     - PASS

       FAIL, fetch entry and pass, clock 22
     - 14 s

       7 s
   * - gbf_seq
     - a retry keeps the ID of the failed attempt
     - seq.prove

       seq.order
     - PASS

       FAIL, attempt ID lemma, clock 14
     - 14 s

       4 s
   * - gbf_seq
     - ``seq_pass`` is not stepped after the last entry, so every pass
       repeats pass 0
     - seq.prove

       seq.order
     - PASS

       FAIL, fetch pass, clock 15
     - 12 s

       6 s

   * - gbf_lnk_rx
     - ``lnk_first_now`` without ``lnk_open_lost``, so a lone first entry
       that finds no room is never sent again
     - lnk.stream
     - FAIL, stream state lemma, clock 3
     - 3 s
   * - gbf_lnk_rx
     - ``lnk_push_first`` not gated by ``lnk_close``, so a lone first entry
       and the close are made in one clock
     - lnk.stream
     - FAIL, one entry source per clock, clock 2
     - 2 s
   * - gbf_lnk_rx
     - ``lnk_first_pending`` set again after a first flag sent again with a
       payload entry
     - lnk.stream
     - FAIL, stream state lemma, clock 4
     - 2 s
   * - gbf_lnk_rx
     - ``lnk_hdr_push`` without ``lnk_out_first_s3``
     - lnk.stream
     - FAIL, header push, clock 2
     - 2 s
   * - gbf_lnk_rx
     - ``lnk_push_blocked`` ignores ``lnk_hdr_full``
     - lnk.stream
     - FAIL, data push, clock 3
     - 2 s
   * - gbf_lnk_rx
     - ``lnk_push_first`` tied low, so a lone first entry waits for the
       frame's next entry, as before the lone first entry was added
     - lnk.stream

       lnk.flow
     - FAIL, lone first entry at stage 3, clock 3

       FAIL, lone first entry, clock 3
     - 3 s

       2 s
   * - gbf_lnk_rx
     - ``lnk_refused`` without ``lnk_retry``, so entries at stage 3 go to the
       FIFO while a close waits
     - lnk.stream
     - FAIL, stream state lemma, clock 6
     - 3 s
   * - gbf_lnk_rx
     - ``lnk_open_lost`` only for a first entry without a payload word, so a
       refused first entry with a word drops its first flag
     - lnk.stream
     - FAIL, stream state lemma, clock 5
     - 3 s
   * - gbf_lnk_rx
     - ``lnk_retry_load`` also while a close waits and is not pushed, so a
       later close overwrites it
     - lnk.stream
     - FAIL, retry lemma, clock 7
     - 3 s
   * - gbf_lnk_rx
     - ``lnk_retry_first`` always loaded clear, so a close sent again loses
       its first flag
     - lnk.stream
     - FAIL, retry lemma, clock 4
     - 3 s
   * - gbf_lnk_rx
     - ``lnk_retry_push`` ignores ``lnk_hdr_full``
     - lnk.stream
     - FAIL, data push, clock 4
     - 3 s
   * - gbf_lnk_rx
     - ``lnk_retry_length`` without ``lnk_word_lost``, so a close sent again
       without its payload word is judged good
     - lnk.stream

       BMC of 140 clocks
     - UNKNOWN, retry lemma in the induction

       FAIL, retry lemma, clock 132
     - 5 s

       69 s

The last gbf_lnk_rx fault shows only in a frame of ``GBF_FRAME_WORDS`` payload
words, which the base case of lnk.stream does not reach, so the task ends
undecided (a failure of ``make formal``). The counterexample comes from a
bounded run of the same task to 140 clocks.

Every fault that breaks a rule of the design fails at least one task. The
read hold of the sequencer has no row, and on the RTL without the hold
seq.prove and seq.order fail its assertion at step 16. The quiet time that restarts at an abort breaks none, because every event still
resolves within 72 clocks and the bound allows a full quiet time in each
attempt. The faults that pass txd.order or seq.prove show what those tasks
leave to the others. An event of six points never fills the 32-entry point
queue and txd.order does not count the points that the generator takes, so
the generator's back pressure is proved by txd.order_full. seq.prove bounds
the attempts and their time but does not state which event is fetched next
or which ID an attempt carries, and seq.order does.

The unit tests also catch the three faults that pass txd.order or seq.prove.
With ``COVERAGE=0 make test``, the fault that advances the generator on
``txd_gen_active`` fails ``txd_transmit``, ``txd_gate`` and ``txd_reset``
at point 32, and the fault that drops the rest of the pass and the retry
that keeps its ID each fail ``seq_retry``, ``seq_retry_8x8`` and
``seq_compound``.

The first and third gbf_lnk_rx faults fail a lemma before any stream rule.
With the lemmas taken out of the harness, the first fails the rule for a last
entry without ``first`` at clock 4, and the third the rule for a first entry
while a frame is open at clock 5. The fault that makes the lone first entry
and the close in one clock gives the same entry as the close alone. On the
current receiver none of the ``lnk_ctrl_*_1x64`` tests reaches that clock,
so of those tests and tasks only lnk.stream and lnk.flow catch it. The faults planted in copies of the receiver and the
sequencer, with the tests and tasks that catch each, are listed in
``dv/probes/lnk_seq_faults.tsv``.

Reset faults
------------

Four deliberate reset faults of ``dv/gate/reset_faults.tsv`` (f07, f11, f14
and f16) survive the reset test. A miter checks whether the faulted unit can
differ from the unit as built at its output ports after a reset, and for f14
and f16, whose miters did not close, a proof on the unit as built shows that
the planted register is written before it is read. You run them all with
``make rstfault``, or one with ``make rstfault.<run>`` (for example
``make rstfault.f11``), and ``make formal`` runs them as well. The f14 and
f16 miters, which did not close, are left out of both and run only as
``make rstfault.f14`` and ``make rstfault.f16``. The f07 miter and its
control are also left out of both, and you run them as
``make rstfault.f07`` and ``make rstfault.f07.count``.

The miter
~~~~~~~~~

``dv/formal/rstfault/run.sh`` plants the fault at run time. ``plant.sh``
copies the unit's file from ``rtl``, applies the fault's row of the table
with ``dv/mutants/locate.py apply`` and renames the module of the copy (for
example ``gbf_cmp_axi_fault``), so the planted copy exists only under
``build/formal/rstfault_src/<run>``. The harness
``dv/formal/rstfault/rstfault_<unit>.sv`` instantiates the unit as built
(``good``) and the planted copy (``fault``) in the 64-channel build, with
every input shared. Reset is asserted in the first clock and is free after
that, so it can be asserted again at any time.

In the first clock both copies are in their reset state except for the
planted register, which starts at any value and holds it through the reset.
That covers a value from power-up as well as the one held before a later
reset. The state that has no reset (RAM contents, FIFO storage and pipeline
registers) starts equal in both copies, because both stand for one chip.

The harness asserts in every clock that every output port of the two copies
is equal. ``lemmas.py`` lists every register and memory word of ``good`` in
the elaborated miter and asserts each one equal to its twin in ``fault``,
except the planted register. These lemmas are meant to make the property
inductive in one step, and SymbiYosys runs k-induction (smtbmc with
bitwuzla, depth 1). The planted register is compared only where the design
reads it:

.. list-table::
   :header-rows: 1

   * - Fault
     - Unit
     - Planted register compared
   * - f07
     - gbf_lnk
     - ``lnk_evt_open`` while ``lnk_slots`` is not 0, with the deadline
       counter ``lnk_dl_count`` and the frame flag ``lnk_frame_in_event``
       of the port. While ``lnk_slots`` is 0, ``lnk_dl_fire`` must be low
   * - f11
     - gbf_cmp_axi
     - ``cmp_w_beat`` while ``cmp_w_valid`` is high
   * - f14
     - gbf_cmp_cpd
     - ``cpd_tbl_rbeat`` of each entry opened since the last reset, with
       the lemmas of f14.read below
   * - f16
     - gbf_scv
     - ``scv_px`` while ``scv_issuing`` is high. The pixel tags of the map
       and interpolation stages are loaded in every clock, so they are
       compared only while their stage is valid, and their plane bit in
       every clock

Each RAM wrapper (``gbf_ram_1r1w``) keeps its ports, but its read data is
cut in both copies and assumed equal. In return the harness asserts in every
clock that both copies have equal enables, write the same word to the same
address and read the same address. Two RAMs that see the same writes and
reads from equal contents return the same data, so the cut hides no
difference, and the plane RAMs of gbf_scv drop out of the lemmas. Note that
an address may differ while its enable is low (the slot RAM read address of
gbf_cmp_axi under f11 and the buffer write address of gbf_cmp_cpd under
f14). The behavioural wrapper ignores it then, and the macro wrapper is
assumed to do the same, because the fakeregfile macros have no simulation
model.

gbf_lnk has a link clock (``lnk_clk``) beside the core clock. Its miter cuts
the read data and empty flags of both link FIFOs (``gbf_afifo``) and the
link-domain high-water mark (``lnk_hwm_gray``) in both copies, and assumes
them equal. The core domain reads the link domain only through these wires,
so it is checked against any sequence the link side could send, at any
ratio of the two clocks. The proof itself runs on one clock. That the link
domain stays equal in both copies rests on reading the RTL: it reads from
the core domain only the FIFO read pointers, which the lemmas keep equal,
and ``rst_n`` through its synchronizers.

Yosys reads the planted reset branch (``x <= x`` under ``!rst_n``) as an
asynchronous load of the register's own value, which ``async2sync`` would
turn into a combinational loop. ``hold_map.v`` maps that cell to a flip-flop
that holds its value while reset is asserted, which is what the planted line
does, and the script checks that no other asynchronous load is left. ROMs
are mapped to logic with ``memory_map -rom-only``, because the induction
leaves memory contents free, and two free copies of the reciprocal table of
gbf_cmp_mrg differ.

Read proofs
~~~~~~~~~~~

The f14 and f16 miters pass their base case but did not finish the
induction step (below), so a narrower proof in
``dv/formal/rstfault/rstfault.sby`` covers each of them on the unit as
built, with the RAM read data cut and free:

* ``f14.read`` marks each entry opened since the last reset and asserts that
  every R beat (``cpd_r_fire``) fills an opened entry. The lemmas say that
  ``cpd_ar_entry`` is opened while ``cpd_ar_valid`` is high, that every
  entry held in the read queue is opened, and that the queue's write pointer
  equals its read pointer plus its level. ``cpd_tbl_rbeat`` is read in two
  places, the increment and the buffer write address, and both act only on
  ``cpd_r_fire`` at ``cpd_r_entry``. Opening an entry clears its count, so
  the planted counts never reach the ports.
* ``f16.read`` marks the pixel column loaded by ``scv_take`` since the last
  reset, and marks each map and interpolation stage whose tag was built
  from a column that was not loaded. It asserts that ``scv_issuing`` is high
  only with a loaded column and that no valid stage carries such a tag, up
  to ``pix_valid`` at the output FIFO. ``scv_px`` is read in its own
  ``scv_issue`` branch and in ``scv_issue_tag``, and the stages read only
  the plane bit of a tag, which does not come from ``scv_px``. The FIFO
  takes a tag only with ``pix_valid``, so the planted column never reaches
  the ports.

Unlike the miters, these two proofs rely on the list of places that read
the register, which was taken from the RTL by reading it.

Results
~~~~~~~

The times below come from one ``make rstfault`` run, which took 38 s on two
cores (``taskset -c 0,1``) of a shared machine. The f07 miter and its control were run with
``bash dv/formal/rstfault/run.sh`` on one core (``taskset -c 2``), one at a
time, and the f14 and f16 miters were run with
``bash dv/formal/rstfault/run.sh`` on the same two cores, next to one other
proof. The time is the one that ``run.sh``
prints for SymbiYosys. Planting the fault and listing the registers add a
few seconds.

.. list-table::
   :header-rows: 1

   * - Run
     - Proof
     - Result
     - Time
   * - f07
     - Miter of gbf_lnk
     - PASS, unbounded (k = 1)
     - 33 s
   * - f11
     - Miter of gbf_cmp_axi, WLAST compared while WVALID is high
     - PASS, unbounded (k = 1)
     - 6 s
   * - f14
     - Miter of gbf_cmp_cpd
     - Undecided. The base case (the first clock) passed, and the induction
       step was stopped by the 1800 s limit of ``run.sh`` after 29 minutes
     - stopped
   * - f14.read
     - Every R beat fills an entry opened since the last reset
     - PASS, unbounded (k = 2)
     - 3 s
   * - f16
     - Miter of gbf_scv
     - Undecided. The base case (the first clock) passed, and the induction
       step was stopped after 16 minutes without a result
     - stopped
   * - f16.read
     - No tag of a column loaded before the last ``scv_take`` reaches a
       valid stage
     - PASS, unbounded (k = 2)
     - 3 s

Under f11 WLAST of gbf_cmp_axi itself differs while WVALID is low. The
control run f11.wlast compares it in every clock and fails in the first
clock, while reset is still asserted, with ``cmp_w_beat`` at the last beat
in the planted copy. gbf_cmp drives its ``m_axi_wlast`` from this WLAST only while the
single-pass writer's WVALID is high, so the port of gbf_cmp and the top
never show the difference, and AXI ignores WLAST without WVALID.

Controls
~~~~~~~~

Each miter also runs on a fault of the same unit that the reset test
catches, and must end in a counterexample from reset. ``run.sh`` fails when
it does not.

.. list-table::
   :header-rows: 1

   * - Run
     - Planted fault
     - Result
     - Time
   * - f10
     - ``cmp_w_valid`` left out of reset
     - FAIL at clock 0, a port of gbf_cmp_axi
     - 2 s
   * - f13
     - ``cpd_ar_valid`` left out of reset
     - FAIL at clock 0, ``cpd_idle``
     - 10 s
   * - f15
     - ``scv_issuing`` left out of reset
     - FAIL at clock 2, the ``scv_px`` lemma (base case of 3 clocks)
     - 9 s
   * - f11.wlast
     - f11, with WLAST of gbf_cmp_axi compared in every clock
     - FAIL at clock 0, WLAST
     - 1 s
   * - f07.count
     - f07, with a frame counted while ``lnk_slots`` is 0 in both copies
     - FAIL at clock 3, the ``lnk_count_dropped`` lemma of the port (base
       case of 6 clocks)
     - 109 s

The f07 control keeps f07 and adds a second planted change, so that the
planted event flag can reach the ports. It removes ``lnk_slot_live`` from
``lnk_counts`` in a copy of gbf_lnk_port that both copies use, which lets a
frame that closes under the planted event flag count before the first
event. The port's dropped count then differs one
clock before ``lnk_stat_dropped`` shows it.

The f15 control stops at a lemma within its three clocks. A pixel issued
under the planted flag passes the 26 map and interpolation stages before it
can reach ``m_axis_tvalid``, which is beyond that base case.

Limits
~~~~~~

The proofs run on the 64-channel build, which is the build of the reset
test. gbf_cmp_axi and gbf_cmp_cpd take no size from the channel count, so
their proofs also hold for the 1024-channel build. gbf_scv has one plane in
this build (``TWO_PLANES`` is 0) and two in the 1024-channel build, so its
elevation plane path is not covered. The RAM wrappers are the behavioural ones. The f14 and f16 miters
are undecided, and the f14.read and f16.read proofs rest on the read places
listed above. The f07 miter has one port, which is the port count of this
build, and its link domain is covered only as described above.
