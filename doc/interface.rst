==========================================
Epicenter-L0CALO Interface Specification
==========================================

Epicenter-L0CALO is the Level-0 calorimeter trigger processor of the front-end crates. One netlist
runs, per crossing, as an ECAL cluster chip, an HCAL cluster chip or the top-n selector. It takes 24
link lanes of 32 bits per 400 MHz cycle, checks and aligns them, finds 2x2 or 3x3 clusters over
16 x 32 towers plus the halo from its neighbours, tags photons and electrons, and sends one frame per
25 ns crossing on each of four output lanes at a fixed latency. New settings are taken under beam
through a two-bank commit, and every crossing is computed under exactly one configuration epoch.

This document specifies what is seen at the ports and through the registers. It is complete enough
to verify the block without reading the RTL.

1. Clock, Reset and Ports
=========================

1.1 Clock and reset
-------------------

The block has one clock, ``clk``, at 400 MHz. A bunch crossing lasts ten cycles. ``rst_n`` is
asynchronous and active low. Its assertion resets the whole block at once. Its release is
synchronized inside the block. Let cycle ``k`` end with the first rising edge of ``clk`` that
samples ``rst_n`` high. Cycles ``k`` and ``k + 1`` are the two cycles of synchronization, and the
block runs from cycle ``k + 2``, which is phase 0 with BX ID 0. The PHY word of cycle ``k + 2`` is
the first that a receiver takes, and an APB transfer whose access phase began earlier counts cycle
``k + 2`` as its first access cycle.

While the block is in reset, and during the two cycles of synchronization:

* ``apb_pready`` is low, so no APB transfer completes and none is accepted;
* the lane receivers ignore ``phy_data`` and ``phy_valid``;
* the BX timer ignores ``bcr``;
* ``out_data`` is zero and ``out_valid`` is low on every lane, and ``irq`` is low.

A reset clears every register to the reset value given in section 12, clears every counter, status
and slot valid bit, returns every receiver to hunt, and clears the BX timer (section 5.1). RAM contents
are not cleared, and the block never releases data from a RAM entry that has not been written since
reset. There is one clock domain, so the reset of that domain is the reset of the whole block.

1.2 Ports
---------

The ports of ``epc_top`` are listed in the following table. All inputs are sampled on the rising
edge of ``clk`` and all outputs change after it.

===============  =========  =====  =====================================================================
Port             Direction  Width  Function
===============  =========  =====  =====================================================================
``clk``          in         1      Core clock, 400 MHz
``rst_n``        in         1      Asynchronous reset, active low
``phy_data``     in         768    PHY words of the 24 physical lanes, lane ``p`` in bits ``32p+31:32p``
``phy_valid``    in         24     Word valid per physical lane
``bcr``          in         1      Bunch-counter reset, one-cycle pulse
``apb_psel``     in         1      APB4 select
``apb_penable``  in         1      APB4 enable
``apb_pwrite``   in         1      APB4 write
``apb_paddr``    in         16     APB4 byte address, bits 1:0 ignored
``apb_pwdata``   in         32     APB4 write data
``apb_pstrb``    in         4      APB4 byte strobes
``apb_pprot``    in         3      APB4 protection, ignored
``apb_prdata``   out        32     APB4 read data
``apb_pready``   out        1      APB4 ready
``apb_pslverr``  out        1      APB4 slave error
``out_data``     out        128    Output lanes, lane ``i`` in bits ``32i+31:32i`` (section 10)
``out_valid``    out        4      Output word valid per lane
``irq``          out        1      Interrupt, active high, level
===============  =========  =====  =====================================================================

Every bit of ``phy_data`` and ``phy_valid`` is registered at the pins, with no logic in front of the
register. The PHY therefore needs to meet only the setup and hold time of a flop at 400 MHz, and spy
playback (section 15.3) replaces a lane's words behind that register.

1.3 APB timing
--------------

The APB slave follows AMBA APB4. Every access outside the HCAL match LUT window and the spy and
monitor registers has exactly one wait state, so ``apb_pready`` is low in the first cycle of the
access phase and high in the second. Its write takes effect at the end of the second access cycle,
and its read data are taken in the first access cycle and presented in the second.

An access to one of the spy and monitor registers of section 12.2 (0x040 to 0x0BC) has exactly two
wait states. Its write takes effect and its read data are taken in the second access cycle. A write
to a read-only one is refused after one wait state, and an unmapped address between them is
answered after one. An access to the HCAL match LUT window waits for a free RAM cycle, as given in
section 12.6.

``apb_pslverr`` is valid with ``apb_pready`` high. A refused write (section 12.5) completes with
``apb_pslverr`` high and changes nothing. A read of an unmapped address, or a write to a read-only
register, also completes with ``apb_pslverr`` high and reads zero. Bytes whose strobe is low keep
their old value, and a write is checked against the refusal rules with the merged value.

2. Lane Frames
==============

2.1 Frame format
----------------

Every input and output lane carries one ten-word frame per crossing: a header, eight payload words
and a CRC word. The header fields are given in the following table.

=======  ==========  ==================================================================
Bits     Field       Meaning
=======  ==========  ==================================================================
31:25    Marker      Always ``0x59``
24:13    BX ID       Crossing number, 0 to ORBIT_LEN - 1
12:8     Lane ID     Logical lane the frame is meant for at the receiving chip
7:5      Type        Frame type (section 2.2)
4        Degraded    Set when the sender computed the crossing from faulty data
3:0      Epoch       Configuration epoch under which the sender computed the crossing
=======  ==========  ==================================================================

The CRC word holds the CRC in bits 15:0, with bits 31:16 zero. The CRC polynomial is
x^16 + x^12 + x^5 + 1 (0x1021) with initial value 0xFFFF, no reflection and no final inversion. It
is computed over the header and the eight payload words in order, each word shifted in from bit 31
down to bit 0. Over the single word 0x00000000 it gives 0x84C0. A receiver takes a CRC word as good
only if bits 31:16 are zero and bits 15:0 equal the CRC.

2.2 Frame types
---------------

The frame types are listed in the following table.

====  =================  ==============================================
Type  Name               Payload
====  =================  ==============================================
0     Idle               All zero
1     Tower              One tower column (section 3.1)
2     Halo row           Row above and corner (section 3.2)
3     Halo column        Column to the right (section 3.1)
4     Preshower          Preshower and bi-pad bits (section 3.3)
5     Maxima             Eight block maxima (section 3.4)
6     Candidates         Selector candidates (section 3.5)
7     Unerased maxima    Eight block maxima before erase (section 3.4)
====  =================  ==============================================

3. Payload Layouts
==================

3.1 Tower and halo column
-------------------------

A tower frame carries one column of 32 towers, each an 8-bit ET (10 MeV per count, 255 meaning
saturated). Payload word ``w`` (1 to 8) holds rows ``4(w-1)`` to ``4(w-1)+3``, with the lowest row
in bits 7:0. A halo column frame uses the same layout for column 16, which is column 0 of the chip
to the right.

3.2 Halo row
------------

A halo row frame carries row 32, which is row 0 of the chip above. Payload words 1 to 4 hold columns
``4(w-1)`` to ``4(w-1)+3`` of that row, with the lowest column in bits 7:0. Bits 7:0 of word 5 hold
the corner tower (16, 32), which is tower (0, 0) of the chip above and to the right. All other bits
are zero when sent and ignored when received.

3.3 Preshower and bi-pad
------------------------

Five preshower frames carry one preshower bit and one bi-pad bit for every cell of columns -1 to 17
and rows 0 to 32. The five payloads form one 1280-bit vector, in which word ``w`` of logical lane
``18 + k`` holds bits ``256k + 32(w-1) + 31`` down to ``256k + 32(w-1)``. Cell ``(c, r)`` has index
``n = 19r + c + 1``. Its preshower bit is vector bit ``2n`` and its bi-pad bit is vector bit
``2n + 1``. Bits 1254 to 1279 are zero when sent and ignored when received.

3.4 Maxima
----------

Payload word ``k`` of a maxima or unerased maxima frame carries block ``k - 1`` in the format given
in the following table. Bits 31:30 are zero.

=======  ========  ===================================================================
Bits     Field     Meaning
=======  ========  ===================================================================
9:0      ET        Cluster ET, saturated at 1023
15:10    Address   Position in the block, ``{row[2:0], column[2:0]}``
17:16    Flags     Cluster mode: bit 16 photon, bit 17 electron. HCAL mode: section 9.5
21:18    X         Column offset of the cluster's center of gravity (section 8.5)
25:22    Y         Row offset of the cluster's center of gravity (section 8.5)
26       PI0_LEAD  ECAL mode: the maximum leads a neutral-pion pair (section 9.8)
29:27    Partner   ECAL mode: block of the pair's partner when bit 26 is set, else 0
=======  ========  ===================================================================

The 16 x 32 towers of a chip form eight blocks of 8 x 8. Tower ``(c, r)`` lies in block
``2 * (r div 8) + (c div 8)`` at address ``{r mod 8, c mod 8}``.

3.5 Candidates
--------------

A candidate word carries one selected particle in the format given in the following table.

=======  ========  ===================================================================
Bits     Field     Meaning
=======  ========  ===================================================================
6:0      BX        Bits 6:0 of the crossing's BX ID
19:7     Address   ``{source lane[3:0], block[2:0], address[5:0]}``
21:20    Type      0 photon, 1 electron, 2 hadron, 3 neutral pion
31:22    ET        Candidate ET
=======  ========  ===================================================================

Sixteen sources, eight blocks and 64 addresses take 13 bits, so the word carries the low seven bits
of the BX ID. The frame header carries the full BX ID.

4. Logical Lanes
================

4.1 Lane assignment
-------------------

Each logical lane has a fixed content per chip mode, given in the following table with the frame
type that the release expects. Unused logical lanes are ignored and never degrade a crossing.

=============  ========================  ========================  =======================
Logical lane   ECAL mode (0)             HCAL mode (1)             Selector mode (2)
=============  ========================  ========================  =======================
0 to 15        Tower column, type 1      HCAL tower column, 1      Source maxima, type 5
16             Halo row, type 2          Halo row, type 2          Unused
17             Halo column, type 3       Halo column, type 3       Unused
18 to 21       Preshower, type 4         Unerased ECAL maxima, 7   Unused
22             Preshower, type 4         Unused                    Unused
23             Unused                    Unused                    Unused
=============  ========================  ========================  =======================

4.2 Remap and enables
---------------------

The banked register REMAP names the physical lane of each logical lane. Any physical lane can feed
any logical lane, and one physical lane can feed several. The banked register LANE_ENABLE turns a
logical lane off. A disabled lane reads as zero and never degrades a crossing, which is how a halo
lane is switched off at the calorimeter split.

5. Crossing Timeline
====================

5.1 BX timer
------------

The block counts a phase from 0 to 9, a 12-bit BX ID that wraps from ORBIT_LEN - 1 to 0, and a
free-running crossing sequence number modulo 32. The BX ID and the sequence number advance when the
phase returns to 0.

