================================
Epicenter-L0CALO Release Notes
================================

``VERSION`` reads 1.2.2. Release 1.2.2 makes ``make pnr`` lay out and judge every partition in
one run, and it mends the causes of the layout misses of release 1.2.1, the full aligner's in the
RTL and the top-n selector's in the flow settings. No behaviour at the ports changes, the register
map is that of release 1.2 (section 4.1), and the latency stays 38 cycles in every mode. Release
1.2.1 corrected six defects of release 1.2, and release 1.2 added the two-cluster neutral-pion tag.

1. Contents
===========

The parts of the release are listed in the following table.

=================================  ======================================================
Part                               Location
=================================  ======================================================
RTL and file lists                 ``rtl``, top level ``epc_top`` in ``rtl/epc_top.f``
Register header                    ``sw/epc_regs.h``
Reference model and testbench      ``dv/model``, ``dv/tb``, ``dv/tests``, ``dv/unit``
Chain testbench                    ``dv/chain``
Bound checkers                     ``dv/sva``
Formal harnesses                   ``dv/formal``
Mutant table                       ``dv/mutants/mutants.tsv``
Gate-level macro models            ``dv/gate/macros``
Synthesis and layout scripts       ``syn``, ``syn/pnr``
Specifications and test documents  ``doc``
=================================  ======================================================

The documents are the Interface Specification, the Microarchitecture, the Design Review, the Test
Plan, Formal Verification, the Chain Testbench, Known Issues, Partition layout
(``syn/pnr/README.rst``) and these notes.

The figure of every target, with the make target that measured it, is given in the README. The
figures of ``make synth``, ``make gatesim`` and ``make pnr`` come from runs outside CI, each on the
RTL of its own run. The RTL commit of each layout is given in ``syn/pnr/README.rst`` (Partition
layout).

2. Release 1.2.2
================

2.1 Layout of every partition
-----------------------------

``make pnr`` without ``UNIT`` lays out the 17 partitions of ``syn/pnr/units`` side by side within
the machine's memory and judges every one at both corners (``syn/pnr/run.py``). It fails when a
partition misses a target or its flow fails. Release 1.2.1 stopped with an error when ``UNIT`` was
not given. The aligner is laid out whole, and the reset synchronizer has a partition of its own
(``reset_sync``), so every unit of ``epc_top`` is laid out.

The flow's synthesis now keeps copied registers apart (``syn/pnr/keep.tcl``), as ``make synth``
does. It merged them before, so the partitions of the BX timer and the configuration unit held one
flop where the design has several copies. The BX timer partition now synthesizes to 5,277 cells,
against 3,487.

Hold is repaired to a margin of 5 ps in every partition (``syn/pnr/config.mk``) and to 20 ps in
the top-n selector (``topn.mk``) and the spy (``spy.mk``). The selector's header register missed hold
at BC by 0.9 ps with a 5 ps margin, because the routed parasitics take such flop-to-flop paths a
few ps below what repair on the estimated ones leaves.

2.2 Aligner register-file writes
--------------------------------

The write address and data of the aligner's 48 register files pass a falling-edge flop stage after
the write register (``epc_align``, section 3.5 of the Microarchitecture). The register files' clock
arrives up to about 150 ps after the flops' clock in layout and their write pins need 50 ps of
hold, so rising-edge flops met it only through about 10,800 hold buffers, and global routing of the
full aligner then failed on congestion. From the falling edge the pins hold for half a cycle, and
every row is still written at the same rising edge, so no port sees a change. The stage adds 2,424
flops. The netlist check of ``make gatesim`` now accepts falling-edge flops clocked by ``clk``,
which sample and change half a cycle from every rising edge, and still refuses latches, clock gates,
scan flops and any cell in a clock path. Review row 39 of the Design Review records the change.

3. Release 1.2.1
================

3.1 Defects corrected
---------------------

