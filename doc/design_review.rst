==============================
Epicenter-L0CALO Design Review
==============================

Before design work the architecture was checked against concrete cases worked through it from the
requirements alone, and only faults that a case could show were kept. A second reading of the
architecture against the requirements added two more cases. The table below keeps each finding with
its failing case, its severity, the fix taken into the design and the test or run that covers it.

1. Findings
===========

The findings of both readings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Orbit length 3564 is 12 more than a multiple of 32. With slots indexed by BX modulo 32, BX 0
       of the next orbit lands in the slot of BX 3552 before that crossing is released, and the
       epoch ring aliases the same way around a commit at BX 0.
     - High
     - Slots and the epoch ring are indexed by a free-running crossing sequence number. The slot
       tag holds the full BX ID, and a read passes only on an exact match.
     - ``test_lane_path.py::long_orbit_wraps``, ``test_lane_path.py::short_orbit``,
       ``test_commit.py::commit_ring_across_wrap`` and ``commit_ring_full_depth`` (commit at BX 0
       with ALIGN - H_LEFT of 19 and 31)
   * - 2
     - A header with a bit error reads BX 100 while crossing 100 waits in the buffer. Its payload
       overwrites the pending slot, and the CRC fails only after the release has read mixed rows.
     - High
     - The slot is invalidated when a header is accepted, before any payload is written. The BX
       latency check also refuses such a header.
     - ``test_lane_path.py::header_points_at_pending_slot``,
       ``dv/unit/lane_rx::refused_headers_write_nothing``
   * - 3
     - One failover latch per lane, set at the left halo point, moves crossings still waiting for
       the main release onto a spare that holds nothing for them, so up to sixteen good crossings
       are zeroed.
     - High
     - Each read point keeps its own latch per logical lane, set by its own check, for the lanes
       whose data it uses.
     - Bound checker ``epc_align_failover_checker`` (latch set, clear, one latch per point) in every
       top-level test. ``test_failover.py::link_dies_mid_run`` (ALIGN - H_LEFT of 19, every crossing
       still in the buffer when the halo points switch keeps its primary data)
   * - 4
     - A chip relays the corner tower from its right neighbour in its down halo. When that tower
       came from a lane flagged degraded two chips away, the relay dropped the flag.
     - High
     - A halo frame's degraded bit is the OR of its source lanes' failed checks and their received
       degraded bits.
     - ``test_lane_path.py::lane_errors`` (CRC error and sender's degraded bit on logical lane 17,
       checked on the down halo frame), ``test_chain.py::crc_error_two_chips_away`` (CRC errors on
       D's column 0 with a shower on the relayed corner, degraded on C's down halo, the maxima of A,
       B, C and the HCAL chip and both selector lanes)
   * - 5
     - A front end whose BCR offset is one too high sends every frame one crossing early. The frame
       lands in the next crossing's slot and passes every check, so one column runs a crossing
       behind without a flag.
     - Medium
     - Each physical lane has an expected latency. A header must carry the BX ID of its arrival
       time minus that latency, otherwise it is counted and dropped.
     - ``test_lane_path.py::bx_mismatch`` (a lane one BX ahead, and a lane whose latency moves by a
       crossing and back), ``dv/unit/lane_rx::bx_latency_check``
   * - 6
     - The ECAL maxima lane has one lane ID but feeds both the HCAL chip and the selector. With
       erase on, a pion's ECAL cluster reaches the HCAL chip with ET 0.
     - High
     - In ECAL mode the candidate lane carries a second maxima frame, taken before erase, with its
       own lane ID and frame type 7.
     - ``test_cluster_path.py::pid_lut_and_erase`` checks the erased maxima lane and the unerased
       candidate lane, ``test_chain.py::erase_keeps_hcal_input`` (erased maxima at the selector
       pins, unerased maxima at the HCAL chip pins, ECAL energy added to the hadrons' HCAL maxima)
   * - 7
     - In 3x3 mode a saturated center forces the sum to 1023, and the fraction test
       ``255 x 64 >= 32 x 1023`` then fails, so the highest showers are lost.
     - High
     - The fraction test uses the unsaturated 12-bit sum and a saturated center always passes.
       Saturation applies only to the reported ET.
     - ``test_cluster_path.py::saturated_center_fractions_0_32``,
       ``saturated_center_fractions_1_63``, ``equal_maxima_and_saturation``,
       ``dv/unit/cluster::saturated_towers``
   * - 8
     - A crossing with a hadron, a photon and an electron above threshold cannot be sent with two
       selector type slots.
     - Medium
     - Three type slots. Slots 0 and 1 go on the candidate lane and slot 2 on the maxima lane.
     - ``test_selector.py::three_types_above_count`` (a hadron from an HCAL source, a photon and an
       electron in every crossing, each with more than COUNT inputs above MIN_ET),
       ``dv/unit/topn::types_per_slot``
   * - 9
     - The latest lane's last payload word arrives at phase 5 and waits nine cycles for a release
       at phase 0 that whole-crossing delays cannot move, which breaks the 40-cycle budget.
     - High
     - A release-phase register rotates the read schedule, and the budget books the CRC word, the
       receiver and the release spread.
     - ``test_latency.py::latency_at_phase``, ``hcal_latency_at_phase`` and
       ``latency_in_selector_mode`` at every arrival phase 0 to 9 (38 cycles),
       ``test_cluster_path.py::latency_ecal``, ``latency_hcal``
   * - 10
     - With H_DOWN equal to ALIGN the main release invalidates a slot before the down halo reads it,
       and reads the epoch ring before the left point writes it.
     - High
     - H_LEFT <= H_DOWN < ALIGN is enforced, and a breaking write is refused.
     - ``test_registers.py::refused_values`` (DELAY with H_DOWN >= ALIGN),
       ``test_commit.py::commit_down_next_to_align``
   * - 11
     - About 200,000 cells, with three units past 40,000, cannot be laid out in one pass.
     - Medium
     - Slot tags move into one 32 x 46 RAM per lane, and layout runs unit by unit with large units
       at reduced size.
     - ``make synth``, in which the top-n selector and the cluster former are past 40,000 cells
       (figures in the README), and ``make pnr``, which lays out every unit, with ``topn`` at 4 of
       16 sources and ``cluster`` at 8 of 16 columns. The outcome of each partition is given in
       Partition layout (``syn/pnr/README.rst``)
   * - 12
     - A lane dies with no failover. Its last 32 slots keep valid tags, and after eight orbits of
       3564 (every 64 crossings at orbit length 64) the sequence number and BX ID of a slot repeat,
       so up to 32 crossings use old towers without a flag.
     - High
     - Slot valid bits are flops in the receiver. The main release check of a crossing clears its
       slot, and a CRC word arriving after that check cannot set it again.
     - ``test_lane_path.py::dead_lane`` (orbit length 64 over several repeats of the slot and BX pair),
       ``dv/unit/lane_rx::pending_and_main_clear``
   * - 13
     - Each HCAL tower has 2 x 2 ECAL towers in front, so the clusters of one HCAL block reach nine
       ECAL blocks. Four routing slots per HCAL block miss the matching ECAL maximum of a cluster at
       the block's edge, and its hadron ET is too low.
     - High
     - The routing table is indexed by HCAL block and by the quadrant of the HCAL address. The
       clusters of one quadrant reach at most four ECAL blocks.
     - ``test_hcal.py::directed_combinations`` (a cluster at the right edge of block 0 takes the
       ECAL maximum routed for its quadrant, a cluster in quadrant 0 of the same block does not),
       ``test_hcal.py::random_crossings``

2. Cases Found During Unit Design
=================================

The cases below were not found by an independent review. They came from case work during the design
of the selector, HCAL combiner, failover, setup writes and spy, and from test failures checked
against the specification. Each is kept with its fix and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 14
     - The next crossing's capture overwrites the selector's input planes while the last threshold
       stages still read them.
     - High
     - The capture is copied to a snapshot in the last cycle before the next crossing can start.
     - ``dv/unit/topn::back_to_back_full``, ``test_selector.py::no_dead_time``
   * - 15
     - More inputs equal to the threshold than places left in a slot.
     - Medium
     - A saturating prefix count in address order takes the ties until COUNT is reached.
     - ``dv/unit/topn::ties_at_threshold``, ``all_inputs_equal``
   * - 16
     - The next crossing's ECAL maxima overwrite the one stored set while the HCAL lookups of the
       crossing before still read it.
     - High
     - Two sets are kept, each tagged with its BX ID, and every block pair picks its own.
     - Assertion ``a_ecal_same_crossing`` of ``epc_hcal_comb_checker``, bound in every HCAL-mode
       test, such as ``test_hcal.py::random_crossings`` and ``test_commit_traffic.py::commits_hcal``
   * - 17
     - An APB access to the HCAL match LUT takes a cycle that a lookup needs.
     - High
     - The lookup always owns the RAM, and the access waits for a free cycle.
     - ``test_registers.py::lut_window_under_lookups``, ``test_hcal.py::lut_access_under_traffic``
   * - 18
     - An HCAL LUT write that waits for a free cycle while a commit fires lands in a bank in use.
     - High
     - The refusal rules are applied in the cycle the RAM is written.
     - ``test_registers.py::lut_write_across_commit``, ``test_hcal.py::lut_writes_meet_commit``
   * - 19
     - A halo point latches onto the spare a lane whose data it does not use, and then cannot latch
       a lane it does use.
     - Medium
     - Each point evaluates only the lanes whose data it uses.
     - ``test_failover.py::halo_and_preshower_lanes``
   * - 20
     - A DELAY write that lowers ALIGN leaves slots that no point clears, and a dead lane later
       releases an old frame without a flag.
     - High
     - A write to ORBIT_LEN or DELAY that changes a field discards every buffered frame.
     - ``test_delay_dead_lane.py`` (orbit 64, ALIGN lowered by one, by three to seven and to
       H_DOWN + 1, and ORBIT_LEN moved between 64 and 96, with a lane silent or sending bad CRC
       words from 0 to 14 crossings after the write, in ECAL, HCAL and selector mode).
       ``align_lowered_twice`` lowers ALIGN twice at offset 9 so that only the discard clears a
       dead lane's slot before its BX ID is read again.
       ``test_setup_traffic.py::delay_under_traffic``, ``orbit_under_traffic``,
       ``test_silent_frames.py::delays_every_offset``, ``orbit_before_halo_checks`` (writes that
       lower ALIGN under live traffic, every frame against the model)
   * - 21
     - A DELAY write that changes H_LEFT makes the points read stale epoch ring entries, so a
       crossing can be computed with a bank that software is writing.
     - High
     - DELAY is refused while ARMED is set or SHADOW_FREE is 0, and an accepted write restamps the
       ring with the active epoch.
     - ``test_delay_after_commit.py::restamp_ecal`` and ``restamp_hcal`` (DELAY raised and
       lowered in the first crossings after every commit, with reads that depend on the restamp
       compared with the model), ``test_setup_traffic.py::delay_under_traffic``,
       ``test_registers.py::refused_while_armed`` and ``refused_while_in_use`` (DELAY refused),
       assertion ``a_delay_idle`` of ``epc_cfg_commit_checker`` in every top-level test
   * - 22
     - A RELEASE_PHASE write jumps the schedule offset and cuts frames in flight.
     - Medium
     - The schedule crossing in progress finishes and the next one waits for the new phase.
     - ``test_setup_traffic.py::delay_under_traffic``,
       ``test_silent_frames.py::release_phase_every_offset`` (RELEASE_PHASE raised and lowered at
       every schedule offset)
   * - 23
     - Spy RAM rows hold random data after reset, and a staging read would release them.
     - Medium
     - A written flag per row, so an unwritten row reads and plays as zero.
     - ``test_spy.py::reset_in_capture_and_playback``, ``test_spy_smoke.py::reset_in_capture``,
       ``test_spy_unmarked.py::unwritten_rows_drop_lock``
   * - 24
     - The particle ID unit reads the tower unit's preshower image without a copy, so a maximum
       delayed by two cycles would read the next crossing's image.
     - Medium
     - Two checker assertions bound to ``epc_pid`` (lookup BX equals image BX, no image load while
       a crossing's pairs are read).
     - Checker ``epc_pid_checker``, bound in every ECAL-mode test, such as
       ``test_cluster_path.py::random_crossings_2x2`` and ``random_crossings_3x3``
   * - 25
     - Halo frames of crossings cut by a BCR that moves the timeline were flagged only for their
       first strobes, so halo headers 7 to 14 cycles after the BCR went out unflagged.
     - High
     - The framer flags halo strobes over the whole window of the specification.
     - ``test_lane_path.py::restart_window_phases`` (a timeline-moving BCR in every phase),
       ``test_chain.py`` (every test)
   * - 26
     - A BCR that starts the next crossing fewer than nine cycles after a cut one lets the next
       crossing's last block pair reach the particle ID result register before the cut crossing's
       strobe, so the cut crossing's maxima and candidate headers carry the next crossing's BX ID,
       epoch and degraded bit.
     - Medium
     - The particle ID unit and the HCAL combiner carry each crossing's BX ID, epoch and degraded
       bit, or its parity flag, down a shift chain of their own to the result strobe.
     - ``test_cut_header_pid.py`` (ECAL and HCAL crossings cut with gaps of 3, 6, 8 and 9 cycles),
       ``test_cut_crossing_header.py`` (the next crossing 1 to 9 cycles after the cut one, at every
       release phase below that gap, in every chip mode)
   * - 27
     - A BCR error restarts the timeline onto the BX ID that has just ended, so a lane with less
       than a crossing of latency sends two frames with that BX ID ten cycles apart. Both land in one
       slot, and the first frame's CRC result sets the valid bit while the second is still writing.
     - High
     - A CRC result still in the receiver's result flops when a later header is accepted into the
       same slot is cancelled, so the valid bit rises only from the CRC result of the frame last
       accepted into the slot.
     - ``test_restart_same_bx.py`` (release phases 0 to 9, lanes 0, 1 and 2 crossings late),
       ``test_hcal_repeated_bx.py::release_phase_4``, assertion ``a_valid_own_frame`` of
       ``epc_lane_rx_checker`` in every top-level test, and ``test_lanepath_model.py`` for the
       model's slot validity
   * - 28
     - An ORBIT_LEN write below the present BX ID that completes in timer phase 8 lets the timer
       wrap one crossing late, and the read points of the next schedule crossing take BX IDs under
       the old length.
     - High
     - The timer applies the wrap one cycle after its step with the length of that cycle, and the
       read points and the receivers reduce a BX ID left above a shorter orbit once.
     - ``test_orbit_len_sweep.py`` (a write at every schedule offset at release phases 2 and 7,
       below, above and raising), ``test_spy_timeline.py::first_bcr_on_header``,
       ``first_bcr_after_header`` and ``first_bcr_before_header``
   * - 29
     - A BCR that restarts the timer in the main point's evaluation cycle leaves CNT_FAILOVER at 0
       until a later evaluation, and a restart onto another point's evaluation offset makes a point
       evaluate a check that is not its own.
     - Medium
     - A point evaluates only in the cycle after its own check cycle, so a restart cancels the
       evaluation it lands on (section 7.3 of the interface specification).
     - ``test_failover_bcr_latch.py`` (restarts one cycle before, in and after each point's
       evaluation, and at another point's evaluation offset), proof ``failover_latches``

3. Position Refinement
======================

The position refinement was reviewed against the requirements, with the same rules as the
architecture. Its findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 30
     - A four-chip ECAL chain and selector in 2x2 mode with towers (5, 9) = 20, (6, 9) = 150,
       (5, 10) = 10 and (6, 10) = 60. The ECAL chip reports X = +3 and Y = -2, but the selector
       ignores bits 31:18 and its candidate words are full, so the photon leaves with tower
       resolution only.
     - Medium
     - The selector carries bits 25:18 of each selected input through its compaction and sends the
       offsets of slots 0, 1 and 2 in words 5, 6 and 7 of its maxima frame.
     - ``test_chain.py::boundary_showers`` (offsets on the ECAL and selector maxima frames),
       ``test_position.py::selector_slots``, ``dv/unit/topn::offsets_per_slot``
   * - 31
     - The same towers in an HCAL chip give X = +3 and Y = -2, but the combiner replaces the whole
       word at the result strobe, so bits 25:18 leave as zero.
     - Medium
     - In HCAL mode the combiner replaces bits 17:0 of the result only.
     - ``test_position.py::hcal_modes`` (the worked case with and without matching ECAL energy)
   * - 32
     - A restart eight cycles after crossing A's offset 0 lets crossing B's maxima complete before
       A's strobe while B's offsets complete after it, so A's frame pairs B's maxima with older
       offsets.
     - Low
     - The offsets are guaranteed for their own crossing outside the restart windows of section 5.1
       of the interface specification, as every other field, and a frame inside a window is
       degraded.
     - ``test_position_restart.py`` (a restart at every schedule offset 0 to 9 in ECAL, HCAL and
       selector mode, every frame after the windows compared with the offsets)

4. Neutral-Pion Tag
===================

The neutral-pion tag was reviewed against the requirements, with the same rules as the
architecture. Its findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 33
     - Selector mode, slot 0 of type 3 with COUNT 1 and MIN_ET 300, and in crossing ``b`` a lead of
       ET 400 in block 0 of lane 2 naming block 3 of ET 250. With the pair ET formed in cycle 9 and
       the search moved to cycles 10 to 19, the extraction in cycle 22 reads the snapshot that
       crossing ``b + 1`` loaded in cycle 21, so every selector crossing sends the next crossing's
       candidates undegraded.
     - High
     - The pair ET and the type-3 eligibility are formed by the end of cycle 8 from the capture
       planes of blocks 0 to 6 and the input register of block 7, and pair-ET planes are added to
       the capture and the snapshot. The search keeps cycles 9 to 18.
     - ``test_pi0_selector.py::consecutive_crossings`` (alternating pairs of 650 and 770, every
       candidate word compared), ``dv/unit/topn::pion_consecutive_crossings``
   * - 34
     - In selector mode maxima words 1 to 4 are candidate words, whose bits 29:26 are ET bits 7:4.
       Zeroing bits 29:26 in selector mode sends a slot-2 candidate of ET 240 with ET 0.
     - Medium
     - Only HCAL mode zeroes bits 29:26 of its maxima words. The selector's frames keep their
       formats.
     - ``test_pi0_selector.py::et_bits_7_to_4`` (both output lanes compared in full),
       ``dv/unit/topn::et_bits_7_4``
   * - 35
     - A lead in column 0 and a partner in column 15. A signed difference of -15 held in 4 bits reads
       as 1, so the squared distance is 1 instead of 225 and M is 225 times too small.
     - Medium
     - The squared distance is formed from the absolute differences, 4 bits for the column and 5
       bits for the row.
     - ``test_pi0.py::largest_separations`` (columns 0 and 15 and rows 0 and 31 in both orders, with
       one-value windows), ``dv/unit/pi0::largest_separation``, ``test_pi0_model.py``
   * - 36
     - A chip with 4 cm cells in columns 0 to 7 and 6 cm cells in columns 8 to 15. A pion of ETs 300
       and 200 with a 24 cm opening gives M = 2,160,000 in the small cells and 960,000 in the large,
       so one window tags one and misses the other.
     - Low
     - The window assumes one cell size per chip, and a chip spanning a cell-size boundary keeps
       PI0_CTRL.ENABLE clear (section 9.8 of the interface specification).
     - None, the specification states the restriction
   * - 37
     - The plan said that a pion merged into one cluster is marked through the flag LUT, but the LUT
       is addressed by the preshower and match bits only, so no unit marks it.
     - Low
     - A merged pion is not tagged, as section 9.8 of the interface specification states.
     - None, the specification states the limit

The widths (M at most 1,241,183,394, an ET product of 20 bits and a squared distance of 11 bits),
the ECAL timing, the bank bit carried through a commit, erase, HCAL mode, parity and the
restart-window rule were also worked through, and no fault was found there.

5. Release 1.2.1 Mends
======================

The mends of release 1.2.1 were read against their defect cases for the same cause in other units:
every copy of the timer's read points, every holder of frames stored under an old timeline, every
latch kept across a commit, every sum built from the parts of a crossing and every checker that
waits for a regular stream. One case was found and is fixed, as listed in the following table. The
cut window of the occupancy monitor was also run at the entry offsets that its tests leave out
(release phases 9, 1 and 2), and the BCR pairs of ``test_bcr_pairs.py`` at release phases 8, 9 and
2 in every chip mode, with no fault found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 38
     - A failover latch is kept through an epoch with FAILOVER_EN or SPARE_EN clear. When failover
       is enabled again, the point reads the lane from a spare that no longer carries it, zeroes a
       repaired primary and holds off the failover of another lane until FAILOVER_CLEAR.
     - High
     - Every evaluation with failover disabled in the crossing's bank drops every latch of the
       point (sections 7.3 and 7.4 of the interface specification).
     - ``test_failover_drop_probe.py::failover_off_then_on``, ``spare_off_then_on`` and
       ``failover_off_drops_latch``, proof ``failover_latches``

Two reset values differ from the first load without effect. ``cfg_left_next_q`` of
``epc_cfg_commit`` resets to 0 where the first left sequence number is 31, so the first entry fills
slots 0 to 30 with epoch 0, which they already hold. ``aln_tag_re_q`` of ``epc_align`` resets to 0,
so the first main check reads no tag, when no slot can be valid.

6. Aligner Register-File Writes
===============================

The case below was not found by a review. It came from both layout attempts of the full aligner on
the RTL of release 1.2 (Partition layout, section 3.2), and it is kept with its fix and the tests
and runs that cover it in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 39
     - The clock of the aligner's 48 register files arrives up to about 150 ps after that of the
       write register, and their write pins need 50 ps of hold. Hold repair of the full aligner
       needed about 10,800 buffers, and global routing then failed on congestion with 818
       overflowing edges.
     - Medium
     - The write address and data pass a falling-edge stage after the write register and hold for
       half a cycle after the rising edge that writes them. The write enables stay on the rising
       edge and every row is written at the same edge as before, so no port sees a change. The path
       from the stage to the register files has half the period (1,250 ps). The netlist check of
       ``make gatesim`` accepts falling-edge flops (``DFFL``) clocked by ``clk``, because they
       sample and change half a cycle from every rising edge and cannot race a rising-edge flop in
       the zero-delay simulation.
     - ``test_lane_path.py``, ``test_latency.py`` and the write-order assertions of
       ``epc_align_checker`` (``a_buf_write_before_valid``, ``a_tag_write_before_valid`` and
       ``a_tag_write_before_read``, on the write register), ``make gatesim`` and ``make pnr``