After reset the timer starts at phase 0 and BX ID 0, and the block computes and sends frames as usual
before any BCR, each flagged degraded (section 7.2). ``bcr`` is sampled by a flop at the pin, and
the timer decodes the restart one cycle ahead of it, so a ``bcr`` pulse in cycle ``t`` makes cycle
``t + 3`` phase 0 with BX ID BCR_OFFSET, and the sequence number advances. Cycles ``t + 1`` and
``t + 2`` keep the phase, BX ID and sequence number that they would have had without the pulse. A
BCR that arrives in phase 7 while BCR_OFFSET equals the BX ID that follows changes nothing, because
cycle ``t + 3`` is then phase 0 with that BX ID anyway. BCR_OFFSET is sampled in cycle ``t + 1``.
Any other BCR moves the timeline and cuts the crossings whose read has begun, so the block marks as
degraded every maxima and candidate frame whose header leaves in cycles ``t + 5`` to ``t + 34`` and
every halo frame whose header leaves in cycles ``t + 5`` to ``t + 16``, idle frames excepted. A
frame in flight when the timeline moves, or still being sent when its lane's window opens, may be cut
short by the next header. A cut frame never reaches its CRC word, so a receiving chip fails its
check. Pulses in consecutive cycles act one after the other, each as a BCR of its own.

Inside these windows the block guarantees the degraded bit, the lane ID and the frame type of every
header, and nothing else of a cut crossing. A maxima or candidate header still carries its own
crossing's BX ID and epoch (section 2.1), even when the next crossing starts fewer than ten cycles
after it, but the payload behind it is not defined. A cut crossing's frame can also be left out, with
zero words in its place, or be cut short and sent again from its header, and then the frame of the
following schedule crossing can be left out. A halo header in its window can leave at a cycle other
than that of section 10.2 and carry the epoch of the crossing before its own. A receiving chip sees
every such frame as degraded or missing, so none of them is taken as a clean crossing. Every frame
whose header leaves after the windows follows sections 2 and 10 again.

The first BCR after reset synchronizes the timer (STATUS.BX_SYNCED, set from cycle ``t + 3``). Every
BCR that moves the timeline, the first one included, marks as degraded every crossing read by any
read point during the 32 schedule crossings that begin in cycle ``t + 3`` or later (section 5.3).
The frames held in the delay buffers were numbered on the old timeline, so their crossings no longer
line up with the local ones. A BCR that moves the timeline after an earlier BCR since reset is a
BCR error, which also increments BCR_ERRORS and sets IRQ_STATUS.BCR_ERROR, so the first BCR is never
an error. A moving BCR one or two cycles after the first one is therefore an error, although
STATUS.BX_SYNCED still reads clear then.

Until the first BCR the local BX IDs have no meaning to the senders, so a crossing read by any read
point in a schedule crossing that begins while STATUS.BX_SYNCED is clear is degraded. A crossing can
then be repeated or skipped by a setup write (section 5.4), and it is never sent without the flag.

5.2 Read points
---------------

The delay buffers are read at three read points, each a programmed number of whole crossings behind
the local BX ID. The read points and their consumers are listed in the following table.

==============  ===============  =======================================================
Read point      Delay (DELAY)    Consumer
==============  ===============  =======================================================
Left halo       H_LEFT           Halo left lane, commit evaluation and epoch entry
Down halo       H_DOWN           Halo down lane
Main release    ALIGN            Cluster path and selector path
==============  ===============  =======================================================

The delays must satisfy H_LEFT <= H_DOWN < ALIGN <= 31. A write to DELAY that breaks this is refused.

5.3 Release phase and schedule
------------------------------

RELEASE_PHASE (0 to 9) rotates the read schedule within the crossing, so that the alignment delay can
be set to the cycle. The schedule offset of a cycle is ``(phase - RELEASE_PHASE) mod 10``, except in
the wait that follows a change of RELEASE_PHASE (section 5.4). A schedule crossing runs from offset 0
to offset 9, and the local BX ID ``b`` of its offset-0 cycle names it. In
schedule crossing ``b`` the read points read the crossings ``(b - H_LEFT)``, ``(b - H_DOWN)`` and
``(b - ALIGN)``, modulo ORBIT_LEN. The first schedule crossing begins as the block leaves reset and
is crossing 0, so with the reset values of DELAY and ORBIT_LEN its points read the crossings 3563,
3562 and 3560. A BCR restart that enters a schedule crossing after its offset 0
(section 5.1) leaves the read points on the crossings they took at the last offset 0.

Each read point samples the slot valid bit of the crossing it reads in one cycle of the schedule
crossing, its check cycle, given in the following table. A frame is released by a read point only if
its CRC word reached the pins at least five cycles before the check cycle.

==============  ============
Read point      Check offset
==============  ============
Main release    0
Left halo       1
Down halo       8
==============  ============

5.4 Setup writes under traffic
------------------------------

ORBIT_LEN, BCR_OFFSET, DELAY and LANE_LATENCY can be written while frames flow. Every output lane
keeps sending one whole frame per schedule crossing, and no frame is cut short by such a write. A
write completes in its second access cycle ``w`` (section 1.3). Its outcome per register is the
following.

* BCR_OFFSET is used only by the next BCR, which loads it and compares it with the BX ID that follows
  (section 5.1). The write touches no crossing and flags nothing.
* LANE_LATENCY of lane ``p`` applies to every header of lane ``p`` that reaches the pins in cycle ``w``
  or later. A frame that fails the latency check with the new value is dropped and counted in CNT_BX
  (section 6.2), and the lane is zeroed in that crossing, which is degraded (section 7.2). A frame
  that passes is stored by its own BX ID, so no crossing is silently wrong. No other lane, counter or
  crossing is affected.
* ORBIT_LEN and the delays H_LEFT, H_DOWN and ALIGN apply at once. The receivers check headers that
  reach the pins in cycle ``w`` or later against the new orbit length, the BX ID wraps at the new
  orbit length from its first step in cycle ``w + 2`` or later (a BX ID at or above the new
  ORBIT_LEN - 1 steps to 0), and the read points take the new
  values from the first schedule crossing that starts in cycle ``w + 2`` or later. A header that the
  spy plays to the pins of cycle ``w + 1`` or later (section 15.3) takes its BX ID modulo the new
  length. The spy takes the write one cycle after the receivers, so a header played to the pins of
  cycle ``w`` takes it modulo the old length and is checked against the new one. After a write
  below the present BX ID it can fail its check, and the crossing it carries is then one that the
  write marks as degraded. A header played in the cycle of a LANE_LATENCY write of its lane is
  likewise numbered with the old latency. A point whose
  delay grows by ``k`` reads its last ``k`` crossings again, and a point whose delay shrinks by ``k``
  skips ``k`` crossings, which then have no frame from that point.
* A new RELEASE_PHASE takes effect at the end of the schedule crossing in progress, or at the end of
  the one after it when the write completes at offset 8 or 9, because the timer decides the wait one
  cycle ahead of the schedule. The next schedule
  crossing starts at the first later cycle whose phase equals the new value, so
  ``(new - old) mod 10`` cycles, 1 to 9, pass between offset 9 and the next offset 0. No offset is
  repeated or skipped, and in those cycles nothing is read. Each output lane sends zero words with
  ``out_valid`` high for the same number of cycles, once, between two frames. When the wait passes
  the end of a crossing (a lower RELEASE_PHASE), the BX ID that names the next schedule crossing is
  two above the last one, so each point skips one crossing. When a change takes effect at the end
  of the schedule crossing in progress, a further change that completes in cycle ``w`` at offset 8
  or 9 or during the wait, at least three cycles before the offset 0 that the earlier value gives,
  ends the wait instead in the first cycle from ``w + 3`` on whose phase equals the new value, so
  the zero words between two frames can number more than 9. A later write takes effect at the end
  of the next schedule crossing.

A write to ORBIT_LEN or DELAY whose value differs from the register in at least one field moves the
timeline. It discards every frame held in the delay buffers, because a shortened delay would leave
slots that no point clears. A frame whose header reached the pins in cycle ``w - 1`` or earlier is
released as zero by every point that has not read it yet, and fails its checks there. A frame whose
header reaches the pins in cycle ``w`` or later is stored as usual.

A DELAY write is refused while a commit is armed or the old bank is still in use (section 12.5), so
when it is accepted every crossing that a point has still to read belongs to the active epoch. A
crossing that a point reads again, one that a point reaches for the first time because a raising
write follows a lowering one, or one that the left halo point steps past (section 13.1), is
computed with the epoch active at the write, or with that of a commit armed after it. No crossing
uses a bank that software can write.

While STATUS.BX_SYNCED is set, such a write also marks as degraded every crossing read by any read
point during the 32 schedule crossings that begin after cycle ``w``, in the same way as a BCR that
moves the timeline. Crossings read before then are not marked, because the new values do not reach
them. BCR_ERRORS, IRQ_STATUS.BCR_ERROR and BX_SYNCED do not change, and the lane counters count by
their own rules under the new values, for example CNT_BX for frames outside the new window. Before
the first BCR (BX_SYNCED clear) the values apply and frames are discarded in the same way, and no
window is marked, because every crossing read then is already degraded (section 5.1). A write that
repeats the current values has no effect.

6. Lane Receiver
================

6.1 Frame sync
--------------

Every physical lane has its own receiver, which is in one of three states, shown in LANE_STATUS.
The receiver takes the PHY word through one input register, so the state that this section gives for
cycle ``t`` is shown by LANE_STATUS from cycle ``t + 1``.

* Hunt. A valid word whose bits 31:25 equal the marker starts a candidate frame, and the receiver
  goes to confirm.
* Confirm. The candidate frame must have ``phy_valid`` high on all ten words and a good CRC. The word
  ten cycles after the candidate header must be valid with the marker, and that second frame must
  also have ``phy_valid`` high on all ten words and a good CRC. The receiver is then locked from the
  next cycle. Any failure returns it to hunt in the next cycle, and no other candidate is considered
  while confirming.
* Locked. Frames follow every ten cycles. A header position whose word is not valid or does not carry
  the marker is a missed marker, and its frame is dropped. Four consecutive missed markers return the
  receiver to hunt, increment CNT_LOCK_LOSS and set IRQ_STATUS.LOCK_LOSS. A good marker clears the
  count of misses.

A lane in hunt or confirm is in realignment and writes nothing, so the first frame written after a
loss of lock is the third frame with a good marker. A write of 1 to LANE_CTRL.FORCE_HUNT that
completes in cycle ``w`` drops the frame that the PHY word of cycle ``w - 1`` belongs to, and the
lane takes the PHY word of cycle ``w`` in hunt. The drop is not counted. A CRC word or a fourth
missed marker in cycle ``w - 1``, and a header in cycle ``w - 2`` or ``w - 1`` that fails its
checks, count nothing.

6.2 Header checks
-----------------

A locked lane checks the header of every frame with a good marker against two rules.

