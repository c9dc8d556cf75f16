Gabardine-BF design
===================

Gabardine-BF is split into twelve units, which all run on ``clk`` except
the link side of gbf_lnk. The behaviour seen at the ports, and every
format and rounding rule, is in doc/interface.rst, and the wrappers are in
doc/wrappers.rst.

Data flow
---------

::

    lnk_clk | clk
    PHY x P -> gbf_lnk -> gbf_wgt -> gbf_win (banks, erasure map, commit)
                  |                     ^   |
                  | slots               |   v
                  +---------------------+  gbf_das -> gbf_env -> gbf_cmp -> AXI4
                                        ^   ^
               gbf_txd (issue, tx) -> gbf_rxd (indices, aperture)
                  ^
    AXI4-Lite -> gbf_reg (registers, tables, faults, irq)
                  gbf_seq (volumes, events, trigger, retries)

Every unit uses the
build macros of ``gbf_build.vh`` for its port widths and the localparams of
``gbf_params.vh`` and ``gbf_formats.vh`` inside. A width that both need is
defined once as a macro, and its localparam of the same name takes the
macro's value. Multi-port and multi-channel buses are flattened, port ``p``
or element ``e`` in the slice starting at ``p x width`` or ``e x width``.

Configuration and tables
------------------------

gbf_reg drives the working configuration on the ``cfg_*`` buses. They change
only in the clock after ``seq_swap``, which gbf_seq raises at a volume start
while no event is running.

The table load port (``tbl_ld_en``, ``tbl_ld_sel``, ``tbl_ld_addr``,
``tbl_ld_data``) carries each 32-bit word that the host loads, with its table
and word address. It is active only while the engine is stopped. Each unit
that owns a table listens for its table ID, packs words into entries and
writes them into its gbf_tbl_ram instances. gbf_das keeps its own register
copy of the apodization weights from the same loads, because it needs all of
them in every clock.

A unit reports table errors on ``*_tbl_sbe`` and ``*_tbl_dbe`` (one bit per
table ID, one-clock pulses) with the failing word address on
``*_tbl_err_addr`` (zero when idle, because the buses are ORed). gbf_reg counts
single-bit errors, writes a record for a double-bit error and raises
``reg_tbl_dbe`` for gbf_seq. Units that keep several copies of a table or
read it in lanes also give the number of corrected words in the clock
(``wgt_tbl_sbe_count`` for the apodization and gain copies of every port,
``rxd_tbl_sbe_count`` for the reference lanes). gbf_reg counts these instead
of the flags of the apodization, gain and reference tables.

Fault records
-------------

A unit offers a record on ``*_rec_valid``, ``*_rec_data`` and takes
``*_rec_ready``. ``rec_data`` is ``{type[7:0], index[11:0], event_id[7:0],
detail[15:0]}``. gbf_reg (gbf_reg_fault) adds the unit code and the volume
number, registers the record and writes it into the queue in the next clock,
or drops and counts it when the queue is full. The queue takes one record
per clock, so every unit bounds its own backlog: it merges new faults into
the waiting record, holds them in a queue of two, or counts them as lost, as
doc/interface.rst says for each unit.

gbf_reg_fault grants one source per clock in this order:

1. a table double-bit record of its own (at most eight between two starts,
   one per table);
2. the link unit, when the previous grant was not the link unit or no other
   source requests;
3. the other sources round robin: window, delay-and-sum, sequencer, memory
   writer, its own table CRC record and the health unit (K = 6).

An offer is therefore granted after at most 1 waiting clock for the link unit
and 2K - 1 = 11 for the others, not counting the clocks that serve table
double-bit records, which add 8 clocks at most to any record. A new source
adds 2 clocks to the bound of the others. ``gbf_reg_chk`` asserts these two
bounds, the burst of at most 8 double-bit grants and the queue write in the
clock after every grant.

Worst case per source
~~~~~~~~~~~~~~~~~~~~~

The table gives the clocks from the clock of detection to the clock in which
the record is written into the queue (or dropped on a full queue and
counted), in the worst case: every other source requests in every clock, the
eight table double-bit records come in the same window, and the queue is
full. P is the number of link ports (16 in the 1024-channel build).

