=====================================
Epicenter-L0CALO Formal Verification
=====================================

SymbiYosys proves the rules of eight units that simulation reaches least easily: the CRC step for
every word, frame sync and its loss rule, the BX timeline, commit and bank drain, spare failover,
the top-n population counts for every input, the APB handshake and the monitor's saturation and add
rule. Each proof has one harness module in ``dv/formal`` that instantiates the unit unchanged and
leaves its inputs free except for the assumptions of section 3. A harness of a clocked unit holds
reset low in the first cycle only. A harness states its properties from the interface specification
and reads the unit's ports. The frame-sync, BX timer and commit harnesses also read internal
registers, as lemmas for k-induction (section 4).

Every property is also written as concurrent SVA in a checker of ``dv/sva``, bound to the unit in
the same way as the other checkers, so it runs in every Verilator simulation with assertions on.
The CRC, frame-sync, failover and monitor proofs compare their unit with a reference machine or a
history of past values. Each of these is one module of ``dv/sva`` that both the harness and the
checker instantiate, so a rule is written once. The modules are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Module
     - Harness
     - Checker
   * - ``epc_ref_crc16``
     - ``epc_crc16_formal``, ``epc_lane_sync_formal``
     - ``epc_crc16_checker``, ``epc_lane_sync_checker``
   * - ``epc_ref_lane_sync``
     - ``epc_lane_sync_formal``
     - ``epc_lane_sync_checker``
   * - ``epc_ref_failover``
     - ``epc_failover_formal``
     - ``epc_failover_checker``
   * - ``epc_ref_monitor``
     - ``epc_monitor_formal``
     - ``epc_monitor_count_checker``

The frame-sync reference machine contains ``epc_ref_crc16`` for its running CRC. The harness states
each property as an immediate assertion for sby, and the checker as a concurrent assertion for
Verilator.

Every harness also carries one or two cover statements for states that only real traffic reaches,
such as a frame accepted, a commit drained or a failover latch held. sby removes the covers in a
proof task and the assertions in a cover task. The cover task therefore shows that the assumptions
of section 3 admit that traffic. A proof whose assumptions exclude it would still pass, and its
cover task fails the target instead.

1. Running
==========

``make formal`` runs every proof with ``sby`` through ``dv/formal/run.py``, at most ``FORMAL_JOBS``
(default 3) at once, and prints one line per proof with its engine, kind, result and time. The
target fails if any proof fails, is undecided, crashes or runs past 600 s. A proof is complete when
PDR (``abc pdr``) or k-induction (``smtbmc``, basecase and induction both passing) finishes. A
cover task passes only when sby reaches every cover statement of its harness within the stated
depth. sby also passes a cover task that has no cover statement, so ``run.py`` reports such a task
as NOCOVER and fails it. A cover task proves nothing about the unit by itself. No bounded check is
part of the target. The target runs the ten proofs and the nine cover tasks listed in ``run.py``,
one for each harness and a second one for the other delay setting of the commit harness. The
``lanes24`` task of ``epc_failover.sby`` and the ``width128`` task of ``epc_topn_count.sby`` are
not part of it (section 4).

2. Results
==========

The proofs and their results from ``make formal`` with three jobs, in the CI run of section 6 of
the release notes, are listed in the following table. That run shared the eight-core machine with
the tests and the mutants, so the times are wall-clock upper figures. The whole target took 152 s.

