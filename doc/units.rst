==================================
Menominee-GNSS Unit Interfaces
==================================

1 Conventions
=============

Signals between units are named source_destination_meaning and carry the
packed types of ``mnm_pkg``. Every unit-to-unit signal is launched and
taken on ``core_clk`` or on a gated copy of it. ``pwr_fe_disable`` is also
synchronized to ``fe_clk`` inside ``mnm_fe``, so it is driven from a flop.
A strobe
marked *valid* without a ready is taken by the consumer in the cycle it is
high and is never held back. A valid/ready pair follows the AXI rule: the
source holds valid and data until ready is seen.

The receiver time unit defines two broadcast signals. ``tbase_slot`` is
high for one cycle every five cycles, in the cycle in which
``tbase_rxtime`` takes the value of the new slot. ``tbase_rxtime`` then
holds that value for five cycles.

The APB slave in ``mnm_host`` drives ``prdata``, ``pslverr`` and
``pready`` from flops, so every access has one wait state (Section 10.1
of the specification) and no input of the unit reaches them.

2 Signals
=========

The unit-to-unit signals are listed below with their rules.

================================ ===========================================
Signal                           Rule
================================ ===========================================
``fe_trk_sample``,               strobe, one per tracking sample, at most
``fe_trk_index``                 8 cycles after the strobe of slot 4n+3,
                                 with n in ``fe_trk_index``
``fe_snap_sample``,              strobe, one per snapshot sample, at most
``fe_snap_index``                8 cycles after the strobe of slot 8m+7
``host_fe_cfg``                  register fields, static between writes;
                                 ``agc_restart`` pulses on AGC_WINDOW writes
``fe_host_status``               counters and AGC results, ``agc_done``
                                 pulses for one cycle per window
``tbase_trk_latch``              next latch sample, valid from at least
                                 2,560 cycles before its block is processed
                                 until the epoch closes or moves. A MEAS_EN
                                 clear withdraws it in any cycle. The
                                 engines take it at the ``trk_tbase_mask``
                                 strobe, so a block that started with it
                                 is reported with the latch flag even after
                                 a clear, and no capture is made from those
                                 reports
``trk_tbase_report[e]``          strobe, one per channel and block from
                                 engine e, at most one per 64 cycles
``trk_tbase_mask``               strobe at the start of each block's
                                 processing with the channels scheduled
``tbase_host_status``            timemark value, ``timemark_event`` pulse
``host_trk_commit``              strobe for one cycle on an accepted
                                 CH_COMMIT write, with the shadow values
``trk_host_status``              ``pending`` from the cycle after the commit
                                 strobe until it takes effect, ``done``
                                 pulses then, ``enabled`` channel mask
``trk_loop_dump[e]``             strobe, at most one per 64 cycles per
                                 engine, never held back
``loop_trk_update``              strobe, at most one per cycle, issued
                                 before the processing of its target block
                                 starts and merged at the fetch for it
``trk_loop_mask``                ``trk_tbase_mask``, which also tells the
                                 loop when each block's processing starts
``host_loop_cfg``                loop register fields, static between
                                 writes, sampled once per dump, and
                                 CODE_AID once per propagation request
``loop_post_result``             strobe, one per processed dump, in the
                                 order in which the loop processes them,
                                 at least 32 cycles apart; FIRST marks the
                                 first dump of a generation
``post_loop_bits``               bit state per channel, stable from the
                                 previous result of the channel until the
                                 channel's next dump is processed, and 0
                                 from the cycle after an accepted FULL or
                                 DISABLE commit of the channel until the
                                 first result of a new generation; a
                                 propagation of the channel
                                 sets the phase of its first dump after
                                 wake before ``post_loop_prop_done``
``loop_status``                  registered, changes only in the cycle after
                                 a ``trk_loop_mask`` strobe
``post_tbase_sync``              per channel bit sync flag, changed at the
                                 ``trk_tbase_mask`` strobe of block k_e + D
                                 as ``loop_status`` is; the receiver time
                                 unit reads both for a channel within 17
                                 cycles after its latch block report, so
                                 neither may change before the next
                                 strobe
``post_acq_job``,                one-cycle offer: ``valid`` is high for one
``acq_post_job_ready``           cycle and the job is queued if ready is
                                 high in that cycle, otherwise refused and
                                 not held; ready depends on registered
                                 state and the host push strobe only
``host_post_cfg``                register fields, static between writes;
                                 ``count_clear`` pulses on POST_CLEAR
``post_host_status``             channel masks and counts,
                                 ``loss_event`` pulses once per declared
                                 loss of lock
``trk_pwr_eng_busy[e]``          high one cycle before engine e needs its
                                 clock and until it no longer does, from
                                 registered state only, so it stays high
                                 for the whole of a code jump