.. list-table::
   :header-rows: 1

   * - Source
     - Own backlog
     - Path and worst case
     - Clocks
   * - link port (and the ports-lost record)
     - one record per port, a new one counted as lost
     - 1 to register at the port, P other records ahead in the link
       arbiter at 2 clocks each, 2 for its own offer and grant, 1 to queue,
       8 for table records: ``2P + 12``
     - 44 (P = 16), 14 (P = 1)
   * - window overrun
     - one per event
     - 1 to register, 11 waiting, 1 to grant, 1 to queue, 8
     - 22
   * - delay-and-sum
     - one offered and one merged record
     - 5 from the first error to the offer or the merged record, 12 for the
       offered record ahead, 12 for its own, 1 to queue, 8
     - 38
   * - sequencer, engine record
     - two, the engine holds while two wait
     - 2 to enter its queue, 12 for each of the two records ahead (one
       engine record and one trigger record, which alternate), 12 for its
       own, 1 to queue, 8. If two engine records already wait, the engine
       holds its decision for up to 12 more clocks
     - 47, or 59 after a hold
   * - sequencer, unexpected trigger
     - one, a new one counted as lost
     - 1 to register, 12 for an engine record ahead, 12 for its own, 1, 8
     - 34
   * - memory writer
     - the offered record, one waiting AXI error record (one per volume) and
       one waiting voxels-lost record, into which later ones merge
     - 1 to register, 12 for the offered record ahead, 12 for the error
       record, which goes first, 12 for its own, 1 to queue, 8
     - 46
   * - table CRC mismatch
     - one, a new one counted as lost
     - 1 to register, 12, 1, 8
     - 22
   * - table double-bit error
     - one per table
     - 1 to register, 8 grants for the eight tables, 1 to queue
     - 10
   * - channel health, from the check of the channel
     - four records (one offered and three queued), a new one counted as lost
     - 2 to offer, 12 for each of the three records ahead, 12 for its own,
       1 to queue, 8
     - 59

``gbf_das_chk`` asserts that a first error is offered or merged five clocks
after its detection, and that a merged record is offered in the clock after
the one ahead of it is taken. ``gbf_hlth_chk`` asserts that a health record
is taken within 64 clocks of the check of its channel. ``gbf_seq_chk`` asserts that an engine record
always finds room and that at most three records wait. ``gbf_lnk_chk``
asserts that a waiting port record is loaded into the unit's offer within P
loads of other records.

Events
------

gbf_seq requests a transmit, waits for ``tx_trigger``, and in the next clock
pulses ``seq_evt_start`` with the event's fields (``seq_evt_id``, origin, line
group tile, brick, pass) stable from then until the next start.
``seq_evt_active`` is high from ``seq_evt_start`` until the event ends or is
aborted. gbf_lnk counts deadlines from the clock of ``seq_evt_start`` as clock
1 of the event.

The event ends when gbf_txd pulses ``txd_reads_done``, one clock after the
window read of the event's last focal point. A failure (``lnk_lost``,
``win_overrun``, the trigger or event watchdog) makes gbf_seq pulse
``seq_evt_abort`` instead. gbf_txd then stops issuing. Focal points already
issued run to the end of the pipeline and carry their event ID, so gbf_env and
gbf_cmp drop everything of an aborted ID. gbf_env drops the aborted event's
line buffer contents and emits no flush for it.

gbf_seq takes ``txd_fp_valid`` and holds the next transmit request until every
point issued before the end has read the window. It reloads a count of
``GBF_RXD_LATENCY + GBF_WIN_RD_LATENCY`` (10) clocks at each issued point and
raises ``txr_valid`` only when the count and the quiet time are both zero.
Without the hold, a retry that follows a late failure would pulse
``seq_evt_start`` and clear the erasure map of gbf_win while reads of the
failed event are still in gbf_rxd. Every path to a request passes the same
gate, so the hold applies after an abort, a failure, a stop and a new volume
alike. After a normal end the count reaches zero by the time gbf_seq is back
in its request state, so the hold adds no clocks.

Link and window
---------------

For each port, gbf_lnk delivers the payload words that are to be written
(``lnk_wr_valid``) with their sample index, channel group and a flag on the
first word of a frame, and one slot event per slot (``lnk_slot_valid``,
``lnk_slot_erase``, ``lnk_slot_index``), in increasing slot order, each slot
at most once per event. A verify event is given in the clock after the
frame's last word is delivered. Words and slot events stop when
``seq_evt_active`` falls. The ports go on deciding, counting and recording the
event's slots until the next ``seq_evt_start``, or until ``seq_evt_abort``,
which ends them at once. gbf_wgt delays the word stream by exactly
``GBF_WGT_LATENCY`` clocks and passes the flags. gbf_win delays the slot
events by the same latency so that a slot is verified only after its words are
in the banks.

gbf_win keeps each port's verified pointer and drives ``win_commit``, the
minimum over the ports in samples (0 to SAMPLES). It checks every write and
every erasure against ``txd_lo_pending + D`` and pulses ``win_overrun`` (with a
record) on a violation. It resets the pointers and the erasure map at
``seq_evt_start``.

Reads come from gbf_rxd as ``rxd_rd_index``, the index modulo 2D of each
element. Its low bits are the bank address and ``(index mod 2D) >> 4`` selects
the erasure bit of the element's port. ``win_rd_data`` (24-bit code words) and
``win_rd_erased`` follow ``GBF_WIN_RD_LATENCY`` clocks after ``rxd_rd_valid``.

