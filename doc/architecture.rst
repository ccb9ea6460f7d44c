=======================================
Phecda-CPM Microarchitecture
=======================================

.. sectnum::
   :depth: 2

Overview
========

Phecda-CPM demodulates one quaternary 3RC multi-h CPM signal with index pair
{4/16,5/16}, {5/16,6/16} or {9/16,10/16} at 0.5 to 28.75 Msym/s. Complex
baseband samples enter on an AXI4-Stream port, decided bits leave as framed
bytes on a second AXI4-Stream port, and an APB4 port holds the registers and
the interrupt. The detector is the 16-state trellis of the reference paper
on reduced-complexity multi-h CPM demodulation (tilted phase, frequency-pulse
truncation to L'=2 and four-way state-space partition, sections 1 and 2),
with the survivor phase fed back into the branch metric (section 1.3,
equation 19) and the receiver structure of its section 3.

The data path runs through the units below in order.

=============  ==============================================================  ======================
Unit           Function                                                        Rate
=============  ==============================================================  ======================
pcpm_in        AXI4-Stream input, DC removal, AGC, impulse blanking            input samples
pcpm_rsmp      CIC decimation, half-band FIR, cubic Farrow to 4 samples        input to 4 sps
               per symbol
pcpm_nco       carrier NCO, derotator with tilt ramp, PLL, frequency loads      4 sps
pcpm_mf        waveform ROM, 32 correlators on 8 multipliers, early and        4 sps in, symbols out
               late correlations on a ninth
pcpm_ssp       label rotations, 32 four-way label multiplexers, branch         symbol
               metrics, decided rotated correlations
pcpm_vit       two 16-state ACS hypotheses, resolver, tentative decision,      symbol
               block traceback
pcpm_srch      16 small trellises under a grid of frequency offsets            symbol
pcpm_sync      timing loop, lock detectors, acquisition controller             symbol
pcpm_fs        dibit map, frame synchronizer, output FIFO, AXI4-Stream         bits, bytes
pcpm_qm        Eb/N0 estimate from Y_on, PN bit-error tester                   symbol, bits
pcpm_cap       4,096-word capture memory at a selected tap, trigger            tap rate
pcpm_reg       APB4 registers, shadow commit, interrupts, counters,            APB
               capture read port
=============  ==============================================================  ======================

The trellis-scored frequency search ``pcpm_srch`` runs the coarse and fine
frequency search of acquisition in place of the lag-product FLL and the
noncoherent symbol-phase search of the original plan, which the reference
model showed cannot meet the acquisition figures. Its verify trellises
judge the lock and give the FLL its discriminator.

Each unit has a chapter of its own, listed below, with every width, rounding
rule, saturation rule and latency that a bit-accurate model needs.

==================  ==========================================================
Chapter             Unit
==================  ==========================================================
arch/in.rst         ``pcpm_in``
arch/rsmp.rst       ``pcpm_rsmp``
arch/nco.rst        ``pcpm_nco``
arch/mf.rst         ``pcpm_mf`` and the generated waveform ROM
arch/ssp.rst        ``pcpm_ssp``
arch/vit.rst        ``pcpm_vit``, with the proof of the path-metric spread bound
arch/sync.rst       ``pcpm_sync``
arch/fs.rst         ``pcpm_fs``
arch/reg.rst        ``pcpm_reg``
arch/srch.rst       ``pcpm_srch``
arch/cap.rst        ``pcpm_cap``
arch/qm.rst         ``pcpm_qm``
arch/acq_plan.rst   the acquisition sequence that ``pcpm_srch`` is built for
==================  ==========================================================

Clock, reset and rates
======================

There is one clock, ``clk``, at 575 MHz (1.739 ns). Samples, symbols and
bits move on enable strobes in that domain.

``rst_n`` is the asynchronous chip reset, released through the two-flop
synchronizer ``pcpm_rst_sync``, the only flop chain that samples it. The
datapath reset is a flop of the same wrapper beside the synchronizer's
output stage, fed from its first stage and the soft reset (CTRL.SOFT_RST),
so it is asserted by either and leaves the chip reset at the same edge as
the registers. It clears every unit except
``pcpm_reg`` and the read side and output stage of ``pcpm_fs``.

The rates that size the design are listed below.

================================  ===========================================
Quantity                          Value
================================  ===========================================
Input sample rate                 at most one sample per 4 clocks, enforced
                                  by the input pacing
Resampler output                  4 samples per symbol, up to two outputs
                                  per input sample
Symbol period at 28.75 Msym/s     20 clocks
Per-symbol work budget            one symbol per 16 clocks sustained, an
                                  isolated 15-clock interval absorbed
================================  ===========================================

No unit needs backpressure from the next one. Each symbol-rate unit has a
one-symbol input register for the 15-clock case, and the matched filter has
an elastic input buffer. The only flow control in the block is the output
FIFO toward the AXI4-Stream consumer.

.. include:: arch/streams.rst

Physical design
===============

The ASAP7 build closes 575 MHz at the slow corner, where a 32-bit add stage
takes 1.1 ns and a 16 x 16 multiply 1.5 ns. A pipeline stage therefore holds
at most one multiply with no logic after it, or one add of up to about 32
bits with a small multiplexer. Arrays over 4,096 bits are reached through
``pcpm_ram_sp``, which maps them to the one-port fakeram macros and keeps
smaller ones in flops. The traceback memory (256 x 32) and the capture
memory (two 2048 x 39) are macros.
