=====================================
Epicenter-L0CALO Microarchitecture
=====================================

This document gives the unit boundaries of ``epc_top``, the timing contract of every stream between
units and the internal rules that the ports of the block do not show. The behaviour at the pins is
specified in the interface specification, which decides wherever the two appear to differ. Widths,
field positions and the timing constants named here are defined once in ``rtl/include/epc_defs.vh``
and ``rtl/include/epc_regs.vh``.

1. Conventions
==============

1.1 Buses and banks
-------------------

A bus that carries one value per lane, tower or entry holds item ``i`` at ``[i*W +: W]``. A banked
configuration output of ``epc_cfg`` carries both banks, bank ``b`` at ``[b*W +: W]``, and every
consumer selects the bank with bit 0 of the epoch of the crossing in its own stage. Tower ``(c, r)``
of a 16 x 32 table is item ``r*16 + c``.

1.2 Schedule offset
-------------------

``epc_bx_timer`` counts the crossing phase (0 to 9) and the schedule offset
``bxt_offset = (phase - bxt_release_q) mod 10``, where ``bxt_release_q`` is the release phase in
use (section 3.3). A schedule crossing runs from offset 0 to offset 9, and the offset holds at 10
while a new RELEASE_PHASE waits for its first cycle.
The BX ID and sequence number of each read point (``bxt_left_*``, ``bxt_down_*``, ``bxt_main_*``)
change on the clock edge that enters offset 0 and hold through offset 9. Every unit derives its
timing from ``bxt_offset`` or from the valid strobes of its input stream.

2. Timing contract
==================

2.1 Read schedule
-----------------

Every physical delay buffer is read by the same fixed schedule in every schedule crossing, so the
read ports never conflict. The schedule is given in the following table, with offsets counted from
the release phase.

=============  ================  ================  ============  =====================
Read point     Tag RAM read      Valid bit sample  Data rows     Stream word 1 offset
=============  ================  ================  ============  =====================
Main release   Cycle before 0    0                 0, 2, 4, 6    3 (``EPC_MAIN_W1_OFS``)
Left halo      0                 1                 1, 3, 5, 7    4 (``EPC_LEFT_W1_OFS``)
Down halo      7                 8                 8             10 (``EPC_DOWN_W1_OFS``)
=============  ================  ================  ============  =====================

The cycle before offset 0 is normally offset 9, or the last cycle of a release-phase wait. At
RELEASE_PHASE 0 a BCR that moves the timeline makes its restart cycle offset 0 from any offset, and
the main tag is then read in the cycle before the restart in place of the left or down tag of the
cut schedule crossing. The timer decides this a cycle ahead (section 3.3), so the tag RAMs are still
read from timer flops.

Data row ``j`` of a slot holds payload words ``2j+1`` (bits 31:0) and ``2j+2`` (bits 63:32). The
slot of a crossing with sequence number ``s`` occupies rows ``4s`` to ``4s+3``. The main stream
presents payload word ``w`` at offset ``w + 2`` and the left stream at offset ``w + 3``, one word
per cycle. The down stream presents word 1 of every tower lane and of logical lane 17 in one cycle,
at offset 10, which is offset 0 of the next schedule crossing.

A BCR that moves the timeline cuts a running stream at the next start offset of that stream. A
stream that is still running when its point makes the next evaluation (offset 1 for the main stream,
offset 2 for the left stream) is cut there instead, because the point's BX ID, epoch and degraded
bit change after that cycle. Without this cut, a restart in place of timer phase 9 at
RELEASE_PHASE 0 (a ``bcr`` pulse in phase 6) would let the last main word of the old crossing arrive
with the BX ID of the new one, and the HCAL combiner would file the old ECAL maxima under the new
crossing.

2.2 Receiver latencies
----------------------

The receiver must meet two fixed delays, because the release checks are timed against them.

* A frame whose CRC word is at the pins in cycle ``t`` has its slot valid bit set by the clock edge
  at the end of cycle ``t + 4``, so it is seen by a valid sample in cycle ``t + 5``
  (``EPC_RX_VALID_LAT``). Payload rows are written no later than the valid bit.
* The window check and the setting of the slot's pending bit for a header at the pins in cycle
  ``t`` are made in cycle ``t + 2`` (``EPC_RX_WINDOW_LAT``) against the main release crossing that
  is current in that cycle.

Every write that the receiver presents reaches its register file one cycle later, through the
aligner's write register (section 3.5). The address and data pass a falling-edge stage after that
register and reach the register file half a cycle into the write cycle. The write cycles of a
frame whose CRC word is at the pins in cycle ``t`` are given in the following table, each as the
cycle in which the write enable is high, so the row is stored by the edge that ends it. The earliest
read is that of a read point whose check falls in cycle ``t + 5``, which reads the tag in the cycle
before the check and row ``j`` of the slot ``2j`` cycles after it (section 2.1).

==========================  ==================  ==================  ==================
Row                         Receiver port       Register file       Earliest read
==========================  ==================  ==================  ==================
Tag row                     ``t - 6``           ``t - 5``           ``t + 4``
Payload row ``j`` (0 to 3)  ``t - 6 + 2j``      ``t - 5 + 2j``      ``t + 5 + 2j``
==========================  ==================  ==================  ==================

The last payload row is stored by the edge that ends cycle ``t + 1``, three edges before the one
that sets the valid bit, and the first read of every row comes nine or more cycles after its write.
A read of a frame's slot therefore never meets the write of one of its rows in the same cycle, where
the register file would return the old row, and the write register adds no cycle to the latency.
The falling-edge stage does not move the writing edge and adds no cycle either.

2.3 Result and frame timing
---------------------------

Output frames leave at fixed offsets from the schedule crossing that read their data, given in the
following table. Each producer presents a complete payload with a one-cycle valid strobe two cycles
before the header, and the framer starts the frame exactly two cycles after the strobe.

===============================  =====================  ===================
Frame                            Payload strobe         Header at the pins
===============================  =====================  ===================
Maxima and candidates            30 (``EPC_RES_OFS``)   32 (``EPC_K_MAIN``)
Halo left                        12                     14
Halo down                        12                     14
===============================  =====================  ===================

The halo offsets follow from the stream offsets of section 2.1 and the stages of ``epc_halo_tx``.
No constant of the include files holds them.

The main result strobe is generated in ``epc_pid`` by delaying the first word of the main stream
(offset 3) by 27 cycles, so the result leaves at the same offset in every mode however deep the
cluster path is. The cluster path must finish its last block pair before that strobe, which a
checker asserts.

The parts of the result reach ``epc_pid`` and ``epc_hcal_comb`` at the offsets given in the
following table, with ``p`` the block pair and ``b`` the block.

============================================  ===================================  ====
Step                                          Offset                               Last
============================================  ===================================  ====
Block pair from ``epc_maxfind``               ``12 + 2p`` (``EPC_MXF_PAIR0_OFS``)  18
Flags and erase, ``epc_pid`` stage 2          ``14 + 2p``                          20
Combined HCAL maximum, ``epc_hcal_comb`` h6   ``17 + b``                           24
Offsets from ``epc_cog``                      ``18 + b`` (``EPC_COG_OUT_OFS``)     25
Block pair to ``epc_pi0``                     ``15 + 2p``                          21
Tag from ``epc_pi0``                          25 (``EPC_PI0_OUT_OFS``)             25
Result strobe                                 30 (``EPC_RES_OFS``)                 30
============================================  ===================================  ====

The offsets and the neutral-pion tag are the last parts of the result, both at offset 25, so the
block pairs can come at most three cycles later before they miss the strobe. The checker of ``epc_pid`` asserts
that block 7 of every crossing outside the restart windows has arrived when the strobe takes the
result, and that the result carries the offsets of the blocks of its own crossing.

3. Units
========