Link receiver
~~~~~~~~~~~~~

Each port has a receiver (gbf_lnk_rx) on ``lnk_clk``. It classifies every
word, checks the header fields and the CRC, and strips the header and the
trailer. Each payload word is held until the next word shows whether it is the
frame's last, so the verdict travels with the last payload word. At most one
entry per ``lnk_clk`` goes into the port's payload FIFO (32 entries). An entry
with the first flag also puts the frame's slot, event ID and header check
result into a header FIFO of 16 entries, and the two pushes happen together or
not at all. An entry finds no room when the payload FIFO is full, when it has
the first flag and the header FIFO is full, or while a refused close waits.

.. list-table::
   :header-rows: 1

   * - Entry
     - Contents
     - When it finds no room
   * - Payload word
     - one payload word, with the first flag on the frame's first entry
     - The word is lost and the frame closes with the wrong length, unless
       it is malformed. A first flag goes with the frame's next entry.
   * - Lone first entry
     - the first flag alone, when a frame opened by a control word of
       another type has had no payload word or close for ``LONE_WAIT``
       (8) link clocks
     - The first flag goes with the frame's next entry.
   * - Close
     - the last flag and the verdict, with the frame's last payload word if
       one is held, and the first flag if the frame has not sent it
     - The close waits in a register of its own, as below.
   * - Stray-word marker
     - no word, one per run of payload words and trailers outside a frame
     - The marker is sent again with the run's next word.

A first flag that has no entry to go with is sent alone after the same wait as
a lone first entry. A refused close is kept in a register of its own with its
flags, slot, event ID and verdict, but without its payload word. A close that
loses its word has the wrong length, and a malformed verdict stays malformed.
The close goes to the FIFO as soon as there is room, ahead of every later
entry, and every entry offered while it waits is refused as if the FIFO were
full. A frame that opens and closes while an earlier close still waits has no
entry in the FIFO, and its close is dropped too, so the core side never sees
that frame. The case needs a frame of only a few words sent into a full FIFO,
and it is listed as a known issue.

The receivers take their reset from a ``gbf_rst_cross`` on ``lnk_clk``
(``u_lnk_rst_sync`` in gbf_lnk), with ``lnk_rst_n`` on ``arst_n`` and
``rst_n`` on ``srst_n``. ``lnk_rst_n`` resets them at once. The core reset
reaches them on the second ``lnk_clk`` edge after ``rst_n`` falls and holds
them until the second edge after both resets are high, so they drop every word
and keep no frame state in that time. The two input stages have no reset, so a
word taken in the first ``lnk_clk`` cycle after a reset ends reaches the frame
logic as the receiver leaves reset. The core reset needs ``lnk_clk`` to reach
the receivers, so while ``lnk_clk`` is stopped through a core reset they keep
their state, as the high-water mark (``LINK_FIFO_HWM``) does.

Issue and delays
----------------

gbf_txd owns the focal point order. It computes the transmit delay of the next
focal points ahead of issue and keeps them in a small queue, so that its
square root pipeline adds no latency at issue. A focal point issues under the
rules of doc/interface.rst, with ``rxd_row_ready`` for the row of
``txd_next_nappe`` and ``cmp_room >= 4 L + 64``. Each issued point goes out on
``txd_fp_*`` with its nappe, line, event ID, first and last flags, ``tx``
(Q.4), ``lo(n)``, ``kt``, ``kp`` and ``r_n``.

``txd_lo_pending`` is ``lo`` of the oldest nappe whose last focal point has
not reached the window read, which is exactly ``GBF_RXD_LATENCY`` clocks after
issue, or of the next nappe to issue when none is in flight.

gbf_rxd is a fixed pipeline of exactly ``GBF_RXD_LATENCY`` clocks from
``txd_fp_valid`` to ``rxd_rd_valid``. It keeps the reference rows in a ring of
row buffers, fetches at 16 entries per clock or more, and raises
``rxd_row_ready`` when the row of ``txd_next_nappe`` is complete. It drives
the index, the out-of-window and outside-aperture flags of every element, and
the focal point's sideband (``rxd_fp_*``).

Sum, envelope and memory
------------------------

