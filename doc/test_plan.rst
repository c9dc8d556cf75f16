Test plan
=========

Every test is listed in dv/tests.list and run by ``make test``, except the
larger top-level tests of dv/tests_full.list, which ``make test-full`` runs.
The tests named in dv/known_issues.list fail for the reasons given there, so
the cases that the tables below give for them are not yet met. A unit test
checks one unit against a model written in its testbench from the
specification. A top-level test runs gbf_top against the Python reference
model (dv/model/), which generates the host commands, the echoes, the faults
and the expected memory and records from a case file in dv/tests/cases/. Every
SystemVerilog test starts from random initial state, runs with assertions on
and the bound checkers of dv/checkers/, uses a fixed seed and has a cycle
watchdog.

Note that a simulation whose synchronized core reset starts low sees no
falling edge on it, so a flop with an asynchronous reset keeps its random
start value until the first clock of the first reset. The memory, trigger and
AXI4-Lite host models of the top-level testbench therefore skip their reset
checks in that one clock only. A core reset asserted later reaches the design
as a falling edge, so every valid and response output must be low from the
first clock of such a reset on.

A planted fault in a copy of the testbench shows that such a miss is caught.
The copy holds ``m_axi_awvalid`` high at the memory model from the falling
edge of the mid-run core reset to the first clock edge in it, as an AW valid
flop would that the reset reaches only through the clock. ``reset_core_1x64``
(seed 1) then fails with ``AXI4 request offered during core reset`` in that
clock. The self-test (``tb_selftest``) also
offers a read request in the first clock of a later reset and expects the
memory model to flag it.

The bound checkers gbf_hlth_chk, gbf_reg_chk and gbf_seq_chk check their
units in reset by the same rule. Each sets a flag at a falling edge of the
unit's reset after time zero, or at a clock edge in reset, which is when the
unit's own flops take the reset. In every clock in reset from then on, no
health record may be offered and the health mask must be empty (gbf_hlth_chk),
no AXI4-Lite ready or valid output and no table load may be high
(gbf_reg_chk), and no transmit request or event may be active (gbf_seq_chk).
Only a reset that is low from time zero goes unchecked in its first clock.

A planted fault in a copy of the repository shows that the checkers catch a
flop that the reset reaches only through the clock. The copy made two
registers of the RTL reset synchronously: ``reg_live`` of gbf_reg.v, which
gates every ready output of the host port, and the health mask block of
gbf_hlth.v (``mask``, ``pending`` and ``direct``). ``reg_reset`` then failed
at its reset with a write and a read in flight, on ``a_reset_quiet`` of
gbf_reg_chk (``host port or table load active in reset``), and
``hlth_reset_1x64`` failed at its core reset in mid-event, on
``a_reset_quiet`` of gbf_hlth_chk (``record or mask in reset``). The
testbenches' own checks do not catch such a fault. A second copy made the main state block of gbf_seq.v reset
synchronously, and ``reset_core_1x64`` then failed in the first clock of its
core reset, on ``a_reset_quiet`` of gbf_seq_chk (``transmit request or event
in reset``).

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - What they cover
   * - Wrappers
     - ``ram_1r1w``, ``ram_1p``, ``ram_win`` (each also with the macro
       mapping), ``secded``, ``tbl_ram``, ``sync2``, ``rst_sync``,
       ``rst_cross``, ``afifo``, ``fifo``, ``sat_count``
     - Random traffic with collisions, the window bank's pairing, every
       single-bit and sampled double-bit error, table write-back, the reset
       crossing wrapper against a model of its two edges (below), the FIFO
       across unrelated clocks with a reset of each side alone in traffic and
       with ``wr_clk`` stopped, the synchronous FIFO at full and empty with a
       clear, and the saturating counter at its top with a clear in the same
       clock as a step
   * - gbf_lnk
     - ``lnk_full_rate_*``, ``lnk_stop_1x64``, ``lnk_resets_*``,
       ``lnk_faults_*``, ``lnk_random_*``, ``lnk_link_reset_16x16``,
       ``lnk_bad_index_16x16``, ``lnk_late_16x16``, ``lnk_after_reads_*``,
       ``lnk_edge_faults_*``, ``lnk_fifo_full_*``, ``lnk_ctrl_type_*``,
       ``lnk_ctrl_edges_*``, ``lnk_ctrl_in_frame_*``, ``lnk_ctrl_inner_*``,
       ``lnk_ctrl_carry_*``, ``lnk_ctrl_trailer_16x16``,
       ``lnk_ctrl_random_*``, ``lnk_ctrl_rate_*``, ``lnk_ctrl_open_*``,
       ``lnk_ctrl_full_*``, ``lnk_first_full_*``, ``lnk_last_full_*``,
       ``lnk_reset_lone_1x64``, ``lnk_reset_lone_count_1x64``
     - Full-rate events, a port that stops, link and core resets in traffic,
       CRC, gap, stale, malformed, short and long frames, a corrupted index,
       headers of another type and lone control words of types 3 to 15,
       headers of types 0 and 3 to 15 in frame 0 of every port and in the
       last frame, lone words of another type before frame 0, before a
       header, two on consecutive clocks, right after a trailer, in place of
       a frame (before a lost frame, so that the deadline erases the first
       slot and the next header the second) and before the last frame,
       control words of another type inside a payload, a header of another
       type after a lost trailer, a lone word left open
       after the last trailer of an event or sent between events (dropped at
       the next trigger, frame 0 then verified), the same with type 2 where
       a header belongs, random types and places on fixed seeds with record
       backpressure,
       lone words in the spare link clocks between frames sent in bursts over
       whole events of 487 slots (runs of up to six, idle clocks between
       them, payload words after them, ending on the clock before a header or
       starting on the clock after a trailer), up to 16 FIFO entries per port
       and event because the core has no spare clock at the frame rate,
       a lone word with one payload word left open at the next trigger,
       a lone word in the link clock after the trailer that fills a port FIFO
       to 32 words,
       first entries that find a port FIFO full on link clocks at 32 times
       the nominal rate (a first entry with a payload word, a lone first
       entry twice in a row, and the close of frame 0 with the first entry
       of frame 1), where ``+room=1`` gives the first entry one core clock
       more room as a control,
       closes that find a port FIFO full (a good frame, the FIFO full for
       longer, a close by the next header and a malformed close),
       a lone word on every port while the core is in reset, with the reset
       held for about ten times ``LONE_WAIT`` link clocks, after which the
       next event verifies every slot with no record (the count variant also
       expects no ``LINK_DROPPED`` count for the word),
       CRC, malformed, short and gap faults in the first and the last frame
       of an event, a port FIFO filled to its 32 words with no write lost,
       the late frame after a lost one, record latency, frames and deadlines
       after the last window read, frames of the previous event across the
       next trigger, an aborted event
   * - gbf_wgt
     - ``wgt_16x16``, ``wgt_1x64``
     - Weighting arithmetic and saturation, table errors, reset in traffic
   * - gbf_win
     - ``win_budget``, ``win_erasure_map``, ``win_dbe_overwrite``,
       ``win_commit_lag``, ``win_random``, ``win_reset`` and the depth and
       port sweep ``win_1x64_d256`` to ``win_16x16_d1024``
     - Window safety at the budget boundary and a forced overrun, the erasure
       map modulo 2D/16, a double-bit error on a word being overwritten, the
       commit pointer with a lagging port, reset in traffic
   * - gbf_txd
     - ``txd_transmit``, ``txd_gate``, ``txd_reset``
     - Transmit delays for diverging, zone and compound origins, the issue
       gate, ``lo_pending``, reads done, busy and budget counts
   * - gbf_rxd
     - ``rxd_random_*``, ``rxd_nearfield_*``, ``rxd_l16_*``, ``rxd_deep_*``,
       ``rxd_tbl_error_8x8``, ``rxd_reset_8x8``, ``rxd_pitch_*``
     - Every index, window flag and aperture flag on 1x64 to 32x32, the near
       field at wide steering, rows fetched back to back at L = 16, indices
       past the last sample, table errors, and a pitch changed and restored
       at every offset of the aperture element walk, with an event that reads
       the aperture as soon as its rows are ready
   * - gbf_das
     - ``das_random_*``, ``das_dbe_1x64``, ``das_hann_32x32``
     - Sum, weight renormalization (the Hann near-field case), empty points,
       saturation, window double-bit records, erased and masked channels
   * - gbf_env
     - ``env_arith``, ``env_l1``, ``env_l16``, ``env_l128``, ``env_abort``,
       ``env_reset``
     - FIR and log arithmetic, the flush, forwarding at small L, aborts
   * - gbf_reg
     - ``reg_access``, ``reg_commit``, ``reg_tables``, ``reg_faults``,
       ``reg_reset`` (and ``_1024`` builds), ``reg_all_sources``
     - Register map, SLVERR cases, the commit rule, table CRC, the fault
       queue when full and popped, interrupts, reset in a transaction, every
       record source offering in one clock with all 32 records queued
   * - gbf_seq
     - ``seq_siri``, ``seq_retry``, ``seq_dbe``, ``seq_axi``,
       ``seq_compound``, ``seq_config`` (and ``_8x8`` builds),
       ``seq_unloaded``, ``seq_drain``
     - Event loop, retries with new IDs, invalid line groups, watchdogs,
       no transmit request while an issued focal point has yet to read the
       window after an event ended by any cause,
       table double-bit stop with no line group read through the corrupted
       event entry, configuration checks at the budget boundaries,
       zone tiling, AXI error ending a volume, no table read when a field is
       invalid
   * - gbf_cmp
     - ``cmp_volume``, ``cmp_abort_retry``, ``cmp_slverr``, ``cmp_decerr``,
       ``cmp_backpressure``, ``cmp_reset``, ``cmp_axi_cpd_error``,
       ``cmp_axi_aw_at_b_error``
     - Brick placement, 256-byte bursts, header order, aborted events and
       retries, AXI errors with the drain and the next volume, backpressure,
       and gbf_cmp_axi alone killing every chunk without an AW when the
       compounding engine's error flag rises, with AW or W held, in the
       clock of its own SLVERR or DECERR and after it. gbf_cmp_axi alone
       also gets a B error before, in and after the clock in which it issues
       the next AW, with ``awready`` then held low for 1 to 40 clocks
   * - gbf_cmp compounding
     - ``cmp_operators``, ``cmp_retries`` and one test per case of
       doc/compounding_protocol.rst (``cmp_abort_wdata`` to
       ``cmp_read_error_queued``), ``cmp_last_group_fails``,
       ``cmp_slverr_middle_pass``, ``cmp_lost_voxels``,
       ``cmp_lost_voxel_record``, ``cmp_rate``
     - C = 1 to 25 with each operator, retries in any pass, every
       counterexample the protocol models found, SLVERR on a read beat in
       mid read-modify-write, SLVERR and DECERR on a read while written
       chunks wait for their AW, volume ends after a failed last group, an
       SLVERR in a middle pass and lost voxels with their records and the
       merge of records that wait, the voxel rate of every pass
   * - gbf_scv
     - ``scv_stream``, ``scv_drop``, ``scv_reset``, ``scv_rate``,
       ``scv_cleared`` (each in ``_8x8`` and ``_1x64`` builds)
     - Both planes against the testbench's model under random TREADY,
       retried and failed groups, a group listed twice whose later event
       fails, a volume dropped while one streams, a core reset in
       mid-stream, the TVALID share with TREADY held high
   * - gbf_hlth
     - ``hlth_random``, ``hlth_collide``, ``hlth_thresholds``, ``hlth_crc``,
       ``hlth_erased``, ``hlth_clear``, ``hlth_lost``, ``hlth_reset`` (each
       in ``_1x64`` and ``_16x16`` builds), and ``hlth_clear_32x32``
     - Statistics and checks against the model, back-to-back updates of one
       partial word, each threshold at its limit and one past it, CRC-failed
       saturated frames, erased and incomplete windows, mask clears, record
       loss, core reset in mid-event with an access in the first clock after.
       After every event all 32 mask words that the address can name are
       read and compared with the model, so ``hlth_clear_32x32`` reads the
       mask of the full-size build

Reset wrappers
~~~~~~~~~~~~~~

``rst_cross`` drives one ``gbf_rst_cross`` with both resets and a second one
with ``arst_n`` tied to 1 from the same ``srst_n``. A model in the testbench
gives the output after every clock edge. It is high when ``arst_n`` has been
high over that edge and the one before, and ``srst_n`` was high at the edge
before. The test changes the resets between edges and, as a synchronous
source would, on edges. It checks the following:

- ``rst_n`` falls with ``arst_n``, in the same time step.
- ``rst_n`` falls on the second edge after ``srst_n`` falls, and never on
  the first.
- ``rst_n`` rises on the second edge after both resets are high, for either
  release order, also after an ``arst_n`` pulse shorter than a clock.
- Neither output moves between edges, except ``rst_n`` when ``arst_n`` falls.
- Every ``srst_n`` pulse of one clock or less (247 on seed 1) covers at most
  one edge. A pulse that covers an edge gives exactly one low clock on both
  outputs, and any other pulse gives none. The test fails unless both kinds
  occur (119 and 128 on seed 1).

The test reports 2852 edges checked on seed 1. The afifo test checks the
wrapper as the FIFO uses it. Each side must see its flags move only on an edge
of its own clock, or at once on its own reset, and the head word only on a
read edge. Each port must be closed within three of its own edges after the
other side's reset. With ``wr_clk`` stopped through a reset of either side,
the read side must stay empty until the clock runs again and never return a
word queued before the reset. The first write and the first read after a reset
must come within a bound set by the two clock periods. The test fails unless
some reset met a word in the FIFO and each port was seen to close on its own
edge.

gbf_rst_cross_checker is bound to every ``gbf_rst_cross`` and listed in the
file lists of ``rst_cross``, ``afifo`` and the top-level testbench. It keeps a
flop that records a low ``arst_n`` since the last edge, because a pulse
between edges is never sampled. It asserts that such a pulse holds ``rst_n``
low at that edge and the next (``a_async_assert``, ``a_async_release``, from
the second clock on, because the flops can hold their start values before it),
that ``srst_n`` low gives ``rst_n`` low two edges later (``a_sync_assert``),
and that ``srst_n`` high gives ``rst_n`` high two edges later when ``arst_n``
stayed high (``a_sync_follow``).

