Test plan
=========

Every test is listed in dv/tests.list and run by ``make test``. A unit test
checks one unit against a model written in its testbench from the
specification. A top-level test runs gbf_top against the Python reference
model (dv/model/), which generates the host commands, the echoes, the faults
and the expected memory and records from a case file in dv/tests/cases/. Every
SystemVerilog test starts from random initial state, runs with assertions on
and the bound checkers of dv/checkers/, uses a fixed seed and has a cycle
watchdog.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - What they cover
   * - Wrappers
     - ``ram_1r1w``, ``ram_1p``, ``ram_win`` (each also with the macro
       mapping), ``secded``, ``tbl_ram``, ``sync2``, ``rst_sync``, ``afifo``
     - Random traffic with collisions, the window bank's pairing, every
       single-bit and sampled double-bit error, table write-back, the FIFO
       across unrelated clocks with a reset of each side alone
   * - gbf_lnk
     - ``lnk_full_rate_*``, ``lnk_stop_1x64``, ``lnk_resets_*``,
       ``lnk_faults_*``, ``lnk_random_*``, ``lnk_link_reset_16x16``,
       ``lnk_bad_index_16x16``, ``lnk_late_16x16``
     - Full-rate events, a port that stops, link and core resets in traffic,
       CRC, gap, stale, malformed, short and long frames, a corrupted index,
       the late frame after a lost one, record latency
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
       ``rxd_tbl_error_8x8``, ``rxd_reset_8x8``
     - Every index, window flag and aperture flag on 1x64 to 32x32, the near
       field at wide steering, rows fetched back to back at L = 16, indices
       past the last sample, table errors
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
       ``reg_reset`` (and ``_1024`` builds)
     - Register map, SLVERR cases, the commit rule, table CRC, the fault
       queue when full and popped, interrupts, reset in a transaction
   * - gbf_seq
     - ``seq_siri``, ``seq_retry``, ``seq_dbe``, ``seq_axi``,
       ``seq_compound``, ``seq_config`` (and ``_8x8`` builds)
     - Event loop, retries with new IDs, invalid line groups, watchdogs,
       table double-bit stop, configuration checks at the budget boundaries,
       zone tiling, AXI error ending a volume
   * - gbf_cmp
     - ``cmp_volume``, ``cmp_abort_retry``, ``cmp_slverr``, ``cmp_decerr``,
       ``cmp_backpressure``, ``cmp_reset``
     - Brick placement, 256-byte bursts, header order, aborted events and
       retries, AXI errors with the drain and the next volume, backpressure
   * - gbf_cmp compounding
     - ``cmp_operators``, ``cmp_retries`` and one test per case of
       doc/compounding_protocol.rst (``cmp_abort_wdata`` to
       ``cmp_slverr_mid_rmw``)
     - C = 1 to 25 with each operator, retries in any pass, every
       counterexample the protocol models found, SLVERR on a read beat in
       mid read-modify-write
   * - gbf_hlth
     - ``hlth_random``, ``hlth_collide``, ``hlth_thresholds``, ``hlth_crc``,
       ``hlth_erased``, ``hlth_clear``, ``hlth_lost``, ``hlth_reset`` (each
       in ``_1x64`` and ``_16x16`` builds)
     - Statistics and checks against the model, back-to-back updates of one
       partial word, each threshold at its limit and one past it, CRC-failed
       saturated frames, erased and incomplete windows, mask clears, record
       loss, core reset in mid-event with an access in the first clock after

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
     - CRC failure in an event's last frame, sequence gap, stale ID,
       corrupted index, lost trigger with retry, unexpected trigger, each
       record within 64 clocks
   * - ``axi_slverr_1x64``
     - SLVERR midway through a volume, the aborted header, the next volume bit
       for bit
   * - ``busy_1x64``
     - Busy ratio of an event of 128 lines and 400 nappes
   * - ``overrun_1x64``
     - 32 events with 50% AXI backpressure and no overrun
   * - ``config_reject_1x64``
     - Configurations at and just past the issue and window budgets
   * - ``reset_core_1x64``, ``reset_link_1x64``
     - A reset of each clock domain alone in mid-traffic, and an access in
       the first clock after it ends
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
     - The azimuth plane of three-pass compound volumes (the only plane of
       the 1x64 build), also measured with ``m_axis_tready`` held high
   * - ``scv_invalid_group_8x8``
     - The line group that crosses both centre planes loses every trigger in
       the second volume: its lines are zero and the rest of the planes are
       the second volume's
   * - ``scv_depth_change_8x8``
     - ``NAPPES`` and the live view geometry committed while the first volume
       runs: the first volume is drawn at the old scale and the second at the
       new one
   * - ``scv_reset_core_8x8``
     - A core reset in the middle of the second plane, an ``LV_STATUS`` read
       and ``m_axis_tready`` high in the first clock after it, then the run
       again from its first plane

Reference model tests
---------------------

``model_selfcheck`` checks the model's primitives and the renormalization
case. ``model_index_target`` measures the share of steering-based indices
within one sample of the exact index. ``model_snr_target`` measures the
beamformed SNR and the log accuracy against the exact arithmetic.
``model_health_check`` checks the health statistics and every check limit.
``model_scv_target`` measures the share of live view pixels within one code
of the double-precision conversion. ``model_cases`` generates every case. ``sw_regs_header`` checks that
sw/gbf_regs.h matches the register include file.

Planned tests
-------------

These tests are not written yet, because the parts they check are not built.

.. list-table::
   :header-rows: 1

   * - Planned test
     - Case
   * - ``top_table_dbe_reload``
     - A double-bit error in a table at the top level: one record, the stop
       and the interrupt, a reload, and the next volume bit for bit.