* BX latency. LANE_LATENCY gives the lane's expected latency as ``q`` crossings and ``r`` cycles.
  If the header reaches the pins in a cycle with local BX ID ``x`` and phase ``f``, it must carry the
  BX ID ``(x - q - (f < r ? 1 : 0)) mod ORBIT_LEN``. LANE_STATUS shows, for the last header seen
  while confirming or locked, the local phase ``f`` and the distance ``(x - BX ID) mod ORBIT_LEN``.
  Its bits 31:16 have the layout of LANE_LATENCY with a 12-bit crossing field, so software can copy
  them into LANE_LATENCY when the distance is below 64. A header BX ID of ORBIT_LEN or more always
  fails the check, and the distance shown for it is not specified.
* Window. Two cycles after the header reaches the pins, the distance ``d = (BX ID - m) mod ORBIT_LEN``
  from the crossing ``m`` that the main release point is reading in that cycle's schedule crossing
  must be 1 to 31. A frame outside this window is too late for its release or too early for the
  buffer.

A frame that fails either rule is not written and increments CNT_BX once. A frame that passes both
is accepted into the slot that the main release point will read for its BX ID.

6.3 Slot validity
-----------------

Each physical lane has 32 slots. A slot becomes valid only when the CRC word of the frame accepted
into it passes. Acceptance of a header invalidates the slot before any payload is written, so a
release never reads a slot that holds parts of two frames. A slot is invalidated again at the main
release check of the crossing it holds, whatever the state of the lane, and a CRC word that arrives
after that check does not make it valid. A slot is therefore never released twice, and a dead lane's
old slots never match a later crossing with the same BX ID and sequence number.

A frame of a locked lane with a good marker whose CRC fails, or during which ``phy_valid`` dropped,
increments CNT_CRC, whether or not its header passed the checks. Frames seen in hunt or confirm are
never counted. A frame that fails both its header checks and its CRC
increments both counters. All counters saturate at 0xFFFF.

7. Release and Degraded Crossings
=================================

7.1 Release checks
------------------

At each read point and for each logical lane ``l``, the data of the lane's source pass only if all
of these hold. The source is the physical lane ``REMAP[l]``, called the primary, or the spare lane
when the point has failed the lane over (section 7.3).

* the slot of the crossing being read is valid at the check cycle;
* the slot holds exactly the BX ID being read;
* the frame's lane ID equals ``l``;
* the frame's type is the one expected for ``l`` in the chip mode (section 4.1).

Otherwise the lane's words are released as zero. Configuration (REMAP, LANE_ENABLE, MODE, SPARE) is
taken from the bank of the crossing's epoch at that point. A logical lane is live in a crossing if it
is used in the chip mode (section 4.1) and enabled in LANE_ENABLE.

The slots of a check are read in the cycle before it. A BCR restart makes its first cycle phase 0
(section 5.1), which is the check offset of the left halo point at RELEASE_PHASE 9 and of the down
halo point at RELEASE_PHASE 2. Such a check has no read of its own, and every lane fails it, the
spare included, so the evaluation that follows sets no latch (section 7.3). The check is made as
usual when the cycle before the restart was at the offset before the check, or was at offset 0 or 7
while H_LEFT equals H_DOWN, because that cycle then read the same slots.

7.2 Degraded bit
----------------

A crossing read by a point is degraded if any live logical lane that the point consumes fails the
checks of its source, or passes with the sender's degraded bit set, or if the read falls within the
window that a BCR or a setup write moving the timeline opens (sections 5.1 and 5.4), or begins while
STATUS.BX_SYNCED is clear (section 5.1). The main release consumes every used lane of the mode. The
left halo point consumes logical lane 0 and the down halo point consumes logical lanes 0 to 15 and
17, in ECAL and HCAL mode. Failed lanes are zeroed. Data from a lane with the sender's degraded bit
set are kept. A crossing whose PID LUT read or HCAL match LUT lookup has a parity error is also
degraded (sections 9.3 and 9.6).

The degraded bit of a crossing is carried to every frame that the crossing produces. Idle frames are
never degraded. An idle frame carries the BX ID and epoch of its crossing, the lane ID of its output
lane, type 0 and a zero payload.

7.3 Spare failover
------------------

Failover is enabled for a crossing at a read point when MODE.FAILOVER_EN and SPARE.SPARE_EN are both
set in the bank of the crossing's epoch at that point. The spare lane is the physical lane in
SPARE bits 4:0 of the same bank. Each read point (main release, left halo, down halo) keeps its own
latch for every logical lane. The latches are cleared by reset, by FAILOVER_CLEAR and, lane by lane,
by the drops of section 7.4.

Each point evaluates a crossing in the cycle after its check cycle, at offset 1 for the main release,
2 for the left halo and 9 for the down halo. It evaluates only the live lanes whose data it uses
(section 7.2), which are every live lane for the main release, logical lane 0 for the left halo and
logical lanes 0 to 15 and 17 for the down halo. In selector mode the halo points evaluate no lane.
With failover enabled, the latch of an evaluated lane ``l`` at a point is set when all of these hold:

* no latch of that point is set;
* the primary ``REMAP[l]`` fails the checks of section 7.1 for ``l``;
* the frame of the spare lane passes the checks of section 7.1 for ``l``, which means its slot is
  valid at the check cycle, it holds exactly the BX ID being read, its lane ID is ``l`` and its type
  is the one expected for ``l`` in the chip mode.

A cycle at a point's evaluation offset evaluates nothing unless it follows that point's own check
cycle. A BCR that restarts the timer in an evaluation cycle at another offset (section 5.1) cancels
the evaluation, and the point then sets, drops and counts nothing for that crossing and keeps its
latches until its next evaluation.

The crossing that sets the latch is already read from the spare. While a latch is set and failover is
enabled for the crossing, the point reads lane ``l`` from the spare lane of the crossing's bank and
does not look at the primary. With failover disabled in the crossing's bank, every lane reads its
primary, no latch is set and the point drops every latch (section 7.4), so a lane still carried on
the spare when failover is enabled again is latched and counted again by the rules above. A
lane that the point does not evaluate never sets a latch, and a disabled or unused lane reads zero
and is not degraded. The spare's frame carries one lane ID, so at most one latch per point can be
set, and at most one logical lane per point reads the spare in any crossing.

Each point switches at the first crossing it reads whose primary fails and whose spare frame passes,
so crossings that still wait in the buffer for a later point keep their good primary data. The
points that use a lane therefore latch it at the same BX ID. They can switch at different BX IDs only
when a frame became valid between the checks of two points (section 5.3), or when another lane holds
the latch of one of the points. The left halo point evaluates only lane 0, so it can be
free while the other points still hold another lane's latch, and it then latches lane 0 earlier.

A lane is zeroed and the crossing degraded, as in section 7.2, exactly when the source read for it
fails. The degraded crossings of a lane at a point are therefore the following:

* before its latch is set, every crossing whose primary fails and for which the spare frame does not
  pass for the lane, failover is disabled or another lane holds the point's latch;
* while its latch is set, every crossing whose spare frame fails the checks for the lane, including
  frames that carry another lane ID, even when the primary frame would pass.

A crossing whose lane is read from a spare frame that passes is not degraded unless the frame carries
the sender's degraded bit. Data from the spare are never used without passing every check, so no
crossing is silently wrong.

CNT_FAILOVER of the physical lane ``REMAP[l]``, in the main point's bank, increments by one when the
latch of ``l`` at the main release point is set. The latches of the halo points do not count. The new
value can be read from offset 3 of the schedule crossing whose evaluation set the latch.

A write of 1 to CONTROL.FAILOVER_CLEAR clears every latch of every point on the clock edge that ends
the write. A crossing whose evaluation has already been made keeps the source chosen for it. Each
point then reads every lane from its primary from its next evaluation, and a lane whose primary still
fails while the spare frame passes for it is latched and counted again. A clear that completes in
the evaluation cycle of a point clears the latches that were set before, but a latch set by that
evaluation stays set (section 13.2).

The following cases follow from these rules.

* Two lanes fail. Only the lane whose ID the spare's frames carry can be latched. The other is zeroed
  and degraded in every crossing until its primary passes again.
* The spare also fails. No latch is set, and the lane is zeroed and degraded.
* The spare changes to another lane ID while a lane is latched and no commit moves it. The latched
  lane is zeroed and degraded, and the new lane cannot be latched until FAILOVER_CLEAR.
* FAILOVER_EN or SPARE_EN is clear. The failed lane stays zeroed and degraded, and the point holds
  no latch from its first evaluation in that bank on.
* HCAL mode. The same rules apply with the HCAL types of section 4.1, including the unerased ECAL
  maxima lanes 18 to 21.
* Selector mode. The same rules apply to source lanes 0 to 15 with type 5 at the main release
  point. The halo lanes send idle frames.
* A logical lane mapped by REMAP to the spare lane itself, or a spare that carries another logical
  lane through REMAP, never passes the spare check for a failed lane other than its own ID.

The cost of a failover is counted from the first crossing ``b`` whose primary frame fails. The sender
must move the lane onto the spare no later than crossing ``b + 1``, and the spare lane's LANE_LATENCY
must already match its link. A spare receiver that is locked on standby frames writes the first
frame that carries the lane, so at most crossing ``b`` is degraded. A spare receiver in hunt uses the
first two frames to lock (section 6.1) and writes the third, so crossings ``b`` to ``b + 2`` are
degraded, three in all. This meets the limit of four degraded crossings per failover, and every
crossing of the cost is flagged.

A lane is moved back without loss when the sender carries it on both its primary and the spare, and
software writes FAILOVER_CLEAR once every crossing that a point can still read has a good primary
frame, which is ALIGN + 1 crossings after the primary resumed. The sender then leaves the spare. A
clear written earlier latches the lane again at each point that still reads a crossing sent on the
spare alone. A sender that moves the lane from the spare straight to its primary costs every crossing
from the move to the clear, because the latched points read a spare that no longer carries the lane.
These crossings are flagged degraded.

7.4 Failover latches at a commit
--------------------------------

A latch records that the spare lane of a bank carries logical lane ``l`` in place of the primary
``REMAP[l]`` of that bank, so it holds only while both physical lanes stay the same and the point
still uses the lane and the spare. Each point therefore drops the latch of lane ``l`` before it
evaluates a crossing when any of these holds:

* the evaluation is the point's first in a new epoch, and the bank of the new epoch differs from the
  bank of the point's previous evaluation in ``REMAP[l]`` or in SPARE bits 4:0;
* the point does not evaluate lane ``l`` in the crossing's bank (section 7.3), because LANE_ENABLE
  disables it, the chip mode leaves it unused or, in selector mode, the point is a halo point;
* failover is disabled for the crossing at that point, because MODE.FAILOVER_EN or SPARE.SPARE_EN is
  clear in the crossing's bank.

The other banked fields drop no latch. No register shows the latches, and CNT_FAILOVER keeps its
value when a latch is dropped.

