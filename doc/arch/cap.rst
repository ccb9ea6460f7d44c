==============================
pcpm_cap capture memory
==============================

1. Design
=========

``pcpm_cap`` writes one 32-bit word per strobe of the selected tap into a
circular buffer of 4,096 words and stops a programmed number of words after
a trigger. Software reads the buffer back through the register block once
the capture is stopped. The buffer is two ``fakeram7_2048x39`` macros behind
``pcpm_ram_sp``, so it keeps its contents through both resets.

The unit has three parts in one module: the tap multiplexer with a one-word
write register, the capture state machine with the write address and the
post-trigger counter, and the port logic that shares the one-port macros
between the write register and the read requests of ``pcpm_reg``.

The whole unit is in the datapath reset (``rst_n``). Cycle counts in this
chapter are taken from the cycle in which the strobe, event, pulse or read
request is high, called cycle 0.

2. Ports
========

The ports are listed below. The streams are those of the unit interfaces
document, and the register fields are those of CAP_CFG.

.. list-table::
   :header-rows: 1
   :widths: 30 6 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and datapath reset, active low
   * - ``in_valid``, ``in_i``, ``in_q``
     - in
     - 1, 16, 16
     - Conditioned input sample
   * - ``rsmp_valid``, ``rsmp_i``, ``rsmp_q``
     - in
     - 1, 16, 16
     - Resampler output sample
   * - ``nco_valid``, ``nco_i``, ``nco_q``
     - in
     - 1, 16, 16
     - Derotated sample
   * - ``ssp_dec_valid``
     - in
     - 1
     - Decided rotated correlations, once per decided symbol
   * - ``ssp_yon_re``, ``ssp_yon_im``, ``ssp_ye_re``, ``ssp_yl_re``
     - in
     - 18 each
     - Re and Im Y_on, Re Y_e, Re Y_l, signed
   * - ``nco_freq``
     - in
     - 32
     - NCO frequency integrator, taken with ``ssp_dec_valid``
   * - ``vit_sym_valid``, ``vit_sym``
     - in
     - 1, 2
     - Decoded symbol index
   * - ``sync_state``, ``sync_hyp_sel``, ``fs_state``
     - in
     - 3, 1, 2
     - Acquisition state, selected hypothesis, frame state
   * - ``sync_ev_lock``, ``sync_ev_lost``
     - in
     - 1, 1
     - Entry to TRACK, entry to LOST
   * - ``fs_ev_frame_lock``
     - in
     - 1
     - Entry to frame LOCK
   * - ``in_ev_impulse``
     - in
     - 1
     - First blanked sample of an impulse run
   * - ``reg_cap_tap``, ``reg_cap_trig``, ``reg_cap_post``
     - in
     - 4, 3, 13
     - CAP_CFG tap, trigger selection and post-trigger count
   * - ``reg_cap_arm``, ``reg_cap_trigger``, ``reg_cap_stop``
     - in
     - 1 each
     - CAP_CTRL pulses, in cycle A+1 of the write
   * - ``reg_cap_rd_req``, ``reg_cap_rd_addr``
     - in
     - 1, 12
     - Read request and its word address
   * - ``cap_rd_valid``, ``cap_rd_data``
     - out
     - 1, 32
     - Word read, in cycle 1 of the request
   * - ``cap_state``
     - out
     - 2
     - Capture state (``PCPM_CAP_*``)
   * - ``cap_wrapped``, ``cap_oldest``
     - out
     - 1, 12
     - CAP_STATUS.WRAPPED and the address of the oldest word
   * - ``cap_trig_addr``
     - out
     - 12
     - CAP_TRIG_ADDR
   * - ``cap_ev_done``
     - out
     - 1
     - High in the first cycle of DONE

``cap_rd_data`` comes from the macro's read register through a bank
multiplexer and a gate that holds it at zero outside ``cap_rd_valid``.
``cap_wrapped`` and ``cap_oldest`` are formed from flops through an
incrementer and a few gates (section 4.3). All other outputs are flops.

3. Taps
=======

3.1 Word formats
----------------

``reg_cap_tap`` selects the strobe and the word, as listed below. Taps 7 to
15 have no strobe. Each field is taken from the inputs in the strobe cycle.

