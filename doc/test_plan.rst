===============================
Epicenter-L0CALO Test Plan
===============================

The block is tested with cocotb on Verilator against one transaction-level Python model written
from the interface specification (``dv/model``). Top-level tests drive the 24 PHY lanes through
serializer models at per-lane skews and phases, configure the block with cocotbext-apb, parse every
output frame and compare it with the model. Every simulation starts from random initial state
(``+verilator+rand+reset+2``) with the bound checkers of ``dv/sva`` and assertions on, except the
chain, which starts from zeroed state (``doc/chain.rst``). Stimulus comes from NumPy generators on
fixed seeds.

The test inputs that the project writes itself are kept in ``dv/tests/cases`` and read through
``dv/tb/cases.py``: the seed of every random test, the crafted tower images, the PID and HCAL LUT
tables of the directed tests and the spy playback pattern. ``dv/tests/cases/generate.py`` writes
every input file there except the seed list, which is not generated. Nothing is taken from
elsewhere, so there is no ``dv/tests/fixtures`` folder. The cocotb run seed of every simulation
is the ``SEED`` of ``dv/sim.py``.

The formal proofs of ``make formal`` and the checkers that run the same properties in simulation
are described in ``doc/formal.rst``. Every proof harness also has a reachability cover task in
``make formal``, which fails if the harness's assumptions exclude traffic.

1. Test Areas
=============