The defects are listed in the following table with the fix and the tests that cover it. Each test
and proof named passes on this release. The section numbers are those of the Interface
Specification.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case in release 1.2
     - Fix
     - Tests
   * - Frames stored before the first BCR, under the timer's own numbering, are read clean after a
       first BCR that moves the timeline by less than about 31 crossings
     - Every BCR that moves the timeline, the first one included, opens the degraded window of
       section 5.1. Only a later one counts as a BCR error
     - ``test_first_bcr_window.py``, proof ``bx_timeline``
   * - The first schedule crossing after reset reads BX ID 0 at every read point, so BX ID 0 leaves
       twice on every output lane
     - The read points and every copy of them reset to the load that BX ID 0 gives with the reset
       values of DELAY and ORBIT_LEN (section 5.3)
     - ``test_first_crossing_points.py``, proof ``bx_timeline``
   * - A latched lane that a commit disables keeps the point's only latch, so the next failover
       never happens
     - Every evaluation drops the latch of a lane that the point does not evaluate in the
       crossing's bank (section 7.4)
     - ``test_failover_disabled_latch.py``, proof ``failover_latches``
   * - A latch kept through an epoch with failover disabled reads a spare that no longer carries
       the lane once failover is enabled again, and holds off the failover of another lane until
       FAILOVER_CLEAR
     - Every evaluation with failover disabled in the crossing's bank drops every latch of the
       point (sections 7.3 and 7.4)
     - ``test_failover_drop_probe.py::failover_off_then_on``, ``spare_off_then_on``,
       ``failover_off_drops_latch``, proof ``failover_latches``
   * - After a BCR that moves the timeline the occupancy monitor adds a crossing twice, or the row
       groups of two crossings as one
     - The monitor leaves out every crossing whose release the restart cuts (section 15.4), through
       its own copy of the timer's restart flop
     - ``test_monitor_restart.py``, proof ``monitor_saturation``
   * - After two BCRs nine cycles apart that load one BX ID, an HCAL crossing after the restart
       windows adds the ECAL maxima of the crossing that the first restart cut
     - A block pair takes the newer ECAL entry when its BX ID matches
     - ``test_bcr_pairs.py::pairs_hcal``, assertion ``a_ecal_own_stream``
   * - The particle ID, HCAL combiner and pion checkers stop the simulation on two BCRs a few cycles
       apart
     - The checkers skip only checks inside the restart windows of section 5.1, counted from the
       timer's restart pulse
     - ``test_bcr_pairs.py``
   * - The halo transmitter's checker stops the simulation when BCRs in two consecutive cycles cut
       the left halo stream before its last word
     - The checker holds its period checks off when the last word, as well as the start, leaves
       the ten-cycle beat
     - ``test_monitor_moves.py::consecutive_pulses``

The window after the first BCR changes the start of most top-level tests. The shared testbench
(``Env.sync`` in ``dv/tb/env.py``) lets the first BCR load BCR_OFFSET - 32 and writes BCR_OFFSET
back, so each run numbers its crossings from the first one after the window and every check after
it is as before. Tests whose point is the crossing after a first BCR now expect the flag.

Further tests reach the same rules from other directions: the end of the first BCR's window, the
orbit wrap and a reset inside it (``test_first_bcr_edges.py``), register writes and a BCR in the
first running cycles (``test_first_crossing_writes.py``), latch drops at commits, resets and BCR
errors (``test_failover_drop_probe.py``), monitor strobes and commits around timeline moves
(``test_monitor_moves.py``) and BCR_OFFSET rewritten between two close BCRs in every mode
(``test_bcr_pair_offsets.py``). ``test_bcr_pair_offsets.py::offsets_hcal`` also fails on the HCAL
combiner of release 1.2 by frame comparison alone. The lines that this release changed carry the
mutant rows m54 to m62, of which eight are killed and m55 is proved equivalent.

3.2 Layout sign-off
-------------------

