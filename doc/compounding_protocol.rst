Compounding protocol
====================

gbf_cmp places every voxel in external memory over the AXI4 master. When a
volume is compounded over ``C`` passes, it also keeps one 32-bit record per
voxel, which it reads, updates and writes back once per pass. This document
gives the order of those reads and writes as the RTL must implement it. The
record format, the memory layout and the output formula are in
doc/interface.rst. The rules below were checked with the two Murphi models in
dv/protocol, within the limits given under Model checking.

Chunks and passes
-----------------

gbf_cmp moves memory in chunks. A chunk is one aligned 256-byte block and
travels as one burst of 16 beats with full strobes. A record chunk holds 64
records and an output chunk holds 256 output bytes, so one output chunk covers
four record chunks. Voxels arrive in brick order, so the chunks of a brick are
handled in address order. This order is called stream order below.

.. list-table:: Bursts of one chunk in pass ``k``
   :header-rows: 1

   * - Pass
     - Record chunk
     - Output chunk
   * - ``C = 1``
     - none
     - written
   * - first (``k = 0``)
     - written, no read
     - none
   * - middle (``0 < k < C - 1``)
     - read, then written
     - none
   * - last (``k = C - 1``)
     - read
     - written

A middle pass writes ``tag = k mod 2`` into every record it writes. When it
reads a record whose tag already equals ``k mod 2``, an earlier attempt of the
same pass has written it, so only ``last`` is replaced. This makes each pass
idempotent per record, whatever part of a failed attempt reached memory. The
first pass overwrites every record it touches and the last pass writes no
record, so a retry of either repeats the same writes.

In-flight table
---------------

The table has 16 entries. Each entry holds one chunk from the clock it is
opened until its last burst has completed. Every entry carries the chunk's
256-byte address, its event ID, its kind and its phase (reading, merging,
ready, writing) and a drop flag. The table follows these rules:

#. One issue stage opens every chunk, in stream order, for every event that
   gbf_seq has started. It is the only place where entries are allocated. It
   may run ahead of the voxels into later events.
#. A chunk is opened only when no entry holds its address. Otherwise the issue
   stage stalls. At most one chunk per address is therefore in flight, and a
   read never overtakes a write to its block.
#. A chunk that is read is opened in the clock its AR is presented
   (``arvalid``), not at the handshake. A chunk that is only written (first
   pass, ``C = 1``) is opened without a burst and waits for its voxels.
#. In the last pass, the output chunk is opened together with the read of the
   first record chunk that it covers. That read needs two free entries.
#. An entry is released by the B response of its write, by the merge of the
   last voxel of a last-pass record chunk, or by its drop flag in the first
   clock in which no burst of it is outstanding.

Because every burst belongs to an open chunk, the table also bounds the
bursts in flight to 16, the specification's limit. A chunk stays in the
table for its read latency, the time its voxels take to arrive (64 clocks for
64 voxels at one voxel per clock) and its write latency. Sixteen entries
therefore keep up with the voxel rate while the read and write latencies add
up to less than about 960 clocks.

Chunk buffer
------------

The chunk buffer has one read port and one write port, 16 beats per entry.
The merge stage holds the beat of four records that it is working on in a
register. It reads the buffer only for the first voxel of a beat in the middle
and last passes (never in the first pass) and writes the beat back once, after
its fourth voxel or after the last voxel of the event. The ports are shared as
follows:

.. list-table:: Port use per 64-voxel record chunk
   :header-rows: 1

   * - Pass
     - Read port
     - Write port
   * - first
     - 16 W beats
     - 16 merge writes
   * - middle
     - 16 merge reads, 16 W beats
     - 16 R beats, 16 merge writes
   * - last
     - 16 merge reads, 4 W beats of the output chunk
     - 16 R beats, 4 output beats

A merge read goes ahead of a W beat, and a merge write goes ahead of an R beat
(``rready`` is low in that clock). Each port is therefore busy in at most half
of the clocks, and the merge takes one voxel per clock in every pass, with two
exceptions. The last pass gives up one clock per output chunk, in which the
output chunk leaves the head of the open order. A pass whose chunks are read
also waits at its start for the read of its first chunk, unless the issue
stage read it during the pass before.

The issue stage presents the reads of up to 16 chunks at the start of a
pass. Because they share one ID, the memory returns them in chunk order, and
the read of a chunk is never held up by the beats of a later chunk.

You measure the rate with ``make test TESTS=cmp_rate``, which prints it per
pass for one event of 64 lines and 64 nappes with every AXI ready high. The
table gives the range over seeds 1 to 16 (``SEED=1`` to ``SEED=16``). All 16
seeds pass.

