===========================
Phecda-CPM block interface
===========================

1. Design
=========

Phecda-CPM is a multi-h CPM telemetry demodulator with one clock, ``clk``.
Complex baseband samples enter on an AXI4-Stream slave port, decided bits
leave as framed bytes on an AXI4-Stream master port, and an APB4 slave port
holds the registers and the level interrupt ``irq``. Every port is sampled
and driven on the rising edge of ``clk``. The parameter ``SAMPLE_W`` (12 to
16, default 16) sets how many bits of each input sample are used.

Clock cycles are counted in this document from the APB4 access phase of the
transfer that starts an action. Cycle A is the access phase (``psel``,
``penable`` and ``pready`` high), A+1 the cycle after it, and so on.

2. Ports
========

2.1 Port list
-------------

The ports of ``pcpm_top`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - 575 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Chip reset, active low, asynchronous assertion
   * - ``s_axis_tvalid``
     - in
     - 1
     - Sample valid
   * - ``s_axis_tready``
     - out
     - 1
     - Sample ready
   * - ``s_axis_tdata``
     - in
     - 32
     - I in ``[15:0]``, Q in ``[31:16]``
   * - ``m_axis_tvalid``
     - out
     - 1
     - Byte valid
   * - ``m_axis_tready``
     - in
     - 1
     - Byte ready
   * - ``m_axis_tdata``
     - out
     - 8
     - Decided bits, first bit in time in bit 7
   * - ``m_axis_tuser``
     - out
     - 1
     - First byte of a frame
   * - ``m_axis_tlast``
     - out
     - 1
     - Last byte of a frame
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection type, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 transfer done
   * - ``pslverr``
     - out
     - 1
     - APB4 transfer error
   * - ``irq``
     - out
     - 1
     - Interrupt, active high level

2.2 Sample input
----------------

I sits in ``s_axis_tdata[15:0]`` and Q in ``s_axis_tdata[31:16]``. Both are
signed two's complement and left-justified, and only the top ``SAMPLE_W``
bits of each half are used. A transfer takes place in a cycle where
``s_axis_tvalid`` and ``s_axis_tready`` are both high.

``s_axis_tready`` does not depend on ``s_axis_tvalid``. It is low while
either reset is asserted (section 3). Out of reset it is high, except that
after each accepted transfer it is held low for exactly 3 clocks. A source
behind a FIFO is therefore paced to at most one sample per 4 clocks, which
is the highest input rate the block supports. There is no other
backpressure, and a source that cannot wait (an ADC) must not exceed this
rate.

2.3 Byte output
---------------

The output is AXI4-Stream with ``m_axis_tdata[7:0]``, ``m_axis_tuser`` and
``m_axis_tlast``. The first decided bit in time is placed in bit 7 of each
byte. ``m_axis_tuser`` is high on the first byte of a frame and
``m_axis_tlast`` on its last. Once ``m_axis_tvalid`` is high it stays high,
with its data unchanged, until the byte is taken, and this also holds
through the soft reset. Every frame that has started ends with a byte
carrying ``m_axis_tlast``, including a frame cut short by an output
overflow, a loss of lock, a commit or the soft reset. A complete frame
holds FRAME_LEN / 8 bytes, counted from the first bit of its sync pattern.

The output FIFO holds 256 bytes. When it is full, the frame being written
is closed with ``m_axis_tlast`` on the byte already held, the rest of that
frame is dropped and counted (section 7), and output resumes at the next
frame start that finds at least two free entries. A frame whose first byte
finds fewer than two free entries is dropped whole. Its bytes count in
CNT_DROP_BYTES, and it does not count in CNT_TRUNC, because no byte of it
was output.

STATUS.OVERFLOW is set in the cycle after the first byte is dropped for
lack of FIFO space, and IRQ_STATUS.OVERFLOW is set with it. It is cleared
when a frame is admitted to the FIFO, when a frame is cut (a loss of lock,
a commit, a restart or the soft reset), and when the packer holds no frame
while frame sync is in SEARCH or CHECK. In LOCK and FLYWHEEL it therefore
stays set through a stall of the output until a frame is admitted. A frame
refused while it is set does not set the interrupt again.

2.4 APB4
--------

The APB4 port follows the AMBA APB protocol specification (issue C). The
address is a 12-bit byte address of a 32-bit word. ``paddr[1:0]`` are
ignored, so an access acts on the word that contains its address. Every
transfer completes with zero wait states: ``pready`` is high in the first
cycle of the access phase. There are two exceptions, the first transfer
after the chip reset (section 3) and a CAP_DATA read that the capture
memory serves, which has exactly two wait states (section 10.3).
``pready``, ``pslverr`` and ``prdata`` are driven from flops loaded at the
end of the setup phase, or for a served CAP_DATA read at the end of the
second cycle of the access phase. They are low (``prdata`` zero) outside
the access phase of a transfer and in its wait states.

A read returns the value the register holds in the setup phase, that is,
before any event of the setup cycle takes effect. A write takes effect at
the end of cycle A, so its new value is seen from cycle A+1, and a read
whose setup phase is cycle A+1 returns it.

``pslverr`` is asserted, and the transfer has no side effect, for any
access to an unmapped address and for a write to a read-only register. An
erroneous read returns zero. ``pprot`` is ignored. ``pstrb`` is honoured
on every writable register, including the W1C, W1S and write-only ones. A
byte lane whose strobe is low is left unchanged, and a write to a writable
register with all strobes low changes nothing and completes without error.
Such a write also sends none of the pulses of sections 9 and 10.

2.5 Interrupt
-------------

``irq`` is a flop output. It is high in the cycle after any bit of
IRQ_STATUS and the same bit of IRQ_ENABLE are both set, and it falls in the
cycle after the last such pair is cleared (section 8).

3. Resets
=========

The chip reset ``rst_n`` is asserted asynchronously and released through a
synchronizer of two flops. The internal logic leaves reset at the second
rising edge of ``clk`` after ``rst_n`` rises. It clears every register,
counter and state of the block. One synchronizer takes ``rst_n``, and the
datapath reset is a flop beside the output stage, fed from the first stage
and the soft reset, so a release of ``rst_n`` close to a clock edge
resolves once for both.

The datapath soft reset is CTRL.SOFT_RST. While it is set, every unit is
held in reset except the registers, whose configuration, status and
counters persist, and except the read side of the output FIFO
and the AXI4-Stream output stage. Those keep draining what the FIFO holds,
and a frame left open is closed with ``m_axis_tlast``. If SOFT_RST is set
in cycle A, the datapath is in reset from cycle A+2. If it is cleared in
cycle A, the datapath leaves reset in cycle A+3. STATUS.SOFT_RST shows
whether the datapath is in reset.

The behaviour of each port during the resets is listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Port
     - During ``rst_n``
     - During the soft reset
   * - ``s_axis_tready``
     - Low
     - Low
   * - ``m_axis_tvalid``
     - Low
     - Drains the FIFO, then low
   * - ``pready``
     - Low, no transfer is answered
     - Normal, all registers accessible
   * - ``irq``
     - Low
     - Normal

No port accepts a transfer while the logic behind it is in reset. A
transfer whose setup phase starts at or after the edge at which the chip
reset is released completes with zero wait states. A transfer whose setup
phase falls before that edge waits in its access phase and completes in the
first clock after that edge. Because the chip reset is released two clocks
after ``rst_n`` rises, such a transfer sees one or two wait states.
The datapath leaves the chip reset at the same edge as the registers, so a
CAP_DATA read set up in the first cycle after that edge is served from the
capture memory with two wait states, as in any later cycle of IDLE. A
CAP_DATA read whose setup phase falls in the chip reset finds the datapath
in reset there. It completes in the first clock after the edge, with
``pslverr``, zero data and CAP_ADDR unchanged.

4. Registers
============

4.1 Access types
----------------

Every register is 32 bits wide. Bits not named in a table read zero and
ignore writes. The access types are the following.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. A write returns ``pslverr`` and has no effect.
   * - RW
     - Read and write. A read returns the last value written.
   * - W1C
     - Reads the sticky bits. Writing 1 to a bit clears it, writing 0 has no
       effect.
   * - W1S
     - Writing 1 to a bit starts an action. A read returns its state.
   * - WO
     - Write only. A read returns zero without error.

Shadowed registers are RW registers whose written value stays in a shadow
copy until a commit loads it into the active copy that drives the
datapath (section 5). A read returns the shadow copy. Direct registers
drive the datapath from the cycle after the write, with no range check.

4.2 Control and status
----------------------

The control and status registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 9 17 8 12 54

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5043_4D31
     - ``[31:0]`` block identifier, "PCM1" in ASCII
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - ``[31:16]`` major, ``[15:0]`` minor
   * - 0x008
     - CTRL
     - RW
     - 0x0000_0000
     - ``[0]`` ENABLE, ``[1]`` SOFT_RST, ``[2]`` ACQ_RESTART (reads 0)
   * - 0x00C
     - COMMIT
     - W1S
     - 0x0000_0000
     - ``[0]`` COMMIT, reads 1 while a commit is pending
   * - 0x010
     - STATUS
     - RO
     - see below
     - Live state of the datapath
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - ``[11:0]`` sticky interrupt events (section 8)
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - ``[11:0]`` enable of the IRQ_STATUS bit of the same position
   * - 0x01C
     - COMMIT_TIMEOUT
     - RW
     - 0x0001_0000
     - ``[31:0]`` commit timeout in clocks, 0 acts as 1 (section 5)

CTRL.ENABLE starts acquisition, and clearing it returns the acquisition
controller to IDLE. Writing 1 to CTRL.ACQ_RESTART restarts acquisition
with a one-clock pulse in cycle A+1, and the bit itself is not stored.

The fields of STATUS are listed below. They are read live.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Meaning
   * - ``[2:0]``
     - ACQ_STATE
     - Acquisition state: 0 IDLE, 1 SEARCH, 2 FINE, 3 PLL, 4 VERIFY,
       5 TRACK, 6 LOST, 7 STEP (section 11.3)
   * - ``[3]``
     - CAR_LOCK
     - Carrier lock detector
   * - ``[4]``
     - TIM_LOCK
     - Timing lock detector
   * - ``[5]``
     - TRL_LOCK
     - Trellis lock detector
   * - ``[7:6]``
     - FRM_STATE
     - Frame state: 0 SEARCH, 1 CHECK, 2 LOCK, 3 FLYWHEEL
   * - ``[8]``
     - HYP_SEL
     - Selected index-phase hypothesis
   * - ``[9]``
     - COMMIT_PEND
     - A commit is pending (same as COMMIT)
   * - ``[10]``
     - SOFT_RST
     - The datapath is in reset
   * - ``[11]``
     - OVERFLOW
     - Output FIFO overflow flag of the frame synchronizer
   * - ``[12]``
     - BLANKING
     - The impulse blanker is blanking
   * - ``[13]``
     - PN_SYNC
     - The PN tester is in sync (section 9)
   * - ``[15:14]``
     - CAP_STATE
     - Capture state: 0 IDLE, 1 ARMED, 2 TRIGGERED, 3 DONE (section 10)
   * - ``[16]``
     - EBN0_VALID
     - QM_EBN0 holds a valid estimate (section 9)
   * - ``[17]``
     - DC_SEL
     - The constant-modulus DC estimate is removed in place of the input
       mean (IN_DC)
   * - ``[19]``
     - FRM_HELD
     - Frame state LOCK or FLYWHEEL while its frames are held back: before
       the lock is released for delivery, or before a sync check has
       confirmed its alignment (section 11)

4.3 Shadowed configuration
--------------------------

The shadowed registers are listed below. Each stores the written bits of
its fields. The value loaded into the active copy is the written value
clamped into its range as the table states, so the datapath never sees an
out-of-range value, while a read still returns the value as written.

.. list-table::
   :header-rows: 1
   :widths: 9 15 12 64

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x040
     - RATE
     - 0x0000_0001
     - ``[6:0]`` CIC decimation factor 1 to 64 (0 acts as 1, above 64 acts
       as 64). ``[9:8]`` half-band mode: 0 bypass, 1 filter and decimate by
       2, 2 filter at the input rate, 3 acts as 0.
   * - 0x044
     - FARROW_STEP
     - 0x5000_0000
     - ``[31:0]`` nominal Farrow step, unsigned Q2.30 input samples per
       output sample (0x5000_0000 is 1.25, from 5 to 4 samples per
       symbol). Not clamped. Set R and the half-band mode so that the
       Farrow input F is 4 to 8 samples per symbol, with the half-band in
       filter mode when F exceeds 5, and FARROW_STEP = 2^30 · F / 4. The
       DC estimator shift of IN_DC is set with the rate.
   * - 0x048
     - INDEX
     - 0x0000_0000
     - ``[1:0]`` index pair: 0 {4/16, 5/16}, 1 {5/16, 6/16}, 2 {9/16, 10/16},
       3 acts as 0.
   * - 0x04C
     - BIT_MAP
     - 0x0000_00E4
     - ``[2U+1:2U]`` dibit sent for symbol index U (alpha = 2U - 3), first
       bit in the upper position. Not clamped.
   * - 0x050
     - SYNC_PAT_LO
     - 0xFE6B_2840
     - ``[31:0]`` bits 31 to 0 of the sync pattern
   * - 0x054
     - SYNC_PAT_HI
     - 0x0000_0000
     - ``[31:0]`` bits 63 to 32 of the sync pattern
   * - 0x058
     - SYNC_CFG
     - 0x0302_0220
     - ``[6:0]`` sync length 16 to 64 bits (below 16 acts as 16, above 64
       as 64). ``[13:8]`` tolerated bit errors. ``[19:16]`` syncs checked
       before LOCK (0 enters LOCK on the first match, but no frame is
       delivered before a sync check at its position matches, section
       11.1). ``[27:24]`` missed syncs tolerated in FLYWHEEL, once a sync
       check has confirmed the alignment (section 11.1). A write can
       be refused by the frame length rule below.
   * - 0x05C
     - FRAME_LEN
     - 0x0000_0400
     - ``[15:0]`` bits from one sync start to the next. Bits ``[2:0]`` act
       as 0, and a value below 64 acts as 64. A write can be refused by
       the frame length rule below.
   * - 0x060
     - TRELLIS
     - 0x0000_0240
     - ``[6:0]`` traceback depth 32 to 96 (below 32 acts as 32, above 96 as
       96). ``[10:8]`` tentative decision depth 1 to 4 (0 acts as 1, above
       4 as 4).

The sync pattern occupies the low SYNC_LEN bits of {SYNC_PAT_HI,
SYNC_PAT_LO}, and its first bit in time is the most significant of them.
The default is the 32-bit pattern 0xFE6B2840 with 2 tolerated errors, 2
checks and 3 flywheel misses.

The frame length rule requires a frame at least 40 bits longer than its
sync pattern. With F the frame length and L the sync length as they take
effect (F with bits ``[2:0]`` cleared and at least 64, L within 16 to 64),
the shadow copies always hold F >= L + 40. A write to FRAME_LEN or SYNC_CFG that would break
this, judged on the value the write leaves in the shadow after its byte
strobes, returns ``pslverr`` and leaves the whole register unchanged,
other fields included. Since a commit loads both shadows together, the
datapath never sees a shorter frame. The reset values (F = 1,024, L = 32)
meet the rule. Every frame of 104 bits or more is accepted with every sync
length, and with a sync length of 24 bits or less every frame length is
accepted.

When both registers change, the order of the writes decides whether one
is refused, as listed below for a change from (L1, F1) to (L2, F2), where
both pairs meet the rule.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Change
     - SYNC_CFG written first
     - FRAME_LEN written first
   * - L2 <= L1
     - Both writes are accepted
     - Accepted when F2 >= L1 + 40, else the FRAME_LEN write is refused
       and the SYNC_CFG write is accepted
   * - L2 > L1
     - Accepted when F1 >= L2 + 40, else the SYNC_CFG write is refused
       and the FRAME_LEN write is accepted
     - Both writes are accepted

A host that writes SYNC_CFG first when the pattern gets shorter or stays
the same, and FRAME_LEN first when it gets longer, is therefore never
refused. A refused write leaves the shadow as it was, so writing the
refused register again after the other one succeeds.

4.4 Direct configuration
------------------------

The direct registers are listed below. They are RW and not clamped, and
each field reaches its unit as written. Shifts are right shifts by the
given number of bits.

.. list-table::
   :header-rows: 1
   :widths: 9 14 12 65

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x080
     - IN_DC
     - 0x0000_010C
     - ``[4:0]`` DC estimator shift S (20 to 31 act as 19), ``[8]`` DC
       removal enable. Each
       rail has two estimates of the converter offset, an input mean with
       a time constant of 2^S input samples and a constant-modulus
       estimate with a time constant of 2^(S−1) to 2^S samples (S of 0 to
       4 acting as 5 for it), about 0.81 times 2^S at the reset AGC
       reference, halved for 2^(S−1) samples after the first 256 samples
       after reset or after DC removal was off (a lower S written in that
       time ends it at the next sample). The input mean is removed
       while the two differ by no more than 1/8 of the rms level after
       the gain (signal and noise), and the constant-modulus estimate
       while they differ by more (STATUS.DC_SEL). The input mean follows
       a spectral line of the signal at zero frequency as well as an
       offset, and the constant-modulus estimate follows such a line only
       in part, at most 0.002 of its envelope at 30 dB Eb/N0 by the start
       of PLL at the top rate. Both estimates and the selection follow
       the input in IDLE, SEARCH and FINE and are held from PLL to LOST,
       so a DC offset that changes after acquisition is not removed until
       the next acquisition, and a line of the payload that was followed
       before PLL stays in the held estimate for the whole lock.
       Software sets the shift with the rate and writes it before the
       commit of RATE and FARROW_STEP: min(max(12 + round(log2(F_in / 5)),
       12), 19) for F_in input samples per symbol, so 12 at 5, 13 at 7.9,
       14 at 16, 18 at 288 and 19 at 640, which keeps the input mean's
       time constant between 580 and 1,160 symbols (section 3 of the
       resampler chapter). A write takes
       effect at once. A change of the shift does not move the estimates.
       With DC removal off both estimates are 0 from the next input
       sample and the selection is the input mean, held or not, and DC
       removal turned on while they are held leaves them at 0 until the
       hold ends.
   * - 0x084
     - IN_AGC
     - 0x0166_2000
     - ``[15:0]`` AGC reference level, ``[19:16]`` attack shift,
       ``[23:20]`` decay shift, ``[24]`` AGC enable
   * - 0x088
     - IN_IMP
     - 0x0140_0430
     - ``[7:0]`` impulse threshold as a multiple of the AGC reference,
       unsigned Q4.4, ``[15:8]`` hold after a detection (samples),
       ``[23:16]`` longest blanking run before a level step is assumed
       (samples), ``[24]`` impulse blanking enable
   * - 0x08C
     - IN_LOCKOUT
     - 0x0000_0400
     - ``[15:0]`` detection lockout after a level step (samples)
   * - 0x090
     - NCO_FLL
     - 0x0000_000C
     - ``[4:0]`` FLL gain, as a right shift of the discriminator into the
       NCO frequency integrator, ``[8]`` FLL enable
   * - 0x094
     - PLL_ACQ
     - 0x0000_0902
     - ``[4:0]`` PLL proportional shift, ``[12:8]`` PLL integral shift, at
       acquisition. At a tentative depth of 3 or 4 (TRELLIS) the shifts
       are applied one and two larger, each held at 31
   * - 0x098
     - PLL_TRK
     - 0x0000_1006
     - As PLL_ACQ, in tracking. The PLL error is scaled by the learnt
       amplitude, so the reset value holds at every rate
   * - 0x09C
     - TIM_ACQ
     - 0x0000_0B03
     - ``[4:0]`` timing proportional shift, ``[12:8]`` timing integral
       shift, at acquisition
   * - 0x0A0
     - TIM_TRK
     - 0x0000_0D05
     - As TIM_ACQ, in tracking. The timing error is scaled by the
       learnt amplitude, so the reset value holds at every rate
   * - 0x0A4
     - ACQ_DWELL1
     - 0x0080_00A0
     - ``[15:0]`` coarse search dwell per symbol phase, ``[31:16]`` fine
       search dwell (symbols). Each dwell follows a guard of 8 symbols.
   * - 0x0A8
     - ACQ_DWELL2
     - 0x0100_0100
     - ``[15:0]`` PLL dwell, ``[31:16]`` verify window (symbols)
   * - 0x0AC
     - ACQ_LOST
     - 0x0040_05DC
     - ``[15:0]`` LOST timeout before SEARCH, ``[31:16]`` LOST retry
       window (symbols)
   * - 0x0B0
     - LOCK_WIN
     - 0x0000_0666
     - ``[3:0]`` carrier, ``[7:4]`` timing, ``[11:8]`` trellis lock
       detector window, as log2 of symbols
   * - 0x0B4
     - LOCK_CAR
     - 0x1000_2000
     - ``[15:0]`` carrier lock threshold, ``[31:16]`` unlock threshold
   * - 0x0B8
     - LOCK_TIM
     - 0x4000_3000
     - As LOCK_CAR, timing
   * - 0x0BC
     - LOCK_TRL
     - 0x1000_2000
     - As LOCK_CAR, trellis
   * - 0x0C0
     - RESOLVER
     - 0x4000_0040
     - ``[15:0]`` hypothesis resolver window (symbols), ``[31:16]`` margin
       needed to switch hypothesis
   * - 0x0C4
     - FLL_SETTLE
     - 0x0000_0020
     - ``[15:0]`` FLL settle time after the fine search, symbols
   * - 0x0C8
     - ACQ_GRID
     - 0x0042_0189
     - ``[15:0]`` coarse search step, ``[31:16]`` fine search step, 2^-16
       cycle per symbol
   * - 0x0CC
     - ACQ_SIDE
     - 0x0000_0106
     - ``[15:0]`` offset of the verify side trellises, 2^-16 cycle per
       symbol
   * - 0x0D0
     - ACQ_VERIFY0
     - 0x0140_0140
     - ``[15:0]`` verify peak threshold, ``[31:16]`` verify resolver
       threshold, branch-metric LSBs at the pair's reference amplitude,
       used while index pair 0 is active. Both are scaled to the measured
       signal amplitude, learnt in TRACK for the loss statistic and
       clamped to a floor set by the input ratio for the verify windows
       (pcpm_sync timing loop, lock and acquisition, section 4.9)
   * - 0x0D4
     - ACQ_VERIFY1
     - 0x0180_0200
     - As ACQ_VERIFY0, index pair 1
   * - 0x0D8
     - ACQ_VERIFY2
     - 0x0300_0300
     - As ACQ_VERIFY0, index pair 2
   * - 0x0DC
     - ACQ_HOLD
     - 0x0000_010A
     - ``[3:0]`` loss level, in sixteenths of the sum of the active pair's
       scaled verify thresholds, ``[8]`` loss statistic enable. The statistic is
       specified in pcpm_sync timing loop, lock and acquisition, section
       4.5, and its rates are given in section 12
   * - 0x0E0
     - IN_CLIP
     - 0x0000_0103
     - ``[7:0]`` clipped-run length, the count of consecutive samples with
       both I and Q at full scale that starts a blanking run (0 starts
       none), ``[8]`` clipped-run detection enable. Detection also needs
       IN_IMP ``[24]``, and clipped runs share the hold, longest run and lockout of IN_IMP and
       IN_LOCKOUT and count as impulse runs. The rules are in pcpm_in
       sample input and conditioning, section 4.3
   * - 0x0F0
     - TIM_INFO
     - 0x0000_1321
     - ``[0]`` information gate enable, ``[6:4]`` run setting, ``[10:8]``
       reference shift k of the timing detector, ``[12]`` timing step
       enable. The timing error of a
       strobe is dropped while the decided symbols have repeated with a
       period of one or two for that many strobes, and the detector's
       phase reference averages the on-time correlations over about 2^k
       symbols. The rules are in pcpm_sync timing loop, lock and
       acquisition, sections 3.1 and 3.2. The timing step is described
       in section 11.3, and a link without sync patterns clears it

4.5 Measurements
----------------

The measurement registers are read only and read live. While the datapath
is in reset they return the reset values of their sources. These are zero
except for AGC_GAIN, which reads 0x0000_1000 (a gain of 1.0).

.. list-table::
   :header-rows: 1
   :widths: 9 14 77

   * - Address
     - Name
     - Fields
   * - 0x100
     - NCO_FREQ
     - ``[31:0]`` carrier NCO frequency word, signed, cycles per resampler
       sample times 2^32, positive for a positive carrier offset
   * - 0x104
     - AGC_GAIN
     - ``[15:0]`` AGC gain, unsigned Q4.12
   * - 0x108
     - TIMING_INT
     - ``[31:0]`` timing loop integrator, signed, Farrow step LSBs,
       added to FARROW_STEP, negative for a transmitter clock that runs
       fast
   * - 0x10C
     - RES_MARGIN
     - ``[23:0]`` last hypothesis resolver margin, signed, positive when
       hypothesis B is ahead. ``[31]`` last winner (0 A, 1 B), 1 when
       ``[23:0]`` is positive.
   * - 0x110
     - DC_EST
     - ``[15:0]`` DC estimate of I, ``[31:16]`` DC estimate of Q, signed,
       in the scale of the 16-bit left-justified input. This is the
       estimate that is removed, the input mean or the constant-modulus
       estimate as STATUS.DC_SEL shows.

4.6 Event counters
------------------

The counter registers are listed below. CNT_CTRL is write only and every
other counter register is read only.

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 65

   * - Address
     - Name
     - Access
     - Fields
   * - 0x140
     - CNT_CTRL
     - WO
     - ``[0]`` SNAPSHOT, ``[1]`` CLEAR (section 7)
   * - 0x144
     - CNT_IMPULSE
     - RO
     - Impulse runs detected, by level or by a clipped run
   * - 0x148
     - CNT_BLANKED
     - RO
     - Input samples blanked
   * - 0x14C
     - CNT_DROP_BYTES
     - RO
     - Bytes dropped at the full output FIFO
   * - 0x150
     - CNT_TRUNC
     - RO
     - Frames closed with ``m_axis_tlast`` before their last byte, at the
       full output FIFO or by a cut (loss of lock, commit, restart, soft
       reset)
   * - 0x154
     - CNT_FRAMES
     - RO
     - Complete frames written to the output FIFO
   * - 0x158
     - CNT_LOSS
     - RO
     - Losses of lock (entries into LOST)
   * - 0x15C
     - CNT_MF_OVERRUN
     - RO
     - Matched-filter input buffer overruns
   * - 0x160
     - CNT_SYNC_ERR
     - RO
     - Sync checks in LOCK or FLYWHEEL at which the pattern differs in at
       least one bit, a missed check included. Checks in CHECK are not
       counted


4.7 Quality monitor
-------------------

The quality monitor registers are listed below. Their behaviour is
specified in section 9.

.. list-table::
   :header-rows: 1
   :widths: 9 14 8 12 57

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - QM_CFG
     - RW
     - 0x0000_000C
     - ``[4:0]`` Eb/N0 window K, as log2 of symbols, 8 to 16 (below 8
       acts as 8, above 16 as 16)
   * - 0x204
     - QM_EBN0
     - RO
     - 0x0000_0000
     - ``[15:0]`` Eb/N0 estimate in dB, signed Q8.8, ``[31]`` VALID
   * - 0x210
     - PN_CFG
     - RW
     - 0x0020_000F
     - ``[4:0]`` LFSR length 2 to 31 (below 2 acts as 2), ``[8]`` invert
       the expected bits, ``[9]`` PN tester enable, ``[23:16]`` consecutive
       matching bits needed for sync (0 acts as 1)
   * - 0x214
     - PN_TAPS
     - RW
     - 0x0000_6000
     - ``[30:0]`` feedback taps, bit i set for stage i+1 (the reset value
       is x^15 + x^14 + 1)
   * - 0x218
     - PN_LOSS
     - RW
     - 0x0040_0400
     - ``[15:0]`` loss window in bits, ``[31:16]`` errors in one window
       above which sync is lost
   * - 0x21C
     - PN_CTRL
     - WO
     - 0x0000_0000
     - ``[0]`` CLEAR the bit, error and sync-loss counters, ``[1]``
       RESYNC
   * - 0x220
     - PN_STATUS
     - RO
     - 0x0000_0000
     - ``[0]`` SYNC
   * - 0x224
     - PN_BITS_LO
     - RO
     - 0x0000_0000
     - ``[31:0]`` bits compared, low word. A read also takes the PN
       snapshot (section 9)
   * - 0x228
     - PN_BITS_HI
     - RO
     - 0x0000_0000
     - ``[15:0]`` bits compared, high bits of the snapshot
   * - 0x22C
     - PN_ERRS_LO
     - RO
     - 0x0000_0000
     - ``[31:0]`` bit errors, low word of the snapshot
   * - 0x230
     - PN_ERRS_HI
     - RO
     - 0x0000_0000
     - ``[15:0]`` bit errors, high bits of the snapshot
   * - 0x234
     - PN_SYNC_LOSS
     - RO
     - 0x0000_0000
     - ``[31:0]`` losses of PN sync, from the snapshot

QM_CFG and PN_CFG read back as written. The clamps of the table apply to
the values that the quality monitor uses, from cycle A+1 of the write.

4.8 Capture memory
------------------

The capture registers are listed below. Their behaviour is specified in
section 10.

.. list-table::
   :header-rows: 1
   :widths: 9 14 8 12 57

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x240
     - CAP_CFG
     - RW
     - 0x0800_0000
     - ``[3:0]`` tap, ``[10:8]`` trigger, ``[28:16]`` post-trigger words
       0 to 4,096 (above 4,096 acts as 4,096)
   * - 0x244
     - CAP_CTRL
     - WO
     - 0x0000_0000
     - ``[0]`` ARM, ``[1]`` TRIGGER (software trigger), ``[2]`` STOP
   * - 0x248
     - CAP_STATUS
     - RO
     - 0x0000_0000
     - ``[1:0]`` state, ``[4]`` WRAPPED, ``[27:16]`` address of the oldest
       word
   * - 0x24C
     - CAP_TRIG_ADDR
     - RO
     - 0x0000_0000
     - ``[11:0]`` address of the word written at the trigger
   * - 0x250
     - CAP_ADDR
     - RW
     - 0x0000_0000
     - ``[11:0]`` read address, incremented modulo 4,096 by each CAP_DATA
       read that completes without error
   * - 0x254
     - CAP_DATA
     - RO
     - 0x0000_0000
     - ``[31:0]`` the word at CAP_ADDR, read with wait states (section 10)

4.9 Unmapped addresses
----------------------

Every address not listed in section 4 is unmapped. An access to it returns
``pslverr`` and, for a read, zero.

5. Shadow registers and commit
==============================

A write to a shadowed register (section 4.3) changes only its shadow copy.
Writing 1 to COMMIT bit 0 in cycle A arms a commit, and COMMIT and
STATUS.COMMIT_PEND read 1 from cycle A+1 until the commit takes effect.

An armed commit is carried out at the end of the first cycle L, from
cycle A+1 on, in which any of the following holds:

* the resampler marks a symbol boundary (the first sample of a symbol at
  4 samples per symbol),
* the datapath is in soft reset,
* the acquisition controller is in IDLE,
* the commit timeout expires.

At the end of cycle L every active copy is loaded from its shadow copy, as
the shadow holds it in cycle L, and the pending flag is cleared. In cycle
L+1 the datapath sees the new values together with the commit strobes, and
IRQ_STATUS.COMMIT_DONE is set. A symbol boundary in cycle A itself does not
count, so in soft reset or IDLE the commit takes effect in cycle A+2.

The resampler marks one boundary per symbol of its output. While samples
arrive without gaps the wait for a boundary is therefore about one symbol
period. The first boundary after ENABLE can come up to two symbol periods
after the write. A slip of the symbol phase in SEARCH lengthens one symbol
by a quarter symbol, and a gap in the input lengthens the wait by the gap.

The commit timeout is loaded from COMMIT_TIMEOUT at the end of cycle A and
counts the cycles from A+1 on. With COMMIT_TIMEOUT = N (0 acts as 1), it
expires in cycle A+N, so the commit takes effect no later than cycle
A+N+1, whether or not a symbol boundary has come. This keeps a host that
stops the sample source to change the rate from waiting on a boundary that
will not come. A change of COMMIT_TIMEOUT while a commit is pending applies
to the next commit.

Every commit sends one strobe to every unit, and further strobes depending
on what changed. A group counts as changed when the value that takes
effect (after clamping) differs from the active value before the commit.
The strobes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Strobe
     - Sent when
   * - Commit
     - Every commit
   * - Acquisition commit
     - RATE, FARROW_STEP or INDEX changed. Acquisition restarts.
   * - Frame commit
     - BIT_MAP, SYNC_PAT_LO, SYNC_PAT_HI, SYNC_CFG or FRAME_LEN changed.
       Frame search restarts.
   * - Trellis commit
     - TRELLIS changed. Traceback and frame search restart.

6. Collisions
=============

The outcome of every case where two requests meet on one register or
resource is listed below. Cycle L is the commit cycle of section 5.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Write to a shadowed register while a commit is pending, completed
       before cycle L
     - The value written is loaded by the commit.
   * - Write to a shadowed register in cycle L
     - The commit loads the shadow value from before the write. The new
       value stays in the shadow copy for the next commit.
   * - Second COMMIT write while a commit is pending, up to and including
       cycle L
     - Absorbed. One load takes place, and the timeout is not restarted.
   * - COMMIT written while the datapath is in soft reset or the
       acquisition controller is in IDLE
     - Takes effect in cycle A+2.
   * - COMMIT and SOFT_RST
     - They are at different addresses and cannot meet in one write. A
       commit armed just after SOFT_RST is set finds the datapath in reset
       and takes effect in cycle A+2. A commit pending when SOFT_RST is
       set takes effect no later than the cycle after the datapath enters
       reset. The units see the strobes while in reset and ignore them.
   * - Chip reset while a commit is pending
     - The commit is dropped, and every register returns to its reset
       value.
   * - ENABLE, SOFT_RST and ACQ_RESTART in one CTRL write
     - All take effect at the end of cycle A. With SOFT_RST set the
       acquisition restart has no effect.
   * - Event and W1C clear of the same IRQ_STATUS bit in one cycle
     - The event wins and the bit stays set.
   * - Interrupt enabled in cycle A after its status bit is set
     - ``irq`` rises in cycle A+2.
   * - Counter read while it increments
     - Counters are only read through their snapshots (section 7), so a
       read never sees a counter change.
   * - Event in the cycle of a snapshot
     - It counts after the snapshot: it is in the live counter, not in the
       snapshot.
   * - Event in the cycle of a clear
     - It counts after the clear: the live counter becomes 1.
   * - SNAPSHOT and CLEAR in one write
     - Snapshot first, then clear. No event is lost or counted twice.
   * - Read of a register in the cycle an event changes it
     - The read returns the value of the setup cycle, before the event.
   * - PN bit counted in the setup cycle of a PN_BITS_LO read
     - It counts after the snapshot. The read returns the low word from
       before it.
   * - PN_BITS_LO read whose setup phase is cycle A+1 of a PN_CTRL.CLEAR
       write
     - The snapshot and the read take the counts from before the clear.
   * - CLEAR and RESYNC in one PN_CTRL write
     - Both act in cycle A+1. No sync loss is counted.
   * - Write to QM_CFG, PN_CFG, PN_TAPS or PN_LOSS with every strobe low
     - Nothing changes, no Eb/N0 window is cut and the PN tester stays in
       its state.
   * - Quality monitor or capture event and W1C clear of its IRQ_STATUS bit
       in one cycle
     - The event wins and the bit stays set, as for every other source.
   * - CAP_DATA read while CTRL.SOFT_RST is set, or in the cycles before
       the datapath has left reset
     - Refused with ``pslverr`` and no wait state, CAP_ADDR unchanged
       (section 10.3).

7. Counters
===========

There are eight event counters, one per event source, listed in section
4.6. Each is 32 bits wide and unsigned, counts one per event, and
saturates at 0xFFFF_FFFF. Counters persist through the soft reset and are
cleared only by the chip reset and CNT_CTRL.CLEAR.

Each counter has a live value, which counts, and a snapshot, which is what
its register reads. Writing 1 to CNT_CTRL.SNAPSHOT in cycle A copies all
eight live values, as they stand at the start of cycle A, into the
snapshots at the end of cycle A, so the snapshots form one consistent set.
Writing 1 to CNT_CTRL.CLEAR zeroes all eight live values at the end of
cycle A, and an event of cycle A is counted after the clear. The snapshots
are not cleared. Snapshots reset to zero.

8. Interrupts
=============

IRQ_STATUS holds one sticky bit per event source, set by the event and
cleared by writing 1 (W1C). ``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE,
registered once, and is a level. The sources are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Name
     - Set when
   * - 0
     - LOCK
     - The acquisition controller enters TRACK
   * - 1
     - LOST
     - The acquisition controller declares loss of lock (enters LOST)
   * - 2
     - FRAME_LOCK
     - The frame synchronizer enters LOCK
   * - 3
     - FRAME_LOSS
     - The frame synchronizer leaves LOCK or FLYWHEEL for SEARCH
   * - 4
     - OVERFLOW
     - The output FIFO drops its first byte for lack of space (section
       2.3)
   * - 5
     - IMPULSE
     - An impulse run is detected at the input
   * - 6
     - MF_OVERRUN
     - The matched-filter input buffer overruns
   * - 7
     - COMMIT_DONE
     - A commit takes effect (cycle L+1)
   * - 8
     - PN_SYNC
     - The PN tester enters sync
   * - 9
     - PN_LOSS
     - The PN tester loses sync
   * - 10
     - CAP_DONE
     - The capture enters DONE
   * - 11
     - EBN0
     - QM_EBN0 is updated with a valid estimate

CAP_DONE, PN_SYNC, LOCK and FRAME_LOCK are set one cycle after CAP_STATUS,
PN_STATUS or STATUS shows the new state: a read set up in the first cycle
that shows the state reads the bit 0, and a read set up in the next cycle
reads it 1. A W1C of the bit with its access in that first cycle meets the
event, which wins.

9. Quality monitor
==================

The quality monitor is part of the datapath. The soft reset clears its
state, its estimate and its PN counters and snapshots. Its configuration
registers are in the register block and persist.

9.1 Eb/N0 estimate
------------------

The estimator uses Y_on of every decided symbol while the acquisition
controller is in TRACK. A window of 2^K symbols, K from QM_CFG, starts with
the first decided symbol in TRACK and restarts at the end of each window.
At the end of a window QM_EBN0 is loaded with the estimate, VALID is set
and IRQ_STATUS.EBN0 is set. A window that is cut by a change of state, a
commit or a write to QM_CFG is discarded. VALID and STATUS.EBN0_VALID are
cleared in the cycle after the controller leaves TRACK, and the value field
then keeps the last estimate. The soft reset clears both to zero. The
estimate does not depend on the input level or the AGC gain. With a window
of 2^10 symbols or more it is within 1 dB of the channel's Eb/N0 wherever
the bit error rate of the floating-point detector lies between 1e-2 and
1e-6. Shorter windows give a faster but noisier estimate. Over the same
span the estimate of a single window of 2^8 or 2^9 symbols is within 2.5 dB
of the channel's Eb/N0. This is the largest mean error plus three standard
deviations of the error of one 2^8-symbol window in the reference model,
2.47 dB for {9/16,10/16} at the low end of its span (``make analysis``).
Its statistics and the correction for the decision-directed bias are given
in the quality monitor chapter of the microarchitecture.

9.2 PN tester
-------------

The PN tester compares the decided bits, after the dibit map and in their
order on the output stream, with a pseudo-random sequence g(n) that obeys

    g(n) = XOR over every tap bit i set in PN_TAPS, with i < length, of
    g(n - i - 1)

and the received bit r(n) is expected to be g(n) XOR PN_CFG.INVERT. The
tester works on every decided bit while PN_CFG.ENABLE is set, whatever the
acquisition and frame states, and clearing ENABLE returns it to search
with its counters held.

In search the expected bit is formed from the received bits, so the tester
synchronizes by itself. Each search first takes as many received bits as
the LFSR length (PN_CFG length, below 2 acts as 2) without comparing them,
so that every expected bit it compares is formed from bits received in
that search. After them a bit that matches increments a run count and a
bit that does not clears it. When the run count reaches the PN_CFG sync
count the tester enters sync, PN_STATUS.SYNC and STATUS.PN_SYNC are set
and IRQ_STATUS.PN_SYNC is set one cycle later (section 8). In sync the
generator runs free from its own state, so every channel bit error is
counted exactly once. Each bit in sync
increments the bit counter, and each mismatch the error counter. Bits
during search are not counted.

In sync, the bits are grouped in windows of PN_LOSS window bits, starting
at the entry into sync. When the errors in one window exceed the PN_LOSS
threshold, the tester returns to search at the end of that window, the
sync-loss counter increments and IRQ_STATUS.PN_LOSS is set. Writing 1 to
PN_CTRL.RESYNC returns the tester to search at once without counting a
loss.

The bit and error counters are 48 bits wide and the sync-loss counter 32
bits, all unsigned and saturating. A read of PN_BITS_LO returns the low
word of the live bit counter as it stands in the setup cycle and copies
all three live counters, at the same instant, into the snapshot that
PN_BITS_HI, PN_ERRS_LO, PN_ERRS_HI and PN_SYNC_LOSS return. A bit counted
in the cycle of that copy counts after it. PN_CTRL acts through one-clock pulses in
cycle A+1. Writing 1 to PN_CTRL.CLEAR zeroes the live counters at the end
of cycle A+1, and a bit of cycle A+1 is counted after the clear. The
snapshot is not cleared. A write to QM_CFG, PN_CFG, PN_TAPS or PN_LOSS
takes effect from cycle A+1, and one to PN_CFG, PN_TAPS or PN_LOSS also
returns the tester to search without counting a loss. PN_STATUS.SYNC reads
0 from a read set up in cycle A+2 of such a write.

10. Capture memory
==================

The capture memory holds 4,096 words of 32 bits. It is part of the
datapath, so the soft reset returns it to IDLE, while CAP_CFG and CAP_ADDR
are in the register block and persist. The memory contents are not
cleared by either reset.

10.1 Taps
---------

CAP_CFG.TAP selects the word written on each strobe of the tap. The taps
are listed below. Taps 7 to 15 have no strobe, so nothing is written.

.. list-table::
   :header-rows: 1
   :widths: 8 14 40 38

   * - Tap
     - Name
     - Word
     - Strobe
   * - 0
     - INPUT
     - ``[15:0]`` I, ``[31:16]`` Q after DC removal, AGC and blanking. A
       blanked sample reads zero
     - each conditioned input sample
   * - 1
     - RSMP
     - ``[15:0]`` I, ``[31:16]`` Q of the resampler output
     - each resampler output sample
   * - 2
     - DEROT
     - ``[15:0]`` I, ``[31:16]`` Q of the derotated sample
     - each derotated sample
   * - 3
     - YON
     - ``[15:0]`` Re Y_on, ``[31:16]`` Im Y_on, each the 16 upper bits of
       the 18-bit value
     - each decided symbol
   * - 4
     - LOOP_ERR
     - ``[15:0]`` carrier phase error, bits ``[17:2]`` of Im Y_on,
       ``[31:16]`` timing error, bits ``[18:3]`` of the 19-bit difference
       Re Y_l - Re Y_e
     - each decided symbol
   * - 5
     - NCO_FREQ
     - ``[31:0]`` NCO frequency word, as NCO_FREQ
     - each decided symbol
   * - 6
     - SYMBOLS
     - ``[1:0]`` decoded symbol index, ``[4:2]`` acquisition state,
       ``[5]`` selected hypothesis, ``[7:6]`` frame state, ``[31:8]``
       count of symbols decoded before this one since the datapath left
       reset, modulo 2^24
     - each decoded symbol

10.2 States and trigger
-----------------------

The capture states are IDLE, ARMED, TRIGGERED and DONE. CAP_CTRL acts
through one-clock pulses in cycle A+1, so each of its actions takes effect
at the end of cycle A+1. Writing 1 to
CAP_CTRL.ARM in IDLE or DONE clears WRAPPED, sets the write address to 0
and enters ARMED. In ARMED and TRIGGERED each strobe of the tap writes one
word at the write address, which then increments modulo 4,096, and
WRAPPED is set when it wraps.

CAP_CFG.TRIG selects the hardware trigger: 0 software only, 1 entry into
TRACK, 2 entry into LOST, 3 frame lock, 4 an impulse run detected, 5 to 7
software only. Writing 1 to CAP_CTRL.TRIGGER triggers whatever the
selection. A trigger in ARMED latches the post-trigger count from CAP_CFG,
records the write address in CAP_TRIG_ADDR and enters TRIGGERED. The word
written at that address, by the first strobe at or after the trigger, is
the first of the post-trigger words. With trigger 1 or 3, the word at
CAP_TRIG_ADDR on the SYMBOLS tap is the first that shows TRACK or frame
LOCK. After exactly that many post-trigger words the capture enters DONE,
and IRQ_STATUS.CAP_DONE is set one cycle later (section 8). With a count
of 0 it enters DONE in the cycle after the trigger, and no word is written
at CAP_TRIG_ADDR. Writing 1 to CAP_CTRL.STOP in ARMED or TRIGGERED enters
DONE at once: after a STOP written in cycle A, CAP_STATUS reads DONE from
a read set up in A+2 and IRQ_STATUS.CAP_DONE from A+3.

CAP_STATUS reports the state, WRAPPED and the address of the oldest word
held, which is the write address when WRAPPED is set and 0 otherwise.

10.3 Read port
--------------

The memory is read through CAP_ADDR and CAP_DATA while the capture is in
IDLE or DONE and the datapath is out of reset. Such a read of CAP_DATA
returns the word at CAP_ADDR with exactly two wait states (``pready`` is
high in the third cycle of the access phase) and increments CAP_ADDR
modulo 4,096 at the end of that cycle. A read of CAP_DATA in ARMED or
TRIGGERED, or while the soft reset is active, completes with zero wait
states and ``pslverr``, returns zero and leaves CAP_ADDR unchanged.
CAP_CFG and CAP_ADDR read back as written, and the post-trigger count
that the capture uses is clamped to 4,096.

The choice is made in the setup phase, from the capture state and the
datapath reset of that cycle. The soft reset counts as active from the
cycle after CTRL.SOFT_RST is written with 1 until the datapath has left
reset (STATUS.SOFT_RST reads 0). A read whose setup phase holds an ARM
pulse (cycle A+1 of a CAP_CTRL write with ARM set) is refused, because
the capture is ARMED from the end of that cycle. In IDLE and DONE only
ARM and the soft reset change the state, and neither can happen while a
read holds the bus, so a served read always finds the memory idle. Its
word is read in the first cycle of the access phase and returned in the
third.

10.4 Collisions
---------------

The outcome of every case where two requests meet in the capture is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Software and hardware trigger in one cycle
     - One trigger.
   * - TRIGGER and ARM in one write, in IDLE or DONE
     - ARM takes effect and the trigger is ignored.
   * - A trigger in IDLE, DONE or TRIGGERED
     - Ignored.
   * - ARM in ARMED or TRIGGERED
     - Ignored. The running capture goes on.
   * - STOP and a trigger in one cycle, in ARMED
     - STOP wins, the capture enters DONE and CAP_TRIG_ADDR is unchanged.
   * - Tap strobe in the cycle of the trigger
     - The word is written at CAP_TRIG_ADDR and is the first post-trigger
       word.
   * - Tap strobe in the cycle of STOP, in ARMED or TRIGGERED
     - The word is written, then the capture enters DONE.
   * - ARM and STOP in one write
     - Each acts on the state of cycle A+1. From IDLE or DONE the capture
       is armed, from ARMED or TRIGGERED it enters DONE.
   * - Write to CAP_CFG in ARMED or TRIGGERED
     - The tap and the trigger selection change at once. The post-trigger
       count of a capture already triggered does not change.
   * - Write to CAP_ADDR in the cycle a CAP_DATA read completes
     - Not possible, because the read holds the bus until it completes.
   * - CAP_DATA read whose setup phase is cycle A+1 of an ARM write
     - Refused with ``pslverr`` and no wait state, CAP_ADDR unchanged.

11. Frame synchronization
=========================

11.1 Candidates
---------------

The frame synchronizer tests every bit of the decided stream against the
sync pattern, within the tolerance of SYNC_CFG. In SEARCH the first
position that matches becomes the candidate, and the state moves to CHECK
(or to LOCK when SYNC_CFG sets no checks). In CHECK only that candidate is
tested, once per FRAME_LEN bits, and no other position is searched. A miss
in CHECK returns the state to SEARCH, which resumes with the bits after the
missed check. In LOCK and FLYWHEEL only the expected position is tested
as a check. Every other position is still compared with the pattern, and
a position that matches with fewer bit errors than every match of the
candidate so far replaces it, exactly as a new SEARCH match would
(FRAME_LOSS is raised when the state was LOCK or FLYWHEEL).

A frame is delivered only from an alignment that a sync check has
confirmed: a check at the candidate's position that matched after the
SEARCH match, in CHECK, LOCK or FLYWHEEL. With checks set, LOCK is entered
only so. Without checks, LOCK is entered on the SEARCH match alone, and
accepts no frame until a check in LOCK matches. An alignment that no check
has confirmed gets no flywheel: its first missed check returns the state to
SEARCH, as a miss in CHECK does, with the FRAME_LOSS interrupt of any
return from LOCK to SEARCH. A chance match in SEARCH, a copy of the
pattern in the payload included, therefore delivers no frame and costs one
frame period. A dropout (acquisition state LOST) withdraws the
confirmation, because the symbol timing can drift through it, so after a
dropout frames wait for a check at the lock's position to match, and the
first check that misses there returns the state to SEARCH.

The frame alignment taken is therefore the first candidate found in SEARCH
that passes CHECK and that no other position matches better. This is the
rule for sync pattern emulation in the payload, as follows.

* A copy of the pattern that repeats at the frame period at another
  position, with at least as many bit errors as the true pattern, passes
  CHECK as well as the true pattern. On a payload that varies both
  alignments are valid, and the one that reaches the synchronizer first
  after SEARCH starts is taken. A payload that repeats every eight
  symbols (section 11.2) is not delivered from either while its frame
  holds such a copy as good as the lock's own match.
* A copy with more bit errors than the true pattern is left at the true
  pattern, which replaces it within one frame.
* A copy of the pattern in a single frame, taken in SEARCH, fails its
  first check or is replaced by the true pattern, and costs at most one
  frame period.
* A copy of the pattern never moves a synchronizer whose patterns have
  decoded without error since SEARCH, because no position can match it
  with fewer errors.

SEARCH starts after a chip or soft reset, a restart of the decoded stream
by the acquisition controller, a frame or trellis commit, and a loss of
frame lock. While the acquisition state is SEARCH or FINE, frame search is
held restarted, because the coarse search slips the symbol timing by a
whole symbol after each of its dwells but the last and in its return to
the best phase, which moves every later bit of the decoded stream, and the
decoded stream follows the trellis by up to twice the traceback depth.
Frame search therefore stays restarted until 192 decoded symbols have come
after FINE and starts on the 192nd, so that every bit it takes was decoded
after the last slip at every traceback depth. The timing step of section
11.3 (acquisition state STEP) holds frame search restarted in the same
way, up to the 192nd decoded symbol after STEP.

11.2 Data patterns
------------------

Acquisition within the bound of the requirements (6,000 symbols) is
specified for random payload and allows one retry of the acquisition, with
one restart of VERIFY (for a hypothesis switch or for its frequency check)
in each round. At the reset dwells, with a traceback depth T, a sync
pattern of L bits and a frame of F bits, frame LOCK with the acquisition
state in TRACK then comes within 2,402 + max(768, 512 + 2T + ⌈(3F + L −
1)/2⌉) symbols of the enable, for every FRAME_LEN that the register
accepts. This is within 6,000 symbols for frames of up to 1,904 bits at
every traceback depth, and of up to 1,960 bits at a traceback depth of 64
with a sync pattern of up to 32 bits, for every sync length L and
tolerance t at which random payload matches the pattern with a
probability of at most 2e-5 per bit (at least 24 bits with 2 tolerated
errors, or 16 bits with none). The default frame needs at most 4,594
symbols at the reset traceback depth of 64, 4,658 at a depth of 96 and
4,674 with a 64-bit pattern.

The bound assumes that the payload does not match the pattern within the
tolerance. Random payload does so with probability the sum over e ≤ t of
C(L, e) / 2^L per bit, and each match taken in SEARCH adds one frame
(section 11.1). A 16-bit pattern with 2 tolerated errors, for example, is
matched with probability 137/65,536 per bit, about four times in a frame
of 1,904 bits. A field that is the same in every frame can add an
acquisition round, within 6,000 symbols at the default frame.

The first frame delivered can be accepted later, because frames are
delivered only in TRACK and, when the payload span F − L − 32 is under 128
bits, only after the release described below. With k = ⌈128/(F − L −
32)⌉ it is accepted within 2,402 + max(768 + F/2, 512 + 2T + ⌈((max(k, 2)
+ 1)F + L − 1)/2⌉) symbols of the enable, which is within 6,000 symbols
for the same frames, and it ends F − L bits after its acceptance. This
holds when the first judgement of the payload passes, which random data
fails with a probability below 2e-5. Frames
whose payload span is under 128 bits are accepted within 4,022 symbols
(F = 104, L = 64, T = 96).

A periodic payload that follows a lock released for delivery holds frame
lock, and every frame of it is delivered and right. One periodic payload
leaves the carrier offset open, as follows.

A payload of alternating symbols (+1, -1, the byte 0x99 under the default
bit map) with one index phase and carrier offset f is the same signal,
sample for sample, as that payload with the other index phase and offset
f - Rs/32 (or f + Rs/32 for the opposite alignment of the payload to the
index phase). This holds for every index pair, because the two indices of
each pair differ by 1/16. Where both offsets lie within the acquisition
range of 2% of the symbol rate (an offset of magnitude 1.125% to 2%), no
receiver can tell the two apart from the payload, and only the sync
patterns settle them.

A blind search, which does not know the sync pattern, scores both
hypotheses alike over the payload. With the default frame (a 32-bit
pattern in 1,024 bits) its decision then rests on the 16 symbols of a sync
pattern, which a coarse dwell of 160 symbols holds at most once and in
about seven of ten dwells not at all. A trellis that reads the frames
under the other hypothesis decodes every payload bit right and 4 bits of
each sync pattern wrong (index pair {4/16,5/16}), which exceeds the 2
errors that SYNC_CFG tolerates by default, so frame sync rejects them.

Constant payloads and the fill sequence (+1, +3, -1, -3) have no rival of
this kind. The fill sequence fixes the symbol timing and the index phase
within one dwell. A constant payload does not fix the symbol timing at all,
because a constant symbol sent a fraction of a symbol late is the same
signal with another carrier phase. The early-late detector has no slope on
it, and on every payload that repeats with a period of two symbols it has
at most 22% of its slope on random data (2% for alternating symbols). For
alternating bits (a constant symbol under the default bit map) a symbol
clock 1/8 symbol late is separated from the right one by 2.6 N0 over one
coarse dwell of 160 symbols at 30 dB Eb/N0, below the 20 N0 that a
decision with an error rate of 1e-3 needs. Read a quarter symbol late, that
payload decodes without error while each sync pattern carries 2 bit
errors, which frame sync accepts. A cold start on such a payload can
therefore settle with the symbol timing off, so that the sync patterns and
the bytes next to them are decoded wrong while the frames still pass the
sync check.

Once the timing has been fixed by a payload that varies, the timing loop
coasts through a periodic stretch on a long mean of its integrator taken
over the varying payload, which keeps the timing where the varying payload
left it (timing loop, lock and acquisition
chapter, section Timing loop). A periodic stretch in the middle of a link
is therefore decoded right.

Frame sync therefore releases each lock for delivery only once the payload
has been seen to fix the timing, and from then on it delivers every frame
in LOCK and FLYWHEEL whatever its payload. A lock starts at the first sync
found in SEARCH, which follows a cold start, a restart of the decoded
stream, a frame or trellis commit and a loss of frame lock. A dropout
(acquisition state LOST) also needs a new release, because the timing can
move while it lasts, although frame LOCK is kept through it.

A decided bit varies when it differs from the bit four bits (two symbols)
earlier. It steps when the index of its symbol (0 to 3) differs by 2 or
more from the index of the symbol two earlier. Only bits from 20 bits after
the sync pattern of their frame to 12 bits before the next one are counted.
The payload is judged at the end of each frame, over at least 128 counted
bits (summed over consecutive frames when a frame holds fewer), and it
passes when at least a quarter of them vary and at least an eighth of them
step. In random data half of them vary and 3/8 step. The first judgement
that passes releases the lock, and the first frame delivered is the first
one whose sync check follows it. A failed judgement does not withdraw a
release. While frame sync is in LOCK or FLYWHEEL before the release,
STATUS.FRM_HELD is set.

A payload with a period of one or two symbols varies only where a bit error
falls. On a cold start or after a relock on such a payload no frame is
delivered until the payload varies and steps, while the frame state can
already read LOCK. Once released, a link delivers such payloads as they
come, for example idle or fill bytes of 0x00, 0xFF, 0x55 or 0x33. A
periodic payload with one varying word of 16 bits per frame holds the
release back in every frame longer than L + 112 bits, for a pattern of L
bits. A payload of period four symbols is released when its symbols step,
and every such payload gives the detector at least 27% of its slope on
random data. One whose symbols only move between neighbouring indices, such
as (-1, -3, -3, -3), is held back like a payload of period two, because 12
to 16 of these per index pair give the detector under 10% of its slope
(down to 5%). Under the default bit map with each byte on four whole
symbols, the fill bytes 0x40, 0x10, 0x15 and 0xBF are of this kind. A frame
whose first bit falls on the lower bit of a symbol reads them as other
symbols, which step and are released. A 16-bit fill word (period eight
symbols) can pass with an eighth of its bits stepping, and every such word
gives the detector at least 13% of its slope. A payload of period four or eight
whose symbols turn the carrier phase by other than the fill's turn over
eight symbols reads, to the decisions, like the fill at a carrier alias a
whole multiple of Rs/128 off (the fill at +Rs/64 on pair {5/16,6/16}
decodes as 0xE4 or 0xB1, and the sign of the alias depends on the
alignment of the payload to the index phase). Such a payload is held back
like a payload of period two, and so is the fill when the carrier locks
at such an alias, because only the sync patterns tell the two apart. A
payload repeats every eight symbols when fewer than 16, or fewer than a
quarter, of its counted bits from 36 bits after the pattern on differ
from the bit 16 bits earlier. Such a payload is, in addition, released
only after a sync pattern has decoded without error and while no other
position of its frame matches the pattern with as few errors. A lock
held back at an alias whose last two sync matches carried bit errors is
moved once per acquisition round by the alias that the decisions show,
which brings the fill to the right frequency (section 11.4). With
TIM_INFO ``[12]`` clear the lock is not moved and stays held. The
figures are those of the model analysis
at the end of this section.

With random payload in a frame of F bits and a pattern of L bits the
payload span holds F - L - 32 bits, at least 8 bits by the rule of section
4.3, so the first judgement comes within 16 frames. The release adds most
to the wait at F = 104 and L = 64, where the first delivered frame ends at
most 18F - 1 = 1,871 bits (936 symbols) after frame sync starts to search,
for any start phase, within the bound. A random payload fails a judgement
with probability below 2e-5, and then the next judgement, at most 16 frames
(832 symbols at F = 104) later, releases the lock. With the default frame
the frame accepted on the entry to LOCK is delivered, and the release adds
no wait (a 960-bit span fails with probability 2e-31). The first frame
after a lock without checks (SYNC_CFG checks of zero) is not delivered, nor
any frame of that lock before a sync check at its position has matched
(section 11.1).

The cases are summarized below for the default frame at 30 dB Eb/N0.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Payload
     - Carrier offset
     - Acquisition within the bound
   * - Random
     - Within 2%
     - Specified
   * - Fill (+1, +3, -1, -3), round ending at the channel's frequency
       and the right timing
     - Within 2%
     - Specified
   * - Fill (+1, +3, -1, -3), round ending at a carrier alias or a false
       timing point
     - Within 2%
     - Not specified. With TIM_INFO ``[12]`` set the timing and frequency
       steps of sections 11.3 and 11.4 move the lock, and frame LOCK
       comes later than the bound above, in some cases after 6,000
       symbols (acquisition plan, section 10.6). With it clear a lock at
       an alias stays held. No wrong frame is delivered
   * - Constant, alternating symbols (+1, -1), any other period of two
       symbols
     - Within 2%
     - Not specified, no frame is delivered until the payload varies and
       steps
   * - Period of four symbols without a step, such as (-1, -3, -3, -3)
       (0x40 with each byte on four whole symbols)
     - Within 2%
     - Not specified, no frame is delivered until the payload steps
   * - Period of four or eight symbols that reads as the fill at a carrier
       alias, such as 0xE4 on pair {5/16,6/16}
     - Within 2%
     - Not specified, no frame is delivered until the payload varies
       without reading as an alias
   * - Any other periodic payload, a 16-bit fill word for example
     - Within 2%
     - Not specified

A cold start on a periodic payload has no time bound, also after the
payload turns random. A lock held on the periodic payload may first run
out the LOST timeout.

On the fill the first round can end a third of a symbol early or late,
where the signal is almost that of another payload of period four, and
frame sync then finds no sync pattern. The timing step of section 11.3
moves the timing to the right instant within the bound above.

For every payload and offset the block must never deliver a frame that is
wrongly framed, nor one with a wrong byte at 30 dB Eb/N0, where a locked
link makes no bit errors. A frame is correctly framed when ``m_axis_tuser``
marks its first byte and ``m_axis_tlast`` its last, it holds FRAME_LEN / 8
bytes unless cut short for one of the causes of section 2.3, and its first
byte starts with the first bit of a sync pattern. A wrong byte inside a
correctly framed frame also breaks the rule. The block may instead deliver
no frame until the sync patterns have settled the offset and the index
phase, and the payload the symbol timing. For every SYNC_CFG whose
pattern length and tolerance give a chance match of at most 2e-5 per bit
of random data, checks of zero included, no frame is delivered from a
lock whose alignment no sync check has confirmed (section 11.1). The rule
covers a link with its signal. In a dropout, the bytes decided before the
loss is flagged are delivered in the open frame, which the loss then cuts
(section 2.3).

The model analysis of periodic payloads (``make analysis``) compares each
testbench payload with every payload of period up to 4, under either index
phase, symbol timing in steps of 1/8 symbol and offsets up to 4% of the
symbol rate apart. It finds the equivalence above as the only rival that
cannot be told apart over 6,000 symbols at 30 dB Eb/N0. It then reads the
framed payloads of the cold-start tests with a 16-state trellis under each
index phase, symbol timing in steps of 1/8 symbol and carrier offsets f and
f ± Rs/32, and gives the figures of this section. The slopes of the payloads
of period four are those of every such payload under either alignment to
the index phase, split by the payload judgement, and the analysis fails
when a payload that the judgement releases gives the detector less than a
quarter of its slope on random data, or a 16-bit fill word less than 13%.

11.3 Timing step
----------------

The acquisition controller steps the symbol timing when a lock finds no
sync pattern. It enters the acquisition state STEP in the clock after
all of the following hold:

* the acquisition state is TRACK and no loss of lock is declared,
* TIM_INFO ``[12]`` is 1 (the reset value) and PN_CFG.ENABLE is 0,
* frame sync has tested W = F/2 + ⌈L/2⌉ + 32 decoded symbols in SEARCH
  while the acquisition state was TRACK, without a match and without
  leaving TRACK, F being the frame and L the pattern length in bits,
* neither has the frame state been LOCK or FLYWHEEL with frames
  delivered (STATUS.FRM_HELD clear) nor the PN tester in sync since the
  acquisition state last entered SEARCH, and
* the first step of the round left the timing more than half a sample
  from where it started, when one has been taken, and no second step has
  been taken.

W holds a whole sync pattern of random framed data from any start. A
match in SEARCH starts the count again whether or not CHECK passes, so a
lock that finds its pattern is never stepped. With TIM_INFO ``[12]``
cleared STEP is never entered.

The first step of a round moves the timing 1.5 samples (3/8 symbol)
later over 96 symbols. The second moves it, over up to 320 symbols, to
1.33 samples (a third of a symbol) before where the first step started,
and restores STATUS.HYP_SEL to its value at the first step. After STEP
the round goes on through PLL and VERIFY to TRACK, with the carrier
frequency kept, or to SEARCH on a failed verify, which allows two more
steps. While the state is STEP the output is disabled and frame search is
held restarted up to the 192nd decoded symbol after STEP. A step is not a
loss of lock, so IRQ_STATUS.LOST and CNT_LOSS do not move, and the entry
to TRACK that follows sets IRQ_STATUS.LOCK like any other. The rules are
in pcpm_sync timing loop, lock and acquisition, section 5.8.

A link whose data carries no sync pattern with the PN tester off, such as
unframed data checked elsewhere, takes the first step of each round and
is out of TRACK for 608 symbols at the reset dwells, after which the
second step is skipped and its TRACK is kept until the next entry to
SEARCH. Such a link clears TIM_INFO ``[12]`` to keep its lock undisturbed.

11.4 Frequency step
-------------------

On the fill the carrier can lock a whole multiple e of Rs/128 off the
channel, where the decided stream reads as another payload of period
eight. The acquisition controller reads e from the survivor phases of
TRACK and, where 1 ≤ \|e\| ≤ 6, takes a frequency step in place of the
first step due. A frequency step is due in either of the following
cases, in TRACK with TIM_INFO ``[12]`` set, PN_CFG.ENABLE clear and no
loss of lock due:

* a timing step of section 11.3 would be due, or
* frame sync holds a lock back (STATUS.FRM_HELD) because its payload
  reads as an alias and its last two sync matches carried bit errors,
  without W having run out.

The state is then STEP for 16 symbols. In its first clock the NCO
frequency is loaded with NCO_FREQ − e·2^23 and STATUS.HYP_SEL is
inverted, and the timing is not moved. PLL and VERIFY follow, in which
the frequency is held at the loaded word and only the carrier phase
moves. A frequency step is taken at most once per round, does not count
as one of the two timing steps and is not a loss of lock, so
IRQ_STATUS.LOST and CNT_LOSS do not move. When TRACK reads the alias again
after the step of its round and a frequency step would be due, the state
goes to SEARCH without LOST and without a count in CNT_LOSS, and a new
round starts. A lock that frame sync holds back as aliased at an error of
7 or 8 Rs/128, which takes no step, goes to SEARCH in the same way.
Frame search is held restarted through STEP as after a
timing step. The rules are in pcpm_sync timing loop, lock and
acquisition, section 5.10.

12. Loss of lock
================

In TRACK the acquisition controller declares a loss of lock when the
carrier, timing or trellis lock flag falls, or when the loss statistic
flags one (pcpm_sync timing loop, lock and acquisition, section 4.5). It
then enters LOST, sets IRQ_STATUS.LOST and counts the loss. The
statistic is the mean of the verify increments over the last 192
symbols, each clipped to 4 times the sum P' + Q' of the active pair's
scaled verify thresholds, against the level ACQ_HOLD ``[3:0]`` in
sixteenths of P' + Q'. It flags a dropout that the lock flags miss,
because the AGC lifts noise alone to the level of a signal. The mean
over 192 symbols flags a loss only while a 64-symbol mean of the on-time
magnitude, with blanked symbols taken as zero except those of a lone
blanking run, is below 13/16 of the
magnitude of a signal at the pair's float 1e-3 point and the committed
input ratio. A stretch of poor decisions on a held lock keeps the signal
in the on-time correlation and is therefore not taken for a dropout. The
same mean over the last 512 symbols flags a loss whatever the magnitude.
The
thresholds of the statistic are scaled to a mean of the on-time magnitude
learnt in TRACK (section 4.9 of the same chapter), because the AGC levels
the whole input band and the signal's share of its level falls as the
input samples per symbol rise. Outside TRACK the verify windows use a
mean of the same magnitude clamped between the reference and a floor set
by the committed input ratio, the carrier and trellis lock thresholds
and the resolver margin are scaled by that floor, and the timing lock
thresholds by the clamped mean. At 5 input samples per symbol and below
the thresholds of acquisition and of the lock flags equal their
registers, while the loss statistic follows the learnt mean at every
ratio.
Symbols whose
matched-filter span holds a blanked sample add nothing to the mean.
Counting the first such symbol of a blanking run as symbol 0, the symbols
1 to 32 that are not blanked take the sum of their two increments as no
lower than zero, so that each adds no less than minus the level, because
the trellises find their phase again over them (same chapter, section
4.7). Such a guard starts at most once per 513 symbols, so a long run
leaves fewer guarded symbols after it.

A 500-symbol dropout must be flagged within 256 symbols. The statistic
is designed so that a dropout is flagged later in under 0.1% of cases and
a good lock is dropped at most 3 times per day at 28.75 Msym/s. With the
reset registers at the float model's 1e-3 Eb/N0 of each pair, the
late-flag chance per dropout and the false-loss rate of a good lock are
listed below. Each is the worst over three seeds of the reference model and
three of the top level, computed from the measured increment laws
(``make analysis`` and ``make hold-hw``). False losses scale with the
symbol rate.

.. list-table::
   :header-rows: 1
   :widths: 22 14 30 34

   * - Index pair
     - Eb/N0 (dB)
     - Late flag per dropout
     - False losses per hour at 28.75 Msym/s
   * - {4/16,5/16}
     - 9.1
     - 1.04e-3
     - 0.23
   * - {5/16,6/16}
     - 8.0
     - 5.9e-4
     - 2.1e-4
   * - {9/16,10/16}
     - 5.8
     - 8.4e-5
     - below 1e-9

The late rate of pair {4/16,5/16} misses its goal by 4% on one of the
three model seeds and meets it on the other five seeds (at most 8.2e-4).
Its false-loss rate misses the goal on one top-level seed (0.23 per hour,
a BER run of 320 errors in 200,384 bits against 210 and 234 on the other
seeds) and meets it on the other five (at most 0.067).
The table holds for the default link, 5 input samples per symbol. With
the DC estimator and tracking shifts of the rate plan the top level
measured the same rates at 4 and 7.9 Farrow input samples per symbol and
at 16 through CIC 2 and the half-band (``make hold-hw-ratios`` on the
design of commit 12b5c00, pcpm_sync timing loop, lock and acquisition,
section 4.6). Every late rate is at most 5.8e-4. Pair {4/16,5/16} is dropped at most 0.058, 0.084 and 0.048
times per hour at 4, 7.9 and 16, and the other pairs at most 8.1e-5
times. The DC estimator shift is needed at 7.9 and 16, because a DC
estimate held over too few symbols weakens the lock (pcpm_sync timing
loop, lock and acquisition, section 4.10). With the reset shift single
seeds of pair {4/16,5/16} reached 0.79 and 21 per hour there.
These rates hold for a settled lock. In the first 2,100 symbols after an
entry to TRACK the reference model also shows stretches of weak
increments that can end the lock, in 6 of its 432 trials (pcpm_sync
timing loop, lock and acquisition, section 4.6). A lower level flags
later and drops a lock less often.

After a 500-symbol dropout frame-synced data must follow within 3,000
symbols of the signal's return (the relock bound). A relock in the LOST
retry window can be lost again, so one dropout can count two losses in
CNT_LOSS. The relock bound is then judged on the last relock, still counted
from the signal's return. After a dropout that outlasts the LOST timeout
(ACQ_LOST ``[15:0]``), frame-synced data follows within 6,000 symbols of
the signal's return.