.. list-table::
   :header-rows: 1
   :widths: 22 20 12 18 8 8 22

   * - Property
     - Unit
     - Engine
     - Kind
     - Result
     - Time
     - SVA in Verilator
   * - CRC step equals bit-serial division by x^16+x^12+x^5+1 for every word and register, and
       gives 0x84C0 over one zero word
     - ``epc_crc16_d32``
     - abc pdr
     - proof
     - pass
     - 4.5 s
     - ``epc_crc16_checker``
   * - Sync state and lock loss equal the reference hunt, confirm and lock machine of the
       specification, and only a locked lane writes
     - ``epc_lane_rx``
     - smtbmc yices
     - proof (k-induction, 12)
     - pass
     - 12.0 s
     - ``epc_lane_sync_checker``
   * - Phase 0 to 9, BX below ORBIT_LEN once ten cycles have passed since it changed, orbit wrap
       at the length of the cycle before the step under ORBIT_LEN writes in any cycle, BCR restart
       three cycles after the pin and BCR error, offset steps and release-phase wait, evaluation
       strobes at offsets 1, 2 and 9, tag read strobe and slot, disturbed window after every BCR
       that moves the timeline (the first one included) and every crossing before the first BCR
       disturbed, ``bxt_discard`` one cycle after a setup move, read-point BX and sequence, their
       reset values and the left tag slot in the first cycle out of reset, the configuration
       and receiver copies equal to the aligner's in every cycle, and the monitor's restart copy
       equal to ``bxt_restart``
     - ``epc_bx_timer`` (RX_COPIES=1)
     - smtbmc yices
     - proof (k-induction, 14)
     - pass
     - 72.4 s
     - ``epc_bx_timer_checker``, ``epc_bx_timer_rules_checker``
   * - Commit fires exactly at offset 0 with the left-halo BX equal to COMMIT_BX while armed, the
       epoch steps by one per commit, ARM and DISARM rules, SHADOW_FREE rule, no crossing at a
       read point or in flight uses the shadow bank while it is free, and the epoch of each read
       point steps by at most one and never back, with BCRs in any cycle stepping the sequence past
       ring entries
     - ``epc_cfg_commit`` (H_LEFT 0, H_DOWN 0, ALIGN 1)
     - smtbmc yices
     - proof (k-induction, 20)
     - pass
     - 29.5 s
     - ``epc_cfg_commit_checker``
   * - The same with the down halo point between the other two
     - ``epc_cfg_commit`` (H_LEFT 1, H_DOWN 2, ALIGN 4)
     - smtbmc yices
     - proof (k-induction, 20)
     - pass
     - 83.3 s
     - ``epc_cfg_commit_checker``
   * - At most one lane per read point on the spare, latch set and clear rules including a clear
       in the evaluation cycle, a latch dropped at the first evaluation of a point in the other
       bank when its lane moves between the banks, a latch dropped at every evaluation of a lane
       that is not live, every latch dropped at an evaluation with failover disabled, an
       evaluation strobe that acts only right after the point's own check
       offset, failover count two cycles after the latch
     - ``epc_align_failover`` (LANES=4)
     - abc pdr
     - proof
     - pass
     - 36.4 s
     - ``epc_failover_checker``
   * - Count and prefix equal the saturating population counts for every input
     - ``epc_topn_count``, ``epc_topn_prefix`` (WIDTH=8)
     - abc pdr
     - proof
     - pass
     - 2.0 s
     - ``epc_topn_count_checker``, ``epc_topn_prefix_checker``
   * - The same at a width that is not a power of two
     - ``epc_topn_count``, ``epc_topn_prefix`` (WIDTH=13)
     - abc pdr
     - proof
     - pass
     - 2.3 s
     - as above
   * - PSLVERR only with PREADY, PREADY only in the access phase, exactly one wait state outside
       the window, window request held until answered and completed the cycle after, refused
       reads return zero, read-only writes refused, shadow bank and match LUT written only while
       not armed and free, CONTROL with ARM refused while the commit fires and no other write refused
       by that rule
     - ``epc_cfg_apb``
     - abc pdr
     - proof
     - pass
     - 8.9 s
     - ``epc_apb_checker``, ``epc_cfg_apb_checker``
   * - Snapshots hold between snapshot writes and never fall without a clear, so the counts
       saturate and hold instead of wrapping. Two snapshots in a row differ only by a clear or by a
       crossing whose last row group came 3 cycles before and that no restart cut (a restart 3 to 11
       cycles before that group)
     - ``epc_monitor`` (COUNT_W=8)
     - abc pdr
     - proof
     - pass
     - 36.8 s
     - ``epc_monitor_count_checker``

The cover tasks are listed in the following table, with their times from the same run of
``make formal``. Every cover task
uses smtbmc with yices. The step is the first step of the trace at which sby reached the cover,
counted from the reset cycle as step 0. With several covers in a harness, every step is given.

