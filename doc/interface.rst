==========================================
Menominee-GNSS Interface Specification
==========================================

.. contents::
   :depth: 2

1 Design
========

Menominee-GNSS is a GPS L1 C/A and SBAS baseband subsystem. Front-end
samples arrive at 16.368 Msps and are decimated to a 4.092 Msps tracking
stream and a 2.046 Msps snapshot stream. A 20 ms snapshot is searched by a
256-lane time-domain correlator. Up to 24 channels are tracked by two
time-shared engines. Dumps, discriminators, measurements and acquisition
results are written as 32-byte records into rings in system memory by an
AXI4 write master, and software programs the block over APB.

This document specifies what is seen at the ports and registers. Every
number that a test needs is given here once.

1.1 Units
---------

The top level ``mnm_top`` contains the units listed below.

================= ============================================================
Unit              Function
================= ============================================================
``mnm_fe``        sample crossing, fs/4 mix, blanking, AGC, decimation
``mnm_tbase``     receiver time, measurement epochs, PPS, timemark
``mnm_pwr``       clock-gate enables, power handshakes, 32.768 kHz counter,
                  sleep and wake sequence
``mnm_snap``      snapshot capture and replay
``mnm_acqcorr``   256-lane acquisition correlator (ACQ power domain)
``mnm_acqctl``    job queue, pass sequencing, peak list, results
``mnm_codegen``   code NCO, Gold generator and replicas, one per engine
``mnm_trkeng``    two tracking engines, context RAM, scheduler, commits
``mnm_loop``      dump store, discriminators, loop filters, lock, C/N0
``mnm_loop_post`` bit and lock stage (bit sync, bits, loss of lock,
                  reacquisition jobs)
``mnm_host``      APB registers, record FIFOs, AXI4 write master, interrupts
================= ============================================================

1.2 Units of measure
--------------------

The following units are used throughout.

============================ ==============================================
Quantity                     Unit
============================ ==============================================
receiver time                sample slot at 16.368 MHz (48 bits)
tracking sample *n*          slots 4n to 4n+3 (4.092 Msps)
tracking block *b*           tracking samples 64b to 64b+63 (256 slots)
snapshot sample *m*          slots 8m to 8m+7 of the capture (2.046 Msps)
carrier phase and frequency  cycles x 2^32, per tracking sample
code phase                   chip index 0 to 1022 plus 32-bit fraction
code rate                    chips x 2^32 per tracking sample
acquisition Doppler          cycles x 2^32 per snapshot sample
acquisition code phase       half chips 0 to 2045
============================ ==============================================

2 Clocks and Resets
===================

The block has three clocks. ``core_clk`` is exactly five times ``fe_clk``
because both come from one TCXO, but their phase relation is unknown.
Every crossing between the clocks goes through a two-flop synchronizer, a
Gray-coded count or the sample FIFO, so the three clocks are asynchronous
to one another for timing. The one exception is the sleep length M. The
core sets it in the cycle in which its sleep request rises and holds it
until the request falls, and the AON domain samples it without a
synchronizer only once it sees the synchronized request (Section 9.5.3).
The clocks and the logic on each are listed below.

============ ============= ===================================================
Clock        Frequency     Logic
============ ============= ===================================================
``core_clk`` 81.84 MHz     every unit, APB slave, AXI master
``fe_clk``   16.368 MHz    input register and write side of the sample FIFO
``aon_clk``  32.768 kHz    tick counter, clock request (always-on domain)
============ ============= ===================================================

Each reset input is active low, asserted asynchronously and released
synchronously by the reset synchronizer of its domain (two clock edges).
While ``scan_en`` is high the synchronizers pass the reset input straight
through. The effect of each reset asserted alone is given below.

============== ===============================================================
Reset          Effect
============== ===============================================================
``fe_rst_n``   Both sides of the sample FIFO are flushed. The core sees gap
               samples and refills before popping again (Section 4.1).
               Receiver time, tracking and every register keep running.
``core_rst_n`` Every core register returns to its reset value, receiver time
               restarts at 0, every channel is disabled, the job queue and
               the rings are emptied. The FIFO write side is held in reset
               by a synchronized copy of the core reset. ``pready``,
               ``awvalid`` and ``wvalid`` are low while it is asserted. A
               core reset must be applied together with a reset of the AXI
               slave port, and bursts in flight are lost.
``aon_rst_n``  The tick counter restarts at 0 and ``core_clk_req`` is
               asserted. Core logic sees the tick count jump, and a running
               calibration window is discarded (Section 9.3). A sleep in
               progress before receiver time is set at wake ends with
               receiver time marked unknown (Section 9.5.6).
============== ===============================================================

No port accepts a transfer while the logic behind it is in reset. The
first APB access may start in the first ``core_clk`` cycle after the
synchronized core reset is released.

While the core reset is asserted, every ``core_clk`` output is 0 except
the following:

* ``acq_iso_en`` and ``snap_iso_en``, which are 1;
* the AXI fields that Section 3 gives as constants;
* ``awaddr``, ``wdata`` and ``wlast``, which are not reset and are defined
  only while their valid is high.

``bready`` rises at the first ``core_clk`` edge after the release, which
also starts the slot strobe of slot 0 (Section 5.1). ``pready`` is high
only in the ready cycle of an APB access (Section 10.1). The earliest
access cycle is the first cycle after the release, which an access phase
held through the reset gets.
``core_clk_req`` is 1 while the AON reset is asserted.

The ACQ power domain has its own reset, driven by ``mnm_pwr``
(Section 9.2), which is asserted whenever the domain is off and is
released only after power is acknowledged, with its clock running, and
before the isolation clamps open.

3 Ports
=======

The ports of ``mnm_top`` are listed below. Inputs marked *async* are
synchronized inside the block.

============================ === ======= ========== ==========================
Port                         Dir Width   Clock      Function
============================ === ======= ========== ==========================
``core_clk``                 in  1                  core clock
``core_rst_n``               in  1       async      core reset
``fe_clk``                   in  1                  front-end sample clock
``fe_rst_n``                 in  1       async      front-end reset
``aon_clk``                  in  1                  32.768 kHz clock
``aon_rst_n``                in  1       async      always-on reset
``fe_i_sign``                in  1       fe_clk     I sign, 1 is negative
``fe_i_mag``                 in  1       fe_clk     I magnitude, 1 is 3
``fe_q_sign``                in  1       fe_clk     Q sign
``fe_q_mag``                 in  1       fe_clk     Q magnitude
``fe_valid``                 in  1       fe_clk     sample present
``fe_enable``                out 1       core_clk   front-end enable, FE_EN when
                                                    awake (Section 9.7.2)
``psel``                     in  1       core_clk   APB select
``penable``                  in  1       core_clk   APB enable
``pwrite``                   in  1       core_clk   APB write
``paddr``                    in  12      core_clk   APB byte address
``pwdata``                   in  32      core_clk   APB write data
``prdata``                   out 32      core_clk   APB read data
``pready``                   out 1       core_clk   APB ready
``pslverr``                  out 1       core_clk   APB error
``awid``                     out 4       core_clk   AXI write address ID, 0
``awaddr``                   out 32      core_clk   AXI write address
``awlen``                    out 8       core_clk   burst length, 7
``awsize``                   out 3       core_clk   beat size, 2 (4 bytes)
``awburst``                  out 2       core_clk   burst type, 1 (INCR)
``awlock``                   out 1       core_clk   0
``awcache``                  out 4       core_clk   4'b0011
``awprot``                   out 3       core_clk   3'b000
``awvalid``                  out 1       core_clk   AXI address valid
``awready``                  in  1       core_clk   AXI address ready
``wdata``                    out 32      core_clk   AXI write data
``wstrb``                    out 4       core_clk   4'b1111
``wlast``                    out 1       core_clk   last beat
``wvalid``                   out 1       core_clk   AXI data valid
``wready``                   in  1       core_clk   AXI data ready
``bid``                      in  4       core_clk   response ID
``bresp``                    in  2       core_clk   response
``bvalid``                   in  1       core_clk   response valid
``bready``                   out 1       core_clk   response ready
``irq``                      out 1       core_clk   level interrupt
``pps``                      out 1       core_clk   pulse per second
``timemark``                 in  1       async      timemark input
``acq_pwr_req``              out 1       core_clk   ACQ power request
``acq_pwr_ack``              in  1       async      ACQ power acknowledge
``acq_iso_en``               out 1       core_clk   ACQ isolation, 1 clamps
``snap_pwr_req``             out 1       core_clk   SNAP power request
``snap_pwr_ack``             in  1       async      SNAP power acknowledge
``snap_iso_en``              out 1       core_clk   SNAP isolation, 1 clamps
``core_clk_req``             out 1       aon_clk    core clock request
``core_clk_ack``             in  1       async      core clock running
``aon_wake_req``             in  1       aon_clk    wake request from the SoC
``scan_en``                  in  1                  scan enable, 0 in use
``cg_test_en``               in  1                  clock gates forced on
============================ === ======= ========== ==========================

The power handshakes are four-phase: a request rises, the acknowledge
rises, the request falls, the acknowledge falls. A request never changes
while it differs from its acknowledge, except that a core reset lowers
the ACQ and SNAP requests at once, so the SoC power controller must accept
a request that falls before its acknowledge has risen. ``core_clk_req``
falls only in sleep entry and rises at the end of the sleep (Section
9.5.3). ``aon_wake_req`` ends a sleep and is readable in
PWR_STATUS.WAKE_REQ. The AON domain samples it without a synchronizer, so
it must be driven from ``aon_clk``.

4 Sample Path
=============

4.1 Crossing and slots
----------------------

On every ``fe_clk`` edge the input register captures the five input bits
and writes them as one entry into an eight-entry asynchronous FIFO. The
core side creates one *slot* every five ``core_clk`` cycles, and receiver
time advances by one at every slot (Section 5.1). At each slot the core
side pops one entry, unless it is refilling.

After a reset of either side, and after the FIFO has been found empty at a
slot, the core side refills. While refilling it pops nothing and every slot
is a gap. Refilling ends once four entries are present, and popping starts
at the next slot. The receiver time of the first slot that pops after a
refill is held in FE_START. An entry whose valid bit is low, a slot at
which the FIFO is empty and a refill slot all give a *gap sample* whose I
and Q values are 0, and each gap slot is counted in FE_GAPS. A write into a
full FIFO is dropped and counted in FE_OVERFLOWS.

After a refill, input entry *k* (counted from the first entry written after
the FIFO became empty) is the sample of slot FE_START + k, for as long as
no further refill happens. The front-end model uses this relation.

4.2 Sample values
-----------------

An input sample has I and Q values of plus or minus 1 (magnitude bit 0) or
plus or minus 3 (magnitude bit 1). The sign bit 1 is negative. In 1-bit
mode (FE_CTRL.MODE_2BIT = 0) both magnitude bits are taken as 0, so values
are plus or minus 1.

4.3 Mix by fs/4
---------------

With FE_CTRL.MIX = 1 the sample of slot *s* is multiplied by j^s, and with
MIX = 2 by (-j)^s, where *s* is the receiver time of the slot. MIX = 1
moves a signal at -4.092 MHz to 0 Hz. For MIX = 1 the result (I', Q') for
s mod 4 = 0, 1, 2, 3 is (I, Q), (-Q, I), (-I, -Q), (Q, -I). For MIX = 2 it
is (I, Q), (Q, -I), (-I, -Q), (-Q, I). MIX = 0 and 3 leave the sample
unchanged. Gap samples stay 0.

4.4 Pulse blanking
------------------

Blanking acts only when FE_CTRL.BLANK_EN = 1 and MODE_2BIT = 1. A slot is
*high* if it is not a gap and its I or Q magnitude bit is set (after the
mix, which keeps magnitudes). Let c(s) be the number of high slots among
slots s - W + 1 to s, where W = BLANK_CFG.WINDOW_M1 + 1 (1 to 32). Slots
before blanking was last enabled count as not high. The slot *triggers* if
BLANK_CFG.THRESHOLD is not 0 and c(s) is at least THRESHOLD. A triggering
slot is blanked, and so are the HOLD slots that follow it, where
BLANK_CFG.HOLD is 0 to 65535. A trigger during a hold restarts the hold. A
blanked slot has I and Q values of 0 and is counted in FE_BLANKED. Gap
slots are never counted as blanked.

A write of FE_CTRL or BLANK_CFG applies from the first slot strobed after
its access cycle. The slot strobed in the access cycle or in the two
cycles before it can use the old or the new value of each field. A hold
already running keeps its length, and blanking that is switched on starts
with no hold.

4.5 AGC statistics
------------------

While AGC_WINDOW is not 0, the sample path counts, over windows of
AGC_WINDOW slots, four events on the mixed and blanked samples: I value
+3 or -3, I value greater than 0, Q value +3 or -3, Q value greater than 0.
A window starts at the first slot whose strobe comes at least two core
cycles after the AGC_WINDOW write, and restarts at the slot after each
window ends. A slot strobed in the cycle after the write still counts in
the old window, which ends there if its count equals the new AGC_WINDOW
and otherwise ends without a result.
At the end of a window the four counts are copied into AGC_I_MAG,
AGC_I_POS, AGC_Q_MAG and AGC_Q_POS and the AGC interrupt cause is set.

4.6 Decimation
--------------

Tracking sample *n* is formed from slots 4n to 4n+3, and a snapshot sample
from slots s to s+7 with *s* a multiple of 8, so the decimator phase
follows receiver time. The I values (after mix and blanking) of the slots
are summed, and likewise Q. Each sum is requantized to 2-bit sign and
magnitude as follows:

* sign is 1 if the sum is negative, 0 if it is positive, and equal to the
  lowest bit of *n*, or of s / 8 for the first slot *s* of the snapshot
  sample, if the sum is 0, so that gaps and zero sums carry no DC;
* magnitude is 1 if the absolute value of the sum is at least the
  threshold (FE_CTRL.DEC4_THR for tracking, DEC8_THR for snapshot).

The threshold of a sample is the one that applies to its last slot under
the write rule of Section 4.4.

Sample *n* is delivered to the tracking engines within 8 core cycles after
the slot 4n+3 strobe, and a snapshot sample to the snapshot within 8 cycles
after the slot s+7 strobe.

5 Receiver Time and Measurements
================================

5.1 Receiver time
-----------------

Receiver time is a 48-bit count of slots. It is 0 after a core reset and
advances by one every five ``core_clk`` cycles. The *slot strobe* of slot
*t* is the core cycle in which receiver time becomes *t*. The strobe of
slot 0 comes in the first cycle after the core reset is released. Reading
RXTIME_LO returns bits 31:0 and copies bits 47:32 of the same value into
RXTIME_HI, so a read of RXTIME_LO followed by RXTIME_HI is atomic. A read
returns the receiver time of its access cycle, so a read in the strobe
cycle of slot *t* returns *t*.

5.2 Measurement epochs
----------------------

With MEAS_CTRL.MEAS_EN = 1, a measurement epoch occurs at every slot *t*
that is a multiple of PERIOD_MS x 16368, lies at least 512 slots after
the receiver time of the cycle that follows the write setting MEAS_EN, and
is not before the resume block of the last sleep (Section 9.7.3). Its
*latch sample* is tracking sample L = t / 4, in block L / 64 at position L
mod 64.

Each engine captures, for every channel it processes in the latch block,
the carrier phase, carrier frequency, chip index and code fraction of the
latch sample (the values used for sample L, Section 6.2). The block report
of the latch block gives the carrier wraps and the code epoch of samples up
to and including L apart from those after L (Section 6.6). ``mnm_tbase``
holds, per channel, the carrier cycle count and the code epoch count. It
adds the part up to L, forms the measurement record, and then adds the
rest, so a record never pairs a phase with a count from the other side of
the latch.

Once every channel scheduled in the latch block has reported it, one
MEAS_HDR record and then one MEAS record per scheduled channel, in
ascending channel order, are written to the measurement ring. A MEAS_HDR
is written even when no channel is scheduled. The epoch count in the
records is the value of MEAS_COUNT before the epoch (0 for the first epoch
after reset), and MEAS_COUNT advances once the epoch's last record has been
taken. If a channel has not reported the latch block by the time receiver
time is three blocks past it (for example because it was disabled), the
epoch is closed with the channels that did report. Clearing MEAS_EN
cancels an epoch that is not yet complete, that is, one whose scheduled
channels have not all reported the latch block and that the three-block
rule has not closed. A complete epoch writes its records whatever MEAS_EN
does. Across a sleep the three-block rule is suspended for an epoch whose
latch block has not started, and that epoch is moved past the resume block
(Section 9.7.3). Records of epoch *e* are all written before any record of
epoch *e* + 1. The counts of a channel are set to 0 when a full commit
takes effect (Section 6.5).

For channel *c* at latch sample L the record gives:

* code epochs N_code, the number of samples n at or before L, since the
  last full commit, with an epoch (Section 6.3), and the chip index and
  code fraction of sample L, so the code phase is
  N_code x 1023 + chip + fraction / 2^32 chips;
* carrier cycles W, the sum of the wraps of samples at or before L since
  the last full commit, and the carrier phase of sample L, so the
  accumulated carrier is W + phase / 2^32 cycles.

Both counts are kept modulo 2^32. Each propagation since the last full
commit adds its whole cycles and code epochs to them (Section 9.7.7).

5.3 PPS
-------

With PPS_CTRL.EN = 1, ``pps`` rises PPS_CTRL.OFFSET core cycles (0 to 4)
after the slot strobe of slot PPS_TIME and stays high for PPS_CTRL.WIDTH
slots (0 is taken as 1). With PPS_PERIOD not 0 it repeats at PPS_TIME +
k x PPS_PERIOD. A pulse whose slot has passed before it becomes due, for
example because EN was set late, is skipped, and the next one is due one
period later. Passed pulses are skipped at one per slot, so the pulse at
PPS_TIME + k x PPS_PERIOD can be skipped as well if it is due within k
slots of the EN write. An OFFSET written while EN is 1 is used from the
cycle after its access cycle. A pulse that has not risen by that cycle
rises OFFSET cycles after its slot strobe by the new value, or is skipped
if that rise would come in that cycle or earlier. A pulse that is high
then ends at the new offset, and its width can differ from WIDTH by one
slot in either direction. PPS_TIME is loaded while EN is 0, so a PPS_TIME
written while EN is 1 takes effect only after EN is cleared and set again.
A PPS_PERIOD write sets the distance from the next pulse to the one after
it, where the next pulse is the first that rises three or more cycles after
the access cycle of the write. A PPS_PERIOD of 0 written that early makes
that pulse the last one. A sleep ends the pulse in progress and moves the next pulse past
the resume block (Section 9.7.4).

5.4 Timemark
------------

A rising edge on ``timemark`` is synchronized by two ``core_clk`` flops and
detected in the next cycle. The receiver time of that cycle and its phase
(core cycles since the slot strobe, 0 to 4) are stored in TMARK_LO and
TMARK_HI, TMARK_HI.VALID is set (a read of TMARK_HI clears it), the
timemark interrupt cause is set, and
an EVENT record (code TIMEMARK) is written to the measurement ring. The
stored value lies two to three core cycles after the edge at the pin. The
input must stay high and then low for at least four core cycles each. Up
to four EVENT records can wait while measurement records are being
written, so timemarks should be at least 1,200 core cycles apart. A
timemark that finds four records waiting makes no record but still
updates TMARK_LO and TMARK_HI and sets its interrupt cause. One that comes
while receiver time is not known during a sleep has no effect at all.
Both are lost, counted in TMARK_LOST and flagged in the next EVENT record
(Section 9.7.6).

6 Tracking
==========

6.1 Schedule
------------

Tracking samples are grouped into blocks of 64. While block *b* + 1 is
being filled, the engines process block *b*. At each block boundary the
enabled channels are dealt alternately to the two engines in ascending
channel order (the first to engine 0, the second to engine 1, and so on).
Each engine processes its channels one after the other, one sample per
cycle. A channel is processed against the whole block, so the results
below do not depend on which engine or slot it gets.

The schedule of block *b* is fixed at its block boundary (Section 9.6.1),
which comes 1 to 9 core cycles after the strobe of slot 256b + 255,
because the last sample of the block reaches the engines within 8 cycles
of that strobe (Section 4.6). Processing of block *b* starts in the next
cycle, the cycle of its ``trk_tbase_mask`` strobe, and is complete by the
block boundary of block *b* + 1. A channel sends its dump, if it has one,
and its block report at the end of its own processing. The channel dealt
to an engine in place *k* (0 for the first) sends them at least
64 (*k* + 1) and at most 64 (*k* + 1) + 96 cycles after the mask strobe
of the block.

6.2 Channel state and wipeoff
-----------------------------

Each channel holds a carrier phase P and frequency F (32 bits, F signed),
a code chip index C (0 to 1022), a code fraction R and a code rate V (32
bits, unsigned), the Gold generator state for chip C + 2, a chip history,
a generation number, ten accumulators of 18 bits and its mode. For each
tracking sample *n* in order the engine does the following.

1. Wipeoff. With p = P[31:28], the sample values I and Q (plus or minus 1
   or 3) give I' = I x COS[p] + Q x SIN[p] and Q' = Q x COS[p] - I x SIN[p]
   with the tables below.