``syn/pnr/report.py`` requires and judges setup and hold at both the slow (WC) and the fast (BC)
corner, and ``make pnr`` fails on a partition that misses a target. A slack printed as -0.00 counts
as negative, and a figure that is not a finite number fails the summary. Release 1.2 judged setup
at WC and hold at BC only and printed a miss without failing. The aligner repairs hold to a margin of
5 ps at both corners (``syn/pnr/units/align.mk``), because its routed layout at 12 lanes had
-3.4 ps of hold slack at WC, and the top-n selector does the same (``topn.mk``) after its layout
missed hold at BC by 2.4 ps. The runs of this release are given in
``syn/pnr/README.rst``.

3.3 Specification
-----------------

Sections 1.1 (the cycles of leaving reset), 6.1 (the words that FORCE_HUNT drops), 5.4 (a
RELEASE_PHASE write during a wait), 9.3 (PARITY_INJECT with partial strobes), 12.1 (a WC register
written with every strobe low), 13.2 (writes refused in the cycle the commit fires), 15.1 (WRAPPED)
and 15.3 (the start of a playback) now state what the design does. Section 12.2 gives the first
cycle in which each count and status bit shows its event.
Section 1.1 states that ``bcr`` is ignored in reset, section 5.1 that a moving BCR one or two
cycles after the first one is a BCR error, and section 7.3 that a point held by another lane's latch
can switch at a different BX ID from the other points. Sections 7.3 and 7.4 drop every latch of a
point at an evaluation with failover disabled, where they kept the latches before.

4. Release 1.2
==============

4.1 Neutral-pion tag
--------------------

In ECAL mode a photon is a block maximum with flags 01 and an ET above PI0_CTRL.MIN_ET. The two
photons of highest ET, ties to the lower block, form a pair with the mass figure
``M = ET_lead x ET_partner x (dcol^2 + drow^2)`` from their tower positions, and the pair is tagged
when PI0_MASS_LO <= M <= PI0_MASS_HI. The tag sets bit 26 of the lead's maxima word and writes the
partner's block into bits 29:27, in the maxima frame and the unerased maxima frame (section 9.8 of
the Interface Specification). HCAL mode sends these bits as zero, and the selector's frames keep
their formats. SEL_SLOT type 3, refused in release 1.1, is accepted: a type-3 slot selects tagged
leads of ECAL lanes by their pair ET, the lead's ET plus its partner's saturated at 1023, and its
candidate words carry the pair ET and the lead's address (sections 10.3 to 10.5).

The table below lists the parts of the change.

=====================================  ================================================================
Part                                   Change
=====================================  ================================================================
Registers                              PI0_CTRL, PI0_MASS_LO and PI0_MASS_HI at banked offsets 0x030 to
                                       0x038, SEL_SLOT type 3 accepted, register map version 0x00010100
``epc_pi0`` (new)                      Two leading photons per crossing, squared distance, ET product,
                                       mass figure and window in registered stages, tag at offset 25
``epc_pid``                            Pair outputs to ``epc_pi0`` and bits 29:26 in both payloads
``epc_topn``                           Pair ET and type-3 eligibility formed in cycle 8, pair-ET planes
                                       in the capture and the snapshot, slot planes chosen by type
``epc_cfg``                            The three registers in both banks and both views
Model and tests                        ``dv/model/pi0.py``, the chip and selector models, and the tests
                                       of the Test Plan's neutral-pion section
=====================================  ================================================================

Review rows 33 to 37 of the Design Review give the findings of the feature's review and the tests
that cover them.

5. Release 1.1
==============

Release 1.1 fixed in the RTL the three deviations that release 1.0 listed as expected failures and
the causes of its two layout misses, and added the position refinement. The fixes were planned as
release 1.0.1 and are contained in release 1.1, which had no separate 1.0.1 version.

5.1 Fixes
---------