gbf_das delays the sideband and flags by ``GBF_WIN_RD_LATENCY``, decodes every
code word, forms the include mask, the sum, the included weight and the
count, and renormalizes. It has a fixed latency. gbf_env keeps a line buffer of
the last eight values per line and emits voxels in order with the event ID and
a last flag on the event's final voxel. gbf_cmp buffers voxels (``cmp_room``
reports free entries of ``GBF_CMP_FIFO_DEPTH``), places them by brick and
writes 256-byte bursts, then the header when ``seq_vol_end`` has come and
every event it started has ended at its last voxel, its abort or the first
voxel of a later event. It pulses
``cmp_vol_done`` after the header's B response. In a compound volume, an event
ended by a later voxel drops its open chunks and writes a voxels-lost record,
which waits in its own register behind the offered record and absorbs later
ones, so that the unit never loses a record.
Two engines write. The single-pass writer (gbf_cmp_wr and the burst unit
gbf_cmp_axi) writes a single-pass volume and the header of every volume, and
the compounding engine (gbf_cmp_cpd) writes the passes of a compound volume.
The burst unit takes the compounding engine's error flag as its own, so after
an error of either engine it kills every chunk that has not presented its AW.
The record is written by the engine whose burst failed first, and the other
writes none.
It also presents each output byte on ``cmp_fin_*`` (at most one per clock, no
ready) with its line group, nappe and line, as the byte is formed in a
single-pass volume or in the last pass of a compound volume, including the
bytes of an attempt that later fails but not those dropped after an AXI error.

Live view
---------

gbf_scv takes every byte on ``cmp_fin_*``. A 256-entry table, written at
``seq_evt_start`` and indexed by the line group, gives the tile of the byte's
event, and a multiply by a reciprocal of the tile width splits the event line
into its tile row and column without a divide. Bytes on the two centre planes
are written into the fill half of two plane buffers. Each plane has four
banks, one per parity of nappe and line, so the four bilinear neighbours come
out in one clock. Each bank is two ``gbf_ram_1r1w`` of 1024 x 64 bits, one per
half of the double buffer, and a word holds eight nappes of one line. A byte
is written by read-modify-write on the fill half, whose read port the
conversion never uses, and the word written in the previous clock is
forwarded because the macros leave a read of the address being written
undefined. The valid bits of a
plane's lines follow ``seq_group_valid``. It is compared with its value in the
previous clock, the one bit that changed is encoded in two stages of 16-bit
chunks, and a second 256-entry tile table, also written at ``seq_evt_start``,
gives the lines to set or clear, five clocks after the change. At
``cmp_vol_done`` the fill half and its latched working set
pass to the converter, or the volume is counted as dropped.

The converter walks the pixels of both planes with accumulated coordinates
and feeds a fixed pipeline (16 CORDIC stages, 6 stages of gain, scaling and
range checks, 4 of RAM read and interpolation). It reserves an entry of a
64-entry output FIFO for every pixel it issues, so the pipeline never stalls
and ``m_axis_tready`` reaches only the FIFO.

Channel health
--------------

gbf_hlth taps the core side of gbf_lnk ahead of the weighting. Each port has
its own slice: a partial RAM per slot parity that accumulates the statistics
of the frame being written, a fold engine that adds a frame's partial word by
word into the port's main RAM when its verify event comes, and a checker for
eight channels. An erase event drops the frame's partial word. The main RAM
holds two banks, one for the event that accumulates and one for the last
completed event, which the check and the host read. Sixteen clocks after an
event completes, the check reads two ports per clock, group by group, and
finishes within 96 clocks of the completion.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Use
   * - ``lnk_wr_*``, ``lnk_slot_*``
     - gbf_lnk to gbf_hlth
     - raw samples of written frames, and the slot verdicts
   * - ``seq_evt_start``, ``seq_evt_active``, ``seq_evt_abort``, ``seq_evt_id``
     - gbf_seq to gbf_hlth
     - event boundaries. A fall of ``seq_evt_active`` without
       ``seq_evt_abort`` is a completion.
   * - ``cfg_hlth``
     - gbf_reg to gbf_hlth
     - working copy of the health thresholds, fields at ``GBF_HC_*``
   * - ``hlth_wr``, ``hlth_wr_addr``, ``hlth_wr_data``, ``hlth_wr_mask``
     - gbf_reg to gbf_hlth
     - every accepted write outside the shadow set, data already masked by
       the strobes
   * - ``hlth_rd_addr``, ``hlth_rd_value``
     - gbf_reg to gbf_hlth and back
     - read value of the health registers, combinational from the address
   * - ``hlth_rec_valid``, ``hlth_rec_ready``, ``hlth_rec_data``
     - gbf_hlth to gbf_reg
     - health records, source 6 of the round robin
   * - ``hlth_mask``
     - gbf_hlth to gbf_das
     - health mask, one bit per element

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
   * - ``lnk_wr_*`` to ``wgt_wr_*``
     - ``GBF_WGT_LATENCY`` (6)
   * - ``txd_fp_valid`` to ``rxd_rd_valid``
     - ``GBF_RXD_LATENCY`` (8)
   * - ``rxd_rd_valid`` to ``win_rd_data``
     - ``GBF_WIN_RD_LATENCY`` (2)