The test modules and what each covers are listed in the following table. ``make test`` runs all of
them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Coverage
   * - ``dv/tests/test_frames_model.py``
     - CRC-16 against an independent implementation and the specified check value, header and payload
       layouts of the frame model
   * - ``dv/tests/test_regs_header.py``
     - Register names, addresses, reset values, every field of the register tables (position,
       width and listed values) and the field widths of the RTL include files agree between
       ``sw/epc_regs.h``, ``rtl/include/epc_regs.vh``, ``rtl/include/epc_defs.vh`` and the
       specification. A header mask with no field in the tables fails
   * - ``dv/tests/test_cluster_model.py``
     - The model's 2x2 and 3x3 sums, local maxima and block maxima against SciPy ``ndimage`` on showers
       over a 5 to 10 percent background
   * - ``dv/tests/test_position_model.py``
     - The model's raw sums, column and row differences and offsets at every anchor and center
       against ``scipy.ndimage.center_of_mass`` of the included towers, in both cluster modes with
       joined, cell-size and random masks, the rounding of section 8.5 against exact fractions,
       the worked example, zero offsets for raw sum 0, a block without a qualified candidate and
       an erased maximum, the HCAL offsets kept through the combiner, and the selector's offset
       words against the sources that its candidates name
   * - ``dv/tests/test_lanepath_model.py``
     - The model's slot validity when two frames of a lane land in one slot after a BCR error that
       repeats a BX ID, at release phases 6, 7 and 9 and lane latencies of 0 and 2 cycles: the valid
       bit rises only at the second frame's CRC result, a failed first CRC leaves the slot valid from
       the second frame, and a failed second CRC leaves it invalid
   * - ``dv/unit/lane_rx``
     - Receiver unit: sync, loss of sync, CRC errors at every word, marker errors, ``phy_valid``
       drops, every counter with saturation and clear, BX latency and window checks at orbit lengths
       from 40 to 3564, slot valid and pending rules, tag rows one cycle after acceptance, the sync
       state at the one-cycle lag of the input register, and every counter counting again after its
       clear
   * - ``dv/unit/cluster``
     - Cluster former with maximum finder: sums, saturation, local maxima, fraction test, block
       maxima and ties in both modes
   * - ``dv/unit/cluster_small``
     - The same tests on the cluster former alone at eight columns (``NUM_COLS`` = 8). Every image
       is sent twice, as columns 0 to 8 and as columns 8 to 16, the last column taking the place of
       the halo column
   * - ``dv/tests/test_selector_model.py``
     - The selector model's sort against a threshold count of the highest eligible inputs, typing,
       the candidate word layout and the SEL_SLOT fields
   * - ``dv/tests/test_pi0_model.py``
     - The neutral-pion tag of the model against a search over every ordered block pair and a mass
       figure taken from the tower map, with the window on, beside and around M, the worked example,
       the largest M, the wrap of a signed difference at columns 0 and 15 and rows 0 and 31, ties,
       the photon rule, the chip's ECAL and HCAL words, and type-3 slots against the bit-serial
       threshold of the specification (section 1.1)
   * - ``dv/unit/topn``
     - Top-n selector unit: random crossings with a random epoch each, crossings 10 to 16 cycles
       apart, every input nonzero back to back, 128 equal inputs, ties at the threshold, COUNT 0 to
       4 with fewer eligible inputs, ET at and above MIN_ET, saturated inputs, slot types, changes of
       the bank not in use, reset in mid-crossing and a crossing in the first cycle after it, no
       output pulse from random initial state before the first crossing, the offset words of every
       slot full, partly full and empty (``offsets_per_slot``), and crossings started 1 to 9 cycles
       after the one before (``restart_cuts_crossing``). The type-3 slot against a reference of
       its own (``pion_reference.py``): random crossings, consecutive crossings whose leads and
       partners differ, pair ET saturation, type-3 beside photon slots, COUNT 0 to 4 with pair-ET
       ties, several leads of one sender, block 7 as lead and partner, HCAL sources with bit 26,
       ET bits 7:4 on every slot, restart cuts and changes of the other bank (``pion_*`` and
       ``et_bits_7_4``)
   * - ``dv/unit/topn_small``
     - The same selector at four sources (``NUM_SOURCES`` = 4): random crossings, gaps, back to back,
       changes of the bank not in use, reset under traffic, ``offsets_per_slot`` and
       ``restart_cuts_crossing``
   * - ``dv/unit/cog``
     - Position refinement unit: every raw sum from 0 to 2,295 with every difference that the
       cluster rules allow in each mode, both signs, X and Y, against integer division in the bench
       (``divider_sweep``, 5,015,342 blocks), the worked example, crossings at the schedule's pair
       spacing, pairs 2 to 9 cycles apart after a restart, the bank selection of MODE.CLUSTER_3X3,
       raw sum 0, numerators beyond the cluster rules held to -8 and +7, and reset under traffic
   * - ``dv/tests/test_smoke.py``
     - Reset, ID registers, idle output framing and lane lock
   * - ``dv/tests/test_registers.py``
     - Reset values, both bank views, refused writes (DELAY among them while a commit is armed or
       its bank in use), byte strobes, wait states, pulse and clear registers, interrupts, reset
       under traffic and an access in the first cycle after reset, the HCAL match LUT window (views,
       strobes, refusals, wait states against lookups, a write waiting across a commit), an HCAL
       lookup parity error, and the width of every stored field with every bit outside the header's
       fields written as 1
   * - ``dv/tests/test_reset_release.py``
     - The reset input of every unit and lane receiver, released in the same cycle as the others
       for an early, a middle and a late rise of ``rst_n``, and cleared at once by a fall of
       ``rst_n`` between two edges, also by a pulse that no edge samples
   * - ``dv/tests/test_commit.py``
     - Commit at a programmed BX ID, epoch ring across the orbit wrap, H_DOWN = ALIGN - 1, DISARM,
       requests meeting at the commit, a mode change under traffic
   * - ``dv/tests/test_commit_traffic.py``
     - 200 random commits under traffic in each chip mode, every crossing compared with the model
       under the epoch its frames report, ARM and shadow writes refused while the bank is
       in use, the epoch wrapping past 15, BCRs on the orbit wrap. COMMIT_BX on the orbit wrap at
       ALIGN 1 and 31, commits at a timeline move, in a lane's realignment and across chip modes
   * - ``dv/tests/test_epoch_bcr.py``
     - BCRs that move the timeline by random BX IDs while a commit is armed, fires in the first
       schedule crossing after the BCR or has crossings of the old epoch in flight, one in each
       phase that steps the left halo point past a crossing, two in a row and one in a phase that
       steps past none, under ECAL traffic with a new bank per commit. Every whole frame must report
       the epoch of its crossing by section 13.1 of the interface specification and carry that
       bank's lane ID, no crossing may mix epochs, no shadow write may be refused once STATUS shows
       the bank free, and every frame outside the BCR cuts must equal the model
   * - ``dv/tests/test_bcr_bursts.py``
     - Five runs of three to five BCRs, 2 to 7 cycles apart, under ECAL traffic at a release phase
       of 6 to 9. Two runs open with a correct BCR and the rest are BCR errors, so a later BCR puts
       off the first offset 0 of an earlier error. Every frame outside the BCR cuts must equal the
       model, every frame in a restart window must be degraded, and the 32 schedule crossings after
       the last error of a run must be degraded at every read point and the next 8 clean at the
       main point
   * - ``dv/tests/test_bcr_pairs.py``
     - Two BCR errors 1 to 9 cycles apart, the first in each timer phase 0 to 9, 90 pairs back to
       back at release phase 1 and 90 more at release phase 0, in one run per chip mode (ECAL, HCAL
       and selector), with random traffic from senders that follow every BCR. Before a pair of odd gap BCR_OFFSET is
       set one above the BX ID that follows, which keeps the BX ID and the sequence number in step,
       so the crossings held before the pair are read after it. Before a pair of even gap it is a
       random BX ID. The bound checkers must hold throughout. Every frame whose header leaves after
       the restart windows of the second BCR must equal the model, at least two maxima frames must
       be compared after every pair and one with a payload after every pair of odd gap, every whole
       frame inside a window must be degraded, and the lane counters and BCR_ERRORS are checked
   * - ``dv/tests/test_bcr_pair_offsets.py``
     - Two BCR errors 1 to 9 cycles apart with BCR_OFFSET rewritten between them, the write
       completing in the cycle after the first pulse, in the cycle of the second or between. The
       pulses load one BX ID twice (one ahead of the next, or the one just sent), an older BX ID
       second, BX IDs two apart, or the orbit's last BX ID and 0 in either order. HCAL mode runs at
       release phases 2, 4, 6 and 8 with dense match rows. Each of its sweeps opens with one pair
       per timer phase that loads the BX ID one ahead twice, nine cycles apart, and a commit is
       armed before every fourth pair for the left halo read of one of the two restarts. ECAL mode
       runs with the pion tag on at release phases 3, 6 (in 3x3 cluster mode) and 9, and the
       selector at 2, 5 and 8. Each restart must load the BX ID planned for it, the bound checkers
       must hold, every frame whose header leaves after the restart windows must equal the model,
       every whole frame inside a window must be degraded, and every commit must fire. In an HCAL
       case at release phases 3 and 7 every pair follows a commit to the other of two banks with
       different ROUTE and match LUT, armed for the left halo read of one of the two restarts, and
       maxima frames after the pairs must differ between the banks. An ECAL case gives the first
       BCR after reset and a second one 1, 2, 3, 6 or 9 cycles later, of which only the second
       counts in BCR_ERRORS. On an idle chip with the reset values of every register, pulses
       before, during and in the two cycles after a reset must change nothing, and pulses from
       the first running cycle on act as usual, checked on every frame, BX_SYNCED and BCR_ERRORS
   * - ``dv/tests/test_bcr_release_write.py``
     - A RELEASE_PHASE change from 9 completing 1, 3, 6 or 9 cycles after a BCR error, and two
       changes back to back in that span, the second of one pair completing in the wait, in ECAL
       mode under traffic. The first offset 0 must fall where sections 5.3 and 5.4 of the interface
       specification put it on all four output lanes, no whole clean frame may leave in the
       restart windows, the 32 schedule crossings from that offset 0 must be whole and degraded
       and every later one clean, every frame must carry the BX ID of its read point, and clean
       frames must equal their own crossing's data and, where the model lands on the same offset 0,
       the model. The write completing one cycle after the BCR, for which the specification gives
       no landing, and the write into the wait, which the model applies a crossing late, are judged
       by their own data only (``doc/known_issues.rst``)
   * - ``dv/tests/test_clears.py``
     - A counter clear, an IRQ_STATUS clear and a PARITY_STATUS clear in each cycle around a
       recurring event, BCR_ERRORS counting to saturation
   * - ``dv/tests/test_setup_traffic.py``
     - BCR_OFFSET, LANE_LATENCY, ORBIT_LEN and DELAY written under traffic, compared with the model
       of section 5.4 frame by frame
   * - ``dv/tests/test_silent_frames.py``
     - DELAY and ORBIT_LEN writes at every schedule offset, below the BX ID and while the old bank
       is in use, PID and HCAL parity errors across chip mode changes, a lane moved straight back
       from the spare, and selector crossings restarted early by the first BCR. Every frame of the
       model must be sent in its cycle, every frame sent clean must equal the model's, and a frame
       that the model sends clean must leave clean. No crossing may be repeated, reordered or
       skipped between clean frames, and a monitor error fails the test. Python-only tests feed
       the frame judge made-up lanes with a frame lost, a frame flagged, every frame flagged, a
       crossing repeated or reordered and a monitor error, and check that each fails. The header of
       the selector crossing cut by the BCR must equal the model's, and the crossing after it must
       pass every source lane and carry the degraded bit of the BCR's window. Around that BCR every
       whole frame whose header leaves after the restart window is compared with the model, flagged
       or not
   * - ``dv/tests/test_delay_dead_lane.py``
     - DELAY writes that lower ALIGN by one, by three to seven and to H_DOWN + 1, and ORBIT_LEN
       moved between 64 and 96, under shower traffic in ECAL, HCAL and selector mode, with a lane
       silent or sending bad CRC words from 0 to 14 crossings after the write. Every frame is compared
       with the model, and every crossing that a dead lane did not send whole must be degraded with
       its towers zero. Two lowering writes at offset 9 leave a dead lane's slot to the discard alone
   * - ``dv/tests/test_delay_after_commit.py``
     - DELAY raised to ALIGN 28 to 31 and lowered back, written in the first cycle it is taken after
       each commit, as soon as STATUS shows the bank free and 0 to 10 crossings later, under ECAL
       and HCAL shower traffic. Writes while armed and while the old bank is in use must be refused
       and change nothing. Every frame is compared with the model, no frame may mix banks, crossings
       read once per point must report one epoch, and every raising write that keeps H_LEFT must
       leave reads whose epoch only the restamp gives
   * - ``dv/tests/test_cut_header_pid.py``
     - ECAL and HCAL crossings with showers cut by the first BCR, which starts the next crossing 3,
       6, 8 or 9 cycles later under the next epoch. Every maxima and candidate header around the
       BCR, the cut crossing's included, must equal the model's, and the first crossing after it
       must pass every lane, be whole and right, and carry the degraded bit of the BCR's window
   * - ``dv/tests/test_lane_path.py``
     - Clean traffic at random skews, CRC errors, realignment, BX mismatch and latency steps, window
       and check-cycle boundaries, a header pointing at a pending slot, orbit 3564 wraps, orbit 100,
       BCR errors, a timeline-moving BCR in every phase with the restart window checked at the pins,
       a dead lane over repeated slot and BX pairs, reset under traffic, a lane frame in
       the first cycle after reset and the cycle of the LANE_STATUS sync changes
   * - ``dv/tests/test_latency.py``
     - Latency at every arrival phase 0 to 9 at the minimum alignment setting, in ECAL, HCAL and
       selector mode, the same for every crossing and at most 39 cycles
   * - ``dv/tests/test_cluster_path.py``
     - Both cluster modes against the model, equal maxima, saturation, 3x3 fractions, halo disabled
       at the split, cell-size masks, magnet polarity, PID LUT and erase, a parity error in the
       active bank, HCAL mode, 2,000 fully occupied crossings, latency in ECAL and HCAL mode, the
       same for every crossing and at most 39 cycles
   * - ``dv/chain/test_chain.py``
     - Chain of four ECAL chips, an HCAL chip and a selector (``doc/chain.rst``): showers across
       every chip boundary and the four-chip corner, halo disabled at a split, a CRC error two chips
       away from the selector, random showers end to end to the candidates, erase in front of an
       HCAL cluster. Every frame of every chip is compared with its own model run. The expected
       maxima, offsets included, and the selector's offset words are also worked out over the
       whole calorimeter image with exact fractions, and the boundary showers check them on every
       ECAL and HCAL maxima frame and on the selector's maxima frame with one slot full and two
       partly full
   * - ``dv/chain/test_chain_more.py``
     - The same chain: hadron showers straddling two ECAL chips with the HCAL maximum routed to
       both, 3x3 mode on every cluster chip, 52 commits under traffic at one BX ID on all chips, a
       failover on one ECAL chip with a BCR error on another, and link delays spread over the
       alignment window, each compared per chip with the model and end to end
   * - ``dv/tests/test_position.py``
     - Refined positions at the pins, every frame compared in full with bits 31:18: ECAL mode in
       2x2 and 3x3 with joined, random and halo-cutting masks, FRACTION 0, 40 and 63, erase on and
       off, saturated towers, raw sums above 1023, raw sum 0, exact halves, offsets at their
       limits and blocks without a qualified candidate, with the section 8.5 worked example
       checked word for word. HCAL mode in both cluster modes with and without matching ECAL
       energy and with bits 31:18 of the ECAL maxima set. Selector mode with every slot full,
       partly full and empty, whose offset words are also rebuilt from the candidates at the pins,
       2,000 fully occupied crossings with offsets, and the latency at every arrival phase 0 to 9.
       Each run requires its stimulus to hold the cases it names
   * - ``dv/tests/test_position_restart.py``
     - A timeline-moving BCR acting at each schedule offset 0 to 9 in ECAL 3x3, HCAL and selector
       mode, with crossings whose offsets change from one to the next. Every frame outside the
       restart windows is compared whole with the model, every whole frame inside one must be
       degraded, and each restart must be followed by clean crossings
   * - ``dv/tests/test_position_commits.py``
     - 60 random commits under traffic in each chip mode that change MODE.CLUSTER_3X3, FRACTION,
       the ADJ masks, erase and the combiner tables, or the selector slots, with crafted images
       among the showers and offsets on the selector's inputs, and a run through every chip mode.
       No crossing may be mixed, counting the offsets, and at least half of the commit boundaries
       must change the offsets
   * - ``dv/tests/test_position_probe.py``
     - Refined positions at the pins against a calculation of their own, written from the
       interface specification without the model's position terms. ECAL 2x2 and 3x3 runs with
       joined and random masks, the halo lanes disabled, ties placed with mirrored offsets,
       saturated towers, exact halves, offsets at their limits and a PID LUT parity error that
       erases, one HCAL run in both cluster modes and one selector run whose selection is also
       recomputed. Every maxima word of every crossing is compared, and each run requires its
       stimulus to hold the cases it names
   * - ``dv/tests/test_hcal_model.py``
     - The HCAL combination of the model against an array form of the rule and against the directed
       cases with expected outcomes derived from the specification, the failover cost of the model
       against the costs derived in the specification, and a FAILOVER_CLEAR in the evaluation cycle
       of a point
   * - ``dv/tests/test_hcal.py``
     - HCAL combiner at the pins: a cluster at a block edge routed by quadrant, no match, the
       highest of several matches, equal ECAL ETs, saturation, an empty route slot, an ECAL maximum
       of ET 0, ECAL maxima lanes with CRC, lane ID and sender errors and one disabled, two parity
       errors in one block of the active bank, LUT accesses under traffic with their wait states,
       LUT writes refused from ARM until the old bank is free, LUT banks switched by commits under
       traffic, random crossings in both cluster modes
   * - ``dv/tests/test_failover.py``
     - Spare failover at the pins: a lane dying behind a large ALIGN - H_LEFT, halo and preshower
       lanes, failover disabled, a spare that also fails, two failing lanes, FAILOVER_CLEAR with the
       primary healthy again and in the evaluation cycle that sets a latch, a commit in the failover
       crossing, a commit that names another spare while a lane is latched, a BCR error while a
       lane is latched, HCAL and selector mode. The HCAL commit gives the second bank a different
       ROUTE entry in every slot and a match LUT that differs in every row, written before the BCR.
       Every crossing within six of it must read differently under the two banks, and at least 12
       checked crossings after it must change under each table alone
   * - ``dv/tests/test_failover_commit.py``
     - Commits that move a latched lane, against the chip model and the data as sent: SPARE moved
       away from a latched lane to a lane that carries another failed lane, SPARE moved from a
       latched lane whose primary is back to a lane that carries a newly failed lane, REMAP giving
       a latched lane a new primary and freeing the spare for a later failure, and REMAP making
       the spare lane the primary with the dead link named as SPARE, each with the expected source,
       degraded bit and CNT_FAILOVER at every read point. The three HCAL runs route slot 0 of every
       block quadrant and give each bank match LUT rows of its own that the crossings around the
       commit read, and rows that both banks hold alike that later crossings read, so a crossing
       computed under the other bank or a row left unwritten in the new bank shows at the pins
   * - ``dv/tests/test_failover_more.py``
     - Failover cases against the chip model and the data as sent, with the latch events and
       CNT_FAILOVER expected at every read point: FAILOVER_CLEAR in the first evaluation of a new
       epoch at the main and left points after SPARE moved to a lane carrying the latched lane, and
       at the down point after REMAP moved the latched lane and the freed spare took another, a
       REMAP drop in selector mode, commits while the spare is still in hunt (one moving no lane,
       one moving SPARE to a standby lane), and BCR errors between the left and main latches and
       while the spare confirms its second frame. The HCAL commits use the bank tables of
       ``test_failover.py``
   * - ``dv/tests/test_remap_hunting_spare.py``
     - REMAP commits that fire while the spare confirms its first frame of a failed lane, in ECAL
       and HCAL mode: the failed lane mapped onto the spare lane itself or onto a free link, a
       healthy lane mapped onto the spare, and two healthy lanes swapped. Every frame is checked
       against the chip model and the data as sent, with the degraded bit, type and epoch expected
       at every read point, the bank of every release and the latch events. STATUS, the active
       REMAP and SPARE, the spare's sync state and CNT_FAILOVER are read after ARM, at the fire and
       after the failover
   * - ``dv/tests/test_failover_bcr_latch.py``
     - BCR errors that jump or keep the BX ID, with the restart one cycle before, in and after the
       evaluation in which the left, down or main point latches lane 0 onto a standby spare, in
       ECAL and HCAL mode, and BCR errors in the left, down or main point's evaluation cycle that
       restart the timer at the evaluation offset of another point (release phases 9, 8 and 1).
       Every frame is compared with the model and the data as sent, the restart and 32-crossing
       windows must be flagged at the pins, and the latch events, CNT_FAILOVER at the end and two
       cycles after the evaluation, the lane counters and BCR_ERRORS are checked
   * - ``dv/tests/test_failover_disabled_latch.py``
     - Latched lanes that a commit takes out of use, against the chip model and the data as sent,
       with a standby spare and REMAP and SPARE unchanged. On three seeds a lane of 0 to 7, latched
       at every point that uses it (lane 0 at all three), is disabled by a LANE_ENABLE commit, and
       200 cycles later a tower lane of 8 to 15 fails and its sender moves it onto the spare within
       one crossing. That lane must cost at most four crossings and then read the spare clean at
       the main and down points. Lane 0 is also disabled, repaired and enabled again by a second
       commit, after which every point must read its primary without a FAILOVER_CLEAR. Preshower
       lane 22, latched in ECAL mode, is left unused by a commit to HCAL mode before a tower lane
       fails. Lane 0, latched at all three points, goes through a selector epoch and back to ECAL
       mode with its primary repaired and the spare on standby. The halo points must read the
       primary at once, and the main point, which still uses the lane in selector mode, must keep
       its latch until a FAILOVER_CLEAR. Each point that held the latch must drop it once, and
       CNT_FAILOVER must count each failover once. A Python-only probe checks the model's drops for
       LANE_ENABLE, a change to HCAL mode and a change to selector mode at each point
   * - ``dv/tests/test_failover_drop_probe.py``
     - Drops of latched lanes that a commit takes out of use, reached from the orderings, modes
       and register values that ``test_failover_disabled_latch.py`` leaves out, against the chip
       model and the data as sent with a standby spare. A second lane is moved onto the spare one
       crossing before the commit that disables the latched lane and must be latched in each
       point's drop evaluation, also with H_LEFT equal to H_DOWN and ALIGN one above, and with the
       free left point latching lane 0 one crossing before the main and down points. A lane is
       latched in the last crossing before the commit and another in the first one after it.
       FAILOVER_CLEAR completes in the main point's evaluation that drops one lane and latches
       another. Halo column 17 is switched off by a commit at BX ID 0 of a 64-crossing orbit, an
       unerased ECAL maxima lane is disabled in HCAL mode, source lane 6 is disabled in selector
       mode, and a commit to selector mode retires halo column 17, each before another lane
       fails, which must cost at most four crossings. With two commits, a lane enabled again while
       its primary is still dead must be latched again and counted twice, and lane 0 disabled in
       an epoch with FAILOVER_EN clear must read its repaired primary afterwards. A latch must be
       dropped by each point that uses the lane in an epoch with FAILOVER_EN clear, and set and
       counted again once failover is enabled. With FAILOVER_EN or SPARE_EN cleared while a lane is
       latched, that lane repaired and moved back to its primary and a second lane moved onto the
       spare in that epoch, the first must read its primary clean and the second must be latched in
       the first crossing after failover is enabled again, with no crossing degraded from then on.
       A latch must be kept, and counted once, through a LANE_ENABLE change of another lane and a
       commit to HCAL mode, which still uses preshower lane 18. In HCAL mode a
       BCR error cancels the main or down point's first evaluation after a commit that moves SPARE
       from latched lane 0 to a lane carrying lane 9, and the point must drop the latch and take
       lane 9 at its next evaluation, so that both lanes read clean after the 32-crossing window.
       A lane latched when ``rst_n`` is asserted, 80 cycles after its senders stop, must leave the
       spare free for a lane that fails after the reset.
       The latch events, drops, degraded crossings and CNT_FAILOVER are checked at every read point
   * - ``dv/tests/test_halo_restart_check.py``
     - BCR errors whose restart lands on a halo check offset while the spare alone holds lane 0 of
       that crossing: the evaluation cycle of the left (RELEASE_PHASE 9) or down (RELEASE_PHASE 2)
       point in ECAL and HCAL mode, and, in ECAL mode, offset 0 before the down check and offset 7
       before the left check, each with H_LEFT equal to and below H_DOWN. Every frame is compared
       with the model in both directions, and the latch events, CNT_FAILOVER, and lane 0 read from
       its primary after the 32-crossing window and after a FAILOVER_CLEAR are checked against the
       data as sent
   * - ``dv/tests/test_hcal_lut_bcr.py``
     - HCAL match LUT accesses around 18 BCR errors that keep the BX ID and cut a crossing in timer
       phases 0 to 8, with every slot looked up in every block: wait states measured at the pins
       (at most 11 away from a BCR, at most 19 near one), reads and writes against the last value
       stored, and every frame against the model outside the crossings that each BCR cuts
   * - ``dv/tests/test_bcr_phase_move.py``
     - The first crossing read after a BCR that keeps the BX ID, compared with the model on the
       maxima and unerased maxima lanes, for BCR errors whose restart acts in timer phases 1 to 9
       and for a first BCR acting in phase 4 with the senders running from reset. For the first
       BCR, every whole frame of a crossing read before the restart is degraded, the first crossing
       read after it keeps its data and is degraded by the BCR's window, and the halo frames read
       after it match the model
   * - ``dv/tests/test_cut_crossing_header.py``
     - A first BCR that cuts a crossing and starts the next one 1 to 9 cycles after its main
       release check, at every release phase below that gap, in ECAL, HCAL and selector mode, with
       the senders running from reset and a second commit landing on the crossing after the cut.
       ``out_valid`` must stay high on the four output lanes. Outside the restart windows every
       frame must equal the model's, except that a frame in flight from the pulse until the
       window opens may be cut short, and no header may leave where the model has no frame. Inside
       the windows every header must carry its lane's ID and type and be flagged unless idle, and zero
       words may stand in for a frame. A maxima or candidate header must carry the BX ID and epoch
       of the crossing that the model has at its cycle, or elsewhere those of a crossing in flight
       at the restart or of the first one after it. One case per mode and gap, with a reset before
       each release phase
   * - ``dv/tests/test_bcr_sync.py``
     - The cycle of a BCR seen through LANE_STATUS of probe lanes whose headers reach the pins from
       the pulse to the second crossing after it, for a first BCR in phases 4 and 8 (BX_SYNCED read
       two and three cycles after the pulse), a natural BCR in phase 7, a BCR in phase 9, two
       pulses in consecutive cycles that load different BCR_OFFSET values and a BCR_OFFSET write
       that completes in the cycle of a pulse. No lane is live, so every frame before the first BCR
       must be degraded by the timer alone, and the natural BCR's window must hold no degraded
       frame. DELAY (ALIGN down and up by two) and ORBIT_LEN written under
       ECAL traffic before the first BCR, with every frame up to its restart windows degraded, the
       skipped and repeated crossings at the main point, and every frame against the model
   * - ``dv/tests/test_first_bcr_window.py``
     - A first BCR under traffic from senders that follow the timer from reset, with headers
       reaching the pins two cycles after the pulse so that frames numbered on the old timeline
       pass their window check on the new one. The BCR loads BX ID B + 3 in phase 5 of B (lane
       latency 17 cycles, H_LEFT and H_DOWN 4, ALIGN 7), B - 2, B - 1, B - 3 and one cycle back in
       other phases and at RELEASE_PHASE 0, 1 and 6, in ECAL, HCAL and selector mode. Every whole
       frame read before the end of the 32 schedule crossings that begin after the restart must be
       degraded, a crossing read in them from frames sent before the BCR must be found in the
       model, and every frame outside the restart cut must equal the model, with clean frames after
       the window. BCR_ERRORS and IRQ_STATUS.BCR_ERROR must stay clear. A natural first BCR must
       start no window
   * - ``dv/tests/test_first_crossing_points.py``
     - The first five frames of every output lane after reset at the reset values, and after a
       reset that follows other DELAY and ORBIT_LEN values and a BCR. The first headers must read
       the BX IDs that section 5.3 of the interface specification gives for the left halo, down
       halo and main points, every frame must equal the model, and each lane's BX IDs must step by
       one
   * - ``dv/tests/test_first_bcr_edges.py``
     - The first BCR's window of 32 schedule crossings probed where ``test_first_bcr_window.py``
       does not reach. A BCR 25 crossings back, with the senders leaving out the crossing of the
       new timeline that repeats the BX ID of the last frame sent before it, makes the main point
       read that frame in the last crossing of the window, at RELEASE_PHASE 0 and 1 and, in
       selector mode, across the wrap of a 64-crossing orbit. HCAL mode moves forward across the
       same wrap. A natural BCR nine crossings into the window must neither restart nor end it, a
       second pulse one to three cycles after the first BCR is a BCR error that restarts the
       window, and a DELAY write ten crossings in restarts it from the write. A first BCR whose
       restart falls in a release-phase wait takes the new RELEASE_PHASE, and a reset inside the
       window followed by a natural first BCR must leave every crossing after that BCR clean. Every
       frame is compared with the model outside the restart cuts, and BCR_ERRORS,
       IRQ_STATUS.BCR_ERROR and BX_SYNCED are checked at the end of each case
   * - ``dv/tests/test_first_crossing_writes.py``
     - The first schedule crossings after reset with inputs that act at once. A DELAY write and an
       ORBIT_LEN write whose access phase is held across the reset must complete in the second
       cycle the block runs. The first crossing must still read BX IDs 3563, 3562 and 3560, and the
       second must read with the new values (after a RELEASE_PHASE wait of 7 cycles, or modulo an
       orbit of 64). Every output cycle is compared with the model. A first BCR in the first cycle
       the block runs must read the same three crossings again from its restart, with the window's
       last crossing degraded and the next one clean. A BCR in a RELEASE_PHASE 9 wait leaves the
       first crossing's points in place past the restart, so the window check of a lane's first
       locked header is made against BX ID 3560. CNT_BX must be 0 with BCR_OFFSET 3562 and 1 with
       BCR_OFFSET 100
   * - ``dv/tests/test_selector.py``
     - Selector mode against the chip model: random maxima, skews and remap, a CRC error and a
       sender's degraded bit on a source lane, SOURCE_KIND per lane, SEL_SLOT changed by commits
       under traffic with every crossing matched against both banks, three particle types with more
       than COUNT inputs each, 2,000 fully occupied crossings with the latency of every one
       measured at the pins less its programmed alignment (the same for all and at most 39 cycles),
       reset under traffic
   * - ``dv/tests/test_spy_smoke.py``
     - Directed checks: a triggered capture read back against the pins at sampled rows of
       all four RAMs, a capture that never triggers stopped by software, a reset in mid-capture with
       the RAM rows reading zero afterwards, a reset in mid-playback after which the lanes lock on
       their PHY input, and a loaded tower pattern replayed on 16 lanes with
       wrong BX IDs and CRC words, which must lock every lane without errors and give monitor counts
       in whole crossings, before and after a snapshot with a clear
   * - ``dv/tests/test_spy.py``
     - Captures checked against the pins and ``out_data``, and in SPY_STATUS against the window of
       the model. All 256 rows of the four RAMs are read for a 165-row triggered window under
       shower traffic, whose unwritten rows must read zero, and for a trigger that never comes,
       whose ring is stopped by software. The other captures read sampled rows: a trigger on BX 0
       after the wrap of a 100-crossing orbit, SPY_TRIGGER_BX and SPY_POST rewritten before and
       after the trigger, a stop write in the last captured cycle and one cycle earlier. Refused SPY_ADDR, SPY_DATA and SPY_CTRL writes and the wait states. Shower
       frames with a stale BX ID and a bad CRC played into 16 tower lanes at five lane latencies,
       across a BCR that moves the timeline, then into 8 of them beside 8 live lanes, then stopped,
       with the maxima and unerased frames compared with the model every time. ECAL shower maxima
       played into eight selector lanes against the selector model. A reset in mid-capture and in
       mid-playback with a read waiting as rst_n rises, after which every spy row reads zero and the
       live monitor counts start again
   * - ``dv/tests/test_spy_errors.py``
     - Playback of receiver errors on 16 tower lanes in ECAL mode. Stored CRC words kept by
       SPY_CRC_KEEP, two wrong in bits 15:0 on one lane and one wrong in bits 31:16 on another,
       with CNT_CRC, CNT_BX and the degraded bit of every maxima frame checked over two loops, and
       nothing counted after SPY_CRC_KEEP is cleared. A SPY_GAP over one payload word, which counts
       CNT_CRC once per loop, then over four headers, which counts a loss of lock per loop and
       degrades the six crossings up to the relock. Every pattern frame of the checked loops must
       give exactly one maxima frame
   * - ``dv/tests/test_monitor.py``
     - Snapshots with and without a clear at shifting phases over random shower crossings with two
       CRC faults, checked against whole-crossing sums of the model at two thresholds. SNAPSHOT
       with CLEAR at all ten phases without a crossing counted twice, a threshold change while
       counting, and threshold 0 in selector, HCAL and ECAL mode. CLEAR, SNAPSHOT and both together
       swept over every cycle of a crossing, with counts that tell the crossings apart, which must
       fit both strobes acting in cycle w + 1 on the add cycle 15 cycles after the main release
       check. Every snapshot of the other cases is judged by the same add cycle. Python-only probes
       check that the fit fails a SNAPSHOT a cycle late, a CLEAR a cycle early and both strobes in
       w or w + 2
   * - ``dv/tests/test_monitor_restart.py``
     - Counts across BCRs that move the timeline, at MON_THRESHOLD 0 with tower traffic five cycles
       late, H_LEFT 2, H_DOWN 2 and ALIGN 3. At RELEASE_PHASE 8, 0 and 3, a SNAPSHOT with CLEAR is
       followed by a BCR in each of the ten timer phases, with BCR_OFFSET 100 above the BX ID, and
       by a SNAPSHOT 60 cycles after the clear. Every MON_COUNT must be a whole multiple of 64 and
       equal to 64 times the model's count of crossings added in the window, which leaves out the
       cut crossings of section 15.4 of the interface specification. Python-only probes check the
       model's cut window and the strobes meeting an add cycle
   * - ``dv/tests/test_monitor_degraded.py``
     - Degraded crossings in the counts: three crossings degraded at release by CRC faults, counted
       with the failed columns as zero and shown not to fit a count that skips them or one of the
       towers as sent, and crossings degraded only by a PID LUT parity error in the active bank,
       after clean maxima frames of the other bank and with PARITY_STATUS naming the PID LUT and
       bank, counted in full
   * - ``dv/tests/test_monitor_saturation.py``
     - Live counts preloaded through the simulator just below 0xFFFFFFFF, which stop there, beside
       counts that keep adding whole crossings, and a clear after saturation
   * - ``dv/tests/test_monitor_moves.py``
     - Counts around timeline moves, judged window by window against the model's release of every
       main check, so that a cut crossing or a crossing added twice changes the expected counts. A
       SNAPSHOT with CLEAR written 4 to 24 cycles after a BCR in each timer phase, with shower
       traffic at MON_THRESHOLD 1 and RELEASE_PHASE 8 and 5. Pairs of BCRs 2 to 10 cycles apart in
       HCAL mode with ORBIT_LEN 64 and BCR_OFFSET 63, and pairs in consecutive cycles in every
       timer phase. RELEASE_PHASE changes with a BCR in the wait, and with a strobe on the add cycle
       of the crossing checked last before the wait. Commits that alternate ECAL and selector mode,
       each fired beside a BCR that keeps the BX IDs, where selector crossings add nothing. A reset
       8 to 21 cycles after a BCR, after which the counts read zero and then add one crossing per
       main check of the timer running from reset
   * - ``dv/tests/test_hcal_repeated_bx.py``
     - HCAL traffic with new ECAL maxima in every crossing, from senders running from reset. A first
       BCR and ten BCR errors in timer phases 0 to 9 restart the timer on the BX ID in progress or
       the one before it, at release phases 0, 7 and 4. Every frame is compared with the model
       outside the restart windows, every whole frame inside them must be degraded, and every clean
       maxima frame must equal both the model's frame and the frame that its crossing gives from
       the data as sent. The first BCR moves the timeline, so the crossings after it whose BX ID
       was sent twice lie in its window. After a first BCR in phase 0 a flagged frame with such a
       BX ID must occur, every whole flagged frame outside the cut frames must equal the model's,
       and every frame with a BX ID sent twice must differ from the frame given by the other
       crossing's ECAL maxima. After the window of every BCR the main point must read clean
       crossings again
   * - ``dv/tests/test_spy_timeline.py``
     - A shower pattern played on tower lanes 2 to 7 beside live ECAL traffic, from reset through a
       first BCR acting 0, 1 or 2 cycles from a played header, BCR errors acting from two cycles
       before to two after one, and ORBIT_LEN written above and below the BX ID at a header, a CRC
       word and a payload word. Ten further cases lower ORBIT_LEN above and below the BX ID and
       raise it at every position of a played frame, each at two timer phases. The played words
       are compared with the spy model, every frame outside the restart windows with the chip
       model, and every whole frame inside them must be degraded with its lane ID and type
   * - ``dv/tests/test_restart_same_bx.py``
     - ECAL shower traffic from senders running from reset, a first BCR on the timer's own phase 0
       and BX ID, then a BCR error whose restart acts in timer phase 0 and loads the BX ID of the
       crossing that has just ended, so every lane sends that BX ID twice, ten cycles apart. One
       case per release phase 0 to 9 and LANE_LATENCY of 0, 1 and 2 crossings (even lanes on the
       crossing, odd lanes 1 to 9 cycles later). Every frame of the four output lanes is compared
       with the model word for word in both directions, degraded bit included, and every whole frame
       in a restart window must be flagged with its lane ID and type. The bound checkers hold
       section 6.3, and the lane counters, BCR_ERRORS and the interrupt bits are checked
   * - ``dv/tests/test_orbit_len_sweep.py``
     - ECAL shower traffic with no BCR after the first, and three ORBIT_LEN writes completing at one
       schedule offset: 211 lowered to 150 above the BX ID, 150 lowered to 97 below it, and 97
       raised to 211, each 50 crossings after the last. One case per schedule offset 0 to 9 at
       release phases 2 and 7, so every offset meets two timer phases. Every frame is compared with
       the model word for word in both directions, flagged frames included, the clean frames must not
       repeat, reorder or skip a crossing, and after every write's window the crossings must leave
       clean again with BX IDs under the new length
   * - ``dv/tests/test_hcal_parity_slots.py``
     - Match LUT parity errors in slots 0 and 3 of a block that routes all four slots, with slots
       1 and 2 still matching for the ET worked out by hand, the crossing degraded, slot 0 in
       PARITY_STATUS and PARITY_STATUS cleared by writing VALID
   * - ``dv/tests/test_parity_meet.py``
     - HCAL and ECAL commits alternate, with one bad PID or match LUT read marked on each side of a
       mode change, and a restart that keeps the BX ID is swept over gaps of 1 to 10 cycles between
       the two main release checks. Each gap runs the last crossing's error alone, the first
       crossing's alone and both. PARITY_STATUS, IRQ_STATUS, ``irq`` and BCR_ERRORS are checked
       against the model and the arrival order, the two errors must meet in at least one case, and
       every frame outside the restart windows is compared word for word in both directions
   * - ``dv/tests/test_hcal_entry_pair.py``
     - HCAL traffic with new ECAL maxima in every crossing, one case per release phase 0 to 9 and
       ECAL maxima lane latency of 2, 15 or 28 cycles. A first BCR and 39 BCR errors repeat the BX
       ID just sent, keep it running, jump it ahead by seven or take it back by two, in every timer
       phase. Every frame is compared with the model in both directions, every frame in a restart
       window must be flagged, and every HCAL crossing with energy that meets combiner entries of
       the same BX ID, or of neither, must leave its header inside a window. Eight probes show that
       the placement finder and the frame judge fail on changed, missing, extra and unflagged
       frames
   * - ``dv/tests/test_spy_unmarked.py``
     - A lane replaced by spy rows never written, whose presented words are compared with the spy
       model as zero words with ``phy_valid`` high, so the lane loses lock once and every maxima
       frame while it hunts is degraded. The lane returns to its PHY input in the cycle after
       PLAYBACK is cleared and locks again
   * - ``dv/unit/pi0``
     - Neutral-pion tag unit with a reference of its own: the worked example, the mass boundaries,
       separations, ties, the photon rule, both banks, restarts and reset under traffic (section
       1.1)
   * - ``dv/tests/test_pi0.py``
     - Neutral-pion tag at the pins in ECAL mode: the mass window in both cluster modes, the photon
       rule, ranking and ties, the largest separations (section 1.1)
   * - ``dv/tests/test_pi0_paths.py``
     - The tag with ENABLE clear, with erase, under a PID LUT parity error, in HCAL mode and under
       random settings (section 1.1)
   * - ``dv/tests/test_pi0_selector.py``
     - Type-3 slots of the selector at the pins: pair ET, saturation, ties, several leads per
       sender, HCAL sources and type-3 slots beside photon slots (section 1.1)
   * - ``dv/tests/test_pi0_commits.py``
     - 200 random commits of the pion settings under ECAL and selector traffic (section 1.1)
   * - ``dv/tests/test_pi0_timing.py``
     - Restart sweeps, latency in every mode and 2,000 fully occupied crossings with pions tagged
       (section 1.1)
   * - ``dv/chain/test_chain_pi0.py``
     - Pions on the four ECAL chips of the chain, ranked by the selector's type-3 slots (section
       1.1)