Four faults were planted one at a time in a copy of gbf_rst_cross.v, never in
rtl/, and run against ``rst_cross`` (seed 1, ``COVERAGE=0``). Each was also
run against the checker alone, in a testbench outside the repository that
drives both resets at random for 4000 changes and checks nothing itself.
On rtl/ that testbench ran to its end with no assertion failed.

.. list-table::
   :header-rows: 1

   * - Fault planted in the copy
     - ``rst_cross``
     - Checker alone
   * - ``srst_n`` wired to the asynchronous reset (``negedge srst_n`` in the
       sensitivity list and ``!arst_n || !srst_n`` as its condition)
     - ``rst_n 0 after an edge, expected 1``
     - ``a_sync_follow``
   * - ``stable`` takes ``meta && srst_n``, which asserts on the first edge
     - ``rst_n 0 after an edge, expected 1``
     - ``a_sync_follow``
   * - ``meta`` resets to 1, which releases on the first edge after
       ``arst_n``
     - ``rst_n 1 after an edge, expected 0``
     - ``a_async_release``
   * - ``negedge arst_n`` left out of the sensitivity list, a synchronous
       reset
     - ``output high during the first reset``
     - ``a_async_assert``

The first two faults also fail ``afifo``. The first fails on
``rd_empty 1 or rd_level 16 moved between rd_clk edges``, and the second on
``a_sync_follow`` of the checker bound in ``u_rd_rst_sync``.

Late synchronizer edges
~~~~~~~~~~~~~~~~~~~~~~~

A simulation without delays resolves every synchronizer on the first
destination edge after its input changes. In silicon, a change that comes
within the setup and hold window of that edge can resolve one edge later.
dv/tb/cdc holds simulation models of ``gbf_sync2``, ``gbf_rst_sync`` and
``gbf_rst_cross`` with the module names, parameters and ports of the
wrappers. A change of an input bit, or a release of ``arst_n``, that comes
within a window before a destination edge resolves on that edge or on the
next one, drawn from a generator of each instance. When several changes come
in one destination period, only the latest can resolve late, so a Gray code
from a faster clock still shows a value that it held. The file lists
``files_cdc.f`` of the afifo, lnk, sync2, rst_sync and rst_cross unit
testbenches name the models in place of the wrappers, and the product RTL
has no switch for them.

.. list-table:: Plusargs of the models
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+cdc_seed=N``
     - seed of the draws, hashed with the instance path (``+seed`` if not
       given, else 1)
   * - ``+cdc_late=0``
     - every change resolves on the first edge, as in the wrappers
   * - ``+cdc_window=P``
     - window before the edge, in percent of the destination period
       (default 10)

The default window is far wider than the setup and hold window of a flop. A
window of the whole period (``+cdc_window=100``) lets a change long before an
edge resolve one edge late, which gives latencies of up to three periods that
no two-flop synchronizer has. It is kept as a stress case and its results are
not taken as faults of the design.

With ``+cdc_late=0`` the models give the results of the wrappers. The
late-edge file lists define ``GBF_CDC_LATE_EDGE``, with which
gbf_rst_cross_checker allows the third edge. It then asserts ``rst_n`` low three edges after ``srst_n`` was low
over two edges, high three edges after ``srst_n`` was high over two edges
with no ``arst_n``, and a release only when ``srst_n`` was high two or three
edges before. The lnk late-edge list also binds both reset checkers, which
its wrapper list does not. The afifo testbench allows the first write after
a reset one more period of each clock, and the first read two more
``rd_clk`` periods and one more ``wr_clk`` period, when it runs on the
models.

The tests whose names contain ``_cdc`` run the unit testbenches on the
models. ``lnk_rst_release_cdc_1x64`` releases ``lnk_rst_n`` 168 times over
eight events, each time for a header in the first ``lnk_clk`` cycle after
the rise, and the specification requires that frame to be received good.
The headers move by whole core clocks between events, so the rise meets
every eighth of the ``clk`` period, and the test fails unless every eighth
was met. It prints the releases and lost frames per eighth.
``lnk_rst_release_1x64`` runs the same stimulus on the wrappers.

.. list-table:: Results on the late-edge models, 1x64 build
   :header-rows: 1

   * - Test
     - Window
     - Result
   * - ``lnk_rst_release_cdc_1x64``
     - 10%, ``+cdc_seed`` 1 to 4, and 30% on seed 1
     - passes, no frame lost
   * - ``lnk_rst_release_cdc_period_1x64``
     - 100%
     - fails (known issue), 11 of 168 frames lost, all with ``lnk_rst_n``
       rising 2.6 to 2.9 ns before a ``clk`` edge, so only where a rise
       resolves more than a period after the edge that first sees it
   * - ``lnk_rst_release_1x64`` (wrappers)
     - none
     - passes, no frame lost
   * - ``lnk_resets_cdc_1x64``, ``lnk_full_rate_cdc_1x64``,
       ``lnk_random_cdc_1x64``, ``lnk_fifo_full_cdc_1x64``,
       ``lnk_ctrl_rate_cdc_1x64``, ``afifo_seed2_cdc``
     - 10%
     - pass. ``lnk_ctrl_rate_cdc_1x64`` reaches a high-water mark of 30 words,
       as on the wrappers. With a window of 100% it reaches 32 and loses a
       frame to the full FIFO
   * - ``afifo_cdc``
     - 10%
     - fails (known issue) on ``wr_level 0 below the occupancy 1``
   * - sync2, rst_sync, rst_cross
     - 100%
     - fail, because their reference models resolve on the first edge, so
       they have no ``_cdc`` tests

Memory writer controls
~~~~~~~~~~~~~~~~~~~~~~

Every compounding read carries one ARID, so gbf_cmp relies on the memory
returning the reads of one ID in AR order with the beats of each burst
together. The memory model of the unit testbenches keeps that order and
interleaves or reorders only reads of different IDs. It also stops the test
when the writer withdraws or changes a request before its handshake, or
presents a burst other than 16 beats of 16 bytes over one aligned block.

Two controls show that the compounding tests fail when same-ID order is
broken. Each was run on a copy of the repository with the change below
planted, never in rtl/ or dv/, on the RTL in which every read carries
``arid`` 0. The copies were built with ``CXX_OPT=-O0`` and run on seed 1.

.. list-table::
   :header-rows: 1

   * - Change planted in the copy
     - Tests run
     - Result
   * - The memory model starts the youngest due read of an ID ahead of older
       reads of that ID that have not started
     - every test of dv/unit/cmp/files_cpd.f (16)
     - 11 failed: ``cmp_rate``, ``cmp_operators``, ``cmp_retries``,
       ``cmp_last_pass_table_full``, ``cmp_abort_at_rlast``,
       ``cmp_abort_during_issue``, ``cmp_last_group_fails``,
       ``cmp_slverr_middle_pass``, ``cmp_lost_voxels`` and
       ``cmp_lost_voxel_record`` on merged data, ``cmp_read_error_queued`` on
       the record's address. 5 passed, because they never hold two reads of
       one ID due out of order: ``cmp_abort_wdata``, ``cmp_read_before_aw``,
       ``cmp_retry_first_pass``, ``cmp_early_event_start`` and
       ``cmp_slverr_mid_rmw``
   * - gbf_cmp_cpd pops its read queue at every R beat instead of at
       ``rlast`` (``cpd_rq_pop``)
     - every test of dv/unit/cmp/files_cpd.f (16)
     - All 16 failed on a gbf_cmp_chk assertion
       (``a_cpd_queue_level`` or ``a_cpd_r_outstanding``), ``cmp_rate``
       included

Sequencer control
~~~~~~~~~~~~~~~~~

gbf_seq_chk asserts that no line group is read in the clock in which an
event word with a double-bit error arrives (``a_no_group_after_event_dbe``),
both in the configuration check and in the event fetch of a running volume.
On a copy of the repository whose sequencer still issued the group read of
the event fetch in that clock, ``seq_dbe`` failed on this assertion when
its second part corrupts event entry 3 in mid-volume. On the current RTL the
nine ``seq_*`` unit tests pass.