The fixes are listed in the following table, each with the tests that cover it. The review rows
named are those of the Design Review.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case in release 1.0
     - Fix
     - Tests
   * - A BCR that restarts the timeline onto the BX ID just ended puts two frames of a lane into
       one slot, and the first frame's CRC result validates the slot while the second is writing
     - The receiver cancels a CRC result still in flight when a later header is accepted into the
       same slot (review row 27)
     - ``test_restart_same_bx.py``, ``test_hcal_repeated_bx.py``, ``test_lanepath_model.py``
   * - An ORBIT_LEN write below the present BX ID lets the timer wrap one crossing late, and frames
       around the write carry BX IDs under the old length
     - The timer applies the wrap with the length of the cycle after its step, and the read points,
       receivers and spy reduce a BX ID left above a shorter orbit (review row 28)
     - ``test_orbit_len_sweep.py``, ``test_spy_timeline.py``
   * - A BCR in the main read point's evaluation cycle delays the CNT_FAILOVER count
     - A restart cancels the evaluation it lands on, and a point evaluates only after its own check
       cycle, as section 7.3 of the Interface Specification now states (review row 29)
     - ``test_failover_bcr_latch.py``
   * - The spy partition misses setup on the window decode to the unregistered monitor strobes
     - ``mon_clear_o`` and ``mon_snapshot_o`` leave from flops, and a MON_CTRL write acts in the
       cycle after its second access cycle (section 15.4)
     - ``test_monitor.py::strobe_meets_a_count``
   * - The aligner partition misses hold on the register files' write pins, driven from the
       partition's inputs
     - One flop stage sits in front of every register-file write port, at no cost in latency
     - ``test_lane_path.py``, ``test_latency.py`` and assertions ``a_buf_write_before_valid``,
       ``a_tag_write_before_valid`` and ``a_tag_write_before_read``

The latency limit is now stated as under four crossings, at most 39 cycles, and every latency test
asserts it. A mutant row settled by a passing eqy proof is no longer counted as a waiver, so the
table has no waived row. The failover bench writes different HCAL match LUT rows into the two
banks, so an HCAL crossing computed under the wrong bank fails its comparison.

The specification now states three rules that the RTL already followed and that the tests check
exactly. Section 7.1 gives the outcome of a BCR restart on the check offset of a halo point, which
has no slot read of its own, so every lane fails that check (``test_halo_restart_check.py``), and
the reference model follows it. Section 15.4 gives the add cycle of the occupancy monitor, 15 cycles
after the main release check, and ``test_monitor.py`` judges every snapshot by it. Section 5.3 says
which crossings the read points keep after a restart past offset 0. The HCAL commits of the
failover tests run with bank tables that differ in every ROUTE entry and every match LUT row, and
the shared helpers of the restart tests moved into ``dv/tb``.

Four tests were added or widened after the fixes. ``test_hcal_entry_pair.py`` places HCAL crossings
on combiner entries that a BCR left with the same BX ID or with neither right, and
``test_parity_meet.py`` makes a PID and an HCAL parity error reach the status in the same cycle.
``test_spy_timeline.py`` writes ORBIT_LEN at every position of a played frame, and two spy tests
read all 256 rows of every spy RAM. The output framer checker now starts its BX order check seven
crossings after a timeline event, where it started after four, because a degraded header that an
ORBIT_LEN write sends through the main point can leave 52 cycles after the write.

5.2 Position refinement
-----------------------

Every block maximum of ECAL and HCAL mode carries the center of gravity of its cluster as two signed
offsets in eighths of a tower, in bits 21:18 and 25:22 of its maxima word, and the selector forwards
the offsets of its candidates in words 5 to 7 of its maxima frame (sections 8.5 and 10.5). The new
unit ``epc_cog`` divides them with two pipelined shift-and-subtract dividers. The latency stays 38
cycles in every mode and no register is added. ``make synth``, coverage and mutants include it, and
in release 1.1 every partition whose RTL it changed was laid out on it and met the targets then
judged, setup at WC and hold at BC. ``test_position_probe.py`` checks the offsets against a
calculation written from the specification alone.

6. Closure figures
==================

The synthesis and layout figures are listed in the following table. Every figure was read from a
run of its make target on the RTL of this release, and ``syn/pnr/README.rst`` gives the layout runs
and their commits.