1.1 Neutral-pion tag
--------------------

The model forms the tag of section 9.8 of the interface specification in ``dv/model/pi0.py`` with
exact integers. The cluster model calls it for every ECAL crossing and places the tag in both
maxima frames, so every frame comparison of an ECAL test also compares bits 29:26. HCAL words keep
bits 29:26 zero. The selector model takes the neutral-pion inputs and the type-3 slots of sections
10.3 to 10.5, and the candidate word of a type-3 slot carries the pair ET, type 3 and the lead's
address. Tests can call ``pi0.pair`` and ``pi0.mass`` to build a stimulus of known M, while the
expected frames come from the chip and selector models.

``test_pi0_model.py`` checks the model against forms of its own, written from the specification.
The lead and partner are found by a search over every ordered pair of blocks, and M is taken from
the block and address of every tower in a NumPy map of section 3.4, so neither shares code with
the model. Type-3 slots are checked against the bit-serial threshold of section 10.4 rather than
the model's sort.

The tests of the feature are listed by file and function in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - File
     - Function
     - Checks
   * - ``test_pi0_model.py``
     - ``test_random_against_brute_force``
     - Random words with ETs from narrow and full ranges, all four flag values and bits 31:18 set
       at random, under random MIN_ET and ENABLE. The photons, the pair, M and the tag are
       compared with the search and the tower map, the window on, beside and around M
   * -
     - ``test_worked_example``
     - M = 7,800,000 for the example of section 9.8, tagged in a window of M alone and missed at
       LO = M + 1 and HI = M - 1
   * -
     - ``test_largest_mass``
     - ETs of 1023 at columns 0 and 15 and rows 0 and 31 give 1023 x 1023 x 1186 =
       1,241,183,394, below 2^31, in both orders of lead and partner
   * -
     - ``test_wrap_of_signed_differences``
     - Columns 0 and 15 give dc = 15 and rows 0 and 31 give dr = 31, in both orders, where a
       4-bit or 5-bit signed difference would read 1
   * -
     - ``test_ties_go_to_the_lower_block``
     - Equal lead and partner, three equal photons and a partner tied with a third photon
   * -
     - ``test_photon_rule``
     - Flags 00, 10 and 11 are no photons, ET at MIN_ET is none and MIN_ET + 1 is one, an
       electron above both photons is passed over
   * -
     - ``test_enable_and_photon_count``
     - ENABLE clear, one photon and no photon give no pair, three photons pair the two leading
   * -
     - ``test_register_widths``
     - MIN_ET is taken in 10 bits and the window in 31 bits
   * -
     - ``test_chip_words_random``
     - Shower crossings through the cluster model in both cluster modes, with erase and a random
       PID LUT. Bits 29:26 of both frames match the pair of their own bits 17:0, and no other bit
       moves against ENABLE clear
   * -
     - ``test_chip_worked_example``
     - The worked example built from towers, with erase on, in both cluster modes
   * -
     - ``test_chip_parity_takes_the_tag``
     - A PID LUT parity error gives flags 0, so no photon and no tag
   * -
     - ``test_hcal_mode_sends_no_tag``
     - HCAL words with flag bit 16 set by the combination and ECAL inputs with bits 31:18 set keep
       bits 29:26 zero, with and without ECAL energy added
   * -
     - ``test_pair_et_saturates``
     - ETs 700 and 700 give a type-3 candidate of ET 1023 with the lead's address and offsets
   * -
     - ``test_pair_et_ties_and_order``
     - Equal pair ETs in input order, COUNT 1 and 4, MIN_ET at and below a pair ET
   * -
     - ``test_pion_eligibility``
     - Bit 26 makes a neutral-pion input whatever the flags, an HCAL lane never does, and types 0
       to 2 are unchanged
   * -
     - ``test_own_block_and_several_leads``
     - A word naming its own block adds its own ET, and three leads of one sender are three inputs
   * -
     - ``test_random_type3_against_bit_search``
     - Random inputs with random tags and partners, COUNT 0 to 4, against the bit-serial
       threshold, with the offset words and a photon slot that bit 26 must not change
   * -
     - ``test_chip_to_selector``
     - Tagged words of the cluster model give the lead's pair ET in a type-3 slot
   * -
     - ``test_cover_points_of_the_tag``, ``test_cover_points_of_the_selector``
     - Each pion bin of section 4.4 is hit by a case of its own, and a tag inside a wide window
       hits no boundary bin
   * - ``dv/unit/pi0``
     - ``worked_case``, ``mass_boundaries``, ``largest_separation``, ``largest_mass``
     - The worked example, M at LO - 1, LO, HI and HI + 1, columns 0 and 15 and rows 0 and 31 in
       both orders, and the largest M at both ends of the window
   * -
     - ``equal_ets``, ``many_photons``, ``fewer_than_two``
     - Ties to the lower block, three to eight photons from a narrow ET range, no photon and one
   * -
     - ``min_et_boundary``, ``flag_values``
     - ET at MIN_ET and MIN_ET + 1 for MIN_ET 0 to 1023, and flags 00, 10 and 11
   * -
     - ``enable_per_bank``, ``bank_registers``
     - ENABLE, MIN_ET and the window of the crossing's bank, the other bank set to differ
   * -
     - ``random_crossings``, ``restarts``, ``reset_under_traffic``
     - 3,000 crossings ten cycles apart, crossings cut after any pair, and resets in mid-crossing
   * - ``test_pi0.py``
     - ``mass_window_2x2``, ``mass_window_3x3``
     - The worked example in both orders and pairs of M 7,800,560 to 7,800,562 under windows that
       put M at LO - 1, LO, HI and HI + 1, in each cluster mode
   * -
     - ``photon_rule``
     - Electron, both-flag and no-flag maxima and ET at MIN_ET are no photons, in both cluster
       modes and magnet polarities
   * -
     - ``ranking``
     - Two to eight photons, equal ETs in two, three and eight blocks, one photon and none
   * -
     - ``largest_separations``
     - Columns 0 and 15, rows 0 and 31 and the four corners in both orders, in windows of one M
   * - ``test_pi0_paths.py``
     - ``enable_clear``
     - ENABLE clear tags nothing and leaves every other bit of both frames unchanged
   * -
     - ``erase``
     - Erase keeps both photons, and the tag is in the maxima and unerased frames
   * -
     - ``parity_error``
     - A photon whose PID LUT read fails parity is no photon, and its crossing is degraded
   * -
     - ``hcal_mode``
     - HCAL maxima send bits 29:26 as zero, with and without ECAL energy, PI0 enabled
   * -
     - ``random_crossings``
     - Several photons per crossing under random settings and windows, LO above HI among them
   * - ``test_pi0_selector.py``
     - ``consecutive_crossings``
     - Type-3 slots on consecutive crossings whose leads and partners change every crossing
   * -
     - ``pair_et_saturation``, ``min_et_at_pair_et``
     - Pair ETs at and past 1023, 1022 below them, and MIN_ET at and below a pair ET near 600 and
       near 1023
   * -
     - ``pion_beside_photon_slots``, ``counts_and_ties``
     - A lead selected by a photon slot and a type-3 slot in one crossing, COUNT 0 to 4 with pair
       ETs tied across the cut
   * -
     - ``et_bits_7_to_4``
     - Candidate ETs with bits 7:4 set on both selector frames, compared in full
   * -
     - ``two_leads_per_sender``, ``partner_corners``, ``lead_of_et_zero``
     - Two or three leads of one sender, partners in and naming block 7, partners of ET 0, words
       naming their own block, a lead of ET 0 ranked by its pair ET and a pair ET of 0
   * -
     - ``hcal_lanes_with_bit_26``
     - Words of HCAL sources with bit 26 set are hadrons, never neutral-pion inputs
   * -
     - ``random_tags``
     - Random crossings of 16 sources with random tags and slot types 0 to 3 over six commits
   * - ``test_pi0_commits.py``
     - ``commits_ecal``, ``commits_selector``
     - 200 random commits of PI0_CTRL, the window and the other settings under ECAL traffic, and of
       slot types 0 to 3 under tagged selector inputs, no crossing mixed
   * - ``test_pi0_timing.py``
     - ``restart_ecal``, ``restart_selector``
     - Restart sweeps in ECAL mode with pairs left untagged by the window, and in selector mode with
       two type-3 slots beside a photon slot
   * -
     - ``latency_ecal``, ``latency_hcal``, ``latency_selector``
     - 38 cycles at every arrival phase with ENABLE set, tagged ECAL inputs or a type-3 slot
   * -
     - ``no_dead_time_ecal``, ``no_dead_time_selector``
     - 2,000 consecutive fully occupied crossings with pions tagged, and with type-3 slots
   * - ``dv/chain/test_chain_pi0.py``
     - ``pions_on_ecal_chips``
     - Photon pairs on all four ECAL chips with erase on, tagged in their windows and ranked by pair
       ET in the selector's type-3 slots beside a photon slot