The drop takes effect before the evaluation, which then treats the lane as unlatched under the rules
of section 7.3. The first crossing of a moved lane in the new epoch at that point is read as follows:

* the primary passes, so the lane is read from it and no latch is set;
* the primary fails and the new spare frame passes for ``l``, so the latch is set again, the crossing
  is read from the new spare and CNT_FAILOVER of the new ``REMAP[l]`` increments at the main point;
* neither passes, so the lane is zeroed and the crossing is degraded, as in section 7.2.

A crossing is therefore always read from the physical lanes named by its own bank, and never from a
spare chosen under another bank. Because each point drops its latches in the crossing where its own
epoch changes, crossings of the old epoch still waiting for a later point keep the old spare. The
drop also frees the point's latch, so another failed lane whose frames the new spare carries is
latched in that same evaluation.

The following cases follow from these rules.

* SPARE moves away from a latched lane. The lane is read from its primary again, or is zeroed and
  degraded while that primary still fails. A lane whose frames the new spare carries is latched at
  the commit without a FAILOVER_CLEAR.
* SPARE moves to a lane that carries the failed lane. The lane is latched onto the new spare in the
  first crossing of the new epoch and passes from then on.
* REMAP moves the failed lane to a working physical lane. The lane is read from that primary from
  the first crossing of the new epoch, and the old spare is free for another lane.
* REMAP moves the failed lane onto the spare lane itself. The lane passes as a primary, no latch is
  set and the spare check of every other lane fails, as described in section 7.3.
* LANE_ENABLE disables a latched lane, or the chip mode leaves it unused. The lane reads zero and is
  not degraded, and the spare is free from the first evaluation of the new epoch at each point, so
  the next failed lane whose frames it carries is latched without a FAILOVER_CLEAR.
* A commit clears FAILOVER_EN or SPARE_EN while a lane is latched. Each point drops the latch at its
  first evaluation in the new epoch, and a commit that enables failover again starts with no latch.
  A lane still carried on the spare is then latched and counted again at its first crossing whose
  primary fails, and a lane moved back to its primary meanwhile reads its primary.

8. Tower Image and Clusters
===========================

8.1 Tower image
---------------

The chip owns columns 0 to 15 and rows 0 to 31. With the halo it sees column 16 from logical lane 17,
row 32 from logical lane 16 and the corner (16, 32) from word 5 of logical lane 16. Every tower
``(c, r)`` with ``c`` 0 to 15 and ``r`` 0 to 31 has two banked mask bits, join-right and join-up, in
the ADJ registers. Towers beyond row 32 or column 16, and towers at row -1 or column -1, are never
used.

8.2 2x2 clusters
----------------

In 2x2 mode (MODE.CLUSTER_3X3 = 0) every tower ``(c, r)`` of the chip anchors one cluster, whose sum is

    ``T(c, r) + JR * T(c+1, r) + JU * T(c, r+1) + JR * JU * T(c+1, r+1)``

where ``JR`` and ``JU`` are the join-right and join-up bits of ``(c, r)``. The cluster ET is 1023 if
any included tower is 255, and the sum otherwise. Every anchor is a candidate. Because a cluster
belongs to the chip that holds its lower-left tower, a shower across a chip boundary yields its
full maximum exactly once.

8.3 3x3 clusters
----------------

In 3x3 mode the candidate is the center tower ``(c, r)``. Its neighbours are included by the links
given in the following table, where ``JR(x, y)`` and ``JU(x, y)`` are the mask bits of tower
``(x, y)`` and the bits of row -1 and column -1 are zero.

===============  ===================  ========================================
Neighbour        Tower                Included when
===============  ===================  ========================================
Right            (c+1, r)             JR(c, r)
Left             (c-1, r)             JR(c-1, r)
Up               (c, r+1)             JU(c, r)
Down             (c, r-1)             JU(c, r-1)
Up-right         (c+1, r+1)           JR(c, r) and JU(c, r)
Up-left          (c-1, r+1)           JR(c-1, r) and JU(c-1, r)
Down-right       (c+1, r-1)           JR(c, r-1) and JU(c, r-1)
Down-left        (c-1, r-1)           JR(c-1, r-1) and JU(c-1, r-1)
===============  ===================  ========================================

The raw sum is the 12-bit sum of the center and its included neighbours. The reported ET is 1023 if
any included tower, the center among them, is 255, and the smaller of the raw sum and 1023 otherwise.
A center qualifies only if all of these hold:

* ``c >= 1`` and ``r >= 1``, because the chip does not receive the column to its left or the row below;
* it is greater than every included neighbour that precedes it in the row-major address order (down-left,
  down, down-right, left) and not less than every included neighbour that follows it (right, up-left,
  up, up-right), so a plateau gives one maximum;
* ``64 * center >= FRACTION * raw sum``, or the center is 255, which always passes.

8.4 Block maxima
----------------

Each block reports the highest ET among its qualified candidates, with ties going to the lower
address. A block with no qualified candidate reports ET 0 at address 0. In 2x2 mode every candidate
qualifies, so a block of zeros also reports ET 0 at address 0. In 3x3 mode a center of ET 0 can
qualify when no neighbour that precedes it is included and every included neighbour that follows it
is 0, and the block then reports ET 0 at that center's address. MODE.CLUSTER_3X3 applies in ECAL and HCAL mode alike.

8.5 Position refinement
-----------------------

Every block maximum of ECAL and HCAL mode carries the center of gravity of its cluster as two
offsets, X in bits 21:18 and Y in bits 25:22 of its maxima word. Each is a 4-bit two's complement
number of eighths of a tower. X grows with the column and Y with the row. They are measured from
the center of the cluster's footprint, which is the center tower ``(c, r)`` in 3x3 mode and the
point between the towers ``(c, r)``, ``(c+1, r)``, ``(c, r+1)`` and ``(c+1, r+1)`` of the anchor
``(c, r)`` in 2x2 mode.

The cluster is the set of towers that the maximum's sum includes under the masks of the crossing's
bank (sections 8.2 and 8.3), and each tower weighs its received ET. Let ``S`` be the raw sum of the
included towers, never saturated, and ``E(column x)`` and ``E(row y)`` the sums of the included
towers in one column or row. The numerators are given in the following table.

====  ======================================================  ======================================================
Mode  X numerator ``NX``                                      Y numerator ``NY``
====  ======================================================  ======================================================
2x2   ``4 * (E(column c+1) - E(column c))``                    ``4 * (E(row r+1) - E(row r))``
3x3   ``8 * (E(column c+1) - E(column c-1))``                  ``8 * (E(row r+1) - E(row r-1))``
====  ======================================================  ======================================================

X is ``NX / S`` rounded to the nearest integer with halves away from zero, that is
``sign(NX) * floor((2 * |NX| + S) / (2 * S))``, and Y is formed from ``NY`` in the same way. A 2x2
cluster gives offsets from -4 to +4. A qualified 3x3 maximum holds at least as much as each included
neighbour, so its offsets lie from -6 to +6. The unit that forms the offsets holds any larger
quotient at -8 or +7, which no maximum of either mode reaches. For example, the 2x2 anchor (5, 9) with all links set
and the towers (5, 9) = 20, (6, 9) = 150, (5, 10) = 10 and (6, 10) = 60 has ``S`` = 240,
``NX`` = 720 and ``NY`` = -400, so X = +3 and Y = -2.

Both offsets are zero for a maximum whose raw sum is 0, for a block without a qualified candidate,
and in the maxima frame of ECAL mode for a maximum that erase reports with ET 0 (section 9.4). The
unerased maxima frame carries the offsets of every maximum, erased or not. In HCAL mode the offsets
are those of the HCAL cluster, and the ECAL energy that the combiner adds does not move them
(section 9.5). The offsets follow the rest of the maxima word in time, so outside the restart
windows of section 5.1 they always belong to the maximum of their own crossing. The refinement adds
no register and no latency.

9. Particle ID and HCAL Combination
===================================

9.1 Cells of a maximum
----------------------

The particle ID of a maximum looks at the four cells of one 2x2 cluster, the anchor ``(a, b)``,
``(a+1, b)``, ``(a, b+1)`` and ``(a+1, b+1)``, numbered 0 to 3 in that order. In 2x2 mode the anchor is
the maximum's own tower. In 3x3 mode it is the anchor of the highest of the four 2x2 clusters that
contain the center, ``(c-1, r-1)``, ``(c, r-1)``, ``(c-1, r)`` and ``(c, r)``, ties going to the first
in that order, where the 2x2 ETs are formed with the masks as in section 8.2.

9.2 Electron match and LUT
--------------------------

For each cell ``i`` the preshower bit ``ps_i`` is taken from the preshower image, and the match bit is

    ``m_i = ps_i AND (bp(cell) OR bp(cell shifted one column to the bending side))``

where the bending side is column +1 when MODE.MAGNET_POLARITY is 0 and column -1 when it is 1. The
LUT address is ``{m_3, m_2, m_1, m_0, ps_3, ps_2, ps_1, ps_0}``. The 256-entry LUT of the crossing's
bank returns two flags, photon and electron, which go to bits 16 and 17 of the maxima word. A
maximum with ET 0 gets flags 0 and makes no LUT read.

9.3 LUT parity
--------------

Every LUT entry carries one parity bit, written by the block, which makes the parity of the entry's
two flags and the parity bit even. A PID LUT read whose parity fails returns flags 0, marks the
crossing degraded and records the LUT, bank and address in PARITY_STATUS with IRQ_STATUS.PARITY set.
PARITY_STATUS keeps the first error until it is cleared. When several reads fail in the same cycle,
the error with the lowest LUT code is recorded, and between two PID reads the one of the lower block.
Status and interrupt are set before the maxima frame of the crossing leaves. A maximum whose read failed has flags 0, so erase applies to it.
CONTROL.PARITY_INJECT makes the next LUT write that takes effect, to the PID LUT or to the HCAL match
LUT, store inverted parity in every entry it writes, which for a PID_LUT write is every entry of a
byte whose strobe is high.

9.4 Erase and HCAL flags
------------------------

When MODE.ERASE is set in ECAL mode, a maximum with neither flag is sent on the maxima lane with ET 0,
its address kept and flags 0. The unerased maxima frame carries every maximum as found, with its
flags. In HCAL mode no PID LUT read is made and erase does not apply. The HCAL maxima take their
flags from the combination of section 9.5.

9.5 HCAL combination
--------------------

In HCAL mode the eight HCAL block maxima of a crossing are combined with the 32 ECAL maxima of the same
crossing, which arrive as unerased maxima frames on logical lanes 18 to 21. ECAL maximum ``i`` is
payload word ``k + 1`` of logical lane ``18 + j``, where ``i = 8j + k``. Only its ET (bits 9:0) and
address (bits 15:10) are used. Its flags and bits 31:18 are ignored. A lane that fails its checks is
zeroed and a disabled lane reads zero (section 7.1), so all its maxima have ET 0.