Every unit is one instance in ``epc_top`` and may contain modules of its own. The modules and the
parameters that change their size are listed in the following table, with the value used in
``epc_top``. The RAM wrappers take their depth and width as parameters.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Unit
     - Modules
     - Parameters
   * - Reset synchronizer
     - ``epc_reset_sync``
     - ``COPIES`` = 39
   * - Configuration and commit
     - ``epc_cfg`` with ``epc_cfg_apb`` (slave, address map, refused writes), ``epc_cfg_setup``
       (setup, control, status and lane registers), ``epc_cfg_bank`` (both banks and the PID LUT)
       and ``epc_cfg_commit``
     -
   * - BX timer
     - ``epc_bx_timer``
     - ``RX_COPIES`` = 24
   * - Lane receiver (24)
     - ``epc_lane_rx`` with ``epc_crc16_d32`` and three ``epc_rx_counter``
     -
   * - Delay buffers, remap and release
     - ``epc_align`` with ``epc_align_xbar``, ``epc_align_failover`` (latches and one
       ``epc_rx_counter`` per lane) and 48 ``epc_ram_1r1w``
     - ``LANES`` = 24
   * - Halo transmitter
     - ``epc_halo_tx``
     -
   * - Tower image
     - ``epc_tower``
     -
   * - Cluster former
     - ``epc_cluster``
     - ``NUM_COLS`` = 16
   * - Maximum finder
     - ``epc_maxfind``
     -
   * - Position refinement
     - ``epc_cog``
     -
   * - Particle ID
     - ``epc_pid``
     -
   * - Neutral-pion tag
     - ``epc_pi0``
     -
   * - HCAL combiner
     - ``epc_hcal_comb`` with ``epc_hcal_lut`` and four ``epc_ram_1rw``
     -
   * - Top-n selector
     - ``epc_topn`` with three ``epc_topn_slot``, each holding ten ``epc_topn_stage`` (one
       ``epc_topn_count`` each), one ``epc_topn_count`` and two ``epc_topn_prefix``
     - ``NUM_SOURCES`` = 16
   * - Output framer
     - ``epc_out_framer`` with four ``epc_crc16_d32``
     -
   * - Spy and inject
     - ``epc_spy`` with ``epc_spy_play`` (two ``epc_crc16_d32`` per lane) and four ``epc_ram_1rw``
     -
   * - Occupancy monitor
     - ``epc_monitor`` with two ``epc_monitor_popcount``
     - ``COUNT_W`` = 32

3.1 Reset synchronizer (``epc_reset_sync``)
-------------------------------------------

Two flop stages synchronize the release of ``rst_n``, and assertion is asynchronous. The first
stage is a single flop. The last stage is copied once for each of the 15 units and once for each of
the 24 lane receivers, and each copy is the only driver of its unit's reset. All copies sample the
same first-stage flop, so the units leave reset on the same edge, in the cycle that section 1.1 of
the interface specification gives. A separate synchronizer per unit could resolve a release close to
the clock edge one cycle apart in different units.

The copies carry the keep attribute, which ``syn/synth.tcl`` moves to their flops, so synthesis
does not merge them. ``epc_reset_sync_checker`` asserts that the copies agree in every cycle and
rise on the second edge that samples ``rst_n`` high.

3.2 Configuration and commit (``epc_cfg``)
------------------------------------------

``epc_cfg`` holds the APB4 slave, the setup, control and status registers, both banks of every
banked register, mask and LUT, the commit controller, the epoch counter and the 32-entry epoch ring.
The epoch rules are the following.

* In the cycle at offset 0 the commit fires if ARM is set and ``bxt_left_bx`` equals COMMIT_BX. The
  epoch counter then increments and ARM clears, both on the edge that ends offset 0.
* The ring entry ``bxt_left_seq`` is written on that same edge with the epoch after the commit.
* The unit keeps the sequence number that the left point should take next (``cfg_left_next_q``).
  When a BCR or a release-phase wait has stepped the sequence further, every entry from that number
  up to ``bxt_left_seq - 1`` is written on the same edge with the epoch before the commit, as
  section 13.1 of the interface specification requires. The count of such entries is
  ``bxt_left_seq - cfg_left_next_q`` modulo 32. The other entries, those of crossings already past
  the left point among them, are not touched.
* ``cfg_left_epoch`` is registered on that edge and holds from offset 1 to offset 0 of the next
  schedule crossing. ``cfg_main_epoch`` is the ring entry ``bxt_main_seq`` after the fill of that
  cycle, registered on the edge that ends offset 0, and holds over the same cycles. The main point
  reads through the fill, because it reads an entry stepped past in the cycle that fills it when
  ALIGN - H_LEFT is no more than the number stepped past. ``cfg_down_epoch`` is the ring entry
  ``bxt_down_seq``, registered on the edge that ends offset 1, and holds from offset 2 to offset 1.
* A DELAY write that changes a field sets every ring entry to the epoch after the commit logic of
  that cycle. Such a write is accepted only while nothing is armed and the shadow bank is free, so
  the entries that points still have to read hold that epoch already, and the entries behind them,
  which a longer delay reads again or a skipped crossing leaves stale, get it too.
* The shadow bank is bank ``~epoch[0]``. It is busy from the commit until ``frm_out_epoch`` equals
  the epoch counter, which happens when the first maxima frame of the new epoch has left the
  framer, because the maxima lane is the last user of every crossing.

The rules on ARMED and SHADOW_FREE are applied in the register write enable. The rule that
refuses CONTROL with ARM while the commit fires is kept out of it and applied to the CONTROL pulses
alone (``cfg_wr_fired``), because the commit compare starts from ``bxt_left_bx`` late in the cycle
and would otherwise lie on every write decode, the unregistered lane counter clears among them.

ORBIT_LEN is held once for the configuration unit itself and once more for each of its 26 readers
outside it (``cfg_orbit_copies``). Copies 0 to 23 go to the receivers, copy 24 to the BX timer and
copy 25 to the spy. Every copy is written in the cycle of the register write and carries a keep
attribute, so the copies always hold the same value. Every copy is registered, so the spy, which
forms in cycle ``w`` the header played to the pins of that cycle, still numbers it with the old
length (section 5.4 of the interface specification).

The PID LUT is held in flops with one even-parity bit per entry over its two flags. Entry ``e`` of
bank ``b`` is ``cfg_pid_lut[(b*256 + e)*3 +: 3]`` as ``{parity, electron, photon}``.

Windows held by other units, such as the HCAL match LUT, are reached through the external window
port of ``epc_cfg``. Its signals are listed in the following table.

===========================  =========  =====================================================
Signal                       Direction  Meaning
===========================  =========  =====================================================
``cfg_ext_req_o``            out        Access open, from the cycle after the first access cycle
                                        until the cycle of ``ext_ready_i``
``cfg_ext_write_o``          out        Write
``cfg_ext_addr_o``           out        APB word address (byte address bits 15:2)
``cfg_ext_bank_o``           out        Bank of the view, taken in the first access cycle
``cfg_ext_wdata_o``          out        Write data, not merged
``cfg_ext_strb_o``           out        Byte strobes
``cfg_ext_wr_allow_o``       out        The shadow bank rules allow a write in this cycle
``cfg_ext_parity_inject_o``  out        CONTROL.PARITY_INJECT is pending
``ext_ready_i``              in         The unit has done the access in this cycle
``ext_rdata_i``              in         Read data, valid with ``ext_ready_i``
``ext_err_i``                in         Spy and monitor refusal, valid with ``ext_ready_i``
===========================  =========  =====================================================

A unit answers every request exactly once. It writes only in the cycle of ``ext_ready_i`` and only
when ``cfg_ext_wr_allow_o`` is high in that cycle, and the APB slave completes the transfer one
cycle later, with PSLVERR for a write that was not allowed. A write to the active view is refused
in the first access cycle and never reaches the unit. The spy and monitor registers (0x040 to
0x0BF) use the same port. For them the shadow bank rules do not apply, and the unit's own refusal
comes back on ``ext_err_i``. The top level routes a request to ``epc_spy`` when its word address is
below the lane region and to the HCAL combiner otherwise. The PID and HCAL parity reports are merged in
``epc_cfg`` before PARITY_STATUS, the PID report first.

3.3 BX timer (``epc_bx_timer``)
-------------------------------