``pwr_eng_clk_en[e]``            clock enable of engine e, registered
``loop_pwr_busy``                loop datapath needs its clock next cycle,
                                 from registered state only
``acqctl_pwr_acq_want``          ACQ domain needed, driven from flops; it
                                 stays high for the cycle after the
                                 correlator becomes idle
``pwr_acq_ready``                ACQ domain powered, out of reset and open
``snap_pwr_want``,               SNAP domain needed, powered and open
``pwr_snap_ready``
``host_acq_push``                strobe on an accepted JOB_PUSH write with
                                 ``host_acq_job``; the host refuses the
                                 write while ``acq_host_full`` is high
``host_acq_abort``,              strobes from ACQ_ABORT, one for each of
``host_acq_flush``,              ABORT, FLUSH and CAPTURE
``host_acq_capture_abort``
``host_acq_capture``             strobe on an accepted SNAP_CTRL write with
                                 CAPTURE = 1; the host refuses it while
                                 ``acq_host_capture_refuse`` is high
``acqctl_snap_capture``          strobe, start a capture at once or at time
``acqctl_snap_abort``            strobe, only while a capture is requested
                                 or running; the capture stores no sample
                                 from this cycle on, wins over a request
                                 or start in the same cycle, and the
                                 status shows neither capturing nor a
                                 valid snapshot in the next cycle
``acqctl_snap_replay``,          valid/ready, one request per pass; ready
``snap_acqctl_replay_ready``     is driven from flops and is ignored in a
                                 flush cycle, where the request offered
                                 is dropped
``acqctl_snap_flush``            strobe, drop queued replays and prefetch
``acqctl_snap_hold``             snapshot still needed by a job
``snap_acqcorr_sample``,         valid/ready, one sample per cycle; the
``acqcorr_snap_ready``           samples are 0 to segment_length x
                                 segment_count - 1 of each accepted pass in
                                 the order of acceptance, and after an
                                 abort the source drops the rest of the
                                 samples of the flushed passes; ready is
                                 driven from flops and is ignored in an
                                 abort cycle, where no sample is
                                 transferred
``acqctl_acqcorr_pass``,         valid/ready, one descriptor per pass,
``acqcorr_acqctl_pass_ready``    accepted before the previous pass ends;
                                 lane j tests phase code_base + j modulo
                                 2046; code_block is k for a block pass of
                                 block k (code_base 256k) and 0 for a
                                 centred pass, and block 7 masks lanes 254
                                 and 255; new_code selects the other of the
                                 two code registers and changes only
                                 timing; fold + 1 NCOs at doppler +
                                 l x fold_step wipe each sample
``acqctl_acqcorr_abort``,        strobe with ``acqctl_snap_flush``, flush
``acqctl_acqcorr_abort_mask``    lanes whose pass tag bit is set in the
                                 mask; the mask names every pass in flight
                                 and the descriptor being offered, whose
                                 valid may stay high in the abort cycle
                                 while its ready is ignored
``acqcorr_acqctl_drain``         strobe driven from flops, one lane energy
                                 per cycle, with the pass tag, the lane,
                                 the segment index of the checkpoint and
                                 ``last`` for the final segment; in an
                                 abort cycle it may still carry an entry
                                 of a pass named in the mask, and the
                                 consumer drops it
``acqcorr_acqctl_idle``          no pass in flight
``pwr_acq_stop``,                level from sleep entry step 1 until
``acqctl_pwr_idle``              records are unblocked; idle is high while
                                 no job is queued or running, no capture
                                 is in progress and no ACQ record waits
                                 for the host; it is driven from flops,
                                 so it may rise a cycle late but never
                                 early;
                                 the stop aborts a capture that has not
                                 stored its first sample
``pwr_trk_sleep``                ``hold`` level from entry step 2 to the
                                 end of PROPAGATE, and the engines stay
                                 stopped until block ``resume_block``
                                 whatever ``hold`` does after that (a new
                                 sleep can raise it before then);
                                 ``start`` strobe in wake step 3 with
                                 ``resume_block``
``trk_pwr_sleep``                ``held`` level once the last block before
                                 ``stop_block`` is written back, until
                                 ``hold`` falls; ``done`` strobe when every
                                 enabled channel is propagated
``trk_pwr_sleep.held`` at the    a rise is the fixed stop at which the stage
bit and lock stage               makes its partial BITS records, once
                                 ``loop_post_drained`` is high, one per
                                 channel whose record being filled holds a
                                 whole bit, in ascending channel order; a
                                 cancelled stop never raises ``held``, and
                                 after a propagation every record is empty
``trk_loop_prop``,               strobe pair, one channel at a time: the
``loop_trk_prop``                loop answers each request before the next
                                 is sent, within 256 cycles
