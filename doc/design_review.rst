==================================
Menominee-GNSS Design Review
==================================

1 Method
========

The microarchitecture plan was reviewed before design work by working
concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the budgets recomputed.
A second reading of the plan against the requirements added six cases
(R1 to R6). Each finding below was shown by a failing case, and the plan
and the specification were changed to remove it. DR14 was found later,
in a result of ``acqjob_two_step`` against the truth of its sky, and the
specification and the RTL were changed to remove it. DR15 to DR17 were
found later, in a reading of the register map against the lock, ring and
calibration rules, and the specification and the RTL were changed to
refuse the writes that cause them. DR18 was found by the flush proof of
the job queue, and DR19 and DR20 by reading the queue against Sections
8.1, 8.2 and 8.10 of the specification. DR21 was found by the overflow
proof of the sample FIFO, and the RTL was changed to remove it. DR22 to
DR25 were found in a reading of the specification against the RTL, and
the RTL was changed to remove them. DR26 was found in the same way against
Section 2 of the specification, and DR27 in a reading of the job abort
logic against Section 8.10 while the capture abort was added. The RTL
was changed to remove both. DR28 to DR32 were found in a reading of the
wake sequence, the clock-domain crossings and the layout constraints
against Sections 2 and 9 of the specification, and the RTL and the
constraints were changed to remove them. DR33 to DR38 were found by
tests that clear or set MEAS_EN, write PPS_CTRL and enable a ring around
the latch block and the steps of a sleep, and by a reading of the units
against the rule that a register write or a sleep step can withdraw a
broadcast in any cycle. The checkers, the RTL and the specification were
changed to remove them. DR39 was found by PPS_PERIOD writes during the
PPS move of a wake, and DR40 by a reading of every unit for multi-cycle
computations that read a register or an input that a write or a sleep
step can change before they end. The RTL was changed to remove both.

2 Findings
==========