.. list-table::
   :header-rows: 1
   :widths: 8 14 18 60

   * - Tap
     - Name
     - Strobe
     - Word
   * - 0
     - INPUT
     - ``in_valid``
     - ``{in_q, in_i}``
   * - 1
     - RSMP
     - ``rsmp_valid``
     - ``{rsmp_q, rsmp_i}``
   * - 2
     - DEROT
     - ``nco_valid``
     - ``{nco_q, nco_i}``
   * - 3
     - YON
     - ``ssp_dec_valid``
     - ``{ssp_yon_im[17:2], ssp_yon_re[17:2]}``
   * - 4
     - LOOP_ERR
     - ``ssp_dec_valid``
     - ``{d[18:3], ssp_yon_im[17:2]}``, d = ``ssp_yl_re`` − ``ssp_ye_re``
       on 19 bits
   * - 5
     - NCO_FREQ
     - ``ssp_dec_valid``
     - ``nco_freq``
   * - 6
     - SYMBOLS
     - ``vit_sym_valid``
     - ``{n[23:0], fs_state, sync_hyp_sel, sync_state, vit_sym}``

The difference d is exact, because both operands are sign-extended to 19
bits. The symbol number n counts the ``vit_sym_valid`` strobes since the
datapath reset, modulo 2^24, before the symbol itself, so the first symbol
after reset carries 0. It counts in every capture state.

3.2 Strobe spacing
------------------

The resampler can give two outputs for one input, so the strobes of one
tap can come 2 clocks apart. Every strobe writes one word. A write to
CAP_CFG can change the tap between two strobes of different taps, which
then may come in adjacent cycles, and both are still written.

4. States and trigger
=====================

4.1 Transitions
---------------

The state machine acts at the end of each cycle on the state in that cycle,
as listed below. A trigger is ``reg_cap_trigger`` or the event selected by
``reg_cap_trig`` (1 ``sync_ev_lock``, 2 ``sync_ev_lost``, 3
``fs_ev_frame_lock``, 4 ``in_ev_impulse``, other values none). A strobe is
a strobe of the selected tap. P is the post-trigger count of ``reg_cap_post``,
limited to 4,096 by the unit itself (values above 4,096 give 4,096), and R
the post-trigger words still to write.

.. list-table::
   :header-rows: 1
   :widths: 14 30 14 42

   * - State
     - Condition
     - Next state
     - Action
   * - IDLE, DONE
     - ``reg_cap_arm``
     - ARMED
     - write address 0, WRAPPED cleared
   * - ARMED
     - ``reg_cap_stop``
     - DONE
     - strobe written
   * - ARMED
     - trigger, P = 0
     - DONE
     - trigger address recorded, strobe not written
   * - ARMED
     - trigger, P = 1, strobe
     - DONE
     - trigger address recorded, strobe written
   * - ARMED
     - trigger, other cases
     - TRIGGERED
     - trigger address recorded, R = P less one for a strobe, strobe
       written
   * - ARMED
     - none of the above
     - ARMED
     - strobe written
   * - TRIGGERED
     - ``reg_cap_stop``
     - DONE
     - strobe written
   * - TRIGGERED
     - strobe, R = 1
     - DONE
     - strobe written
   * - TRIGGERED
     - strobe, R > 1
     - TRIGGERED
     - strobe written, R less one
   * - TRIGGERED
     - no strobe
     - TRIGGERED
     -

Conditions are taken from the top row down, and the first that holds
applies. Pulses and events that no row names are ignored, so ARM in ARMED
or TRIGGERED, STOP in IDLE or DONE and a trigger outside ARMED have no
effect, and a strobe in IDLE or DONE writes nothing.

A strobe written means one word at the write address, which then
increments modulo 4,096. WRAPPED is set when the address goes from 4,095
to 0. The trigger address is the write address in the trigger cycle, so a
strobe in that cycle is written there as the first post-trigger word.

``cap_state``, ``cap_wrapped``, ``cap_oldest`` and ``cap_trig_addr`` show
the new values in cycle 1. ``cap_ev_done`` is high in the first cycle of
DONE, whichever row entered it.

4.2 Oldest word
---------------

``cap_oldest`` is the write address while WRAPPED is set and 0 otherwise.

4.3 Counters
------------

The write address, the post-trigger count R and the symbol number n are
each kept as a register and a step flop. A written strobe, a post-trigger
word or a symbol sets the step flop, and the register adds the step in the
next cycle. The value of the current cycle is the register plus its step,
formed from flops alone, so no carry chain follows the inputs, which arrive
late in the cycle. WRAPPED is formed in the same way and is set when the
step carries the address from 4,095 to 0. A trigger loads R with P, and
a strobe in the trigger cycle sets the step.

5. Memory port
==============

5.1 Mapping
-----------

