===============================
Epicenter-L0CALO Test Plan
===============================

The block is tested with cocotb on Verilator against one transaction-level Python model written
from the interface specification (``dv/model``). Top-level tests drive the 24 PHY lanes through
serializer models at per-lane skews and phases, configure the block with cocotbext-apb, parse every
output frame and compare it with the model. Every simulation starts from random initial state
(``+verilator+rand+reset+2``) with the bound checkers of ``dv/sva`` and assertions on. Stimulus comes
from NumPy generators on fixed seeds.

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
     - Register names, addresses and reset values agree between ``sw/epc_regs.h``,
       ``rtl/include/epc_regs.vh`` and the specification
   * - ``dv/tests/test_cluster_model.py``
     - The model's 2x2 and 3x3 sums, local maxima and block maxima against SciPy ``ndimage`` on showers
       over a 5 to 10 percent background
   * - ``dv/unit/lane_rx``
     - Receiver unit: sync, loss of sync, CRC errors at every word, marker errors, ``phy_valid``
       drops, every counter with saturation and clear, BX latency and window checks, slot valid and
       pending rules
   * - ``dv/unit/cluster``
     - Cluster former with maximum finder: sums, saturation, local maxima, fraction test, block
       maxima and ties in both modes
   * - ``dv/tests/test_selector_model.py``
     - The selector model's sort against a threshold count of the highest eligible inputs, typing,
       the candidate word layout and the SEL_SLOT fields
   * - ``dv/unit/topn``
     - Top-n selector unit: random crossings with a random epoch each, crossings 10 to 16 cycles
       apart, every input nonzero back to back, 128 equal inputs, ties at the threshold, COUNT 0 to
       4 with fewer eligible inputs, ET at and above MIN_ET, saturated inputs, slot types, changes of
       the bank not in use, reset in mid-crossing and a crossing in the first cycle after it
   * - ``dv/unit/topn_small``
     - The same selector at four sources (``NUM_SOURCES`` = 4): random crossings, gaps, back to back,
       changes of the bank not in use and reset under traffic
   * - ``dv/tests/test_smoke.py``
     - Reset, ID registers, idle output framing and lane lock
   * - ``dv/tests/test_registers.py``
     - Reset values, both bank views, refused writes (DELAY among them while a commit is armed or its
       bank in use), byte strobes, wait states, pulse and clear
       registers, interrupts, reset under traffic and an access in the first cycle after reset, the
       HCAL match LUT window (views, strobes, refusals, wait states against lookups, a write waiting
       across a commit) and an HCAL lookup parity error
   * - ``dv/tests/test_commit.py``
     - Commit at a programmed BX ID, epoch ring across the orbit wrap, H_DOWN = ALIGN - 1, DISARM,
       requests meeting at the commit, a mode change under traffic
   * - ``dv/tests/test_commit_traffic.py``
     - 200 random commits under traffic in each chip mode, every crossing compared with the model
       under the epoch its frames report, ARM and shadow writes refused while the bank is
       in use, the epoch wrapping past 15, BCRs on the orbit wrap. COMMIT_BX on the orbit wrap at
       ALIGN 1 and 31, commits at a timeline move, in a lane's realignment and across chip modes
   * - ``dv/tests/test_clears.py``
     - A counter clear, an IRQ_STATUS clear and a PARITY_STATUS clear in each cycle around a
       recurring event, BCR_ERRORS counting to saturation
   * - ``dv/tests/test_setup_traffic.py``
     - BCR_OFFSET, LANE_LATENCY, ORBIT_LEN and DELAY written under traffic, compared with the model
       of section 5.4 frame by frame
   * - ``dv/tests/test_lane_path.py``
     - Clean traffic at random skews, CRC errors, realignment, BX mismatch and latency steps, window
       and check-cycle boundaries, a header pointing at a pending slot, orbit 3564 wraps, orbit 100,
       BCR errors, a timeline-moving BCR in every phase with the restart window checked at the pins,
       a dead lane over repeated slot and BX pairs, reset under traffic, a lane frame in
       the first cycle after reset and the cycle of the LANE_STATUS sync changes
   * - ``dv/tests/test_latency.py``
     - Latency at every arrival phase 0 to 9 at the minimum alignment setting, in ECAL, HCAL and
       selector mode
   * - ``dv/tests/test_cluster_path.py``
     - Both cluster modes against the model, equal maxima, saturation, 3x3 fractions, halo disabled
       at the split, cell-size masks, magnet polarity, PID LUT and erase, a parity error in the
       active bank, HCAL mode, 2,000 fully occupied crossings, latency in ECAL and HCAL mode
   * - ``dv/chain/test_chain.py``
     - Chain of four ECAL chips, an HCAL chip and a selector (``doc/chain.rst``): showers across
       every chip boundary and the four-chip corner, halo disabled at a split, a CRC error two chips
       away from the selector, random showers end to end to the candidates, erase in front of an
       HCAL cluster. Every frame of every chip is compared with its own model run
   * - ``dv/tests/test_hcal_model.py``
     - The HCAL combination of the model against an array form of the rule and against the
       directed cases worked out by hand, the failover cost of the model against the costs derived
       in the specification, and a FAILOVER_CLEAR in the evaluation cycle of a point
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
       lane is latched, HCAL and selector mode
   * - ``dv/tests/test_selector.py``
     - Selector mode against the chip model: random maxima, skews and remap, a CRC error and a
       sender's degraded bit on a source lane, SOURCE_KIND per lane, SEL_SLOT changed by commits
       under traffic with every crossing matched against both banks, three particle types with more
       than COUNT inputs each, 2,000 fully occupied crossings, reset under traffic
   * - ``dv/tests/test_spy_smoke.py``
     - Directed checks: a triggered capture read back against the pins at sampled rows of
       all four RAMs, a capture that never triggers stopped by software, a reset in mid-capture with
       the RAM rows reading zero afterwards, a reset in mid-playback after which the lanes lock on
       their PHY input, and a loaded tower pattern replayed on 16 lanes with
       wrong BX IDs and CRC words, which must lock every lane without errors and give monitor counts
       in whole crossings, before and after a snapshot with a clear
   * - ``dv/tests/test_spy.py``
     - Captures checked at sampled rows of all four RAMs against the pins and ``out_data``, and in
       SPY_STATUS against the window of the model: a trigger on BX 0 after the wrap of a
       100-crossing orbit, a trigger that never comes stopped by software, SPY_TRIGGER_BX and
       SPY_POST rewritten before and after the trigger, a stop write in the last captured cycle and
       one cycle earlier. Refused SPY_ADDR, SPY_DATA and SPY_CTRL writes and the wait states. Shower
       frames with a stale BX ID and a bad CRC played into 16 tower lanes at five lane latencies,
       across a BCR that moves the timeline, then into 8 of them beside 8 live lanes, then stopped,
       with the maxima and unerased frames compared with the model every time. ECAL shower maxima
       played into eight selector lanes against the selector model. A reset in mid-capture and in
       mid-playback with a read waiting as rst_n rises, after which every spy row reads zero and the
       live monitor counts start again
   * - ``dv/tests/test_monitor.py``
     - Snapshots with and without a clear at shifting phases over random shower crossings with two
       CRC faults, checked against whole-crossing sums of the model at two thresholds. SNAPSHOT
       with CLEAR at all ten phases without a crossing counted twice, a threshold change while
       counting, and threshold 0 in selector, HCAL and ECAL mode