2. Replicas. For each replica *r* the chip is that of index
   floor(C + R / 2^32 + o_r / 256) modulo 1023, where the offsets o_r are
   +D_VE, +D_E, 0, -D_E and -D_VE for very early, early, prompt, late and
   very late (CH_SPACING). Only the top eight bits of R take part, so the
   index is C + floor((R[31:24] + o_r) / 256).
3. Epoch. If sample *n* has an epoch (Section 6.3), each accumulator is
   copied into a dump and then set to the contribution of sample *n* alone.
   Otherwise the contribution is added. The contribution to the I and Q
   accumulators of replica *r* is I' x c_r and Q' x c_r, where c_r is
   +1 for a chip bit 0 and -1 for a chip bit 1. Accumulators wrap in two's
   complement.
4. Update. P = P + F and R = R + V, modulo 2^32. A carry out of R advances
   C by one, from 1022 to 0.

The wipeoff tables, indexed by p from 0 to 15, are
round(4 cos((p + 1/2) pi / 8)) and round(4 sin((p + 1/2) pi / 8)):

===== == == == == == == == == == == == == == == == ==
p     0  1  2  3  4  5  6  7  8  9  10 11 12 13 14 15
===== == == == == == == == == == == == == == == == ==
COS   4  3  2  1  -1 -2 -3 -4 -4 -3 -2 -1 1  2  3  4
SIN   1  2  3  4  4  3  2  1  -1 -2 -3 -4 -4 -3 -2 -1
===== == == == == == == == == == == == == == == == ==

The same tables are used by the acquisition correlator.

6.3 Gold codes, epochs and wraps
--------------------------------

The C/A generator has registers g1 and g2 of stages 1 to 10, stage 10
being the output. The chip bit is g1[10] xor g2[10]. Each step shifts both
registers towards stage 10 with new g1[1] = g1[3] xor g1[10] and new
g2[1] = g2[2] xor g2[3] xor g2[6] xor g2[8] xor g2[9] xor g2[10]. Chip 0 of
a code is the output with g1 all ones and g2[s] = G2_INIT[10 - s], so
G2_INIT bit 0 holds stage 10. G2_INIT is supplied by software for GPS and
SBAS PRNs alike, and 0 is not a valid value.

Sample *n* has an *epoch* if the update from sample n-1 to sample *n*
carried C from 1022 to 0. It has a carrier *wrap* of +1 if F is not
negative and that update made P[31:0] smaller as an unsigned number, of -1
if F is negative and the update made P larger, and of 0 otherwise. The
first sample after a full commit has neither.

6.4 Dumps
---------

The ten accumulators copied at an epoch form a *dump*, which carries the
channel, its generation and the block and position of the epoch sample.
It covers the samples from the previous epoch sample up to the sample
before the epoch. After a full commit the first epoch restarts the
accumulators and gives no dump, so every dump covers one whole code
period. A channel's dumps come at least 63 blocks apart while its code
rate is at most 0x40F00000, 1.5 % above the nominal 0x40000000. Every dump
goes to ``mnm_loop``, which writes a DUMP record and then a DISC record for
it to the measurement ring when the channel is in host-loop mode. Dumps of
a channel are delivered in epoch order and exactly once.

6.5 Commits
-----------

Software programs one channel at a time through the shadow registers
(CH_PRN to CH_MODE) and CH_COMMIT, which names the channel and the kind of
commit. The three kinds are given below.

============ ================================================================
Kind         Effect when it takes effect at the start of block *b*
============ ================================================================
FULL (0)     Sets every channel field from the shadow registers, enables the
             channel, clears the accumulators and the first-epoch state,
             increments the generation modulo 256 (0 after a core reset),
             and sets the channel's measurement counts to 0. Sample 64b is
             processed with the shadow values, without an epoch or a wrap.
RATE (1)     Sets F and V only. Phases, accumulators, Gold state and
             generation continue, so no dump is cut short.
DISABLE (2)  Removes the channel from the schedule, so an epoch at sample
             64b or later gives no dump. A dump of an earlier block is
             still delivered, and a loop update aimed at block *b* or
             later is dropped. The bit and lock state of the channel is
             settled when the commit is accepted (Section 7.12).
============ ================================================================

A commit is *pending* from the CH_COMMIT write until it takes effect.
CH_STATUS.PENDING falls at the block boundary of block *b* for a DISABLE
commit, and for a FULL or RATE commit when the channel's context is
fetched for block *b*, at the start of its processing (Section 6.1). The
engines and the bit and lock stage see the commit in the *commit cycle*,
the cycle after the access cycle of the write. A FULL or RATE commit, and
a DISABLE commit of an enabled channel, take effect at the first block
whose block boundary comes after the commit cycle. The boundary of block
*b* comes 1 to 9 cycles after the strobe of slot 256b + 255 (Section 6.1),
so the block of effect depends on the access cycle as given
below.

======================================== ===================================
Access cycle of the CH_COMMIT write      Block of effect
======================================== ===================================
8 or more cycles after the strobe of     *b*
slot 256b - 1, and before the strobe of
slot 256b + 255
in the cycle of the strobe of slot       *b* or *b* + 1
256b + 255 or up to 7 cycles after it
======================================== ===================================

A DISABLE commit of a disabled channel completes at once, and a RATE
commit of a disabled channel is refused. A DISABLE commit is accepted by
the bit and lock stage in its commit cycle for an enabled and a disabled
channel alike (Section 7.12), which is before the block boundary at which
the engines leave the channel out. CH_COMMIT_BLOCK gives the low 32 bits
of the block at which the last commit took effect. A pending commit
completes within 2 x 1280 core cycles. Across a sleep the limit holds from
the block boundary of the resume block R, for every commit written before
it (Section 9.6.1).

6.6 Block reports
-----------------

For every channel and block it processes, an engine reports to
``mnm_tbase`` the sum of the wraps of all 64 samples, whether one of them
had an epoch, and whether a full commit took effect at the block. In the
latch block the report also gives the sum of the wraps and the epoch of
the samples after the latch sample alone, and the values captured at the
latch sample, so the part up to and including the latch sample is the
difference.

7 Loops
=======

For each dump, ``mnm_loop`` computes three discriminators with the
fixed-point operations below, and writes them in a DISC record when the
channel is in host-loop mode. Values are integers and >>> is an arithmetic
right shift.

7.1 CORDIC
----------

The vectoring CORDIC takes a pair (x, y) of signed integers of at most 20
bits and a start angle z. Angles are in units of 2^-16 cycle (16 bits,
wrapping). The steps are:

1. If x < 0, then x = -x and y = -y and z = z + 0x8000.
2. x and y are extended to 24 bits and shifted left by 2.
3. For i = 0 to 13: if y >= 0, then x, y, z become x + (y >>> i),
   y - (x >>> i), z + A[i]; otherwise x - (y >>> i), y + (x >>> i),
   z - A[i], using the values of x and y from before the step.
4. The angle is z. The magnitude is x >>> 2, which includes the CORDIC gain
   of about 1.6468.

A[i] = round(2^16 x atan(2^-i) / (2 pi)): 8192, 4836, 2555, 1297, 651, 326,
163, 81, 41, 20, 10, 5, 3, 1.

7.2 Discriminators
------------------

The discriminators use the prompt, early and late sums of the dump.

PLL
  The two-quadrant arctangent of (P_I, P_Q): the CORDIC of
  (P_I, P_Q) with z = 0, where step 1 is applied without adding 0x8000.
  The result is in units of 2^-16 cycle and lies within plus and minus
  18181, the sum of A[i]. Short vectors near the y axis go beyond plus and
  minus 0x4000, and the vector (0, 0) gives 18181.

FLL
  With the previous dump's prompt (I1, Q1) of the same channel and
  generation, cross = I1 x P_Q - Q1 x P_I and dot = I1 x P_I + Q1 x P_Q.
  Both are shifted right arithmetically by s, the smallest shift that
  brings both into the range -2^19 to 2^19 - 1. The FLL value is the
  two-quadrant CORDIC angle of (dot, cross) as for the PLL, in units of
  2^-16 cycle per code period. Without a previous dump of the same
  generation it is 0 and the record flag FLL_VALID is 0.

DLL
  M_E and M_L are the CORDIC magnitudes of (E_I, E_Q) and (L_I, L_Q).
  The value is ((M_E - M_L) x 2^15) / (M_E + M_L), with the quotient of
  the magnitudes truncated toward 0 and the sign applied afterwards, or 0
  when M_E + M_L is 0. A result of 2^15 is saturated to 32767. It is in
  units of 2^-15.

The prompt magnitude, the CORDIC magnitude of (P_I, P_Q), is also
reported.

7.3 Hardware loops
------------------

A channel with CH_MODE.HOST_LOOP = 0 is in *hardware-loop* mode. Its
carrier frequency F and code rate V are set by ``mnm_loop`` through loop
updates, and no DUMP or DISC record is written for it. A channel in
host-loop mode gets its DUMP and DISC records, and its NCO rates are left
to the host, so it never receives a loop update. The lock detectors and
the C/N0 estimator (Sections 7.6 and 7.7) run for every channel in both
modes. A channel moves between the two modes only by a FULL commit.

The loop keeps a state for each channel. A dump is the *first* of its
generation when the channel has had no dump since the core reset, or when
its generation differs from that of the channel's previous dump. The
first dump initializes the state from the rates F_d and V_d that the dump
carries (the carrier frequency and code rate in force at its epoch
sample), and is then processed like any other dump:

========================== ================================================
State                      Value at the first dump of a generation
========================== ================================================
A, A_F, C                  0
B                          F_d x 2^16 (F_d taken as signed)
F0, V0                     F_d, V_d
previous prompt            none, so FLL_VALID is 0
lock filters               set from this dump (Section 7.6)
PHASE_LOCK, CODE_LOCK      0
hold count H               64, so the FLL assists from the first interval
C/N0 window, C/N0          empty, 0
bit sums                   none
========================== ================================================

A FULL commit starts a new generation (Section 6.5), so the loop restarts
from the rates that the host wrote, and an update still in flight for the
old generation is dropped by the engines. A RATE commit keeps the
generation, because a host-loop channel makes one every code period and
its FLL, lock filters and C/N0 window must continue across it. The loop
takes no account of the rates of a RATE commit to a hardware-loop channel,
so its next update overrides them. Software restarts a hardware loop with
a FULL commit.

7.3.1 Update interval
^^^^^^^^^^^^^^^^^^^^^

The loop filters are stepped once per *interval* of N code periods. The
interval is normally one code period (N = 1), and its inputs are the ten
sums of the dump itself. With LOOP_CTRL.BIT_UPDATE = 1, a hardware-loop
channel whose bit sync has been found (Section 7.8) uses the bit as its
interval: N = 20 with a shift s = 7 for GPS, and N = 2 with s = 4 for
SBAS (CH_MODE.SBAS = 1). Bit sync supplies the index ph of the dump
within its bit (0 to N - 1). The loop counts the dumps summed so far in
the current bit as *k*, which is 0 at the first dump of a generation.
At the first dump of a generation the bit sync state still describes the
previous generation, so that dump is taken as not synchronized. Each
bit-mode dump is handled by the first rule below that matches.

=========================== ================================================
Condition                   Action
=========================== ================================================
ph = 0                      bit sums = r(dump), k = 1
k = ph and k is not 0       bit sums = bit sums + r(dump), k = k + 1
otherwise                   the dump is an interval of its own (N = 1), and
                            k = 0
=========================== ================================================

A dump that is not a bit-mode dump, such as one handled while BIT_UPDATE
is 0, is an interval of its own and sets k to 0, so clearing BIT_UPDATE
discards the bit being summed.

Here r(x) = (x + 2^(s-1)) >>> s is applied to each of the six prompt,
early and late sums of the dump, and the bit sums are kept in 16 bits,
which they never exceed. When k reaches N the bit is complete, k is set
to 0, and the interval closes with the six bit sums, sign-extended, as
its prompt, early and late inputs. A dump that leaves k between 1 and
N - 1 closes no interval. It steps no filter and sends no update.

The discriminators of an interval are those of Section 7.2 applied to its
inputs. For the FLL, the previous prompt is the prompt input of the
channel's previous interval. FLL_VALID is 1 only when that interval
belongs to the same generation and has the same N, so the first bit
interval after one-period intervals has e_f = 0. A host-loop channel
always has N = 1, which gives exactly the DISC values of Section 7.2.

Bit intervals step the carrier loop with their own coefficients, the bit
set of Section 7.4. The code loop uses the same coefficients for every N.

7.3.2 Update timing
^^^^^^^^^^^^^^^^^^^

Every interval of a hardware-loop channel ends with one update carrying
the channel, its generation, the new carrier frequency F_new and code
rate V_new, and a target block k_e + D, where k_e is the block of the
epoch sample of the dump that closes the interval and

    D = 10 blocks.

The engines apply F_new and V_new from the first sample of the target
block (tracking sample 64 (k_e + D)) and drop the update if the channel's
generation has changed or the channel is disabled. Updates are never
applied early. The loop takes at most 320 core cycles per dump, and a
host-loop dump adds at most two record handshakes of 48 cycles. With all
24 epochs in one block the last update is ready 24 x (320 + 96) = 9,984
cycles after the first dump arrives, inside the 12,800 cycles of D blocks.
Because a channel's dumps are at least 63 blocks apart, every update is in
force before the channel's next epoch, so the next dump carries F_new and
V_new.

7.4 Carrier loop
----------------

The carrier loop is a third-order PLL assisted by a second-order FLL. Its
gains are coefficients that software computes. A coefficient register
holds a mantissa M ([15:0], unsigned) and a shift S ([20:16]), and the
term of coefficient K on a signed integer x is

    K(x) = (M x x) >>> S,

formed exactly and rounded toward minus infinity by the shift. The state
of a channel is A, the PLL frequency step per code period (32 bits,
signed), A_F, the FLL frequency step per code period (32 bits, signed),
and B, the filter frequency (48 bits, signed), all in units of 2^-16
carrier LSB (Section 1.2). With e_p the PLL value, e_f the FLL value, F_d
the carrier frequency that the dump closing the interval carries and N
the interval length, an interval steps the loop as follows:

1. u = N x e_p.
2. The FLL assists (g = 1) when LOOP_CTRL.FLL_EN = 1 and the hold count H
   that the channel's previous dump left is 64 (Section 7.6), and g = 0
   otherwise.
3. h = F_d - bits [47:16] of B (as the previous interval left it), as a
   signed 32-bit value (modulo 2^32), clamped to -2^20 to 2^20 - 1.
4. e_g = e_f + N x ((h x 4092) >>> 16) when FLL_VALID is 1, and e_g = 0
   when it is 0.
5. A = A + PLL_K1(u), modulo 2^32.
6. A_F = A_F + FLL_K1(e_g), modulo 2^32, when g = 1, and A_F = 0 when
   g = 0.
7. B = B + N x (A + A_F) + PLL_K2(u) + g x FLL_K2(e_g), modulo 2^48, with
   the new A and A_F sign-extended and summed exactly.
8. F_new = bits [47:16] of (B + PLL_K3(e_p)) modulo 2^48.

The steps above take PLL_K1, PLL_K2, PLL_K3, FLL_K1 and FLL_K2 for an
interval of N = 1. A bit interval (N = 20 or 2, Section 7.3.1) takes
PLL_BIT_K1, PLL_BIT_K2, PLL_BIT_K3, FLL_BIT_K1 and FLL_BIT_K2 in their
place. The loop state carries over unchanged when the set changes.

The FLL value measures the carrier against the NCO, which the PLL's
proportional term holds away from B while it turns the phase. Step 4 adds
that offset back (h carrier LSB over 4092 samples), so the FLL acts on the
error of B and does not resist the PLL. Without it, a PLL narrower than
the FLL is held 40 to 60 degrees off for seconds and lock is not declared.
The FLL keeps its frequency step in A_F and drops it when it stops,
because at 35 dB-Hz the step it has gathered can be wrong by a few hundred
Hz/s, more than a narrow PLL can take over.

The FLL hands over to the PLL when the phase lock detector declares lock,
and takes part again only after the flag has stayed clear for 64 dumps.
A short loss of the flag from detector noise at low C/N0 therefore leaves
the PLL alone, because the FLL's first steps would break a lock that still
holds.

The coefficients place the closed PLL at
s^3 + 2 w_p s^2 + 2 w_p^2 s + w_p^3, whose complex poles have a damping of
0.5, and give a second-order FLL. For a noise bandwidth B_p of the PLL and
B_f of the FLL they are the following, with S_F = 2^32 / 4.092 MHz
(carrier LSB per Hz), T = 1 ms, w_p = 1.2 x B_p (the noise bandwidth of
this form is 5 w_p / 6) and w_f = B_f / 0.53 (rad/s):

=========== ================================= ======== ================
Register    Value                             Reset    Reset meaning
=========== ================================= ======== ================
PLL_K1      w_p^3 x T^2 x S_F                 6.121    B_p = 15 Hz
PLL_K2      2 x w_p^2 x T x S_F               680.1    B_p = 15 Hz
PLL_K3      2 x w_p x S_F                     37786    B_p = 15 Hz
FLL_K1      w_f^2 x T x S_F                   373.7    B_f = 10 Hz
FLL_K2      sqrt(2) x w_f x S_F               28007    B_f = 10 Hz
PLL_BIT_K1  as PLL_K1                         0.2267   B_p = 5 Hz
PLL_BIT_K2  as PLL_K2                         75.57    B_p = 5 Hz
PLL_BIT_K3  as PLL_K3                         12595    B_p = 5 Hz
FLL_BIT_K1  as FLL_K1                         14.95    B_f = 2 Hz
FLL_BIT_K2  as FLL_K2                         5601     B_f = 2 Hz
=========== ================================= ======== ================

The formulas hold in hertz for every N, because u and N x A scale with the
interval. The PLL is reset to 15 Hz for the dynamics that a tracker meets
(the ramp response below). A bit
interval should keep B_p x N x T at or below 0.1 and B_f x N x T well
below it, because the loop is updated only once per bit and the FLL value
of a 20 ms interval is ambiguous beyond plus and minus 12.5 Hz. The bit
set is reset to B_p = 5 Hz and B_f = 2 Hz, which gives B_p x N x T = 0.1
for GPS and 0.01 for SBAS, so the loop at reset stays stable with
BIT_UPDATE = 1. The bit set applies to SBAS bit intervals too.

The reset gains give the responses below. They were measured by
``make model`` on the model's fixed-point and floating-point loops, which
gave the same figures, with a 60 dB-Hz signal without data bits and the
NCO started off the truth by the step. The PLL runs alone (FLL_EN = 0)
except in the pull-in.

=================================== ======================================
Stimulus                            Response
=================================== ======================================
150 Hz frequency step with the FLL  phase lock held from 548 ms, carrier
                                    within 1 Hz from 578 ms
5 Hz frequency step                 peak phase error 32.5 degrees, within
                                    1 degree from 489 ms, frequency
                                    overshoot 1.8 Hz
10 Hz/s frequency ramp              peak phase error 4.5 degrees, within
                                    1 degree from 230 ms
=================================== ======================================

In ``make model`` a channel locked with one-period intervals and then
switched to BIT_UPDATE = 1, with every other register at reset, keeps
phase lock for 1.2 s of bit intervals in both loops. Its carrier error
stays within 4.8 Hz at 35 dB-Hz and within 0.4 Hz at 45 dB-Hz.

Bit sync does not wait for phase lock at reset (BSYNC_CFG.PLOCK_REQ = 0).
Near 35 dB-Hz it can be found while the FLL is still pulling in, and a
channel that enters bit intervals then may not pull in, because the FLL
value of a bit interval aliases beyond 12.5 Hz. Software that sets
BIT_UPDATE before its channels are locked should therefore set PLOCK_REQ.
With PLOCK_REQ = 1 and BIT_UPDATE set from the FULL commit, the 35 dB-Hz
channel of ``make model`` enters bit intervals at 959 ms and then keeps
phase lock with its carrier error within 0.9 Hz.

7.4.1 Pull-in time
^^^^^^^^^^^^^^^^^^

After a FULL commit of a hardware-loop channel the FLL pulls the carrier
in and hands over to the PLL. The time to phase lock is bounded under the
following conditions:

* one-period intervals (LOOP_CTRL.BIT_UPDATE = 0), with FLL_EN, FLL_K1,
  FLL_K2, LOCK_SHIFT and PLOCK_THR at their reset values;
* PLL gains of the reset form with B_p = 15 Hz, or of the better-damped
  form above with w from 6 to 18 rad/s (a noise bandwidth of 5 to 15 Hz);
* a carrier frequency error of at most 150 Hz at the FULL commit and a
  Doppler rate of at most 0.4 Hz/s.

Times are counted from the start of the block at which the FULL commit
takes effect (Section 6.5). The bounds and the code error at the commit
that each allows are given in the table below.

=========== ========== ========================================================
Signal C/N0 Code error Phase lock
=========== ========== ========================================================
45 dB-Hz    0.5 chip   PHASE_LOCK is 1 after every dump whose epoch is 800 ms
and above              or more after the commit, and the FLL no longer assists
                       (H = 0).