.. list-table:: Voxel rate from ``cmp_rate``
   :header-rows: 1

   * - Pass
     - Wait for the first voxel
     - Voxels per clock after it
   * - first
     - 0 clocks
     - 1.0000
   * - middle, first one
     - 0 to 2 clocks
     - 1.0000
   * - middle, second one (``C = 4``)
     - 0 or 1 clock
     - 1.0000
   * - last
     - 0 to 2 clocks
     - 0.9964 (15 turnarounds in 4,111 clocks)

Bursts
------

Every read of a compounding pass carries the same ``arid`` (0,
``GBF_CMP_RD_ID``). AXI returns the reads of one ID in the order of their AR
handshakes and never interleaves their R beats, so the reads complete in the
order in which the issue stage opened their chunks. This is the order in
which the merge consumes them. gbf_cmp keeps the table entry of every accepted
read in a 16-entry read queue, pushed at the AR handshake and popped at
``rlast``. The R beats fill the entry at the head of the queue, and ``rid`` is
not decoded. Every read holds a table entry, so at most 16 reads are
outstanding and the queue cannot overflow.

Writes carry the index of the chunk's table entry as ``awid``. Their B
responses can therefore come back in any order, and each one releases the
entry that ``bid`` names. The table rule alone keeps the data correct for any
order of B responses and for any order between reads and writes. The message
model checks this with every read on one ID and the ID of every write chosen
freely from two values.

A chunk is merged only after the last beat of its read has arrived with every
beat OKAY. Its AW is presented only when all 16 beats of its data are in the
write buffer, and its W beats follow without waiting for ``awready``. Once
``arvalid`` or ``awvalid`` is asserted it stays asserted until the handshake,
also during an abort.

Event abort and retry
---------------------

``seq_evt_abort`` ends an event attempt. In the clock in which it arrives,
gbf_cmp does the following:

* it sets the drop flag of every entry of that event ID that is reading or
  merging,
* the issue stage opens no chunk of that event in that clock and moves on to
  the next started event,
* the merge stage drops every voxel that carries the aborted ID, now and later.

A chunk of the aborted event whose last voxel was merged before the abort is
written normally. A chunk whose last voxel is still in the merge register when
the abort arrives is dropped. Either outcome is correct because of the tag
rule. A partial chunk is never written.

Voxels arrive in the order of the events that gbf_seq started. The first
voxel of a later event therefore also ends an event at the merge stage, even
when that event's last voxel never came and it was not aborted. The merge
stage treats the chunk at the head of the open order as ended when the voxel
at the head of the input FIFO carries another event ID and is not dropped.
That event's chunks that are reading or merging are then dropped, and its
remaining voxels and those still in the merge pipeline, as for an abort. The
data of such a line group is left undefined. Because gbf_env delivers the last
voxel of every event that is not aborted, the event has lost voxels, and
gbf_cmp writes a voxels-lost record with the number of chunks dropped
(doc/interface.rst, Fault records). The last event of a volume has no later
event, so the volume waits for its last voxel or its abort.

The retry is a new event with its own ID. Its chunks are opened by the issue
stage as usual. A chunk that the failed attempt is still writing holds its
address, so the retry's read of that block waits for the B response of that
write.

AXI error and drain
-------------------

An SLVERR or DECERR on any R beat or B response aborts the volume. This
applies also to a burst of a dropped chunk.

#. gbf_cmp offers the fault record in the clock after the response and raises
   ``cmp_axi_err``.
#. From then on, no chunk is opened and no AW is presented except the
   header's. An ``arvalid`` or ``awvalid`` that is already asserted stays
   asserted until its handshake.
#. Every entry that is not writing is dropped, and so is every complete
   chunk of the single-pass writer that waits for its AW. All W beats of every
   write whose AW was presented are sent. Every R beat up to ``rlast`` and
   every B response is taken.
#. Voxels are dropped until the volume ends, which is when ``seq_vol_end`` has
   come and every started event has ended. An event ends at its last voxel,
   at its ``seq_evt_abort`` or at the first voxel of a later event. Line
   groups that failed every attempt, and passes that never ran after an
   abort, leave nothing to wait for. No timer ends a volume.
#. When the volume has ended and the table is empty, the header is written
   with the aborted status.

A read burst that returns an error in any beat still completes. The beats
after the error beat are taken, the entry is released at ``rlast``, and the
chunk is never merged or written. In the last pass the output chunk that it
feeds is dropped with it.

Header
------