``tbl_dbe_fetch_1x64`` was run (seed 1, ``COVERAGE=0``) on a copy of the
repository in which that change of the sequencer and its checker was
reverted. It failed as intended. The read of the planted group word returned
two clocks after that of the corrupted event entry, and a second table
record (group table, address 2) was queued, so ``FAULT_STATUS`` showed two
records. The aborted volume, the event table record and the next volume
matched the model.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``tb_selftest``
     - The bus-functional models on their own
   * - ``siri_1x64``, ``siri_8x8``
     - SIRI volumes bit for bit against the bit-accurate model
   * - ``zone_8x8``
     - A 2x2 zone volume
   * - ``compound_1x64``
     - Three compound passes, average excluding the brightest
   * - ``faults_1x64``
     - Three volumes of four events to 20 mm (75 frames). CRC failure in an
       event's last frame and in mid-event, sequence gap, stale ID, corrupted
       index, lost trigger with retry, unexpected trigger, and in the second
       volume an event that fails all three attempts (lost trigger, every
       port silent, lost trigger), so its line group is invalid in the header
       and the third volume is checked bit for bit. Each record within 64
       clocks
   * - ``axi_slverr_1x64``, ``axi_decerr_1x64``
     - SLVERR or DECERR on the second burst of the second or the third of the
       four events of a volume, the aborted header, the next volume bit for
       bit
   * - ``cpd_slverr_rmw_1x64``, ``cpd_decerr_rmw_1x64``
     - Five compound passes with SLVERR on the third record write of the
       middle line group in the third pass (write burst 30), or DECERR on the
       second record write of the middle group in the second pass (burst 17),
       in mid read-modify-write. The record, the aborted header and the next
       volume bit for bit
   * - ``cpd_retry_exhaust_1x64``
     - Three compound passes in which the last of the three line groups
       fails all three attempts of the last pass (lost trigger, every port
       silent, lost trigger), so it is invalid in the header, and the next
       volume bit for bit
   * - ``win_dbe_1x64``
     - Double-bit errors written into two window words through the bank
       wrapper's write port. One is read at nappe 10 and its address is
       written again three times in the same event, the other is read at
       nappe 60 and its address is written again by the next event. Each
       error drops its element from one focal point, writes one record
       within 64 clocks of the read and counts in ``WIN_DBE_COUNT``
   * - ``tbl_dbe_apod_1x64`` to ``tbl_dbe_event_1x64``
     - One test per table (APOD, TGC, REF, ORIGIN, AZ, EL, GROUP, EVENT).
       Every volume has two events of 8 lines to 20 mm. After two clean
       volumes the table is reloaded with a double-bit error
       stored in one word, and ``START`` runs into it: the stop, the table
       record within 64 clocks of the read, ``STATUS`` bit 3 and the table
       interrupt. The table is reloaded, the interrupt cleared, the engine
       started again, and the next two volumes are checked bit for bit
   * - ``tbl_dbe_fetch_1x64``
     - A double-bit error in an event table entry that the event fetch of a
       running volume meets, after the configuration check has passed. The
       volume has two events of 8 lines to 12 mm (32 nappes). Line group word
       2, which no event names, is loaded with a double-bit error. Once the
       first event of volume 0 has started, event entry 1 is rewritten in its
       RAM with data bits 1:0 inverted, so its group field names word 2. The
       volume must end at that fetch with an aborted header that marks only
       group 0 valid, the brick of group 0 bit for bit, and exactly one table
       record (event table, address 1) within 64 clocks of the read. No read
       of word 2 and no corrected table word may follow. ``STATUS`` must show
       the table fault and one volume, and ``IRQ_STATUS`` bit 4 and ``irq``
       (with only that bit enabled) must be set. After the event table is
       reloaded and the interrupt cleared, one more volume is checked bit for
       bit
   * - ``cpd_avg_8x8``, ``cpd_max_8x8``, ``cpd_min_8x8``
     - Nine compound origins (0, +-10 and +-20 degrees in azimuth and in
       elevation) with each operator on an 8x8 build, to 12.5 mm
   * - ``cpd_single_avg_1x64``
     - A single compound origin under the average excluding the brightest
   * - ``zone_4x4_8x8``, ``zone_8x8z_8x8``
     - 4x4 zones (to 12.5 mm) and 8x8 zones (64 groups of one line) stitched
       into one volume, with ``zone_8x8`` for 2x2. ``zone_8x8z_8x8`` images
       24 nappes to 6 mm with 100 speckle scatterers, so that its 128 events
       and 64 transmit origins stay short in the simulator and in the model
   * - ``nearfield_wide_1x64``
     - No aperture, +-60 degrees steering from 3.4 mm, with the span below
       what the elements need, so about two thirds of the indices fall
       outside the window
   * - ``compound_busy_1x64``
     - Busy ratio of compound events of 128 lines and 400 nappes over five
       origins
   * - ``compound_overrun_1x64``
     - 32 compound events per volume (8 groups, 4 passes) under 50% AXI
       backpressure, no overrun
   * - ``busy_1x64``
     - Busy ratio of an event of 128 lines and 400 nappes
   * - ``overrun_1x64``
     - 32 events with 50% AXI backpressure and no overrun
   * - ``config_reject_1x64``
     - Configurations at and just past the issue and window budgets
   * - ``config_rules_1x64``, ``config_fields_1x64``
     - After two clean volumes, one rejected ``START`` for each check and
       for each field of the range check, every one with a single value out
       of its range (``SPAN = D + 1`` also fails the window check). Each
       must write exactly the config record whose detail bits the model
       predicts. ``STATUS`` is read as soon as the check time of the
       specification has passed and must show the engine stopped with the
       config error bit
   * - ``config_events_1x64``
     - Before the first volume, with only the two event table entries of the
       case ever written, ``START`` with ``EVENTS`` at 257, 511 and 0 and in
       zone mode at 300. Each must write exactly one config record with the
       range bit, and no table record, stop, corrected table word or table
       interrupt may follow, because no table entry is read. Two volumes
       then run bit for bit
   * - ``config_unread_1x64``
     - Before the first volume, with only the two event and line group
       entries of the case ever written, ``START`` with ``EVENTS = 256`` and
       a field out of range, with ``2 SPAN < L``, and with the event or the
       line group table not valid. The groups fail the group sizes (``L = 4``
       against groups of 8 lines) or straddle the zones of zone mode, and
       the record must still show only the range or the tables bit. Read
       after three other reads (12 clocks or more), ``STATUS`` must show the
       engine stopped, where a table read of 256 entries would take 267
       clocks. No table record,
       stop, corrected table word or table interrupt may follow. Two starts
       that do read the tables (nappe radius out of range, and zones that do
       not fit) show the group sizes and the zones bit checked within
       ``E + 11`` and ``E + 268 + 3G + sum(H)`` clocks. Two volumes then
       run bit for bit
   * - ``config_zone_time_1x64``
     - In zone mode, before the first volume, seven failing configurations,
       each started twice: one whose zones pass but whose ``STEP`` fails the
       issue check, one whose groups straddle the zones of the 8x8 zone grid,
       one whose single event leaves half the line grid uncovered, and four
       with several failing rules (issue and zones, zones and range, issue,
       window and zones, and all four). In the first start a ``STATUS`` read
       whose address is taken ``T - 2`` clocks after the B response of
       ``START`` must show the engine running. In the second start a read
       taken ``T - 1`` clocks after it must show the engine stopped with the
       config error, where ``T = E + 268 + 3G + sum(H)`` (278 and 273 here).
       Every record must carry the detail bit of each failing rule
   * - ``lines128_reject_8x8``
     - A 128-line group with a span of 53, which breaks
       ``2 min(SPAN, SAMPLES) >= L``. The first ``START`` must write one
       config record with the range bit and start no volume
   * - ``issue_l1_1x64``, ``issue_l2_1x64``, ``issue_l1_8x8``,
       ``issue_l2_8x8``
     - Groups of one and of two lines over 512 nappes with ``STEP`` at the
       smallest value that the issue check accepts (16 and 14 on the 1x64
       build, 14 and 12 on the 8x8 build), bit for bit, then a ``START``
       with ``STEP`` one below, which must be rejected. ``EVT_TIMEOUT`` is
       ``8 SAMPLES + SKEW + 256``. An issue one clock per nappe slower than
       the limit would end about 512 clocks later and trip the event
       watchdog, but no slowed design has been run against these tests
   * - ``abort_reads_1x64``
     - Twenty volumes of four 8-line events over 110 nappes, with ``STEP``
       at the issue limit (24), ``SPAN`` 42, ``SKEW`` 255, no aperture and
       208 samples, so the last 10 nappes wait for the last frame. In every
       attempt the port sends frame 0 only, and ``EVT_TIMEOUT`` is
       ``8 SAMPLES + SKEW`` plus 0, 2, 4 ... 38 clocks in successive
       volumes, so the watchdog ends every attempt while those nappes issue.
       Each trigger comes 1 to 12 clocks after its accepted request. After
       every volume ``WIN_DBE_COUNT`` and ``WIN_SBE_COUNT`` must read 0, and
       the records (a deadline record per erased slot, a watchdog record per
       attempt and the group record after the third) and the header, with
       every group invalid, must match the model. A 21st volume with every
       frame sent is checked bit for bit. A record may come up to two places
       early, and a deadline within one clock of the watchdog may have no
       record
   * - ``axi_abort_reads_1x64``
     - The configuration of ``abort_reads_1x64``, run under one ``START``.
       In each of the first twenty volumes, the third write burst of event
       0, 1 or 2 in turn (nappes 64 to 95) gets SLVERR or DECERR in turn,
       with its B response held 0, 4, 8 ... 76 clocks longer in
       successive volumes, so that the abort lands between the last slot
       deadline and the last window reads of the event, or just after them.
       The next volume starts at once, and each trigger comes 1 to 12 clocks
       after its accepted request. The host pops the records as they come.
       ``WIN_DBE_COUNT`` and ``WIN_SBE_COUNT`` must read 0 at the end, and
       the records, the aborted headers and the bursts written before the
       failing one must match the model. A deadline record that may fall
       after the abort is optional, and a 21st volume with every frame sent
       is checked bit for bit
   * - ``stop_reads_1x64``
     - The volumes of ``abort_reads_1x64``, where the watchdog ends the last
       attempt of every volume while its last nappes issue. The host writes
       ``STOP`` in each volume, and writes ``START`` as soon as a ``STATUS``
       read shows the engine stopped, with the next ``EVT_TIMEOUT`` already
       written while the volume ran. ``WIN_DBE_COUNT`` and ``WIN_SBE_COUNT``
       are read 0 after every restart, and the records and headers must
       match the model
   * - ``link_edges_1x64``
     - Two volumes of eight events to 20 mm, 75 frames each. A CRC failure,
       a corrupted index, a lost frame (sequence gap) and a frame with the
       wrong event ID in the first, a middle and the last frame of an event,
       a lost frame just before the last one, and the only port silent for
       the last 12 frames of an event (from frame 63). Each record within 64
       clocks, the link counters, every volume bit for bit
   * - ``link_overflow_1x64``
     - The only port sends the header and payload of a frame on consecutive
       clocks of a link clock at twice its nominal rate, and the trailer 64
       link clocks later. The 32-word port FIFO must then drop 16 payload
       words at least, a bound that the testbench works out from the core
       clocks of the burst and checks. Bursts in the first frame, in two
       frames in a row, in the last frame and just before a CRC failure,
       over two volumes of four events to 20 mm (75 frames).
       Each must give a wrong-length record within 64 clocks, and the link
       counters, ``LINK_FIFO_HWM`` at 32 and every volume bit for bit show
       that the frames after it are verified
   * - ``link_overrate_1x64``, ``link_overrate_32x32``
     - In every event, frame ``j`` of every port (drawn from 1 to
       ``SAMPLES / 16 - 3``) is sent from its header to its trailer with
       ``lnk_valid`` high on a link clock at twice its nominal rate, with a
       CRC over the words sent, and frame ``j + 1`` is not sent. Two volumes
       of four events with 16 nappes on 1x64, one volume of four events with
       8 nappes on 32x32, ``L`` of 2 and ``SKEW`` at 64, so the header of
       frame ``j + 2`` comes while slot ``j + 1`` is still expected and its
       trailer after that slot's deadline. The model walks the frame table
       over these times and expects a wrong-length record for slot ``j``, a
       deadline record for slot ``j + 1`` and a gap record for slot ``j + 2``.
       Every record must be timed by the host polls and come within 64
       clocks. The link counters, ``LINK_FIFO_HWM`` at 32 and every volume
       must match the model. On 32x32 the host pops no record while the
       volume runs, so the queue keeps the 32 records of slots ``j`` and
       ``j + 1`` of the first event, in any port order within a slot, and
       the 160 later records must be counted as lost. The gap records of
       32x32 are therefore checked only through the link counters and the
       volume. ``link_overrate_32x32`` runs in ``make test-full``
   * - ``link_ctrl_type_1x64``, ``link_ctrl_type_8x8``
     - Control words of another type, over two volumes of four events to
       20 mm (75 and 67 frames) with ``SKEW`` at 96, so that every header
       comes before the deadline of the slot before it. A frame whose header
       has type 3, 7, 12 or 15 with the other fields right and a CRC over the
       words sent, in the first, the fourth and the last frame of an event.
       A lone control word of each type from 3 to 15, with random other bits
       and one idle link clock before the next header, in the second, a
       middle and the last frame, right after a malformed frame and in two
       frames in a row. Each
       must give exactly one malformed record for its slot within 64 clocks
       (of the trailer, or of the header that closes a lone word) and no gap
       or deadline record. The frame after a lone word is then dropped,
       because its slot is already erased, and the frame after it is
       verified. The link counters and every volume bit for bit show that
       only these slots are erased
   * - ``link_ctrl_edges_1x64``, ``link_ctrl_ports_8x16``
     - The case of ``link_ctrl_type_*`` with other places and types, and on
       the 8x16 build (two ports) the same frames of both ports in one event.
       Headers of type 0 in frame 0 and in the last frame, lone words of
       types 0 and 3 to 15 before frame 0, two on consecutive clocks (also in
       two frames in a row), one in the clock after a trailer, and one in
       place of a frame, which the next header closes before the deadline of
       its slot. Each must give exactly one malformed record for the slot
       that the model names within 64 clocks, and the link counters and every
       volume bit for bit show that only these slots are erased and that
       frame 0 of every event is verified when its header is right
   * - ``link_ctrl_carry_1x64``
     - A lone word in the clock after the last trailer of an event, which is
       still open at the next trigger, so it must be dropped and counted and
       frame 0 of the next event verified, once with frame 0 led by a lone
       word of its own, which closes the frame still open. Control words of
       another type inside a payload, which must give a malformed record and
       one dropped count for the words after them
   * - ``link_lone_retry_1x64``
     - A lone control word of each type from 3 to 15, with the other fields
       of the good header of frame 0 of the coming event, sent between the
       end of an event and the next trigger, 30 to 399 clocks before the
       trigger (which comes 400 clocks after the request is accepted). The
       words follow normal events, the last event of a volume, events whose
       only port sends nothing, which fail at the deadline of frame 0 and are
       retried (once, and twice in a row), and events aborted by an SLVERR or
       a DECERR on their second output burst, which comes after every slot
       of the event is decided. Six volumes of four events of 8 frames. Each
       word must be dropped at the trigger and counted once in
       ``LINK_DROPPED`` with no record, frame 0 of the next event must be
       verified, and every volume must match bit for bit the model's volume
       without the words
   * - ``link_lone_request_1x64``, ``link_lone_request_32x32``
     - A control word of a type from 3 to 15, whose other bits are those of
       a good header of frame 0, in the link clock after a transmit request
       is accepted, with the trigger 40 to 60 clocks after the request and
       every frame of the event good. On the 1x64 build the only port sends
       one before each of the eight events of two volumes, and on the 32x32
       build three ports send one before each of the four events, with
       L = 2 and 12 nappes. The frame that the word opens is still open at
       the trigger, so it must be dropped and counted once in
       ``LINK_DROPPED`` with no record, and frame 0 must be verified. The
       link counters, the empty record queue and every volume bit for bit
       show it. The 32x32 case runs in ``make test-full``
   * - ``queue_full_1x64``
     - 48 CRC failures, six in every event of two volumes of four events,
       with no pop until the end. The first 32 records are queued, the other
       16 are counted in ``FAULT_STATUS`` and ``REC_LOST_TOTAL`` and raise
       ``IRQ_STATUS`` bit 3, and the count clears with ``FAULT_POP`` bit 1
       while the total stays
   * - ``cpd_single_max_1x64``, ``cpd_single_min_1x64``,
       ``cpd_five_max_1x64``, ``cpd_five_min_1x64``
     - The maximum and the minimum with one compound origin and with five
       (0, +-10 and +-20 degrees in azimuth), bit for bit
   * - ``cpd_rd_slverr_1x64``, ``cpd_rd_decerr_1x64``
     - Five compound passes with SLVERR on the second record read of the
       middle line group in the third pass (read burst 17), or DECERR on the
       same read in the last pass (burst 41), in mid read-modify-write. The
       record, the aborted header and the next volume bit for bit
   * - ``axi_writes_1x64``
     - SIRI events of 128 lines with B responses up to 8000 clocks late, so
       that 16 write bursts are outstanding at once, bit for bit
   * - ``axi_reads_1x64``
     - Three compound passes of 64-line groups with R responses up to 2000
       clocks late, so that 16 read bursts are outstanding at once, bit for
       bit. With R responses up to 3000 clocks late the events overrun the
       window, which the specification allows and the model does not follow,
       so the range stays at 2000
   * - ``lv_stall_1x64``
     - The live view plane of one SIRI volume with ``m_axis_tready`` held
       low for 700 clocks on the second pixel of the plane, for 1200 clocks
       in mid-row and for 1500 clocks on the last pixel of a row, pixel for
       pixel. Line group 1 is listed again as the fifth and last event and
       loses every trigger there, so the header marks it invalid and its
       eight lines must be drawn as zero, although the plane buffer holds
       the samples of its first event. Those lines lie outside the stalls
       (the mid-row stall falls on group 3, the other two outside the
       sector), so every stall holds the same pixel as with four events, and
       the test hits every coverage point that the four-event case hit and
       ``cp_seq_retry_exhausted``
   * - ``reset_core_1x64``, ``reset_link_1x64``
     - A reset of each clock domain alone in mid-traffic, in the second event
       of a SIRI case of two volumes of two events
       (dv/tests/cases/reset_1x64.json), and an AXI4-Lite access in the first
       core clock after it ends (the first host action after the core reset,
       a ``STATUS`` read after the link reset). After the core reset the
       whole case runs again, and after the link reset the run goes on.
       Either way every volume is checked bit for bit. The link reset also
       ends with a frame header in the first link clock
   * - ``link_reset_word_1x64``, ``link_reset_word_32x32``
     - A core reset of 24 to 80 clocks, drawn from the seed, with the engine
       stopped, both clocks running and ``lnk_rst_n`` high. Port 0 and about
       half of the other ports each send one control word of a type from 3
       to 15 at least four clocks after ``rst_n`` falls, and nothing else is
       sent. No transmit request, AXI4 or AXI4-Stream transfer or AXI4-Lite
       response may be offered in the reset. After it ``STATUS``, the
       interrupt registers, ``HLTH_CTRL``, ``LINK_SEL`` (the last three are
       written before the reset), the fault queue and ``LINK_FIFO_HWM``,
       ``LINK_DROPPED``, ``LINK_ERASED``, ``LINK_LATE`` and ``LINK_GOOD`` of
       every port must read 0, and each read is checked on its own. A SIRI
       volume of good frames follows, bit for bit, with ``LINK_DROPPED`` 0
       and no record. The 32x32 case runs in ``make test-full``
   * - ``siri_32x32``, ``compound_32x32``
     - The shipped 1024-channel build with 16 ports, a short SIRI scan and a
       two-origin compound volume. ``siri_32x32`` runs in ``make test``, so
       every CI run builds and simulates the shipped size
   * - ``zone_32x32``, ``lines64_32x32``
     - The shipped build with a 2x2 zone volume of 4-line groups over 16
       nappes, and a SIRI volume of one 64-line group over 12 nappes. These
       two and ``compound_32x32`` run in ``make test-full``
   * - ``siri_16x16``, ``zone_16x16``
     - The 16x16 build with 4 ports, 64 lines per group in SIRI and a zone
       volume of 16-line groups
   * - ``compound_16x16``
     - Three compound origins on the 16x16 build, steered to (0, 0), (-8, 4)
       and (8, -4) degrees in azimuth and elevation, with the average
       excluding the brightest and two masked channels
   * - ``lines64_8x8``, ``lines128_span80_8x8``
     - 64 and 128 lines per group
   * - ``siri_8x8_d256``, ``siri_8x8_d1024``
     - Window depths 256 and 1024 with the span at the window budget
   * - ``hlth_stuck_8x8``
     - One element at a constant code and one with a bit stuck at 1 from the
       second event: both masked from the next event, a record per failing
       channel and check within 64 clocks of the latest end of the check, the
       volumes bit for bit without them, the statistics read back
   * - ``hlth_clear_8x8``
     - The same faults in the first volume only. The host clears one channel
       by its ``HMASK`` bit and the rest with ``HLTH_CLEAR``, and the next
       volume uses every channel
   * - ``hlth_reset_core_8x8``
     - A core reset in the fourth event of ``hlth_stuck_8x8``, with an
       ``HMASK`` read in the first clock after it, then the whole run again
   * - ``hlth_short_fault_8x16``
     - Port 1 silent from just before the window to the end of one event, and
       a lost frame in the window of port 0 in another: neither port is
       checked in that event, nothing is masked, every volume bit for bit
   * - ``hlth_crc_8x16``
     - Frames of saturated samples with a bad CRC inside the window of one
       port, and below the window of the other: no channel masked, clean-port
       bits and statistics read back
   * - ``scv_siri_8x8``
     - Both planes of two SIRI volumes of point targets, pixel for pixel,
       under random ``m_axis_tready``, then with ``m_axis_tready`` held high,
       where ``m_axis_tvalid`` must be high on at least 99 % of the clocks of
       a plane and the first pixel must come within 64 clocks of the header
       write response
   * - ``scv_compound_1x64``
     - The azimuth plane (the only plane of the 1x64 build) of two three-pass
       compound volumes, pixel for pixel. The first plane is sent under
       random ``m_axis_tready`` and the second with ``m_axis_tready`` held
       high, where ``m_axis_tvalid`` must be high on at least 99 % of the
       clocks of the plane and the first pixel must come within 64 clocks of
       the header write response
   * - ``scv_invalid_group_8x8``
     - The line group that crosses both centre planes loses every trigger in
       the second volume: its lines are zero and the rest of the planes are
       the second volume's
   * - ``lv_dropped_8x8``
     - ``m_axis_tready`` held low while three volumes run under one ``START``.
       The first volume stays in sending, the next two are dropped, and
       ``LV_STATUS`` and ``LV_DROPPED`` are read before and after
       ``m_axis_tready`` is released. The fourth volume, in which the line
       group crossing both centre planes loses every trigger, is captured
       into the buffer the dropped volumes filled. Only the first and fourth
       volumes may appear on the stream, each pixel for pixel
   * - ``lv_group_twice_8x8``
     - The line group crossing both centre planes is the first and the last
       event of the list. Its first event succeeds and its last loses every
       trigger, so the header marks it invalid and its lines must be zero in
       both planes
   * - ``lv_swap_1x64``
     - Three compound volumes of three passes, each started once the
       previous plane has been sent, so the two plane buffers of the 1x64
       build take turns and the third volume is captured into the buffer of
       the first. ``m_axis_tready`` is high on 75 % of the clocks of every
       plane. The last line group loses every trigger in the last pass of
       the third volume, so its lines must be zero while that buffer still
       holds the samples of the first volume. Every plane pixel for pixel,
       and ``LV_STATUS`` counts three volumes sent and ``LV_DROPPED`` none
   * - ``scv_depth_change_8x8``
     - ``NAPPES`` and the live view geometry committed while the first volume
       runs: the first volume is drawn at the old scale and the second at the
       new one
   * - ``scv_reset_core_8x8``
     - One SIRI volume with a core reset in row 39 of the second plane, an
       ``LV_STATUS`` read and ``m_axis_tready`` high in the first clock after
       it, then the run again from its first plane