The HCAL maximum of block ``B`` with ET ``h`` at address ``a`` lies in quadrant ``Q = {a[5], a[2]}``.
Word ``4B + Q`` of ROUTE in the crossing's bank names four slots. Byte ``s`` of that word describes
slot ``s`` (0 to 3): bit 5 is set when the slot is used, and bits 4:0 give the index of its ECAL
maximum ``e``. A lookup is made for slot ``s`` when all of these hold:

* ``h`` is not 0;
* bit 5 of byte ``s`` is set;
* the ET of ``e`` is not 0.

The lookup reads row ``r = {a[5:0], e.address[5]}`` of slot ``s`` of the match LUT in the crossing's
bank (section 9.6). ECAL maximum ``e`` matches when bit ``e.address[4:0]`` of that row is set and the
row passes its parity check. The maxima word of block ``B`` is then formed as given in the following
table, where ``m`` is the highest ET among the matching ECAL maxima of the four slots.

=====================================  ========================  ============  =========
Case                                   ET (bits 9:0)             Bit 16        Bit 17
=====================================  ========================  ============  =========
``h`` is 0                             0                         0             0
No slot matches                        ``h``                     0             0
At least one slot matches              ``min(h + m, 1023)``      1             0
=====================================  ========================  ============  =========

The address field is always ``a``, and bits 25:18 keep the offsets of the HCAL maximum (section
8.5). Bit 16 is set exactly when ECAL energy was added. Because an ECAL
maximum of ET 0 makes no lookup, it never matches, so a set bit 16 always means ``m > 0``. Bit 16 is
also set when ``h`` is already 1023.

9.6 Match LUT contents and parity
---------------------------------

The match LUT has four slots, each of 128 rows of 32 match bits in each bank. Bit ``n`` of row ``r``
of slot ``s`` is the match bit for an ECAL maximum of that slot whose address bits 4:0 equal ``n``.
Every row also stores two parity bits, written by the block. The first makes match bits 15:0 and
itself even, and the second does the same for match bits 31:16. After a reset every row of both banks
reads as zero with good parity until it is written.

A lookup whose row fails either parity check gives no match for its slot, while the other slots of
the block still count. It marks the crossing degraded and records in PARITY_STATUS the LUT code
``1 + s``, the bank and the row ``r`` in address bits 14:8 (bit 15 is zero), with IRQ_STATUS.PARITY
set. The lookups of one block are made in one cycle and the blocks follow in order 0 to 7 in separate
cycles, so the first error of a crossing in PARITY_STATUS is that of the lowest failing block, and
within the block that of the lowest failing slot. The other rules of section 9.3 apply unchanged. A
write stored while CONTROL.PARITY_INJECT is pending inverts both parity bits of the row it writes.

9.7 Errors in HCAL mode
-----------------------

A crossing computed in HCAL mode is degraded by any failed check of an enabled logical lane 0 to 21
(ECAL maxima lanes included), by a sender's degraded bit on any of them (section 7.2), and by a parity
error in any lookup of the crossing. The ECAL chips' own degraded bits therefore reach the HCAL
maxima frame.

9.8 Neutral-pion tag
--------------------

In ECAL mode the chip pairs its two leading photon clusters of each crossing and tags the pair as a
neutral-pion candidate when its mass figure lies in a programmed window. The registers PI0_CTRL,
PI0_MASS_LO and PI0_MASS_HI (section 12.4) of the crossing's bank are used.

A block maximum is a photon when its flags after the LUT read are 01 (bit 16 set, bit 17 clear) and
its ET (bits 9:0) is greater than PI0_CTRL.MIN_ET. The photon of highest ET is the lead and the
photon of next highest ET is the partner, ties going to the lower block number. When
PI0_CTRL.ENABLE is clear or fewer than two maxima are photons, no pair is formed.

The maximum of block ``b`` at address ``a`` lies in tower column ``8 * (b mod 2) + a[2:0]`` and
tower row ``8 * (b div 2) + a[5:3]``. With ``dc`` and ``dr`` the absolute differences of the two
photons' columns and rows and ``E_lead`` and ``E_partner`` their ETs, the mass figure is

    ``M = E_lead * E_partner * (dc * dc + dr * dr)``

an exact integer of at most 1023 x 1023 x 1186, below 2^31. The pair is tagged when
``PI0_MASS_LO <= M <= PI0_MASS_HI``. The window is in the units of ``M``, so it takes in the cell
size and the distance from the target. A window from 0 to 2^31 - 1 tags every pair. For example, a
lead of ET 300 in block 0 at address ``{2, 3}`` (column 3, row 2) and a partner of ET 200 in block 3
at address ``{1, 4}`` (column 12, row 9) give ``dc`` = 9, ``dr`` = 7 and ``M`` = 7,800,000.

A tagged pair sets bit 26 of the lead's maxima word and writes the partner's block number into bits
29:27 of that word. Every other maxima word of the crossing has bits 29:26 zero. The tag appears in
the maxima frame and in the unerased maxima frame alike. Both photons carry a flag, so erase never
removes them. A PID LUT read that fails its parity check gives flags 0 (section 9.3), so that maximum
is not a photon. The tag is formed from the data of the crossing as received, also in a degraded
crossing. It follows the rest of the maxima word in time, so outside the restart windows of
section 5.1 it always belongs to its own crossing. Inside a window the payload of a cut crossing is
undefined and its frame is degraded.

In HCAL mode bits 29:26 of every maxima word are zero, whether or not ECAL energy was added, and
PI0_CTRL has no effect. The selector's frames keep the formats of section 10.5.

The tag has these limits:

* Both photons must have their maxima on the same chip and in different blocks, so a pion whose
  photons fall in one cluster or on two chips is not tagged.
* The window assumes one cell size over the chip. A chip whose towers span a cell-size boundary must
  keep PI0_CTRL.ENABLE clear.

10. Output Lanes
================

10.1 Lane contents
------------------

The four output lanes and their content per mode are given in the following table. Every lane sends
one frame per crossing with its own lane ID from OUT_LANE_ID.

=====  ============  ===============================  ==========================  ==========================
Lane   Name          ECAL mode                        HCAL mode                   Selector mode
=====  ============  ===============================  ==========================  ==========================
0      Maxima        Maxima after erase, type 5       HCAL block maxima, type 5   Type slot 2, type 6
1      Halo down     Halo row, type 2                 Halo row, type 2            Idle
2      Halo left     Halo column, type 3              Halo column, type 3         Idle
3      Candidates    Unerased maxima, type 7          Idle                        Type slots 0 and 1, type 6
=====  ============  ===============================  ==========================  ==========================

The halo left frame carries column 0 of this chip, rows 0 to 31, for the chip to the left. The halo
down frame carries row 0 of this chip, columns 0 to 15, and as its corner the tower (16, 0) received
on logical lane 17, for the chip below. Halo frames carry the BX ID, epoch and degraded bit of the
crossing read at their point.

In selector mode the maxima and candidate lanes carry the candidates chosen by the top-n selector
(sections 10.3 to 10.5), and the halo lanes send idle frames.

10.2 Frame timing
-----------------

After reset each output lane sends zero words with ``out_valid`` low until its first frame is due.
From then on it sends frames back to back with ``out_valid`` high. The header of the maxima and
candidate frames of a crossing leaves 32 cycles after the main release check of that crossing. The
headers of the halo frames leave 14 cycles after the start (offset 0) of the schedule crossing that
reads them. These delays are the same for every crossing, mode and occupancy.

10.3 Selector inputs and types
------------------------------

In selector mode the top-n selector takes the 128 maxima of logical lanes 0 to 15 as the main
release point passes them (section 7.1). A lane that failed its checks, or is disabled, therefore
presents zero words. Payload word ``w`` of logical lane ``l`` is input ``i = 8l + w - 1`` and holds
block ``w - 1`` of source chip ``l``. Because every source block has one maximum, the input index
is also the address order ``(lane, block, address)`` in which ties are broken. The ET, address and
flags of an input are bits 9:0, 15:10 and 17:16 of its word (section 3.4). Its offsets, bits 25:18,
take no part in the selection and are passed on (section 10.5). Bit 26 (PI0_LEAD) and bits 29:27
(partner block) are read for the neutral-pion type only. Bits 31:30 are ignored.
MODE.CLUSTER_3X3, ERASE and MAGNET_POLARITY have no effect in selector mode.

Each input takes its type from the SOURCE_KIND bit of its lane and from its flags, both of the
crossing's bank, as given in the following table.

===========  ===========  ============
SOURCE_KIND  Flags 17:16  Type
===========  ===========  ============
1 (HCAL)     Any          Hadron (2)
0 (ECAL)     1x           Electron (1)
0 (ECAL)     01           Photon (0)
0 (ECAL)     00           None
===========  ===========  ============

The neutral-pion type (3) does not replace these types, so a pion's lead is also a photon. An input
is a neutral-pion input when its lane's SOURCE_KIND bit is 0 (ECAL) and its bit 26 is set, whatever
its flags. Its pair ET is its ET plus the ET of payload word ``p + 1`` of the same lane and crossing,
where ``p`` is its bits 29:27, saturated at 1023. The partner word is read as received, so a word
naming its own block adds its own ET. A sender that sets bit 26 in several words of one crossing
gives several neutral-pion inputs.

10.4 Type slots and selection
-----------------------------

The three type slots SEL_SLOT0 to SEL_SLOT2 of the crossing's bank each give a type, a count ``n``
(COUNT, 0 to 4) and a minimum ET (MIN_ET). For a slot of type 0, 1 or 2, an input is eligible when its
type equals the slot's type and its ET is greater than MIN_ET, and the slot ranks inputs by their ET.
For a slot of type 3, an input is eligible when it is a neutral-pion input and its pair ET is greater
than MIN_ET, and the slot ranks inputs by their pair ET. In the rest of this section and in section
10.5, the ET of an input is its pair ET when the slot has type 3, so a lead of ET 0 whose partner
has a nonzero ET can be selected by a type-3 slot. An input with ET 0 or without a type is never
eligible, so a zeroed or disabled lane contributes nothing. The slots select
independently, and two slots select from the same inputs, so one input can be selected by a photon
slot and a neutral-pion slot alike.

The threshold ``T`` of a slot is the highest value from 0 to 1023 for which at least ``n`` eligible
inputs have an ET of ``T`` or more, and 0 when no value qualifies. It is found one bit at a time from
bit 9 down. With the higher bits of ``T`` already fixed, bit ``k`` is set when at least ``n``
eligible inputs have an ET at or above the trial value, which has bit ``k`` set and the lower bits
clear.

The slot selects every eligible input with ET above ``T``, and then the eligible inputs with ET
equal to ``T`` in increasing input index until ``n`` inputs are selected. The result is exactly the
``n`` eligible inputs of highest ET, ties going to the lower address. When fewer than ``n`` inputs
are eligible, ``T`` is 0 and all of them are selected. A slot with COUNT 0 selects nothing.

10.5 Candidate frames
---------------------