The header is opened when the volume has ended, the table is empty and no
write is in progress. It is therefore the last write of the volume and follows
every B response. Its status is complete, or aborted after an AXI error.
``cmp_vol_done`` pulses after the header's B response, also when that response
is an error, and gbf_cmp takes no voxel of the next volume before it. Every
volume therefore starts with an empty table and no abort pending.

Decisions forced by the models
------------------------------

Each row is a failing case that a model found while it was being written, and
the rule that removed it. The test named in the last column reproduces it in
the gbf_cmp unit testbench.

.. list-table::
   :header-rows: 1

   * - Model
     - Counterexample
     - Rule
     - Test
   * - cmp_msg
     - An SLVERR arrived on the B response of chunk 0 while the AW of chunk 1
       had been presented but none of its W beats sent. The abort stopped the
       W beats too, so chunk 1 never completed, no B came and the drain never
       ended.
     - All W beats of every presented AW are sent, also during an abort. AW
       is presented only with its data complete.
     - cmp_abort_wdata
   * - cmp_msg
     - With the table holding addresses only from AW to B, the retry of the
       first pass had merged chunk 0 but not yet presented its AW when the
       middle pass read chunk 0. The read went ahead and returned the failed
       attempt's record.
     - An entry holds its address from the opening of the chunk, not from its
       AW.
     - cmp_read_before_aw
   * - cmp_msg
     - In the last pass, the reads of record chunks 0 and 1 took both
       entries. The output chunk could not be opened, so no voxel could be
       merged and no entry released.
     - The output chunk is opened with the read of its first record chunk,
       which needs two free entries.
     - cmp_last_pass_table_full
   * - cmp_msg
     - A first-pass chunk was opened without a table check. The failed
       attempt and the retry both had chunk 0 in flight on different write
       IDs, the failed attempt's write completed last, and the record kept
       the failed attempt's ``last``.
     - Every chunk, written or read, is opened only when its address is free.
     - cmp_retry_first_pass
   * - cmp_pipe
     - The abort of a middle-pass event arrived in the clock of the last read
       beat of one of its chunks. The abort moved the entry to draining while
       ``rlast`` moved it to merging. The drain won, no beat was left to end
       it, and the entry kept its address, so the retry's read of that chunk
       waited forever.
     - Dropping sets a flag and never overwrites the phase. A dropped entry is
       released in the first clock with no burst outstanding.
     - cmp_abort_at_rlast
   * - cmp_pipe
     - The read stage kept issuing reads of an aborted event after the abort
       had dropped its entries. The late entry was never dropped and blocked
       the retry's read of the same chunk.
     - The issue stage opens nothing for an aborted event from the clock of
       ``seq_evt_abort`` on.
     - cmp_abort_during_issue
   * - cmp_pipe
     - gbf_seq aborted a first-pass event, started the retry, ended it and
       started the middle pass before any voxel of the retry arrived. The
       read stage prefetched both chunks of the middle pass, while first-pass
       chunks were opened only at their first voxel. The retry's chunks could
       never be opened, and the volume hung. It hung with three entries too.
     - One issue stage opens every chunk in stream order, including chunks
       that are only written.
     - cmp_early_event_start

The following points are decided here without a counterexample:

* Every read carries one ``arid``, so reads complete in the order of their
  chunks. ``awid`` names the table entry, and no order between writes, or
  between reads and writes, is assumed.
* A chunk is merged only after ``rlast``, so no data of an erroneous burst is
  ever merged.
* A partial chunk is dropped, never written with partial strobes.
* Every AXI error aborts the volume, also an error on a dropped chunk.
* The issue stage has the only allocation port, so no two chunks are opened in
  one clock.

Model checking
--------------

You run both models with ``make model``, which calls dv/protocol/run_models.sh.
The script installs the Debian package ``rumur`` when it is missing and you
are root. It generates each checker, compiles it with ``gcc -O2 -mcx16`` and
runs it with a limit of 300 seconds. It prints ``PASS`` or ``FAIL`` with the
reason for each model and exits nonzero on any error, time-out or missing
tool. The generated files and logs are in build/protocol. Set
``MODEL_THREADS`` (default 2) and ``MODEL_TIME_LIMIT`` to change the defaults.

cmp_msg.m models the messages between gbf_cmp, the interconnect and memory.
AR, R beats with OKAY or SLVERR, AW, W beats and B responses are separate
messages. Every read carries one ID, so memory returns the reads in order, with
the beats of each burst together. B responses of one ID are returned in order
and those of different IDs in any order. Reads and writes are not ordered with
each other. Memory is sampled at each R beat
and written when a write completes. gbf_cmp is modelled one message at a time,
and every message that its state does not expect (an R beat or B response with
nothing outstanding or out of order, ``rlast`` in the wrong place, a W beat
without an AW) is an error.

