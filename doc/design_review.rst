Design review
=============

The plan was reviewed twice before design work, by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. Every finding below was fixed in the plan and the specification,
or is listed with the reason it is not fixed yet. Rows C1 to C30 are faults
found later in the design itself, each with its failing case. The last column
names the test that covers it. A row whose test is not written yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 28 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With the CRC checked on the core side, all 130 words of a frame cross
       the port FIFO in 128 core clocks, so the FIFO grows by two words per
       frame and overflows after about 16 frames.
     - serious
     - The link side parses the header, checks the CRC and strips header and
       trailer. Only payload crosses, with the header fields on the first
       word and the verdict on the last.
     - ``lnk_full_rate_1x64``, ``lnk_full_rate_16x16`` (487 frames per port at 340 and 320 MHz, no erasure, FIFO high-water mark 14 words)
   * - R2
     - A silent port (the only port of a 1x64 build, or every port during a
       link reset) is never behind another port, so nothing is erased, the
       commit pointer stops and the engine hangs without a record.
     - serious
     - Every frame has an absolute deadline after the trigger. A missed
       deadline erases the slot and writes a record. An event watchdog bounds
       the event.
     - ``lnk_stop_1x64`` (the only port stops at frame 100 and the event completes with its slots erased), ``lnk_link_reset_16x16``, ``reset_link_1x64`` (top level), ``link_edges_1x64`` (the only port of the 1x64 build silent from frame 63 of 75, and in its last frame: the slots are erased at their deadlines and the events complete), ``seq_retry`` (event watchdog)
   * - R3
     - With 16 lines per group the reference row for the next nappe is not
       fetched in time at two entries per clock, so back-to-back nappes use
       the previous row.
     - serious
     - The prefetch reads at least 16 entries per clock, a nappe issues only
       when its row is ready, and the issue budget check includes the row
       fetch.
     - ``rxd_l16_16x16``, ``rxd_l16_32x32`` (worst row wait 0 clocks), ``seq_config`` (issue budget at and one past the boundary), ``config_reject_1x64``
   * - R4
     - A header whose first sample index has one bit flipped writes its
       payload over samples that pending nappes still need, before the CRC
       failure is known.
     - serious
     - Payload is written only when the header index equals the port's
       expected slot. A failed frame erases the expected slot.
     - ``lnk_bad_index_16x16`` (first sample index with bit 8 flipped: nothing written, slot erased), ``faults_1x64``, ``link_edges_1x64`` (the flipped index in the first, a middle and the last frame of an event, top level)
   * - R5
     - A double-bit error in a table entry fails every retry of every event
       and floods the fault queue, and the host cannot reload while the
       engine runs.
     - serious
     - A table double-bit error aborts the volume, stops the engine and
       raises an interrupt. Single-bit errors are corrected and written back.
     - ``seq_dbe`` (abort, stop, interrupt, reload and restart), ``reg_faults`` (one record per table), ``tbl_ram`` and ``rxd_tbl_error_8x8`` (correction and write-back), ``tbl_dbe_apod_1x64`` to ``tbl_dbe_event_1x64`` (top level, one per table: one record within 64 clocks of the read, the stop and the interrupt, a reload, a restart and the next two volumes bit for bit), ``tbl_dbe_fetch_1x64`` (an event entry corrupted while its volume runs: the volume ends at that fetch with one event table record, and the line group that the corrupted entry names is not read)
   * - R6
     - Window double-bit errors reported at event end, and AXI errors
       reported after the drain, miss the 64-clock record bound.
     - serious
     - Every record is queued at detection. Window double-bit errors are
       recorded at the first error of each bank in an event.
     - ``faults_1x64`` (every record within 64 clocks, measured), ``das_dbe_1x64``, ``seq_retry`` (lost-trigger record), ``reg_faults`` (queue grant), ``cmp_slverr``, ``win_dbe_1x64`` (window double-bit records within 64 clocks of the read, at the top level), ``axi_decerr_1x64``, ``cpd_slverr_rmw_1x64``, ``cpd_decerr_rmw_1x64``, ``cpd_rd_slverr_1x64``, ``cpd_rd_decerr_1x64`` (AXI records for a write and for a read in mid read-modify-write), ``link_edges_1x64`` (link records for faults in the first and last frames)
   * - R7
     - With 128 lines and a step of 16.5 samples both budget checks pass, but
       commit moves in whole frames and the leading port overruns the window.
     - moderate
     - The window budget reserves two frames:
       ``SPAN + step + 32 + skew + 8 <= D``.
     - ``win_budget`` (the 128-line, 16.5-sample case at the boundary without overrun, then a forced overrun), ``seq_config`` (window budget at and one past the boundary), ``config_reject_1x64``
   * - R8
     - A 512 x 24 bank does not map onto the platform's macros, and with D as
       a register two samples 512 apart would share an address.
     - moderate
     - D is a build parameter. A bank maps to fakeregfile 128x64 macros with
       two samples per row, each written into its half of the row through the
       write mask.
     - ``win_1x64_d256`` to ``win_16x16_d1024`` (depth sweep),
       ``ram_win_macro`` (the macro mapping with half-row writes), ``make
       synth`` (2,048 window macros in the 1024-channel gbf_win)
   * - R9
     - The deepest nappes issue when the last sample commits, and elements
       whose index lies past the last sample add stale bank contents.
     - serious
     - Indices past the event's last sample are out of window.
     - ``rxd_deep_1x64``, ``rxd_deep_16x16`` (indices past the last sample flagged out of window)
   * - S1
     - With a Hann apodization and F = 2, about 100 central elements are
       included at 5 mm. Renormalizing by the element count makes the near
       field about 10.6 dB brighter than the far field, and a lost port
       changes the gain by its position.
     - serious
     - The renormalization uses the sum of the included apodization weights
       and a normalized reciprocal ROM.
     - ``das_random_1x64``, ``das_hann_32x32`` (Hann near field, 0.006 dB against 10.76 dB by count), ``model_selfcheck``, ``model_snr_target`` (SNR per class of focal point, near field included)
   * - S2
     - A port silent for one event gives its 64 channels zero energy and no
       toggling bits, so the health check masks them for good. Frames that
       fail the CRC also feed the statistics.
     - serious
     - A port's channels are not checked in an event with an erased slot or
       an incomplete statistics window, and only verified frames count. The
       health unit holds each frame's statistics in a partial RAM per slot
       parity and folds them in only at the frame's verified verdict, and it
       checks a port only when every window slot was verified in a completed
       event.
     - ``hlth_crc_1x64``, ``hlth_crc_16x16`` (saturated frames that fail
       their CRC before, after and inside the window), ``hlth_erased_1x64``,
       ``hlth_erased_16x16`` (an erased window slot, a silent port, a window
       past the event's last slot, a burst of 33 and a run of 64 erased slots
       below the window), and at the top level ``hlth_short_fault_8x16`` (a
       port silent in one event and a lost frame in another, nothing masked)
       and ``hlth_crc_8x16`` (saturated frames with a bad CRC, no channel
       masked)
   * - S3
     - The host writes a new log gain, a volume boundary copies the shadow
       set, then the host writes the new offset, so a whole volume uses a
       mismatched pair.
     - serious
     - A commit bit. The shadow set is copied only when it is set, and shadow
       writes are refused while it is pending.
     - ``reg_commit`` (the gain, boundary, offset sequence, and a ``COMMIT`` write in the clock of the copy)
   * - S4
     - A late port loses frame j. The header of frame j + 1 arrives before
       the deadline of j, so it is not written, but its good trailer arrives
       after the deadline, when j + 1 is expected, and the stale slot is
       verified.
     - serious
     - Whether a frame is written is latched at its header. A frame that was
       not written is never verified, and its slot is erased.
     - ``lnk_late_16x16`` (the late port with a lost frame: slot j + 1 is erased, never verified)
   * - S5
     - A line group that fails all its retries leaves old lines in the plane
       buffer, and the live view shows them as current, at the wrong scale
       after a depth change.
     - moderate
     - A valid bit per line in each plane buffer, cleared at volume start,
       set for the lines of a group's tile when the group becomes valid in
       the volume header. The converter reads an invalid line as zero, and
       the bits pass to the converter with the buffer and the volume's own
       geometry.
     - ``scv_stream_8x8``, ``scv_stream_1x64`` (the third volume changes the depth and its group on the azimuth plane fails every retry, in the buffer that the first volume filled: its lines are checked as zero pixel by pixel), ``scv_invalid_group_8x8`` (top level)
   * - S6
     - With an erasure map of one bit per slot modulo D/16, a new frame
       clears the erasure bit of the slot it replaces while a pending nappe
       still reads that slot's corrupt samples.
     - serious
     - The erasure map is indexed by the slot modulo 2D/16.
     - ``win_erasure_map`` (the D = 512 case on port 3)
   * - C1
     - In a compound volume, an event that is not aborted but whose last
       voxels never reach the memory writer leaves its record chunk open. The
       merge waits for those voxels while the next event's voxels queue behind
       them, the table never empties and the header is never written. The
       single-pass path had a 4,096-clock give-up on the same wait.
     - serious
     - An event also ends at the first voxel of a later event, because
       voxels arrive in event order, and its open chunks are then dropped as
       for an abort. The volume ends when ``seq_vol_end`` has come and every
       started event has ended at its last voxel, its abort or a later
       voxel. The give-up timer is removed. The last event of a volume has
       no later event, so its last voxel or its abort must still come.
     - ``cmp_lost_voxels`` (hangs before the fix), ``cmp_last_group_fails``, ``cmp_slverr_middle_pass`` (both end and the next volume matches bit for bit)
   * - C2
     - The first and middle compounding passes take about 0.8 voxel per
       clock, because every voxel reads and writes its beat of the chunk
       buffer and the W beats and R beats share those ports.
     - moderate
     - The merge holds the beat of four records in a register, reads it once
       and writes it once per four voxels, and goes ahead of W and R beats
       on the buffer ports.
     - ``cmp_rate`` (1.0000 voxel per clock in the first and middle passes
       and 0.9964 in the last pass after its first voxel, with one read ID
       as in C16)
   * - C3
     - On focal points with part of the aperture included, the included
       weight was cut to 10 bits before the reciprocal ROM. The gain error
       alone held the beamformed SNR of these points near the 60 dB target,
       at about 61 dB (1x64) and 60 dB (16x16) in ``model_snr_target``.
     - moderate
     - The gain takes the 16-bit mantissa of the included weight and refines
       the ROM value with one Newton-Raphson step, so the reciprocal is
       within ``2^-15`` of exact and the ROM is unchanged.
     - ``model_snr_target`` (renormalized focal points of 1x64 and 16x16), ``das_random_1x64``, ``das_random_8x8``, ``das_random_16x16`` (bit-exact gain against the specification)
   * - C4
     - A focal point in which many banks read their first uncorrectable word
       queued one record per bank, and a bank whose first error came while
       that batch waited was recorded only at its next error. With up to
       N_CH banks, or with records of several units in one clock, a record
       could wait well past 64 clocks.
     - serious
     - Each unit bounds its own backlog. The delay-and-sum unit merges the
       banks that come while a record waits into the next record, which
       carries the first bank, its nappe and a count. gbf_reg serves table
       double-bit records first and the link unit in every other clock, and
       doc/design.rst gives the worst case of every source (51 clocks at
       most). Checker assertions bound every grant and every unit's backlog.
     - ``das_dbe_1x64``, ``das_random_8x8``, ``das_random_16x16`` (merged
       records and their counts, every bank failing in one focal point),
       ``reg_faults`` (grant bounds with every source offering),
       ``seq_retry`` (records taken slowly), and the assertions of
       ``gbf_reg_chk``, ``gbf_das_chk``, ``gbf_seq_chk`` and ``gbf_lnk_chk``
       in every test that binds them
   * - C5
     - A record could be dropped without a count: by the sequencer's
       four-entry buffer when triggers came in nearly every clock, and by a
       link port when a second fault came while its record waited. The
       overflow count in ``FAULT_STATUS`` also mixed in losses that were not
       queue overflows.
     - moderate
     - Every loss is counted in ``REC_LOST_LNK``, ``REC_LOST_SEQ`` or
       ``REC_LOST_REG``, ``REC_MERGED_DAS`` counts merged banks,
       ``REC_LOST_TOTAL`` adds the losses, and ``FAULT_STATUS`` bits 31:16
       count exactly the records dropped at a full queue. The sequencer's
       engine holds its state while its record queue is full, so its own
       records are never lost.
     - ``seq_retry`` (a trigger in every clock, records counted lost),
       ``reg_faults`` (overflow and total counts), ``lnk_faults_1x64``,
       ``lnk_random_16x16`` (missing records equal the count),
       ``queue_full_1x64`` (top level, 48 link records of which the 16 that
       reach the full queue are counted in ``FAULT_STATUS`` and
       ``REC_LOST_TOTAL``)
   * - C6
     - The configuration check accepted a compound operator of 3, an
       ``ENV_SHIFT`` above 10, zero timeouts, volume addresses that are not
       multiples of 256 and plane indices outside the line grid.
     - moderate
     - The range check tests every field that has invalid values, and
       doc/interface.rst lists them.
     - ``seq_config`` (each field at its limit and one past),
       ``config_rules_1x64``, ``config_fields_1x64`` (top level, every field
       one past its limit)
   * - C7
     - When several table copies or reference lanes corrected a word in the
       same clock, ``TBL_SBE_COUNT`` counted one. A corrected apodization
       word was written back only in a clock without a link word, which can
       be after the event.
     - moderate
     - Units with several copies or lanes give a count per clock. The table
       RAM wrapper writes back at the next read of the held word and serves
       that read from the corrected word, so an apodization word is written
       back within eight clocks while its port streams.
     - ``wgt_16x16``, ``wgt_1x64`` (two lanes of every port in one clock,
       write-back while frames stream back to back), ``rxd_tbl_error_8x8``
       (two lanes in one clock), ``reg_faults`` (counts added),
       ``tbl_ram`` (write-back at a read of the word)
   * - C8
     - A group of one or two lines issues its nappe before the next reference
       row is fetched, so a nappe takes ``QUAD / 16 + 7 - L`` clocks, more
       than the issue check allowed.
     - moderate
     - The issue check is ``2 max(L + 4, QUAD / 16 + 4, QUAD / 16 + 7 - L)
       <= STEP``, so such settings are rejected.
     - ``seq_config``, ``seq_config_8x8`` (one and two lines at the limit
       and one below)
   * - C9
     - A line group listed twice in a SIRI event list succeeded once, and its
       later event then failed every retry. The volume header marked the group
       invalid, but the live view had set the line valid bits at the first
       success and never cleared them, so stale samples were drawn. The bits
       were also taken from the header bit of the group in
       ``seq_evt_brick``, which still names the previous event's group when
       every attempt loses its trigger.
     - moderate
     - The scan converter compares every header bit with its value in the
       previous clock, finds the group that changed, and sets or clears the
       lines of that group's tile as recorded at the start of its event.
     - ``scv_cleared_8x8``, ``scv_cleared_1x64`` (second event failing with
       triggers, without triggers, and succeeding)
   * - C10
     - ``REC_LOST_TOTAL`` left out the health records dropped in the health
       unit, so software reading only the total missed them.
     - minor
     - The register file counts the health unit's drops since reset and adds
       them to the total, in two pipeline steps of two additions each.
     - ``reg_faults`` (random drop counts and saturation against the sum of
       the counts driven), ``hlth_lost_1x64`` (drop count against the
       dropped records)
   * - C11
     - When the deepest nappe ends before the event's last sample, the last
       window read comes before the last frames. The link ports closed the
       event with the window, so those good frames were counted in
       ``LINK_DROPPED`` (80 of 672 in ``nearfield_wide_1x64``) and the
       deadlines after the read neither erased nor counted late slots.
     - moderate
     - A port handles an event's frames until the next trigger, or until the
       event fails or is aborted. After the last window read it still
       verifies, erases, counts and records, but it no longer writes into the
       window or gives slot outcomes. Erasures are counted where they are
       decided. The next transmit request waits ``8 SAMPLES + SKEW`` clocks
       after the trigger, so the last deadline comes before the next trigger.
     - ``lnk_after_reads_1x64``, ``lnk_after_reads_16x16`` (faults, a stopped
       port and deadlines after the read, frames of the old event across the
       next trigger, an aborted event), ``nearfield_wide_1x64`` and
       ``scv_depth_change_8x8`` (link counters against the model)
   * - C12
     - A ``START`` with ``EVENTS`` above 256 walked the event table past the
       loaded entries. Words that were never written read as double-bit
       errors, so the engine stopped on a table fault and wrote table records
       in place of the configuration record.
     - moderate
     - The configuration check reads the event and group tables only when
       every field is valid. Otherwise it reports the range error with no
       table read, and the zones bit stays clear.
     - ``seq_unloaded`` (double-bit errors planted past the loaded entries,
       ``EVENTS`` of 0, 257, 300 and 511), ``config_events_1x64`` (top level,
       only two event entries ever written), ``config_unread_1x64`` (top
       level, ``EVENTS = 256`` with a field out of range and groups that fail
       the group sizes or the zones, and the engine stopped once 12 clocks
       have passed)
   * - C13
     - A compounding event that a later event's voxel ended dropped its open
       chunks with no fault record, although that can happen only when
       voxels were lost.
     - moderate
     - The compounding engine writes a voxels-lost record (type 0x42) with
       the number of chunks dropped. A record that comes while another waits
       is merged into it, so none is lost.
     - ``cmp_lost_voxel_record`` (losses in every pass, at chunk boundaries
       and in three events in a row with the record port held)
   * - C14
     - ``m_axis_tlast`` came from the head entry of the live view output
       FIFO, which is not reset, so it was unknown in every clock after a
       reset until the first pixel was written. A netlist started from
       unknown values showed it on all six reset releases of the test.
     - minor
     - ``m_axis_tlast`` is gated by ``m_axis_tvalid``.
     - ``make gate`` (the reset check from unknown values)
   * - C15
     - When the compounding engine saw the first AXI error of a volume,
       gbf_cmp_axi neither wrote a record, which is correct, nor raised its
       own error flag, so a complete chunk waiting for its AW would still have
       been written. In a compound volume gbf_cmp_axi holds only the header,
       so no such write was seen at the ports of gbf_cmp.
     - minor
     - gbf_cmp_axi kills every waiting chunk but the header from the clock in
       which the compounding engine's flag rises, and raises its own flag in
       the next clock without a record.
     - ``cmp_axi_cpd_error`` (fails before the fix with an AW presented after
       the error), ``make formal`` (``cmp.chunk``, no AW but the header's
       after either flag), ``cmp_read_error_queued``
   * - C16
     - Every compounding read carried its table entry as ``arid``, so a
       memory that interleaves the R beats of different IDs completed the
       second chunk's read of a middle pass late. The merge, which takes
       chunks in voxel order, stalled with a voxel offered for 11 to 52
       clocks on 7 of seeds 1 to 16.
     - moderate
     - Every compounding read carries ``arid`` 0, so AXI returns the reads in
       order and without interleaving. A 16-entry read queue holds the table
       entry of each accepted read, and the R beats fill the entry at its
       head. Writes keep the entry as ``awid``.
     - ``cmp_rate`` (seeds 1 to 16), ``make model`` (``cmp_msg`` with one
       read ID)
   * - C17
     - In zone mode a ``START`` whose line groups failed the zones check (a
       group across a zone boundary or past the grid, or groups whose areas
       did not add up to the grid) cleared ``STATUS.running`` about 14 clocks
       after ``START``, because the tiling scan was skipped. An overlap also
       ended the scan early. Software that polls ``STATUS.running`` could
       not tell from the configuration alone when the checks would end.
     - minor
     - The tiling scan runs over every used group whenever the tables are
       read in zone mode, and a group of height 0 takes four clocks like any
       other. Every rule is still evaluated, so the detail keeps the bit of
       each failing rule. The interface specification gives the exact clock
       ``T`` of every outcome.
     - ``config_zone_time_1x64`` (top level, ``STATUS`` read in clocks
       ``T - 1`` and ``T`` of every rejected ``START``, and the detail bits of
       two, three and four failing rules), ``seq_config`` (stop time within
       its bound)
   * - C18
     - An event that the watchdog, lost ports or an overrun ends while its
       last nappes issue let the retry's request rise three clocks after the
       abort. The retry's start cleared the erasure map of gbf_win while
       reads of the failed event were still in gbf_rxd, so never-written
       slots were read as not erased. On the 1x64 build (D 512, L 8, STEP
       24, SPAN 42, SKEW 255, frame 0 only, ``EVT_TIMEOUT`` swept past the
       last deadline) ``WIN_DBE_COUNT`` reached 544 and ``WIN_SBE_COUNT``
       345, with 29 window double-bit records of the failed events.
     - serious
     - gbf_seq holds the transmit request until ``GBF_RXD_LATENCY +
       GBF_WIN_RD_LATENCY`` clocks after the last issued focal point, on
       every path to a request.
     - ``abort_reads_1x64``, ``stop_reads_1x64`` and
       ``axi_abort_reads_1x64`` (top level, the last of which stops at the
       case of C26 before it reads the window error counts), ``seq_drain``,
       checker rule ``a_txr_after_reads``, ``make formal`` (``seq.prove``,
       ``seq.order``)
   * - C19
     - A control word of a type other than header and trailer outside a
       frame was taken as a stray word and opened nothing. A header with
       type 3 and otherwise right fields left its slot to the deadline
       (record 0x05), and the good frame after it, whose header came before
       that deadline, was erased by a gap (0x04). A lone control word gave no
       record.
     - moderate
     - Outside a frame such a word opens a frame marked malformed, with the
       CRC restarted. It closes at its trailer or at the next header, and its
       verdict erases the expected slot with a malformed record.
     - ``link_ctrl_type_1x64``, ``link_ctrl_type_8x8``,
       ``link_ctrl_edges_1x64``, ``link_ctrl_ports_8x16`` (top level),
       ``lnk_ctrl_type_*``, ``lnk_ctrl_edges_*``, ``lnk_ctrl_random_*``
   * - C20
     - A fall of ``lnk_rst_n`` cleared the read side of the link FIFOs at any
       point of a ``clk`` cycle, through the asynchronous assertion of its
       reset synchronizer. The port's entry registers and valid flop, which
       only ``rst_n`` clears, could take a metastable valid or a mixed
       entry, such as a trailer that closes a frame as good with samples
       missing. The core reset cleared the high-water mark on ``lnk_clk``
       the same way. No simulation without delays shows it.
     - serious
     - Each side of the FIFO takes the other domain's reset through
       ``gbf_rst_cross`` on its own clock. ``lnk_rst_n`` closes the write
       port at once but leaves the pointers to the read side, and the read
       side leaves reset only after it has seen the write side in reset.
       The core reset of the high-water mark enters on ``lnk_clk``.
     - ``make elab`` (part 7 of the reset structure check, faults s07 and
       s08), ``afifo`` (flags and levels move only on their own clock),
       ``reset_link_1x64``
   * - C21
     - The only exception between ``clk`` and ``lnk_clk`` was an
       asynchronous clock group, which removed the Gray pointers, the
       high-water mark and the FIFO memory reads from every timing report.
       Nothing bounded the skew between the bits of a pointer or the time a
       word takes to settle before its pointer is seen.
     - moderate
     - The crossings are bounded by a maximum delay without clock latency
       (syn/README.rst, Constraints), and the layout check accepts and
       reports exactly these exceptions.
     - ``make pnr`` check and its planted faults, ``make synth-units``
       (syn/README.rst)
   * - C22
     - Every port had a maximum delay of 20% of its period, so a net between
       two units could carry 160% of the period and pass both unit layouts.
       Outputs held only 62.5 ps after the edge while the unit that took them
       assumed no change for 156 ps, so its hold repair was optimistic.
     - moderate
     - A net between two units is due at 25% of the period at both ends,
       nets that pass through a unit or leave long logic are due later, and
       every input is taken to change 2% of its period after the edge, as
       every output holds. The layout check reads these shares from the
       constraint file.
     - ``make pnr`` (syn/README.rst, Layout results)
   * - C23
     - A control word of another type in the clock after the last trailer of
       an event opens a malformed frame whose only entry crosses when the
       next header closes it, after the next trigger. The core side takes it
       for a frame of the new event, erases slot 0 with a malformed record
       and drops the good frame 0, where a frame open at a trigger must be
       dropped and counted.
     - moderate
     - A frame that such a word opens sends its first entry alone after
       eight link clocks without a payload word or a close, so the core side
       sees the frame open at the trigger and drops it. A paced port has at
       most six spare link clocks in a frame period, so in dense traffic the
       first entry still goes with a payload word or the close and the word
       costs the FIFO no more than before. The specification gives when a
       frame counts as open at a trigger (Frame handling).
     - ``lnk_ctrl_carry_*``, ``lnk_ctrl_open_*``, ``lnk_ctrl_rate_*`` and
       ``lnk_ctrl_full_*`` (unit), ``link_lone_retry_1x64``,
       ``link_lone_request_1x64``, ``link_lone_request_32x32`` and
       ``link_ctrl_carry_1x64`` (top level), ``make formal`` (``lnk.*``)
   * - C24
     - gbf_top joins the table error flags of gbf_wgt, gbf_txd, gbf_rxd and
       gbf_seq with OR gates before gbf_reg, and the budgets of 25% at both
       ends left those gates no share of the period.
     - minor
     - ``tbl_sbe``, ``tbl_dbe`` and ``tbl_err_addr`` are due at 30% at
       gbf_reg, which leaves the gates 5%.
     - ``make pnr PNR_UNITS=reg``
   * - C25
     - After ``lnk_rst_n`` rises, the write port of the link FIFOs opens only
       after their read side has left reset, two to three ``clk`` edges and
       then two to three ``lnk_clk`` edges later. A frame that starts in the
       first ``lnk_clk`` cycle after the rise pushes its first entry with
       one ``lnk_clk`` edge to spare, so when both synchronizers resolve an
       edge late in the worst phase that entry meets a closed port and the
       frame is lost.
     - minor
     - Not shown. On synchronizer models that let a change within 10% or
       30% of a period before an edge resolve one edge late, no such frame
       is lost. Frames are lost only when every change in the period may
       resolve late, which gives latencies that no synchronizer has. The
       count of edges above was found by reading.
     - ``lnk_rst_release_cdc_1x64`` (passes),
       ``lnk_rst_release_cdc_period_1x64`` (the whole period, fails, listed
       as a known issue)
   * - C26
     - An AXI error that comes within a few clocks of the end of the last
       event of a volume is followed by one more transmit request, which
       the design aborts with no record as part of the aborted volume. The
       specification does not say to which volume such a request belongs.
     - minor
     - Not fixed yet (known issues). The specification must place the
       request, or gbf_seq must make none after the error.
     - ``axi_abort_reads_1x64`` (fails, listed as a known issue)
   * - C27
     - A header of another type that comes while a frame is open, because
       that frame lost its trailer, closes the open frame and opens nothing,
       so its own frame is taken as stray words, its slot goes to the
       deadline and the good frame after it is erased by a gap.
     - minor
     - None. Inside a frame such a word takes the trailer's place, because
       a damaged trailer or a payload word with its control flag set is a
       single fault that lands there, and a frame opened there would cost
       the next good frame. The case needs two faults. The specification
       states the rule (Link frames).
     - ``lnk_ctrl_in_frame_1x64``, ``lnk_ctrl_in_frame_16x16`` (fail on
       this case, listed as known issues)
   * - C28
     - The opening or the close of a frame could be lost to a full port
       FIFO. A first entry with a payload word, or the lone first entry of a
       malformed frame when two entries in a row found the FIFO full,
       reached the core side without an opening. Its close was then dropped
       and counted as an orphan and its slot was erased at the deadline,
       where the specification erases it at once with a wrong-length
       record. A lost close left its frame open on the core side until a
       later first entry closed it, and when the next frame's first entry
       was lost as well, a payload word of that frame was written into the
       open frame's slot before the slot was erased.
     - minor
     - A close that finds no room waits in a register of its own, without
       its payload word and with the wrong-length verdict unless the frame
       is malformed, and goes to the FIFO ahead of every later entry, which
       is refused while it waits. A first entry that finds no room loses its
       payload word, if it has one, and its first flag goes with the frame's
       next entry, or alone after the same wait as a lone first entry. A
       frame of a few words that opens and closes while such a close waits
       still loses its close (known issues).
     - ``lnk_first_full_1x64``, ``lnk_first_full_16x16``,
       ``lnk_last_full_1x64``, ``lnk_last_full_16x16`` (a close that finds
       the FIFO full: a good frame, the FIFO full for longer, a close by the
       next header and a malformed close), ``link_overrate_1x64``,
       ``link_overrate_32x32`` (top level)
   * - C29
     - When ``TRIG_TIMEOUT`` runs out while the sequencer's record queue is
       full, the armed state waits for room to write the lost-trigger
       record, with its timer held at one. The wait passes
       ``TRIG_TIMEOUT``, which checker rule ``a_trigger_wait_ends`` does not
       allow, and a trigger that comes during the wait starts the event,
       where the specification takes a trigger only within ``TRIG_TIMEOUT``
       of the accepted request. A run of ``seq_retry`` with other random
       stimulus (a one-clock ``TRIG_TIMEOUT`` and slowly taken records)
       failed the rule.
     - minor
     - Not fixed yet (known issues). The retry proofs take every record at
       once, so they do not reach the case.
     - none yet
   * - C30
     - The link-side receiver of a port was reset by ``lnk_rst_n`` only, so a
       lone control word that came while ``rst_n`` was low opened a malformed
       frame there. Its first entry met the closed FIFO, was sent again after
       the reset and reached the core side, which dropped the frame at the
       next trigger and counted it in ``LINK_DROPPED``, where the
       specification drops every word during a core reset. No slot was
       erased.
     - minor
     - The receivers take their reset through a ``gbf_rst_cross`` on
       ``lnk_clk`` with ``lnk_rst_n`` on ``arst_n`` and ``rst_n`` on
       ``srst_n``, so they drop every word and keep no frame from the edge
       where the core reset arrives until the edge where it ends.
     - ``lnk_reset_lone_1x64``, ``lnk_reset_lone_count_1x64`` (unit),
       ``link_reset_word_1x64``, ``link_reset_word_32x32`` (top level, with
       ``LINK_FIFO_HWM`` and ``LINK_DROPPED`` at 0 after the reset and after
       a volume)