35 dB-Hz    0.2 chip   PHASE_LOCK is 1 after at least one dump whose epoch is
                       100 ms to 2 s after the commit. Detector noise can clear
                       it later for a time, so no bound holds for every dump.
=========== ========== ========================================================

The first dump of a generation sets the lock filters from its own sums
(Section 7.6) and can declare phase lock at once. The FLL then stays idle
until the flag has been clear for 64 dumps, which the bounds include.

7.5 Code loop
-------------

The code loop is a first- or second-order DLL on the normalized
early-minus-late value e_d of Section 7.2, aided by the carrier. Its
state is C (32 bits, signed, units of 2^-16 code-rate LSB). After the
carrier step of the same interval:

1. v = N x e_d.
2. If LOOP_CTRL.DLL_ORDER2 = 1, C = C + DLL_K2(v), modulo 2^32.
3. d = F_new - F0 as a signed 32-bit value (modulo 2^32), clamped to
   -2^25 to 2^25 - 1.
4. X = V0 x 2^16 + C + DLL_K1(e_d) + CODE_AID(d), modulo 2^48, with V0
   unsigned and the other terms signed.
5. V_new = bits [47:16] of X.

CODE_AID is 2^16 / 1540, the ratio of the code rate to the L1 carrier in
these units. For an early-late spacing of one chip (CH_SPACING.EARLY =
0x80), e_d / 2^16 is the code error in chips near lock. For a noise
bandwidth B_d and S_V = 2^32 / 4.092 MHz (code-rate LSB per chip/s), the
coefficients are as follows, with w_d = B_d / 0.53:

========= ============================================= ======== ==========
Register  Value                                         Reset    Meaning
========= ============================================= ======== ==========
DLL_K1    4 x B_d x S_V (first order),                  4198.4   B_d = 1 Hz,
          sqrt(2) x w_d x S_V (second order)                     first order
DLL_K2    w_d^2 x T x S_V                               3.737    B_d = 1 Hz
CODE_AID  2^16 / 1540                                   42.556
========= ============================================= ======== ==========

7.6 Lock detectors
------------------

Both detectors use the dump's own prompt and very early and very late
sums, in both modes and whatever the interval. For every dump:

* p = (P_I^2 + P_Q^2) >>> 12, the prompt power.
* q = (P_I^2 - P_Q^2) >>> 12, its in-phase excess.
* n = (VE_I^2 + VE_Q^2 + VL_I^2 + VL_Q^2) >>> 13, the noise power.

The very early and very late correlators serve as the noise reference, so
CH_SPACING.VERY_EARLY must place them at least one chip from the prompt
(the reset value 0x100 does). The filters P_f, Q_f and N_f have eight
fraction bits. At the first dump of a generation they are set to
p x 2^8, q x 2^8 and n x 2^8. At every later dump, with h =
LOOP_CTRL.LOCK_SHIFT,

    P_f = P_f + ((p x 2^8 - P_f) >>> h),

and likewise Q_f from q and N_f from n, in exact signed arithmetic. Then
the flags change as follows, each against the channel's flag before the
dump:

============ ======================================= =======================
Flag         Set when it is 0 and                    Cleared when it is 1 and
============ ======================================= =======================
PHASE_LOCK   Q_f >= (P_f >>> 8) x PLOCK_THR.ON       Q_f < (P_f >>> 8) x
                                                     PLOCK_THR.OFF
CODE_LOCK    P_f >= (N_f >>> 8) x CLOCK_THR.ON       P_f < (N_f >>> 8) x
                                                     CLOCK_THR.OFF
============ ======================================= =======================

The hold count H of the channel counts the consecutive dumps that left
PHASE_LOCK at 0, up to 64. After every dump, H = 0 if the dump left
PHASE_LOCK at 1, and H = min(64, H + 1) otherwise. It is 64 before the
first dump of a generation, and it decides whether the FLL assists
(Section 7.4).

PLOCK_THR.ON and OFF are the normalized estimate (I^2 - Q^2) / (I^2 + Q^2)
in units of 2^-8, which is cos 2(phase error) less the noise share.
CLOCK_THR.ON and OFF are the ratio of prompt to noise power in units of
2^-8. The reset values lock the phase at 0.5 and release it at 0.3, and
lock the code at a power ratio of 3.0 (about 33 dB-Hz) and release it at
1.6 (about 28 dB-Hz).

7.7 C/N0
--------

The estimator sums the prompt power p of Section 7.6 and the quadrature
noise power

    m = (VE_Q^2 + VL_Q^2) >>> 12

over a window of W = 2^LOOP_CTRL.CN0_LOG dumps into S_p and S_n. The
window starts empty at the first dump of a generation, which is its first
member, and starts empty again after each estimate. A window is complete
at the first dump that brings its number of members to W or more, with W
as that dump is handled, so a smaller CN0_LOG written while a window is
open completes it at its next dump. At the dump that completes a window,
with S = S_p - S_n,

    cn0 = min(65535, max(0, (((L(S) - L(S_n)) x 771) >>> 8) + 8128)),

or cn0 = 0 if S <= 0 or S_n = 0. The result is in units of 2^-8 dB-Hz,
and 771 is 256 x 10 log10(2) rounded. The offset 8128 is 256 x 31.75 and
adds 30 dB for the 1 ms period and 1.75 dB for the signal-to-noise ratio
that the sample path loses before the correlators (the 2-bit samples,
their requantization after decimation, the carrier table and a replica of
four samples per chip). L(x), for x >= 1, is 256 x e + TL[f], where e is
the position of the leading one of x and f is the five bits below it
(bits e - 1 to e - 5, with bits below bit 0 taken as 0). The table TL[f]
= round(256 x log2(1 + (f + 0.5) / 32)) is:

===== === === === === === === === === === === === === === === === ===
f     0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
TL    6   17  28  38  49  59  68  78  87  96  105 113 122 130 138 146
f     16  17  18  19  20  21  22  23  24  25  26  27  28  29  30  31
TL    154 161 169 176 183 190 197 203 210 216 223 229 235 241 247 253
===== === === === === === === === === === === === === === === === ===

The dump that completes a window reports the new value with cn0_valid.
The channel's C/N0 keeps the last value, and is 0 until the first window
of a generation completes.

The noise is taken from the quadrature arms alone. The code sidelobes and
the shaping of the sample path leave a copy of the prompt signal in the
very early and very late correlators, and in phase lock that copy lies on
their in-phase arms. Counted as noise, it would lower the estimate at
50 dB-Hz by about 0.7 to 2.4 dB, depending on the PRN. Note that the
lock detector of Section 7.6 still uses all four arms.

The accuracy is specified for a channel whose carrier phase is tracked
by the PLL, from 1 s after the FULL commit that started it, with 2-bit
samples whose magnitude bit is set in about
32 % of samples (a threshold of 1 sigma, as AGC_I_MAG and AGC_Q_MAG
show), FE_CTRL.DEC4_THR at its reset value, and CH_SPACING.VERY_EARLY of
0x100 or more. The mean of the estimates then lies within 1 dB of the
C/N0 of the signal from 30 to 50 dB-Hz, for windows of 32 dumps or more
(CN0_LOG of 5 to 8). An estimate of 0 marks a window with S <= 0, in
which no signal could be measured, and is left out of the mean. At
30 dB-Hz about 2 % of windows of 32 dumps give 0, and counting them would
lower the mean by a further 0.5 dB. Below 30 dB-Hz, with shorter
windows, or with 1-bit samples the estimate is not specified.

For Gaussian noise the standard deviation of one estimate follows from
the prompt signal-to-noise ratio of one dump, rho = 10^((C/N0 - 31.75) /
10), as

    sigma = 4.34 x sqrt((rho^2 + 4 rho + 2) / W) / rho dB,

where sigma is below about 2 dB. The standard deviations of nonzero
estimates are listed below, the 30 dB-Hz row taken from the exact
distribution. With the loops closed, and across satellites, they are
about 0.1 dB wider.

=============== ============= ============= ==============
C/N0 (dB-Hz)    sigma, W = 32 sigma, W = 64 sigma, W = 256
=============== ============= ============= ==============
30              3.2 dB        2.1 dB        0.95 dB
35              1.4 dB        1.0 dB        0.50 dB
40              1.0 dB        0.70 dB       0.35 dB
45              0.84 dB       0.59 dB       0.30 dB
50              0.79 dB       0.56 dB       0.28 dB
=============== ============= ============= ==============

The signals of other satellites reach the correlators through their
cross-correlation with the replica and are counted as noise. The estimate
then approaches C / (N0 + I0), where I0 is the total power of the other
signals divided by 1.023 MHz. Three other satellites of 50 dB-Hz lower
the estimate of a fourth at 50 dB-Hz by up to about 1 dB. Outside phase
lock (the FLL assisting, or a host loop without a PLL) the copy of the
prompt signal turns between the arms, and S_n carries about half of it.

7.7.1 Status and results
^^^^^^^^^^^^^^^^^^^^^^^^

PHASE_LOCK, CODE_LOCK and C/N0 of each channel are given to the receiver
time unit and the host as the loop status. The values that a dump with
its epoch in block k_e produces are taken into the status at the start of
processing of block k_e + D, the moment its update takes effect, and are
kept until the channel's next dump replaces them. A core reset clears
them. Each processed dump also yields one result for bit sync and loss of
lock, with the dump's channel, generation, first-dump flag, mode bits,
block, position and raw prompt sums, the lock flags and C/N0 after the
dump, cn0_valid, and the carrier frequency in force once the dump has been
handled (F_new if it closed an interval of a hardware-loop channel, the
dump's own F_d otherwise).

7.7.2 Loop registers
^^^^^^^^^^^^^^^^^^^^

The registers LOOP_CTRL to FLL_BIT_K2 (Section 10.2) are common to all
channels. A write applies to every dump whose epoch lies in the block
being filled at the time of the write or later. A dump from up to D
blocks earlier may be handled with either value, so software changes
these registers while no channel is enabled or accepts one such dump per
channel. The fields of LOOP_CTRL are listed below.

========== ====== ====== ==================================================
Field      Bits   Reset  Meaning
========== ====== ====== ==================================================
FLL_EN     0      1      FLL assists the PLL until phase lock (Section 7.4)
DLL_ORDER2 1      0      second-order DLL (first order when 0)
BIT_UPDATE 2      0      bit-period intervals once bit sync is found
LOCK_SHIFT 11:8   5      lock filter shift h
CN0_LOG    19:16  6      C/N0 window of 2^CN0_LOG dumps, 0 to 8
========== ====== ====== ==================================================

7.8 Bit synchronization
-----------------------

The loop unit finds the data bit edges of every channel from the prompt
sums of its dumps, in both host-loop and hardware-loop mode. A GPS channel
(CH_MODE.SBAS = 0) has a bit period of P = 20 code periods and an SBAS
channel a symbol period of P = 2. The dumps of one generation are numbered
m = 0, 1, 2 and so on in epoch order, and each dump covers one code period
(Section 6.4). The sign of a dump is negative when its P_I is below 0 and
positive otherwise.

Every dump with m of at least 1 whose sign differs from that of dump m - 1
is a *transition*. When BSYNC_CFG.PLOCK_REQ is 1, a transition counts only
if the phase lock flag that the dump leaves (Section 7.6) is set. Each
counted transition adds 1 to bin m mod P of the channel's histogram of P
bins. Bins start at 0 and saturate at 63.

After each increment, let H1 be the largest bin and H2 the largest of the
other bins (with two equal largest bins, H2 equals H1). Synchronization is
declared when H1 is at least BSYNC_CFG.COUNT and H1 - H2 is at least
BSYNC_CFG.MARGIN, where a MARGIN of 0 is taken as 1. The leading bin *b*
is then unique, and the bit edges lie at the start of every dump with
m mod P = b. The dump that declares synchronization always starts a bit,
because its transition was counted in bin b. The histogram stops at
synchronization, which holds for the rest of the generation.

The code period index of dump m within its bit is p = (m - b) mod P. The
loop unit gives, for every channel, the synchronization flag and the index
p of the channel's next dump (``bit_state_t``). Both are 0 while the
channel is not synchronized, and from the acceptance of a FULL commit for
the channel until the first dump of the new generation has been handled,
so the first dump of a generation never meets the bit edges of the old
one. BSYNC_STATUS shows the synchronization flags without this masking,
so after a FULL commit a channel's bit stays set until the first dump of
the new generation has been handled. A DISABLE clears it at the
acceptance (Section 7.12). The flag given to the receiver time unit
for MEAS records changes later, at the start of
processing of block k_e + D for a dump with its epoch in block k_e, as the
loop status does (Section 7.7.1).

The state of a channel restarts at its first dump of a new generation: m
returns to 0, the histogram is cleared, synchronization is lost, and a
partly collected bit or BITS record is discarded without a record. A
DISABLE commit discards them earlier, when it is accepted (Section 7.12).

7.9 Bits
--------

After synchronization each bit is the sum S of P_I over the P dumps of the
bit, from the dump with p = 0 up to the dump with p = P - 1. The bit value
is 1 when S is negative and 0 otherwise, so it carries the sign ambiguity
of the carrier phase. The first bit of a generation is the one started by
the synchronizing dump and has the number 0. Bit numbers count up by one
per bit, modulo 2^32.

Bits are packed 32 to a BITS record, bit number 32k + i in bit i of word 4,
and the record is made at the dump that completes its last bit. Its time is
the receiver time at which the first bit of the record starts. A bit
starts at the epoch sample that ends the previous code period, which is the
epoch sample carried by the dump before the bit's first dump. The receiver
time of the epoch sample of a dump in block B at position K is
4 x (64 x B + K) modulo 2^48. The loop unit carries the whole 40-bit block
number, so the time is exact for the life of the receiver time counter.

At sleep entry the record being filled is written early with the bits it
holds (Section 9.8.4). A DISABLE commit discards it without a record
(Section 7.12). After a sleep the bits count on through the sleep,
and the packing of bits into records starts again at the first whole bit
after wake, as given in Section 9.8.3. The first bit number of such a record need not be
a multiple of 32.

7.10 Loss of lock
-----------------

Loss of lock is monitored on channels in hardware-loop mode
(CH_MODE.HOST_LOOP = 0). A dump is *bad* when the code lock flag after it
is 0, or when the channel's C/N0 after the dump is below LOSS_CFG.CN0_MIN
(both in units of 2^-8 dB-Hz) once a C/N0 estimate of the generation
exists, that is from the first dump with cn0_valid on (Section 7.7). Each
channel counts consecutive bad dumps of its generation. A dump that is
not bad sets the count to 0, and the count saturates at 65535. The count
of a channel in host-loop mode stays 0. When LOSS_CFG.COUNT is not 0 and
the count reaches it, loss of lock is declared for the channel:

* one EVENT record with code LOSS_LOCK is made (Section 10.5), with the
  channel, its generation and the receiver time of the epoch sample of
  the dump that declared it;
* IRQ_STATUS.LOSS_LOCK is set;
* the channel's bit in LOST_STATUS is set, and it is cleared by the next
  dump that is not bad or by the first dump of a new generation;
* when the dump's CH_MODE.REACQ_EN is 1, a reacquisition job becomes
  pending for the channel (Section 7.11). If the channel's job from an
  earlier declaration is still pending, no second job is made and the
  record has REACQ at 0.

A channel that never gains code lock is declared lost once, after
LOSS_CFG.COUNT dumps, which gives software a pull-in timeout. While the
count stays at or above LOSS_CFG.COUNT no further declaration is made.
The count reaches LOSS_CFG.COUNT only at the dump that makes it equal to
COUNT, so a COUNT written at or below a channel's present count declares
nothing for that channel until its count has restarted from 0.

7.11 Reacquisition
------------------

A pending reacquisition job is offered to the job queue at the dump that
declared loss of lock and again at every later dump of the channel, until
the queue takes it. The job is formed at each offer from the registers
below and the dump:

=================== =========================================================
Job field           Value
=================== =========================================================
G2_INIT             G2_INIT of the channel's last accepted FULL commit
TAG                 0x80 + channel
Doppler centre      2 x F modulo 2^32, where F is the carrier frequency word
                    in force once the offering dump's update is applied
bin step, bins      REACQ_STEP, REACQ_BINS
segment             REACQ_SEGMENT.LENGTH and COUNT
energy shift        REACQ_CONTROL.ENERGY_SHIFT
checkpoint          REACQ_CONTROL.CHECKPOINT
thresholds          REACQ_THRESHOLD
mode                0 (exhaustive)
fold ratio          0, unused by an exhaustive job
FRESH               1
=================== =========================================================

The tracking word F is in cycles x 2^32 per 4.092 Msps sample, so 2F is the
same frequency per 2.046 Msps snapshot sample. The job searches all 2046
code phases, because the capture instant is not known when the job is
formed. Its ACQ record carries the tag, so software finds the channel.
Software should give its own jobs tags below 0x80.

The queue takes a reacquisition job under the rules of Section 8.2, with
more limits. It is accepted only while at least two places remain free
after any host push of the same cycle and fewer than four reacquisition
jobs are queued. It is refused from the cycle after an accepted ACQ_ABORT
write with FLUSH = 1 until the jobs it flushes have ended, while a capture
abort ends a job taken for the next search (Section 8.10.1), and in the
two cycles after an accepted SNAP_CTRL write with CAPTURE = 1. The free places
let a JOB_PUSH that was checked against the queue level one cycle earlier
still find room. A refused offer is counted in
REACQ_REFUSED, and the job stays pending. A job taken is counted in
REACQ_PUSHED and is no longer pending. A pending job is dropped, and
counted in REACQ_CANCELLED, at the first dump of a new generation of its
channel. A dump whose generation is older than that of the channel's last
accepted FULL commit offers nothing, because its G2_INIT may no longer
match. This includes a dump that the stage handles in the commit cycle of
the FULL commit, because the commit is accepted in that cycle (Section
7.12). REACQ_PENDING shows the channels with a pending job.

7.12 Mode changes
-----------------

A FULL commit moves a channel between host-loop and hardware-loop mode
with its CH_MODE.HOST_LOOP bit. The commit starts a new generation, so the
loop state of the channel restarts from the committed carrier frequency and
code rate, loop updates of the old generation are dropped (Section 11), and
the bit synchronization, bit and loss-of-lock state of Sections 7.8 to 7.11
restarts with the first dump of the new generation. A RATE commit never
changes the mode.

A DISABLE commit settles the bit and lock stage of its channel at its
*acceptance*, which is its commit cycle (Section 6.5), whether the channel
is enabled or not. At the acceptance the histogram, the bit being summed
and the record being filled are discarded without a record, and the
synchronization flag is cleared in BSYNC_STATUS and in ``bit_state_t``.
The bit count restarts at 0 with the first bit of the next generation
(Section 7.9). The dumps of the channel that the stage handles after the
acceptance are ignored until the first dump of a generation whose FULL
commit was accepted after the DISABLE. A FULL commit is accepted by the
stage in its own commit cycle.

The stage *handles* a dump in one cycle, in which it updates the state of
the channel. A dump handled before the commit cycle is handled as usual,
and one handled in the commit cycle or later is ignored. The times that
decide this are the following.

* A dump of block *k* leaves the engines within the bounds of Section 6.1,
  counted from the mask strobe of block *k*.
* The loop unit takes dumps one at a time in the order in which they left
  the engines. The stage handles a dump no earlier than the cycle after it
  left the engines. It handles it at most 40 cycles after the loop unit
  has spent, on this dump and on every dump taken before it that was not
  yet handled when it left the engines, the times of Section 7.3.2 (320
  cycles for a hardware-loop dump and 416 for a host-loop dump) and 8
  cycles more for each of them.

The outcome of a dump of the channel is therefore given by the table
below. Because a channel's dumps are at least 63 blocks apart, at most one
of its dumps can be open against one DISABLE.

=========================================== ===============================
Dump                                        Outcome
=========================================== ===============================
leaves the engines in the commit cycle or   ignored
later
handled before the commit cycle at the      handled
latest times above
any other                                   handled in full or ignored in
                                            full
=========================================== ===============================

An ignored dump of a host-loop channel still has its DUMP and DISC
records (Section 6.4), but it counts no transition or bad dump, adds no
bit, makes no BITS or EVENT record, offers no job and cancels none, and
its synchronization flag for MEAS records is 0 (Section 7.8). LOST_STATUS and a pending reacquisition job are kept until the first
dump of the next generation clears them (Sections 7.10 and 7.11). A
propagation of the channel at a sleep changes nothing in the stage. No
BITS record of the channel is therefore made after the acceptance, at a
dump or at sleep entry (Section 9.8.4), while a BITS record completed by a
dump handled before it may reach the ring after the write. The same holds
for a DISABLE of a channel that is already disabled.

The record being filled is dropped, not written, because software that
turns a channel off has stopped decoding its satellite, and a record made
at the DISABLE would hold as many bits as the loop happened to have
handled, which software cannot see. A FULL commit discards it in the same
way (Section 7.8).

8 Acquisition
=============

8.1 Snapshot
------------

A snapshot holds snapshot samples 0 to 40919 of one capture. Sample 0 is
the first snapshot sample whose first slot is at or after the capture
time, or, for a capture *now*, the first one that starts after the
capture begins. Its slot is reported as the snapshot time, with an 8-bit
snapshot number that increments at every capture (1 for the first after
reset), in SNAP_T0 and in an EVENT record (code CAPTURE) written when the
capture starts. SNAP_T0 and ACQ_STATUS.SNAP_ID take the new time and
number at that start, so from the capture request until then they still
give the snapshot before it. Sample *m* is stored as a 4-bit field (bit
0 I sign, bit 1 I magnitude, bit 2 Q sign, bit 3 Q magnitude) in bits
4(m mod 8) + 3 to 4(m mod 8) of word m / 8, which is word (m / 8) mod 1024
of bank (m / 8) / 1024.

Replay reads samples from the snapshot at one per cycle. A pass may start
before the capture has written its samples and then waits for them. The
snapshot is *valid* once its capture has started and until its SNAP power
is released, the next capture is requested or its capture is aborted
(Section 8.10.1), whichever comes first. Power is released when no queued
or running job uses the snapshot, no capture is waiting or running, no
flush is being carried out (Section 8.10) and SNAP_CTRL.RETAIN is 0, so a
capture that no job needs any more still runs to its end unless software
aborts it.

8.2 Jobs
--------

A job is written into the JOB registers (JOB_PRN to JOB_THRESHOLD and
JOB_FOLD) and pushed by a write to JOB_PUSH, which copies them.
JOB_CONTROL.MODE selects an exhaustive search (0), a two-step search (1)
or a fold search (2). The loop unit pushes reacquisition jobs as a second
source (Section 7.11). The queue holds eight jobs of both sources
together, counting a job that has been taken for the next search (Section
8.3) until it becomes the running job. A job names the snapshot it
searches when it is pushed. A job with FRESH = 1 asks for a new capture
and uses it. A host job with FRESH = 0 uses the newest snapshot that the
host has asked for (by SNAP_CTRL.CAPTURE or by a job with FRESH = 1) or
whose capture has been requested for a reacquisition job. The capture of a
job with FRESH = 1 is requested when the job reaches the head of the queue
and no running or queued job uses the current snapshot, and its snapshot
becomes the current one then. This can be well before sample 0 of the
capture, while SNAP power comes up. Host jobs pushed while a reacquisition
job waits in the queue therefore keep using the current snapshot.

Jobs run in push order, except that a job waiting for a fresh capture is
overtaken by every queued job that uses the current snapshot, however many
there are. No job overtakes another while a flush is being carried out
(Section 8.10). A capture
starts only when no running or queued job uses the current snapshot, so a
job never searches samples other than those of the snapshot it names.
Captures start in the order in which their jobs were pushed. When a host
push and a reacquisition job arrive in the same cycle, the host job is
queued first.

A job is rejected without a search if any of the following holds:

* its segment length S is below 256 or above 20460, its segment count N
  or bin count B is 0, or S x N is above 40920;
* its G2_INIT is 0, or its mode is 3;
* in two-step mode (1), a coarse dwell of Section 8.7 is above 40920
  samples, which is the case exactly when S x N is above 40448, or B is
  above 236;
* in fold mode (2), JOB_FOLD.RATIO is neither 2 nor 4;
* the snapshot it names is no longer valid.

The checks are made at the head of the queue, when no job is running or
when the job is taken for the next search (Section 8.3). A job with
FRESH = 1 has requested its capture by then, so a rejected one still
makes its capture, with its CAPTURE record, and its snapshot becomes the
current one. Only a capture abort (Section 8.10.1) withdraws it.

Every job ends in exactly one ACQ record, in the order in which jobs end.

8.3 Search order and passes
---------------------------

A *pass* tests 256 code phases at one Doppler hypothesis over a dwell of
S x N snapshot samples, with a segment length S and a segment count N.
Lane j = 0 to 255 of the pass tests one code phase tau_j. A *block* pass
tests tau_j = 256k + j for code block k = 0 to 7, and phases 2046 and 2047
of block 7 are masked and produce no cell. A *centred* pass tests
tau_j = (P - 128 + j) modulo 2046 around a centre phase P, and none of its
lanes is masked. Every pass replays snapshot samples 0 to S x N - 1.
Passes follow one another with no idle cycle within a step, and from
one exhaustive job to the next. Each pass in flight carries its own *pass
tag*. A pass that is *flushed by pass tag* is dropped wherever it is in
the correlator, and none of its cells enters a list.

To keep passes going from one exhaustive job to the next, the head of the
queue is *taken for the next search* while the running job still drains.
This happens once the running job has offered its last pass to the
correlator, if the running job and the head are both exhaustive, the head
has FRESH = 0, names the snapshot of the running job and passes the checks
of Section 8.2, and no abort is waiting. The job taken starts its passes
at once and counts its cycles from that cycle. It becomes the running job
when the running job ends, and until then it still counts in the queue
level. No job is taken next to a two-step or fold job.

An exhaustive job (mode 0) searches bins i = 0 to B - 1, where B is
JOB_BINS, with Doppler word D_i = JOB_DOPPLER + (i - floor(B / 2)) x
JOB_STEP (modulo 2^32). For each bin it runs the eight block passes
k = 0 to 7 with the job's own S and N. Two-step and fold jobs run the
passes given in Sections 8.7 and 8.8.

8.4 Correlation
---------------

For a pass at Doppler word D and snapshot sample *m*, the wiped sample
(I'_m, Q'_m) is formed as in Section 6.2, step 1, with p = theta_m[31:28]
and theta_m = m x D modulo 2^32. The code value of lane phase tau at
sample *m* is c_r (Section 6.2) of chip floor((m + tau) / 2) modulo 1023
of the job's code. For segment s = 0 to N - 1, the coherent sums are

  I_s(tau) = sum over m from sS to sS + S - 1 of I'_m x code(m, tau)

and Q_s(tau) likewise, in 22-bit lanes that cannot overflow. The segment
energy is e_s = min((I_s^2 + Q_s^2) >>> JOB_CONTROL.ENERGY_SHIFT,
2^32 - 1). The noncoherent energy after segment *s* is
E_s = min(E_(s-1) + e_s, 2^32 - 1), with E_0 = e_0. The cell energy of the
pass is E_(N-1).

A folded pass (Section 8.8) has up to four Doppler words D_0 to D_3. Each
NCO l wipes the same sample with its own theta_m,l = m x D_l, and the
wiped sample is the sum of the wiped values of the NCOs in use. Each
wiped value lies within plus and minus 15, so the sum fits a 7-bit signed
value (plus and minus 60) and is never saturated. An NCO that is not in
use adds 0.

A *checkpoint* falls after segment *s* if JOB_CONTROL.CHECKPOINT is not 0
and (s + 1) is a multiple of it, and always after the last segment. At each
checkpoint the running energies E_s of the pass are streamed to
``mnm_acqctl``, one lane per cycle. Exhaustive, fine, group and
resolution passes use only the last checkpoint. Coarse passes use every
checkpoint.

8.5 Peak list
-------------

A peak list holds up to five peaks (code phase, bin, energy), ranked by
energy. Each step of a job starts with an empty list, so an exhaustive
job has one list and a two-step job has one for each step it runs. Cells
enter the list in search order: passes in the order in which they run,
then checkpoints of the pass in order, then lanes. The bin of a cell is
the index of its pass's Doppler hypothesis within the step (i, c, j or g
below). A cell is a *neighbour* of a peak when their code phases are at
most 2 apart modulo 2046 and their bins at most 1 apart. For each cell:

1. If it is a neighbour of one or more listed peaks, the highest-ranked of
   them is taken. If the cell's energy is greater, that peak takes the
   cell's phase, bin and energy and moves up past every peak of smaller
   energy. Otherwise the cell is dropped.
2. Otherwise, if the list has fewer than five peaks or the cell's energy
   is greater than that of the fifth, the cell is inserted below every
   peak of greater or equal energy, and a sixth peak falls out.

So ties keep the earlier cell ranked higher. A cell of a coarse pass
enters once at each checkpoint, and since its running energy never
decreases, a later entry replaces an earlier one of the same cell unless
the earlier one has been taken over by a larger neighbour.

E1 to E5 denote the energies of the peaks in rank order, 0 for an empty
entry.

8.6 Exhaustive decision
-----------------------

After the last pass of an exhaustive job the job is *detected* if E1 is
above 0 and E1 x 256 >= JOB_THRESHOLD.COARSE x E5, and *not detected*
otherwise.

8.7 Two-step search
-------------------

A two-step job (mode 1) follows the reduced two-step method of the
time-domain reference (Section III). A *coarse step* with search factor
F = 8, 6, 4 or 2 searches the Doppler range with bins F times as wide as
JOB_STEP, and a *fine step* searches around the winning coarse bin with
bins of JOB_STEP. The job starts with the coarse step at F = 8.

The bin count follows that reference's equations (1) and (2), read with
JOB_BINS as the largest bin count (41 for the 20 kHz range in 500 Hz
bins) and JOB_STEP as the narrowest bin width. Equation (1) gives
B - 1 = range / JOB_STEP, and equation (2) is read as
N_F = round((B - 1) / F) + 2, rounded half up, which is

  N_F = floor((B - 1 + F / 2) / F) + 2.

This reading gives the reference's 12 bins at F = 4 for the 20 kHz range.
Coarse bin c = 0 to N_F - 1 is centred on

  C_c = JOB_DOPPLER + (2c - (N_F - 1)) x (F / 2) x JOB_STEP (modulo 2^32),

so the bins are placed symmetrically about JOB_DOPPLER, and every centre
lies on the grid of JOB_STEP. For B = 41 the bins are listed below.