A live view plane is always 512 x 512 pixels, so it takes at least 262,144
clocks to send, several times as long as a SIRI volume of 4 events takes to
form. The live view tests therefore send only the volumes that their
behaviour needs. Outside the holds, stalls and planes with ``m_axis_tready``
held high that a test is about, ``lv_*`` and ``scv_*`` tests other than
``scv_siri_8x8`` and ``lv_swap_1x64`` draw ``m_axis_tready`` high on 90 % of
the clocks, which keeps random backpressure on every plane at a small cost.

Every 1x64 top-level test is built with ``GBF_TB_INJECT``, which adds the
forces on the window bank and table RAM write ports of the 1x64 build
(dv/tb/tb_ram_inject.sv). The forces stay idle unless the test passes
``+ram_inject``, as the RAM error tests do, so the forces split no build.
A record's latency is measured from the first read that returns the
corrupted word (``rd_data`` of the bank, ``rd_dbe`` of the table RAM) to the
first ``FAULT_STATUS`` poll that shows it.

A table cannot be loaded while the engine runs, so ``tbl_dbe_fetch_1x64``
corrupts its event entry in another way. The testbench keeps the RAM write
of that entry's last load and, in the first clock after the next trigger in
which the table RAM neither loads nor reads, forces the same write on the
RAM ports with data bits 1:0 inverted. This stands for a soft error in the
stored word. Any double-bit read of the planted group word is an error of
its own, so a group read through the corrupted entry fails the test even
before its record is compared.

The compounding cases of the 1x64 build (``compound_1x64``,
``cpd_five_*_1x64``, ``cpd_*_rmw_1x64``, ``cpd_rd_*_1x64``,
``cpd_retry_exhaust_1x64`` and ``lv_swap_1x64``) image 24 azimuth lines in
three groups of eight over 32 nappes to 16 mm, with the point targets at 4.8
to 14.4 mm. An event takes about 8,300 clocks, 8 for each of its 1,024
samples, so a five-pass volume of 15 events runs in about 125,000 clocks.
Each AXI error falls on the middle group of its pass, so one event of that
pass has completed before it and another is still to come. The rest of the
volume is skipped after the abort.

Running the regression
----------------------

dv/run_tests.sh reads the test list into a plan and builds one simulator for
every set of tests that share a file list, a top module and Verilator
arguments. Tests that differ only by plusargs therefore share a build. The
builds start first, top-level testbenches and larger arrays ahead of the rest,
and the runs follow in the order of their time limits, longest first, with
the top-level tests ahead of the unit tests of the same limit. At the
end you get the verdicts, the figures and two tables of CPU time, one per
build with the tests that share it and one per run, each sorted by CPU time.
The same figures are in ``times.tsv`` of the output folder.

.. list-table::
   :header-rows: 1

   * - Variable
     - Effect
   * - ``TESTS``
     - Runs the named tests only (comma-separated)
   * - ``JOBS``, ``BUILD_JOBS``
     - Parallel jobs of the runner (``nproc`` if unset) and compiler jobs of
       each build (2 if unset)
   * - ``COVERAGE``
     - ``0`` builds and runs without coverage
   * - ``OUT``
     - Output folder, build/tests if unset
   * - ``REUSE_BUILDS``
     - ``1`` keeps a finished build in ``OUT`` from an earlier run. The build
       key does not cover the sources, so only the mutant runner sets it,
       between the tests of one mutant
   * - ``CXX_OPT``
     - C++ optimization of both halves of every build, for example ``-O0``.
       A row's own ``-MAKEFLAGS`` still takes precedence
   * - ``KEEP_OBJECTS``
     - ``1`` keeps the generated C++ and the objects of every build

You can stop the runner with SIGINT or SIGTERM, and it then ends every build
and run that it started. ``timeout`` puts each build and run in a process
group of its own, and the jobs of a stopped ``xargs`` pass to init, so the
runner finds them by a tag in their environment (``RUN_TESTS_TAG``), which
every process of the run inherits. It sends SIGTERM to each of them, waits up
to 15 s, sends SIGKILL to any that are left, and exits with status 130 or 143
without printing verdicts. A SIGHUP or a SIGKILL of the runner still leaves
its jobs running.

``make ci`` runs ``make lint``, ``make test``, ``make coverage``,
``make elab``, ``make formal`` and ``make mutants`` in turn, with ``JOBS``
set to the number of cores that the process may use. The lint builds and the
proofs also run ``JOBS`` at a time.

The following top-level tests run in ``make test-full`` (dv/tests_full.list)
instead of ``make test``, so that CI fits a machine with two cores. Each
size sweep test runs at another size a kind of volume that the 1x64 and 8x8
tests of ``make test`` already run. None of them measures a target or counts
for coverage.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason it runs outside CI
   * - ``compound_32x32``, ``zone_32x32``, ``lines64_32x32``
     - Each run of the shipped build takes 4 to 8 minutes. ``siri_32x32``,
       which is also in dv/tests_full.list, keeps that build in CI
   * - ``link_lone_request_32x32``, ``link_overrate_32x32``,
       ``link_reset_word_32x32``
     - In CI it would be built without coverage for its build time, and
       such a test must first be shown to add no coverage point, which needs
       a full run with coverage
   * - ``siri_16x16``, ``zone_16x16``, ``compound_16x16``
     - The 16x16 build runs the SIRI, zone and compound volumes that
       ``siri_8x8``, ``zone_8x8`` and ``cpd_avg_8x8`` run on one port, on
       four ports. ``siri_32x32`` keeps a build of several ports in CI
   * - ``siri_8x8_d256``, ``siri_8x8_d1024``
     - The window-depth builds repeat ``siri_8x8`` with the span at the
       window budget. The unit tests ``win_1x64_d256``, ``win_1x64_d1024``,
       ``win_16x16_d256`` and ``win_16x16_d1024`` still check both depths in
       CI

Run ``make test-full`` before a release, and whenever the port count or the
window depth handling changes.

``SEED`` overrides the ``+seed`` of every row, because the runner passes
``+seed=$SEED`` ahead of the row's own plusargs and the first match is taken.
In a top-level test the seed changes the timing (link clock phase, idle link
clocks between frames, trigger delay where the case gives a range, AXI
latencies and host pauses), while the echoes come from the seed of the case.
On commit ``ed3aaf4`` the link and sequencer tests were run on other seeds
with ``COVERAGE=0``, each build once:

.. list-table::
   :header-rows: 1

   * - Tests
     - Seeds
     - Result
   * - ``abort_reads_1x64``, ``link_edges_1x64``
     - 101 to 110
     - pass
   * - ``link_lone_retry_1x64``, ``link_lone_request_1x64``,
       ``link_ctrl_carry_1x64``, ``link_ctrl_type_1x64``,
       ``link_ctrl_edges_1x64``, ``link_overflow_1x64``
     - 101 to 112
     - pass
   * - ``lnk_ctrl_type``, ``lnk_ctrl_edges``, ``lnk_ctrl_random``,
       ``lnk_ctrl_carry``, ``lnk_ctrl_open`` and ``lnk_ctrl_full`` at 1x64
       and 16x16, ``seq_drain``
     - 101 to 150
     - pass
   * - ``lnk_ctrl_rate_1x64``, ``lnk_ctrl_rate_16x16``
     - 101 to 120
     - pass
   * - ``lnk_ctrl_in_frame_*``, ``lnk_ctrl_inner_*``,
       ``lnk_ctrl_trailer_16x16``
     - 101 to 110
     - fail on every seed as on their own (known issues)

Compiler options
~~~~~~~~~~~~~~~~

Verilator's makefile compiles the generated C++ in two halves, the code that
runs every clock (``OPT_FAST``) and the code that runs once at the start
(``OPT_SLOW``). The runner passes ``OPT_FAST=-O1`` and ``OPT_SLOW=-O0``. The
Verilator runtime library keeps Verilator's ``-Os``, and ccache serves it to
every build after the first. A row overrides the runner with
``-MAKEFLAGS,OPT_FAST=<level>`` among its Verilator arguments, and every row
of one build must carry the same arguments, or it gets a build of its own.

Most unit tests run for a second or two, so their build is nearly all of
their cost. Their rows compile the whole testbench at ``-O0``, which takes a
quarter to a half of the CPU time of ``-O1``, while a run takes 4 to 9 times
as long. The window (``win_*``) and live-view (``scv_*``) builds keep
``-O1``, because their runs take tens of seconds. The 16x16 link build
(``lnk_*_16x16``) keeps ``-O1`` too, as it has not been measured at ``-O0``.
The top-level testbench also keeps ``-O1``, because its runs take
10 to 20 times as long as its build. At ``-O0`` the 1x64 build took 123 s
against 168 s, and ``siri_1x64`` ran for 163 s against 39 s. The level does not change what is
simulated. The logs of the 108 tests at ``-O0``, apart from Verilator's
closing report, match those at ``-O1`` line for line, and so do the coverage
files of the 19 tests run with coverage.