The timer keeps the phase, the BX counter (wrapping at ORBIT_LEN), the free-running 5-bit sequence
counter and the schedule offset in a lead timeline, which runs one cycle ahead of the timeline that
the units see. Every output of the timer is a flop loaded from the lead registers, so the units'
timeline is the lead one cycle later, and what a unit needs a cycle early is decoded from the lead's
next state and registered. The point of a read delay ``D`` has BX ``(bx - D) mod ORBIT_LEN`` and
sequence ``(seq - D) mod 32``, where ``bx`` and ``seq`` are the local values in the cycle at offset
0. The points load in the cycle before offset 0, from the lead values and the setup values of that
cycle. The units' timeline leaves reset at offset 0 with no load before it, so the points, the tag
slot and every copy reset to the values that a load would give with BX ID 0, sequence 0 and the
reset values of DELAY and ORBIT_LEN.

The lead's step at phase 9 stores the BX ID plus one, and the wrap is applied in the next cycle, at
the lead's phase 0, with the ORBIT_LEN copy of that cycle. That cycle is ``w + 1`` for a units' step
in ``w + 2``, so a write that completes in ``w`` decides the wrap of every step from ``w + 2`` on, a
raising write included, and a step in ``w + 1`` keeps the old length. Until its step a BX ID can lie
at or above a shorter orbit written under it. Each point then takes the orbit length off ``bx - D``
once, which is exact while ``bx`` is below twice the new length. The lead's successor for the BCR
check below is still wrapped with the length of the decision cycle.

``bcr`` goes straight into a flop on the timer's own reset. The lead acts on the registered pulse,
so a pulse in cycle ``t`` restarts the lead in ``t + 2`` and the units in ``t + 3``, with the
BCR_OFFSET of cycle ``t + 1``. The lead compares BCR_OFFSET with its own successor BX ID, wrapped at
ORBIT_LEN, and a pulse that meets the lead at phase 9 with the two equal changes nothing. The
restart, error and synced decisions are registered twice, so ``bxt_restart``, ``bxt_bcr_error`` and
``bxt_synced`` change in cycle ``t + 3`` with the units' phase 0.

``bxt_disturbed`` is loaded in the cycle before each offset 0 and holds through the schedule
crossing. It is set for the 32 schedule crossings that start after a BCR that moves the timeline
takes effect, the first one included, or after ``cfg_setup_moved`` while the timer is synced, and
for every schedule crossing that starts while BX_SYNCED is clear, the first one out of reset
included. ``epc_cfg_setup`` raises ``cfg_setup_moved`` in the cycle of a write to ORBIT_LEN or DELAY
whose value differs from the register in any field. Each receiver registers it and in the next cycle
clears all its slot valid and pending bits, which wins over a header accepted in that cycle. The
cleared bits are first seen by a valid sample two cycles after the write, so the timer also
registers ``cfg_setup_moved`` into ``bxt_discard``, which is high in the cycle after the write and
makes the aligner fail every check made in that cycle (section 3.5). This covers a write at offset
0, 7 or 9, whose next cycle holds the left, down or main check. The flop keeps the 1,250 ps boundary
of ``cfg_setup_moved`` (section 4.2) away from the valid bits and the aligner.

The offset runs from the applied release phase ``bxt_release_q``, not from RELEASE_PHASE itself. When
the two differ at the lead's offset 9, the lead holds the offset at the wait value 10 until the
cycle before the phase equals RELEASE_PHASE, then enters offset 0 and takes the new value. The wait
value is even, like the offset 0 it replaces, because the left stream picks the high word of its last
row on an even offset. No unit acts on it, and the left row load is limited to offsets 2 to 8. A BCR
that moves the timeline takes RELEASE_PHASE at once. Because the lead decides the wait, RELEASE_PHASE
is sampled in the units' offset 8.

The aligner's cycle-ahead signals are all registered in the timer. ``bxt_select`` carries the
evaluation cycles (offsets 1, 2 and 9). The tag RAM read strobe ``bxt_tag_re`` is high in the cycle
before every offset 0 (the main tag, which also covers the last cycle of a wait and a restart at
RELEASE_PHASE 0), at offset 0 (left) and at offset 7 (down), and ``bxt_tag_raddr`` holds the slot,
the main one winning. The main slot is formed with the ALIGN value of the cycle before the point load,
so in the cycle after a DELAY write it can be the old slot. That write discards every held frame,
and the aligner fails a tag read from any other slot than the one it checks, so the crossing reads
as zero either way.

Every unit that reads the timeline gets its own registered copy, loaded from the lead registers in
the same cycle, so the copies hold the same values in the same cycles and no net that leaves the
timer reaches more than one unit. The copies are listed in the following table. They carry a keep
attribute, which ``syn/synth.tcl`` moves to their flops so that synthesis does not merge them.

=========================  ==================================================================  ======
Consumer                   Signals                                                             Copies
=========================  ==================================================================  ======
Lane receiver              ``bxt_bx``, ``bxt_phase``, ``bxt_offset``, ``bxt_main_bx``,          24
                           ``bxt_main_seq`` (ports ``bxt_rx_*``)
Aligner                    ``bxt_select`` and the bx and seq of the three read points          1
Aligner tag RAMs           ``bxt_tag_re``, ``bxt_tag_raddr``, one copy per six lanes           4
Aligner decode groups      ``bxt_offset`` (ports ``bxt_aln_offsets``), one copy each for the    4
                           buffer read, stream, check and left-halo decodes
Aligner crossbar           bit 0 of ``bxt_offset`` (port ``bxt_aln_odd``)                       1
Configuration unit         ``bxt_offset``, ``bxt_left_bx`` and the seq of the three read       1
                           points (ports ``bxt_cfg_*``)
Spy                        ``bxt_bx``, ``bxt_phase``                                           1
Monitor                    ``bxt_restart`` (port ``bxt_mon_restart``)                          1
=========================  ==================================================================  ======

``bxt_disturbed``, ``bxt_discard``, ``bxt_bcr_error`` and ``bxt_synced`` have one reader each and
are not copied, and ``bxt_restart`` goes to the output framer.

3.4 Lane receiver (``epc_lane_rx``)
-----------------------------------

One receiver per physical lane does frame sync, the 32-bit parallel CRC-16, the header checks and
the counters, and writes its own delay buffer and tag RAM. The slot valid and pending bits are
flops in the receiver, 32 of each.

``phy_data`` and ``phy_valid`` go straight into the receiver's input register. The spy's played
word, valid bit and select come from spy flops one cycle behind the pins, and a 2:1 multiplexer
behind the input register picks them when the select is set, so the stage 1 logic sees a played
word in the same cycle as it would see the PHY word it replaces.

* On header acceptance (cycle ``t + 2``) the slot's valid bit is cleared and its pending bit is
  set. The receiver presents the tag row of the slot with the header fields in cycle ``t + 3``,
  and the aligner writes it in cycle ``t + 4``.
* When the CRC word passes, the valid bit is set only if the pending bit is still set. The pending
  bit is cleared with it in every case. A header accepted into the slot while the CRC result is on
  its way through the three result flops cancels that result, so the result neither sets the valid
  bit nor clears the pending bit that now belongs to the later frame.
* In the cycle at offset 0 (``EPC_OFS_MAIN_CHECK``) the valid and pending bits of slot
  ``bxt_main_seq`` are cleared. This clear wins over a set in the same cycle, so a CRC word that
  arrives after the main release of its slot can never validate the slot again.

The tag word holds the BX ID in bits 11:0, the lane ID in bits 16:12, the frame type in bits
19:17, the sender's degraded bit in bit 20 and the sender's epoch in bits 24:21.

The slot of an accepted header is ``(bxt_main_seq + d) mod 32``, with the window distance ``d`` of
the interface specification, from the timer values of the acceptance cycle. It comes from the full
distance, so it is exact at every orbit length. The slot masks use it in that cycle. It is also
held in the slot register, which drives the tag write address in the next cycle, while a register
of the header fields drives the write data, so the tag write port leaves the receiver from flops. A
BCR or a setup write that moves the timeline in the write cycle therefore changes neither the
address nor the row, which are those of the acceptance cycle.

The late write is not seen by a read point because the slot's valid bit is clear from the
acceptance edge until its CRC word passes. A read of the row in the write cycle returns the old
row, and the valid sample that follows it is still clear. Two consecutive frames of a lane meet in
one slot when a BCR repeats a BX ID. The CRC result of the first frame is then still in the result
flops when the second is accepted, and it is cancelled (``rx_retake_s1`` to ``rx_retake_s3``), so
the slot turns valid only at the second frame's own CRC result, eleven cycles after its tag write.
``a_valid_own_frame`` in the receiver checker asserts that interval for every valid bit that rises.

