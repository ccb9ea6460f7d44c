====================================
pcpm_reg registers and shadow commit
====================================

1. Design
=========

``pcpm_reg`` is the APB4 completer of the block. It holds the configuration,
the commit logic, the interrupt status and the event counters, and it runs
on the chip reset alone, so nothing in it is cleared by the soft reset. The
behaviour seen at the APB4 port and the register map are specified in the
block interface document. This note describes how the unit is built.

The unit has four modules, listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``pcpm_reg``
     - APB4 response flops, address decode and read multiplexer, CTRL,
       COMMIT and COMMIT_TIMEOUT, the commit controller, IRQ_STATUS,
       IRQ_ENABLE and ``irq``
   * - ``pcpm_reg_cfg``
     - Written values of the 9 shadowed and 24 direct registers, clamping
       and change detection, and the active copies
   * - ``pcpm_reg_cnt``
     - Eight live counters and their snapshots
   * - ``pcpm_reg_mon``
     - Quality monitor and capture registers, their clamps and pulses,
       CAP_ADDR and the read decode of both groups

Every output of the unit is a flop, except the direct configuration fields
and the fields of PN_TAPS, PN_LOSS and CAP_CFG that are not clamped, which
are wires from the flops of their registers, and ``reg_pn_snapshot``, which
is decoded from the APB4 inputs in the setup cycle of a PN_BITS_LO read.

2. APB4 timing
==============

The response flops ``pready``, ``pslverr`` and ``prdata`` load in every
cycle where ``psel`` is high and the transfer is not completing, which is
normally the setup phase. The access phase then finds ``pready`` high and
the transfer completes with zero wait states. If the setup phase fell in
reset, the access phase finds ``pready`` low, loads the flops itself and
completes one clock later. ``pready`` is low in every other cycle, so it is
never high outside an access phase.

The read multiplexer and the error decode work on ``paddr[11:2]`` in the
loading cycle, which also stores the word address. A write is applied at
the end of the completing cycle, to the register that the stored address
selects, with the byte mask formed from ``pstrb``. The stored copy keeps
the address decode off the input-to-register paths of the write enables.
Writes to read-only and unmapped addresses select no register, so they
have no effect beyond ``pslverr``. A FRAME_LEN or SYNC_CFG write that would
leave the shadow frame shorter than the shadow sync length plus 40 bits,
both as they take effect after clamping, is refused in the same way. ``pcpm_reg_cfg`` decides it in the loading cycle
from ``pwdata``, ``pstrb`` and both shadows for ``pslverr``, and repeats
the decision on the stored address in the completing cycle to hold the
write off. Every erroneous read decodes to zero
data, so the error flag only drives ``pslverr``.

A CAP_DATA read that the capture can serve loads ``pready`` low in its
setup cycle and starts three step flops. The first is
``reg_cap_rd_req``, high in the first access cycle with CAP_ADDR on
``reg_cap_rd_addr``. In the second the response flops load ``cap_rd_data``
if ``cap_rd_valid`` is high (zero otherwise) and ``pready`` high, and the
loading of the normal path is held off in both cycles. The third is the
completing cycle, at whose end CAP_ADDR increments. A read that cannot be
served errors in its setup cycle like any other. The capture state,
``dp_rst_n``, CTRL.SOFT_RST and the ARM pulse of the setup cycle decide
which case applies.

3. Commit controller
====================

The controller has a pending flag and a 32-bit down-counter. The flag is
set by a COMMIT write with bit 0 set and cleared by a load. When it is set,
the counter is loaded from COMMIT_TIMEOUT. While the flag is set and the
counter is above 1, it counts down by one per clock. The timeout has
expired when the counter is 0 or 1, which happens in cycle A+N for a
timeout N of at least 1, and in cycle A+1 for N = 0.

The load signal is the pending flag ANDed with the OR of
``rsmp_sym_start``, the datapath reset (``dp_rst_n`` low), acquisition
state IDLE and the expired timeout. In the load cycle every active copy in
``pcpm_reg_cfg`` takes its clamped shadow value, and at the end of it the
strobes ``reg_commit``, ``reg_commit_acq``, ``reg_commit_frame`` and
``reg_commit_trellis`` are registered with the change flags of that cycle.
The load has priority over a new COMMIT write, which is absorbed. A COMMIT
write while the flag is set does not reload the counter.