.. list-table::
   :header-rows: 1
   :widths: 20 20 36 7 7 5 5

   * - Cover task
     - Unit
     - State reached
     - Depth
     - Step
     - Result
     - Time
   * - ``crc16_reaches_zero``
     - ``epc_crc16_d32``
     - A nonzero word takes the register from 0xFFFF to zero
     - 1
     - 0
     - pass
     - 1.9 s
   * - ``lane_reaches_valid``
     - ``epc_lane_rx``
     - A slot valid bit is set, after a marker is found, two frames confirm it with good CRCs and
       a third frame passes the BX checks and its CRC
     - 48
     - 35
     - pass
     - 19.1 s
   * - ``bx_reaches_wrap``
     - ``epc_bx_timer`` (RX_COPIES=1)
     - A first BCR moves the timeline, after a BCR a crossing reaches offset 0 undisturbed, the
       BX counter wraps from ORBIT_LEN - 1 to 0 without a BCR, and a BX ID left above a shorter
       orbit steps to 0
     - 30
     - 4, 11, 14, 24
     - pass
     - 9.6 s
   * - ``commit_reaches_drain``
     - ``epc_cfg_commit`` (H_LEFT 0, H_DOWN 0, ALIGN 1)
     - With BCR low throughout, a commit fires, epoch 1 reaches OUT_EPOCH and SHADOW_FREE is set
       again
     - 60
     - 54
     - pass
     - 27.7 s
   * - ``commit_reaches_drain_124``
     - ``epc_cfg_commit`` (H_LEFT 1, H_DOWN 2, ALIGN 4)
     - The same
     - 90
     - 74
     - pass
     - 37.1 s
   * - ``failover_reaches_held``
     - ``epc_align_failover`` (LANES=4)
     - A latch set at a main evaluation is held at a later one without the spare passing, and the
       failover count of the primary lane is 1. The main latch of a lane that is no longer live is
       dropped and another lane takes the spare in the same evaluation, in the same bank. A latch
       held into an evaluation with failover disabled is dropped, and another lane takes the spare
       at the next evaluation with failover enabled
     - 10
     - 4, 3, 4
     - pass
     - 2.1 s
   * - ``topn_reaches_fourth``
     - ``epc_topn_count``, ``epc_topn_prefix`` (WIDTH=13)
     - The last input is the fourth one set, so the count saturates only at the last prefix
     - 1
     - 0
     - pass
     - 1.2 s
   * - ``apb_reaches_window``
     - ``epc_cfg_apb``
     - A shadow-bank write completes, an ARM write is refused as the commit fires, and a window
       transfer completes without PSLVERR
     - 10
     - 3, 3, 4
     - pass
     - 1.8 s
   * - ``monitor_reaches_max``
     - ``epc_monitor`` (COUNT_W=8)
     - A snapshot reaches 0xFF, and a restart cuts a crossing
     - 48
     - 11, 4
     - pass
     - 2.2 s

The depth of each cover task leaves a margin over the step reached, and the commit covers are the
deepest because BCR is held low, so every crossing takes ten cycles.

Every harness was checked against one-line faults in a copy of the RTL, one or two per proof (the
CRC feedback tap, the miss count of the loss rule, the orbit wrap compare, DISARM, the SHADOW_FREE
epoch, the skipped-entry fill of the epoch ring, the failover clear, one term of the count and of
the prefix, PSLVERR without PREADY, the window answer, the shadow-free refusal and the monitor
saturation). Each fault failed its proof. The miss-count fault gave an undecided result, because
the basecase of depth 12 is shorter than four missed markers, and the target fails on it as on any
other undecided proof. The faults of the frame-sync, failover and monitor proofs were run again
with the reference machines in ``dv/sva`` and gave the same results. The CRC feedback tap fault
also fails the frame-sync proof (section 4). The timer proof failed on three faults in a copy of
the timer: the pin flop bypassed in the phase restart, the BX_SYNCED term left out of the disturbed
flag, and the disturbed count loaded a cycle early. On a copy of the failover unit that keeps its
latches at an evaluation with failover disabled, the failover proof failed at ``a_spare_choice`` in
step 4 and ``c_disabled_freed`` was not reached.

The cover tasks were checked on copies of the harnesses outside the repository. With PENABLE assumed
low in the APB harness, or the last input assumed low in the top-n harness at WIDTH=13, the proof
still passed and the cover task failed. A copy of the failover harness with a second cover for two
lanes on the spare at once failed on that cover, and a copy of the timer harness without its covers
gave NOCOVER. An assumption that no input meets from the second cycle on failed the commit cover
task and stopped the first commit proof with an error, because smtbmc checks that the assumptions
can be met within its basecase. PDR makes no such check.

3. Assumptions
==============