The latency check and LANE_STATUS use ``(bx - hdr_bx) mod ORBIT_LEN``, formed in stage 1 with the
ORBIT_LEN copy of that cycle, which already holds a write completed in the header's pin cycle. The
window distance is formed in stage 2 from the header BX plus zero, one and two orbit lengths of
stage 1, because a main BX loaded before an ORBIT_LEN write can lie at or above the new length. Both
are exact while the local BX ID and the main BX are below twice the new length.

3.5 Delay buffers, remap and release (``epc_align``)
----------------------------------------------------

``epc_align`` holds the 24 data RAMs (128 x 64, one read and one write port) and the 24 tag RAMs
(32 x 46) behind ``epc_ram_1r1w``, and runs the schedule of section 2.1. For each read point and
each logical lane ``l`` it takes the physical lane ``p = REMAP[l]`` of the point's bank and passes
the data only if the sampled valid bit of ``p`` is set and the tag holds the point's BX ID, lane
ID ``l`` and the frame type expected for ``l`` in the point's chip mode. Failed lanes are zeroed.
The point's degraded bit is the OR, over the logical lanes that are used in the mode and enabled,
of a failed check or a set sender's degraded bit, ORed with ``bxt_disturbed``. The left point uses
logical lane 0 and the down point logical lanes 0 to 15 and 17. Disabled or unused lanes read zero.

The physical lane checks are made once per point, in the check cycle, for all lanes at once and
registered. A check passes only if the tag read in the cycle before was of the slot checked and
``bxt_discard`` is low, so no lane passes at any point in the cycle after a setup write that moves
the timeline. In the evaluation cycle the remap crossbar takes the registered check of each logical
lane's physical lane, and a one-lane crossbar beside it takes the check of the spare lane of the
point's bank. Each logical lane ``l`` then forms three terms: ``primary_pass``, ``spare_pass`` (the
spare's check with lane ID ``l`` and the type expected for ``l``) and the point's latch
``latched[l]``. The lane reads the spare when failover is enabled and either ``latched[l]`` is set
or the latch sets in that cycle, which is ``~|latched & ~primary_pass & spare_pass``. The data path
keeps the remap crossbar as it is and adds one spare row taken by the spare lane number, and a
two-way select per logical lane picks between them after the crossbar. This keeps the latch decision
off the crossbar select lines.

The latch logic sees only the lanes whose data the point uses (all for the main release, lane 0 for
the left halo, lanes 0 to 15 and 17 for the down halo, none at the halo points in selector mode).
It keeps one flop per point that is set when the check offset of the cycle before was the point's
own, and an evaluation strobe without it changes no latch and counts nothing. A BCR restart can
move an evaluation cycle to another offset or land on the evaluation offset of a point whose check
was not made, and the flop keeps the registered checks of one point from being taken by another.
The choice of every lane is registered with the point's other results, so the eight rows of a
crossing all come from the source chosen at its evaluation. The three latch sets are flops of 24
bits each, one hot or zero, cleared together by ``cfg_failover_clear`` with a latch set in the same
cycle winning. The main point's set is decoded into the primary's physical lane through the main
bank's REMAP and drives one ``epc_rx_counter`` per physical lane, cleared by bit 3 of that lane's
``cfg_cnt_clear``.

The latches are not banked. Each point instead keeps one flop with the bank of its last evaluation,
and ``aln_moved`` flags every logical lane whose REMAP entry or spare lane differs between the two
banks. An evaluation whose bank differs from the point's flop masks the moved lanes out of the
point's latches before the free test and the spare choice, and writes the masked set back, so a
latch never carries a spare choice from one bank into a crossing of the other. The comparison reads
both banks directly. That is safe because the shadow bank is frozen from ARM until every point has
made its first evaluation in the new epoch. Banked latches would need a second set of 72 flops and
would still have to be cleared when their bank comes back into use, so they give the same behaviour
at a higher cost.

The receivers' write ports reach the register files through a write register in ``epc_align``,
one flop for every enable, address and data bit, so that no write pin of a register file is driven
from a pin of the aligner's layout partition. Each row is written one cycle after the receiver
presents it, which section 2.2 shows to be in time for every read. The spare tag bits 45:25 are
always zero from the receiver, so they are written as constant zero and take no flop. The register
holds 2,472 flops at 24 lanes (1,728 for the data RAMs and 744 for the tag RAMs). The read enables
and addresses come from the timer's registered copies (section 3.3), those of the data RAMs through
the read decode of the aligner, so at the partition they still arrive from input pins.
``a_buf_write_before_valid``, ``a_tag_write_before_valid`` and ``a_tag_write_before_read`` in the
aligner checker assert that no row is written into a slot whose valid bit is set, and that a tag
check in the cycle after a tag write still finds the slot invalid.

The write address and data pass one more stage of flops, clocked on the falling edge
(``aln_buf_waddr_fall``, ``aln_buf_wdata_fall``, ``aln_tag_waddr_fall`` and
``aln_tag_fields_fall``), before they reach the register files. The write enables stay on the
rising-edge flops of the write register. In layout the register files' clock arrives up to about
150 ps after that of the flops, and their write pins need 50 ps of hold, which rising-edge flops
meet only through several hold buffers on every pin. Launched on the falling edge, the address and
data hold for half a cycle after the rising edge that writes them. That edge is the one that would write the row without the
stage, which therefore adds no cycle and is not seen at any port. The path from the stage to the
register file has half the period (1,250 ps). The stage adds one flop for every address and data
bit, 2,424 at 24 lanes (1,704 for the data RAMs and 720 for the tag RAMs), which brings the write
path to 4,896 flops. These are the only flops of the block clocked on the falling edge.

The number of lanes is the parameter ``LANES`` (24 by default). All lane buses scale with it, REMAP
and SPARE values at or above ``LANES`` read zero and fail their checks, and logical lanes that do not
exist at a reduced size drop out of the down-halo word, which then carries zero in their place.
The layout partition takes the lane count from ``ALIGN_LANES`` (24 unless given).

3.6 Halo transmitter (``epc_halo_tx``)
--------------------------------------

The left payload is the eight words of logical lane 0 in order, with frame type halo column. The
down payload is byte 0 of word 1 of logical lanes 0 to 15 packed four columns to a word into words
1 to 4 (lowest column in the lowest byte), byte 0 of word 1 of logical lane 17 in bits 7:0 of word
5, and zero in words 6 to 8, with frame type halo row. In selector mode both lanes send idle frames.

3.7 Tower image (``epc_tower``)
-------------------------------

The tower unit delays the main stream by one word and presents, for row group ``k`` (rows ``4k`` to
``4k+3``), the six rows ``4k-1`` to ``4k+4`` of columns 0 to 16 in ``twr_rows`` (row slot ``j`` holds
row ``4k-1+j``, tower ``(c, 4k-1+j)`` at ``[(j*17 + c)*8 +: 8]``). Row -1 reads as zero. Row 32 and
its corner come from logical lane 16 (words 1 to 4 hold row 32, columns 0 to 15, word 5 bits 7:0
hold the corner) and are held from the halo lane's early words. Column 16 comes from logical lane
17. The masks of rows ``4k-1`` to ``4k+3`` are presented in ``twr_join_right`` and ``twr_join_up``
for columns 0 to 15 only, the bit of tower ``(c, 4k-1+j)`` at ``j*16 + c``, with row -1 cleared.

The preshower image covers columns -1 to 17 and rows 0 to 32. Cell ``(c, r)`` has index
``n = r*19 + c + 1``, its preshower bit is bit ``2n`` and its bi-pad bit is bit ``2n+1`` of the
1280-bit vector formed by logical lanes 18 to 22, words 1 to 8, in that order (lane 18 word 1 is
bits 31:0). The unit presents the image as ``twr_ps`` and ``twr_bp``, 627 bits each, with the bits
of cell ``n`` at bit ``n``. ``twr_ps_valid`` pulses when a crossing's image is complete, and the
image holds until the next pulse.

3.8 Cluster former (``epc_cluster``)
------------------------------------