The inputs selected by a slot fill its four candidate words in descending ET, and inputs of equal
ET in increasing input index, starting with word 1. Words left over are zero. Each candidate word
has the layout of section 3.5, with the input's ET, the slot's type, the address ``{l, w - 1,
address}`` and bits 6:0 of the crossing's BX ID. A candidate word of a type-3 slot therefore carries
the pair ET and the address of the lead.

The slots are placed in the output frames as given in the following table.

====  ==========  ========================================
Slot  Lane        Payload words
====  ==========  ========================================
0     Candidates  1 to 4
1     Candidates  5 to 8
2     Maxima      1 to 4
====  ==========  ========================================

The candidate words have no room for the refined position, so the maxima frame carries it. Words 5,
6 and 7 of the maxima frame belong to slots 0, 1 and 2. Bits ``8k - 1`` to ``8k - 8`` of such a
word hold bits 25:18 of the input in candidate word ``k`` of its slot (``k`` from 1 to 4), that is
its Y offset in the upper and its X offset in the lower four bits. For a type-3 slot these are the
offsets of the lead. The places of unused candidate
words are zero, and word 8 is zero.

Both frames have type 6 and are sent for every crossing in selector mode, also when all their words
are zero. Their headers carry the crossing's BX ID, epoch and degraded bit and the lane IDs of
OUT_LANE_ID, and they follow the timing of section 10.2. The selector adds no cause of its own to the
degraded bit. A crossing with a failed source lane is therefore sent degraded, with the inputs of
that lane absent from the selection.

11. Latency
===========

The latency of the block is counted from the last payload word of the latest input lane at the pins
to the header of the crossing's maxima frame at the output pins, excluding the programmed alignment
delay. The alignment delay is the time that ALIGN and RELEASE_PHASE add beyond the earliest release
that the frames allow, so the latency is measured at the minimum alignment setting, for which the
main release check falls exactly five cycles after the CRC word of the latest lane. The latency
must be the same for every crossing, mode and occupancy, and under four crossings, so the limit is
39 cycles. The budget is given in the following table.

================================================  ======
Stage                                             Cycles
================================================  ======
CRC word after the last payload word              1
Receiver pipeline to slot valid (section 5.3)     5
Main release check to the maxima frame header     32
Total                                             38
Limit, under four crossings                       39
================================================  ======

The main release check to the header includes the release of the eight words and the slowest mode
path, the selector, which the other modes are matched to.

12. Register Map
================

12.1 Address space
------------------

The APB address space is divided into the regions given in the following table. All registers are
32 bits wide and word aligned.

===============  =========================================================
Addresses        Region
===============  =========================================================
0x0000-0x00FF    Global control, setup and status (section 12.2)
0x0100-0x03FF    Per physical lane, 0x20 bytes per lane (section 12.3)
0x1000-0x13FF    Banked configuration, shadow bank view, read-write
0x2000-0x23FF    Banked configuration, active bank view, read-only
0x4000-0x47FF    HCAL match LUT, shadow bank view (section 12.6)
0x6000-0x67FF    HCAL match LUT, active bank view
===============  =========================================================

The access types are RO (read-only), RW (read-write), W1P (writing 1 makes a one-cycle pulse, reads 0),
W1C (writing 1 clears the bit) and WC (any write clears the register, whatever its strobes). Bits
that are not listed as a field are not stored and read as zero.

12.2 Global registers
---------------------

The global registers are listed in the following table.

=======  ================  ======  ===========  =================================================================
Offset   Name              Access  Reset        Fields
=======  ================  ======  ===========  =================================================================
0x000    ID                RO      0x45504330   Block identifier
0x004    VERSION           RO      0x00010100   Register map version
0x008    CONTROL           W1P     0            0 ARM, 1 DISARM, 2 PARITY_INJECT, 3 FAILOVER_CLEAR, 4 COUNTER_CLEAR
0x00C    STATUS            RO      see below    0 ARMED, 1 SHADOW_FREE, 2 ACTIVE_BANK, 3 BX_SYNCED, 7:4 EPOCH,
                                                11:8 OUT_EPOCH, 12 PARITY_INJECT pending
0x010    COMMIT_BX         RW      0            11:0 BX ID at which an armed commit fires
0x014    ORBIT_LEN         RW      3564         11:0 orbit length, 64 to 4095
0x018    BCR_OFFSET        RW      0            11:0 BX ID loaded by BCR
0x01C    DELAY             RW      0x00040201   4:0 H_LEFT, 12:8 H_DOWN, 20:16 ALIGN, 27:24 RELEASE_PHASE
0x020    IRQ_STATUS        W1C     0            0 PARITY, 1 BCR_ERROR, 2 LOCK_LOSS, 3 COMMIT
0x024    IRQ_ENABLE        RW      0            3:0 enables, bit for bit with IRQ_STATUS
0x028    PARITY_STATUS     W1C     0            0 VALID, 3:1 LUT (0 PID, 1 to 4 HCAL slot 0 to 3), 4 bank,
                                                15:8 address. Writing 1 to bit 0 clears the register
0x02C    BCR_ERRORS        WC      0            15:0 BCR errors, saturating
0x040    SPY_CTRL          RW      0            0 CAPTURE, 1 PLAYBACK (section 15.1)
0x044    SPY_TRIGGER_BX    RW      0            11:0 trigger BX ID
0x048    SPY_POST          RW      0            7:0 cycles captured after the trigger cycle
0x04C    SPY_INJECT        RW      0            23:0 physical lanes replaced by playback
0x050    SPY_ADDR          RW      0            7:0 ROW, 9:8 RAM (0 to 2 input, 3 output)
0x054    SPY_STATUS        RO      0            0 CAPTURING, 1 TRIGGERED, 2 WRAPPED, 3 PLAYING, 15:8 START,
                                                23:16 END
0x058    SPY_CRC_KEEP      RW      0            23:0 played lanes that keep the stored CRC word (section 15.3)
0x05C    SPY_GAP           RW      0            7:0 FIRST, 15:8 LAST, 20:16 LANE, 31 ENABLE (section 15.3)
0x060    SPY_DATA0-7       RW      0            Staging register, word ``i`` holds row bits ``32i+31:32i``
0x080    MON_CTRL          W1P     0            0 SNAPSHOT, 1 CLEAR
0x084    MON_THRESHOLD     RW      0            7:0 lowest tower ET counted as occupied
0x0A0    MON_COUNT0-7      RO      0            Occupancy count of block ``i``, snapshot
=======  ================  ======  ===========  =================================================================

STATUS resets to 0x00000002 (shadow bank free, bank 0 active, epoch 0). OUT_EPOCH is the epoch of the
last maxima frame sent. The interrupt ``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is
set. COUNTER_CLEAR clears every per-lane counter and BCR_ERRORS.

The following table gives the first cycle in which a read finds each event in its first access
cycle, counted from the cycle ``c`` of the cause. For a lane word or ``bcr`` that is the cycle in
which it reached the pins. The register takes the event on the clock edge that ends the cycle
before, and a clear that completes in that cycle meets the event (section 13.2).

==========================================  ===============================================  ===============
Register or bit                             Cause in cycle ``c``                             First read
==========================================  ===============================================  ===============
CNT_CRC                                     CRC word of a frame                              ``c + 2``
CNT_BX, LANE_STATUS phase and distance      Header                                           ``c + 3``
CNT_LOCK_LOSS                               Fourth missed marker                             ``c + 2``
IRQ_STATUS.LOCK_LOSS                        Fourth missed marker                             ``c + 3``
BCR_ERRORS, IRQ_STATUS.BCR_ERROR            ``bcr`` pulse of a BCR error                     ``c + 4``
PARITY_STATUS, IRQ_STATUS.PARITY            Main release check of a crossing whose PID LUT   ``c + 16 + 2p``
                                            read fails in block ``2p`` or ``2p + 1``
PARITY_STATUS, IRQ_STATUS.PARITY            Main release check of a crossing whose HCAL      ``c + 18 + b``
                                            match LUT lookup fails in block ``b``
IRQ_STATUS.COMMIT, STATUS.ARMED and EPOCH   The commit fires                                 ``c + 1``
==========================================  ===============================================  ===============

12.3 Per-lane registers
-----------------------

Physical lane ``p`` has the registers given in the following table at ``0x100 + 0x20 * p``.

=======  ===============  ======  =====  ==================================================================
Offset   Name             Access  Reset  Fields
=======  ===============  ======  =====  ==================================================================
0x00     LANE_LATENCY     RW      0      3:0 cycles ``r`` (0 to 9), 9:4 crossings ``q`` (0 to 63)
0x04     LANE_CTRL        W1P     0      0 FORCE_HUNT
0x08     LANE_STATUS      RO      0      1:0 sync (0 hunt, 1 confirm, 2 locked), 19:16 observed phase,
                                         31:20 observed distance in crossings
0x0C     CNT_CRC          WC      0      15:0 CRC errors
0x10     CNT_BX           WC      0      15:0 BX latency and window errors
0x14     CNT_LOCK_LOSS    WC      0      15:0 losses of lock
0x18     CNT_FAILOVER     WC      0      15:0 failovers to the spare
=======  ===============  ======  =====  ==================================================================

12.4 Banked registers
---------------------

Every banked register exists in two banks. Its offset is added to 0x1000 to reach the shadow bank,
which software writes, and to 0x2000 to read the active bank. Both banks reset to the values given in
the following table.

===========  ===============  ===========  ================================================================
Offset       Name             Reset        Fields
===========  ===============  ===========  ================================================================
0x000        MODE             0            1:0 chip mode (0 ECAL, 1 HCAL, 2 selector), 2 CLUSTER_3X3,
                                           3 ERASE, 4 MAGNET_POLARITY, 5 FAILOVER_EN
0x004        FRACTION         0            5:0 3x3 fraction in 64ths
0x008        LANE_ENABLE      0            23:0 one bit per logical lane
0x00C        SPARE            0x17         4:0 physical spare lane, 8 SPARE_EN
0x010        OUT_LANE_ID      0            4:0 maxima, 12:8 halo down, 20:16 halo left, 28:24 candidates
0x014        SOURCE_KIND      0            15:0 selector source kind per lane (0 ECAL, 1 HCAL)
0x020-0x028  SEL_SLOT0-2      0            9:0 MIN_ET, 17:16 type (0 photon, 1 electron, 2 hadron,
                                           3 neutral pion), 22:20 COUNT (0 to 4)
0x030        PI0_CTRL         0            9:0 MIN_ET, 16 ENABLE (section 9.8)
0x034        PI0_MASS_LO      0            30:0 lowest mass figure of the window
0x038        PI0_MASS_HI      0            30:0 highest mass figure of the window
0x080-0x0DC  REMAP0-23        ``l``        4:0 physical lane of logical lane ``l``
0x100-0x17C  ROUTE0-31        0            HCAL routing, word ``4B + Q`` for block ``B`` and quadrant ``Q``,
                                           byte ``s`` for slot ``s``: 5 valid, 4:0 ECAL maximum index
