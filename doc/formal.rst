Formal proofs
=============

Three units carry SymbiYosys proofs: the window (gbf_win), the focal point
issue (gbf_txd) and the sequencer (gbf_seq). Each proof is a small harness
under ``dv/formal/<unit>/`` that instantiates the unit, constrains its inputs
with assumptions and checks immediate assertions, with one ``.sby`` file that
holds its tasks. The same properties are written as concurrent SVA in the
unit's checker in ``dv/checkers/``, so they are also checked in every unit
test under Verilator. Every harness applies reset in the first clock only and
leaves it released after that.

Running the proofs
------------------

The targets are in ``dv/formal/formal.mk``. From the top of the repository
you run every task with::

    make -f dv/formal/formal.mk formal

or, once the main Makefile includes the fragment, with ``make formal``. A
single task runs as ``formal.<unit>.<task>`` (for example
``formal.txd.order``). Each task writes its work directory and log to
``build/formal/``. A task fails when SymbiYosys reports anything other than
PASS, which includes a counterexample, an error, an undecided induction and a
run past ``FORMAL_TIMEOUT`` (600 s). The cover tasks pass only when every
cover statement is reached, which shows that the assumptions of the harness
leave the interesting behaviour reachable.

Results
-------

The run times were measured with two tasks in parallel on the shared
machine. PDR run times vary by a factor of ten or more from run to run.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Depth
     - Run time
   * - win.prove
     - Window safety of bank writes and erasures
     - abc pdr
     - unbounded
     - 1 s
   * - txd.order
     - Every focal point issues once, in order (N = 3, L = 2)
     - abc pdr
     - unbounded
     - 4 to 95 s
   * - txd.order_single
     - The same for an event of one point (N = L = 1)
     - abc pdr
     - unbounded
     - 3 s
   * - txd.pending
     - ``txd_lo_pending`` never falls within an event and never passes a
       point in flight
     - smtbmc k-induction
     - unbounded (k = 20)
     - 8 s
   * - txd.progress
     - An event with open gates ends within 53 clocks
     - smtbmc k-induction
     - unbounded (k = 60)
     - 4 s
   * - seq.prove
     - Every attempt ends, at most three attempts per event, every event
       resolved within 72 clocks
     - abc pdr
     - unbounded
     - 100 to 125 s
   * - win.cover, txd.cover, seq.cover
     - Reachability of the cases below
     - smtbmc
     - 12, 80 and 40 steps
     - under 10 s each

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

The checker assertions ``a_window_safety`` and ``a_erasure_safety`` state the
same rules but skip the clock of ``seq_evt_start``, because the unit
testbench moves ``txd_lo_pending`` in that clock.

Emission of every focal point
-----------------------------

The harness instantiates gbf_txd with N and L fixed by parameters, because a
symbolic N and L keep PDR from converging. The harness models the sequencer
as follows:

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
can fail any attempt in any way. The sequencer's record output is assumed to
be taken in every clock (``seq_rec_ready`` high), so a full record queue never
holds the engine in these proofs. The harness asserts that:

* the trigger wait of an attempt lasts fewer than ``max(TRIG_TIMEOUT, 1)``
  clocks;
* a running event lasts at most ``EVT_TIMEOUT + 1`` clocks;
* at most three transmit requests are taken per event, and the sequencer
  never waits to request a fourth;
* after the third failure the retry counter is at its last value, so the
  sequencer moves to the next event or ends the volume;
* when the transmitter takes every request at once, each event is resolved
  within 72 clocks of its fetch.

The cover task reaches the fetch of the next event and the end of the volume
after a third failure. The checker ``gbf_seq_chk`` carries the attempt bounds
for any timeout values (``a_trigger_wait_ends``, ``a_event_ends``,
``a_attempts_per_event`` and ``a_no_fourth_request``). The bound of 72 clocks
is proved only formally, because it needs a transmitter that never stalls.