For each row group the cluster former computes 64 candidates, candidate ``(c, 4k+i)`` at index
``i*16 + c``. In 2x2 mode the candidate is the masked 2x2 sum anchored at the tower, every candidate
is qualified and its quadrant code is 3. In 3x3 mode the candidate is the masked 3x3 sum around the
tower, qualified by the local-maximum and fraction rules, and its quadrant code names the anchor of
the highest of the four 2x2 clusters containing the center (0 for ``(c-1, r-1)``, 1 for
``(c, r-1)``, 2 for ``(c-1, r)``, 3 for ``(c, r)``, ties to the lower code).

Every candidate also carries the position terms of section 8.5 of the interface specification in
the crossing's mode: the unsaturated raw sum of its included towers and the signed differences X
and Y of its column and row sums. They are formed in stage 1 from the two column sums that the 2x2
sum adds and from the left column and the two lower towers that the 3x3 side sum adds. The mode is
applied in stage 1, where it gates the 3x3 towers and picks the inner column and row, so only one
pair of differences is registered. The side sum is gated by the mode in stage 2, so the 12-bit raw
register also holds the 2x2 sum. The terms leave with the ET of their candidate and add 7,168 flops
at 16 columns (22 bits per candidate in four stages and 12 bits in two). A 3x3 center in column 0
or row 0 is not evaluated, and its terms leave out the towers that the chip does not receive, as
its sums do.

The number of own columns is the parameter ``NUM_COLS``, 16 by default. ``epc_top`` uses the
default, and the maximum finder is built for 16 columns only. A smaller value gives the cluster
former of a chip with ``NUM_COLS`` columns and 32 rows. Column ``NUM_COLS`` takes the place of the
halo column, column 0 is still never a 3x3 center, and the row group stream and its timing are
unchanged. The layout partition uses ``NUM_COLS`` = 8. The ports that scale with the parameter are
given in the following table, with ``n`` for ``NUM_COLS``.

=======================================  ===========  ======================================================
Port                                     Width        Layout
=======================================  ===========  ======================================================
``twr_rows_i``                           48 (n + 1)   Tower ``(c, 4k-1+j)`` at ``[(j*(n+1) + c)*8 +: 8]``
``twr_join_right_i``, ``twr_join_up_i``  5n           Mask of ``(c, 4k-1+j)`` at bit ``j*n + c``
``clu_et_o``                             40n          Candidate ``(c, 4k+i)`` at ``[(i*n + c)*10 +: 10]``
``clu_qual_o``                           4n           Candidate ``(c, 4k+i)`` at bit ``i*n + c``
``clu_quad_o``                           8n           Candidate ``(c, 4k+i)`` at ``[(i*n + c)*2 +: 2]``
``clu_raw_o``                            48n          Candidate ``(c, 4k+i)`` at ``[(i*n + c)*12 +: 12]``
``clu_dx_o``, ``clu_dy_o``               44n          Candidate ``(c, 4k+i)`` at ``[(i*n + c)*11 +: 11]``
=======================================  ===========  ======================================================

A candidate depends only on the towers of its own and the two neighbouring columns and on the masks
of its own and the left column. The expected candidates of a reduced former are therefore those of
the reference model for columns 0 to ``n - 1`` of a full image whose columns 0 to ``n`` hold the
reduced image with its halo column, which is how ``dv/unit/cluster_small`` checks it at ``n`` = 8.
Both cluster benches compare the position terms of every candidate with ``position_terms`` of the
model.

3.9 Maximum finder (``epc_maxfind``)
------------------------------------

The maximum finder reduces each block's 64 candidates to the highest qualified sum, ties to the
lower address, and presents blocks ``2p`` and ``2p+1`` together once row group ``2p+1`` is done.
A block without a qualified candidate reports ET 0, address 0 and quadrant code 3.

The winner's raw sum and differences travel through the comparison tree with its ET and address,
and the comparison looks at the ET alone. A block without a qualified candidate reports them as
zero. The pair presents them in ``mxf_raw_o``, ``mxf_dx_o`` and ``mxf_dy_o``, block ``2p+k`` at
item ``k``. They add 34 bits to every tree entry and 408 flops.

3.10 Position refinement (``epc_cog``)
--------------------------------------

``epc_cog`` turns the raw sum and differences of each block maximum into its offsets, X and Y in
eighths of a tower (section 8.5 of the interface specification). It takes the block pairs of
``epc_maxfind`` at offsets 12 to 18 and presents block ``b`` at offset ``18 + b`` on
``cog_valid_o``, ``cog_block_o`` and ``cog_pos_o`` (``{Y, X}``), one block per cycle.

The even block of a pair enters the dividers with its pair and the odd block one cycle later from a
holding register, which also keeps the pair's MODE.CLUSTER_3X3 bit, read from the bank of
``mxf_epoch_i[0]``. There are two shift-and-subtract dividers, one for X and one for Y. The
dividend ``2|N|`` is ``16|d|`` in 3x3 mode and ``8|d|`` in 2x2 mode, each step is a 13-bit compare
and subtract against the raw sum, and the five quotient bits give ``q = floor(2|N| / S)``. The
magnitude ``(q + 1) >> 1`` then takes the sign of ``d``. A raw sum of 0 gives zero offsets, and
magnitudes are held to -8 and +7, which only a numerator outside a qualified maximum's range
reaches. The stages of block ``2p`` are given in the following table, and block ``2p + 1`` runs one
cycle behind.

=====  ==============  ==============================================================
Stage  Offset          Work
=====  ==============  ==============================================================
s0     ``12 + 2p``     Block select, odd block held, bank bit
s1     ``13 + 2p``     Signs, magnitudes and dividends
s2     ``14 + 2p``     Quotient bits 4 and 3
s3     ``15 + 2p``     Quotient bits 2 and 1
s4     ``16 + 2p``     Quotient bit 0 and rounding
s5     ``17 + 2p``     Sign, range hold and raw sum 0
out    ``18 + 2p``     ``cog_valid_o``, ``cog_block_o``, ``cog_pos_o``
=====  ==============  ==============================================================

Block 7 leaves at offset 25, five cycles before the result strobe at offset 30. Pairs must come at
least two cycles apart. A pair that arrives one cycle after another takes the dividers, and the
earlier pair's odd block is lost, which can happen only to a crossing cut by a restart.

3.11 Particle ID (``epc_pid``)
------------------------------

The PID unit looks up the flags of up to two maxima per cycle, applies erase and holds the
complete crossing result until its strobe at offset 30. A maximum with ET 0 gets flags 0 and makes
no LUT read. In HCAL and selector mode the flags are zero and no LUT read is made.

The offsets of block ``b`` come from ``epc_cog`` at offset ``18 + b``, after the flags of the
crossing are complete, and blocks 0 and 1 of the next crossing come at offsets 28 and 29, before
the strobe. The offsets are therefore collected in a register of seven blocks and moved with
block 7, at offset 25, into a completed register of their own, which the strobe copies with the
rest of the result. Bits 25:18 of word ``b`` of the unerased payload hold the offsets of block
``b``. The maxima payload carries them too, except for a maximum that erase reports with ET 0,
whose offsets are zero. Bits 29:26 hold the neutral-pion tag (section 3.12) and bits 31:30 are zero
in both payloads. The offsets add 184 flops.

The PID unit keeps no copy of the preshower image. It reads the tower unit's image while the block
pairs of the crossing pass its first stage, two to eight cycles after the crossing's
``twr_ps_valid`` pulse, and the next image is loaded ten cycles after that pulse. A change that
delays the maxima by two cycles or more must bring the copy back.

The result header does not come from the block pairs, because after a timeline restart the next
crossing can start fewer than ten cycles after the last. The last pair of the next crossing then
reaches the completed register before the strobe of the cut one, or the cut crossing has no last
pair at all. The BX ID, epoch and degraded bit of the main stream's index-0 word instead shift down
a chain of 26 entries every cycle, so the strobe takes the header of its own crossing. Pair ``p``
leaves stage 2 at offset ``14 + 2p`` and ORs its degraded bit and parity errors into the entry that
holds its crossing in that cycle. The chain adds 442 flops. The payload of a cut crossing is still
taken from the completed register and can belong to another crossing.

