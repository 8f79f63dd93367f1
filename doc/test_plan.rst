===============================
Epicenter-L0CALO Test Plan
===============================

The block is tested with cocotb on Verilator against one transaction-level Python model written
from the interface specification (``dv/model``). Top-level tests drive the 24 PHY lanes through
serializer models at per-lane skews and phases, configure the block with cocotbext-apb, parse every
output frame and compare it with the model. Every simulation starts from random initial state
(``+verilator+rand+reset+2``) with the bound checkers of ``dv/sva`` and assertions on. Stimulus comes
from NumPy generators on fixed seeds.

The formal proofs of ``make formal`` and the checkers that run the same properties in simulation
are described in ``doc/formal.rst``.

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
catch it. Its lines were drawn once by ``dv/mutants/draw.py`` with ``shuf`` and a fixed random
source, out of 30 for the units of the first release, in proportion to each unit's size. A unit's
share joins the table when its own tests first pass, and a later draw only adds rows.

3.1 Shares
----------

The sizes behind the shares are given in the following table. Built units are counted from their
files. The sizes of the units not built yet are estimated from the architecture, which together
with about 1,800 lines of top level and shared files puts the first release near 15,300 lines.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Lines
     - Basis
     - Rows
   * - Lane receiver
     - 519
     - Counted
     - 1
   * - BX timer
     - 190
     - Counted
     - 0
   * - Aligner and halo transmitter
     - 709
     - Counted
     - 2
   * - Tower image
     - 266
     - Counted
     - 1
   * - Cluster former
     - 404
     - Counted
     - 1
   * - Maximum finder
     - 214
     - Counted
     - 0
   * - Particle ID
     - 365
     - Counted
     - 1
   * - Output framer
     - 229
     - Counted
     - 1
   * - Configuration unit
     - 1,375
     - Counted
     - 3
   * - Top-n selector
     - 3,200
     - Estimated
     - 7
   * - Spy and inject
     - 2,000
     - Estimated
     - 4
   * - HCAL combiner
     - 1,400
     - Estimated
     - 3
   * - Configuration registers of the new units
     - 1,200
     - Estimated
     - 3
   * - Spare failover
     - 800
     - Estimated
     - 2
   * - Monitor
     - 600
     - Estimated
     - 1

Within a unit, a line that holds a condition or a valid, enable, state, phase, strobe, counter or
lock signal is a control line, and every other logic line is a data line. The draw alternates the
odd row of each unit between the two pools, so half of all rows are control lines. Each row's
fault is picked from five operators: invert a condition, swap and with or, change a comparison,
change a constant by one and swap the inputs of a mux.

3.2 Runner
----------

``make mutants`` applies every row to a copy of ``rtl/`` in ``build/mutants/<id>``, found by the
text of its line, builds the model that the row's test needs and runs that one test. A top-level
model is built with only the mutated module's checker and without C++ optimization. A failing test
kills the mutant. A model that does not build, a test error or a run past 600 s is not a kill.
Every catching test is also run on the unmodified design, and a test that fails there fails the
target. The target fails unless every row is killed or waived, and at most two rows may be waived.
A row whose line cannot be found any more is reported and leaves the table.

3.3 Results
-----------

The first run of the table gave the results in the following table. A row that survived its first
test was given the test named in the table, which was then run against the same mutant model. A
second run of the whole table, on the RTL with the selector, HCAL combiner and failover merged,
killed all eight active rows. A third run, after row m03 left the table, killed the seven active
rows in 407 s on three processes, with 623 s of processor time. That puts ``make mutants`` at about
two minutes on eight processes, an estimate because no run was made on an idle eight-core machine.
After the halo restart window of the output framer was widened, row m07 was run again and survived
``bcr_errors``, ``first_bcr_mid_crossing`` and ``short_orbit``. It is killed by
``test_lane_path.py::restart_window_phases``, which moves the timeline with a BCR in every phase at
RELEASE_PHASE 9, so that a halo frame leaves in the last cycle of its window.

.. list-table::
   :header-rows: 1
   :widths: 6 12 10 18 30 24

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
     - ``valid_drop_every_word``
     - Killed by the receiver checker. ``tags_and_rows`` did not catch it.
   * - m02
     - Halo transmitter
     - Control
     - Invert condition
     - ``test_lane_path.py::lane_errors``
     - Killed
   * - m03
     - Aligner
     - Data
     - Swap and/or
     - ``test_lane_path.py::lane_errors``
     - Killed in both runs. The row then left the table, because its line was rewritten.
   * - m04
     - Tower image
     - Data
     - Constant by one
     - None
     - Waived. The reset value of ``twr_ps_bx_o`` reaches no port or assertion.
   * - m05
     - Cluster former
     - Control
     - Invert condition
     - ``random_masks_3x3``
     - Killed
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
     - Killed. ``bcr_errors``, ``first_bcr_mid_crossing`` and ``short_orbit`` did not catch it
       after the halo window was widened.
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
     - Killed. ``test_registers.py::bank_views`` did not catch it.
   * - m10
     - Configuration
     - Data
     - Constant by one
     - None
     - Waived. The reset value of ``cfg_wr_bits_o`` is never read.