2. Targets
==========

The requirements' targets and the tests that measure them are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Test
     - State
   * - Latency of at most 40 core cycles (target 1) and under four crossings (the summary) in every
       mode, identical for every crossing, asserted as at most 39 cycles
     - ``test_latency.py``, ``test_cluster_path.py::latency_ecal``, ``latency_hcal``,
       ``test_selector.py::no_dead_time``, ``test_position.py::selector_latency_phase0`` to
       ``phase9``, ``test_pi0_timing.py::latency_ecal``, ``latency_hcal``, ``latency_selector``
     - Measured in all three modes, with the offsets compared in every mode
   * - No dead time over 2,000 fully occupied crossings
     - ``test_cluster_path.py::no_dead_time``, ``test_selector.py::no_dead_time``,
       ``test_position.py::selector_no_dead_time``, ``test_pi0_timing.py::no_dead_time_ecal``,
       ``no_dead_time_selector``
     - Measured in ECAL and selector mode, with the offsets compared in both
   * - 200 random commits under traffic with no mixed crossing
     - ``test_commit_traffic.py::commits_ecal``, ``commits_hcal``, ``commits_selector``,
       ``test_position_commits.py``, ``test_pi0_commits.py::commits_ecal``, ``commits_selector``
     - Measured in every chip mode, whole frames with the offsets compared
   * - Failover costs at most four crossings, all degraded
     - ``test_failover.py::link_dies_mid_run``
     - Measured, 3 crossings with a spare in hunt and the sender one crossing late