The offsets need no chain of their own. Each block comes at a fixed cycle after the index-0 word
of its own crossing, so a later crossing writes block ``b`` only after an earlier one has, and
block 7 of the first crossing after a restart window overwrites the whole completed register.
Outside the restart windows the strobe therefore takes the offsets of its own crossing. Inside a
window a cut crossing can take the offsets of another crossing, as it can take its flags.

3.12 Neutral-pion tag (``epc_pi0``)
-----------------------------------

``epc_pi0`` forms the neutral-pion tag of each crossing (section 9.8 of the interface
specification). ``epc_pid`` presents every block pair one cycle after its stage 2, pair ``p`` at
offset ``15 + 2p``, with the ET, address and final flags of both blocks and the bank bit of the
crossing (``pid_pair_*_o``). The unit presents one tag per crossing at offset 25
(``EPC_PI0_OUT_OFS``) on ``pi0_valid_o`` and ``pi0_tag_o``, which holds ``{tagged, lead block,
partner block}`` and is zero when the crossing is not tagged.

A maximum is a photon when its flags are 01 and its ET is greater than MIN_ET of the pair's bank.
The two photons of each pair are ordered, and the pair is merged with the two photons held from the
earlier pairs. The held photons come from lower blocks, so they keep a tie, and the even block keeps
a tie within the pair. Pair 0 discards the held photons, so a crossing cut short by a restart
leaves nothing in the next one. Pair 3 starts the arithmetic, whose stages are given in the
following table.

=====  ==============  ==============================================================
Stage  Offset          Work
=====  ==============  ==============================================================
s0     ``15 + 2p``     Photon test, pair order and merge into the held lead and partner
s1     22              Column and row distances, squared distance, 10 x 10 ET product
s2     23              Mass figure ``M``, 20 x 11 product
s3     24              ``M`` against PI0_MASS_LO and PI0_MASS_HI, ENABLE
out    25              ``pi0_valid_o``, ``pi0_tag_o``
=====  ==============  ==============================================================

The column and row distances are magnitudes of 4 and 5 bits, taken as the larger position minus the
smaller. A signed 4-bit difference would turn the distance from column 0 to column 15 into 1. Each
multiply has a stage of its own, because a 16 x 16 multiply takes about 1.5 ns of the 2.5 ns period
at the slow corner. MIN_ET is read through the bank bit of each pair, and ENABLE and the window
through the bank bit of pair 3. Every input and output of the unit is driven by a flop, so it adds
no unregistered boundary to section 4.2.

``epc_pid`` takes the tag into a completed register of its own when ``pi0_valid_o`` comes, and
decodes it into bits 29:26 of the eight words when the strobe at offset 30 copies the rest of the
result, as it does for the offsets. The lead's word gets PI0_LEAD in bit 26 and the partner's block
in bits 29:27, and the other words get zero. The tag of the next crossing comes at offset 35 at the
earliest, after the strobe. The lead carries the photon flag and is never erased, so both payloads
carry the same bits 29:26. In HCAL and selector mode the flags are zero, so no tag arises. The pair
outputs and the tag add 79 flops to ``epc_pid``, and ``epc_pi0`` holds 130.

Like the offsets, the tag needs no chain of its own. It comes at a fixed cycle after the index-0
word of its own crossing, so outside the restart windows of section 5.1 of the interface
specification the strobe takes the tag of its own crossing. Inside a window a cut crossing without
its pair 3 leaves the completed register unchanged, and the strobe of a cut crossing can take the
tag of another crossing, as it can take its flags. Such a frame is degraded.

``epc_pi0_checker`` asserts that the tag comes exactly four cycles after every pair 3 and at no
other time, that a tag names two different photon blocks in ET order inside the window of the
crossing's bank, and that the tag of a crossing whose pairs came in order equals the one that the
checker forms from the pairs by the rule. ``epc_pi0_result_checker``, bound into ``epc_pid``,
asserts the format of bits 31:26 of both payloads and that the result of a crossing outside the
restart windows carries the tag of its own crossing on two words flagged as photons.
``dv/unit/pi0`` drives the unit directly and compares every tag and its cycle with a reference
written from the rule.

3.13 HCAL combiner (``epc_hcal_comb``)
--------------------------------------

The combiner takes the ECAL maxima from words 1 to 8 of logical lanes 18 to 21 of the main stream
(offsets 3 to 10) and moves the complete set, with its BX ID, into one of two entries with word 8,
because the next crossing's first words arrive while this crossing is still being looked up. Each
block pair takes the entry that holds its own BX ID. After a restart both entries can hold the same
BX ID, so a pair takes the entry loaded last when its BX ID matches, because that is the one loaded
by its own stream whenever the crossing is outside the restart windows. The block pairs of
``epc_maxfind`` arrive at offsets 12, 14, 16 and 18. Each pair is split into one block per cycle, so
block ``b`` passes through the stages given in the following table at offset ``13 + b`` and later.

=====  ======================================================================  ============
Stage  Work                                                                    Offset
=====  ======================================================================  ============
h1     Pair registered with the ROUTE words of its two blocks                  ``13 + 2p``
h2     One block, ECAL maximum and lookup enable of each slot                  ``13 + b``
h3     Row address to the four slot RAMs                                       ``14 + b``
h4     RAM data, parity check and match bit                                    ``15 + b``
h5     Highest matching ECAL ET, parity report registered                      ``16 + b``
h6     Sum, saturation and flag into the crossing register                     ``17 + b``
=====  ======================================================================  ============

The crossing is complete at offset 25 and holds until offset 34, which spans the PID result strobe
at offset 30. The block pairs may therefore come up to five cycles later than they do now before the
combiner misses the strobe, and the checker of the unit asserts both alignments. At that strobe the
combiner passes the PID payload through, or in HCAL mode replaces bits 17:0 of every word with its
own and ORs its parity errors into the degraded bit, so the framer and the latency are the same in
every mode. Bits 31:18 always come from the PID payload, so the HCAL cluster's offsets are kept.

The parity errors of a crossing do not go through the crossing register, which the next crossing
can replace before the strobe after a timeline restart. A flag per crossing shifts down a chain of
13 flops from offset 18 to the strobe, and block ``b`` ORs its parity errors into entry ``b`` at
offset ``17 + b``, where the flag of its own crossing is then.

The match LUT sits in ``epc_hcal_lut`` as four ``epc_ram_1rw`` of 256 x 34, one per slot, with
the row address ``{bank, HCAL address, ECAL address[5]}`` and the two parity bits in bits 33:32.
Lookups of a crossing use the RAMs at offsets 4 to 9, 0 and 1 of the schedule (stage h3 of blocks 0
to 7), and always take the RAM in their cycle. The window port takes any cycle without a lookup in
the addressed slot. A read answers one cycle after its RAM read. A write with all strobes answers in
the cycle it writes. A write with some strobes low reads the row first, merges in the cycle after
and writes then if that cycle is free, or holds the merged row until the next free cycle. Each RAM
has a written flag per row, reset to zero, so a row not written since reset reads as zero with
good parity.

3.14 Output framer (``epc_out_framer``)
---------------------------------------

The framer builds the four output lanes from the result and halo payloads, fills in the lane ID of
the crossing's bank, generates the CRC word and sends zero words with ``out_valid`` low until the
first frame of each lane is due. In selector mode the maxima and candidate lanes take the payload,
BX ID, epoch and degraded bit of the selector result, which is strobed in the same cycle as the
particle ID result. ``frm_out_epoch`` is the epoch of the last maxima-lane frame whose CRC word has
been sent. Payload words are sent as presented at the strobe, so the offsets in bits 25:18 reach the
maxima frame in ECAL and HCAL mode and the unerased maxima frame in ECAL mode.

A timeline restart cuts the reads of the crossings in progress, so the framer sets the degraded bit
of every frame that is not idle whose strobe comes in the cycle of ``bxt_restart`` or in the
following 29 cycles (maxima and candidate lanes) or 11 cycles (halo lanes). An idle frame always
carries a clear degraded bit and a zero payload.

3.15 Top-n selector (``epc_topn``)
----------------------------------

The selector takes the main stream of logical lanes 0 to ``NUM_SOURCES - 1`` and computes every
crossing in every mode. The framer decides what is sent. Its ports are given in the following
table, and a crossing is eight consecutive words with ``sel_in_idx_i`` 0 to 7.