0x200-0x27C  ADJ0-31          0xFFFFFFFF   Row ``r``: 15:0 join-right of columns 0 to 15, 31:16 join-up
0x300-0x33C  PID_LUT0-15      0            Entries ``16i`` to ``16i+15``, entry ``16i + j`` in bits
                                           ``2j+1:2j`` (bit ``2j`` photon)
===========  ===============  ===========  ================================================================

12.5 Refused writes
-------------------

The writes given in the following table complete with ``apb_pslverr`` high and change nothing.

================================  =============================================================================
Register                          Refused when
================================  =============================================================================
Shadow bank, any register         ARMED is set, or the shadow bank is still in use (SHADOW_FREE is 0)
Active bank view, any register    Always (read-only)
CONTROL with ARM set              SHADOW_FREE is 0
COMMIT_BX                         Value >= ORBIT_LEN, or ARMED is set
ORBIT_LEN                         Value < 64, value <= BCR_OFFSET, value <= COMMIT_BX, or ARMED is set
BCR_OFFSET                        Value >= ORBIT_LEN
DELAY                             Not H_LEFT <= H_DOWN < ALIGN, RELEASE_PHASE > 9, ARMED is set, or
                                  SHADOW_FREE is 0
LANE_LATENCY                      Cycles field > 9
MODE                              Chip mode 3
SPARE, REMAP                      Lane > 23
SEL_SLOT                          COUNT > 4
SPY_CTRL                          CAPTURE and PLAYBACK both set, or one set while the other mode runs
SPY_ADDR, SPY_DATA0-7             CAPTURING or PLAYING is set
Read-only registers               Always
Unmapped address                  Always
================================  =============================================================================

12.6 HCAL match LUT window
--------------------------

The match LUT (section 9.6) has four slots of 128 rows per bank. Row ``row`` of slot ``s`` is at
``base + 0x200 * s + 4 * row``. All 32 bits are stored, and the parity bits are not visible. The two
views are given in the following table.

======  ==============  ======  =====  ===================================================
Base    View            Access  Reset  Bank
======  ==============  ======  =====  ===================================================
0x4000  Shadow view     RW      0      The bank that is not active
0x6000  Active view     RO      0      The active bank (STATUS.ACTIVE_BANK)
======  ==============  ======  =====  ===================================================

The view is resolved to a bank in the first access cycle, as for the banked registers. A write to the
shadow view is refused under the same rules as every shadow bank write (section 12.5). A write to the
active view completes with one wait state and ``apb_pslverr`` high, like any read-only register.

The LUT is held in single-port RAMs that the HCAL lookups also read, and a lookup always goes first.
An access to the window therefore keeps ``apb_pready`` low until its slot's RAM has a cycle without a
lookup, and then completes. In HCAL mode the lookups of a crossing take at most eight consecutive
cycles, so every access completes with at least 2 and at most 11 wait states. Around a BCR that moves
the timeline (section 5.1) the lookups of a cut crossing and the next one can run together, and an
access can then wait longer, but it still completes. Accesses are never lost or reordered. A read returns
what the last write stored in that row of that bank, or zero if the row has not been written since
reset. A write with some strobes low keeps the other bytes of the row, and parity is always computed
over the whole new row.

A write to the shadow view takes effect in the cycle the RAM is written, which can be up to ten
cycles after the first access cycle. The refusal rules are applied in that cycle, so a write that
waits while a commit fires is refused.

13. Commit and Epoch
====================

13.1 Commit sequence
--------------------

Software writes the shadow bank, writes COMMIT_BX and writes CONTROL.ARM. While ARMED is set the
shadow bank is frozen. In every schedule crossing the block compares the BX ID of the crossing at the
left halo point with COMMIT_BX, in the cycle at offset 0. If ARMED is set and they are equal, the
commit fires: the epoch counter increments, ARMED clears and IRQ_STATUS.COMMIT is set. The epoch is
four bits and wraps, and its bit 0 names the active bank.

The crossing whose BX ID equals COMMIT_BX and every later crossing are computed with the new bank.
Every earlier crossing, including those still in the delay buffer, is computed with the old bank.
Each crossing's epoch is recorded when it passes the left halo point and is carried with it to every
frame it produces, so no crossing is computed from mixed settings.

After the commit the old bank, now the shadow bank, stays in use until the first maxima frame of the
new epoch has been sent, which means that every crossing of the old epoch has left. SHADOW_FREE is 0
during that time, and writes to the shadow bank are refused. A commit that has not fired stays armed
and is shown in STATUS. CONTROL.DISARM cancels it.

A BCR that moves the timeline (section 5.1) or a release-phase wait that passes the end of a
crossing (section 5.4) can step the crossing sequence past crossings that the left halo point then
never reads. Such a crossing is recorded in the schedule crossing in which the left halo point steps
past it, with the epoch that was active before that schedule crossing's commit comparison, and its
down halo and maxima frames report that epoch. A crossing that has already passed the left halo
point keeps the epoch it recorded there. A commit in flight at the BCR is therefore handled as
follows.

* A commit that is armed stays armed and fires at the first later schedule crossing whose left halo
  BX ID, on the new timeline, equals COMMIT_BX. A crossing stepped past in that schedule crossing
  takes the old epoch.
* After a commit has fired, the crossings of the old epoch that have still to reach the down halo or
  main release point keep the old bank, which stays in use (SHADOW_FREE 0) until they have left. A
  crossing stepped past after the fire takes the new epoch.

No crossing is then computed with a bank other than the one its epoch names, and the rule adds no
degraded flag to those of section 5.1. It holds unless a run of BCRs keeps the schedule away from
offset 0 while the sequence steps past 32 or more crossings. A crossing stepped past can then report
the epoch recorded for an earlier crossing with the same sequence number. That epoch is still the
old or the active one, its bank stays in use until the crossing has left, and the crossing is
degraded, because it is read within the window that the last BCR of the run opens (section 5.1).

13.2 Requests that meet
-----------------------

The outcome of requests that meet on one register or resource is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - ARM write completing in the cycle at offset 0
     - The comparison in that cycle uses the old ARMED state, so the commit can fire from the next schedule crossing on
   * - DISARM write completing in the cycle the commit fires
     - The commit fires and the DISARM has no effect
   * - ARM write completing in the cycle the commit fires
     - Refused, because the shadow bank has just come into use
   * - COMMIT_BX, ORBIT_LEN, DELAY or shadow bank write completing in the cycle the commit fires
     - Refused, because ARMED is still set in that cycle
   * - ARM and DISARM set in one write
     - DISARM wins and nothing stays armed
   * - Shadow write while armed or in use
     - Refused (section 12.5)
   * - Active view read in the cycle the commit fires
     - The read shows the bank active in the first access cycle
   * - Counter write (clear) completing in the cycle of a count (section 12.2)
     - The counter reads 0 afterwards and the event is lost
   * - FAILOVER_CLEAR write completing in the evaluation cycle of a point that sets a latch
     - The latch set by that evaluation stays set and is counted, and every other latch is cleared
   * - FAILOVER_CLEAR write while a point reads a crossing from the spare
     - That crossing keeps the spare, and the point reads primaries from its next evaluation
   * - BCR that moves the timeline, and a commit armed or fired with crossings of the old epoch in
       flight
     - The armed commit fires on the new timeline, and every crossing keeps the epoch recorded at
       the left halo point or where that point stepped past it (section 13.1)
   * - Commit that moves a latched lane, and crossings of the old epoch still waiting for a point
     - Those crossings keep the old bank's spare. The point drops the latch at its first evaluation
       in the new epoch (section 7.4)
   * - IRQ_STATUS clear completing in the cycle of a new event (section 12.2)
     - The bit stays set
   * - PARITY_STATUS clear completing in the cycle of a new error (section 12.2)
     - The new error is recorded
   * - PID LUT write against a pipeline read
     - Never the same bank, because the shadow bank is written only while no crossing uses it
   * - HCAL LUT access against a lookup in the same slot
     - The lookup is made and the access waits for the next cycle without a lookup (section 12.6)
   * - HCAL LUT shadow write against a lookup of the same row
     - Never the same bank, because the shadow bank is written only while no crossing uses it
   * - PID and HCAL parity errors in the same cycle
     - The PID error is recorded (section 9.3)
   * - PARITY_INJECT pending and a refused LUT write
     - The refused write stores nothing and the injection stays pending
   * - BCR_OFFSET write under traffic
     - Used from the next BCR on. No crossing is touched (section 5.4)
   * - LANE_LATENCY write under traffic
     - Headers of that lane at the pins from the write's last access cycle are checked with the new
       value. Frames that fail are dropped, counted in CNT_BX and zeroed at release (section 5.4)
   * - ORBIT_LEN or DELAY write that changes a field, with BX_SYNCED set
     - The timeline moves without cutting a frame, the frames in the delay buffers are discarded
       and every crossing read in the window of section 5.4 is degraded. BCR_ERRORS and
       BX_SYNCED do not change (section 5.4)
   * - RELEASE_PHASE change and a BCR that moves the timeline during the wait
     - The BCR restarts the timeline with the new RELEASE_PHASE, as in section 5.1
   * - MON_CTRL.CLEAR acting (cycle ``w + 1``) in the cycle a crossing is added to the counts
     - The live counts are 0 afterwards and that crossing is lost (section 15.4)
   * - MON_CTRL.SNAPSHOT acting (cycle ``w + 1``) in the cycle a crossing is added to the counts
     - The snapshot holds the counts without that crossing, which the next snapshot includes
   * - MON_CTRL with SNAPSHOT and CLEAR both set
     - The snapshot takes the counts before the clear
   * - BCR that moves the timeline while the main release point streams a crossing
     - The monitor leaves out every crossing whose release the BCR cuts (section 15.4)
   * - SPY_CTRL write clearing CAPTURE in the last captured cycle of a triggered capture
     - The capture stops in that cycle and TRIGGERED is set. A write in any earlier cycle leaves
       TRIGGERED clear, even when the trigger cycle has been captured
   * - DELAY or ORBIT_LEN write and a BCR that moves the timeline, or two such writes, close together
     - The window of degraded schedule crossings is counted from the later event, and BCR_ERRORS
       counts only a BCR error

14. Error Cases
===============

Every error that affects a crossing marks it degraded, and the degraded bit travels with the crossing
to every frame it produces. The cases are listed in the following table.

===============================================  ======================================  ==================
Case                                             Effect on data                          Counter
===============================================  ======================================  ==================
CRC error or ``phy_valid`` drop in a frame        Lane zeroed, crossing degraded          CNT_CRC
Header BX ID fails the latency or window check    Lane zeroed, crossing degraded          CNT_BX
Lane in realignment (hunt or confirm)             Lane zeroed, crossing degraded          CNT_LOCK_LOSS
Missed marker while locked                        Lane zeroed, crossing degraded          None
Wrong lane ID or frame type in the tag            Lane zeroed, crossing degraded          None
Primary fails, spare passes, failover enabled     Spare data used, not degraded           CNT_FAILOVER
                                                                                          (at the latch)