The table gives the CPU time in seconds of the largest unit builds and of all
their runs without coverage. The ``-O1`` figures come from
``COVERAGE=0 make test`` on commit ``03f319c``, whose ccache may have served
some files, and the ``-O0`` figures from runs of the same sources one build at
a time, with an empty ccache for the first build. With coverage,
``tb_cmp_cpd`` takes 66 s to build at ``-O0`` against 411 s at ``-O1``.

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Build at ``-O1``
     - Build at ``-O0``
     - Runs at ``-O1``
     - Runs at ``-O0``
   * - ``das_hann_32x32``
     - 1
     - 620
     - 217
     - 2
     - 19
   * - ``tb_cmp_cpd``
     - 16
     - 304
     - 68
     - 3
     - 11
   * - ``tb_cmp``
     - 6
     - 253
     - 60
     - 1
     - 6
   * - ``das_random_16x16``
     - 1
     - 229
     - 88
     - 1
     - 8
   * - ``das_random_8x16``
     - 1
     - 172
     - 66
     - 0
     - 3
   * - 36 unit builds at ``-O0``
     - 108
     - 3474
     - 1407
     - 17
     - 99

CI time
~~~~~~~

``.ci/run`` must finish within 100 minutes of wall time on two cores
(``taskset -c 0,1``) with an empty HOME. ``make ci`` prints the wall and CPU
time of each target, and ``make test`` the CPU time of each build and run.
On commit ``ad60fd4`` it ran in one piece under ``taskset -c 0,1`` with an
empty HOME, while the other six cores ran ``make gate`` and simulations, and
passed in 4422 s (73.7 minutes, 8692 s of CPU time): ``make lint`` 65 s,
``make test`` 3519 s (259 passed, and the 9 failures of
dv/known_issues.list), ``make coverage`` 2 s, ``make elab`` 34 s,
``make formal`` 84 s and ``make mutants`` 717 s.

Reference model tests
---------------------

``model_selfcheck`` checks the model's primitives and the renormalization
case. ``model_index_target`` measures the share of steering-based indices
within one sample of the exact index. ``model_snr_target`` measures the
beamformed SNR and the log accuracy against the exact arithmetic, overall and
per class of focal point by the share of elements included, with 63 dB for the
worst class.
``model_health_check`` checks the health statistics and every check limit.
``model_scv_target`` measures the share of live view pixels within one code
of the double-precision conversion. ``model_cases`` generates every case.
``sw_regs_header`` checks that sw/gbf_regs.h matches the register include
file.

The generated files hold the expected results of the top-level tests, so a
change that only makes the model faster must leave every one of them equal.
To check such a change, generate every case before and after it into two
folders (``GBF_CASES_OUT=FOLDER python3 dv/model/tests/model_cases.py``) and
compare them with ``diff -r``. Note that a floating-point sum must keep its
order of additions, because the echo samples are rounded from it.

Coverage
--------

Every testbench of ``make test`` is built with Verilator's
``--coverage-line`` and ``--coverage-user``, and every simulation test writes
its own coverage file next to its log. The exceptions are the rows whose
Verilator arguments hold ``nocoverage``: the 32x32 build, the top-level tests
of `Top-level tests without coverage`_, and in ``make test-full`` the 16x16 and
window-depth builds, which run cases of the 1x64 and 8x8 builds at other
sizes. Their tests are not counted. ``make coverage`` merges the coverage
files with ``verilator_coverage`` and checks the result, so the suite runs
once for both targets. Run ``make test`` on the whole list first, because a
test that is missing from the last run fails ``make coverage``. Set
``COVERAGE=0`` to build and run without coverage (the mutant runner does so).

Only the files of rtl/gbf.f are counted. The testbenches, the checkers and the
simulation models of the ASAP7 macros are not. Verilator gives every
procedural block a line point, every ``if`` and ``else`` arm a branch point
(an ``if`` without ``else`` still has an ``else`` point) and every ``case``
item a line point of its own. The points of all instances and all tests are
folded by their place in the source, so a point is hit when any instance
reached it in any test. The figures are then counted as follows:

- A line is a source line inside the span of a line or branch point. It is
  covered when a point whose span holds it was hit. Continuous assignments
  carry no point and are not counted.
- A branch is an ``if`` or ``else`` point or a ``case`` item, ``default``
  included. It is covered when it was hit.

The target is 90% of the lines and 90% of the branches of every unit (a
folder of rtl/) and of the whole design. A generate branch that no tested
build size elaborates has no points, so it needs no exclusion. Every other
exclusion is a line of dv/coverage/exclusions.list with its reason, and an
exclusion that matches no point fails ``make coverage``.

The bound checkers of dv/checkers/ hold labelled ``cover property``
statements, and dv/cover_points.list names the ones that the test plan
requires. A listed label counts as hit when any instance of its checker hit
it.

``make coverage`` fails when a simulation test left no coverage file, when the
merge fails, when a figure is below its target or when a listed cover point
was not hit or is not in the data. A miss that dv/known_issues.list lists
(``coverage:<unit>:line``, ``coverage:<unit>:branch``, with ``total`` for the
whole design, or ``cover:<label>``) is reported but does not fail, in the same
way as a listed failing test. Its line gives the reason and the best figure.
build/coverage/misses.txt lists every line, branch and cover point that was
not hit. The report names the tests whose files were merged and the tests
built without coverage.

The table gives the figures of ``make coverage`` over the full ``make test``
of commit ``03f319c`` on eight cores (209 of 209 simulation tests with data,
``siri_32x32`` built without coverage). gbf_top holds no procedural code and has no points. Every cover
point of dv/cover_points.list was hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 152 of 152 (100%)
     - 80 of 80 (100%)
   * - gbf_cmp
     - 787 of 815 (96.6%)
     - 344 of 372 (92.5%)
   * - gbf_das
     - 783 of 783 (100%)
     - 577 of 578 (99.8%)
   * - gbf_env
     - 252 of 252 (100%)
     - 94 of 94 (100%)
   * - gbf_hlth
     - 423 of 432 (97.9%)
     - 132 of 136 (97.1%)
   * - gbf_lnk
     - 289 of 290 (99.7%)
     - 91 of 92 (98.9%)
   * - gbf_reg
     - 585 of 585 (100%)
     - 245 of 245 (100%)
   * - gbf_rxd
     - 267 of 275 (97.1%)
     - 51 of 51 (100%)
   * - gbf_scv
     - 404 of 404 (100%)
     - 112 of 112 (100%)
   * - gbf_seq
     - 506 of 512 (98.8%)
     - 131 of 136 (96.3%)
   * - gbf_txd
     - 361 of 362 (99.7%)
     - 61 of 62 (98.4%)
   * - gbf_wgt
     - 141 of 141 (100%)
     - 28 of 28 (100%)
   * - gbf_win
     - 124 of 124 (100%)
     - 29 of 30 (96.7%)
   * - Total
     - 5074 of 5127 (99.0%)
     - 1975 of 2016 (98.0%)

Top-level tests without coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Coverage makes a top-level build take 1.5 to 1.6 times as long and a
top-level run up to 1.9 times as long. Most top-level tests hit no point that the unit
tests and the other top-level tests miss, so 56 of them are built without
coverage. They run in ``make test`` with the same plusargs and checks as
the tests with coverage, from a second build of the same testbench. On commit ``03f319c`` the
log and the figures of every top-level test were the same with and without
coverage, apart from Verilator's closing lines with the wall and CPU time.

.. list-table::
   :header-rows: 1

   * - Build
     - Tests with coverage
     - Points that no other test with coverage hits
   * - 1x64
     - ``tbl_dbe_origin_1x64``, ``tbl_dbe_az_1x64``, ``tbl_dbe_el_1x64``
     - The table error lines of gbf_txd_tbl.v and one branch of gbf_seq.v
   * - 1x64
     - ``cpd_decerr_rmw_1x64``, ``cpd_single_max_1x64``,
       ``cpd_single_min_1x64``, ``cpd_five_max_1x64``
     - ``cp_cmp_write_decerr_rmw``, ``cp_cpd_avg_five``, ``cp_cpd_max_one``,
       ``cp_cpd_min_one`` and ``cp_cpd_max_five``
   * - 1x64
     - ``axi_writes_1x64``, ``lv_stall_1x64``
     - ``cp_cmp_bursts_16`` and ``cp_scv_tready_low_row``
   * - 8x8
     - ``cpd_max_8x8``
     - One ``case`` item of gbf_cmp_mrg.v
   * - 8x16
     - ``hlth_short_fault_8x16``, ``hlth_crc_8x16``
     - One branch of gbf_hlth_port.v, which either test hits. Both keep
       coverage, because a second 8x16 build (225 s) costs more than coverage
       adds to their runs (40 s)

``tbl_dbe_fetch_1x64`` and ``lv_swap_1x64`` are built with coverage,
because their share of the points has not been measured. ``lv_swap_1x64``
shares its build with ``lv_stall_1x64``.
``scv_compound_1x64`` is still built without coverage, although its case
gained a plane under random ``m_axis_tready`` and a second volume after the
selection was checked.

``tbl_dbe_group_1x64`` is built with coverage, although selection.txt lists
it as checked, because it is the only test that hits the error address of a
group table error in gbf_seq_rec.v (two lines). It shares its build with
``tbl_dbe_origin_1x64``.

The top-level tests added after the selection was checked are built with
coverage as well: ``link_ctrl_type_1x64``, ``link_ctrl_type_8x8``,
``link_ctrl_edges_1x64``, ``link_ctrl_ports_8x16``, ``link_ctrl_carry_1x64``,
``link_lone_retry_1x64``, ``link_lone_request_1x64``, ``abort_reads_1x64``,
``axi_abort_reads_1x64``, ``stop_reads_1x64`` and ``link_reset_word_1x64``.

Every other top-level test of ``make test`` is built without coverage: the
other 36 tests of the 1x64 build and the other 20 of the 8x8 build.

A top-level test may be built without coverage only when it adds no line,
branch or cover point to the merged coverage of the other tests on the RTL of
this revision. dv/coverage/contribution.py checks this from the coverage file
of every test. It also fails when a point of any test, hit or not, would leave
the data, because the figures would then change. Its result is
dv/coverage/selection.txt, which is not edited by hand. ``--record`` writes
in it one digest for each group of sources that decides what a test hits.

.. list-table::
   :header-rows: 1

   * - Group
     - Files
   * - ``rtl``
     - The files of rtl/gbf.f and every ``.v`` and ``.vh`` file of rtl/
   * - ``cases``
     - dv/tests/cases
   * - ``testbench``
     - dv/tb
   * - ``checkers``
     - dv/checkers
   * - ``generator``
     - dv/model/gbf_model.py and dv/model/gbf, which turn a case into
       stimulus and expected results

``make coverage`` fails when a row holds ``nocoverage`` but selection.txt does
not list it. It also compares each digest with the sources it runs on and
prints which groups are unchanged, which changed and which selection.txt does
not record. When a group changed or is not recorded, the tests without
coverage may add points that no test counts, and the report prints a warning
that names those groups, once before the figures and again before its
verdict. This is a warning and not a failure, because a new selection needs a
full ``make test`` with coverage, which CI cannot afford. selection.txt holds
the RTL digest alone, so until ``--record`` runs again the warning names the
cases, testbench, checkers and case generator as not recorded. The
``--record`` path of contribution.py, which writes the digests, has not been
run.

``siri_32x32`` was already built without coverage for its build time. It is
left out of the check, so its points are never counted.

The selection must be checked again whenever the RTL, a top-level test, its
case, the testbench, a checker or the case generator changes. After a full
``make test`` with coverage, run:

.. code-block:: sh

   python3 dv/coverage/contribution.py --rerun --without siri_32x32 --record

It runs the tests built without coverage once more, with coverage, into
build/tests_uncovered (about 6,700 s of CPU time on commit ``03f319c``), then
checks the list and rewrites selection.txt if nothing is lost. When it lists
lost points, each with the tests that hit it, remove ``nocoverage`` from one of
those tests.

To choose the tests again from measured times, you also need a full
``COVERAGE=0`` run into another folder (``OUT=build/tests_fast``). Then run:

.. code-block:: sh

   python3 dv/coverage/contribution.py --plan --without siri_32x32 \
     --data build/tests --data build/tests_uncovered \
     --times build/tests/times.tsv --times build/tests_uncovered/times.tsv \
     --fast-times build/tests_fast/times.tsv

It picks, greedily by points per second of coverage cost, the top-level tests
that keep coverage, and splits a build only when the runs save more than the
second build costs. It prints the arithmetic of every build and the tests to
mark with ``nocoverage``.

Elaboration checks
------------------

``make elab`` runs syn/elab.sh with the shipped defines
(``GBF_ASAP7_MACROS``). It elaborates the whole 64-channel build in Yosys,
flattened by read_slang, and each of the 64 modules of the 1024-channel build
on its own, and fails on a latch, a combinational loop, or an undriven or
multiply driven net.

Reset structure
~~~~~~~~~~~~~~~

The RTL reset test has no delays, so it cannot tell a synchronizer that
passes its reset straight through, or a link FIFO whose sides leave reset in
the wrong order, from a correct one. The 64-channel run of ``make elab``
therefore also writes the reset network of the flattened design to
build/elab/64.reset.json, and syn/reset_structure.py checks it against the
rule below. The check prints ``PASS reset_structure`` with the number of flops
and synchronizers, or a ``FAIL reset_structure`` line for each break of the
rule (the first 20 are shown). A missing tool, a Yosys failure, a missing or
unreadable netlist, and a flop or gate type that the reader does not know all
fail.

The rule has seven parts:

1. The top-level inputs whose names contain ``rst`` are exactly ``rst_n`` and
   ``lnk_rst_n``.
2. Every ``gbf_rst_sync`` and ``gbf_rst_cross`` instance is a chain of two
   flops (``meta``, ``stable``) on one rising clock, both cleared to 0 while
   ``arst_n`` is low, with ``stable`` taking ``meta``. In ``gbf_rst_sync``
   ``meta`` takes 1, and in ``gbf_rst_cross`` it takes ``srst_n``. The
   ``arst_n`` of a ``gbf_rst_cross`` may be tied to 1.