=======================  ===  ===============  ==================================================
Port                     Dir  Width            Meaning
=======================  ===  ===============  ==================================================
``sel_in_valid_i``       in   1                One word of every source
``sel_in_idx_i``         in   3                Block, 0 starts a crossing
``sel_in_data_i``        in   32 x sources     Maxima word of source ``l`` at ``[32l +: 32]``
``sel_in_bx_i``          in   12               BX ID, valid with index 0
``sel_in_epoch_i``       in   4                Epoch, valid with index 0
``sel_in_degraded_i``    in   1                Degraded bit, valid with index 0
``cfg_source_kind_i``    in   2 x sources      SOURCE_KIND, bank ``b`` at ``[b*NUM_SOURCES +: NUM_SOURCES]``
``cfg_sel_slot_i``       in   90               SEL_SLOT, bank ``b`` slot ``s`` at ``[b*45 + s*15 +: 15]``
``sel_valid_o``          out  1                Result strobe
``sel_max_payload_o``    out  256              Slot 2 in words 1 to 4, offsets of slots 0 to 2 in words 5 to 7, word ``w`` at ``[32(w-1) +: 32]``
``sel_cand_payload_o``   out  256              Slot 0 in words 1 to 4, slot 1 in words 5 to 8
``sel_bx_o``             out  12               BX ID of the result
``sel_epoch_o``          out  4                Epoch of the result
``sel_degraded_o``       out  1                Degraded bit of the result
=======================  ===  ===============  ==================================================

``sel_valid_o`` pulses ``EPC_SEL_LAT`` (27) cycles after the index-0 word, with the payload, BX ID,
epoch and degraded bit valid in that cycle. At the top level this is offset 30, the cycle of the
particle ID result strobe. Crossings may start every ten cycles or later, and nothing is carried
from one crossing to the next. SOURCE_KIND and SEL_SLOT of the crossing's bank (bit 0 of its epoch)
must hold from the index-0 word to the strobe, which the commit rules guarantee at the top level.

After a timeline restart the next crossing can start fewer than ten cycles after the last. The
capture and the held bank bits of the crossing in flight are then overwritten and its candidates are
spoiled, but its header is not. The BX ID, epoch and degraded bit shift down a chain of 27 entries
every cycle, so the strobe of every crossing carries the header of its own index-0 word. The bank bits
of cycles 9 and 19 are loaded from that chain.

The pipeline is counted in cycles from the index-0 word (cycle 0), and each signal's stage suffix
names the cycle in which it is present. The steps are given in the following table.

=========  =================================================================================
Cycle      Step
=========  =================================================================================
0 to 7     Input words registered
1 to 8     Type and per-slot eligibility of 16 inputs a cycle, written into the capture planes
8          Pair ET of all inputs and type-3 eligibility, written into the capture planes
9 to 18    Threshold search, the stage of bit ``k`` in cycle ``18 - k``
11         Snapshot of the ET, pair-ET, address and offset planes taken at the end of the cycle
19         Tie selection
20         Rank of the selected inputs in address order
21         Extraction of up to four words per slot, with their offsets, from the snapshot
22         Sort into descending ET, candidate and offset word format, result register written
27         ``sel_valid_o``
=========  =================================================================================

Inputs are held as bit planes, bit ``k`` of input ``i = 8 * source + block`` at ``k * 128 + i``, so
a search stage reads one 128-bit plane. The capture is written block by block and the next crossing
overwrites its first column at the end of cycle 11. The snapshot copies the ET, pair-ET, address
and offset planes in that cycle and holds them until the end of cycle 21. The stages of bits 9 to 7
therefore read the capture and the stages of bits 6 to 0 and the extraction read the snapshot.
Crossings closer than ten cycles would break this, which the input contract excludes.

Each search stage carries two bits per input and slot. ``above`` marks an eligible input whose ET
bits above the current one exceed the threshold found so far, and ``tied`` one whose bits equal it.
``tied`` starts as the eligibility bit and ``above`` as zero. An input reaches the trial value when
``above | (tied & et[k])``. A population count of these 128 bits, saturated at four, is compared with
COUNT, and bit ``k`` is kept when the count reaches it. A kept bit leaves ``above`` as it was and
clears ``tied`` where ``et[k]`` is 0. A cleared bit sets ``above`` to the reach bits and clears
``tied`` where ``et[k]`` is 1. After the last stage ``above`` marks ET greater than T and ``tied`` ET
equal to T, and T itself is never stored.

Counts up to four are thermometer coded in four bits (bit ``j`` set when the count is at least
``j + 1``) and held as four planes, so a saturating add of two counts is a single AND-OR level per
bit on whole vectors. The population count (``epc_topn_count``) adds the upper half of the counts
to the lower half seven times, a tree of 127 adders. Tie selection takes the count of ``above``
bits and a prefix count of the ``tied`` bits (``epc_topn_prefix``, a Kogge-Stone tree of seven
levels with a fan-out of two) and keeps a tie while the two together stay below COUNT. The rank
step repeats the prefix count over the selected bits and decodes ranks 0 to 3 into four one-hot
pick vectors. Extraction ANDs each pick vector with every ET, index, address and offset plane and
ORs the 128 results. Because the words come out in address order and a selected input has ET 1 or
more, the sort compares the four ETs pairwise, a word moving behind an equal word only if that word
came first, and empty words sort last.

The offsets (bits 25:18 of an input) take no part in the search. They are captured as eight more
planes beside the address, follow it through the snapshot, the extraction and the sort, and leave
as one byte per candidate word in words 5 to 7 of ``sel_max_payload_o``. An empty word has an empty
pick vector, so its offset byte is zero without a mask. After a timeline restart the offsets of
the crossing in flight are spoiled with its candidates, and those of the next crossing are whole.

A slot of type 3 ranks the neutral-pion inputs by their pair ET (section 10.3 of the interface
specification). Because a lead can name any block of its source as the partner, the pair ET of
every input is formed in cycle 8, when blocks 0 to 6 are in the capture and block 7 is in the input
register. The capture therefore also keeps bits 29:26 of blocks 0 to 6 (``sel_cap_tag_q``). Each
input selects the ET of its partner with a one-hot AND-OR over the eight blocks of its source, adds
its own ET with saturation at 1023 and compares the sum with MIN_ET of every slot. The step is
started by the index-7 word. A crossing cut before that word forms no pair ET, and the next
crossing forms its own. At the end of cycle 8 the sums are written into ten pair-ET planes
(``sel_cap_pair_q``), and the type-3 eligibility replaces the whole eligibility plane of each slot
of type 3. The type check of cycles 1 to 8 never gives type 3, so the columns written earlier into
that plane are zero. SOURCE_KIND, the slot types and MIN_ET are read through the bank bit of cycle
1, as for the type check.

The pair-ET planes are copied into the snapshot with the others, so the search keeps cycles 9 to 18
and the strobe stays at cycle 27. The search cannot start later, because the extraction would then
come after cycle 21 and read the snapshot of the next crossing. Each slot takes either the ET planes
or the pair-ET planes by its type in the crossing's bank, for the search through the bank bit of
cycle 9 and for the extraction through that of cycle 19, the same bits that select COUNT. A type-3
slot thus shares the search, selection and extraction logic of the other slots, and its candidate
words carry the pair ET with the address and offsets of the lead. One input can be selected by a
photon slot and a type-3 slot of the same crossing.

``epc_topn_checker`` asserts that the pair-ET planes are written at the end of cycle 8 only, and
that in cycle 9 they and the eligibility planes of all three slots equal the values that it forms
from the inputs of the crossing.

The longest path is the pair ET of cycle 8: the partner decode, the eight-way AND-OR, the 11-bit
add, the saturation, the MIN_ET compare and the eligibility mask. A synthesis of the unit alone at
four sources with the slow-corner libraries gave 1.15 ns for it before placement. The search stage
has about twenty gate levels: the AND-OR of the reach bit, seven adder levels, the COUNT select and
the fan-out of the kept bit to 256 flop inputs. Tie selection has a similar depth (seven prefix
levels, one add, one compare).

The data flops of the search, selection and extraction run every cycle without enables or reset,
because each register is read exactly once per crossing in a known cycle. The crossing age chain,
the crossing headers, ``sel_valid_o`` and the result register are reset.

The unit keeps the following storage for 16 sources.