The harnesses assume only what the specification or a neighbouring unit guarantees, except for the
two limits of the BX timer given in its row. The assumptions are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Harness
     - Assumptions
   * - CRC, top-n
     - None. Both units are combinational and their harnesses have no clock or reset
   * - Frame sync, monitor
     - None beyond reset in the first cycle
   * - BX timer
     - BCR_OFFSET and the delays (H_LEFT <= H_DOWN < ALIGN) are constant at any legal value.
       ORBIT_LEN (64 to 4095, above BCR_OFFSET), RELEASE_PHASE (0 to 9), BCR and
       ``cfg_setup_moved`` are free in every cycle. Two limits of the timer are assumed away and
       listed in Known Issues: ORBIT_LEN never drops to half of the lead BX ID or below, and no
       ORBIT_LEN write completes in the cycle in which the timer judges a BCR that meets it at
       phase 9
   * - Commit
     - The timeline steps the phase 0 to 9 with the delays of the task, and a free BCR in any cycle
       starts a crossing with a new release phase (0 to 9). Each crossing leaves the framer three
       crossings after its main release. The left-halo BX is free.
       ARM comes only while SHADOW_FREE is set and no commit fires, COMMIT_BX is stable while armed,
       and a DELAY write comes only while not armed and free, as the register file enforces
   * - Failover
     - At most one point evaluates in a cycle, and the spare's frame passes the checks for at most
       one logical lane, because it carries one lane ID. The check offset is free in every cycle
   * - APB
     - The requester follows APB4: a setup cycle before every access phase, address, control and
       data held until PREADY, and PENABLE low after it. The state inputs of the refusal rules are free

The cover tasks of section 2 show that every harness admits traffic under these assumptions.

4. Sizes and Limits
===================

The failover proof runs at four logical lanes, because every lane has the same latch logic and
PDR gave no result for 24 lanes within 400 s. The top-n count and prefix are proven at widths 8 and
13 through the same code. At the full width of 128 neither PDR nor smtbmc with bitwuzla finished
within 300 s, so the full width is checked only in simulation, by the SVA checkers bound to every
stage and slot. The monitor is proven with a count width of 8 (COUNT_W), at which saturation takes
four crossings. The 32-bit counts of the block saturate after about 67 million crossings, which no
simulation reaches, and the same checker runs on them there.

The commit harness drives the commit controller with a fixed number of crossings in flight. Its
timeline is a copy of the timer's phase, sequence and offset rules in which a free BCR may come in
any cycle and bring a new release phase, so the sequence can step past any number of ring entries
between two offset-0 cycles. A release-phase wait is not modelled, because a BCR already gives every
step of the sequence that a wait gives. The commit and drain rules do not depend on the BX values,
which are free, but the epoch ring is proven for the two delay settings run only (H_LEFT, H_DOWN and
ALIGN of 0, 0, 1 and 1, 2, 4). No proof covers the choice of the bank written by ``epc_cfg_bank``.
The rule that a bank in use is never written therefore rests on three parts: the APB proof (shadow
writes complete only while not armed and free), the commit proof (while free, no crossing at a read
point or in flight uses the shadow bank) and the bank unit writing the bank that is not active,
which only simulation checks.

The commit harness asserts that the ring entries from the main release point to the left halo
point, the main and down point epochs and the crossings in flight rise by at most one in crossing
order up to the epoch counter, and that the unit's next left sequence number follows the last
offset-0 cycle. k-induction needs them, because a run of BCRs can keep the schedule away from
offset 0 for longer than any depth. They name ``cfg_ring_q`` and ``cfg_left_next_q`` of
``epc_cfg_commit``.

The frame-sync harness asserts that the receiver's word position, running CRC, confirm count and
miss count equal those of the reference machine. k-induction needs them, because a position that
differs while locked shows only after four missed markers. They name internal registers of
``epc_lane_rx`` and ``epc_ref_lane_sync``, so renaming them breaks the harness. The reference
machine computes its CRC by bit-serial division rather than with ``epc_crc16_d32``, so a fault in
the unit's CRC step also fails the frame-sync proof and the checker.

The APB proof does not show that a window access completes, because that depends on the unit
behind the window. The specification's bound on its wait states is checked in simulation.

The failover and monitor harnesses read only the ports of their units and the rules of the
specification. A change that keeps the ports and the rules keeps them valid. The BX timer harness
also asserts that its reference sequence and disturbed count equal ``bxt_seq_q`` and
``bxt_disturb_count_q`` of the timer one cycle earlier. k-induction needs them, because a release
phase wait can keep the schedule away from offset 0 for longer than the depth, so renaming those
registers breaks the harness. Its bound on ORBIT_LEN reads the lead BX ID ``bxt_bx_q`` as well. A
new input port is left undriven by the harness and must be added to it. ``epc_ref_failover`` also
encodes the clear rules and the drops of a moved lane's latch at a commit, of a lane that is not
live and of every latch at an evaluation with failover disabled, with the bank, the moved lanes and the live lanes as free inputs.

The frame-sync harness ties the receiver's spy playback inputs low, so the proof covers frames
from the PHY pins. A played lane goes through the same input register and state machine.