Word address a goes to macro a[11] at row a[10:0], in bits ``[31:0]`` of
the 39-bit macro word. Bits ``[38:32]`` are written as zero and never used.
The macros have one port and a read latency of one cycle.

5.2 Writes
----------

The write register loads the selected word and the write address at the
end of every cycle in which it is free, and a strobe written in cycle 0
marks it for writing. The macro is written in cycle 1. Without a read the
register is free again at the end of cycle 1, so strobes in adjacent
cycles are both written. A write waits one cycle more, to cycle 2, when a
read request takes the port in cycle 1, and the register holds its word
until then.

A write can therefore fall in the first cycle of DONE. A datapath reset
clears the write register, so a word taken in the last cycle before the
reset is not written.

For LOOP_ERR the register holds bits ``[17:3]`` of Re Y_l and Re Y_e and
the borrow of their bits ``[2:0]`` (set when those of Re Y_l are the
smaller), and d[18:3] is formed after the register as the difference of
the upper bits less the borrow. This is exact and keeps the subtraction off
the input paths.

5.3 Reads
---------

``reg_cap_rd_req`` in cycle 0 reads the word at ``reg_cap_rd_addr`` from
its macro in cycle 0, and ``cap_rd_valid`` and ``cap_rd_data`` show it in
cycle 1. A read always takes the port in its own cycle. When the read
address equals that of a word still waiting in the write register, the
waiting word is returned from a copy taken in the read cycle, because the
macro does not hold it yet.

The register block must raise ``reg_cap_rd_req`` only while ``cap_state``
shows IDLE or DONE in the same cycle, and never in two adjacent cycles. A
CAP_DATA access is at least four cycles long, so reads are at least four
cycles apart. Under these rules a write waits at most one cycle, and the
write register never holds a word while another is taken.

6. Timing
=========

The latencies from cycle 0 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - Word in the write register, write address and state updated
     - 1
   * - Word in the macro
     - 1, or 2 after a read request in cycle 1
   * - ``cap_state`` DONE and ``cap_ev_done`` after the last post-trigger
       strobe, a trigger with P = 0 or STOP
     - 1
   * - ``cap_rd_valid`` and ``cap_rd_data`` after ``reg_cap_rd_req``
     - 1

The inputs reach only flops and the macro pins. The longest input paths
are the tap and trigger multiplexers in front of the state and step flops,
and the read request, which selects the macro address and enables the write
register.

7. Synthesis
============

The unit was synthesized alone at the ASAP7 slow corner with the unit
constraints (``make synth UNIT=cap``), the two macros kept as instances.
The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Value
   * - Cells, of which registers
     - 792, 180
   * - Area, of which the two macros
     - 6,839 um2, 6,708 um2
   * - Slack at 1,739 ps, the synthesis tool's layout estimate
     - 266 ps

8. Reset
========

``rst_n`` returns the state to IDLE, clears WRAPPED, the write address, the
trigger address, the symbol number, the write register and ``cap_rd_valid``.
The macro contents are kept. A read request in the first cycle after the
reset is served.

9. Verification
===============

The testbench ``tb_cap`` (rows ``unit_cap`` and ``unit_cap_rand``) compares
every output in every cycle with a cycle model of the interface rules and
of sections 3 to 5, and every word read back with the model's memory. The
bound checker ``pcpm_cap_chk`` asserts that words are taken only in ARMED
or TRIGGERED and reach the macro one or two cycles later, that no write
meets a read, the read latency of one cycle, that no more words are written
after the trigger than P, and that no output is unknown out of reset. The
cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Checked
   * - Taps
     - every tap with its word format and strobe, taps 7 to 15 write nothing
   * - Triggers
     - software, and each of the four events with its selection, events
       not selected ignored
   * - Post-trigger count
     - 0, 1, 4,095 and 4,096, and a value above 4,096
   * - Wrap
     - WRAPPED and the oldest address after more than 4,096 words
   * - Readback
     - all 4,096 words in address order after a wrapped capture
   * - STOP
     - in ARMED and TRIGGERED, with a strobe in the same cycle
   * - Collisions
     - every row of the collision table of the interface document but the
       CAP_ADDR write, which only the register block sees
   * - Strobe spacing
     - every tap with strobes 2 clocks apart, adjacent strobes across a tap
       change, also at the end of the post-trigger count
   * - Read in the first cycle of DONE
     - the waiting word returned, its write delayed by one cycle
   * - Reset
     - chip reset in mid-capture, then a read request in the first cycle
       after it