=======================================================  ======
Storage                                                  Flops
=======================================================  ======
Input register                                           480
Capture planes (ET, pair ET, address, offsets, 3 slots)  4,736
Tags of blocks 0 to 6                                    448
Snapshot planes (ET, pair ET, address, offsets)          4,352
Search stages (2 x 128 x 10 x 3)                         7,680
Selection, ranks and picks                               1,920
Extracted words and result                               852
Age chain, headers and input control                     493
Total                                                    20,961
=======================================================  ======

3.16 Spy and inject (``epc_spy``)
---------------------------------

``epc_spy`` answers the spy and monitor registers on the window port in the cycle of the request,
holds the spy registers and the staging register, and drives the four spy RAMs (three 256 x 256
input RAMs and one 256 x 128 output RAM, ``epc_ram_1rw``). In every cycle each RAM has at most one
user, chosen as given in the following table.

==================  =====================================  ==============================================
User                Cycle                                  Access
==================  =====================================  ==============================================
Capture             ``spy_cap_we_s1``, one after the pins  Write row ``spy_cap_row_s1`` of all four RAMs
Playback            ``spy_play_read``                      Read the play row of the three input RAMs
Staging load        One cycle after the SPY_ADDR write     Read the addressed row
Staging store       One cycle after the SPY_DATA7 write    Write the staging register to the addressed row
==================  =====================================  ==============================================

Staging accesses are refused while CAPTURING or PLAYING is set, and capture and playback refuse to
start while the other runs, so the users never meet. A flop per RAM row records that the row has
been written since reset. Staging loads and playback use it to return zero for an unwritten row,
because the macros power up with unknown contents.

Playback reads row 0 at phase 9, and the row read in cycle ``a`` replaces the pins of cycle
``a + 1``. The row is in the RAM output in cycle ``a + 1``, where ``epc_spy_play`` replaces the
header BX ID from ``bxt_bx`` and ``bxt_phase`` of that same cycle, so no prediction is needed, and
replaces the CRC word. The BX ID is reduced with the spy's ORBIT_LEN copy, which shows a write from
the cycle after it (section 3.2), and a local BX ID at or above a shorter orbit is reduced once. Its
registers present the word, a valid bit and a select per lane in cycle ``a + 2``, beside the
receiver input register that holds the pins of cycle ``a + 1`` (section 3.4).
The first read waits one cycle after PLAYING is set, so row 0 still replaces the pins no sooner than
three cycles after the PLAYBACK write.

Each lane runs two CRCs, one over the words as they are presented and one over the words as stored.
The tenth word of a frame whose header carried the marker is the first CRC, or, for a lane in
SPY_CRC_KEEP, the stored word with the XOR of the two CRCs applied to bits 15:0. The select of a
lane is SPY_INJECT while the played row is valid. The SPY_GAP row range is compared with the row
address in the read cycle and travels with the row as a lane mask that clears the valid bit.

3.17 Occupancy monitor (``epc_monitor``)
----------------------------------------

``epc_monitor`` taps the tower image stream. For row group ``k`` it compares the 64 own towers of
rows ``4k`` to ``4k+3`` with MON_THRESHOLD (stage 1), counts the hits of the left and right block
(stage 2) and adds the two counts to the crossing totals of blocks ``2(k div 2)`` and
``2(k div 2) + 1`` (stage 3). One cycle after row group 7 the eight totals are added to the 32-bit
live counts with saturation, unless its epoch's mode is the selector. The degraded bit of the
stream is not used, because degraded crossings are counted as well. A snapshot copies the live
counts into the MON_COUNT registers on the edge that ends the write, before that edge's add, and a
clear on the same edge wins over the add.

4. Unit boundary budget
=======================

4.1 Registered boundaries
-------------------------

Every unit of ``epc_top`` is laid out as a partition of its own, so each unit boundary gets a fixed share of the 2,500 ps clock period. An output driven straight
from a flop (or from a RAM macro's output) is a registered boundary. Its clock-to-Q and the route
to the neighbouring unit are given 500 ps, which leaves the consumer 2,000 ps. The early arrival for
hold is 40 ps on every input, the fastest clock-to-Q and route of the launching flop.

Both times are counted from the clock arrival at one flop of the partition (the first by name),
which stands for the launching or capturing flop of the neighbour. That flop sits on a clock tree
of its own, which the top level balances with the partition's, so an early arrival taken against
the ideal clock would ask every input-to-flop path for the whole insertion delay in hold buffers.
A partition therefore sees every registered input arrive between 40 ps and 500 ps after its clock
leaf and must deliver every registered output 500 ps after it. The constraint file holds one
reference pin per port for the minimum and the maximum delay alike, so an input's late arrival
moves out by the insertion delay as well, and an output's required time moves out by the same
amount. A path across the boundary keeps its 2,500 ps.

The ``rst_n`` input of a partition is driven by its own copy flop in ``epc_reset_sync`` and reaches
no other partition. It is timed as a registered input, 500 ps late and 40 ps early, and the flow
reports recovery and removal against it at both corners after routing. The reset synchronizer's
own input (``rst_n_i``) is the block's reset pin, and its partition times it like every other
input. ``make synth`` still leaves reset untimed, because before placement a copy drives its whole
unit with no buffer tree.

4.2 Unregistered boundaries
---------------------------

The outputs that pass through logic after their flops, or through logic from an input of the same
unit, were found by elaborating ``epc_top`` with its units kept as separate modules and checking
the driver of every output bit. These boundaries and the arrival time at the boundary that each one
is given are listed in the following table. The driver must deliver the signal by that time and
the consumer is given the rest of the period. Where a path crosses several units in one cycle
(configuration to receiver to the aligner's write register, particle ID to HCAL combiner to output
framer), the arrival times add up along the path. The three signals decoded in ``epc_top``
(``hcb_ext_req`` and the spy request on the register bus, and ``main_first_word`` from the main
stream) arrive at 600 ps.

========================================================  ===========  ==================  ============
Signals                                                   Driver       Consumer            Arrival (ps)
========================================================  ===========  ==================  ============
``cfg_setup_moved``, ``cfg_force_hunt``,                  Config       BX timer,           1,250
``cfg_cnt_clear``, ``cfg_failover_clear``                              receivers, aligner
``apb_pslverr``                                           Config       Block pin           1,250
``cfg_ext_wr_allow``                                      Config       HCAL combiner       1,000
``pid_max_payload``                                       Particle ID  HCAL combiner       1,000
``hcb_max_payload``, ``hcb_degraded``                     HCAL comb.   Output framer       1,500
``hcb_ext_ready``, ``hcb_ext_rdata``                      HCAL comb.   Config (bus mux)    1,400
``spy_ext_ready``, ``spy_ext_rdata``, ``spy_ext_err``     Spy          Config (bus mux)    1,400
Register-bus multiplexer in ``epc_top``                   Top          Config              1,500
``rx_buf_waddr``, ``rx_buf_wdata``                        Receivers    Aligner             1,000
``rx_buf_we``                                             Receivers    Aligner             1,750
========================================================  ===========  ==================  ============

The receiver's tag write port is registered (section 3.4), so ``rx_tag_we``, ``rx_tag_waddr`` and
``rx_tag_wdata`` are timed at the aligner as registered inputs (500 ps).

Each partition's file in ``syn/pnr/units`` names its own unregistered ports with these times
(``PNR_UNREGISTERED_IN`` as input delay, ``PNR_UNREGISTERED_OUT`` as the period minus the arrival),
and ``syn/pnr/constraint.sdc`` applies them. The search is repeated by ``make pnr-boundary`` after
a change to a unit's outputs.

4.3 Nets between units before placement
---------------------------------------

``make synth`` times the whole ``epc_top`` before placement, with no wire load and no buffer on
the nets between units, so each such net is timed with the single gate that drives it. Every net
between units, and every net between a unit and a block pin, must keep at least 300 ps of slack
there, which is left for the buffers and routes that layout adds. ``syn/sta.tcl`` lists each net
below that margin with its driver and the worst slack at each reading unit, and ``syn/report.py``
prints the list after the unit table without failing the target. A net that falls below it gets
a copy of its driving register for each reading unit, kept apart by the keep attribute, or a flop
where the interface specification allows the extra cycle.