3. The asynchronous reset pin of every other flop is traced back through
   buffers, inverters, AND gates of active-low signals and OR gates of
   active-high signals. Each source found must be the ``stable`` flop of a
   synchronizer clocked by the flop's own clock, and must assert the reset
   when it is low. A top-level input, a constant or any other driver fails.
4. The sources of each flop must also be the synchronizers of the first row
   of the flop table below that matches the flop's path.
5. Each synchronizer must have the wrapper and the clock of its row in the
   synchronizer table. Its ``arst_n``, traced the same way, must come from
   exactly the sources of the row, and so must the ``srst_n`` of a
   ``gbf_rst_cross``, traced through gates of any polarity.
6. Followed forward through the same gates, ``rst_n`` and ``lnk_rst_n`` reach
   nothing but the ``arst_n`` of synchronizers and the ``srst_n`` of
   ``gbf_rst_cross`` instances.
7. A reset input of the other clock domain never reaches the ``arst_n`` of a
   synchronizer, traced back through the ``arst_n`` of the synchronizers it
   comes from. ``rst_n`` belongs to ``clk`` and ``lnk_rst_n`` to ``lnk_clk``
   (``RESET_DOMAINS``). Such a reset may enter a domain only through the
   ``srst_n`` of a ``gbf_rst_cross`` on that domain's clock, so each side of
   a link FIFO and every flop reset from the other domain see it on an edge
   of their own clock.

Every synchronizer must match one row of its table and every row of both
tables must match at least one flop or synchronizer, so a renamed, added or
removed synchronizer fails until the tables (``SYNCHRONIZERS`` and
``RESET_OWNERS`` in syn/reset_structure.py) are updated. In the paths,
``N`` stands for the port number and ``F`` for a link FIFO
(``u_lnk.g_port[N].u_data_fifo`` or ``u_lnk.g_port[N].u_hdr_fifo``). A
source named by an instance is the ``stable`` flop of that synchronizer.

.. list-table:: Synchronizers
   :header-rows: 1

   * - Instance
     - Wrapper
     - Clock
     - Sources of ``arst_n``
     - Sources of ``srst_n``
   * - ``u_core_rst_sync``
     - ``gbf_rst_sync``
     - ``clk``
     - ``rst_n``
     - none
   * - ``u_lnk.u_lnk_rst_sync``
     - ``gbf_rst_cross``
     - ``lnk_clk``
     - ``lnk_rst_n``
     - ``u_core_rst_sync``
   * - ``u_lnk.u_core_rst_sync``
     - ``gbf_rst_cross``
     - ``lnk_clk``
     - none (tied to 1)
     - ``u_core_rst_sync``
   * - ``F.u_rd_rst_sync``
     - ``gbf_rst_cross``
     - ``clk``
     - ``u_core_rst_sync``
     - ``lnk_rst_n``, ``F.u_rd_rst_sync``, ``F.u_wr_seen_sync``
   * - ``F.u_wr_seen_sync``
     - ``gbf_rst_cross``
     - ``clk``
     - none (tied to 1)
     - ``F.u_wr_rst_sync``
   * - ``F.u_wr_rst_sync``
     - ``gbf_rst_cross``
     - ``lnk_clk``
     - none (tied to 1)
     - ``F.u_rd_rst_sync``
   * - ``F.u_wr_port_sync``
     - ``gbf_rst_cross``
     - ``lnk_clk``
     - ``lnk_rst_n``
     - ``F.u_rd_rst_sync``

.. list-table:: Flops
   :header-rows: 1

   * - Flop path
     - Synchronizers of its reset
   * - inside ``F``
     - ``F.u_rd_rst_sync`` or ``F.u_wr_rst_sync``
   * - inside ``u_lnk.g_port[N].u_rx``
     - ``u_lnk.u_lnk_rst_sync``
   * - ``u_lnk.g_port[N].lnk_hwm``, ``u_lnk.g_port[N].lnk_hwm_gray``
     - ``u_lnk.u_core_rst_sync``
   * - any other
     - ``u_core_rst_sync``

The rows of ``F`` set the release order of a link FIFO. The read side
(``F.u_rd_rst_sync``) takes the core reset on ``arst_n`` and ``lnk_rst_n``
on ``srst_n``, and once in reset it stays there until ``F.u_wr_seen_sync``
has seen the write side in reset. The write side (``F.u_wr_rst_sync``) takes
the read-side reset on ``srst_n``, so it leaves reset on the second
``lnk_clk`` edge after the read side. ``F.u_wr_port_sync`` closes the write
port at once on ``lnk_rst_n`` and clears no flop. Together with part 3, the
flop table puts the write-side flops of a FIFO on ``F.u_wr_rst_sync`` and its
read-side flops on ``F.u_rd_rst_sync``.

To check another RTL folder, such as a copy with a planted fault, run
``bash syn/elab.sh --reset DIR WORK``. It elaborates the 64-channel build of
DIR with the same defines and writes its netlist and log to WORK
(build/elab/reset when WORK is left out).
``bash dv/gate/reset_structure_faults.sh`` runs the check on rtl/, which must
pass, and on copies with one fault each planted: ``f01`` and ``f02`` of
dv/gate/reset_faults.tsv, which the RTL reset test misses, and the nine
structure faults of dv/gate/reset_structure_faults.tsv. The faults are
deliberate test bugs and are never applied to rtl/. The script passes only if
every fault is caught, and writes build/reset/structure/results.tsv.

The table gives the result of that script on the RTL of commit ``beb0b98``,
where it printed ``11 of 11 faults killed`` and ``PASS
reset_structure_faults``. The failure count is the number of ``FAIL
reset_structure`` messages, of which the first 20 are printed, and the lines
are shown without that prefix.

.. list-table:: Reset structure check on rtl/ and on the planted faults
   :header-rows: 1

   * - Copy
     - Fault
     - Failures
     - First failing line
   * - rtl/
     - none
     - 0
     - ``PASS reset_structure: 1318 flops reset through 11 synchronizers,
       inputs rst_n, lnk_rst_n``
   * - ``f01``
     - every reset synchronizer passes ``arst_n`` straight through
     - 2613
     - ``synchronizer u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync: arst_n
       comes from input rst_n, expected sync u_core_rst_sync``
   * - ``f02``
     - the write side of the link FIFO leaves reset without waiting for the
       read side
     - 2
     - ``synchronizer u_lnk.g_port[0].u_data_fifo.u_wr_rst_sync: srst_n
       comes from input lnk_rst_n, sync u_core_rst_sync, expected sync
       u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync``
   * - ``s01``
     - the link receiver is reset by ``lnk_rst_n`` without a synchronizer
     - 37
     - ``no synchronizer matches u_lnk.u_lnk_rst_sync``, then
       ``u_lnk.g_port[0].u_rx.lnk_count: top-level input lnk_rst_n reaches
       the reset pin without a synchronizer``
   * - ``s02``
     - the link receiver is reset by the core reset synchronized to
       ``lnk_clk`` alone, without ``lnk_rst_n``
     - 19
     - ``no synchronizer matches u_lnk.u_lnk_rst_sync``, then
       ``u_lnk.g_port[0].u_rx.lnk_count: reset by u_lnk.u_core_rst_sync,
       expected u_lnk.u_lnk_rst_sync``
   * - ``s03``
     - the link receiver (``lnk_clk``) is reset by the core reset
       synchronized to ``clk``
     - 37
     - ``no synchronizer matches u_lnk.u_lnk_rst_sync``, then
       ``u_lnk.g_port[0].u_rx.lnk_count: clocked by lnk_clk, reset by
       synchronizer u_core_rst_sync on clk``
   * - ``s04``
     - the core reset synchronizer of the link unit takes ``lnk_rst_n``
     - 1
     - ``synchronizer u_lnk.u_core_rst_sync: srst_n comes from input
       lnk_rst_n, expected sync u_core_rst_sync``
   * - ``s05``
     - the read side of the link FIFO ignores the write-side reset
     - 2
     - ``synchronizer u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync: srst_n
       comes from sync u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync, sync
       u_lnk.g_port[0].u_data_fifo.u_wr_seen_sync, expected input
       lnk_rst_n, sync u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync, sync
       u_lnk.g_port[0].u_data_fifo.u_wr_seen_sync``
   * - ``s06``
     - every reset synchronizer has one flop
     - 1292
     - ``synchronizer u_core_rst_sync: has only stable``
   * - ``s07``
     - the read side of the link FIFO is cleared by ``lnk_rst_n`` through
       ``arst_n``, between ``clk`` edges
     - 4
     - ``synchronizer u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync: arst_n
       comes from input lnk_rst_n, sync u_core_rst_sync, expected sync
       u_core_rst_sync``, then by part 7 ``synchronizer
       u_lnk.g_port[0].u_data_fifo.u_rd_rst_sync on clk: input lnk_rst_n of
       the lnk_clk domain reaches arst_n asynchronously, not through the
       srst_n of a gbf_rst_cross on clk``
   * - ``s08``
     - the high-water mark is cleared by the core reset through ``arst_n``,
       between ``lnk_clk`` edges
     - 2
     - ``synchronizer u_lnk.u_core_rst_sync: arst_n comes from sync
       u_core_rst_sync, expected nothing``, then by part 7 ``synchronizer
       u_lnk.u_core_rst_sync on lnk_clk: input rst_n of the clk domain
       reaches arst_n asynchronously, not through the srst_n of a
       gbf_rst_cross on lnk_clk``
   * - ``s09``
     - the link receiver is reset by ``lnk_rst_n`` alone, without the core
       reset
     - 1
     - ``synchronizer u_lnk.u_lnk_rst_sync: srst_n comes from constant 1,
       expected sync u_core_rst_sync``

In ``s01`` to ``s03`` the unused ``u_lnk.u_lnk_rst_sync`` is removed by
Yosys, so the missing synchronizer is reported first and the flop rule
follows. The receivers must be held in both resets, so ``s02`` and ``s09``
each leave one of them out. The whole script took 104 s under ``taskset -c
0,1`` (109 s of CPU time) for its twelve elaborations, while a layout ran on
the other cores.

The reset structure step adds little to ``make elab``. The reader takes
0.2 s of CPU time on the 64-channel netlist. ``make elab`` passed on the RTL
of commit ``beb0b98`` under ``taskset -c 0,1`` with ``JOBS=2`` in 32 s of
wall time (51 s of CPU time), and printed ``PASS reset_structure: 1318 flops
reset through 11 synchronizers, inputs rst_n, lnk_rst_n``.

The check has these limits:

* ``make elab`` checks only the 64-channel build, which has one link port.
  Its 1024-channel run elaborates module by module, where the reset network
  is not visible. To check the flattened 1024-channel build (16 ports), run
  ``bash syn/elab.sh --reset-full rtl``. On commit ``da61709`` it passed
  with 4954 flops and 131 synchronizers in 54 s of wall time (61 s of CPU
  time, 2.5 GB) under ``taskset -c 0,1``. It is not part of ``make elab``.
* The check is structural. The timing of a release is left to the reset
  recovery and removal checks of the layout.
* A synchronized reset that is used as data (``wr_full``, ``rd_empty``) is
  not checked. A top-level reset input used as data fails by part 6.
* Flops and synchronizers are named from the paths that read_slang gives the
  registers (``$driver$`` and the hierarchical name).

Mutation testing
----------------

``make mutants`` plants one fault at a time in a copy of rtl/ and dv/ and runs
the tests that are expected to catch it. The faults are the rows of
dv/mutants/mutants.tsv, drawn by dv/mutants/draw.sh with ``shuf`` from a fixed
seed, half on control lines and half on datapath lines, each with one fault
from a fixed list of operators (comparison, arithmetic and logic operators, a
one-bit constant, a negated condition and a shifted index). The table is
committed before any run. Later draws only add rows, and a row leaves the
table only if its mutant does not build or its line is gone.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - ``m`` and a number, never reused
   * - ``file``, ``line``
     - Where the fault is planted
   * - ``old``, ``new``
     - The line before and after the fault, without its indentation
   * - ``test``
     - The tests run against the mutant, or ``-`` for the unit's tests in
       dv/mutants/unit_tests.tsv
   * - ``status``
     - The verdict of the last full run, whose commit is named in the
       ``# status:`` line above the column names
   * - ``above``, ``below``
     - The nearest lines above and below that appear only once in the unit's
       folder, or ``-``. A ``{skip N}`` prefix says that N other copies of
       the old text stand in between

Every row runs in its own copy, after a baseline run has shown that its tests
pass on the unchanged RTL. The row's tests run one at a time in the listed
order, and the row stops at its first kill. A mutant that hangs would
otherwise run every test into the cycle watchdog. A test that shares its
build with an earlier test of the same row reuses that build. At the end the
runner prints the CPU time of the baseline and of each mutant, with the
number of tests run and the last of them.

``--update`` moves the test that killed a row to the front of the row's own
list, so that the next run reaches the kill first and skips the builds of the
other tests. A row with ``-`` keeps the order of dv/mutants/unit_tests.tsv.
The order never changes a verdict, because a killed row needs one kill and a
surviving row runs every test.

Finding the line
~~~~~~~~~~~~~~~~

A row is located by its old text, not by its line number, so that it follows
its line when code above it changes or moves into another file of the same
rtl/<unit>/ folder. Runs of blanks are compared as one blank. When the old
text stands on one line of the folder, that line is used. When it stands on
several, the ``above`` and ``below`` lines must single one copy out. A row is
stale when they do not, or when its line now stands in another file than the
one in the table. A stale row is never run. A row whose old text is in no file
of the folder is gone.

``bash dv/mutants/run.sh --repoint`` writes the current file, line, spacing
and context lines into every row that can be located, removes the gone rows
and lists the stale ones. Check a stale row in the source, then set it by
hand, for example with
``bash dv/mutants/run.sh --repoint m09=rtl/cmp/gbf_cmp.v:243``. The tool
refuses a line that does not hold the row's old text. After code has moved,
you run ``--repoint``, review the diff of the table and commit it, naming the
removed rows in the commit message.