The table gives each finding with its failing case, its severity, the fix
and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - After reset no channel is enabled. A commit is merged only at a
       context fetch, and disabled channels are never fetched, so the first
       commit stays pending and every later shadow write is refused.
     - high
     - A FULL commit to a disabled channel is written through the context
       RAM in an idle cycle, and the channel joins at the next block.
     - ``trk_smoke``, ``trkeng_commits`` (FULL commit to a disabled channel, channel joins at the next block)
   * - DR2
     - The latch falls at position 32 of a block and a channel's epoch at
       position 40. The epoch is counted before the record is built, so
       the code measurement is 1 ms wrong. A carrier wrap after the latch
       gives a one-cycle error in the same way.
     - high
     - The latch-block report gives wraps and epoch after the latch sample
       apart, and the time unit builds the record between the two parts.
     - ``trkeng_one`` to ``trkeng_random`` (latch split checked in every block report), ``tb_tbase``, ``top_trk_meas24`` (epoch and wrap after the latch sample)
   * - DR3
     - A channel at +1500 Hz sleeps 310 ms. Its 465 carrier cycles and 310
       code epochs are never reported, so transmit time, accumulated
       carrier and bit phase are wrong after wake.
     - high
     - Wake propagation sends the whole cycles and epochs as one wide
       report and advances the bit phase and count. The engines read each
       enabled channel's context after wake, the loop unit computes the
       new phases and the cycle and epoch counts exactly, the time unit
       adds the counts and the bit and lock stage advances the bit phase.
     - ``trkeng_sleep_one``, ``trkeng_sleep_eight``,
       ``trkeng_sleep_full24``, ``trkeng_sleep_commits``,
       ``trkeng_sleep_reset`` (every request, report and written context
       against the model, dumps after block R bit for bit); ``tb_loop``
       (propagation answers against exact integer arithmetic, each within
       160 cycles); ``loop_post_sleep`` (bit phase and bit numbers after
       wake); ``tb_tbase_sleep`` (propagation counts in later MEAS
       records); ``top_sleep_proof`` (four hardware-loop channels through
       three sleeps of 300 ms, every propagation, dump and measurement
       epoch against the model)
   * - DR4
     - A measurement epoch or PPS falls inside sleep. Its block is never
       processed, so the time unit waits for it forever.
     - high
     - After wake the next epoch and PPS move past the resume block, and
       the skipped ones are counted in an EVENT record. An epoch whose
       latch block was processed before the stop block completes before
       the core sleeps.
     - ``tb_tbase_sleep`` (sets forwards and backwards, epochs and pulses
       moved and counted in SKIPPED records, an epoch in flight at
       entry completed before the unit is idle); ``tb_pwr_sleep`` (entry
       waits for an open epoch); ``top_sleep_events`` (an epoch and a PPS
       inside sleep, the SKIPPED record and the next epoch and pulse)
   * - DR5
     - 24 dumps leave the engines within one block while the loop takes 60
       to 200 cycles per dump, and the loop waits on a stalled ring, so
       dumps are lost and updates are late.
     - high
     - One dump slot per channel with a queue in epoch order. The loop
       never waits on a ring, and the host drops and counts what a ring
       cannot take.
     - ``tb_loop`` (bursts of 24 dumps in one block with a slow host), ``top_axi_stall`` (1 ms AXI stall, nothing lost)
   * - DR6
     - The core reset is pulsed while the core clock is stopped. Nothing
       requests the clock, so the reset never ends and the first APB
       access hangs.
     - high
     - The AON logic requests the clock at once on a core reset. The
       request flop towards the AON domain has the asynchronous core
       reset, so a core reset while asleep withdraws it and
       ``core_clk_req`` rises within three ticks. The core leaves reset
       awake with receiver time marked unknown.
     - ``tb_pwr_sleep`` (core reset and AON reset while asleep);
       ``top_sleep_reset`` (core reset while asleep, then an APB access in
       the first cycle after the reset ends)
   * - DR7
     - An update computed late in a block is merged one block later, while
       the model applies it at block k + D, so the loop cannot match the
       model.
     - medium
     - Each loop update carries its target block and is merged only at the
       fetch for that block.
     - ``trkeng_updates``, ``trkeng_delay1`` (updates merged only at their target block), ``trkeng_update_disable``, ``trkeng_random`` (stale updates dropped without error); ``tb_loop`` (24 epochs in one block, every update issued before its target block starts and equal to the bench's fixed-point loop)
   * - DR8
     - A strong signal on a fine-bin border fills four list entries with
       one peak, so the ratio of largest to third largest is 1 and the job
       fails.
     - medium
     - The list holds peaks. A cell within two half chips and one bin of a
       listed peak replaces it if larger and is dropped otherwise.
     - ``tb_acqctl`` (neighbour merging, ties), ``top_acq_search``, ``acqjob_borders`` (Doppler on a coarse-bin border at every factor with the code phase a quarter chip from a cell, peak at the 2045-to-0 wrap in the fine and resolution windows)
   * - DR9
     - A checkpoint spacing in samples makes a checkpoint and a segment end
       meet in the drain in one cycle, and one energy is lost.
     - medium
     - Checkpoints fall on segment ends and are counted in segments.
     - ``acqcorr_*``, ``acq_path_steps`` and ``acqjob_*`` with the drain assertion of one lane per cycle, two-step jobs through every factor with checkpoint spacings of 1, 2, 8 and 79 and a checkpoint on the last segment
   * - DR10
     - One C/N0 point of the detection target is about 600 million cycles
       at the top level, far beyond the CI budget.
     - high
     - Statistical targets are measured on the acquisition units with the
       snapshot loaded by backdoor, and tracking accuracy on the engines
       fed with the model's streams.
     - ``make detection`` (acquisition units, snapshot by backdoor, seeds split over parallel runs) and ``make accuracy`` (engines, code generators and loop fed with the model's streams); the detection run covered 61 to 62 snapshots per point, not 200, see the README
   * - DR11
     - Stepping the Gold generators one chip at a time after wake takes up
       to 1022 steps per channel, nearly ten blocks for twelve channels.
     - high
     - The generators jump by stored powers of the LFSR matrices, at most
       ten steps per register.
     - ``trk_smoke``, ``trkeng_commits`` (FULL commits at arbitrary chip indices through the jump); ``trkeng_sleep_*`` (Gold registers and chip history after propagation against single steps from chip 0)
   * - DR12
     - A cold search with a serial 20 ms capture takes 25,630,656 cycles,
       over the 24,000,000 target.
     - medium
     - Replay of a pass starts as soon as its samples are written, so only
       the first 1 ms of capture precedes the search.
     - ``top_acq_budget`` in ``make test-long``: 21,555,033 cycles
   * - DR13
     - With channel c fixed to engine c mod 2, eight satellites on even
       channels load engine 0 alone, whose enable reaches 43 percent.
     - medium
     - The scheduler deals the enabled channels alternately to the engines
       at each block.
     - ``trkeng_eight``, ``top_trk_enable8``: 20.2 percent per engine
   * - DR14
     - PRN 12 at -2250 Hz and 56 dB-Hz in a two-step job of 41 bins. The
       coarse bins run upwards and the coarse step ends at the first
       passing test. A coarse segment spans about half a cycle of the
       coarse bin width, so the bin below the signal's own sees it about
       4 dB down and passes first. The fine window, one fine bin wider than
       that bin on each side, misses the signal, which is reported at
       -4000 Hz.
     - high
     - A passing coarse test is followed by an extension upwards. While
       the first peak lies in the newest bin, the bin above runs its eight
       block passes with the segments tested so far and enters its last
       energies untested. The fine step takes the first peak once it stays.
     - ``acqjob_two_step`` (PRN 12), ``acqjob_sweep_*`` (signals swept
       across the coarse bins against the model), ``tb_acqctl_steps``
       (extensions of one to three bins and up to the last bin against the
       bench's reference, extension passes back to back)
   * - DR15
     - PLOCK_THR is written with ON = 0x40 and OFF = 0x60. A channel whose
       filtered estimate stays between the two sets PHASE_LOCK at one dump
       and clears it at the next, so the flag toggles at every dump. The
       same holds for CLOCK_THR and CODE_LOCK.
     - medium
     - A PLOCK_THR or CLOCK_THR write with OFF above ON is refused with
       ``pslverr`` and has no effect.
     - ``tb_host`` (OFF = ON taken and OFF = ON + 1 refused for both
       registers, also as the first access after a reset, the loop
       configuration unchanged after a refusal), and the host checker's
       ``a_lock_threshold_refused``, ``a_lock_threshold_order`` and
       ``a_lock_threshold_kept``
   * - DR16
     - The measurement ring of 64 records is read up to RPTR = 40,
       disabled, and resized to 32 records with RPTR left at 40. I + 1
       never equals 40 modulo 32, so the ring never counts as full, and
       new records overwrite records that software has not read.
     - high
     - An xRING_SIZE write at or below that ring's RPTR is refused, so
       software that shrinks a ring writes RPTR first.
     - ``tb_host`` (SIZE = RPTR refused and SIZE = RPTR + 1 taken on both
       rings, SIZE 1 refused and SIZE 2 taken as the first access after a
       reset, a refused SIZE keeps WPTR, and the ring of SIZE = RPTR + 1
       fills when the next burst would reach RPTR), and the host checker's
       ``a_ring_size_refused``, ``a_ring_rptr_below_size`` and
       ``a_ring_kept``
   * - DR17
     - PWR_CTRL is written with CAL_K = 15 and CAL_AVG = 7. The window of
       2^22 ticks holds about 1.05 x 10^10 core cycles, CAL_VALUE
       saturates at 2^32 - 1, and the elapsed time after a sleep comes out
       about 2.4 times too short.
     - medium
     - A PWR_CTRL write with CAL_K + CAL_AVG above 20 is refused, whatever
       CAL_EN.
     - ``tb_host`` (CAL_K + CAL_AVG = 20 taken and 21 refused, with CAL_EN
       at 0 and 1, also as the first access after a reset), and the host
       checker's ``a_cal_window_refused``, ``a_cal_window_range`` and
       ``a_pwr_ctrl_kept``
   * - DR18
     - Two reacquisition jobs wait when ACQ_ABORT with FLUSH acts, and a
       host job with FRESH = 0 is pushed while the first is dropped. It
       names the current snapshot, so it overtakes the second and is
       dropped in its place, and the flushed job then runs.
     - high
     - No job overtakes another while flushed jobs are ended, and a job
       pushed as the flush acts is named as if after it.
     - ``acq_queue_flush``, ``acq_intake`` (host push and reacquisition
       offer in every cycle of a flush)
   * - DR19
     - A reacquisition job waits while 16 host jobs of the current
       snapshot pass it. The 5-bit push stamps that order the two job
       FIFOs wrap, so a later host job with FRESH = 1 compares as older
       and its capture starts first.
     - high
     - The FIFOs are ordered by a count of reacquisition pushes. At most
       four lie between the two heads, so a 4-bit count cannot wrap into
       a wrong order (``a_stamp_window``).
     - ``acq_intake`` (15, 16, 17, 32 and 33 host jobs passing),
       ``acq_queue_records``
   * - DR20
     - ACQ_ABORT with FLUSH ends the running job while a reacquisition
       job of a newer snapshot heads the queue, and a host job with
       FRESH = 0 is pushed behind it. The snapshot hold followed the
       selected head only, so the current snapshot was released and the
       kept job was rejected. A reacquisition job taken in the cycle after
       the write was flushed.
     - medium
     - The snapshot is held while a flush is carried out and while either
       FIFO head names it. Reacquisition jobs are refused from the cycle
       after the write.
     - ``acq_intake`` (host push with FRESH = 0 in every cycle of a
       flush), ``a_flush_refuses``
   * - DR21
     - The core is reset alone while samples arrive. The sample FIFO holds
       its write side in reset, and the fe-side drop count takes each
       refused write as an overflow, so FE_OVERFLOWS rises with no sample
       lost and adds again the overflows counted before the reset.
     - medium
     - The drop count and its ready flag are reset by the FIFO's own
       write-side reset (fe or core reset).
     - ``sample_fifo_overflow`` (``a_overflow_once``), ``tb_fe``,
       ``top_reset_core``
   * - DR22
     - A receiver time set at wake loads a t1 behind the running time (an
       AON reset, or a clock that was not stopped). The power unit takes
       the resume block R from the running time, but the epoch and PPS
       moves took their limit from t1, so an epoch or pulse could land
       before block R and SKIP_COUNT was short.
     - medium
     - The move limit is 256 x R from the later of t1 and the running
       time, as Section 9.7.1 of the specification gives.
     - ``tb_tbase_sleep`` (elapsed time lost), ``top_sleep_aon_reset``
   * - DR23
     - A second loss of lock is declared while the channel's first
       reacquisition job still waits. No second job is made, but the
       LOSS_LOCK record set REACQ.
     - low
     - REACQ is set only when the declaration makes a job.
     - ``tb_loop_post`` (channel 8, declared twice under a refusing queue)
   * - DR24
     - A burst is issued before a BASE or SIZE write to its ring, and its
       response arrives in the cycle after the write. It was taken as
       OKAY, counted for coalescing and could raise ACQ_DONE, while WPTR
       was cleared and DROPS did not count it.
     - medium
     - A response in that cycle is discarded and counted as lost, as for
       every burst issued before the write.
     - ``tb_host`` (responses after a BASE write), ``host_rec_wptr``
   * - DR25
     - An exhaustive job whose every cell has energy 0 (an energy shift
       that clears every cell, or a blanked snapshot) passed E1 x 256 >=
       COARSE x E5 and ended detected at phase 0.
     - medium
     - No test passes on an all-zero peak list in any mode, so Section 8.6
       of the specification also asks E1 above 0.
     - ``tb_acqctl`` (an all-zero exhaustive surface)
   * - DR26
     - With ``scan_en`` high, the two side reset synchronizers inside the
       sample FIFO still released their resets from their own flops,
       because their scan enable was tied to 0. A scan shift through those
       flops toggles the asynchronous resets of the FIFO pointers and
       corrupts the chain, and the tester cannot hold the FIFO in reset.
     - medium
     - ``mnm_async_fifo`` takes ``scan_en`` and gives it to both side
       synchronizers, and ``mnm_fe`` carries it from the top-level pin, as
       for the three domain synchronizers.
     - ``wrappers_async_fifo`` (both side resets follow either reset input
       between clock edges while ``scan_en`` is high), ``tb_fe``,
       ``sample.list``
   * - DR27
     - An ACQ_ABORT strobe arrives while a two-step job tests its coarse
       list, and the test fails, so the job goes on. The pending abort was
       cleared in every cycle of a test, as if the test had ended the job,
       so the job ran to its own end and the abort was lost.
     - medium
     - The pending abort is cleared only when the job ends or the abort
       takes effect, and it waits for the test otherwise.
     - ``tb_acqctl_capture_abort`` (abort in the cycle of a failing
       coarse test)
   * - DR28
     - A wake with no channel to propagate puts the ``set`` strobe in the
       last cycle before a slot strobe. The resume strobe comes before the
       slot that carries t1 and cleared the set-slot and stale flags, so
       the checker stopped the design at that slot and a timemark in the
       cycles before it was recorded against a stale receiver time.
     - high
     - The resume strobe clears the flags only when no set waits for its
       slot, so both stay until the slot of t1.
     - ``tb_tbase_sleep`` (set in divider phase 4, resume two to five
       cycles after it), ``top_sleep_fast_wake`` (eleven wakes with the
       set swept over the divider phases)
   * - DR29
     - ``pwr_fe_disable`` was decoded from the sleep state and a tick
       compare, and ``fe_enable`` was formed from it and FE_EN with no
       flop. A state change that passes through ASLEEP or NOTE while the
       flops settle gives a runt pulse at the ``fe_clk`` synchronizer and
       a runt low pulse on the pin.
     - medium
     - Both come from flops. The disable is high in exactly the cycles of
       ASLEEP, and the pin follows FE_EN and the disable one cycle later.
     - ``tb_pwr_sleep`` (disable exactly in ASLEEP), ``tb_fe``,
       ``tb_fe_sleep`` (``a_enable_follows``, ``a_enable_reset``),
       ``make synth-sta`` crossing report
   * - DR30
     - The SDC made every ``*rst_n`` port a false path. In a unit those
       ports carry the outputs of the block's reset synchronizers and of
       the ACQ domain reset flop, so no layout timed recovery or removal
       behind them.
     - medium
     - Only the block's own reset pins are false paths. A unit's reset
       ports are inputs of their domain, and every layout reports
       recovery and removal slack at both corners.
     - ``make pnr`` (``syn/pnr_check.sh`` fails on negative or missing
       recovery and removal slack), ``make synth-sta``
   * - DR31
     - Every unit port had 30 % of the period outside the unit, so each
       side of a boundary kept 70 % and a path between two units could
       take 1.4 periods while both layouts passed.
     - medium
     - A port splits the period in half between the unit that drives it
       and the unit that takes it. A combinational path from an input to
       an output of one unit has no budget under this rule. Such paths
       were removed from ``mnm_fe``, ``mnm_pwr``, ``mnm_snap``,
       ``mnm_trkeng``, ``mnm_loop``, ``mnm_loop_post`` and
       ``mnm_acqcorr``, and the APB slave of ``mnm_host`` answers from
       flops after one wait state. The paths through ``mnm_acqctl`` keep
       outcomes that the specification fixes to a cycle, so their ports
       share the period in thirds.
     - ``make sta`` (input-to-output pairs of each unit), ``make pnr``
       (input and output slack at both corners)
   * - DR32
     - A lock flag, C/N0 value or MEAS sync flag waiting for block
       k_e + D was taken at the wake only for a propagated channel. A
       channel disabled before the stop kept it for up to 32,768 blocks,
       because the block compare is truncated, so a MEAS record after it
       was enabled again could miss its last dump.
     - medium
     - A value still waiting is taken at the first block start after a
       sleep, found as a block that does not follow the previous one.
     - ``tb_loop_sleep_gap``, ``loop_post_sleep_off``
   * - DR33
     - A MEAS_EN clear after the mask strobe of the latch block withdraws
       the latch broadcast, but the engines took it at that strobe and
       report the block with the latch flag. The latch checker required
       the broadcast at every such report and stopped a legal run.
     - medium
     - The checker accepts the flag on every report of a block that
       started with the broadcast valid and lost it to a clear, and only
       until the next block start. The epoch is cancelled as Section 5.2
       says.
     - ``tb_tbase_meas_clear``, ``top_meas_clear_latch``,
       ``top_meas_clear_early``, ``top_meas_clear_late``,
       ``top_sleep_meas_clear_entry``, ``top_sleep_meas_clear_request``
   * - DR34
     - An OFFSET write with PPS_CTRL.EN = 1 between the registered slot
       compare and the pulse tick made a due pulse look passed, so it was
       lost, and the rise-phase assertion stopped a correct pulse.
     - medium
     - Both candidate slots are compared and the offset of the tick cycle
       picks one. Section 5.3 gives the outcome of an OFFSET write.
     - ``tb_tbase_pps_offset``
   * - DR35
     - MEAS_EN set after the set of a sleep placed the first epoch before
       the resume block, where no engine processes it, and the
       three-block rule closed it empty.
     - medium
     - The first epoch is not before the resume block (Sections 5.2 and
       9.7.3).
     - ``tb_tbase_meas_after_set``, ``top_sleep_meas_after_set``
   * - DR36
     - An epoch still being computed at the set of a short sleep was armed
       after the resume, three blocks behind the new receiver time. The
       three-block rule closed it empty in the cycle its move started and
       the move was dropped, and on a long sleep every stale period closed
       in turn and overran the record writer.
     - high
     - The three-block rule waits while a move is pending, and a pending
       move survives an epoch closed in the cycle of its start.
     - ``tb_tbase_meas_at_set``
   * - DR37
     - A stopped ring keeps its records through DRAIN. An xRING_CTRL write
       in NOTE resumed it, the host issued bursts after the power unit had
       left DRAIN, and the core clock could stop under them.
     - high
     - Once drained under the drain level the host issues nothing until
       the level falls (Section 9.5.2).
     - ``host_drain_resume``, ``top_sleep_note_resume``
   * - DR38
     - A ring shrunk as Section 10.3 describes, with RPTR written back to 0
       while bursts were outstanding, stopped the host checker twice: WPTR
       reached the new RPTR through responses of bursts issued before the
       write, and a stalled AW was checked against the new RPTR instead of
       the RPTR at its issue.
     - low
     - The checker tests fullness at the issue point against the RPTR in
       force there, and exempts the bursts issued before an RPTR write that
       lands behind them.
     - ``host_rptr_shrink``, ``host_rptr_stalled_aw``
   * - DR39
     - The PPS move of a wake divided by the live PPS_PERIOD in each of its
       48 steps and at the finish, so a write during the division put the
       moved pulse on neither period or before the resume block. An EN
       cleared during the division still counted the skipped pulses, and
       one set again before the finish had its new PPS_TIME overwritten by
       the old grid. The last pulse flag took the period one cycle later
       than the next target.
     - high
     - The divisor is loaded at the move strobe, an EN clear ends the move
       with nothing skipped, and the last pulse flag is registered with the
       next target (Sections 5.3 and 9.7.4).
     - ``tb_tbase_pps_wake_period``, ``tb_tbase_pps_wake_enable``,
       ``tb_tbase_pps_period``
   * - DR40
     - A dump handled by the post stage in the commit cycle of a FULL
       commit of its channel still offered a reacquisition job with the
       G2_INIT of the replaced commit, because the generation was compared
       before the commit updated it.
     - medium
     - A FULL commit of the channel in the handling cycle withholds the
       offer (Section 7.11).
     - ``loop_post_full_offer``
   * - R1
     - The ACQ domain is powered up with no reset. Pass tags, valid bits
       and segment flags hold random values, so the first search after
       power-up can report a false peak.
     - high
     - ``mnm_pwr`` drives an ACQ reset that is asserted while the domain
       is off and released after the acknowledge, with the clock running,
       before isolation opens.
     - ``tb_pwr`` (four gated edges with the ACQ reset held), ``top_pwr_job`` and ``top_pwr_keep``
   * - R2
     - A fresh-capture job from the loop sits in the queue ahead of host
       jobs for the current snapshot. Its capture waits for them and they
       wait behind it, so the queue hangs, or the capture overwrites the
       snapshot they search.
     - high
     - Each job is tagged at push with the snapshot it searches. Jobs of
       the current snapshot overtake a job waiting for a capture, and each
       result gives its snapshot number.
     - ``top_acq_queue``, ``tb_acqctl``, ``acq_intake`` (reacquisition jobs overtaken by host jobs of the current snapshot, captures in push order)
   * - R3
     - Sleep entry stops the core clock while an AXI response is
       outstanding or a W beat is valid, so the ring hangs after wake or a
       beat is written twice. A capture is cut across the sleep.
     - high
     - Sleep entry blocks new records, drains the FIFOs, waits for every
       response and ends any search and capture first. A capture that
       waits for its first sample is aborted, and a running capture runs
       to its end.
     - ``tb_host`` (drain with slow responses and a stalled W channel,
       records offered during the drain taken after it, nothing lost);
       ``tb_pwr_sleep`` (entry order against stalled bench models of the
       other units); ``top_sleep_axi`` (sleep requested with a response
       outstanding and W beats in flight), ``top_sleep_acq`` (sleep
       requested with a search and a capture running). No unit bench
       drives the acquisition stop
   * - R4
     - A FULL commit merged just before a code epoch makes a short dump,
       and the channel's next dump comes one block later and overwrites
       the unread slot, so one dump is lost and another is processed twice.
     - high
     - The first epoch after a FULL commit restarts the accumulators
       without a dump, so every dump covers a whole code period.
     - ``trkeng_commits``, ``trk_smoke`` (FULL commit just before a code epoch gives no dump)
   * - R5
     - Calibration by slots over 2^11 ticks extrapolated across 900 ms of
       sleep gives up to 14 slots of error, close to a chip, beyond the
       DLL pull-in range.
     - medium
     - Calibration counts core cycles, five times finer, over 2^CAL_AVG
       windows. The elapsed slots after a sleep are computed from the
       last complete window and rounded to the nearest slot.
     - ``tb_pwr``, ``top_pwr_cal`` (calibration in core cycles);
       ``tb_pwr_sleep`` (elapsed slots against a wide division, at every
       wake and for 300 random vectors); ``tb_pwr_duty`` (duty cycle
       with calibration running); ``top_sleep_proof`` (code error at most
       0.156 chip and frequency error at most 2.77 Hz at the resume block
       after 300 ms sleeps)
   * - R6
     - In host-loop mode every carrier update is a commit that restarts the
       accumulators, so each dump is cut short by the firmware latency.
     - medium
     - A RATE commit sets only the NCO rates and keeps phases,
       accumulators and generation.
     - ``trkeng_commits`` (RATE commits cut no dump)