cmp_pipe.m models gbf_cmp clock by clock: the input FIFO, the issue stage with
``arvalid`` held until ``arready``, the read order, the merge stage with its
register between the buffer read and write, the write stage with ``awvalid``
and W beats independent of each other, the B order and the table. In each
clock the environment chooses freely whether gbf_seq ends, aborts or starts an
event, whether gbf_env delivers a voxel, and whether ``arready``, an R beat
(OKAY or SLVERR), ``awready``, ``wready`` and a B response (OKAY or SLVERR) are
given. The model contains no stall or bypass other than those described above.

Both models run one volume at the smallest size at which requests collide.

.. list-table::
   :header-rows: 1

   * - Parameter
     - RTL
     - Models
   * - Table entries (chunks in flight)
     - 16
     - 2
   * - Beats per burst, records per chunk
     - 16, 64
     - 2, 2 (one record per beat)
   * - Record chunks per output chunk
     - 4
     - 2
   * - Record chunks per brick
     - up to 1,024
     - 2
   * - Passes ``C``
     - 1 to 25
     - 3 (first, middle, last)
   * - Failed attempts per volume
     - 2 per event
     - 1, in any pass, at any voxel
   * - AXI errors per volume
     - any
     - 1, on any R beat or B response
   * - IDs
     - 1 read, 16 write (the table entry)
     - 1 read and 2 write, chosen freely (cmp_msg), 1 each (cmp_pipe)
   * - Input FIFO
     - ``GBF_CMP_FIFO_DEPTH`` (1,024)
     - 3 voxels (cmp_pipe)

Two entries are the smallest table in which a chunk can be in flight while
another chunk of the same address asks to open. Three voxels are the smallest
FIFO that holds a chunk's voxels behind the last voxel of the chunk before it.

A voxel value is a symbolic contribution, one per pass and attempt, and a
record holds the set of contributions folded into it. ``acc`` stands for both
``acc_sum`` and ``acc_ext``, because they are always folded in the same step.
Stale memory and the data of an erroneous beat are a poisoned value.

The models check these properties:

* Data. When the header is written with the complete status, every record
  holds the contributions of the first pass in ``acc`` and those of the
  middle pass in ``last`` with ``tag = 1``, and every output holds those of
  all three passes. In each pass only the attempt that completed counts. A
  contribution that is folded twice is an error when it is folded.
* Retry. The data check includes every choice of failed pass and failed
  voxel, so a retried event leaves the same record as a single attempt.
* Order. Memory never returns a read beat of a block that has a write in
  flight. cmp_pipe also checks that no two entries hold one address.
* Error data. A poisoned record or output byte is never written to memory.
* Drain. The volume always reaches the header's B response (a Rumur liveness
  property), and no state other than the end has no successor.
* An aborted header is written only after an AXI error.

.. list-table:: Results of ``make model`` (Rumur 2025.02.02, gcc 12, 2 threads)
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Check time
   * - cmp_msg
     - 184,022
     - 657,393
     - 11 s
   * - cmp_pipe
     - 90,472
     - 745,592
     - 70 s

The times are from runs on a shared 8-core machine, and generating and
compiling adds about 10 seconds per model. Both models were also run once by
hand at larger sizes, with no error:

.. list-table::
   :header-rows: 1

   * - Model and size
     - States
     - Check time
   * - cmp_msg, three table entries
     - 295,872
     - 7 s
   * - cmp_pipe, three table entries
     - 121,520
     - 53 s
   * - cmp_msg, three record chunks per brick
     - 960,973
     - 18 s
   * - cmp_pipe, three record chunks per brick, four-voxel FIFO
     - 420,213
     - 214 s

The cmp_msg runs at larger sizes were made with the read ID chosen freely
from two values, before every read was given one ID, and they were not
repeated with one read ID.

The models leave out the following:

* more than one brick, more than one line group per pass, and the volume ring,
* ``C = 1``, ``C = 2`` and ``C > 3``, and a second failure of the same event,
* a line group that is marked invalid after its third failure (its records are
  then undefined for the rest of the volume, and the header's valid bit tells
  you so),
* the values of the fold and of the output formula, which doc/interface.rst
  gives,
* an event that loses voxels without an abort, which ends at the first voxel
  of a later event (the environment of both models delivers every voxel of an
  event that is not aborted, so this rule never applies in them),
* the beat register of the merge stage, because the models have one record
  per beat,
* the header's contents other than its status, the fault record contents and
  their 64-clock limit,
* reset during traffic, which abandons all outstanding transactions.

Unit testbench cases
--------------------