====== ===== ========= ==================== ======= ===============
Factor Bins  Width     Centres              Segment Segments (N'_F)
====== ===== ========= ==================== ======= ===============
8      7     4 kHz     -12 to +12 kHz       256     8
6      9     3 kHz     -12 to +12 kHz       341     6
4      12    2 kHz     -11 to +11 kHz       512     4
2      22    1 kHz     -10.5 to +10.5 kHz   1023    2
====== ===== ========= ==================== ======= ===============

Widths and centres are given for JOB_STEP of 500 Hz, and the segment
counts for a job dwell of 2046 samples. The coarse segment is
S_F = ceil(2046 / F), which is 256, 341, 512 and 1023, with the
noncoherent sum taken to the end of the job's dwell S x N, so the coarse
segment count is N'_F = ceil(S x N / S_F) and the coarse dwell is
S_F x N'_F samples. Each coarse dwell is checked when the job is
accepted (Section 8.2).

The coarse step at factor F runs bins c = 0 to N_F - 1 in order, each with
the eight block passes k = 0 to 7, with segment S_F, count N'_F and the
checkpoints of JOB_CONTROL.CHECKPOINT counted in coarse segments. Its
cells enter the coarse list at every checkpoint. After the last cell
(lane 255, or lane 253 of block 7) of each checkpoint has entered, and
before any cell of a later checkpoint or pass, the list is tested. The
test *passes* when E1 is not 0 and

  E1 x 256 >= JOB_THRESHOLD.COARSE x E5.

A test that passes after segment *q* of a pass in coarse bin b ends the
scan of the step. The cells that have then entered the coarse list are
those of every checkpoint of the earlier passes of the step and those of
the current pass up to and including the current checkpoint. The
remaining segments of the current pass and every pass issued after it
are flushed by pass tag, and none of their cells enters any list. When
the last checkpoint of the step's last pass fails the test, the coarse
step at factor F - 2 follows, or the job ends not detected if F is 2.

At every factor the coarse segment spans about half a cycle of the coarse
bin width, so a bin next to the signal's own sees it only about 4 dB down
and a strong signal can pass the test on the skirt of a bin scanned
before its own. A passing test is therefore followed by an *extension*
upward. Let n be the newest bin whose cells have entered the coarse list,
which is b after the test. While the first peak lies in bin n and n is
below N_F - 1, bin n + 1 runs its eight block passes k = 0 to 7 in order,
each with segment S_F and q + 1 segments, and only the energies of the
last segment of each pass enter the coarse list. Bin n + 1 then becomes
the newest bin. Extension cells are not tested, and the test that passed
stands.

The coarse step ends when the first peak lies in a bin other than n or n
is N_F - 1. Each extension bin is *checked* for this after its last cell
has entered, with the latency of a test. The fine step is offered its
first pass in the cycle after the test when no bin is extended, and
otherwise in the cycle after the check of the last extension bin. The
passes of bin n + 2 can be issued while the cells of bin n + 1 are still
entering, so that extension passes follow one another with no idle
cycle. When the coarse step ends, those in flight are flushed by pass
tag, and none of their cells enters any list. An extension therefore
costs eight passes of q + 1 segments for each bin it runs. A signal two
bins above b extends three bins, because the first peak is seen to stay
in bin b + 2 only after bin b + 3 has run, unless b + 2 is N_F - 1.

The fine step takes the phase P and coarse bin c of the first peak at the
end of the coarse step. It runs fine bins j = 0 to F + 2 in order, one
centred pass each around P, at Doppler

  D_j = C_c + (j - F / 2 - 1) x JOB_STEP (modulo 2^32),

so the window covers the coarse bin with one fine bin to spare on each
side. The fine passes use the job's own S, N and last checkpoint. After
the last cell of the last fine pass the fine list is tested. The job is
*detected* when E1 is not 0 and

  E1 x 256 >= JOB_THRESHOLD.FINE x E3.

Otherwise the coarse step at factor F - 2 follows, starting again from its
first bin with an empty list, or the job ends not detected if F is 2.

The reset values of COARSE (0x220) and FINE (0x280) set the ratios to
2.125 and 2.5 (Section 8.12).

8.8 Fold search
---------------

A fold job (mode 2) applies the mapping-and-overlapping frequency fold of
the code-frequency compression reference (Section 3.1) with the fold
ratio L = JOB_FOLD.RATIO (2 or 4). The bins i = 0 to B - 1 and their
Doppler words D_i are those of an exhaustive job. They are divided into
G = ceil(B / L) *groups* of consecutive bins, and group g holds bins
gL to gL + L - 1 that are below B, so the last group can hold fewer. The
fold step is JOB_STEP.

The *group step* runs groups g = 0 to G - 1 in order, each with the eight
block passes k = 0 to 7 and the job's own S and N. A group pass is folded
(Section 8.4) with NCO l at D_(gL + l) for every bin of the group. Its
cells carry the bin g. After the last cell of the last group pass the
group list is tested, and the test passes when E1 is not 0 and

  E1 x 256 >= JOB_THRESHOLD.COARSE x E5.

If it fails, the job ends not detected. If it passes, the *resolution
step* takes the phase P and group g of the first peak, and runs one
unfolded centred pass around P for each bin i of group g in ascending
order, with the job's own S and N. Its cells carry the bin i. After the
last cell the resolution list is tested. The job is detected when E1 is
not 0 and

  E1 x 256 >= JOB_THRESHOLD.FINE x E3,

and not detected otherwise.

8.9 Result
----------

Every job ends in one ACQ record (Section 10.5). It gives the status,
the snapshot number, the step in which the job ended, and the core cycles
from the job's dispatch to its result, saturating. For a detected or not
detected job the energies are E1 to E5 of the list of the last test, and
the phase and bin are those of its first peak. A rejected job has every
field but the status, tag and snapshot number at 0.

In two-step mode BIN is a signed 8-bit offset k, so that the Doppler of
the first peak is JOB_DOPPLER + k x JOB_STEP. For a coarse peak in bin c,
k = (2c - (N_F - 1)) x F / 2. For a fine peak in bin j,
k = (2c - (N_F - 1)) x F / 2 + j - F / 2 - 1, with c the coarse bin of the
fine step. The limit of 236 bins in Section 8.2 keeps k within
plus and minus 127. The fields that depend on the mode are given below.

========== =============== ==== ====== ====
Mode       Step            STEP FACTOR BIN
========== =============== ==== ====== ====
exhaustive search          0    0      i
two-step   coarse          1    F / 2  k
two-step   fine            2    F / 2  k
fold       group           1    L / 2  g
fold       resolution      2    L / 2  i
========== =============== ==== ====== ====

In two-step mode FACTOR is that of the coarse step in use. In fold mode
the group of a resolution result is floor(i / L). SEGMENTS is N for
exhaustive and fold jobs. For a two-step job it is s + 1 for the last
coarse checkpoint tested (after segment *s*), so a detected job reports
the checkpoint at which its coarse step passed, and it is 0 if no coarse
test has been made.

For a job that ends not detected after factor 2, STEP is 1 if the coarse
step at factor 2 never passed and 2 if its fine step failed.

8.10 Abort
----------

An abort (ACQ_ABORT with ABORT = 1) ends the running job, with the status
aborted, within 64 cycles, unless the job ends first. Its in-flight lanes
are flushed by pass tag, and the next job starts in the following cycle.
A job taken for the next search has its passes flushed as well. Unless
FLUSH is also 1, it then becomes the running job and runs its passes again
from the first, and its cycles still count from when it was taken.
The record of an aborted job gives the step and factor that were running
and the list of that step as it stood when the abort took effect. Its
phase, bin and energies depend on the cycle of the abort and are not
predicted by the model. SEGMENTS is 0 for an exhaustive job and N for a
fold job. A two-step job reports it as in Section 8.9, for the coarse tests
made before the abort. An abort that arrives while a list is being tested
or an extension bin checked waits for the test, at most three cycles, so
that a test that starts another step takes effect first and the record
gives the step that it started.

A flush (FLUSH = 1) acts in the second cycle after the ACQ_ABORT write is
accepted. Every job that is queued or taken for the next search in that
cycle ends aborted. The job taken for the next search ends first and the
queued jobs follow in push order, because no job overtakes another until
all of them have ended. With ABORT = 1 their records follow that of the
running job. With ABORT = 0 the running job goes on to its own end, and
the queued jobs end without waiting for it. If a job was taken for the
next search, that job ends only after the running job, and the queued
jobs after it.

A flushed job ends, and frees its place in the queue, in the cycle in
which its ACQ record is made. A JOB_PUSH against a queue that is still
full of flushed jobs is therefore refused (Section 11). Reacquisition jobs
are refused from the cycle after the ACQ_ABORT write until every flushed
job has ended (Section 7.11). A host job pushed after the write is kept,
and it runs normally even if it is pushed while flushed jobs are still
being ended. The snapshot numbers that flushed jobs asked for are given
again if their captures have not started. Kept jobs name their snapshots
by the rules of Section 8.2 with the current snapshot as the newest, so
the first kept job with FRESH = 1 asks for the number after that of the
current snapshot. The current snapshot is held until the flushed jobs have
ended (Section 8.1).

The record of a flushed job gives the fields below. Every other field is 0.

=============== ============================= =============================
Field           Job taken for the next search Queued job
=============== ============================= =============================
status          aborted                       aborted
TAG             tag of the job                tag of the job
snapshot number snapshot the job names        snapshot the job names
cycles used     cycles since it was taken     0
=============== ============================= =============================

8.10.1 Capture abort
^^^^^^^^^^^^^^^^^^^^

A write of ACQ_ABORT with CAPTURE = 1 withdraws the capture that has been
requested (by SNAP_CTRL or by a job with FRESH = 1) and not yet ended. A
capture *waits* from its request until its first sample is stored, and
*runs* from then until the cycle after its last sample is stored. The
abort acts in the cycle after the write is accepted, the *action cycle*.
It is ignored, and no job is affected, if no capture waits or runs in the
action cycle. A core reset ends every capture and job without a record
(Section 2), and an abort written before it has no effect after it.

A waiting capture is dropped and stores no sample. A running capture
stores no sample from the action cycle on, and the samples it has stored
are not used. The abort wins over a capture start in the action cycle,
so a first sample that would be stored in that cycle is not stored and
the capture counts as waiting. The state seen after the abort is listed
below. Every entry holds from the cycle after the action cycle, which
comes before the access cycle of any access that follows the ACQ_ABORT
write.

==================== ============================ ============================
Item                 Waiting capture dropped      Running capture stopped
==================== ============================ ============================
EVENT record CAPTURE none                         the one made at its start
SNAP_ID, SNAP_T0     unchanged (snapshot before   number and time of the
                     the request)                 aborted capture
SNAP_VALID           0                            0
CAPTURING            0                            0
==================== ============================ ============================

A CAPTURE record is therefore made exactly when SNAP_ID advances.
SNAP_VALID stays 0 until the next capture starts. The aborted snapshot
stays the current snapshot of Section 8.2, and its number is not given
again, so the next capture requested takes the number after it. SNAP
power follows Section 8.1. The request stays while a queued or running job
names the aborted snapshot, a flush is being carried out or RETAIN is 1,
and otherwise falls once a power-up that is under way has been
acknowledged.

While a capture waits or runs, the running job and a job taken for the
next search name its snapshot, because a capture is requested only when
no job is running. Jobs end as listed below, and every job still ends in
exactly one ACQ record, in the order of Section 8.9.

=============================== ========== ==================================
Job                             Status     Record and timing
=============================== ========== ==================================
running job                     aborted    as an aborted job (Section 8.10),
                                           within 64 cycles of the action
                                           cycle, unless it makes its own
                                           record first
job taken for the next search   aborted    as a flushed job taken for the
                                           next search, after the record of
                                           the running job
queued job that names the       rejected   as a rejected job (Section 8.9),
aborted snapshot                           when it reaches the head, because
                                           its snapshot is no longer valid
queued job with FRESH = 1 whose no effect  its capture is requested by the
capture is not yet requested               rules of Section 8.2 once no job
                                           names the aborted snapshot
=============================== ========== ==================================

The job with FRESH = 1 whose capture is aborted is either the running job
or a queued job, and ends as such. If the running job makes its own record
in the action cycle, the job taken for the next search becomes the running
job and is aborted as the running job. No job is dispatched, taken for the
next search or requests a capture in the action cycle. Reacquisition jobs
are refused from the cycle after the action cycle until the job taken for
the next search has ended, as during a flush (Section 7.11). A host job
with FRESH = 0 that is pushed after the abort names the aborted snapshot
unless a newer one has been asked for, and is rejected.

A SNAP_CTRL write with CAPTURE = 1 in the first access after the
ACQ_ABORT write, or later, is not refused because of the aborted capture.
It is refused only by the other rules of Section 10.2, that is, while a
job that the abort found running, taken or queued has not yet ended. The
access cycle of the first access comes two cycles after the action cycle,
and a job that was waiting on the aborted capture can end before it or
after it, so software that needs the capture waits for ACQ_BUSY = 0 or
writes again after a refusal. With ABORT or FLUSH in the
same write, each bit acts as it would alone. A flush that acts on the
queue ends its jobs aborted, so a queued job that names the aborted
snapshot is then flushed rather than rejected.

8.11 Budget
-----------

An exhaustive cold search of 32 PRNs, 41 bins and one segment of 2046
samples, started with a host capture *now* and jobs with FRESH = 0 pushed
as the queue allows, must take at most 24,000,000 core cycles from the
SNAP_CTRL write to the last ACQ record written to memory.

8.12 Reset thresholds
---------------------

The reset values of JOB_THRESHOLD hold the false alarms on an absent PRN
to at most 1 % in every mode. A false alarm is a job that ends detected on
a snapshot of receiver noise alone. A two-step job counts every coarse and
fine test of all four factors, because a failed fine test hands the job to
the next factor. An exhaustive job has one test, and a fold job the group
test and, if that passes, the resolution test.

Most two-step false alarms start at the first checkpoints of a coarse
step, where the list holds the cells of one or two passes over a dwell of
a few hundred samples and E5 is still low. The fine step then searches
the window of a noise peak, and only its ratio can stop the job, so FINE
is set above COARSE. COARSE alone decides an exhaustive job and the group
test of a fold job, and it is kept close to 2 because it sets their
detection rate.

The values were chosen on noise snapshots of one seed set (3,016 with 5
bins and 748 with 41 bins) and measured on snapshots of another by the
fixed-point model (``make thresholds``), with one segment of 2046 samples,
CHECKPOINT 2, bins of 500 Hz and a fold ratio of 4. The 5 bins of the
detection runs are measured beside the 41 bins of the default search
space, because lists of fewer cells pass their tests more easily. The
results are listed below, with the one-sided 95 % Clopper-Pearson upper
bound of each rate.

==== ========== ============= ====== ============ ====== ==========
Bins Mode       Tests per job Trials False alarms Rate   95 % bound
==== ========== ============= ====== ============ ====== ==========
5    exhaustive 1             1500   4            0.27 % 0.61 %
5    two-step   243.9         1500   2            0.13 % 0.42 %
5    fold       1             1500   0            0 %    0.20 %
41   exhaustive 1             500    0            0 %    0.60 %
41   two-step   796.0         500    1            0.20 % 0.95 %
41   fold       1             500    0            0 %    0.60 %
==== ========== ============= ====== ============ ====== ==========

Tests per job is the mean number of list tests. A two-step job on noise
runs nearly every coarse checkpoint of the four factors. The 41-bin rows
rest on fewer trials, so their bounds are wide. On the selection set the
same values gave no false alarm in 748 jobs of each mode with 41 bins, and
3 exhaustive, 2 two-step and no fold false alarms in 3,016 jobs with 5
bins.

The reset value of REACQ_THRESHOLD is set for the reacquisition job that
the registers of Section 7.11 form at reset. That job is an exhaustive
search of 5 bins of 500 Hz with one segment of 2046 samples and
ENERGY_SHIFT 0, around a Doppler centre that can lie anywhere in the
20 kHz range. Only COARSE decides an exhaustive job, so FINE is copied into
the job and not used, and its reset value of 0x200 has no effect. The
derived COARSE is the smallest multiple of 0x10 at which the one-sided
95 % Clopper-Pearson bound of the false-alarm rate on 10,000 noise
snapshots of one seed set is at most 1 %. The reset value was checked
against it and then measured on 20,000 snapshots of another seed set.
Neither set is shared with JOB_THRESHOLD or the detection runs
(fixed-point model, ``make thresholds``). The results are listed below.

=========== ========= ================ ============ ====== ==========
Set         Snapshots COARSE           False alarms Rate   95 % bound
=========== ========= ================ ============ ====== ==========
selection   10,000    0x1D0            87           0.87 % 1.04 %
selection   10,000    0x1E0 (derived)  52           0.52 % 0.65 %
selection   10,000    0x200 (reset)    24           0.24 % 0.34 %
measurement 20,000    0x1E0            86           0.43 % 0.51 %
measurement 20,000    0x200 (reset)    29           0.14 % 0.20 %
=========== ========= ================ ============ ====== ==========

The reset value lies one step of 0x10 above the derived value (E1 / E5
of 2.0 against 1.875, a margin of 0.28 dB), and its measured bound is a
fifth of the limit. A snapshot taken at a loss of lock also holds the
satellites in view, whose cross-correlation peaks these noise-only runs
leave out. On 200 skies per point with one satellite at 40, 42, 44 and
47 dB-Hz, made as for the detection runs, the derived value raised the
detection rate of the present PRN by 0.5 to 5.5 points over the reset
value and gave 3 false alarms in the 800 absent-PRN jobs, against none at
the reset value.

9 Power
=======

9.1 Clock gating
----------------

Each tracking engine, the acquisition array and the loop datapath has a
clock gate. With PWR_CTRL.GATE_EN = 1 the engine and loop gates are
enabled only while their unit has work: an engine from one cycle before
its first channel of a block until the write-back of its last, and the
loop datapath while a dump is being processed. With GATE_EN = 0 they are
always enabled. The array gate is enabled while the ACQ domain is on,
whatever GATE_EN says, because a running clock would drive the domain
before its acknowledge (Section 9.2). ``cg_test_en`` forces every gate on.
CYCLE_COUNT, ENG0_ON and ENG1_ON count core cycles and the cycles in which
each engine gate is enabled, so the enable fraction is ENGx_ON /
CYCLE_COUNT. They saturate at 2^32 - 1, which takes about 52 s, and a
write of COUNT_CLEAR restarts all three.

9.2 Power domains
-----------------

The ACQ domain (lanes and noncoherent memory) is requested when a job is
queued or PWR_CTRL.ACQ_KEEP is 1, and released when the queue is empty and
no job runs. Power-up: ``acq_pwr_req`` rises, and after the synchronized
acknowledge the ACQ reset is held for 4 cycles with the clock running,
released, and then ``acq_iso_en`` falls. Power-down: ``acq_iso_en`` rises,
the ACQ reset is asserted, the clock is stopped and ``acq_pwr_req`` falls.
The SNAP domain (snapshot banks) follows the same sequence without the
reset and clock steps, because the banks have no reset or clock of their
own. It is requested before a capture and released as in Section 8.1. No
logic drives into a domain before its acknowledge, and every output of a
domain is clamped while ``*_iso_en`` is high, to 0 except for the idle flag
of the correlator, which is clamped to 1.

9.3 Always-on counter and calibration
-------------------------------------

The AON domain counts ``aon_clk`` ticks in a 32-bit counter, read as
TICK_COUNT through a Gray-coded synchronizer. With PWR_CTRL.CAL_EN = 1 the
core counts its own cycles over 2^(CAL_K + CAL_AVG) ticks, starting at a
tick edge, and stores the count in CAL_VALUE with CAL_VALID set. Windows
repeat while CAL_EN is 1, and clearing CAL_EN keeps the last value. A
running window keeps the CAL_K and CAL_AVG that it started with, so a write
of them applies from the next window. The count would saturate at 2^32 - 1
in a window of more than 2^20 ticks, so a PWR_CTRL write with CAL_K +
CAL_AVG above 20 is refused. Core cycles are five times finer than slots,
and the count is exact to about one cycle, so the count alone puts an error
of about 2^15 / (5 x 2^D) slots per second of sleep into the elapsed time
of Section 9.5.4, with D = CAL_K + CAL_AVG. That is 3.2 slots per second
for the reset CAL_K of 11 with CAL_AVG = 0, and 0.4 for D = 14.

9.4 Sleep
---------

Sleep stops ``core_clk`` while the AON domain keeps time. The core domain
keeps every register and RAM (holdover), the ACQ and SNAP domains are
switched off unless their retain bits are set, and the front end is
disabled. Software requests a sleep of a given number of ``aon_clk``
ticks, or enables a duty cycle that alternates a wake period of a given
number of milliseconds with such a sleep. The sleep registers and the
duty cycle are given in Section 9.5.

Entry takes the steps below in order. Each step waits for the one before
it to complete.

1. The running acquisition job is aborted and the queue is flushed, as by
   ACQ_ABORT with FLUSH. A waiting capture is aborted, and a running
   capture runs to its end (Section 9.5.2). The ACQ records of the ended
   jobs are written as usual.
2. The engines stop at the next block boundary. The first block that is
   not processed is the *stop block* S. Every dump made before S is
   processed by the loop unit and the bit and lock stage, every loop
   update still pending is merged into its context at once, as if its
   target block were S, and the bit and lock stage writes its partial
   BITS records (Section 9.8.4).
3. A measurement epoch whose latch block is before S is completed and its
   records are made. One whose latch block is at or after S is moved as in
   step 4 of wake.
4. New records are blocked, the record FIFOs are drained to memory and
   every AXI write response is received.
5. At the next ``aon_clk`` tick step seen by the core, receiver time t0
   and the tick count are noted, ``fe_enable`` falls, and the AON domain
   then lowers ``core_clk_req`` (Sections 9.5.2 and 9.5.3).

Wake comes from the end of the programmed sleep or from ``aon_wake_req``.
It takes the steps below.

1. ``core_clk_req`` rises. When the clock runs, ``fe_enable`` rises
   again and the sample FIFO refills while gap samples flow. FE_EN itself
   is not changed by a sleep.
2. At a later tick step seen by the core, E ticks after the noted one,
   receiver time is set to t1 = t0 + round(E x CAL_VALUE / (5 x 2^D)),
   with D and the rounding of Section 9.5.4.
3. The *resume block* is R = floor(t1 / 256) + 8. Every enabled channel is
   propagated over the n = 64 x (R - S) tracking samples from the start
   of block S to the start of block R (Section 9.6). Propagation ends
   before the processing of block R starts.
4. Tracking resumes with block R. Every channel restarts its accumulators
   at sample 64R, and its first epoch after R gives no dump, as after a
   full commit, but its generation is kept. The next measurement epoch
   and PPS are moved to the first multiple at or after the start of block
   R, and the skipped ones are counted in one EVENT record (code SKIPPED).
5. Records are unblocked and the duty cycle, when enabled, starts its
   next wake period.

A core reset while the core clock is stopped raises ``core_clk_req`` at
once, and the core leaves reset awake with receiver time marked unknown.

9.5 Sleep registers and timing
------------------------------

The sleep registers are given in Section 10.2. SLEEP_TICKS holds the sleep
length M in ``aon_clk`` ticks and WAKE_MS the wake period N of the duty
cycle in milliseconds. A write of SLEEP_REQ starts one sleep. With
SLEEP_CTRL.DUTY_EN = 1 the block starts a sleep itself at the end of each
wake period. SLEEP_STATUS gives the sequence state, and SLEEP_COUNT,
SLEEP_ELAPSED and SLEEP_RESUME describe the last completed sleep.

9.5.1 Sequence states
^^^^^^^^^^^^^^^^^^^^^

The states of SLEEP_STATUS.STATE are listed below in the order in which a
sleep passes through them. Each state ends when its condition is met.

===== ========== ============================================================
Value Name       Condition to leave
===== ========== ============================================================
0     AWAKE      a sleep request (SLEEP_REQ or the duty cycle)
1     ACQ_STOP   ``acqctl_pwr_idle`` high (entry step 1)
2     TRK_STOP   ``trk_pwr_sleep.held`` and ``loop_pwr_idle`` high (step 2)
3     TIME_STOP  ``tbase_pwr_idle`` high (step 3)
4     DRAIN      ``host_pwr_drained`` high, both domains settled and the
                 arm handshake over (step 4)
5     NOTE       a tick step seen by the core (step 5)
6     ASLEEP     the AON domain reports the wake or its reset flag
7     WAKE_TIME  receiver time set at a tick edge (wake steps 1 and 2)
8     PROPAGATE  ``trk_pwr_sleep.done`` (wake step 3)
9     RESUME     the AON domain has closed the sleep (wake steps 4 and 5)
===== ========== ============================================================

Each state is held for at least one cycle. ``pwr_acq_stop`` and
``pwr_trk_sleep.hold`` are high from the first cycle of ACQ_STOP and
TRK_STOP respectively, ``pwr_tbase_sleep.asleep`` from the first cycle of
TIME_STOP and ``pwr_host_drain`` from the first cycle of DRAIN, and all
four are high until the end of PROPAGATE. ``pwr_fe_disable`` is high in
every cycle of ASLEEP and in no other.

From DRAIN to the end of PROPAGATE the ACQ domain is released unless
SLEEP_CTRL.ACQ_RETAIN is 1, whatever PWR_CTRL.ACQ_KEEP says. The SNAP
domain follows its own rule of Section 8.1, so it is released once the
jobs are flushed unless SNAP_CTRL.RETAIN is 1. A domain
has *settled* when its request equals its synchronized acknowledge and its
want. A snapshot whose SNAP power was released is no longer valid after
wake. The power-up after wake follows Section 9.2.

9.5.2 Entry
^^^^^^^^^^^

In every cycle of ACQ_STOP in which a capture waits (Section 8.10.1), it
is aborted as by ACQ_ABORT with CAPTURE = 1, so a capture with AT_TIME = 1
far ahead no longer holds entry. The jobs that name it are flushed with
the rest of the queue and end aborted. A running capture is not stopped,
so that its snapshot can be kept over the sleep with SNAP_CTRL.RETAIN = 1.
It runs to its end, at most 20 ms after its first sample, and ACQ_STOP
waits for it. An ACQ_ABORT write with CAPTURE = 1 during ACQ_STOP is
accepted and stops a running capture as in Section 8.10.1.
``acqctl_pwr_idle`` is high once no job is queued
or running, no capture is requested or running, no abort or flush is
pending and every ACQ record has been handed to the host. While
``pwr_acq_stop`` is high, every job that reaches the queue or starts is
aborted as by ACQ_ABORT with FLUSH, reacquisition jobs are refused as if
the queue were full, and JOB_PUSH and a capture through SNAP_CTRL are
refused with ``pslverr``.

From the second cycle of ``pwr_host_drain`` until it falls the host
takes no new record from any source. A record offered then is held back
by ready low and is taken after wake, so nothing is lost. A record taken
in the first cycle is written to memory before ``host_pwr_drained``
rises. ``host_pwr_drained`` is high while no burst awaits its response
and the record FIFO of every running ring is empty. A ring that is not
running (CTRL.EN = 0 or stopped by an error) keeps its records in its
FIFO through the sleep, so it does not hold up entry. From the cycle
after ``host_pwr_drained`` is first high with ``pwr_host_drain`` high,
up to and including the first cycle with ``pwr_host_drain`` low, no burst
is issued, no record is dropped for a full ring and ``host_pwr_drained``
stays high. A ring
enabled or resumed by an xRING_CTRL write from then on writes its records
after the wake.

When the sequence starts, the core raises an arm level to the AON
domain, which clears the AON reset flag of Section 9.5.6 while it sees
the level and echoes it. The core lowers the level when the echo
arrives, and DRAIN ends only once the echo has fallen again, so the
handshake is over before t0 is noted. It takes two to four ticks and
runs in parallel with the entry steps.

A *tick edge seen by the core* is a core cycle in which the synchronized
TICK_COUNT differs from its value in the cycle before. It is a *step* if
the new value is the old one plus one. In NOTE, the first step gives the
note cycle. In that cycle ``pwr_tbase_sleep.note`` is high, t0 is the
receiver time (``tbase_rxtime``) of the cycle and T0 is TICK_COUNT of the
cycle. In the next cycle, the first of ASLEEP, ``pwr_fe_disable`` rises
and the sleep request with M goes to the AON domain. M is the value of
SLEEP_TICKS in the note cycle. FE_EN keeps its register value, and
``fe_enable`` falls one cycle after ``pwr_fe_disable`` rises (Section
9.7.2).

9.5.3 Always-on sequence
^^^^^^^^^^^^^^^^^^^^^^^^

The AON domain accepts the sleep at the first ``aon_clk`` edge at which it
sees the synchronized request rise while the synchronized
``core_clk_ack`` is high, two or three ticks after the note cycle. There
it lowers ``core_clk_req`` and starts the sleep timer at M. A request is
not taken as a sleep while the reset flag of Section 9.5.6 is set, because
the core then ends the sleep without a stop. This includes a request that
is already high when the AON domain leaves its reset. The
timer counts down by one at every later edge and stops at 0. The AON
domain raises ``core_clk_req`` again at the first edge at which the
synchronized ``core_clk_ack`` is low and at least one of these holds:

* the timer is 0, so ``core_clk_req`` is low for exactly M + 1 ticks when
  the acknowledge has fallen by then;
* ``aon_wake_req`` is 1 (it is sampled on ``aon_clk`` and is a level);
* the request from the core has fallen, which happens only through a core
  reset.

The AON domain then reports the wake to the core, and closes the sleep
when the core withdraws its request in RESUME. A wake request that is
high at acceptance therefore gives the shortest sleep: the clock stops
and is requested again as soon as its acknowledge has fallen, so
``core_clk_req`` is low for at most three ticks when the SoC stops the
clock within one tick. A wake
request that falls before acceptance has no effect, so the SoC must hold
``aon_wake_req`` until the core clock runs. A wake request while no sleep
is accepted has no effect beyond PWR_STATUS.WAKE_REQ.

9.5.4 Wake
^^^^^^^^^^

When the core sees the wake report, the state becomes WAKE_TIME, and
``pwr_fe_disable`` is low from the first cycle of WAKE_TIME. The core
takes the next tick step a and computes the arithmetic below for the edge
after it, which takes at most 128 cycles.
At the next tick step b, if TICK_COUNT(b) = TICK_COUNT(a) + 1 and the
arithmetic is done, ``pwr_tbase_sleep.set`` is high with ``elapsed`` = Δ,
and receiver time becomes t1 = (t0 + Δ) modulo 2^48. Otherwise b is taken
as a new a. The elapsed ticks are E = (TICK_COUNT(b) - T0) modulo 2^32.

With C = CAL_VALUE and D = CAL_K + CAL_AVG of the window that produced
CAL_VALUE, the elapsed slots are computed exactly as

  Δ = floor((floor(2 x E x C / 2^D) + 5) / 10),

which is E x C / (5 x 2^D) rounded to the nearest slot, with halves
rounded up. A calibration window that spans a sleep is discarded, and
CAL_VALUE keeps the value of the last complete window. The next window
starts at the first tick step after the set. If CAL_VALID is 0,
C = 639375 and D = 8 are used, which is the nominal 499.51171875 slots
per tick, and SLEEP_STATUS.NOMINAL is set
for this sleep. An error of 20 ppm between the clocks gives about 330
slots per second of sleep, so software should enable calibration before
duty cycling.

In the cycle after the set strobe the resume block is computed as R =
floor(T / 256) + 8, where T is t1, or the receiver time of that cycle if
t1 is not greater than it (receiver time then jumps back to t1,
Section 9.7.1). In the next cycle ``pwr_trk_sleep.start`` is high for one
cycle with ``resume_block`` = R. When ``trk_pwr_sleep.done`` arrives,
``pwr_tbase_sleep.resume`` is high for one cycle with ``resume_block`` =
R, in the first cycle of RESUME. The four levels of entry are already
low in that cycle, so tracking resumes with block R and the records are
unblocked. In RESUME the core withdraws its request from the AON domain
and waits until the AON domain has closed the sleep, which takes two to
four ticks, or a few cycles after an AON reset in the sleep. The state
then returns to AWAKE. In the first cycle of AWAKE SLEEP_COUNT has
advanced, SLEEP_ELAPSED holds E and SLEEP_RESUME holds R[31:0], and the
WAKE interrupt cause is set in the cycle after.

9.5.5 Duty cycle
^^^^^^^^^^^^^^^^

A wake period ends at slot Tw = Ts + N x 16368. Ts is the receiver time
in the cycle after the write that sets DUTY_EN from 0 to 1, and N is
WAKE_MS in that cycle. A wake whose last cycle of PROPAGATE comes after
that cycle starts a new period instead, with Ts = 256 x R and N taken in
that last cycle of PROPAGATE. The
sleep request is made at the first slot strobe at which the state is
AWAKE and receiver time is at or after Tw. A SLEEP_REQ write during a
wake period starts the sleep at once, and the next wake period starts
after that sleep. Clearing DUTY_EN ends the duty cycle without effect on
a sleep in progress.

9.5.6 Resets and register access
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A core reset while the core clock is stopped clears the request to the AON
domain at once (the request flop has the asynchronous core reset), so the
AON domain raises ``core_clk_req`` within three ticks. The core then
leaves reset awake, in state AWAKE. SLEEP_STATUS.TIME_UNKNOWN is 1 after
every core reset and is cleared by software by writing 1, because
receiver time restarts at 0. A core reset during entry or wake has the
same effect. Records held in the FIFOs and every channel are lost as for
any core reset.

An AON reset raises ``core_clk_req`` at once and ends the sleep timer. The
AON domain keeps a flag that is set by its reset and cleared by the arm
handshake of Section 9.5.2. If the flag is seen set from ASLEEP to the
set of receiver time, the sleep ends at once if it has not yet, E is
taken as 0, so t1 = t0, receiver time jumps back to t1, R follows from
the running receiver time, and TIME_UNKNOWN is set. The
channels are then propagated over the blocks from S to R only and will
in general lose lock. An AON reset while the core is awake restarts the
tick counter and ends a running calibration window (Section 2), and its
flag is cleared by the arm handshake of the next sleep.

The core clock is stopped only in ASLEEP. An APB access while it is
stopped is not answered until the clock runs again, so the SoC bus stalls
and software must not make one. In every other state APB accesses are
served as usual. Writes of SLEEP_TICKS and WAKE_MS take effect at the
next note cycle and the next wake period.

The sleep refusals, each answered with ``pslverr`` and no effect, are:

* SLEEP_REQ while the state is not AWAKE;
* SLEEP_TICKS or WAKE_MS with the value 0;
* JOB_PUSH, and SNAP_CTRL with CAPTURE = 1, while ``pwr_acq_stop`` is
  high, which software sees as SLEEP_STATUS.STATE 1 to 8.

9.6 Propagation
---------------

A channel at the stop block has carrier phase P, chip index C and code
fraction Rc, and is propagated with the carrier frequency F and code rate
V given below (the *propagation rates*). Propagation over n samples gives
the values that follow, in exact integer arithmetic.

* P' = (P + F x n) modulo 2^32, with F signed, and the whole carrier
  cycles W = floor((P + F x n) / 2^32), which is the sum of the wraps of
  the n samples (Section 6.3).
* X = Rc + V x n, Rc' = X modulo 2^32, and the chip carries
  K = floor(X / 2^32).
* C' = (C + K) modulo 1023 and the code epochs N = floor((C + K) / 1023).
* The Gold generator state steps by K modulo 1023 chips.

W and N are added to the channel's carrier cycle and code epoch counts in
the receiver time unit, and the bit phase and bit count of the channel
advance by N epochs in the bit and lock stage.

For a channel in hardware-loop mode whose loop state belongs to its
current generation, that is, whose loop has processed a dump of that
generation (Section 7.3), the propagation rates are the filter rates of
its loops:

* F = bits [47:16] of B;
* d = F - F0 as a signed 32-bit value, clamped to -2^25 to 2^25 - 1;
* V = bits [47:16] of (V0 x 2^16 + C_d + CODE_AID(d)) modulo 2^48,

where B, F0, V0 and the DLL state C_d are those of Sections 7.4 and 7.5
after the channel's last interval before the stop. These are the rates
that the loops would send for an interval with e_p = e_d = 0. The PLL and
DLL proportional terms follow the noise of the last interval, so they are
not carried across the sleep. For any other channel the propagation rates
are F and V of the context, after a merged update (Section 9.6.1). The
channel resumes with its propagation rates as F and V.

9.6.1 Stop
^^^^^^^^^^

A *block boundary* is the cycle in which the schedule of a block is fixed,
one cycle after its last sample is delivered and one cycle before the
``trk_tbase_mask`` strobe with which its processing starts. The stop
block S is the block whose boundary is the first one at which
``pwr_trk_sleep.hold`` is high. No channel of block S or of any later
block below R is processed, so these blocks give no mask strobe, block
report, dump or context access. Block S - 1 is processed completely.
``trk_pwr_sleep.held`` rises once the last context of block S - 1 is
written back and the engines are idle, and ``stop_block`` then holds S.
If ``hold`` falls before any boundary has seen it high, nothing is stopped.
Once S is fixed, the engines stay stopped until block R, whatever
``hold`` does, so the power unit must send ``start`` for every stop.

A new sleep can be asked for after ``done`` and before block R is
processed. When ``hold`` has been low after ``done`` and rises again in
that time, the new stop block is R of the ending sleep, because the
contexts already describe sample 64R. ``held`` then rises in the next
cycle, and the new ``start`` propagates the channels from that block.

A loop update is stored while the engines are stopped, as at any time. The
update store is not read until propagation, where the stored update of
each channel is merged as if its target block were S. An update whose
generation differs from the channel's current generation is dropped as at
a fetch. One whose target block is below S would have been late at a
fetch, so it is dropped and reported as late. An update for a channel
that has already been propagated is not allowed.

A commit follows the rule of Section 6.5 with the stop in place. A commit
that would take effect at S or later therefore stays pending, and takes
effect at block R. The cases are given below for such a commit.

=============================== ===========================================
Commit                          Effect
=============================== ===========================================
FULL of an enabled channel      the channel is propagated, then set from the
                                shadow registers at block R
FULL of a disabled channel      not propagated, joins the schedule at
                                block R as after a FULL commit
RATE                            the channel is propagated with its
                                propagation rates, then F and V are set
                                from the commit at block R
DISABLE of an enabled channel   the channel is propagated and reported to
                                the receiver time unit, then leaves the
                                schedule at block R
DISABLE of a disabled channel   completes at once
=============================== ===========================================

CH_STATUS.PENDING stays set until block R, and the limit of 2 x 1280
cycles of Section 6.5 is counted from the block boundary of R, also for a
commit written after wake while the state is AWAKE.

9.6.2 Propagation sequence
^^^^^^^^^^^^^^^^^^^^^^^^^^

The *propagated channels* are the channels enabled at the stop, which are
those that block S would have been processed with if no commit were still
pending. Propagation starts with the ``pwr_trk_sleep.start`` strobe, which
gives R. The channels are handled one at a time in ascending channel
order. For each one the engines do the following.

1. The context words are read through the context arbiter, and the update
   store is read and merged as in Section 9.6.1. A merged update sets F
   and V before the request is made.
2. One ``trk_loop_prop`` request is sent with the values below. The next
   request is not sent before the answer to this one.
3. On the ``loop_trk_prop`` answer the Gold state is found by a jump to
   chip C', as for a FULL commit. The jump starts from chip 0 of the
   channel's G2_INIT and applies the stored powers of the step matrices,
   at most ten per register, to reach chip C' - 2 modulo 1023, and four
   single steps then fill the chip history with chips C' - 2 to C' + 1
   and leave the registers on chip C' + 2. The result equals the state
   before the sleep stepped by ``chip_steps``.
4. The context is written back with P', Rc', C', the new Gold state and
   history, F and V set to the propagation rates of the answer, cleared
   accumulators, the epoch and wrap flags of the next sample cleared and
   the first-epoch flag set. The configuration and the generation are
   unchanged.
5. One ``trk_tbase_prop`` strobe reports the channel, in the cycle after
   its last context word is written.

The request fields are given in the table below. The context holds the
chip index of the first sample of block S (sample 64S), and separately the
epoch and wrap flags of that sample, which were found at the end of block
S - 1 and would have been reported in block S. The epoch flag goes with
the request as ``start_epoch``, so that the loop unit counts that epoch as
well.

=============== ==========================================================
Field           Value
=============== ==========================================================
``channel``     the channel
``samples``     n = 64 x (R - S), below 2^32 for any sleep of up to 2^24
                ticks
``carr_phase``  P, carrier phase of sample 64S
``carr_freq``   F, after a merged update
``code_chip``   C, chip index of sample 64S
``code_frac``   Rc, code fraction of sample 64S
``code_rate``   V, after a merged update
``start_epoch`` a, 1 when sample 64S has an epoch
``host_loop``   CH_MODE.HOST_LOOP of the channel
``generation``  the channel's generation
=============== ==========================================================

The answer gives the propagation rates F and V, P', C', Rc',
``chip_steps`` = K modulo 1023, W and N by the formulas above. The report to the receiver time unit gives
``carr_cycles`` = W + w and ``code_epochs`` = N + a, where w is the wrap
of sample 64S (+1, -1 or 0). W and N count the wraps and epochs of samples
64S + 1 to 64R, and w and a add those of sample 64S, so the report holds
the wraps and epochs of every sample from 64S to 64R.

``trk_pwr_sleep.done`` pulses for one cycle after the report of the last
propagated channel, or at most four cycles after ``start`` when no channel
is propagated. R is at least S + 8, because t0 is noted after block S is
filled.

9.6.3 Resume
^^^^^^^^^^^^

The engines resume at the boundary of block R, which gives the mask
strobe of R, and process blocks from R on as in Section 6. Sample 64R is
processed with P', C', Rc' and the new Gold state, without an epoch or a
wrap, because both are counted in the report. Every accumulator starts
with the contribution of sample 64R alone. The first epoch after 64R
restarts the accumulators and gives no dump, as after a full commit, but
the generation is kept. The second epoch gives the first dump after the
sleep, which covers one whole code period, so no dump spans the sleep.
Block reports, the latch split and loop updates work as usual from block
R. A commit still pending is taken at block R as in Section 6.5.

9.6.4 Propagation time
^^^^^^^^^^^^^^^^^^^^^^

One channel takes at most 294 cycles from its selection to the selection
of the next. The engines allow 256 of them for the loop answer, which the
loop unit gives within 160 (Section 9.8.1), and the fixed part is given
below.

================================== ========
Step                               Cycles
================================== ========
channel selection                  1
context read, seven words          10
request                            1
loop answer                        256
Gold jump and history              13
write-back, thirteen words         13
================================== ========

With 24 channels, ``done`` comes at most 24 x 294 + 2 = 7,058 cycles
after ``start`` (``make test TESTS=trkeng_sleep_full24`` measured 7,058
cycles with every answer taking 256). Block R is processed from the strobe
of its last sample, slot 256R + 255. Receiver time t1 is at most
256 floor(t1 / 256) + 255, and R = floor(t1 / 256) + 8, so that slot lies
at least 2048 slots, or 10,240 cycles, after the slot strobe of t1. The
power unit sends ``start`` two cycles after the ``set`` strobe, no later
than the slot strobe of t1 (Sections 9.5.4 and 9.7.1), so the margin is at
least 10,240 - 7,058 = 3,182 cycles.

9.6.5 Wake period
^^^^^^^^^^^^^^^^^

A hardware-loop channel resumes with the filter frequency of its carrier
loop, so that frequency must have settled in the wake period before each
sleep. An error of 1 Hz turns the carrier by 0.3 cycle over a sleep of
300 ms. With LOOP_CTRL and the loop coefficients at their reset values,
software must keep every wake period of a duty cycle at least 150 ms long
(WAKE_MS of 150 or more, and no SLEEP_REQ earlier in a wake period). A
channel at 40 dB-Hz or above then resumes in phase lock after every wake,
with the carrier phase carried over the sleep within 0.25 cycle, provided
that it was in phase lock before the first sleep (Section 7.4.1). This
rule holds for sleeps of up to 9,830 ticks (300 ms). A longer sleep
carries a larger phase error to the wake.

Below 40 dB-Hz phase lock after wake is not specified at the reset
values. At 35 dB-Hz the phase lock flag is clear in most dumps of steady
tracking, so the FLL assists and moves the filter frequency by tens of
hertz, and the propagation carries that error over the sleep whatever the
wake period.

9.7 Time across sleep
---------------------

Receiver time is noted at entry and set at wake by the strobes of
``pwr_tbase_sleep``. The receiver time unit moves the measurement epoch and
the PPS past the resume block, counts what was skipped in one EVENT record,
and adds the propagation counts to its per-channel table. The sample path
stops writing the FIFO while the front end is off and restarts its
decimators where receiver time jumps. Without a sleep nothing in this
section has any effect.

9.7.1 Receiver time
^^^^^^^^^^^^^^^^^^^

The ``note`` strobe stores t0, the receiver time in the cycle of the
strobe. Receiver time keeps advancing after the note, holds while
``core_clk`` is stopped, and continues from where it stopped once the clock
runs again. The ``set`` strobe gives t1 = (t0 + ``elapsed``) modulo 2^48.
The first slot strobe at least two cycles after the ``set`` strobe then has
receiver time t1, and later slots advance from t1 as usual. t1 is loaded
even when it is not later than the running receiver time, which happens
when an AON reset made the elapsed time 0 (Section 9.5.6). Receiver time
then jumps back to t1, and the resume block is derived from the running
receiver time instead (Section 9.5.4). T_R = 256 x R is the first slot of the
resume block R of Section 9.4.

The values are given in the registers below.

============= ==============================================================
Register      Content
============= ==============================================================
WAKE_T1_LO/HI t1 of the last ``set``, 0 after reset
SKIP_COUNT    [15:0] epochs and [31:16] pulses skipped at the last wake
TMARK_LOST    timemarks lost since reset, saturating (Section 9.7.6)
============= ==============================================================

9.7.2 Sample path
^^^^^^^^^^^^^^^^^

``fe_enable`` is driven from a flop. In each cycle it is FE_EN and not
``pwr_fe_disable`` of the cycle before, so it follows a change of either
one cycle later. With FE_EN = 1 it is low from the second cycle of ASLEEP
to the first cycle of WAKE_TIME, both included. While ``pwr_fe_disable``
is high, the write side stores no entry in the FIFO and counts no
overflow. It sees the level through a two-flop synchronizer on
``fe_clk``, so it stops and starts writing two to three ``fe_clk`` edges
after the level changes. The core side meanwhile empties the FIFO at its
slots and refills as in Section 4.1, so every slot is a gap until four
entries written after the front end was enabled again are present.

A slot whose receiver time is not one more than that of the slot before is
a *jump*, forwards or backwards, and only the ``set`` makes one. From the jump the core side pops
and discards one entry per core cycle until it finds the FIFO empty, and
then refills as in Section 4.1. A jump during a discard continues it, so
its slot also discards an entry if one is present. The jump slot and every slot until popping
resumes are gaps, counted in FE_GAPS. FE_START then holds the receiver time
of the first slot that pops, and input entry *k*, counted from the first
entry written after the FIFO was found empty, is the sample of slot
FE_START + k.

The decimators restart at the jump. Tracking sample n = floor(t1 / 4) is
the sum of slots t1 to 4n+3 alone, the snapshot sample that holds slot t1
the sum of slots t1 to 8 floor(t1 / 8) + 7, and the sample in progress
before the jump is not delivered. Later samples follow Section 4.6 and
their indices follow receiver time. Pulse blanking does not restart at the
jump, so c(s) is taken over the last W slots strobed and a running hold
goes on over the slots strobed after the jump. The engines are held from
entry step 2 until block R, so no engine processes a sample made between
the stop block and block R. Block R starts at least seven blocks after the
jump, so it holds samples made after the jump alone.

9.7.3 Measurement epochs
^^^^^^^^^^^^^^^^^^^^^^^^

While ``asleep`` is high, an epoch whose latch block has started processing
(its block is before S) completes as in Section 5.2, by its reports or by
the three-block rule. An epoch whose latch block has not started processing
is not taken. It is not closed by the three-block rule or by a later block
while ``asleep`` is high, and it is moved at the ``set``.

Let E be the slot of the epoch not taken and P = PERIOD_MS x 16368. If E is
at or after T_R it is kept and no epoch is skipped. Otherwise the next epoch
becomes E' = E + k x P with k = ceil((T_R - E) / P), the first multiple of P
at or after T_R, and k epochs are skipped. A skipped epoch makes no record
and does not advance MEAS_COUNT. With MEAS_EN = 0 nothing moves. An epoch
whose first slot is still being computed at the ``set`` (MEAS_EN written
shortly before it) is moved by the same rule once its slot is known, and
neither the three-block rule nor the resume closes it before that. With
MEAS_EN set by a write whose access cycle comes after the ``set`` strobe,
the first epoch is the first multiple of P at or after both T_R and the
lead of Section 5.2, and none is skipped. The move ends at most 82
cycles after the ``set`` strobe. A MEAS_EN clear that takes effect before
it ends cancels the epoch and ends the move at once, and the SKIPPED
record then counts no skipped epoch.

The power unit always sends the ``set`` before the ``resume`` strobe, so
a wake before the note is seen only at the ports of ``mnm_tbase``. If
tracking resumes without a ``set`` (a wake before the note), the epoch
not taken is moved in the same way at the ``resume`` strobe, with
T_R = 256 x ``resume_block``.

9.7.4 PPS
^^^^^^^^^

A pulse that is high at the ``note`` ends in the cycle after the strobe,
and no pulse starts from the note until the move at the ``set``. The move
is taken in the second cycle after the ``set`` strobe from the PPS
registers of that cycle, so writes whose access cycle is at or before the
cycle after the strobe count. Let Q be the slot of the next pulse not yet
made and P the PPS_PERIOD of that cycle. If PPS_CTRL.EN = 0, no pulse
remains (PPS_PERIOD = 0 after its pulse), or Q is at or after T_R, nothing
moves. Otherwise, with P = 0 the pulse is skipped, counted as one, and none
follows, and with P not 0 the next pulse moves to Q + k x P with k =
ceil((T_R - Q) / P) and k pulses are skipped. An EN cleared and set again
before that cycle therefore moves the first pulse at the new PPS_TIME. A
later PPS_PERIOD write sets the distance from the moved pulse to the one
after it as in Section 5.3. Pulses keep PPS_CTRL.OFFSET and WIDTH. A wake
before the note moves no pulse.

The move ends 52 cycles after the ``set`` strobe, or 3 cycles after it when
nothing is divided (nothing moves or P = 0). A PPS_CTRL.EN clear that takes
effect after the move is taken and before the cycle in which it ends
cancels the pulse and ends the move at once, and the SKIPPED record then
counts no skipped pulse. Pulses start again only from a later EN set, as in
Section 5.3.

9.7.5 SKIPPED record
^^^^^^^^^^^^^^^^^^^^

Exactly one EVENT record with code SKIPPED is made per wake, even when
nothing was skipped. It is queued with the timemark records within 128
cycles after the ``set`` strobe, or after the ``resume`` strobe for a wake
before the note, and goes to the measurement ring. Its words are listed
below.

==== =======================================================================
Word Content
==== =======================================================================
0    EVENT header, CHANNEL 0, GEN 0
1    [7:0] 3 (SKIPPED) [8] LOST [23:16] LOST_COUNT (Section 9.7.6)
2    t1 [31:0]
3    [15:0] t1 [47:32]
4    [15:0] epochs skipped [31:16] pulses skipped, each saturating at
     65535
5    t0 [31:0]
6    [15:0] t0 [47:32]
7    0
==== =======================================================================

For a wake before the note, t0 and t1 are both the receiver time in the
cycle of the ``resume`` strobe. SKIP_COUNT holds word 4 of the last SKIPPED
record.

9.7.6 Timemarks
^^^^^^^^^^^^^^^

A timemark detected from the cycle after the ``note`` strobe until the
cycle before the slot strobe at which t1 takes effect is lost, because
receiver time is not known then. It changes neither TMARK_LO nor TMARK_HI, sets no
interrupt cause and makes no record. A pulse on ``timemark`` that starts
and ends while ``core_clk`` is stopped is not seen at all, and one still
high when the clock runs again is detected then and lost. A timemark before
the note, or from the slot strobe at which t1 takes effect, is recorded
against receiver time as in Section 5.4, and its record waits while records
are blocked.

The unit queues up to five EVENT records. A timemark finds a place only
while fewer than four are waiting, and the SKIPPED record always finds one.
A timemark that finds four waiting is lost. The record being offered to
the host is not among the four waiting. It still updates TMARK_LO and
TMARK_HI and sets the TIMEMARK cause, but makes no record.

Every lost timemark, for either reason, increments TMARK_LOST. The next
EVENT record that the unit forms (TIMEMARK or SKIPPED, formed when the
unit offers it to the host) has LOST = 1 and gives in LOST_COUNT the
number of timemarks lost since the previous EVENT record of the unit was
formed, saturating at 255. A timemark lost in the cycle in which a record is
formed is reported in the record after it.

9.7.7 Counts
^^^^^^^^^^^^

A ``trk_tbase_prop`` strobe adds ``carr_cycles`` (signed) to the channel's
carrier cycle count and ``code_epochs`` to its code epoch count, both modulo
2^32, within three cycles. The strobes come only while the engines are held,
at most one per cycle and one per channel and wake, so the count table never
takes a propagation report and a block report in the same cycle. The block
reports of block R do not restart the counts.

9.7.8 Idle
^^^^^^^^^^

``tbase_pwr_idle`` is high in the cycle after one in which no measurement
epoch waits for records: either no epoch is armed or its latch block has
not started processing, and every MEAS_HDR and MEAS record of the last
closed epoch has been accepted by the host. It is low in the first cycle
after a core reset. With MEAS_EN = 0 it is high once the records of a closed epoch are
accepted. Timemark and SKIPPED records do not hold it low.

9.8 Loops across sleep
----------------------

The loop unit and its bit and lock stage hold their state across sleep
like the rest of the core. Propagation (Section 9.6) is computed by the
loop unit, one channel per request, and the same request advances the
bit phase and bit count of the channel in the bit and lock stage. A
channel's generation is not changed by a sleep.

9.8.1 Propagation request
^^^^^^^^^^^^^^^^^^^^^^^^^

The tracking unit sends one ``trk_loop_prop`` request per enabled channel
with the channel's state at sample 64S, its mode and generation, and the
sample count n = 64 x (R - S), and sends the next request only after the
answer. The loop unit chooses the propagation rates of Section 9.6 from
the request and its own state of the channel. It takes CODE_AID for a
channel when it receives the channel's request, so a CODE_AID write during
the propagation sequence applies to the channels requested after it. The
request also
carries the flag a (``start_epoch``), which is 1 when sample 64S has an
epoch, that is, when the step from sample 64S - 1 to sample 64S carried
the chip index from 1022 to 0. That epoch lies in the stop block, so it
gives no dump and is not part of N. The loop unit answers on
``loop_trk_prop`` with the fields below, computed exactly as in Section
9.6.

============== ==============================================================
Field          Value
============== ==============================================================
carr_freq      F, the carrier propagation rate
code_rate      V, the code propagation rate
carr_phase     P' = (P + F x n) modulo 2^32
carr_cycles    W = floor((P + F x n) / 2^32), signed
code_frac      Rc' = (Rc + V x n) modulo 2^32
code_chip      C' = (C + K) modulo 1023, with K = floor((Rc + V x n) / 2^32)
chip_steps     K modulo 1023
code_epochs    N = floor((C + K) / 1023)
============== ==============================================================

P, Rc, V and n are unsigned and F is signed. For every input W lies in
-2^31 to 2^31 - 1 and K and N fit in 32 bits, so none of the fields
saturates. The answer comes at most 160 core cycles after the request,
once the bit and lock stage has applied the advance of Section 9.8.3. The
tracking unit can therefore send 24 requests within 24 x 160 = 3,840
cycles.

A dump must not reach the loop unit between a request and its answer,
and a request must not be sent while ``loop_pwr_idle`` is low. Neither
can happen in the sleep sequence of Section 9.4, because tracking is
stopped from the stop block until the resume block. The checkers assert
both rules, and the loop behaviour is undefined if they are broken.

9.8.2 Loop state
^^^^^^^^^^^^^^^^

The first dump of a channel after wake is the one made at the second
epoch after sample 64R (Section 9.4). It follows a gap of at least one
code period, and the table below gives how the loop state of Sections 7.3
to 7.7 treats it.

=============================== =============================================
State                           Across the sleep
=============================== =============================================
A, A_F, B, C, F0, V0            kept, so the first interval after wake
                                steps the filters from their values before
                                the sleep
previous prompt                 not used, so the first interval after wake
                                has FLL_VALID = 0 and e_f = 0, and a
                                host-loop channel gets FLL_VALID = 0 in the
                                DISC record of its first dump after wake
bit sums and k (Section 7.3.1)  discarded, so k = 0 at the first dump after
                                wake, which is then handled by the rules of
                                Section 7.3.1 with the phase of Section
                                9.8.3
P_f, Q_f, N_f, PHASE_LOCK,      kept, and updated by the first dump after
CODE_LOCK, H                    wake as by any dump, so the hysteresis
                                and the FLL hold carry across the sleep
C/N0 window, S_p, S_n, C/N0     kept, so a window open at the sleep is
                                completed by the dumps after wake
loop status (Section 7.7.1)     kept, and a value still waiting for its
and MEAS bit sync flag          block k_e + D is taken at the first
                                ``trk_loop_mask`` strobe after the sleep,
                                that of block R, whether or not its channel
                                was propagated
bad-dump count, LOST_STATUS     kept
pending reacquisition job       kept, and offered at the first dump after
                                wake as at any later dump (Section 7.11)
bit sync histogram and flag     kept, with the changes of Section 9.8.3
=============================== =============================================

Loop updates of dumps made before the stop block are all merged by the
engines at entry step 2, so no update of the loop unit is in flight
across the sleep. The loop unit sends no update from a propagation.

9.8.3 Bit phase and bit count
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Let E = N + a be the number of code epochs from sample 64S to sample 64R,
both included, and let m_L be the number (Section 7.8) of the channel's
last dump before the sleep. The epochs after that dump are numbered on:
the one at sample 64S (when a = 1), the E - a epochs up to sample 64R,
the first epoch after 64R (which gives no dump), and then the first dump
after wake. So the first dump after wake has the number

    m_F = m_L + E + 2,

and the code period index of Section 7.8 and the bit numbers of Section
7.9 count on through the sleep as if every code period had given a dump.
For a channel that has had no dump in its generation, the propagation
changes nothing in the bit and lock stage, because its next dump is the
first of its generation.

The stage applies the following at the propagation of a channel.

1. The index given to the loop for the channel's next dump
   (``bit_state_t`` phase) becomes (m_F - b) mod P for a synchronized
   channel, with b the leading bin of Section 7.8. The dump number of an
   unsynchronized channel advances in the same way, so its next dump adds
   to bin m_F mod P.
2. The first dump after wake counts no transition, because the dump
   before it in its channel lies before the sleep. It therefore cannot
   declare synchronization.
3. For a synchronized channel, the bit that was being summed at the stop
   block is discarded. The whole bits already packed into the BITS record
   being filled were written as a partial record at entry (Section
   9.8.4).
4. For a synchronized channel, the bit that contains dump m_F is also
   discarded, whether or not m_F starts it, because the epoch at which it
   starts is not observed. With B_L the number of the bit that contains
   dump m_L and p_L the index of dump m_L in it, that bit has the number
   B_L + floor((p_L + E + 2) / P).
5. The next bit, number B_0 = B_L + floor((p_L + E + 2) / P) + 1, is the
   first bit of the next BITS record. After a sleep, records hold bits
   B_0 + 32j to B_0 + 32j + 31, bit B_0 + 32j + i in bit i of word 4, with
   B_0 + 32j in word 1, and the time of word 2 is that of Section 7.9.

So every BITS record made after wake, before the next sleep, holds 32
whole bits, each summed over P dumps made after the wake, and every bit
keeps the number it would have had without the sleep. Besides the bits
inside the sleep, a channel loses the bit in progress at the stop block
and the bit that contains its first dump after wake.

9.8.4 Partial BITS records at entry
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At entry step 2, once every dump made before the stop block has been
processed by the bit and lock stage, the stage makes a *partial* BITS
record for every synchronized channel whose record being filled holds at
least one whole bit, in ascending channel order. A channel whose FULL
commit is pending at the stop makes its partial record all the same. A
channel whose DISABLE commit has been accepted before its partial record
is made, pending at the stop or not, makes none, because the DISABLE has
discarded its record being filled (Section 7.12). The record has the format of Section 10.5 with the number of its
bits (1 to 31) in word 5 and the generation of its bits in word 0.
Word 1 holds the number of its first bit and words 2 and 3 the time at
which that bit starts, as for a whole record, and bits of word 4 beyond
the count are 0. The record being filled is then empty. A partial record
takes its place among the stage's four record places like any other, and
is dropped and counted in POST_DROPS when they are full. A stop that is
cancelled before any block boundary has seen it (Section 9.6.1) makes no
partial record. A new sleep asked for before block R, which has the stop
block R of the ending sleep, makes none either, because every record is
empty after a propagation.

9.8.5 Idle
^^^^^^^^^^

``loop_pwr_idle`` is registered. It is high in the cycle after all of the
following hold, and low otherwise:

* no dump is being written into the dump store or is waiting in the
  channel queue;
* the loop sequencer is idle, with no DUMP or DISC record waiting for the
  host;
* no propagation request is being worked on;
* the bit and lock stage handles no result and no propagation, its four
  record places are empty, and no reacquisition offer is being made;
* no partial BITS record of Section 9.8.4 remains to be made for a stop
  that has been fixed.

It falls in the cycle after a dump strobe from an engine, so the power
unit sees it low before the dump's effects are complete.

10 Host Interface
=================

10.1 APB
--------

The APB slave adds one wait state to every access. The first cycle of
the access phase is the *access cycle*. In it a write updates its
register or makes its request, a read takes its value and makes its side
effects, and the refusal of the access is decided. The second cycle is the
*ready cycle*, in which ``pready`` is high and ``prdata`` and ``pslverr``
give the outcome from flops. An access therefore takes three cycles, and
the setup phase of the next one can follow its ready cycle at once.
``pready`` is low in every other cycle and during core reset (Section 2).
The slave has no ``pprot`` or ``pstrb``, so a write always
writes the whole register, and ``paddr[1:0]`` are ignored. An access gets ``pslverr`` (and a write has no
effect) if its address is not mapped, if it writes a read-only register,
or for the refusals given with each register. A read of a write-only
register returns 0.

10.2 Register map
-----------------

The registers are listed below with their reset values. Fields not listed
read as 0 and ignore writes. An RW register reads back the value last
written to its fields. An RO register refuses writes. In a W1C register a
written 1 clears its bit and a written 0 leaves it, and the fields marked
(RO) ignore writes. A WO register acts on the write and reads as 0.

======= ================= ==== =========== ===================================
Offset  Name              Type Reset       Fields
======= ================= ==== =========== ===================================
0x000   ID                RO   0x4D4E4D01  block identifier
0x004   CTRL              RW   0x00000000  [0] FE_EN
0x008   STATUS            RO   0x00000000  [0] FE_RUNNING [1] ACQ_BUSY
                                           [2] SNAP_VALID [3] CAPTURING
                                           [4] COMMIT_PENDING [5] MRING_RUN
                                           [6] BRING_RUN
0x00C   IRQ_STATUS        W1C  0x00000000  causes, below
0x010   IRQ_ENABLE        RW   0x00000000  one bit per cause
0x014   IRQ_COAL          RW   0x00000001  [7:0] COUNT, records
                                           [31:16] TIMEOUT, 1024 cycles
0x040   FE_CTRL           RW   0x000A0601  [0] MODE_2BIT [2:1] MIX
                                           [3] BLANK_EN [11:8] DEC4_THR
                                           [20:16] DEC8_THR
0x044   BLANK_CFG         RW   0x00000000  [4:0] WINDOW_M1 [13:8] THRESHOLD
                                           [31:16] HOLD
0x048   AGC_WINDOW        RW   0x00000000  [23:0] slots, 0 is off
0x04C   AGC_I_MAG         RO   0x00000000  [23:0]
0x050   AGC_I_POS         RO   0x00000000  [23:0]
0x054   AGC_Q_MAG         RO   0x00000000  [23:0]
0x058   AGC_Q_POS         RO   0x00000000  [23:0]
0x05C   FE_GAPS           RO   0x00000000  saturating count
0x060   FE_OVERFLOWS      RO   0x00000000  saturating count
0x064   FE_BLANKED        RO   0x00000000  saturating count
0x068   FE_START_LO       RO   0x00000000  receiver time [31:0]
0x06C   FE_START_HI       RO   0x00000000  [15:0] receiver time [47:32]
0x080   RXTIME_LO         RO   0x00000000  receiver time [31:0]
0x084   RXTIME_HI         RO   0x00000000  [15:0] bits [47:32] as of the
                                           last RXTIME_LO read
0x088   MEAS_CTRL         RW   0x00010000  [0] MEAS_EN [31:16] PERIOD_MS
0x08C   MEAS_COUNT        RO   0x00000000  epochs emitted
0x090   PPS_TIME_LO       RW   0x00000000  first pulse slot [31:0]
0x094   PPS_TIME_HI       RW   0x00000000  [15:0] slot [47:32]
0x098   PPS_PERIOD        RW   0x00F9C180  slots, 0 for one pulse
0x09C   PPS_CTRL          RW   0x003FF000  [0] EN [6:4] OFFSET
                                           [31:8] WIDTH
0x0A0   TMARK_LO          RO   0x00000000  receiver time [31:0]
0x0A4   TMARK_HI          RO   0x00000000  [15:0] time [47:32]
                                           [18:16] PHASE [31] VALID
0x0A8   TMARK_LOST        RO   0x00000000  saturating count
0x0AC   SKIP_COUNT        RO   0x00000000  [15:0] epochs [31:16] pulses
0x0B0   WAKE_T1_LO        RO   0x00000000  receiver time [31:0]
0x0B4   WAKE_T1_HI        RO   0x00000000  [15:0] time [47:32]
0x0C0   PWR_CTRL          RW   0x0000B001  [0] GATE_EN [1] ACQ_KEEP
                                           [8] CAL_EN [15:12] CAL_K
                                           [18:16] CAL_AVG
0x0C4   PWR_STATUS        RO   0x00000024  [0] ACQ_REQ [1] ACQ_ACK
                                           [2] ACQ_ISO [3] SNAP_REQ
                                           [4] SNAP_ACK [5] SNAP_ISO
                                           [8] CAL_VALID [9] WAKE_REQ
0x0C8   TICK_COUNT        RO   0x00000000  ticks of aon_clk
0x0CC   CAL_VALUE         RO   0x00000000  core cycles per window
0x0D0   CYCLE_COUNT       RO   0x00000000  core cycles, saturating
0x0D4   ENG0_ON           RO   0x00000000  engine 0 gate-on cycles,
                                           saturating
0x0D8   ENG1_ON           RO   0x00000000  engine 1 gate-on cycles,
                                           saturating
0x0DC   COUNT_CLEAR       WO   -           any write clears 0x0D0 to 0x0D8
0x0E0   SLEEP_CTRL        RW   0x00000000  [0] DUTY_EN [1] ACQ_RETAIN
0x0E4   SLEEP_REQ         WO   -           any write requests a sleep
0x0E8   SLEEP_TICKS       RW   0x00008000  [23:0] M, ticks of aon_clk
0x0EC   WAKE_MS           RW   0x00000064  [15:0] N, milliseconds
0x0F0   SLEEP_STATUS      W1C  0x00000100  [3:0] STATE (RO)
                                           [8] TIME_UNKNOWN
                                           [9] NOMINAL (RO)
0x0F4   SLEEP_COUNT       RO   0x00000000  completed sleeps
0x0F8   SLEEP_ELAPSED     RO   0x00000000  E of the last sleep, ticks
0x0FC   SLEEP_RESUME      RO   0x00000000  R[31:0] of the last sleep, block
0x100   JOB_PRN           RW   0x00000000  [9:0] G2_INIT [23:16] TAG
0x104   JOB_DOPPLER       RW   0x00000000  centre Doppler word (signed)
0x108   JOB_STEP          RW   0x00000000  bin step word
0x10C   JOB_BINS          RW   0x00000029  [7:0] bin count
0x110   JOB_SEGMENT       RW   0x000107FE  [14:0] LENGTH [23:16] COUNT
0x114   JOB_CONTROL       RW   0x00000000  [1:0] MODE [2] FRESH
                                           [11:8] ENERGY_SHIFT
                                           [23:16] CHECKPOINT
0x118   JOB_THRESHOLD     RW   0x02800220  [15:0] COARSE [31:16] FINE
0x11C   JOB_PUSH          WO   -           any write pushes the job
0x120   ACQ_STATUS        RO   0x00000000  [3:0] QUEUE_LEVEL [4] BUSY
                                           [5] CAPTURING [6] SNAP_VALID
                                           [15:8] SNAP_ID
0x124   ACQ_ABORT         WO   -           [0] ABORT [1] FLUSH
                                           [2] CAPTURE
0x128   SNAP_CTRL         RW   0x00000000  [0] CAPTURE [1] AT_TIME
                                           [2] RETAIN
0x12C   SNAP_TIME_LO      RW   0x00000000  capture time [31:0]
0x130   SNAP_TIME_HI      RW   0x00000000  [15:0] capture time [47:32]
0x134   SNAP_T0_LO        RO   0x00000000  snapshot time [31:0]
0x138   SNAP_T0_HI        RO   0x00000000  [15:0] time [47:32]
                                           [31:24] SNAP_ID
0x140   JOB_FOLD          RW   0x00000002  [2:0] RATIO
0x200   CH_PRN            RW   0x00000000  [9:0] G2_INIT
0x204   CH_CODE_CHIP      RW   0x00000000  [9:0] chip index
0x208   CH_CODE_FRAC      RW   0x00000000  code fraction
0x20C   CH_CODE_RATE      RW   0x40000000  code rate
0x210   CH_CARR_PHASE     RW   0x00000000  carrier phase
0x214   CH_CARR_FREQ      RW   0x00000000  carrier frequency (signed)
0x218   CH_SPACING        RW   0x01000080  [7:0] EARLY [24:16] VERY_EARLY
0x21C   CH_MODE           RW   0x00000001  [0] HOST_LOOP [1] SBAS
                                           [2] REACQ_EN
0x220   CH_COMMIT         WO   -           [4:0] CHANNEL [9:8] KIND
0x224   CH_STATUS         RO   0x00000000  [0] PENDING [12:8] CHANNEL of
                                           the last accepted CH_COMMIT
0x228   CH_ENABLED        RO   0x00000000  [23:0] enabled channels
0x22C   CH_COMMIT_BLOCK   RO   0x00000000  block of the last commit
0x300   MRING_BASE        RW   0x00000000  [31:5] base, [4:0] read 0
0x304   MRING_SIZE        RW   0x00000000  [15:0] records
0x308   MRING_RPTR        RW   0x00000000  [15:0] read index
0x30C   MRING_WPTR        RO   0x00000000  [15:0] write index
0x310   MRING_CTRL        RW   0x00000000  [0] EN
0x314   MRING_STATUS      W1C  0x00000000  [0] RUN (RO) [1] ERROR
                                           [2] FULL_DROP [3] STOP_DROP
                                           [4] FIFO_DROP
0x318   MRING_DROPS       RO   0x00000000  saturating drop count
0x320   BRING_BASE        RW   0x00000000  as MRING_BASE
0x324   BRING_SIZE        RW   0x00000000  as MRING_SIZE
0x328   BRING_RPTR        RW   0x00000000  as MRING_RPTR
0x32C   BRING_WPTR        RO   0x00000000  as MRING_WPTR
0x330   BRING_CTRL        RW   0x00000000  as MRING_CTRL
0x334   BRING_STATUS      W1C  0x00000000  as MRING_STATUS
0x338   BRING_DROPS       RO   0x00000000  as MRING_DROPS
0x400   LOOP_CTRL         RW   0x00060501  [0] FLL_EN [1] DLL_ORDER2
                                           [2] BIT_UPDATE [11:8] LOCK_SHIFT
                                           [19:16] CN0_LOG
0x404   PLL_K1            RW   0x000DC3E1  [15:0] M [20:16] S (Section 7.4)
0x408   PLL_K2            RW   0x0006AA09  as PLL_K1
0x40C   PLL_K3            RW   0x0000939A  as PLL_K1
0x410   FLL_K1            RW   0x0007BAD4  as PLL_K1
0x414   FLL_K2            RW   0x0001DACE  as PLL_K1
0x418   DLL_K1            RW   0x00038333  as PLL_K1 (Section 7.5)
0x41C   DLL_K2            RW   0x000EEF24  as PLL_K1
0x420   CODE_AID          RW   0x000AAA39  as PLL_K1
0x424   PLOCK_THR         RW   0x004D0080  [7:0] ON [23:16] OFF (Section 7.6)
0x428   CLOCK_THR         RW   0x019A0300  [11:0] ON [27:16] OFF
0x42C   PLL_BIT_K1        RW   0x0012E828  as PLL_K1 (bit intervals)
0x430   PLL_BIT_K2        RW   0x00099724  as PLL_K1
0x434   PLL_BIT_K3        RW   0x0002C4CD  as PLL_K1
0x438   FLL_BIT_K1        RW   0x000CEF24  as PLL_K1
0x43C   FLL_BIT_K2        RW   0x0003AF0B  as PLL_K1
0x440   BSYNC_CFG         RW   0x00000408  [5:0] COUNT [13:8] MARGIN
                                           [16] PLOCK_REQ
0x444   LOSS_CFG          RW   0x00641900  [15:0] CN0_MIN [31:16] COUNT
0x448   REACQ_STEP        RW   0x00100400  bin step word
0x44C   REACQ_BINS        RW   0x00000005  [7:0] bin count
0x450   REACQ_SEGMENT     RW   0x000107FE  [14:0] LENGTH [23:16] COUNT
0x454   REACQ_CONTROL     RW   0x00000000  [11:8] ENERGY_SHIFT
                                           [23:16] CHECKPOINT
0x458   REACQ_THRESHOLD   RW   0x02000200  [15:0] COARSE [31:16] FINE
0x460   BSYNC_STATUS      RO   0x00000000  [23:0] synchronized channels
0x464   LOST_STATUS       RO   0x00000000  [23:0] channels lost
0x468   REACQ_PENDING     RO   0x00000000  [23:0] channels with a job
0x46C   REACQ_PUSHED      RO   0x00000000  saturating count
0x470   REACQ_REFUSED     RO   0x00000000  saturating count
0x474   REACQ_CANCELLED   RO   0x00000000  saturating count
0x478   POST_DROPS        RO   0x00000000  saturating count
0x47C   POST_CLEAR        WO   -           any write clears 0x46C to 0x478
======= ================= ==== =========== ===================================

STATUS repeats bits kept elsewhere. FE_RUNNING is 1 while the sample path
pops entries, that is, while it is not refilling (Section 4.1). ACQ_BUSY,
SNAP_VALID and CAPTURING are the bits of ACQ_STATUS, COMMIT_PENDING is
CH_STATUS.PENDING, and MRING_RUN and BRING_RUN are the RUN bits of the ring
status registers. In ACQ_STATUS, BUSY is 1 while a job runs, CAPTURING
while a capture is starting or running (a job with FRESH = 1 that waits in
the queue does not set it), and SNAP_VALID while the current snapshot is
valid (Section 8.1). QUEUE_LEVEL counts the queued jobs,
including one taken for the next search (Section 8.2), and SNAP_ID is the
number of the last snapshot whose capture has started.

The shadow registers (0x200 to 0x21C) keep their values after a commit and
read back the values last written, so the commit of another channel needs
only the fields that differ. SNAP_CTRL.CAPTURE reads back the value last
written, and a capture is requested only by a write with CAPTURE = 1. A
capture requested with AT_TIME = 1 starts at SNAP_TIME, and every other
capture, including that of a job with FRESH = 1, is a capture *now*
(Section 8.1). A capture keeps the AT_TIME and SNAP_TIME that the
registers hold after the SNAP_CTRL write that requests it, whatever is
written to them later. The saturating counts other than those that
COUNT_CLEAR and POST_CLEAR clear restart only at a core reset.

The registers from 0x440 to 0x47F belong to the loop's bit and lock stage
(Sections 7.8 to 7.11). A write to one of its configuration registers
applies to the dumps processed after it. The reset values give a bit sync
count of 8 with a margin of 4, a C/N0 limit of 25 dB-Hz over 100 dumps,
and five reacquisition bins of 500 Hz with one segment of 2046 samples.

The interrupt causes in IRQ_STATUS and IRQ_ENABLE are listed below.
``irq`` is registered, and is high in the cycle after one in which a bit
is set in both IRQ_STATUS and IRQ_ENABLE. The bits that a write to
IRQ_STATUS clears read as 0 from the second cycle after its access cycle,
and ``irq`` falls in the third cycle after the access cycle of the write
that clears the last enabled cause.

=== ============ ============================================================
Bit Name         Set when
=== ============ ============================================================
0   MRING        coalescing condition met on the measurement ring
1   BRING        coalescing condition met on the bit ring
2   MRING_ERR    measurement ring stopped by an error response
3   BRING_ERR    bit ring stopped by an error response
4   MRING_DROP   a record for the measurement ring was dropped or lost
                 (Section 10.3)
5   BRING_DROP   a record for the bit ring was dropped or lost
6   ACQ_DONE     an ACQ record was written to memory
7   LOSS_LOCK    loss of lock was declared on a channel (Section 7.10)
8   AGC          an AGC window ended
9   TIMEMARK     a timemark was stored in TMARK_LO and TMARK_HI
10  WAKE         a sleep ended and records were unblocked (Section 9.5.4)
=== ============ ============================================================

The refusals, each answered with ``pslverr`` and no effect, are:

* any write to a shadow register (0x200 to 0x21C) or CH_COMMIT while a
  commit is pending;
* CH_COMMIT with CHANNEL above 23, KIND 3, or KIND 1 to a disabled
  channel;
* CH_CODE_CHIP with a chip index (bits 9:0) above 1022;
* JOB_PUSH with eight jobs queued;
* SNAP_CTRL with CAPTURE = 1 while a job is queued or running or a capture
  is requested or running, or when the queue takes a reacquisition job in
  its access cycle (a capture aborted by ACQ_ABORT no longer counts from
  the first access after that write, Section 8.10.1);
* MEAS_CTRL with MEAS_EN = 1 while MEAS_EN is 1, or with PERIOD_MS = 0;
* PPS_CTRL with OFFSET above 4;
* xRING_BASE or xRING_SIZE while that ring's EN is 1, xRING_SIZE below 2
  or at or below xRING_RPTR, and xRING_RPTR at or above xRING_SIZE;
* LOOP_CTRL with CN0_LOG above 8;
* PLOCK_THR or CLOCK_THR with OFF above ON;
* PWR_CTRL with CAL_K + CAL_AVG above 20 (Section 9.3);
* the sleep refusals of Section 9.5.6.

10.3 Rings
----------

Each ring is an array of SIZE records of 32 bytes at BASE. Software owns
BASE, SIZE and RPTR, and the block owns WPTR, the index of the next record
to be written. Records RPTR up to WPTR - 1 (modulo SIZE) are valid. Writing
BASE or SIZE sets WPTR to 0 and leaves RPTR unchanged. A SIZE write at or
below RPTR is refused, so software that shrinks a ring writes RPTR first
(normally 0). A ring is *full* when I + 1 equals RPTR modulo SIZE,
where I is the index of the next burst to issue, that is, WPTR advanced by
the bursts of the ring that await their responses.

A record for a ring is dropped, counted in DROPS and flagged in STATUS,
when the ring's record FIFO is full (FIFO_DROP), when the ring is full at
the time the record would be issued (FULL_DROP), or when the ring is not
running (STOP_DROP). The record FIFO of the measurement ring holds 128
records. It covers a stall of the AXI write channels of up to 1 ms (81,840
core cycles) at the highest rate of tracking and measurement records
(Section 10.6), with seven places left for ACQ and EVENT records. The bit
ring's FIFO holds 16 records.

Each record is written as one burst of eight beats, word 0 first, at
BASE + 32 x I, so no burst crosses a 4 KB boundary. The master has no
read channels. WPTR advances after the burst's OKAY response, in the
order in which bursts were issued. At most four bursts are outstanding.
An AW is never issued later than the first W beat of its burst. The two
rings are served round robin by record.

A response other than OKAY stops the ring. Its WPTR stays at the failed
record, the responses of bursts issued after it are discarded, ERROR is
set, the ring's error cause is raised, and records for the ring are then
dropped (STOP_DROP) until software writes CTRL.EN = 1 again, which resumes
writing at WPTR, whether or not EN was already 1. The failed burst and
every burst whose response is discarded are lost. These are the bursts
outstanding behind the failed one and a burst whose AW is issued in the
cycle of the error response, so up to four records are lost at one error.
Their data may already be in memory at WPTR and the slots after it, but
WPTR never covers them and writing resumes over them. Each lost record is
counted in DROPS when its response arrives, and it has taken its SEQ
number. A burst issued before a BASE or SIZE write whose response comes
after the access cycle of the write is discarded, lost and counted in the
same way. Writing CTRL.EN = 0 stops the ring once its outstanding bursts
have their responses. STATUS.RUN is 1 while the ring runs, that is, while no error
has stopped it and either EN is 1 or bursts of the ring that are not
discarded still await their responses. Records already in the FIFO when
a ring stops are kept and written after it resumes. EXOKAY is treated as
an error, because the master never issues exclusive accesses, and
``bid`` is not checked. A record dropped as FULL_DROP has already taken
its SEQ number, and one dropped as FIFO_DROP or STOP_DROP has not. A ring
whose SIZE is below 2 counts as full. A record is kept or dropped as
FIFO_DROP or STOP_DROP by the state of its ring in the cycle after the one
in which the host takes it, so a record taken in the access cycle of an
xRING_CTRL write already sees the new EN.

10.4 Interrupt coalescing
-------------------------

Each ring counts the records whose OKAY responses arrive. Its cause bit is
set when the count reaches IRQ_COAL.COUNT (0 is taken as 1), or when
IRQ_COAL.TIMEOUT x 1024 core cycles have passed since the first record
counted, if TIMEOUT is not 0. The count and the timer are then cleared.
The count is compared as each record is counted and the timer in every
cycle, so a COUNT written at or below the present count sets the cause at
the next counted record, and a TIMEOUT written below the elapsed time
sets it at once. Every other cause is set at each of its events, without
coalescing.

10.5 Records
------------

Every record has eight 32-bit words, word 0 at the lowest address, and
this header in word 0:

======= ========== ==========================================================
Bits    Field      Meaning
======= ========== ==========================================================
[7:0]   TYPE       record type
[12:8]  CHANNEL    channel, or 0
[23:16] GEN / TAG  channel generation, or job tag for ACQ
[31:24] SEQ        per-ring sequence number, incremented for every record
                   accepted into the ring's FIFO, 0 for the first after a
                   core reset and unchanged by ring register writes
======= ========== ==========================================================

Bits [15:13] of word 0 depend on the type. The record types are given
below. Accumulators and discriminators are signed, two's complement.

DUMP (0x01)

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    [15:0] block of the epoch sample, bits 15:0 [21:16] position of the
       epoch sample in the block
  2-7  the ten 18-bit accumulators packed from bit 0 of word 2 upward:
       P_I, P_Q, E_I, E_Q, L_I, L_Q, VE_I, VE_Q, VL_I, VL_Q (180 bits,
       bits 180 to 191 are 0)
  ==== ========================================================================

DISC (0x02), written after the DUMP of the same dump. Word 0 bit 13 is
FLL_VALID.

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    as DUMP
  2    [15:0] PLL [31:16] FLL
  3    [15:0] DLL
  4    [18:0] prompt magnitude, unsigned
  5-7  0
  ==== ========================================================================

MEAS_HDR (0x03)

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    receiver time of the latch slot [31:0]
  2    [15:0] receiver time [47:32] [31:16] epoch count [15:0]
  3    [23:0] channels in this epoch, one MEAS record each (Section 5.2)
  4-7  0
  ==== ========================================================================

MEAS (0x04). Word 0 bits [15:13] are the lock flags of the channel:
[13] PHASE_LOCK, [14] CODE_LOCK, [15] BIT_SYNC.

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    code epoch count N_code
  2    [9:0] chip index at the latch sample
  3    code fraction at the latch sample
  4    carrier cycles W (signed)
  5    carrier phase at the latch sample
  6    carrier frequency at the latch sample
  7    [15:0] epoch count [15:0], as in MEAS_HDR [31:16] C/N0
  ==== ========================================================================

The lock flags and the C/N0 (in units of 2^-8 dB-Hz) are those of the
loop status (Section 7.7.1) in force at the start of processing of the
latch block L. They reflect every dump of the channel whose epoch lies in
block L - D or earlier and no later dump. BIT_SYNC follows the same rule,
because the bit synchronization flag of a dump with its epoch in block
k_e is also taken into the status at the start of processing of block
k_e + D (Section 7.8).

ACQ (0x05). Word 0 bits [15:13] are the status: 0 detected, 1 not
detected, 2 aborted, 3 rejected.

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    [10:0] PHASE [18:11] BIN [26:19] SEGMENTS [28:27] STEP
       [31:29] FACTOR (Section 8.9)
  2    [7:0] snapshot number [31:8] cycles used, saturating
  3-7  E1 to E5
  ==== ========================================================================

EVENT (0x06)

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    [7:0] event code: 1 TIMEMARK, 2 CAPTURE, 3 SKIPPED, 4 LOSS_LOCK,
       and for TIMEMARK and SKIPPED [8] LOST [23:16] LOST_COUNT
       (Section 9.7.6)
  2    receiver time [31:0]
  3    [15:0] receiver time [47:32] [18:16] phase (TIMEMARK)
  4    [7:0] snapshot number (CAPTURE), skipped counts (SKIPPED, Section
       9.7.5), or for LOSS_LOCK
       [15:0] C/N0 [16] CN0_VALID (an estimate of the generation exists)
       [17] PHASE_LOCK [18] REACQ (a job was made pending)
  5-7  0, except t0 for SKIPPED (Section 9.7.5)
  ==== ========================================================================

Words 2 and 3 of an EVENT record give the receiver time of the timemark
(TIMEMARK), the snapshot time (CAPTURE), t1 (SKIPPED) or the epoch sample
of the dump that declared the loss (LOSS_LOCK, Section 7.10). A LOSS_LOCK
record carries the channel and generation in word 0, and the other codes
have 0 there. Every EVENT record goes to the measurement ring.

BITS (0x07), written to the bit ring. Word 0 bit 13 is SBAS (symbols of
2 ms), and bits 15:14 are 0. A channel makes no BITS record once its
DISABLE commit has been accepted (Section 7.12).

  ==== ========================================================================
  Word Content
  ==== ========================================================================
  1    number of the first bit of the record
  2    receiver time at which the first bit starts [31:0]
  3    [15:0] receiver time [47:32]
  4    32 bits, the first bit in bit 0
  5    [5:0] number of bits, 32 except in a partial record made at sleep
       entry (Section 9.8.4)
  6-7  0
  ==== ========================================================================

Records of one source reach a ring in the order in which the source made
them. The sources are the loop (DUMP, DISC), the loop's bit and lock stage
(BITS, EVENT LOSS_LOCK), the receiver time unit (MEAS_HDR, MEAS, EVENT
TIMEMARK and SKIPPED), the acquisition control (ACQ) and the snapshot (EVENT
CAPTURE). A dump that completes a BITS record and declares loss of lock
makes the BITS record first. The bit and lock stage holds four records
for the host. A record that finds them full is dropped and counted in
POST_DROPS, so the stage never stalls the loop.

10.6 Record rates
-----------------

With 24 channels in host-loop mode the loop makes 48 records per
millisecond, all of which can fall in one block. A measurement period of
1 ms adds 25. Because a code period can be slightly shorter than 1 ms, a
channel can dump twice within 1 ms, so within any 1 ms the measurement
ring receives at most 121 DUMP, DISC, MEAS_HDR and MEAS records. ACQ and
EVENT records come on top of these. LOSS_LOCK events add at most 24
records per LOSS_CFG.COUNT milliseconds. The bit ring receives one BITS
record per 640 ms from a GPS channel and one per 64 ms from an SBAS
channel, and a sleep entry adds at most one partial record per channel.

11 Collisions
=============

The table below gives the outcome wherever two requests meet on one
register, channel or resource.

================================= ===========================================
Case                              Outcome
================================= ===========================================
shadow write or second commit     refused with ``pslverr``, the pending
while a commit is pending         commit is not changed
commit to a disabled channel      FULL completes at the next block
                                  boundary, where the channel joins the
                                  schedule with every field from the
                                  commit, DISABLE completes at once, RATE
                                  is refused
commit against a dump in flight   the dump keeps its old generation and is
                                  delivered, and its DUMP and DISC records
                                  carry that generation
commit against a pending loop     the host commit is merged first, a loop
update at the same fetch          update whose generation is no longer
                                  current is dropped
FULL commit near a code epoch     the first epoch after it gives no dump, so
                                  the dump slot is never overwritten
loop update against DISABLE       an update still pending when its channel's
                                  DISABLE takes effect, or arriving while
                                  the channel is disabled, is dropped
                                  without effect or error
loop update of an old generation  dropped without effect or error at the
                                  fetch of its target block or later, even
                                  if that block has passed
host capture against replay       refused with ``pslverr`` while a job is
                                  queued or running
host capture against a            refused with ``pslverr`` when the queue
reacquisition job                 takes the job in the access cycle of the
                                  SNAP_CTRL write, and the job is queued
fresh-capture job against jobs    jobs of the current snapshot overtake the
of the current snapshot           waiting job, and the capture starts when
                                  none of them remain
abort against the end of a job    the job that ends first wins, and the
in the same cycle                 abort then applies to nothing and is
                                  ignored, so every job has one record
abort with no job running         ignored (FLUSH still empties the queue)
capture abort with no capture     ignored, and no job is affected
waiting or running
capture abort against a capture   the abort wins, the first sample is not
start in the action cycle         stored, no CAPTURE record is made and
                                  SNAP_ID and SNAP_T0 keep their values
capture abort against the last    a capture runs until the cycle after its
sample of a capture               last sample is stored, and is stopped
                                  with its snapshot invalid if the abort
                                  acts by then
capture abort against a capture   a capture requested before the action
request                           cycle is aborted, no job requests one in
                                  the action cycle, and a SNAP_CTRL write
                                  from the next access on is not refused
                                  because of the aborted capture
capture abort with ABORT or FLUSH each bit acts as alone, the running job
in one write, or against an       makes one aborted record, and a queued
earlier ACQ_ABORT write           job that a flush reaches ends aborted
                                  rather than rejected
capture abort against the end of  the job that ends first wins, and a job
the running job                   taken for the next search that becomes
                                  the running job in the action cycle is
                                  aborted
capture abort against sleep entry a waiting capture is aborted by ACQ_STOP
                                  in any case, and a running capture is
                                  stopped by the write, which is accepted
                                  during entry
JOB_PUSH or reacquisition job     a job pushed after the ACQ_ABORT write is
against ACQ_ABORT with FLUSH      kept, and reacquisition jobs are refused
                                  until the flushed jobs have ended
abort during a coarse, fine,      the job ends aborted within 64 cycles
group or resolution step          with the step and factor running
abort during a test that starts   the test takes effect first, and the
another step                      abort ends the job in the new step
coarse test passing while later   the remaining segments and every later
segments or passes are in flight  coarse pass are flushed by pass tag and
                                  none of their cells enters a list, and
                                  the first fine pass is offered in the
                                  following cycle
a two-step or fold job next to    it starts after the earlier job has made
any other job                     its record, and the next job starts
                                  after its own record
job queue full                    JOB_PUSH refused with ``pslverr``
host push and reacquisition job   the host job is queued first, and the
in one cycle                      reacquisition job is taken only if two
                                  places remain free after it
reacquisition job against a full  refused and counted in REACQ_REFUSED, the
queue                             job stays pending and is offered again at
                                  the channel's next dump
FULL commit against a pending     dumps of the old generation offer
reacquisition job                 nothing, and the first dump of the new
                                  generation cancels the job and counts it
                                  in REACQ_CANCELLED
loss of lock while a job of the   the job stays pending once, no second
channel is pending                job is made
BITS record and loss of lock at   the BITS record is made before the EVENT
one dump                          record
DISABLE of a synchronized channel the record being filled is discarded at
                                  the acceptance, and the dumps that the bit
                                  and lock stage handles after it are
                                  ignored (Section 7.12)
DISABLE against a dump of its     the bit and lock stage ignores a dump that
channel in flight                 leaves the engines in the commit cycle or
                                  later, handles one that it has finished
                                  before the commit cycle, and handles or
                                  ignores in full one in between (Section
                                  7.12)
bit and lock stage record buffer  record dropped and counted in POST_DROPS,
full                              the loop never waits
POST_CLEAR or COUNT_CLEAR against the clear acts in the cycle after the
a count increment                 access cycle and wins over an increment
                                  in that cycle, so the count restarts
                                  from 0
W1C clear of a bit against a new  an event from the cycle after the access
event of that bit                 cycle on leaves the bit set, and one in
                                  the access cycle is kept by the ring
                                  STATUS registers but cleared in
                                  IRQ_STATUS and SLEEP_STATUS
configuration write against a     the dump processed in the cycle of the
dump being processed              write may use the old or the new value,
                                  later dumps use the new one
two records in one cycle          taken round robin, none lost
ring full                         record dropped, counted, FULL_DROP set,
                                  drop cause raised
xRING_RPTR write against a record a record that reaches the issue point in
issue                             the access cycle is checked against the
                                  old RPTR, and later records against the
                                  new one
AXI error response                ring stopped at the failed record,
                                  ERROR set, error cause raised
TMARK_HI read against a new       VALID stays set for the new timemark
timemark
RXTIME_LO read against its        the read returns the receiver time of its
increment                         access cycle (Section 5.1) and RXTIME_HI
                                  is latched from the same value
wake request during sleep entry   the sleep completes with the shortest
                                  sleep if the request is still high when
                                  the AON domain accepts the sleep, and has
                                  no effect if it fell before
SLEEP_REQ against the end of a    one sleep, the duty cycle restarts after
wake period in the same cycle     it
SLEEP_REQ during a sleep          refused with ``pslverr``
core reset while core clock is    ``core_clk_req`` rises within three ticks,
stopped                           the core leaves reset awake with
                                  TIME_UNKNOWN set
AON reset during a sleep, before  the sleep ends, t1 = t0 and TIME_UNKNOWN
receiver time is set at wake      is set
================================= ===========================================