Verdicts
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - A test printed a ``FAIL`` line (a failing check or the testbench's
       cycle watchdog), or a bound assertion failed
   * - survived
     - Every test passed
   * - waived
     - Survived, and listed in dv/mutants/waivers.tsv with its reason (at
       most two rows)
   * - undecided
     - No test killed the mutant, and a test or a build ran into its
       wall-clock limit, left no result, or ended without a verdict
   * - no build
     - The mutant did not compile, so the row leaves the table
   * - stale, gone
     - The row's line cannot be found with certainty, or its old text no
       longer exists
   * - no test
     - A named test is not in dv/tests.list
   * - not run
     - The row's unit is off in dv/mutants/unit_tests.tsv

A wall-clock time-out is never a kill, because a slow machine could cause it.
``make mutants`` passes only when every row is killed or waived, and prints
each other row with its reason.

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make mutants``
     - Runs every row (set ``JOBS`` to limit the parallel rows)
   * - ``ROWS=m03,m08 bash dv/mutants/run.sh``
     - Runs the named rows only
   * - ``bash dv/mutants/run.sh --update``
     - Writes the verdicts of the last full run into the ``status`` column,
       with its commit. It refuses a partial run and a run made with
       uncommitted changes in rtl/ or dv/
   * - ``bash dv/mutants/run.sh --repoint``
     - Sets every row on its current line, as described above
   * - ``UNITS="a b" bash dv/mutants/draw.sh N``
     - Draws N more rows from the named units. Every row of the table must
       be located first

The mutants and the baseline are compiled without C++ optimization (``-O0``
instead of Verilator's ``-Os``, ``CXX_OPT`` changes it) and through ccache
when it is installed, with the cache in build/ccache. The simulation is the
same at either level. The compiler takes most of a mutant's time, while most
unit tests run for seconds, and the mutant of one line leaves most of the
generated C++ unchanged, so ccache serves those files from the baseline
build. A row of dv/tests.list that sets no ``OPT_FAST`` of its own (the scv
and win unit tests among the mutant tests) keeps its clocked code at ``-O1``.
The test list gives ``-O0`` to the testbenches whose runs are short, so these
are the rows whose runs cost more than their builds. The wall-clock limits of
the tests are three times those of dv/tests.list (``TIMEOUT_SCALE`` changes
the factor), so that a mutant that hangs its testbench meets the cycle
watchdog, which is a kill, before the limit, which is not.

Cycle watchdogs
~~~~~~~~~~~~~~~

Every unit testbench that the mutant tests use takes ``+watchdog=N``, its
limit in its own clocks, and prints ``watchdog count C of L`` when the
simulation ends, with C the clocks run and L the limit in force. Without the
plusarg a testbench keeps its own limit (400,000 to 20,000,000 clocks), which
is the limit that ``make test`` uses.

After the baseline, the runner gives each test a watchdog of twice the clocks
of its baseline run plus 10,000, never above the testbench's own limit, and
lists them in build/mutants/watchdogs.tsv (``WATCHDOG_SCALE`` and
``WATCHDOG_MARGIN`` change the factor and the margin). Each test runs under a
fixed seed, so on the unchanged RTL it ends at the same clock every time. A
mutant that stalls the design fails at this watchdog, which is a kill, soon
after the point where the unchanged RTL had finished. Note that a mutant that
leaves the results right but takes more than twice the clocks is killed too.
A test that prints no count keeps its testbench's limit, and the runner names
it.

Equivalence of refactors
------------------------

``make equiv`` proves that a refactor left a unit's behavior unchanged. It
runs outside CI. Each line of dv/equiv/proofs.list names a proof, the commit
before the change (gold) and the commit after it (gate), and
dv/equiv/<name>.eqy reads the unit from both commits in the 64-channel build,
flattened, with its RAM macros as black boxes. Yosys eqy matches the nets of
the two designs by name and cuts the designs into partitions at the matched
nets.

Every partition is proved with SymbiYosys and ABC's PDR engine (the ``pdr``
strategy of the .eqy file), with a limit of 600 s per partition. The gate's
registers start in any state and the gold's start unknown, and a gold output
that is unknown is not compared. A partition whose state encoding changed
cannot be proved that way, because its registers can start out of step in the
two designs. dv/equiv/run.sh then proves that partition again from reset with
PDR, with the same limit (``EQUIV_RESET_TIMEOUT``). The partition starts in
the state that one clock of its reset leaves, its inputs are free after that,
and a gold output that is still unknown (a queue entry that was never written)
is not compared.

run.sh accepts only .eqy strategies that use sby. eqy's ``sat`` strategy is
not used, because it passed the planted change ``lnk_slot_erase`` below. The
summary line of each proof gives the number of partitions that each strategy
proved and the number proved from reset. ``make equiv`` fails when eqy does
not finish, a .eqy file has a strategy that does not use sby, a partition is
proved by neither method, or a planted change below is not reported as not
equivalent.

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make equiv``
     - Runs every proof and then every planted change, with two eqy jobs
   * - ``EQUIV=cpd make equiv``
     - Runs the named proofs and their planted changes only
   * - ``EQUIV_JOBS=1 make equiv``
     - Runs one partition at a time, for a shared machine

Planted changes
~~~~~~~~~~~~~~~

Every run of ``make equiv`` checks the method against the planted changes
of dv/equiv/controls.list. Each line names a change and its proof, and
dv/equiv/controls/<name>.patch holds the change as a patch against the gate's
rtl/ tree. run.sh applies the patch to a copy of the gate sources in
build/equiv/src/, partitions the changed gate against the proof's gold, and
selects the partitions whose logic differs from those of the proof. Yosys's
numbered internal names are renamed in order of use before the comparison. On
each selected partition run.sh then runs eqy's ``sat`` strategy (SAT
induction to depth 5), sby k-induction to depth 10 with Bitwuzla, the proof's
own strategies and the proof from reset. A planted change is found when one of
its partitions is proved by none of the proof's own strategies and fails from
reset with a counterexample, and run.sh stops at that partition. The ``sat``
and k-induction results are only reported, to show what those strategies
would accept.

.. list-table::
   :header-rows: 1

   * - Change
     - Planted in
     - ``sat``
     - k-induction
     - ``pdr``
     - From reset
   * - ``cpd_aw_block_reset``
     - gbf_cmp_cpd_write resets ``cpd_aw_block`` to all ones
     - UNKNOWN
     - FAIL
     - FAIL
     - FAIL
   * - ``cpd_wq_count_skip``
     - gbf_cmp_cpd_write drops the skip term from the decrement of
       ``cpd_wq_count``
     - UNKNOWN
     - FAIL
     - FAIL
     - FAIL
   * - ``lnk_slot_erase``
     - gbf_lnk_port erases a slot in a clock without an emit
     - PASS
     - FAIL
     - FAIL
     - FAIL
   * - ``lnk_vq_last_written``
     - gbf_fifo of the verified-slot queue reads the last entry written,
       which differs only with two or more entries queued, several clocks
       after reset
     - UNKNOWN
     - FAIL
     - FAIL
     - FAIL
   * - ``seq_radius_dr_msb``
     - gbf_seq_cfg drops the top bit of ``cfg_dr`` from the radius step
       product, which differs only when that bit is set
     - UNKNOWN
     - FAIL
     - FAIL
     - FAIL
   * - ``cmp_base_last_step``
     - gbf_cmp ends the division of the volume number by the ring size one
       step early
     - UNKNOWN
     - FAIL
     - FAIL
     - FAIL
   * - ``cmp_issue_rec_offset``
     - gbf_cmp_cpd_issue places the record chunks of a brick at twice
       instead of four times its block offset
     - UNKNOWN
     - FAIL
     - FAIL
     - FAIL
   * - ``cmp_mrg_identity_op``
     - gbf_cmp_mrg starts the record extreme of the maximum instead of the
       minimum at all ones
     - PASS
     - FAIL
     - FAIL
     - FAIL

The table gives the verdict on the partition that the change reaches
(``cpd_aw_block.0``, ``cpd_wq_count.0``, ``lnk_slot_erase_s2``,
``lnk_vq_head.0``, ``u_cfg.seq_radius_step.0``, ``cmp_base_state.0``,
``cpd_iss_rec.0`` and ``mrg_identity.0``). The other selected partitions that
ran, which read the changed net and were rebuilt with it, were proved by every
strategy. An
UNKNOWN leaves the partition unproved, so that strategy would not have passed
the change either. eqy's ``sat`` strategy passed ``lnk_slot_erase`` after a
base case of one clock, and it passed ``cmp_mrg_identity_op`` too.

A partition without a register cannot be proved from reset (run.sh prints
"no single clock and reset"), so a planted change that reaches only such a
partition is not counted as found, even when every strategy fails on it.
This happened to the first planted changes of cmp_issue and cmp_mrg, which
changed the open order limit and the rounding constant, so each planted change
of the memory writer proofs now changes the next state of a register.

The memory writer results come from ``EQUIV=cmp EQUIV_JOBS=1 make equiv``,
then ``EQUIV=cmp_issue`` and ``EQUIV=cmp_mrg`` with one job each on a shared
machine. Each run ended with PASS, and each planted change took 9 s to 27 s.