The clamps applied on the way to the active copies are listed below.
Change detection compares the clamped value with the active copy, so a
write whose clamped value equals the active one sends no group strobe.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Active value
   * - CIC factor
     - 0 gives 1, 65 to 127 give 64
   * - Half-band mode, index pair
     - 3 gives 0
   * - Sync length
     - Below 16 gives 16, above 64 gives 64
   * - Frame length
     - Bits ``[2:0]`` cleared, then below 64 gives 64
   * - Traceback depth
     - Below 32 gives 32, above 96 gives 96
   * - Tentative depth
     - 0 gives 1, 5 to 7 give 4

The quality monitor and capture fields below are clamped on the way from
the write into a flop of their own, next to the flop of the written value
that a read returns.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value in use
   * - Eb/N0 window K
     - Below 8 gives 8, above 16 gives 16
   * - PN length
     - 0 and 1 give 2
   * - PN sync count
     - 0 gives 1
   * - Post-trigger count
     - Above 4,096 gives 4,096

4. Counters and interrupts
==========================

Each live counter is a 32-bit incrementer that holds at all ones. CLEAR
loads it with the event bit of its own cycle, and SNAPSHOT copies the live
value at the start of the cycle, so the same write can do both without
losing an event. The counters are indexed in address order (impulse,
blanked, dropped bytes, truncated frames, frames, losses of lock,
matched-filter overruns, sync errors).

IRQ_STATUS is updated as (status AND NOT clear) OR events, so an event
wins over a W1C clear of its bit in the same cycle. COMMIT_DONE takes the
load signal as its event. Bits 8 to 11 take ``qm_ev_pn_sync``,
``qm_ev_pn_loss``, ``cap_ev_done`` and ``qm_ev_ebn0``.

The PN counters live in ``pcpm_qm``. PN_BITS_LO returns
``qm_pn_bits_live`` and the other counter registers the ``qm_*_snap``
inputs, so the unit holds no PN count of its own. ``irq`` is registered from IRQ_STATUS AND
IRQ_ENABLE, one clock after the status bit.

5. Latencies
============

The latencies, counted from the access cycle A of the write or the cycle
of the event, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Action
     - Visible in cycle
   * - Write to a direct or control register
     - A+1
   * - ``reg_acq_restart`` pulse
     - A+1
   * - Quality monitor and capture pulses and fields
     - A+1
   * - ``reg_pn_snapshot`` on a PN_BITS_LO read
     - Setup cycle
   * - ``reg_cap_rd_req`` on a served CAP_DATA read
     - First access cycle
   * - ``pready`` of a served CAP_DATA read
     - Third access cycle
   * - Datapath reset after SOFT_RST set (top synchronizer)
     - A+2
   * - Datapath reset released after SOFT_RST cleared
     - A+3
   * - Commit in IDLE or soft reset
     - A+2
   * - Commit at a symbol boundary in cycle L
     - L+1
   * - Commit by timeout N (0 acts as 1)
     - A+N+1 at the latest
   * - Event to IRQ_STATUS and live counter
     - event cycle + 1
   * - Event to ``irq``
     - event cycle + 2
   * - IRQ_STATUS.CAP_DONE, PN_SYNC, LOCK and FRAME_LOCK, whose events come
       in the first cycle in which CAP_STATUS, PN_STATUS or STATUS shows the
       new state
     - that cycle + 1

6. Verification
===============

The unit test ``dv/unit/reg`` runs the unit against a cycle model written
from the interface document. Every output is compared with the model in
every clock, and directed cases cover each collision of the interface
document, the byte strobes, the error responses, the clamps, the commit
timeout, saturation and both resets. The testbench drives the quality
monitor and capture inputs itself and answers ``reg_cap_rd_req`` with
``cap_rd_valid`` one cycle later, as the capture does. ``pcpm_reg_chk``
checks the APB4 rules on both sides of the port, the wait states of
CAP_DATA, the one-cycle read of the capture, the commit strobes and the
length of every pulse.