5. Simulation
=============

The checkers of section 2 are bound by every top-level and chain build, because those builds take
every file of ``dv/sva``. The lane receiver testbench also binds ``epc_crc16_checker`` and
``epc_lane_sync_checker`` (with ``epc_ref_crc16`` and ``epc_ref_lane_sync``), and the two top-n
testbenches bind ``epc_topn_count_checker`` and ``epc_topn_prefix_checker``. ``make lint-checkers``
passes with them. Every checker of ``dv/sva`` therefore runs in every top-level and chain test of
``make test``, and each of these unit checkers in every test of its testbench. In the CI run of
section 6 of the release notes ``make coverage`` passed all 1,183 tests of ``make test`` with them,
none marked as an expected failure.

``a_drained`` of ``epc_cfg_commit_checker`` requires that the main and down points read crossings
of the present epoch while SHADOW_FREE is set, so no crossing at a read point uses the shadow bank.
A BCR that moves the timeline can step the sequence past epoch ring entries, and the commit
controller fills every entry that it skips with the present epoch, so a later crossing never takes
the epoch of an earlier lap. The checker and both commit proofs hold the rule in every cycle.

After every BCR that moves the timeline, the first one included, ``epc_bx_timer_checker`` requires
the first offset 0 to be disturbed (``a_disturbed_after_jump``) and to come at most 10 cycles after
the last BCR (``a_jump_offset_bound``). Every BCR restarts the phase at 0, and offset 0 falls in the
cycle whose phase equals RELEASE_PHASE, so each BCR of a run moves the bound. The bound is checked
only while RELEASE_PHASE keeps the value it had at the last BCR (``doc/known_issues.rst``
section 4). ``a_disturbed_window`` compares the disturbed flag at every offset 0 with a reference
count of the window. ``a_points_reset`` checks the read points of the first schedule crossing out
of reset against the reset values of DELAY and ORBIT_LEN. ``a_unit_copies`` and ``a_rx_copies`` of
``epc_bx_timer_rules_checker`` compare the configuration, aligner offset and receiver copies with
the aligner's from the first cycle on, and ``a_mon_restart_copy`` compares the monitor's restart
flag with ``bxt_restart``.

The timer proof holds the same rules, except for the offset bound. Its ``a_disturbed`` compares the
disturbed flag at every offset 0 with its own count of the window, which covers the first offset 0
after a moving BCR. On copies of the timer in which the first BCR did not load the disturbed count,
or the receivers' main BX, the configuration copy of the left sequence or the tag slot kept a reset
value of zero, the proof failed at ``a_disturbed``, ``a_rx_copies``, ``a_cfg_copies`` and
``a_tag_reset``, and the timer of release 1.2 failed at ``a_points_reset``. In simulation the
checker stopped ``test_reset_release.py::test_reset_release[release_in_same_cycle]`` and
``test_lane_path.py::test_lane_path[clean_traffic]`` at ``a_points_reset`` in the first cycle on
the timer of release 1.2, and the second test at ``a_disturbed_after_jump`` on the copy whose first
BCR did not load the count. Four faults were planted against ``a_jump_offset_bound`` on copies of
the timer, each run with the BCR tests of ``make test`` and ``test_bcr_release_write.py``. On the
copy where a moving BCR leaves a pending RELEASE_PHASE change to the wait, the assertion alone
stopped ``test_monitor_moves.py::test_monitor_moves[restart_in_phase_wait]`` in the rounds that
lower the release phase. On the copies whose first offset 0 after a moving BCR came one phase late
or a crossing late, or whose restart phase was 9, ``a_wait_entry``, ``a_offset_last`` or
``a_bcr_restart`` fired first or in the same cycle, because with RELEASE_PHASE steady those
assertions already fix the offset of every cycle after a BCR. Every
assertion of the timer checkers, ``a_mon_restart_copy`` among them, held in every top-level test of
the CI run of section 6 of the release notes, and the proof's ``a_mon_restart`` held in the BX
timer proof of ``make formal`` there.

The monitor proof asserts only that no crossing is added that is not due, because the sums of a
crossing due are not modelled. The converse is checked in simulation, where
``a_add_when_due`` of ``epc_monitor_count_checker`` compares ``mon_add_q`` of the unit with the
add cycles of ``epc_ref_monitor`` in both directions, so renaming that register breaks the
checker. On copies of the monitor with the cut left out of the add, or with either end of the cut
window moved by one cycle, the monitor proof failed. With the cut left out, the checker failed in
a simulation of ``epc_top`` at the first crossing that a restart cut.