The cpd results come from ``EQUIV=cpd EQUIV_JOBS=1 make equiv``, which was
stopped during ``cpd_wq_count_skip`` after that partition's verdicts, so the
run gave no final verdict and no total wall time. The change reaches 53
partitions, and run.sh did not yet stop at the first partition found not
equivalent, so it went on through the rest. ``cpd_aw_block_reset`` took
573 s, most of it in the partitioning. The lnk results come from run.sh with
the lnk proof cut short after its partitioning. They were run before and
after the stop was added, with the same verdicts, and each change took 50 s
to 80 s. The seq results come from ``EQUIV=seq EQUIV_JOBS=1 make equiv``, in
which ``seq_radius_dr_msb`` took 287 s and reached that one partition only.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Change (gold to gate)
     - Result
   * - ``lnk``
     - gbf_lnk with the verified-slot queue of gbf_lnk_port moved onto
       gbf_fifo (``27b5795`` to ``ca497e5``)
     - Not yet run with the current method, only its planted changes. With
       the earlier method (eqy's ``sat`` strategy, then sby k-induction) all
       2497 partitions were proved, 2495 by eqy. ``lnk_vq_empty`` and ``lnk_vq_head[0]`` depend
       on the queue pointers, which changed from two 4-bit pointers to two
       3-bit pointers and a level, and were proved from reset
   * - ``cpd``
     - gbf_cmp_cpd split into gbf_cmp_cpd, gbf_cmp_cpd_issue and
       gbf_cmp_cpd_write (``d94e244`` to ``8335073``)
     - All 372 partitions proved by ``pdr``, none from reset. The proof took
       2106 s of wall time with one eqy job on a shared machine
   * - ``txd_gen``
     - named widths of the transmit delay geometry (``4ef24d6`` to ``f290749``)
     - Proved with the earlier method (2041 partitions, 1x64 build), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``txd``
     - room rule of the issue gate from the event limits (``f290749`` to ``3c41cb5``)
     - Proved with the earlier method (345 partitions, 1x64 build, gbf_txd_tbl and gbf_txd_gen as black boxes), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``scv_map``
     - named widths of the live view coordinate transform (``a72e078`` to ``f2e15b0``)
     - Proved with the earlier method (1615 partitions, 1x64 build), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``scv_plane``
     - voxels of a plane buffer word from the word width (``f2e15b0`` to ``826b35f``)
     - Proved with the earlier method (218 partitions, 1x64 build, gbf_ram_1r1w as a black box), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``rxd``
     - named coefficient, product and aperture widths of gbf_rxd and gbf_rxd_ap (``826b35f`` to ``a6a76c6``)
     - Proved with the earlier method (5976 partitions, 8x8 build, gbf_rxd_ref as a black box, 2489 s), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``txd_margin``
     - room margin of gbf_txd sliced to its width (``54fbde1`` to ``d11b235``)
     - Proved with the earlier method (345 partitions, 1x64 build), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``cpdwrite``
     - named widths of the compounding writer (``0844636`` to ``c4e7e56``)
     - Proved with the earlier method (73 partitions, 19 s), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``cpdengine``
     - named widths, phases and chunk byte fields of the compounding engine (``ff96002`` to ``2ea0088``)
     - Proved with the earlier method (402 partitions, 314 s), every partition by eqy and none
       from reset. Not yet run with the current method
   * - ``seq``
     - widths, fields and limits of gbf_seq, gbf_seq_cfg and gbf_seq_rec
       from the include files (``59317c2`` to ``5c605a8``)
     - All 5214 partitions proved by ``pdr``, none from reset. The proof took
       4107 s of wall time with one eqy job on a shared machine
   * - ``cmp_issue``
     - brick, chunk and queue widths and the open order limits of
       gbf_cmp_cpd_issue from the include files (``85e9206`` to ``7305b7d``)
     - All 73 partitions proved by ``pdr``, none from reset (197 s)
   * - ``cmp_mrg``
     - record fields, widths and operators of gbf_cmp_mrg from the include
       files (``85e9206`` to ``7305b7d``)
     - All 68 partitions proved by ``pdr``, none from reset (80 s)
   * - ``cmp``
     - widths, header fields and input FIFO entry fields of gbf_cmp,
       gbf_cmp_in, gbf_cmp_wr and gbf_cmp_axi from the include files
       (``85e9206`` to ``7305b7d``)
     - All 229 partitions proved by ``pdr``, none from reset (342 s)

The earlier method tried eqy's ``sat`` strategy before sby k-induction, so
every partition of the proofs above that ``sat`` proved rests on ``sat``
alone, and that strategy passed the planted change ``lnk_slot_erase``. Their
.eqy files now name the ``pdr`` strategy only, so the next ``make equiv``
proves them with the current method.

With the earlier method the seq proof was stopped after 15 minutes in the
multiply partition ``u_cfg.seq_radius_step.0``, where eqy's ``sat`` strategy,
which had no time limit, ran on the product of ``cfg_nappes - 1`` and
``cfg_dr``. The ``pdr`` strategy proves that partition in 1 s, so seq.eqy keeps
eqy's default partitioning and needs no strategy of its own for the
multiplier. The longest seq partitions are the read ports of the behavioural
table RAMs, at 13 s to 26 s each.

The match rules of cpd.eqy map a gold ``cpd_*`` name that the gate's top does
not have to the same name under ``u_issue`` or ``u_write``, and the macros of
the chunk buffer to their place under ``u_write``. cpd.eqy turns off the
buffers that eqy inserts on matched nets (``insbuf off``), because with them
eqy stops on conflicting matches of the clock of the moved macros.

The three memory writer proofs cover the named-width sweep of gbf_cmp,
gbf_cmp_in, gbf_cmp_wr, gbf_cmp_axi, gbf_cmp_mrg and gbf_cmp_cpd_issue, with
the gold taken from the commit before the sweep. cmp_issue and cmp_mrg read
one module each, so every input of the module is free. cmp reads gbf_cmp with
gbf_cmp_cpd as a black box, because the other files of the compounding engine
did not change, and the macros of the input FIFO and of the slot buffer are
black boxes too. Each proof has a planted change of a swept constant
(``cmp_base_last_step``, ``cmp_issue_rec_offset`` and
``cmp_mrg_identity_op``).

The lnk proof covers the one port of the 64-channel build. The same commit
also tied the new FIFO clear input low in gbf_scv, which no proof covers.

Cover points
------------

Each cover point is a labelled cover property (``cp_<name>``) in a checker of
dv/checkers/ that is bound into every build, and dv/cover_points.list lists
them all. Verilator records them with ``--coverage-user``. A point is hit when
the merged coverage of the regression records it at least once, in any
instance of its checker. The cover properties change no test's verdict.

The column "Hit by" names tests whose coverage data recorded the point, from
the runs named in the note below the table or, for the points those runs
missed, from the full ``make coverage`` of this revision, in which every point
was hit. A point that no test hits is listed in dv/known_issues.list as
``cover:<label>`` with its reason.

.. list-table::
   :header-rows: 1

   * - Point
     - Checker
     - Hit by
   * - ``cp_lnk_crc_first``: CRC failure record for the first frame of an event
     - gbf_lnk_chk
     - ``lnk_edge_faults_*``, ``link_edges_1x64``
   * - ``cp_lnk_crc_middle``: CRC failure record for a middle frame of an event
     - gbf_lnk_chk
     - ``faults_1x64``, ``lnk_after_reads_16x16``, ``lnk_after_reads_1x64`` and 4 more
   * - ``cp_lnk_crc_last``: CRC failure record for the last frame of an event
     - gbf_lnk_chk
     - ``faults_1x64``, ``lnk_faults_16x16``, ``lnk_faults_1x64``
   * - ``cp_lnk_malformed_first``: malformed frame record for the first frame of an event
     - gbf_lnk_chk
     - ``lnk_edge_faults_*``, ``link_edges_1x64``
   * - ``cp_lnk_malformed_middle``: malformed frame record for a middle frame of an event
     - gbf_lnk_chk
     - ``faults_1x64``, ``lnk_after_reads_16x16``, ``lnk_after_reads_1x64`` and 5 more
   * - ``cp_lnk_malformed_last``: malformed frame record for the last frame of an event
     - gbf_lnk_chk
     - ``lnk_edge_faults_*``, ``link_edges_1x64``
   * - ``cp_lnk_length_first``: wrong length record for the first frame of an event
     - gbf_lnk_chk
     - ``lnk_random_16x16``
   * - ``cp_lnk_length_middle``: wrong length record for a middle frame of an event
     - gbf_lnk_chk
     - ``lnk_faults_16x16``, ``lnk_faults_1x64``, ``lnk_random_16x16`` and 3 more
   * - ``cp_lnk_length_last``: wrong length record for the last frame of an event
     - gbf_lnk_chk
     - ``lnk_edge_faults_*``
   * - ``cp_lnk_gap_first``: sequence gap record for the first frame of an event
     - gbf_lnk_chk
     - ``lnk_edge_faults_*``, ``link_edges_1x64``
   * - ``cp_lnk_gap_middle``: sequence gap record for a middle frame of an event
     - gbf_lnk_chk
     - ``faults_1x64``, ``lnk_after_reads_16x16``, ``lnk_after_reads_1x64`` and 6 more
   * - ``cp_lnk_gap_last``: sequence gap record for the last frame of an event
     - gbf_lnk_chk
     - ``lnk_edge_faults_*``
   * - ``cp_lnk_deadline_first``: missed deadline record for the first frame of an event
     - gbf_lnk_chk
     - ``cpd_retry_exhaust_1x64``, ``faults_1x64``, ``lnk_link_reset_16x16`` and 2 more
   * - ``cp_lnk_deadline_middle``: missed deadline record for a middle frame of an event
     - gbf_lnk_chk
     - ``lnk_after_reads_16x16``, ``lnk_after_reads_1x64``, ``lnk_faults_16x16`` and 7 more
   * - ``cp_lnk_deadline_last``: missed deadline record for the last frame of an event
     - gbf_lnk_chk
     - ``lnk_after_reads_16x16``, ``lnk_after_reads_1x64``, ``lnk_link_reset_16x16`` and 1 more
   * - ``cp_lnk_fifo_full``: port FIFO at its full depth of 32 entries
     - gbf_lnk_chk
     - ``lnk_fifo_full_*``
   * - ``cp_lnk_deadline_erase_last``: deadline erasing the last slot of a port
     - gbf_lnk_chk
     - ``lnk_after_reads_16x16``, ``lnk_after_reads_1x64``, ``lnk_link_reset_16x16`` and 1 more
   * - ``cp_core_reset_in_event``: core reset asserted while an event runs
     - gbf_lnk_chk
     - ``lnk_resets_16x16``, ``lnk_resets_1x64``, ``reset_core_1x64``
   * - ``cp_link_reset_in_traffic``: link reset asserted while a port sends words
     - gbf_lnk_chk
     - ``lnk_link_reset_16x16``, ``lnk_resets_16x16``, ``lnk_resets_1x64``
   * - ``cp_link_word_after_reset``: link word in the first link clock after the link reset
     - gbf_lnk_chk
     - ``lnk_link_reset_16x16``, ``lnk_resets_16x16``, ``lnk_resets_1x64`` and 1 more
   * - ``cp_win_budget_edge``: bank write at the last index of the window budget
     - gbf_win_port_chk
     - ``win_budget``, ``win_commit_lag``, ``win_dbe_overwrite`` and 1 more
   * - ``cp_win_overrun``: window overrun
     - gbf_win_chk
     - ``win_budget``
   * - ``cp_win_dbe_overwrite``: bank word read with a double-bit error, then overwritten
     - gbf_ram_win_checker
     - ``ram_win``, ``ram_win_macro``, ``win_dbe_overwrite``
   * - ``cp_rxd_outwin_near_wide``: index out of window on a line steered past 30 degrees in the near field
     - gbf_rxd_chk
     - ``axi_decerr_1x64``, ``axi_slverr_1x64``, ``compound_1x64`` and 18 more
   * - ``cp_das_all_reasons``: one focal point with elements excluded for every reason
     - gbf_das_chk
     - ``das_dbe_1x64``, ``das_random_1x64``, ``das_random_8x8``
   * - ``cp_fault_wait_lnk``: link record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_wait_win``: window record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_wait_das``: delay-and-sum record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_wait_seq``: sequencer record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_wait_cmp``: memory writer record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_wait_crc``: table CRC record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_wait_hlth``: health record waiting while every other source waits
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_all_requests``: every record source requesting in one clock
     - gbf_reg_fault_chk
     - ``reg_all_sources``
   * - ``cp_fault_full_drop``: fault queue full and dropping a record
     - gbf_reg_fault_chk
     - ``reg_faults``
   * - ``cp_reg_reload_after_dbe``: table written after a double-bit error in it
     - gbf_reg_fault_chk
     - ``tbl_dbe_*_1x64``
   * - ``cp_core_access_after_reset``: host request in the first clock after a core reset
     - gbf_reg_chk
     - ``axi_decerr_1x64``, ``axi_slverr_1x64``, ``compound_1x64`` and 18 more
   * - ``cp_cmp_bursts_16``: 16 AXI4 write bursts outstanding
     - gbf_cmp_axi_chk
     - ``axi_writes_1x64``
   * - ``cp_cmp_write_hit``: chunk write held back by a write of its block still in flight
     - gbf_cmp_axi_chk
     - ``cmp_abort_retry``, ``cmp_backpressure``
   * - ``cp_cmp_rmw_hit``: compound record chunk opened right after the write of its block ended
     - gbf_cmp_chk
     - ``cmp_abort_at_rlast``, ``cmp_last_group_fails``, ``cmp_retries``
   * - ``cp_cmp_read_slverr``: SLVERR on a read
     - gbf_cmp_chk
     - ``cmp_slverr_mid_rmw``, ``cmp_slverr_middle_pass``
   * - ``cp_cmp_read_decerr``: DECERR on a read
     - gbf_cmp_chk
     - ``cpd_rd_decerr_1x64``
   * - ``cp_cmp_write_slverr_rmw``: SLVERR on a write while compound chunks are open
     - gbf_cmp_chk
     - ``cmp_abort_wdata``, ``cmp_slverr_middle_pass``, ``cpd_slverr_rmw_1x64``
   * - ``cp_cmp_write_decerr_rmw``: DECERR on a write while compound chunks are open
     - gbf_cmp_chk
     - ``cpd_decerr_rmw_1x64``
   * - ``cp_cpd_avg_one``: compound volume, average without the brightest, one origin
     - gbf_cmp_chk
     - ``cmp_operators``, ``cpd_single_avg_1x64``
   * - ``cp_cpd_avg_five``: compound volume, average without the brightest, five origins
     - gbf_cmp_chk
     - ``cmp_retries``, ``compound_busy_1x64``, ``cpd_decerr_rmw_1x64`` and 1 more
   * - ``cp_cpd_max_one``: compound volume, maximum, one origin
     - gbf_cmp_chk
     - ``cpd_single_max_1x64``
   * - ``cp_cpd_max_five``: compound volume, maximum, five origins
     - gbf_cmp_chk
     - ``cmp_retries``
   * - ``cp_cpd_min_one``: compound volume, minimum, one origin
     - gbf_cmp_chk
     - ``cpd_single_min_1x64``
   * - ``cp_cpd_min_five``: compound volume, minimum, five origins
     - gbf_cmp_chk
     - ``cmp_retries``
   * - ``cp_seq_retry_success``: retried event that completes
     - gbf_seq_chk
     - ``faults_1x64``, ``seq_compound``, ``seq_retry``
   * - ``cp_seq_retry_exhausted``: line group invalid after its retries
     - gbf_seq_chk
     - ``cpd_retry_exhaust_1x64``, ``faults_1x64``, ``lv_dropped_8x8`` and 2 more
   * - ``cp_seq_zone_2x2``: zone volume on the 2x2 grid
     - gbf_seq_chk
     - ``seq_compound``, ``seq_config``, ``zone_8x8``
   * - ``cp_seq_zone_4x4``: zone volume on the 4x4 grid
     - gbf_seq_chk
     - ``seq_config``, ``zone_4x4_8x8``
   * - ``cp_seq_zone_8x8``: zone volume on the 8x8 grid
     - gbf_seq_chk
     - ``seq_config``, ``zone_8x8z_8x8``
   * - ``cp_hlth_mask_at_start``: health mask set at an event boundary
     - gbf_hlth_chk
     - ``hlth_clear_1x64``, ``hlth_clear_8x8``, ``hlth_collide_1x64`` and 6 more
   * - ``cp_scv_drop_volume``: live view dropping a volume
     - gbf_scv_chk
     - ``lv_dropped_8x8``, ``scv_drop_8x8``
   * - ``cp_scv_tready_low_row``: TREADY low for a whole row of 512 pixels with a pixel waiting
     - gbf_scv_chk
     - ``lv_dropped_8x8``

The coverage data comes from 73 unit tests and 20 top-level tests. The
unit tests are every ``reg_*``, ``cmp_*`` and ``lnk_*`` test except the
1024-channel ones, ``ram_win``, ``ram_win_macro``, ``win_budget``,
``win_erasure_map``, ``win_dbe_overwrite``, ``win_commit_lag``,
``win_random``, ``win_reset``, ``rxd_nearfield_1x64``,
``rxd_nearfield_16x16``, ``rxd_random_1x64``, ``rxd_random_16x16``,
``rxd_reset_8x8``, ``das_random_1x64``, ``das_dbe_1x64``, ``das_random_8x8``,
every ``hlth_*_1x64`` unit test, ``seq_siri``, ``seq_retry``, ``seq_dbe``,
``seq_axi``, ``seq_compound``, ``seq_config`` and the four ``scv_*_8x8`` tests
of the behavioural build. The top-level tests are ``faults_1x64``,
``axi_slverr_1x64``, ``axi_decerr_1x64``, ``cpd_slverr_rmw_1x64``,
``cpd_decerr_rmw_1x64``, ``cpd_retry_exhaust_1x64``, ``reset_core_1x64``,
``reset_link_1x64``, ``compound_1x64``, ``nearfield_wide_1x64``,
``compound_busy_1x64``, ``cpd_single_avg_1x64``, ``zone_8x8``,
``zone_4x4_8x8``, ``zone_8x8z_8x8``, ``cpd_avg_8x8``, ``cpd_max_8x8``,
``cpd_min_8x8``, ``hlth_clear_8x8`` and ``lv_dropped_8x8``. The data of the
other top-level tests, among them the ``GBF_TB_INJECT`` tests and the other
live view tests, was not used for this column. The top-level data of
``cp_lnk_fifo_full``, ``cp_win_dbe_overwrite`` and ``cp_cmp_rmw_hit`` is not
counted, because it was recorded with an earlier form of those points.

The formal cover task ``reg.cover`` reaches every record source requesting in
one clock and a link record waiting while every other source waits, which no
simulation hits.