Latched lane whose spare frame fails              Lane zeroed, crossing degraded          None
Frame arrived too late for a read point           Lane zeroed at that point, degraded     None
Sender's degraded bit set                         Data kept, crossing degraded            None
Parity error in an active PID LUT entry           Flags 0, crossing degraded              PARITY_STATUS
Parity error in an HCAL match LUT lookup          No match in that slot, degraded         PARITY_STATUS
First BCR, moving the timeline                    Timeline restarted, crossings in        None
                                                  flight and 32 more crossings degraded
BCR error (moving BCR after the first)            As above                                BCR_ERRORS
Disabled or unused lane                           Zero data, not degraded                 None
===============================================  ======================================  ==================

15. Spy, Inject and Monitor
===========================

In this section a write is said to complete in its second access cycle ``w``, the cycle in which it
takes effect (section 1.3). ``apb_pready`` is high in cycle ``w + 1``.

15.1 Capture
------------

The spy holds four single-port RAMs of 256 rows. Input RAM ``k`` (0 to 2) holds the PHY words of
physical lanes ``8k`` to ``8k+7``, lane ``8k+j`` in row bits ``32j+31:32j``. The output RAM holds
``out_data`` in the layout of the port, in 128-bit rows. ``phy_valid`` and ``out_valid`` are not
captured.

A write to SPY_CTRL that sets CAPTURE starts a capture. If the write completes in cycle ``w``, row 0
of every RAM receives the words seen at the pins in cycle ``w + 1``, row 1 those of cycle ``w + 2``,
and so on. The row wraps from 255 to 0, and SPY_STATUS.WRAPPED is set when row 255 is written and
the capture goes on. The start clears TRIGGERED and WRAPPED. A write that sets CAPTURE while a
capture runs changes nothing.

The trigger cycle is the first captured cycle whose local BX ID equals SPY_TRIGGER_BX, whatever its
phase. SPY_POST is sampled in the trigger cycle, and the capture stops after the cycle SPY_POST
cycles later, which is the last row written. The trigger cycle is therefore always in the window.
SPY_TRIGGER_BX and SPY_POST can be written during a capture. A new SPY_TRIGGER_BX applies to the
cycles after the write, and a new SPY_POST applies only to a trigger that has not happened yet.

When the capture stops, CAPTURE and CAPTURING clear, TRIGGERED is set and SPY_STATUS holds the window.
END is the row of the last captured cycle. START is the row of the oldest captured cycle, which is
``END + 1`` (modulo 256) when WRAPPED is set and 0 otherwise. The trigger cycle is in row
``END - SPY_POST`` (modulo 256). During a capture END follows the rows as they are written.

A trigger BX ID that never comes leaves the capture running as a ring, and CAPTURING stays set. A
write that clears CAPTURE stops the capture, and its cycle ``w`` is the last one captured.
TRIGGERED then stays clear and START and END describe the window as above. A value of
SPY_TRIGGER_BX at or above ORBIT_LEN never matches.

15.2 Readout and load
---------------------

The RAMs are read and written through the staging register SPY_DATA0-7, one row at a time. The row
is selected by SPY_ADDR, with the RAM in field RAM and the row in field ROW. The access types are
given in the following table.

=======================  =================================================================================
Access                   Effect
=======================  =================================================================================
Write to SPY_ADDR        The addressed row is copied into SPY_DATA0-7 within three cycles of the write
Write to SPY_DATA0-6     Stores the word in the staging register only
Write to SPY_DATA7       Stores the word, then writes the whole staging register into the addressed row
Read of SPY_DATA0-7      Returns the staging register
=======================  =================================================================================

The output RAM uses words 0 to 3 of the staging register. A row of it read into the staging register
sets words 4 to 7 to zero, and a store to it ignores words 4 to 7. A row that has not been written
since reset, by a capture or by a store, reads as zero. The next APB access always sees the result of
the previous one, because an access takes at least three cycles.

The RAMs are read and written by the staging register only while neither CAPTURING nor PLAYING is
set. A write to SPY_ADDR or to SPY_DATA0-7 during a capture or playback completes with
``apb_pslverr`` high and changes nothing (section 12.5). A read of SPY_DATA0-7 at that time returns
the staging register as it stands, and touches no RAM.

15.3 Playback
-------------

A write to SPY_CTRL that sets PLAYBACK starts a playback. The input RAMs then replay rows 0 to 249 in
a loop, one row per cycle, as 25 ten-word frames. Rows 250 to 255 are not played. Row 0 is presented
in the first cycle that follows a cycle at phase 9 and is at least three cycles after cycle ``w`` of
the write, and row ``n`` follows ``n mod 250`` cycles later, so every frame header of the pattern
lies at phase 0 while the timeline is not moved.

The words of every physical lane in SPY_INJECT are presented to its receiver in place of
``phy_data``, with ``phy_valid`` high except in the gap of SPY_GAP. Lanes outside SPY_INJECT keep
their PHY input, and SPY_INJECT applies from the cycle after the write that changes it. The played
words are changed in two places, so the frames pass the receivers with the latency programmed in
LANE_LATENCY.

* The first word of each frame of the pattern (rows 0, 10, 20 and so on) is a header if its bits
  31:25 carry the marker. Its BX ID is replaced by
  ``(x - q - (f < r ? 1 : 0)) mod ORBIT_LEN``, with the local BX ID ``x`` and phase ``f`` of the cycle
  in which the word reaches the receiver and ``q`` and ``r`` from LANE_LATENCY of the lane
  (section 6.2). All other bits are played as stored.
* The word nine cycles after such a header is replaced by a CRC word computed over the played header
  and the eight played payload words (section 2.1), on lanes outside SPY_CRC_KEEP. The CRC word of
  a frame whose header has no marker is played as stored.

A lane in SPY_CRC_KEEP plays the stored CRC word of each frame with a marker instead. Its bits 15:0
are XORed with ``c_p XOR c_s``, where ``c_p`` is the CRC over the played header and payload and
``c_s`` the CRC over the stored ones, and bits 31:16 are played as stored. A frame stored with its
correct CRC word therefore passes with its new BX ID, and a frame stored with a wrong one plays with
the same wrong bits, so a pattern chooses per frame which CRC words fail. SPY_CRC_KEEP applies to
CRC words presented from the cycle after the write.

SPY_GAP plays one lane not valid in chosen cycles. While ENABLE is set and lane LANE is in
SPY_INJECT, that lane is presented with ``phy_valid`` low in every cycle that presents a row from
FIRST to LAST, both included, in every loop of the pattern. Its words are played as usual. FIRST
above LAST, or LANE above 23, gives no gap. A write to SPY_GAP applies to rows presented from the
second cycle after the write.

The receivers take played words as PHY words. A wrong CRC word or a gap within a frame of a locked
lane therefore increments CNT_CRC and degrades the frame's crossing (sections 6.3 and 7.2), and a gap
over four consecutive headers is a loss of lock (section 6.1).

The replaced BX ID uses the local BX ID and phase of the cycle that the word replaces, which are the
values the receiver checks it against. Playback follows the crossing rhythm from its start and does
not realign to a moved timeline, so after a BCR that moves it the headers reach the receivers at
another phase, still with a BX ID that passes the latency check. A row that has not been written
since reset plays as a zero word.

A write that clears PLAYBACK returns every lane to its PHY input from the next cycle, and the frame
then in progress is cut. A receiver that was locked to the PHY frames sees the pattern headers at
phase 0, so a lane whose PHY frames have another phase loses lock and locks again on the pattern
(section 6.1). FORCE_HUNT can be written at the start of playback to make that faster. Capture and
playback never run together. Neither changes the latency or the throughput of the trigger path.

15.4 Occupancy monitor
----------------------

The monitor keeps a 32-bit live count for each of the eight blocks (section 3.4) of the tower image.
For every crossing released by the main release point in ECAL or HCAL mode (mode of the crossing's
epoch), each live count grows by the number of the block's 64 towers whose ET is at or above
MON_THRESHOLD. Only the chip's own towers (columns 0 to 15, rows 0 to 31) are counted, and a
threshold of 0 counts every tower. The counts saturate at 0xFFFFFFFF. Crossings released in selector
mode are not counted.

A counted crossing is added once, to all eight counts in one cycle, its add cycle, which is 15
cycles after its main release check (section 5.3), whether or not a release-phase wait lies between
them. Degraded crossings are counted like any other, whatever the cause (section 7.2). The count is
taken from the towers as released, so the towers of a lane zeroed at release count as ET 0, and a
PID or HCAL parity error does not change it.

A BCR in cycle ``t`` that moves the timeline (section 5.1) cuts the release of every crossing whose
main release check lies in cycles ``t - 6`` to ``t + 2``, the nine cycles before the restarted
timeline begins. A cut crossing is never added, in part or whole, so the counts stay sums of whole
crossings. A schedule crossing that the restart enters after its offset 0 has no main release check
and adds nothing, while one that it enters at offset 0 has its check in cycle ``t + 3`` and is
counted as usual.

The live counts are not readable. A MON_CTRL write acts on the counts in the cycle after its second
access cycle ``w`` (section 1.3), that is in cycle ``w + 1``. Writing 1 to MON_CTRL.SNAPSHOT copies
all eight live counts into MON_COUNT0-7 in that cycle, so a snapshot always holds whole crossings
and the same crossings for every block, and a read of MON_COUNT0-7 in the next access finds it.
Writing 1 to MON_CTRL.CLEAR sets the live counts to zero in the same cycle. A write with both bits
set takes the snapshot before the clear. MON_COUNT0-7 keep their value until the next snapshot or
reset.

A strobe that acts in the add cycle of a crossing finds the live counts without that crossing, and
a clear in that cycle also discards the add. For a MON_CTRL write completing in cycle ``w``, the
crossing whose main release check is in cycle ``c`` is therefore treated as given in the following
table.

========================  ===========================  ==================================
Main release check        Snapshot                     Live counts after the clear
========================  ===========================  ==================================
``c <= w - 15``           Holds the crossing           Without the crossing
``c = w - 14``            Without the crossing         Without the crossing
``c >= w - 13``           Without the crossing         Hold the crossing
========================  ===========================  ==================================

MON_THRESHOLD is taken once per crossing, so a crossing is never counted with two thresholds. Every
crossing added 11 or more cycles after the write uses the new value, so MON_THRESHOLD must be
written at least 11 cycles before the MON_CTRL.CLEAR that starts a measurement with it.

15.5 Reset
----------

A reset during a capture stops it. CAPTURE, PLAYBACK and SPY_STATUS are cleared, and every row of
every spy RAM reads as zero until it is written again, so data captured before the reset are lost. A
reset during a playback returns every lane to its PHY input, and clears SPY_CRC_KEEP and SPY_GAP. A reset clears the live counts and
MON_COUNT0-7. The first APB access after reset (section 1.1) finds every spy and monitor register at
its reset value, and a write to SPY_ADDR then loads zero into the staging register.