``trk_tbase_prop``               strobe, one per propagated channel
``trk_loop_prop.start_epoch``    1 when sample 64S of the channel has an
                                 epoch, which is not counted in N
``trk_loop_prop.host_loop``,     CH_MODE.HOST_LOOP and generation of the
``trk_loop_prop.generation``     channel at sample 64S; the loop takes the
                                 filter rates only for a hardware-loop
                                 channel whose last dump had this generation
``loop_trk_prop.carr_freq``,     propagation rates F and V of the answer;
``loop_trk_prop.code_rate``      the engines write them into the context
                                 and the channel resumes with them
``loop_post_prop``,              strobe pair per propagated channel with
``post_loop_prop_done``          E = N + start_epoch; done comes within
                                 64 cycles, and ``loop_trk_prop`` follows
``post_loop_idle``               level from registered state, the bit and
                                 lock stage part of ``loop_pwr_idle`` apart
                                 from the partial records
``post_loop_partial_done``       registered level, high from the cycle after
                                 the partial BITS records of a fixed stop
                                 are all made until the cycle after
                                 ``held`` falls; the loop unit counts the
                                 stage as busy while ``held`` is high and
                                 this is low
``loop_post_drained``            registered, high in the cycle after no dump
                                 strobe, stored dump, queued channel, running
                                 microprogram, update or result was left in
                                 the loop unit
``loop_pwr_idle``                no dump stored or in the datapath, and no
                                 record, bit or offer pending in the bit
                                 and lock stage; it falls in the cycle after
                                 ``held`` rises, so the power unit takes it
                                 only from the second cycle of ``held``
``pwr_tbase_sleep``              ``asleep`` level from entry step 3 until
                                 wake step 4; ``note`` and ``set`` strobes
                                 at tick edges, ``set`` with ``elapsed``
                                 = t1 - t0; ``resume`` strobe with
                                 ``resume_block``
``tbase_pwr_idle``               no measurement epoch waits for records
``pwr_fe_disable``               level, high in every cycle of ASLEEP (from
                                 the cycle after the note) and driven from a
                                 flop, because the front end synchronizes it
                                 to ``fe_clk``; ``fe_enable`` is FE_EN and
                                 not this, registered
``pwr_host_drain``,              drain level from entry step 4 until
``host_pwr_drained``             records are unblocked; drained is high
                                 while the record FIFO of every running
                                 ring is empty and no AXI write awaits its
                                 response (a stopped ring keeps its
                                 records through the sleep)
``*_host_record``,               valid/ready; ready is registered and is
``host_*_record_ready``          given only to a source whose valid was
                                 high in the cycle before; the host takes
                                 a record from every source within 48
                                 cycles, takes none from the second cycle
                                 of ``pwr_host_drain`` on, and drops a
                                 record itself when its ring cannot take
                                 it; word w of a record is bits 32w+31 to
                                 32w of ``record``
================================ ===========================================

3 Isolation
===========

The outputs of ``mnm_acqcorr`` reach the core through clamps in
``mnm_top`` that hold valid and ready at 0 and idle at 1 while
``acq_iso_en`` is high. The snapshot banks are clamped inside
``mnm_snap``, which reads nothing from them while ``pwr_snap_ready`` is
low.

4 Parameters
============

The lane count of ``mnm_acqcorr`` is the module parameter ``LANES``.
``mnm_top`` leaves it at ``ACQ_LANES`` (256), the count at which the
specification defines the correlator, and every other unit assumes 256. A
smaller count is used for the correlator's own layout and unit tests only.
The parameter is listed below.

========== ======= ============================================================
Parameter  Default Rule
========== ======= ============================================================
``LANES``  256     a power of two from 16 to 256, checked at elaboration, so
                   that each of the 16 chip copies of the code lines feeds an
                   equal group of at least one lane
========== ======= ============================================================

With fewer lanes, lane j of a pass still tests phase code_base + j modulo
2046. A block pass therefore covers the first ``LANES`` phases of its
block of 256, and a centred pass the ``LANES`` phases from code_base.
Lanes 254 and 255 of block 7 do not exist, and no lane is masked. The drain streams
lanes 0 to ``LANES`` - 1 at each checkpoint, and the noncoherent memory
holds ``LANES`` words, in flip-flops up to 128 lanes and in a 256 x 32
SRAM macro at 256. The pass descriptor and the drain record keep their
formats, and a pass still ends its samples, one cycle per lane and the
pipeline depth after its first sample.

5 RAM Wrappers
==============

``mnm_ram_1p`` gives the word of a read (``ram_en`` high and ``ram_we``
low at a clock edge) on ``ram_rdata`` from that edge on, holds it until the
next read and leaves it unchanged on a write.