=====================================  ================  ============================================  ==========================
Figure                                 Target            Value                                         Measured by
=====================================  ================  ============================================  ==========================
Layouts of ``bx_timer``, ``monitor``,  Every target met  Met at both corners                           ``make pnr``
``lane_rx``, ``cog``, ``reset_sync``,
``pi0``, ``halo_tx``, ``out_framer``,
``maxfind``, ``hcal_comb`` and
``spy``
Layout of ``topn`` (4 sources)         Every target met  Met at both corners, hold at BC +16.8 ps      ``make pnr UNIT=topn``
Layout of the full aligner             Every target met  Not measured. Global routing passed in a      ``make pnr``
                                                         210 um die, and detailed routing had not
                                                         finished
Layouts of ``cfg``, ``tower``,         Every target met  Not routed on this release. They met every    ``make pnr UNIT=<name>``
``cluster`` (8 columns) and ``pid``                      target on release 1.2.1
Worst setup slack before placement     Not negative      +712.6 ps (APB address to configuration)      ``make synth``
Synthesis of the full-size design      Synthesized       511,192 cells, 72,437.0 um2                   ``make synth``
Slack between units before placement   At least 300 ps   No net under 300 ps                           ``make synth``
Netlist from X and netlist test        Outputs known,    Every output known from the first reset       ``make gatesim``
                                       test passed       cycle, and ``latency_ecal`` of
                                                         ``test_cluster_path.py`` passed on the        ``make gatesim-test``
                                                         netlist
=====================================  ================  ============================================  ==========================

The 300 ps margin is set by section 4.3 of the Microarchitecture, and ``make synth`` lists a net
below it without failing. Figures before placement carry no wire load.

The whole ``epc_top`` (about 511,000 cells and 56 macros) is not laid out as one block, because
the configuration unit alone peaks at about 20 GB of the 24 GB layout machine. ``make pnr`` lays it
out unit by unit instead, with the top-n selector and the cluster former at reduced size.

7. Continuous integration run
=============================

The figures of the last run of ``bash .ci/run`` are given in the following table. It ran from a
fresh clone of commit ``3f1fed3`` with an empty HOME on the eight-core machine, beside the detailed
routing of the top-n selector and of the aligner, so its run time is over the 30-minute target that
release 1.2.1 met with the machine otherwise idle (15 min 52 s). The commits after it change no
RTL and no test, only documents, comments, ``VERSION`` and the aligner's layout settings.

====================  ==============================================  ============================
Figure                Result                                          Measured by
====================  ==============================================  ============================
Run time              39 min 15 s, beside two layouts                 ``bash .ci/run``
Tests passed          1,183, and no expected failure                  ``make coverage``
Line coverage         100 % of 2,513 in every unit                    ``make coverage``
Branch coverage       100 % of 972 in every unit that has branches    ``make coverage``
Functional bins hit   92 of 92                                        ``make coverage``
Proofs passed         19 of 19 (10 proofs and 9 covers)               ``make formal``
Mutant rows           57, 46 killed and 11 proved equivalent          ``make mutants``
Lint and elaboration  No finding                                      ``make lint``, ``make elab``
====================  ==============================================  ============================

The tests run once, on the models built with line coverage, and lint, elaboration, the proofs and
the mutants run beside them.

8. Known issues
===============

Every open item is listed in Known Issues, and the README summarizes the main ones. The full
aligner has no routed layout. Its global routing passed in a 210 um die, and its detailed routing
had not finished when the release was made. The configuration unit, the tower image, the cluster former and the
particle ID were not routed on this release. The deviations of frame contents listed there follow
a BCR that moves the timeline or a setup write under traffic. A frame that they affect is flagged
degraded, left out, or cut short before its CRC word, so a receiving chip never takes it as a clean
crossing.

9. Release 1.0
==============

Release 1.0 held every unit of the requirements at the top level and met the four performance
targets in simulation. It listed eight expected failures, missed the limit on waived mutants as
then counted, the hold target of the aligner partition and the setup target of the spy partition.
The later releases fix each of these in the RTL, and section 6 gives the layout figures on the
present RTL.