2. Targets
==========

The requirements' targets and the tests that measure them are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Test
     - State
   * - Latency at most 40 cycles in every mode, identical for every crossing
     - ``test_latency.py``, ``test_cluster_path.py::latency_ecal``, ``latency_hcal``
     - Measured in all three modes
   * - No dead time over 2,000 fully occupied crossings
     - ``test_cluster_path.py::no_dead_time``, ``test_selector.py::no_dead_time``
     - Measured in ECAL and selector mode
   * - 200 random commits under traffic with no mixed crossing
     - ``test_commit_traffic.py::commits_ecal``, ``commits_hcal``, ``commits_selector``
     - Measured in every chip mode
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
leaves the table only when its line is gone or its mutant does not build.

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
rows. Of the 40 rows in the table, 21 are control rows and 19 are data rows. Each row's fault is
picked from five operators: invert a condition, swap and with or, change a comparison, change a
constant by one and swap the inputs of a mux.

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
the fault written in.

Every catching test is also run once on each copy with no mutant selected, as its baseline. A row
whose baseline fails fails the target. A failing test kills the mutant, and that includes a bound
checker and the testbench's cycle limit. A model that does not build, a test error and a run past
four times its baseline (never less than 120 s) are not kills. A waived row must carry an
equivalence proof, ``dv/mutants/equiv/<row>.eqy``, which the target runs with eqy on a copy of the
design and of the mutant, and a proof that has not finished after 1,800 s fails. The target fails unless every row is killed or waived with a passing
proof, and at most two rows may be waived.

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
     - None
     - Waived, equivalent, proof passed
   * - m05
     - Cluster former
     - Control
     - Invert condition
     - ``cluster`` unit ``random_masks_3x3``
     - Killed, built alone
   * - m06
     - Particle ID
     - Data
     - Swap and/or
     - ``test_cluster_path.py::pid_lut_and_erase``
     - Killed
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
     - None
     - Waived, equivalent, proof passed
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
     - None
     - Waived, equivalent, proof passed
   * - m18
     - HCAL combiner
     - Control
     - Constant by one
     - None
     - Waived, equivalent, proof passed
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
     - None
     - Waived, equivalent, proof passed
   * - m21
     - Spy
     - Control
     - Swap and/or
     - ``test_spy.py::inject_showers``
     - Killed
   * - m22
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
     - None
     - Waived, equivalent, proof passed
   * - m26
     - Spare failover
     - Control
     - Swap and/or
     - ``test_failover.py::link_dies_mid_run``
     - Killed
   * - m27
     - Spare failover
     - Data
     - Swap and/or
     - ``test_failover.py::link_dies_mid_run``
     - Killed
   * - m28
     - Configuration
     - Control
     - Change compare
     - None
     - Waived, equivalent, proof passed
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
     - None
     - Waived, equivalent, proof passed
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

The last run of the whole table, ``make mutants JOBS=3`` on a machine shared with other builds
(load average about 20 on eight cores), took 1,133 s of wall time and 2,399 s of processor time.
It killed all 32 active rows, and all eight proofs of the waived rows passed, the longest (m17)
in 707 s. The target failed only on the number of waived rows. Most of the processor time went to
the ``epc_top`` build and the eqy proofs, while a mutant run takes 2 to 20 s, because a killed
mutant fails early. A run on an idle eight-core machine has not been made.

3.4 Equivalent rows
-------------------

The eight rows in the following table change nothing that can be seen at a port or by a bound
checker, and each is shown equivalent by its eqy proof in ``dv/mutants/equiv``. Six of them give a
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

The requirements allow two waived rows, so ``make mutants`` fails with eight. The shortfall is
listed in the known issues.