3. Mutants
==========

The table ``dv/mutants/mutants.tsv`` holds deliberate one-line faults, each with the test that must
catch it. Its lines were drawn by ``dv/mutants/draw.py`` with ``shuf`` and a fixed random source, in
three steps. The first release's 30 rows were shared out over its units in proportion to their
size, and a unit's share joined the table when its own tests first passed. A top-up draw then
brought every unit of the requirements to at least two rows. A later draw only adds rows, and a row
leaves the table only when its line is gone or its mutant does not build. Rows m22 (the spy's
played valid bit) and m27 (the down-point failover latch) left when the playback multiplexer moved
behind the receiver's input register and the failover latches took the drop rule at a commit, and
a second top-up draw then gave the aligner row m42. Row m42 (the aligner's tag read decode) left
when the tag read strobe moved into the BX timer, and a third top-up draw gave the aligner row m43.
Row m06 (the particle ID's degraded bit carried from one block pair to the next) left when the
crossing header moved to a shift chain of its own, and a fourth top-up draw gave the particle ID
row m44. The position refinement unit, the first unit of a later feature, drew its share (m45 and
m46) at the first release's rate of rows per line with a floor of two rows, one control and one
data, when its own tests first passed. The neutral-pion tag unit drew its share (m47 and m48) in
the same way. The neutral-pion feature also changed lines of the particle ID, the top-n selector
and the configuration unit, and each of these got a growth unit (m49 to m53), whose pool holds
only the logic lines that the feature added or changed. Release 1.2.1 corrected defects in the BX
timer, the spare failover, the monitor and the HCAL combiner, and each of these got a growth unit in
the same way (m54 to m60), with its pool taken against the last commit of release 1.2. The drop of
every failover latch at an evaluation with failover disabled came later in the release and has a
growth unit of its own (m61 and m62), with its pool taken against the commit before it. The lines
that the release added to the top level are one declaration and two port connections, which no
operator changes, so the top level has no growth unit.

3.1 Draw
--------

The shares were set at the first draw from the sizes in the following table, and ``draw.py`` keeps
them frozen so that every later draw keeps its unit's share. Built units were counted from their
files, and the units still to come were estimated from the architecture.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Unit
     - Lines
     - Basis
     - Share
     - Top-up
   * - Lane receiver
     - 519
     - Counted
     - 1
     - 1
   * - BX timer
     - 190
     - Counted
     - 0
     - 2
   * - Aligner and halo transmitter
     - 709
     - Counted
     - 2
     - 1
   * - Tower image
     - 266
     - Counted
     - 1
     - 1
   * - Cluster former
     - 404
     - Counted
     - 1
     - 1
   * - Maximum finder
     - 214
     - Counted
     - 0
     - 2
   * - Particle ID
     - 365
     - Counted
     - 1
     - 1
   * - Output framer
     - 229
     - Counted
     - 1
     - 1
   * - Configuration unit
     - 1,375
     - Counted
     - 3
     - 0
   * - Top-n selector
     - 3,200
     - Estimated
     - 7
     - 0
   * - Spy and inject
     - 2,000
     - Estimated
     - 4
     - 0
   * - HCAL combiner
     - 1,400
     - Estimated
     - 3
     - 0
   * - Configuration registers of the new units
     - 1,200
     - Estimated
     - 3
     - 0
   * - Spare failover
     - 800
     - Estimated
     - 2
     - 0
   * - Monitor
     - 600
     - Estimated
     - 1
     - 1

The aligner row of the first draw (m03) left the table when its line was rewritten, so the aligner
and failover count the two failover rows, and the halo transmitter, a unit of its own for the
top-up, got one row beside m02. A line that holds a condition or a valid, enable, state, phase,
strobe, counter or lock signal is a control line, and every other logic line is a data line. The
share draw alternates the odd row of each unit between the two pools, and the top-up draws first the
kind that a unit lacks. The halo transmitter has no data line, so both of its rows are control
rows. Of the 57 rows in the table, 28 carry the control label and 29 the data label. Row m18
(``hcb_block_h3``) carries the control label although by this rule it is a data line, so 27 rows
are control lines by the rule. ``draw.py`` matches each name only as a whole part of a signal name.
Each row's fault is picked from five operators: invert a condition, swap and with or, change a
comparison, change a constant by one and swap the inputs of a mux.

The units of later features draw at the first release's rate of rows per line, with a floor of two
rows, as given in the following table. A new unit is sized by the lines of its file when its own
tests first passed. A growth unit is sized by the lines that the feature added to its unit's files,
and its pool is taken from ``git diff`` against the last commit before the feature, which
``draw.py`` holds as a constant.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Unit
     - Lines
     - Basis
     - Rows
   * - Position refinement
     - 295
     - Counted
     - m45 and m46
   * - Neutral-pion tag
     - 256
     - Counted
     - m47 and m48
   * - Particle ID, pion growth
     - 79
     - Added
     - m49 and m50
   * - Top-n selector, pion growth
     - 141
     - Added
     - m51 and m52
   * - Configuration unit, pion growth
     - 56
     - Added
     - m53
   * - BX timer, release 1.2.1
     - 40
     - Added
     - m54 and m55
   * - Spare failover, release 1.2.1
     - 5
     - Added
     - m56 and m57
   * - Monitor, release 1.2.1
     - 20
     - Added
     - m58
   * - HCAL combiner, release 1.2.1
     - 7
     - Added
     - m59 and m60
   * - Spare failover, failover disabled drop
     - 4
     - Added
     - m61 and m62

The configuration unit's growth has one row, below the floor, because the feature's new lines there
are declarations, case labels, port maps and binary constants, which no operator changes, and only
the slot count rule of the APB decoder is left. ``draw.py`` lets a growth unit take every line of
such a short pool. The monitor's growth has one row for the same reason. Its other changed logic
line is the reset branch of a new register, whose text row m41 already holds in the same file, and
a line's text is drawn once per file.

3.2 Runner
----------

``make mutants`` groups the rows by the model that their tests run on, which is ``epc_top`` with
every bound checker, or the unit testbench of ``dv/unit`` that a row's test names. Each group gets
one copy of ``rtl/`` in ``build/mutants/<model>``, in which every row's line is rewritten as
``(epc_mutant_sel == <row>) ? (new) : (old)`` around the smallest bracketed expression that holds
the change, or around the right-hand side of the line's assignment. The copied module reads
``epc_mutant_sel`` from the plusarg ``+EPC_MUTANT=<row>`` and selects no mutant without it. The
copy is built once, and every run of a row passes its plusarg through ``EPC_PLUSARGS``. A generate
condition must be constant, so a row on such a line (m05) gets a copy and build of its own with
the fault written in. So does a row whose change sits in neither round brackets nor an assignment
on its line (m44, the continuation line of a concatenation).

Every catching test is also run once on each copy with no mutant selected, as its baseline. A row
whose baseline fails fails the target. A failing test kills the mutant, and that includes a bound
checker and the testbench's cycle limit. A model that does not build, a test error and a run past
four times its baseline (never less than 120 s) are not kills. A row that no test can kill is
marked ``equivalent:`` with its reason and must carry an equivalence proof,
``dv/mutants/equiv/<row>.eqy``, which the target runs with eqy on a copy of the design and of the
mutant. A proof that fails, is undecided or has not finished after 1,800 s fails the target, and a
passing proof settles the row. eqy proves two partitions of a proof at a time (``eqy -j 2``), and
the proof holds two of the target's job slots while it runs. A row marked ``waived:`` is neither
killed nor proved, and at most two such rows may stand. The target fails unless every other row is
killed or settled by its proof. A row
whose line is no longer found, with runs of white space taken as one space, fails the target until
it leaves the table.

3.3 Results
-----------

The results of the last run of the table are given in the following table. A row that survived
the test drawn for its unit was given the test named in its result.

.. list-table::
   :header-rows: 1
   :widths: 6 14 8 14 32 26

   * - Row
     - Unit
     - Kind
     - Operator
     - Catching test
     - Result
   * - m01
     - Lane receiver
     - Control
     - Swap and/or
     - ``lane_rx`` unit ``valid_drop_every_word``
     - Killed by the receiver checker
   * - m02
     - Halo transmitter
     - Control
     - Invert condition
     - ``test_lane_path.py::lane_errors``
     - Killed
   * - m04
     - Tower image
     - Data
     - Constant by one
     - Proof ``m04.eqy``
     - Equivalent, proved
   * - m05
     - Cluster former
     - Control
     - Invert condition
     - ``cluster`` unit ``random_masks_3x3``
     - Killed, built alone
   * - m07
     - Output framer
     - Control
     - Change compare
     - ``test_lane_path.py::restart_window_phases``
     - Killed
   * - m08
     - Configuration
     - Control
     - Invert condition
     - ``test_registers.py::reset_values``
     - Killed
   * - m09
     - Configuration
     - Data
     - Change compare
     - ``test_commit.py::commit_at_bx_release_phase``
     - Killed
   * - m10
     - Configuration
     - Data
     - Constant by one
     - Proof ``m10.eqy``
     - Equivalent, proved
   * - m11
     - Top-n selector
     - Control
     - Invert condition
     - ``topn`` unit ``random_crossings``
     - Killed
   * - m12
     - Top-n selector
     - Control
     - Invert condition
     - ``topn`` unit ``random_crossings``
     - Killed
   * - m13
     - Top-n selector
     - Control
     - Swap and/or
     - ``topn`` unit ``random_crossings``
     - Killed
   * - m14
     - Top-n selector
     - Data
     - Swap and/or
     - ``topn`` unit ``random_crossings``
     - Killed
   * - m15
     - Top-n selector
     - Data
     - Swap and/or
     - ``topn`` unit ``random_crossings``
     - Killed
   * - m16
     - Top-n selector
     - Data
     - Swap and/or
     - ``topn`` unit ``random_crossings``
     - Killed
   * - m17
     - Top-n selector
     - Data
     - Constant by one
     - Proof ``m17.eqy``
     - Equivalent, proved
   * - m18
     - HCAL combiner
     - Control
     - Constant by one
     - Proof ``m18.eqy``
     - Equivalent, proved
   * - m19
     - HCAL combiner
     - Control
     - Swap mux inputs
     - ``test_hcal.py::parity_error_in_active_bank``
     - Killed. ``random_crossings`` did not catch it.
   * - m20
     - HCAL combiner
     - Data
     - Change compare
     - Proof ``m20.eqy``
     - Equivalent, proved
   * - m21
     - Spy
     - Control
     - Swap and/or
     - ``test_spy.py::inject_showers``
     - Killed
   * - m23
     - Spy
     - Data
     - Constant by one
     - ``test_registers.py::reset_values``
     - Killed. ``test_spy.py::inject_showers`` did not catch it.
   * - m24
     - Spy
     - Data
     - Swap and/or
     - ``test_spy.py::inject_showers``
     - Killed
   * - m25
     - Monitor
     - Data
     - Constant by one
     - Proof ``m25.eqy``
     - Equivalent, proved
   * - m26
     - Spare failover
     - Control
     - Swap and/or
     - ``test_failover.py::link_dies_mid_run``
     - Killed
   * - m28
     - Configuration
     - Control
     - Change compare
     - Proof ``m28.eqy``
     - Equivalent, proved
   * - m29
     - Configuration
     - Control
     - Swap and/or
     - ``test_registers.py::bank_views``
     - Killed
   * - m30
     - Configuration
     - Data
     - Change compare
     - ``test_registers.py::refused_values``
     - Killed. ``bank_views`` did not catch it.
   * - m31
     - Lane receiver
     - Data
     - Change compare
     - ``lane_rx`` unit ``tags_and_rows``
     - Killed
   * - m32
     - BX timer
     - Control
     - Swap and/or
     - ``test_lane_path.py::short_orbit``
     - Killed
   * - m33
     - BX timer
     - Data
     - Swap and/or
     - ``test_lane_path.py::short_orbit``
     - Killed
   * - m34
     - Halo transmitter
     - Control
     - Invert condition
     - ``test_lane_path.py::lane_errors``
     - Killed
   * - m35
     - Tower image
     - Control
     - Invert condition
     - ``test_cluster_path.py::random_crossings_3x3``
     - Killed. ``random_crossings_2x2`` did not catch it.
   * - m36
     - Cluster former
     - Data
     - Change compare
     - ``cluster`` unit ``random_masks_3x3``
     - Killed
   * - m37
     - Maximum finder
     - Control
     - Invert condition
     - ``cluster`` unit ``random_showers_both_modes``
     - Killed
   * - m38
     - Maximum finder
     - Data
     - Constant by one
     - Proof ``m38.eqy``
     - Equivalent, proved
   * - m39
     - Particle ID
     - Control
     - Invert condition
     - ``test_cluster_path.py::pid_lut_and_erase``
     - Killed
   * - m40
     - Output framer
     - Data
     - Change compare
     - ``test_cluster_path.py::random_crossings_2x2``
     - Killed
   * - m41
     - Monitor
     - Control
     - Invert condition
     - ``test_monitor.py::counts_over_random_crossings``
     - Killed
   * - m43
     - Aligner
     - Data
     - Change compare
     - ``test_lane_path.py::lane_errors``
     - Killed
   * - m44
     - Particle ID
     - Data
     - Constant by one
     - ``test_cluster_path.py::pid_lut_and_erase``
     - Killed, built alone
   * - m45
     - Position refinement
     - Control
     - Invert condition
     - ``dv/unit/cog::divider_sweep``
     - Killed
   * - m46
     - Position refinement
     - Data
     - Constant by one
     - Proof ``m46.eqy``
     - Equivalent, proved
   * - m47
     - Neutral-pion tag
     - Control
     - Swap and/or
     - ``dv/unit/pi0::random_crossings``
     - Killed by the pion checker
   * - m48
     - Neutral-pion tag
     - Data
     - Swap mux inputs
     - ``dv/unit/pi0::random_crossings``
     - Killed by the pion checker
   * - m49
     - Particle ID, pion growth
     - Control
     - Invert condition
     - ``test_pi0.py::ranking``
     - Killed by the pion result checker
   * - m50
     - Particle ID, pion growth
     - Data
     - Constant by one
     - Proof ``m50.eqy``
     - Equivalent, proved
   * - m51
     - Top-n selector, pion growth
     - Control
     - Invert condition
     - ``dv/unit/topn::pion_random_crossings``
     - Killed by the selector checker
   * - m52
     - Top-n selector, pion growth
     - Data
     - Swap and/or
     - ``dv/unit/topn::pion_random_crossings``
     - Killed by the selector checker
   * - m53
     - Configuration unit, pion growth
     - Control
     - Change compare
     - ``test_registers.py::bank_views``
     - Killed
   * - m54
     - BX timer, release 1.2.1
     - Control
     - Swap and/or
     - ``test_first_bcr_window.py::first_bcr_ecal``
     - Killed by the BX timer checker
   * - m55
     - BX timer, release 1.2.1
     - Data
     - Change compare
     - Proof ``m55.eqy``
     - Equivalent, proved
   * - m56
     - Spare failover, release 1.2.1
     - Data
     - Swap and/or
     - ``test_failover_disabled_latch.py::disabled_lane_frees_spare_0``
     - Killed by the failover latch checker
   * - m57
     - Spare failover, release 1.2.1
     - Data
     - Swap and/or
     - ``test_failover_commit.py::spare_moved_away``
     - Killed by the failover latch checker
   * - m58
     - Monitor, release 1.2.1
     - Control
     - Swap and/or
     - ``test_monitor_restart.py::release_phase_8``
     - Killed by the monitor count checker
   * - m59
     - HCAL combiner, release 1.2.1
     - Data
     - Change compare
     - ``test_hcal_entry_pair.py::phase0_level``
     - Killed by the HCAL checker
   * - m60
     - HCAL combiner, release 1.2.1
     - Data
     - Swap mux inputs
     - ``test_hcal_entry_pair.py::phase0_level``
     - Killed by the HCAL checker
   * - m61
     - Spare failover, failover disabled drop
     - Control
     - Swap and/or
     - ``test_failover_drop_probe.py::failover_off_drops_latch``
     - Killed by the failover latch checker
   * - m62
     - Spare failover, failover disabled drop
     - Data
     - Swap and/or
     - ``test_failover_drop_probe.py::failover_off_drops_latch``
     - Killed by the failover latch checker

Row m61 leaves the design unchanged while failover is disabled, but with failover enabled it drops
every latch at every evaluation, so a lane that still fails is latched and counted again. Row m62
makes every lane that is not dropped read the spare. Both are killed before the epoch with failover
disabled.

The last ``make mutants``, in the CI run of section 6 of the release notes, killed 46 rows and
proved 11 equivalent, and no row is waived. A killed mutant fails early, so most of the target's
time goes to the eqy proofs and the ``epc_top`` build. The proof of m04 reads the whole top level
and takes the pion unit as a black box. The proofs of m04, m17 and m55 try eqy's SAT strategy
before the sby strategy.

The failover latch checker of m56 and m57 is ``epc_align_failover_checker`` in
``dv/sva/epc_align_checker.sv``. Row m57 survives the test drawn for its unit, because the commit
in that test changes LANE_ENABLE alone, so no lane is moved and the one latched lane is dropped by
the rule for lanes that are not live in either design. ``test_failover_commit.py`` moves SPARE away
from a latched lane. There the mutant drops the latch of a moved lane at every evaluation in the
new bank, not only at the first, and the failover latch checker, whose own drop rule keeps the
latch after the first evaluation, sees a failover counted without a new latch.

3.4 Equivalent rows
-------------------

The eleven rows in the following table change nothing that can be seen at a port or by a bound
checker, and each is shown equivalent by its eqy proof in ``dv/mutants/equiv``. Eight of them give a
register that is read only under a valid or a write strobe a different reset value. Their proofs
keep the register and its valid out of the match points, so that the two are proved together by
induction, and leave the units that the fault cannot reach as black boxes. The proof of m10 takes
the APB and setup state as one partition with eqy's SAT strategy.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Design line
     - Reason
   * - m04
     - ``twr_ps_bx_o <= 12'd0``
     - The preshower BX of the tower image feeds only the particle ID, where only the bound checker
       reads it, so it is removed as unused in both designs.
   * - m10
     - ``cfg_wr_bits_o <= 32'd0``
     - Every reader of the APB write bits is gated by the write enable, which needs PREADY and the
       registered write flag, and both are set only in the cycle that loads the bits.
   * - m17
     - ``sel_idx_s1 <= 3'd0``
     - The selector input index is loaded in every cycle and read only with its stage valid, which
       is low out of reset.
   * - m18
     - ``hcb_block_h3 <= 3'd0``
     - The HCAL block at stage 3 is read only with the stage valid, which rises in the cycle after
       the block is loaded.
   * - m20
     - ``hcb_et1_h5 > hcb_et0_h5``
     - Both comparisons pick the larger of two ET values, and they agree when the two are equal.
   * - m25
     - ``mon_idx_s1 <= 3'd0``
     - The monitor block index is loaded in every cycle and read only with its stage valid, which is
       low out of reset.
   * - m28
     - ``cfg_wr_addr_i < LANE_FIRST_WORD``
     - The first lane word decodes to global word 0, the read-only ID register, which no global
       write case selects.
   * - m38
     - ``mxf_group_s1 <= 3'd0``
     - The maximum finder group index is read only with its stage valid, which is low until a
       stream word has loaded both.
   * - m46
     - ``cog_odd_pair_q <= 2'd0``
     - The held pair of the position refinement is read only while its held-block flag is set,
       which needs a pair strobe that loads it first. The proof keeps the flag and the block
       numbers and valids of every stage out of the match points, at a depth of 8.
   * - m50
     - ``pid_pair_o <= 2'd0``
     - The pair number that the particle ID passes to the pion unit is read only with its pair
       valid, which is set only in the cycle after the number is loaded. The proof keeps the
       number, its valid and the pion unit's stage-0 wires out of the match points.
   * - m55
     - ``(OFS_DOWN_TAG == PHASE_ZERO)``
     - The left tag is read at offset 0, so the first arm of the tag copies' reset address always
       gives the left point's reset sequence and the down-tag arm is never taken. Both designs
       elaborate to the same logic, and the proof matches every register.

A row settled by a passing proof is not a waiver, so none of the eleven counts against the limit of
two waived rows, and no row of the table is waived.

4. Coverage
===========

4.1 Measurement
---------------

``make coverage`` builds every model of ``make test`` again with Verilator line coverage
(``dv/sim.py --coverage``) in ``build/cov`` and runs the whole test suite on them. Both targets
build their models and start pytest through the same two Makefile commands, with the same options
and test list, so ``make coverage`` runs and checks exactly the tests of ``make test``. The coverage
models keep the bound checkers, the assertions and random initial state. Toggle and expression
coverage are not built.

Every simulation of a coverage model writes its own coverage file into its run folder, and a run
that leaves none fails its test. ``dv/coverage/report.py`` reads every coverage file, merges them
with ``verilator_coverage`` into ``build/cov/coverage.dat`` with annotated sources in
``build/cov/annotate``, and reports each source file of ``rtl/epc_top.f`` as one unit, with the
points of all instances of its module added up. A line is covered when a point that spans it was
hit. The branches are the if and else arms, the case items and both arms of every conditional
operator. The points of the bound checkers, the unit testbenches and the chain wrapper are not
counted.

The target is 90 percent of the lines and 90 percent of the branches of every unit, and every bin
of section 4.4 hit. The report fails in each of the following cases:

* no coverage file, or a run folder with a results file and no coverage file
* a coverage file without the Verilator header or without a point, or a line of one that cannot
  be parsed
* a unit without points that is not listed as such, or a unit whose every point is excluded
* a line point without a span
* a unit with no line, or with no branch unless it is listed as having none
* an exclusion that names a point that is missing or hit, or a file that is not a unit
* a unit below the target
* a bin that is unhit and not listed with a reason, a listed bin that is hit, or a bin file that
  cannot be read

``verilator_coverage`` drops a line that it cannot read without an error, so the report parses
every coverage file itself and uses the merged file for the annotated sources only. Each case of
the list was run on a build folder prepared for it and failed with its own message, and the same
folder with every point and bin hit passed.

``make coverage`` runs ``make test`` with ``LINE_COVERAGE=1``, which builds the models with line
coverage in ``build/cov`` and records the functional bins, and then the report. It fails when the
test run fails and when the report fails, and prints which of the two did. CI runs the suite this
way only (section 4.5), so a test that fails in ``make test`` fails CI whatever the coverage.
``make test`` without ``LINE_COVERAGE=1`` builds the plain models and runs the suite without
coverage.

4.2 Results
-----------

``dv/coverage/report.py`` prints the lines and branches of every unit of ``rtl/epc_top.f`` and the
bins hit. The totals of the last CI run are given in section 6 of the release notes. Note that
Verilator places line points in always blocks only, so a continuous assignment counts through the
conditional operators it holds and not as a line.

4.3 Exclusions
--------------

The points of the following table cannot be reached and are excluded, each with its reason, in
``dv/coverage/exclusions.tsv``, which the report reads and counts. A point is named by its first
line and, where the line holds several points, by its arm.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - ``epc_monitor_popcount.v``, whole unit
     - Continuous assignments only, where Verilator places no point. The adder tree is checked
       through the monitor counts of ``test_monitor.py``.
   * - ``epc_crc16_d32.v``, ``epc_align_xbar.v``, ``epc_topn_count.v`` and
       ``epc_topn_prefix.v``, branches
     - These files have line points but no branch point. Their logic is built in loops of AND-OR
       terms or conditional operators inside continuous assignments, where Verilator places no
       branch point.
   * - ``epc_topn_count.v`` lines 12 and 17
     - Body and loop of the constant function ``levels_for``, evaluated at elaboration only
   * - ``epc_topn_slot.v`` lines 165, 171 and 172
     - Body and loops of the constant function ``index_planes``, evaluated at elaboration only
   * - ``epc_out_framer.v`` line 124, else arm
     - Chip mode 3 is refused by every MODE write and both banks reset to mode 0, so a crossing
       outside selector mode is always in ECAL or HCAL mode.
   * - ``epc_hcal_lut.v`` line 125, else arm
     - The configuration unit drops its window request on the edge that enters ``WIN_DONE``, and
       the next window access needs a new APB setup phase, so the request is never high there.

4.4 Functional coverage
-----------------------

The bins of the following table are defined in ``dv/tb/fcov.py``. They are recorded by the model
while it computes the expected output of a simulation, and by the environment from the register
writes accepted at the APB pins, so every test that uses the model or the environment records
them. Bins are recorded only in simulations run by ``make coverage``, where each simulation writes
the bins it hit to ``build/cov/fcov``. A degraded cause is binned when a lane that the crossing
consumes fails for that reason, found from the receiver's record of the frame meant for the slot. The
setup write bin is recorded by the timeline for a crossing disturbed by an ORBIT_LEN or DELAY write
that moves the timeline. A crossing before the first BCR or inside the window of a BCR that moves
the timeline is not binned as one. The bin is hit by ``test_setup_traffic.py`` (``orbit_under_traffic``,
``delay_under_traffic``), ``test_delay_dead_lane.py`` and the delay and orbit tests of
``test_silent_frames.py``.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Group
     - Bins
     - Recorded by
   * - Mode and cluster size
     - ECAL and HCAL mode each with 2x2 and 3x3 clusters, selector mode
     - Cluster and selector model
   * - Commit
     - A commit taking effect, one at the last BX ID of the orbit, one at BX ID 0, an armed commit
       withdrawn by DISARM
     - Chip model, environment
   * - Degraded cause
     - CRC error, BX ID mismatch, lane ID mismatch, lane in realignment, lane failing with
       failover enabled, sender's degraded bit, PID LUT parity, HCAL match LUT parity, setup write
       that moves the timeline, BCR that moves the timeline
     - Lane path, chip and cluster model
   * - Failover
     - Latch set at the main, left halo and down halo read points, a latch dropped because its
       point no longer evaluates the lane, FAILOVER_CLEAR
     - Lane path model, environment
   * - Parity
     - PID LUT read and HCAL match LUT lookups of slots 0 to 3 with a parity error, PARITY_INJECT
     - Cluster model, environment
   * - Selector
     - COUNT 0 with an eligible input, COUNT 1 to 4 with the slot filled, more eligible inputs
       than COUNT, equal ET on both sides of the COUNT cut, an input of the slot's type with ET
       equal to MIN_ET, which is not eligible
     - Selector model
   * - Position
     - A nonzero offset in ECAL and HCAL mode with each cluster size, a 2x2 offset of 4 and a 3x3
       offset of 6 in either direction, a quotient exactly half way, a maximum of raw sum 0, a 3x3
       block without a qualified candidate, a saturated maximum, a cluster with a nonzero tower cut
       off by a mask and one that takes a halo tower, an erased maximum with offsets in the
       unerased frame, an HCAL maximum with and without ECAL energy added, and selector slots with
       offsets forwarded for four and for one to three candidates
     - Cluster and selector model
   * - Neutral-pion tag
     - A pair tagged, missed below PI0_MASS_LO and above PI0_MASS_HI, tagged with M equal to LO
       and equal to HI, ENABLE set with fewer than two photons, ENABLE clear with two or more,
       three or more photons, photons of equal ET, an electron maximum above MIN_ET, a photon-only
       maximum with ET equal to MIN_ET, a pair tagged in 3x3 mode, a pair in columns 0 and 15 and
       one in rows 0 and 31
     - Cluster model (``pi0.cover``)
   * - Neutral-pion selection
     - A type-3 slot selecting an input, a type-3 candidate with its pair ET saturated, one input
       selected by a photon slot and a type-3 slot, a type-3 candidate whose pair ET equals that
       of another eligible input
     - Selector model
   * - Masks
     - Join-right of column 15 cut (halo column split), join-up of row 31 cut (halo row split), a
       join cut inside the chip (cell size)
     - Cluster model
   * - Spy
     - Capture stopped by its trigger and by a write, a capture that wrapped past row 255,
       SPY_TRIGGER_BX or SPY_POST written during a capture, readout or load of each of the four
       RAMs
     - Spy model, environment
   * - Inject
     - Played frame with a marker and regenerated BX ID and CRC, played frame without a marker,
       some lanes and all 24 lanes replaced, PLAYBACK cleared
     - Spy model, environment
   * - Monitor
     - MON_CTRL snapshot and clear, a crossing left out because a BCR cut its release
     - Spy model, environment

The bins of HCAL parity in slots 0 and 3 are meant for ``test_hcal_parity_slots.py``, the bin of
a played frame without a marker for ``test_spy_unmarked.py``, the bin of a dropped latch for
``test_failover_disabled_latch.py`` and the bin of a cut crossing for ``test_monitor_restart.py``.
The 17 position bins are meant for ``test_position.py``, ``test_position_restart.py`` and
``test_position_commits.py``.

The 18 neutral-pion bins are recorded from the crossings that the model computes, the tag bins for
ECAL crossings only. The tag bins are meant for ``test_pi0.py``, ``test_pi0_paths.py`` and
``test_pi0_timing.py``, and the selection bins for ``test_pi0_selector.py`` and
``test_chain_pi0.py``. ``test_pi0_model.py`` switches recording on and hits each of them with a
case of its own.

4.5 Run time and CI
-------------------

CI runs the test suite once, as ``make coverage``, which runs ``make test`` on the coverage models,
so both targets run and check the same tests. The last CI run took 15 min 52 s on an otherwise
idle machine (section 6 of the release notes), and a second build and pass of the suite on the
plain models would leave little margin under the half hour that CI aims at, the less so beside a
layout.

CI does not build the plain models, so a fault that only a plain build would show is not seen
there. The two builds differ in ``--coverage-line`` alone, and Verilator draws the random initial
value of each variable from its scope and name, so both kinds of model start from the same state.
The bins are recorded by reading the design and the model only, and no check depends on them.

5. Gate-Level Simulation
========================

``make gatesim`` simulates the netlist that ``make synth`` writes for the full-size ``epc_top``, and
refuses a netlist that is missing or older than any RTL file. It runs outside CI. Yosys reads the
Liberty files of the synthesis run without ``-lib`` and writes them as Verilog models into
``build/gate``, with the unused inverted state of every flop model removed. The models have no
initial block, so every flop and every macro row starts at X in Icarus. The five macros are
simulated by the project's own models in ``dv/gate/macros``, which follow the pins and behaviour that
the RAM wrappers assume. A single-port SRAM gives unknown read data after every cycle without a
read, and a register file holds its read data while ``ren_in`` is low.

Icarus compiles the netlist without its nodangle pass, which merges the identical clock events of
the 55,000 flops one at a time and did not finish in 18 minutes in the Icarus compile of
``make gatesim``. The pass only removes unused nets and events. ``make gatesim`` therefore points
``iverilog -B`` at a copy of the Icarus setup in ``build/gate/ivl`` whose configuration leaves it
out.

Before any simulation Yosys flattens the netlist and checks that it holds no latch, clock gate or
scan flop, and that the clock pin of every flop and macro is the ``clk`` port itself. Every flop is
then clocked with no cell in its clock path. The flops in front of the aligner's register files
take the falling edge, half a cycle from every rising edge, so the zero-delay simulation has no race
between flops.

5.1 Reset from X
----------------

``dv/gate/epc_gate_reset_tb.v`` holds every input low except ``rst_n``, which it asserts a quarter
cycle after the start, holds for four rising edges and releases between two edges. The outputs are
sampled at every falling edge. In reset they must be known and at the values of section 1.1 of the
interface specification. From the release on, up to the edge at which the block leaves reset and
for 400 cycles after it, every output bit must be 0 or 1. The check also fails when every output is
already known before the reset, because the netlist would then not have started from X. The ports
checked are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Port
     - Class
     - Checked value in reset
   * - ``apb_pready``
     - Control
     - 0
   * - ``apb_pslverr``
     - Control
     - Known
   * - ``out_valid``
     - Control, frame marker
     - 0 on every lane
   * - ``irq``
     - Control, interrupt
     - 0
   * - ``apb_prdata``
     - Data
     - Known
   * - ``out_data``
     - Data
     - 0

The block has no link control output, and the frame header is a word of ``out_data`` that
``out_valid`` marks.

5.2 Top-level test
------------------

``dv/gate/run.py`` builds an Icarus model of the netlist with the cell and macro models and runs
``test_cluster_path.py::latency_ecal`` on it through ``dv/sim.py``, unchanged. The test drives 40
ECAL crossings of mixed showers at the minimum alignment with two commits, compares every maxima
and candidate frame with the model and measures the latency. The bound checkers are not bound to
the netlist, because the signals they name do not survive synthesis.

5.3 Results
-----------

The figures of the last ``make gatesim``, on the netlist of the present RTL, are given in the
README. A copy of the reset testbench that never asserts ``rst_n`` failed on every sample, so the
reset check can fail.

6. CI Run Time
==============

``bash .ci/run`` starts ``make lint``, ``make elab``, ``make formal`` and ``make mutants`` in the
background and then runs ``make coverage`` in the foreground, which builds the coverage models and
runs every test of ``make test`` on them (section 4.5). The run ends when the last of these targets
ends. The release notes give the time of the whole run, 15 min 52 s in the last one, and not the
time of each target.

``make test`` builds its models side by side, the ``epc_top`` model, the chain model and one
model per unit testbench, and starts pytest only when the last of them is done. pytest ends when
the worker with the longest list of long tests ends. The ``epc_top`` and chain models of
``make coverage`` and the ``epc_top`` copies of ``make mutants`` are compiled at the start of the
run, beside the eleven eqy proofs and the proofs of ``make formal``, so the eight cores are shared
by all of these until the builds are done. Most of a model build is the C++ compile of the model
code, which ``dv/sim.py`` compiles at -O1, with the runtime library at -O2.

``dv/conftest.py`` starts the long tests first, longest first, and places one short test after
each of them. An xdist worker is handed two tests at a time and runs the second after the first,
so two long tests next to each other in the list would run one after the other on one worker.
``make mutants`` has eqy prove two partitions of a proof at a time.