The gbf_cmp unit testbench runs each case below against the reference model
and ends with every record and output byte compared. Unless a row says
otherwise, a case uses ``C = 3`` with the average excluding the brightest, one
line group with ``L = 16`` and ``N = 8`` (two record chunks and one output
chunk, as in the models) and a memory model with random latency.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected outcome
   * - cmp_abort_wdata
     - In the first pass, ``wready`` is held low for 40 clocks after the
       second AW and the first B returns SLVERR.
     - All 16 W beats of the second burst are sent and both B responses are
       taken. The fault record appears within 64 clocks of the SLVERR and the
       header is written once, aborted, after the last B. The next volume
       matches the model.
   * - cmp_read_before_aw
     - The first-pass event is aborted just after the last voxel of chunk 0.
       ``awready`` is held low for 200 clocks while the retry and the middle
       pass start at once.
     - No AR goes to a block while a chunk of that block is open (checker).
       The middle pass reads chunk 0 only after the retry's B for it, and the
       records hold the retry's voxels.
   * - cmp_last_pass_table_full
     - ``N = 64`` (16 record chunks, four output chunks). In the last pass
       ``arready`` is always high and every R burst is delayed by 300 clocks,
       so the issue stage fills the table.
     - Each output chunk is opened in the clock of its first record read
       (checker). No hang, and the output matches the model.
   * - cmp_retry_first_pass
     - The first-pass event is aborted after the AW of chunk 0 is accepted.
       Its B is delayed by 500 clocks and the retry starts at once.
     - The retry opens chunk 0 only after that B, no two writes to one block
       are outstanding (checker), and the records hold the retry's voxels.
   * - cmp_abort_at_rlast
     - Seven runs abort the middle-pass event from three clocks before to
       three clocks after the ``rlast`` of chunk 1, one offset per run.
     - Every run completes the retry, ends with an empty table and matches
       the model within the watchdog.
   * - cmp_abort_during_issue
     - ``N = 64``, ``arready`` low in half of the clocks at random. The
       middle-pass event is aborted after its third AR while later reads are
       still to be issued.
     - No chunk of the aborted event is opened from the abort clock on
       (checker). The table is empty after the drain and the output matches
       the model.
   * - cmp_early_event_start
     - The first-pass event is aborted at once. The retry and the middle pass
       are started back to back while the voxels of the retry are delayed by
       2,000 clocks.
     - Chunks are opened in stream order, with the retry's first-pass chunks
       before the middle-pass reads (checker). No hang, and the output
       matches the model.
   * - cmp_slverr_mid_rmw
     - SLVERR on beat 8 of 16 of a middle-pass read.
     - Beats 9 to 15 are taken, no AW goes to that block afterwards, the fault
       record appears within 64 clocks, and the header is aborted and follows
       the last B. The next volume matches the model bit for bit.
   * - cmp_read_error_queued
     - ``N = 64``. ``awready`` is held low from the start of the middle or the
       last pass, and one read of that pass returns SLVERR or DECERR on a
       random beat 600 clocks after its AR, so merged chunks wait for their
       AW. Four runs cover both responses in both passes.
     - At least one chunk waits for its AW at the error. No AW but the
       header's is presented after the error, one fault record of the
       response's type appears within 64 clocks, every presented AW gets its
       16 W beats and the header is aborted and follows the last B. The next
       volume matches the model bit for bit.

The following cases check the volume end and the rate. They use the same
testbench and reference.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected outcome
   * - cmp_last_group_fails
     - Four volumes of three line groups. The last group fails all three
       attempts, with every voxel but the last delivered or at a random voxel,
       in every pass or only in the last pass (``C = 3`` and ``C = 4``).
     - Each volume ends with the group's valid bit clear, the other groups
       match the model, and so does the next volume bit for bit.
   * - cmp_slverr_middle_pass
     - ``C = 4``, three groups. SLVERR on a B response of the second pass,
       then on beat 3 of an R burst of the third pass.
     - The volume ends aborted after the drain, with one fault record. The
       next two volumes match the model bit for bit.
   * - cmp_lost_voxels
     - Six volumes in which one event, not the last of the volume, loses its
       last voxel or its last voxels from a random one on, in each pass.
     - Each volume ends, the other groups match the model, and so does the
       next volume bit for bit.
   * - cmp_rate
     - One event of 64 lines and 64 nappes per pass, ``C = 3`` and ``C = 4``,
       every AXI ready high and a voxel offered in every clock.
     - The rate per pass is printed. The merge misses no offered voxel
       except at the documented turnarounds (with a margin of two clocks).

cmp_slverr_mid_rmw covers a corner case that the specification names. The
models check that path but found no counterexample on it.
