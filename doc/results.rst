==================================
Menominee-GNSS Measured Results
==================================

1 Scope
=======

Every figure in this document was obtained in the repository's own runs
and names the make target that measured it. None of the figures of
Section 2 comes from a layout. The verification method behind the tests
is given in the verification plan (``doc/verification.rst``), which also
holds the coverage, proof and mutant results.

A figure said to come from the previous tree was measured before the
flush and push-order changes of the acquisition job queue (Sections 8.2,
8.3 and 8.10 of the specification) and the register refusals of Sections
9.3 and 10.2. Those changes touch the job intake of ``mnm_acqctl`` and the
host registers only, so no search, tracking or loop logic differs from
that tree. The tests of ``make test`` ran again on this tree in its final
``.ci/run``.

The engine clock-enable figures, with and without duty cycling, and
``top_loss_lock`` were measured again on the previous tree in the final
run of ``.ci/run``. ``top_reacq_refused`` and ``top_sbas_bits`` were run
again on this tree after their cases changed. The phase-continuity proof,
the hardware-loop proof and ``trk_path_bits_gps`` were run again on the
previous tree beside and after that run and passed, the two proofs with
the figures of their rows in Section 2. The cold search and the tracking
proof were last run on an earlier tree, after the simulation-speed
changes (the cold search gave the same cycle count as on the tree before
the hardware loops). The accuracy figures come from an
earlier merge of the loop branches, on which the tracking-path tests
already matched the fixed-point model bit for bit.

2 Targets and Release Proofs
============================

The figures of the requirements' targets and of the release proofs are
given below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 35 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Exhaustive cold search, 32 PRNs, 41 bins, one 2046-sample segment,
       SNAP_CTRL write to last ACQ record in memory
     - at most 24,000,000 cycles
     - 21,555,033 cycles
     - ``make test-long`` (``top_acq_budget``)
   * - Engine clock-enable fraction, eight satellites on channels 0, 2,
       ..., 14
     - at most 25 % per engine
     - 20.2 % on each engine
     - ``make test TESTS=top_trk_enable8``
   * - Engine clock-enable fraction, 24 channels
     - none
     - 60.2 % on each engine
     - ``make test TESTS=top_trk_enable24``
   * - Engine clock-enable fraction with duty cycling, eight satellites on
       channels 0, 2, ..., 14 in hardware-loop mode, 6 ms awake and 150
       ticks asleep, from one wake to the next
     - at most 25 % per engine, snapshot SRAM powered down
     - 18.6 % on each engine over 532,088 cycles, SNAP request and
       acknowledge low
     - ``make test TESTS=top_sleep_enable8``
   * - Phase continuity across sleep, four satellites in hardware-loop mode
       with third-order Butterworth PLL gains (w = 18 rad/s), 450 ms of
       tracking, then three duty cycles of 150 ms awake and 9,830 ticks
       (300 ms) asleep
     - after every wake, phases and counters equal to the model, code and
       carrier errors inside the pull-in range, lock kept, every dump once
       and in epoch order
     - 12 propagations, 3,253 dumps and 72 measurement epochs (90 skipped
       in sleep) equal to the model. 11 partial BITS records (71 bits)
       equal to the model and the sky. At the resume block code error at
       most 0.063 chip, frequency error at most 0.31 Hz and carrier phase
       error, carried over the sleep, at most 0.092 cycle. Both lock flags
       in all 144 MEAS records after wake.
     - ``make test-long`` (``top_sleep_proof``)
   * - Four satellites acquired by one exhaustive job each (41 bins of
       250 Hz, four 1 ms segments), programmed from the ACQ records and
       tracked from the rings with the loops closed by the firmware model
     - lock for 300 ms
     - all four detected, acquired within 0.27 chip and 100 Hz of the
       truth, carrier phase lock shown over 310 ms, worst code error 0.220
       chip, worst frequency error 3.73 Hz, 3,620 DUMP and DISC records and
       44 measurement epochs equal to the model
     - ``make test-long`` (``top_trk_track4``)
   * - Four satellites with GPS bits (45 to 50 dB-Hz) acquired by one
       exhaustive job each (21 bins of 250 Hz, four 1 ms segments),
       programmed from the ACQ records in hardware-loop mode and tracked
       with no host loop to 1,290 ms
     - lock, and BITS records equal to the sky's bits
     - all four detected within 0.171 chip and 150 Hz of the truth, all
       4,867 dumps on the loop interface, 4,867 loop updates, 119
       measurement epochs and 4 BITS records equal to the model, lock flags
       set in every MEAS record from 722 ms, worst code error 0.066 chip,
       frequency error 3.82 Hz, carrier phase residual 0.084 cycle, C/N0
       1.4 to 4.5 dB below the sky, 128 bits equal to the sky's navigation
       bits (one channel inverted). Measured with the earlier reset gains,
       the loop registers written by the test and the earlier lock and C/N0
       checks. The test at the reset registers has not been run.
     - ``make test-long`` (``top_trk_hwloop4``)
   * - Two GPS channels (45 and 35 dB-Hz) on the tracking path, started
       from the truth with every loop register at reset except
       LOOP_CTRL.BIT_UPDATE, then a second of 20 ms intervals after bit sync
     - phase lock kept, carrier phase within 0.1 cycle of the truth
     - 1,057 and 1,065 ms of bit intervals, phase lock in all 67,563 and
       68,105 blocks, carrier phase error at most 0.009 and 0.021 cycle
       (floating-point loop 0.008 and 0.021), all 2,625 dumps and 571
       updates equal to the model. Measured on the RTL with the bit
       coefficient set, before the FLL hold of Section 7.4 was in it.
     - ``make test-long`` (``trk_path_bit_update``)
   * - One of four hardware-loop satellites ends 13 ms into the run, the
       channels started from the truth
     - loss of lock reported, the others keep lock
     - LOSS_LOCK event and interrupt at 50.7 ms, a reacquisition job on a
       fresh capture ending not detected (E1 / E5 = 1.08), all 219 dumps,
       219 loop updates, 135 MEAS_HDR and MEAS records, the event and the
       ACQ record equal to the model, lock flags of the other three
       channels set in every MEAS record
     - ``make test TESTS=top_loss_lock``
   * - One of four hardware-loop satellites ends, with nine host jobs
       holding the job queue full at the loss of lock
     - offers refused and counted while the queue is full, the job kept
       pending and taken once the queue drains
     - loss of lock at 50.7 ms, three offers refused (REACQ_REFUSED 3,
       REACQ_PENDING set, POST_DROPS 0), the fourth taken after the running
       host job was aborted, its job on a fresh capture not detected, every
       offer, the aborted host record and eight host ACQ records on a
       snapshot retained from the start (four detected, four not) equal to
       the model, all 223 dumps, 223 loop updates and 135 MEAS_HDR and
       MEAS records equal to the model
     - ``make test TESTS=top_reacq_refused``
   * - Two SBAS satellites (44 and 46 dB-Hz) in hardware-loop mode, the
       channels started from the truth
     - symbol sync, two consecutive BITS records per channel equal to the
       sky's symbols
     - both channels synchronized, all 295 dumps, 295 loop updates, 39
       MEAS_HDR and MEAS records and 4 BITS records equal to the model, 128
       symbols equal to the sky's, each second record starting at the bit
       number and symbol after the first, lock flags set in every MEAS
       record from 20 ms after the commits
     - ``make test TESTS=top_sbas_bits``
   * - Carrier and code error standard deviation of the RTL against the
       floating-point loop on the same samples, hardware loops at reset
       gains, FLL off, 4 runs of 8 channels and 300 ms per point
     - within 10 %
     - 30 dB-Hz: carrier 0.977, code 0.977. 40 dB-Hz: carrier 1.005, code
       1.001 (ratios).
     - ``make accuracy``
   * - Detection rate of the RTL against the floating-point search on the
       same snapshots, and false alarms on absent PRNs, at 40, 42, 44 and
       47 dB-Hz, exhaustive and two-step
     - 200 snapshots per point, within 5 points, at most 1 % false alarms
     - met: at most 1.5 points apart, at most 1 false alarm in 200 per row
       (limit 2), all 4,800 records equal to the fixed-point model
       (Section 3.2)
     - ``make detection``
   * - False alarms on absent PRNs in the default search space (41 bins of
       500 Hz), fixed-point model, 200 skies per point at 40, 42, 44 and
       47 dB-Hz, exhaustive and two-step
     - at most 1 % (2 of 200 per row)
     - met in the model: one two-step false alarm at 42 dB-Hz, none in any
       other row (Section 3.4)
     - ``make detection-model``
   * - Default search space (41 bins of 500 Hz), 10 skies per point at 40,
       42, 44 and 47 dB-Hz, six jobs each, RTL records against the
       fixed-point model, and the cycles of each mode
     - records equal to the model
     - all 240 records equal. Two-step 117.1 % and fold 26.8 % of the
       exhaustive cycles on average (Section 3.5).
     - ``make detection DETECT_SPACE=default``

3 Acquisition
=============

3.1 Method
----------

``make detection`` runs ``tb_acq_job`` on snapshots loaded through the RAM
model's backdoor. Each snapshot holds one satellite whose Doppler lies
within 750 Hz of the centre of 5 bins of 500 Hz, and gets six jobs. A
present and an absent PRN are each searched exhaustively, in two steps
and with a fold of 4, with one 2046-sample segment, a checkpoint every 2
segments and the default thresholds. A detection is the true cell within
2 half chips and one bin. The points 40, 42, 44 and 47 dB-Hz take
exhaustive search from 0.5 % to 90.5 % detection. The snapshots of the
four points are interleaved and split over three simulations, so a run
stopped early still covers every point alike.

With ``DETECT_SPACE=default`` the satellite of each snapshot lies anywhere
in the 20 kHz range, and every job searches 41 bins of 500 Hz around
0 Hz. The score also gives the cycles of each mode from the ACQ records,
as mean and range for the present PRNs of each point and for the absent
PRNs. It fails on a record that differs from the model, a missing record,
an unrun snapshot or an unread line, and leaves the targets undecided on
fewer than 200 snapshots per point. A default-space run goes to
``build/detection_default``, and ``DETECT_MODEL_JOBS`` sets the processes
that compute the model results beside the simulations.

``make detection-model`` runs the six jobs of the default-space skies
(numbers 0 to 199 at each point) in the fixed-point model alone, in
``JOBS`` processes. Its lane sums come from FFT correlation rounded to
integers, and on every 50th sky number the jobs also run on the model's
own sums, where any record that differs fails the target. A false alarm
is an absent-PRN job that ends detected, so a two-step job counts the
coarse and fine tests of all four factors and a fold job its group and
resolution tests. The false alarms of each mode are given as a count
against the limit with the one-sided 95 % Clopper-Pearson bound, beside
the number of absent-PRN jobs in which a first-step test passed and the
model's detection rate. Each sky is added to ``DETECT_MODEL_SAVE``
(``build/detection_model.jsonl``) as it ends, so a stopped run resumes
from there, and the file must be deleted after a model change. The target
also checks that the default-space run of ``make detection`` in
``DETECT_RTL_DIR`` (``build/detection_default``) holds the same skies and
that its RTL records equal the model's.

3.2 Detection and False Alarms
------------------------------

The run of 200 snapshots per point (``make detection DETECT_RUNS=8`` on the
RTL and acquisition model of the previous tree) met both targets. Every
one of the 4,800 RTL records equalled the fixed-point model bit for bit,
so the gaps between RTL and floating point below are fixed-point effects,
not RTL faults. The largest gap is 1.5 points, and no row has more than
one false alarm in its 200 absent-PRN jobs, against a limit of 2.

The table gives the detection rates, RTL against floating point, and the
false alarms as counts, RTL against floating point.

.. list-table::
   :header-rows: 1

   * - C/N0
     - Exhaustive
     - Two-step
     - Fold (figure only)
     - False alarms, exhaustive
     - False alarms, two-step
     - False alarms, fold
     - Limit
   * - 40 dB-Hz
     - 0.5 / 1.0 %
     - 0.5 / 0.5 %
     - 0 / 0 %
     - 0 / 0
     - 1 / 1
     - 0 / 0
     - 2 of 200
   * - 42 dB-Hz
     - 5.0 / 6.0 %
     - 1.5 / 2.5 %
     - 0 / 0 %
     - 1 / 1
     - 1 / 1
     - 0 / 0
     - 2 of 200
   * - 44 dB-Hz
     - 26.0 / 27.5 %
     - 17.5 / 18.5 %
     - 0.5 / 1.0 %
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 2 of 200
   * - 47 dB-Hz
     - 90.5 / 92.0 %
     - 79.5 / 79.5 %
     - 24.5 / 22.5 %
     - 1 / 1
     - 0 / 0
     - 0 / 0
     - 2 of 200

The cycles of each mode on these skies are compared with those of the
default space in Section 3.5. With the coarse extension, the two detected
two-step jobs of ``acqjob_two_step`` took 86,822 and 75,550 cycles,
against 671,088 for an exhaustive job (``make test
TESTS=acqjob_two_step``).

3.3 Reset Thresholds
--------------------

The run of Section 3.2 used the reset thresholds COARSE 0x220 and FINE
0x280, derived on noise in the model (Section 8.12 of the specification)
in place of the earlier 0x200 for both. On skies made as for ``make
detection`` from seeds of their own (50 per point, so one sky moves a rate
by 2 points), the model's detection rates at the earlier and the present
thresholds are given below, fixed point against floating point (``make
thresholds``).

.. list-table::
   :header-rows: 1

   * - C/N0
     - Exhaustive, 0x200 / 0x200
     - Exhaustive, 0x220 / 0x280
     - Two-step, 0x200 / 0x200
     - Two-step, 0x220 / 0x280
     - Fold, 0x200 / 0x200
     - Fold, 0x220 / 0x280
   * - 40 dB-Hz
     - 0 / 0 %
     - 0 / 0 %
     - 0 / 2 %
     - 0 / 0 %
     - 0 / 0 %
     - 0 / 0 %
   * - 42 dB-Hz
     - 10 / 10 %
     - 10 / 10 %
     - 8 / 6 %
     - 4 / 2 %
     - 0 / 0 %
     - 0 / 0 %
   * - 44 dB-Hz
     - 38 / 44 %
     - 30 / 38 %
     - 28 / 32 %
     - 26 / 28 %
     - 2 / 2 %
     - 2 / 2 %
   * - 47 dB-Hz
     - 90 / 94 %
     - 86 / 90 %
     - 92 / 92 %
     - 82 / 86 %
     - 14 / 18 %
     - 12 / 14 %

On the absent PRNs of these skies the only false alarm was one two-step
job at 40 dB-Hz, fixed and floating point alike, which the present
thresholds do not remove. With one satellite present, that is 1 of 200
two-step jobs and 0 of 200 in the other modes.

The reset COARSE of REACQ_THRESHOLD (0x200) was checked on snapshots of
receiver noise alone, where it gave 29 false alarms in 20,000 jobs
(``make thresholds``, Section 8.12 of the specification). A reacquisition
snapshot also holds the satellites in view, whose cross-correlation peaks
were not modelled. The derived value, 0x1E0, lies one step below the
reset value.

3.4 False Alarms in the Default Search Space
--------------------------------------------

In the default search space of 41 bins the false alarms were counted by
the fixed-point model alone (``make detection-model``, sky numbers 0 to
199 of ``DETECT_SPACE=default`` at each point), so they are model
figures, not RTL figures. Every absent-PRN job ran all the list tests of
its mode: the one test of an exhaustive job, 795 to 803 coarse and fine
tests on average in a two-step job, and the group test of a fold job,
which never passed, so no resolution step ran. Every exhaustive and
two-step row is within the limit. With 200 jobs a row, no count can show
the rate below 1 % at 95 % confidence (0 of 200 gives a bound of
1.49 %). On 16 of the skies the records on FFT sums and on the model's
own sums were equal in all 96 jobs.

The table gives the false alarms as counts against the limit, the
absent-PRN two-step jobs in which a coarse test passed and a fine test
then followed, and the model's detection rate.

.. list-table::
   :header-rows: 1

   * - C/N0
     - False alarms, exhaustive
     - False alarms, two-step
     - Coarse passes, two-step
     - False alarms, fold (figure only)
     - Limit
     - Detection, exhaustive / two-step / fold
   * - 40 dB-Hz
     - 0
     - 0
     - 8
     - 0
     - 2 of 200
     - 0 / 0 / 0 %
   * - 42 dB-Hz
     - 0
     - 1
     - 11
     - 0
     - 2 of 200
     - 0.5 / 0.5 / 0 %
   * - 44 dB-Hz
     - 0
     - 0
     - 9
     - 0
     - 2 of 200
     - 8.5 / 7.5 / 0.5 %
   * - 47 dB-Hz
     - 0
     - 0
     - 5
     - 0
     - 2 of 200
     - 66.0 / 60.5 / 9.0 %

The RTL ran the first 10 of those skies at each point (``make detection
DETECT_SPACE=default DETECT_SNAPSHOTS=10``, three simulations), and all
240 of its records equalled the fixed-point model bit for bit, which
``make detection-model`` also checked against its own records of the same
skies. Its detection and false-alarm rates match the floating-point
search on every row, but 10 skies a row decide no target. The false
alarms of the default space therefore rest on the model, on 200 skies per
point, and on the RTL only through the equality of its records on 10 of
those skies per point.

3.5 Cycles of Each Mode
-----------------------

The table compares the cycles of each mode from the ACQ records in the
default space with those of the 5-bin run of Section 3.2, as mean and,
where they differ, least to most. These are figures, not targets.

.. list-table::
   :header-rows: 1

   * - PRNs
     - Exhaustive, 41 bins
     - Two-step, 41 bins
     - Fold, 41 bins
     - Exhaustive, 5 bins
     - Two-step, 5 bins
     - Fold, 5 bins
   * - Present, 40 dB-Hz
     - 672,394
     - 770,728 (114.6 %), 489,909 to 820,815
     - 180,323 (26.8 %)
     - 83,146
     - 212,954 (256.1 %), 162,857 to 236,541
     - 33,011 (39.7 %)
   * - Present, 42 dB-Hz
     - 672,394
     - 788,952 (117.3 %), 502,185 to 820,815
     - 180,323 (26.8 %)
     - 83,146
     - 212,453 (255.5 %), 177,677 to 221,675
     - 33,011 (39.7 %)
   * - Present, 44 dB-Hz
     - 672,394
     - 820,815 (122.1 %)
     - 180,323 (26.8 %)
     - 83,146
     - 209,768 (252.3 %), 149,780 to 225,765
     - 33,096 (39.8 %), 33,011 to 41,468
   * - Present, 47 dB-Hz
     - 672,394
     - 637,685 (94.8 %), 136,990 to 820,815
     - 180,323 (26.8 %)
     - 83,146
     - 151,498 (182.2 %), 56,606 to 225,765
     - 35,210 (42.3 %), 33,011 to 41,468
   * - Absent, all points
     - 672,381
     - 820,815 (122.1 %)
     - 180,323 (26.8 %)
     - 83,133
     - 213,880 (257.3 %), 135,773 to 214,991
     - 33,053 (39.8 %), 33,011 to 41,468
   * - All jobs
     - 672,388
     - 787,680 (117.1 %), 136,990 to 820,815
     - 180,323 (26.8 %)
     - 83,140
     - 205,274 (246.9 %), 56,606 to 236,541
     - 33,318 (40.1 %), 33,011 to 41,468

A two-step job that finds nothing runs every coarse checkpoint of all
four factors, which in 41 bins costs 22 % more than the exhaustive search
and in 5 bins more than twice as much. Only at 47 dB-Hz does the mean
fall below exhaustive search, and the fastest detected job took 136,990
cycles. Two-step search therefore saves cycles only on strong signals. At
47 dB-Hz it also detects less than exhaustive search (79.5 % against
90.5 % in 5 bins, RTL, and 60.5 % against 66.0 % in 41 bins, model). The
fold search takes about a quarter of the exhaustive cycles in 41 bins,
but detects far less (9.0 % against 66.0 % at 47 dB-Hz in the model).
The savings are reported, not required.

3.6 Cost of the Detection Runs
------------------------------

A snapshot takes about 650,000 cycles in 5 bins and 3.3 million in the
default space, with no idle cycle between its six jobs. Measured on one
snapshot, three builds side by side, the bench built with Verilator
``-O3`` used 37 s of CPU time against 50 s with the earlier flags, and
with two Verilator threads 207 s, because each thread waits by spinning
on a loaded machine. The bench therefore runs on one thread. Most of its
time goes to the 256 lanes. The model's records and floating-point
results are computed on one core while the simulations run. They take
about 2 s of CPU time per snapshot on an idle core and took three times
that under the load of this run.

4 Tracking and Sleep
====================

4.1 Loop Gains for Duty Cycling
-------------------------------

A hardware-loop channel is propagated across a sleep with the filter
rates of its loops (Section 9.6 of the specification), not with the rates
in force at the stop block, which carry the noise of the PLL and DLL
proportional terms. The filter frequency must therefore have settled in
the wake period before each sleep, because an error of 1 Hz turns the
carrier by 0.3 cycle over a 300 ms sleep. With the earlier reset gains
(damping 0.215) and 50 ms wake periods the model kept phase lock in only
44 of 68 MEAS records after wake.

``make wake-sweep`` runs the phase-continuity proof on the model with
every loop register at reset, every satellite at one C/N0 and a sky of
its own per run, through three sleeps of 9,830 ticks and one whole wake
period after the last. A run passes when it meets every check of the
proof (code, frequency and carrier phase at each resume block, lock flags
and code error in every MEAS record after wake, bits equal to the sky).
Below 45 dB-Hz the phase lock flags are counted but not required, because
the specification bounds them for every dump only from 45 dB-Hz. The runs
were made on the fixed-point loop with the reset gains and the FLL
handover of Section 7.4 of the specification, and their results are
listed below.

======= ======== ============ ================================= ============================================================
Wake    C/N0     Runs passed  MEAS records after wake with      Make target
(ms)    (dB-Hz)               phase lock
======= ======== ============ ================================= ============================================================
70      35       0 of 1       10 of 88                          ``make wake-sweep WAKE_MS=70,100,150 WAKE_CN0=35,45 WAKE_SEEDS=1``
100     35       0 of 1       5 of 124                          as above
150     35       0 of 1       1 of 184                          as above
70      45       0 of 1       83 of 88                          as above
100     45       0 of 1       121 of 124                        as above
150     45       1 of 1       184 of 184                        as above
120     40       0 of 2       287 of 296                        ``make wake-sweep WAKE_MS=120,150 WAKE_SEEDS=2``
120     45       0 of 2       287 of 296                        as above
120     50       0 of 2       293 of 296                        as above
150     40       2 of 2       368 of 368                        as above
150     45       2 of 2       368 of 368                        as above
150     50       2 of 2       368 of 368                        as above
======= ======== ============ ================================= ============================================================

Below 150 ms the runs fail mainly on the carrier phase at the resume
block, which is 0.3 to 0.7 cycle off after the last sleep with 120 ms
wakes, so the filter frequency has not settled to better than about 1 Hz.
At 35 dB-Hz no wake period passes. The phase lock flag is clear in most
dumps of steady tracking, the FLL assists, and the filter frequency at the
stop block is up to 53 Hz off. Section 9.6.5 of the specification
therefore requires wake periods of at least 150 ms at the reset values,
for channels at 40 dB-Hz or above, and ``top_sleep_proof`` runs at the
reset gains with 150 ms wakes. Periods between 120 and 150 ms were not
tried.

Propagation runs on its own serial multiplier and divider in ``mnm_loop``
(``mnm_loop_prop.sv``, about 400 flops), not on the microprogram's
multiplier-accumulator and ALU, whose multiplier is 26 x 18. The
propagation answer took at most 151 of its 160 cycles in ``tb_loop``.

4.2 Loop Behaviour After Pull-In
--------------------------------

The reset PLL has a damping of 0.5, and its step and ramp responses are
given in Section 7.4 of the specification.

The FLL hands over to the PLL by the rule of Section 7.4 of the
specification. Its value is taken against the filter frequency, its
frequency step is kept apart and dropped at handover, and it takes part
again only after 64 dumps without phase lock. Under the earlier rule, in
which the FLL acted on the NCO error into the shared integrators, a PLL
well below the FLL's bandwidth stayed 40 to 60 degrees off and never
declared lock, and after a pull-in from 150 Hz the flag came and went for
about 0.6 s.

``make model`` (``test_handover``) pulls one channel in from a 150 Hz
residual with a 0.4 Hz/s Doppler rate and a code error of 0.5 chip at
45 dB-Hz and 0.2 chip at 35 dB-Hz, with the reset PLL gains (the
Butterworth form at 15 Hz, listed twice) and with Butterworth gains at
10 and 5 Hz, under the reset FLL gains. The results are listed in the
table below.

========= ================================================================
C/N0      Result in ``make model``
========= ================================================================
45 dB-Hz  Phase lock held at every dump from 800 ms and the FLL idle,
          with each of the four PLL settings, in the fixed-point and
          (reset and 5 Hz gains) the floating-point loop
35 dB-Hz  Phase lock set after 100 ms and held at the last dump (1.6 s)
          with each of the four PLL settings
========= ================================================================

At 35 dB-Hz the 10 Hz FLL leaves a frequency error of several hertz at
handover and the lock flag is cleared by detector noise from time to
time, so the flag can come and go for a second or more before it holds.
The runs use one fixed seed each, so they show the rule working at each
setting and do not measure a distribution.

Bit-period updates (LOOP_CTRL.BIT_UPDATE) step the loop with their own
coefficient set, whose reset values give B x N x T = 0.1.

``top_trk_hwloop4`` now runs with every loop register at reset except
BSYNC_CFG and checks the
lock flags and the carrier phase from 802 ms after the block of the FULL
commit. Phase lock is specified from 800 ms at 45 dB-Hz and above
(Section 7.4.1 of the specification), and a MEAS record shows the status of
a dump up to one code period and ten blocks before its latch.
``trk_path_bit_update`` runs a second of 20 ms intervals at the reset
registers and checks phase lock and the carrier phase against the truth.

The C/N0 estimate was measured against the sky with ``make cn0``, which
closes the fixed-point loops of the model on skies of one GPS satellite
(8 skies of 3 s per point, random PRN, Doppler and carrier phase). The
channel is handed over with errors of 20 Hz and 0.1 chip, the FLL and
loss of lock are off, and the first second after the FULL commit is left
out. The table below gives the mean of the nonzero estimates less the
sky's C/N0, the standard deviation of one estimate and the windows that
gave 0, for three window sizes, and the estimate over all 2,000 settled
dumps of each sky.

========== ========= ============ ============ ============ ========== ========== ===========
C/N0       All dumps W = 32 mean  W = 32 std   W = 32 zeros W = 64     W = 64 std W = 256
(dB-Hz)    (dB)      (dB)         (dB)         (of 488)     mean (dB)  (dB)       mean, std
========== ========= ============ ============ ============ ========== ========== ===========
30         -0.08     -0.49        3.11         11           -0.38      2.31       -0.07, 0.99
35         -0.14     -0.21        1.52         0            -0.19      1.05       -0.19, 0.58
40         -0.07     -0.07        1.05         0            -0.09      0.73       -0.13, 0.34
45         -0.05     +0.05        0.93         0            +0.02      0.68       -0.00, 0.34
50         +0.05     +0.08        0.90         0            +0.05      0.66       +0.04, 0.36
========== ========= ============ ============ ============ ========== ========== ===========

Every mean lies within the 1 dB of Section 7.7 of the specification.
Counting the 11 estimates of 0, the mean for windows of 32 dumps at
30 dB-Hz is -1.16 dB. Four satellites at 50 dB-Hz on each sky (``make cn0
CN0_ARGS="--satellites 4 --points 50 --runs 2"``, 8 channels) read
-0.49 dB over all dumps, the cross-correlation of the other three.

Before the change the estimate read 1.5 to 5 dB low, for two reasons.
The noise reference took all four arms of the very early and very late
correlators, and their in-phase arms hold a copy of the prompt signal
that the code sidelobe at one chip and the shaping of the sample path
leave there. ``make cn0`` finds it from the excess of the in-phase arms
over the quadrature arms, whose noise is the same. At 50 dB-Hz it was
0.26 to 1.15 % of the prompt power per correlator over the 8 skies, and
with the noise of all four arms the estimate over all dumps read
-1.40 dB, against +0.05 dB with the quadrature arms. Below 45 dB-Hz the
copy is too small to measure in these runs. The sample path (2-bit samples, requantization after
decimation, the carrier table and four replica samples per chip) also
lowers the signal-to-noise ratio of the sums by 1.75 dB at every C/N0,
which the offset now restores. The log table, the truncation of p and m
and the loop jitter at 30 dB-Hz add less than 0.15 dB, as the all-dumps
column shows.

With the correction, windows of noise alone read 25 dB-Hz or more more
often than before. For Gaussian noise that is about one window of 64
dumps in seven, against one in thirty, so the reset LOSS_CFG.CN0_MIN of
25 dB-Hz now lies closer to what noise gives. The model's check of loss of lock after a signal is removed uses a
CN0_MIN of 26.75 dB-Hz for this reason.

The C/N0 accuracy is specified for windows of 32 dumps or more, from 1 s
after the FULL commit (Section 7.7 of the specification).
``top_trk_hwloop4`` (64 dumps) checks that the mean of the nonzero
estimates of each channel lies within 1 dB of C / (N0 + I0), the sky's
C/N0 with the other satellites counted as noise, and that every estimate
lies within 1 dB plus four standard deviations of one estimate. The tests
with windows of eight dumps (``top_loss_lock``, ``top_reacq_refused`` and
``top_sbas_bits``) hold each estimate only within 6 dB of the sky either
way, because no accuracy is specified for such windows. With the present
estimator their estimates reach 3.5 dB above the sky, past the earlier
bound of 2 dB above.

The tracking proof (``top_trk_track4``) searches a snapshot of 4 ms at
1.5 times the fifth peak, which does not detect 42 dB-Hz, so its weakest
satellite is at 44 dB-Hz.

5 Simulation Run Times
======================

5.1 Runs
--------

The run times below were measured on the 8-core machine of this
repository while other builds and simulations kept its load average
between 25 and 35, so each simulation had about 40 % of one core, unless
a row names another load. The CPU time is that of the simulator process
alone.

.. list-table::
   :header-rows: 1
   :widths: 36 14 14 14 22

   * - Run
     - Core cycles
     - Wall time
     - CPU time
     - Make target
   * - Cold-search budget
     - 21.6 million
     - 45.6 min
     - 19.6 min
     - ``make test-long`` (``top_acq_budget``)
   * - Cold-search budget, the previous tree, load average about 40
     - 21.6 million
     - 32.6 min
     - 30.0 min
     - ``top_acq_budget`` from ``dv/tests/long/long.list``
   * - Acquisition into tracking
     - 48.3 million
     - 40.3 min
     - 23.7 min
     - ``make test-long`` (``top_trk_track4``)
   * - Acquisition into tracking, before the changes of Section 5.2, load
       average about 10
     - 48.3 million
     - 37.0 min
     - 32.7 min
     - ``top_trk_track4`` from ``dv/tests/long/long.list``
   * - Acquisition into tracking, the previous tree, load average about 40
     - 48.3 million
     - 26.4 min
     - 24.2 min
     - ``top_trk_track4`` from ``dv/tests/long/long.list``
   * - Hardware-loop proof, load average about 35
     - 105.6 million
     - 55.1 min
     - 43.5 min
     - ``top_trk_hwloop4`` from ``dv/tests/long/long.list``
   * - Hardware-loop proof, the previous tree, niced beside the final
       ``.ci/run`` for its first 17 minutes
     - 105.6 million
     - 41.6 min
     - 30.2 min
     - ``top_trk_hwloop4`` from ``dv/tests/long/long.list``
   * - Loss of lock and reacquisition, load average about 33
     - 4.7 million
     - 225 s
     - 112 s
     - ``make test TESTS=top_loss_lock``
   * - Reacquisition refused by a full queue and retried, niced at a load
       average of about 8
     - 4.7 million
     - 91 s
     - 87 s
     - ``make test TESTS=top_reacq_refused``
   * - SBAS symbol sync and two BITS records per channel, niced at a load
       average of about 10
     - 12.3 million
     - 170 s
     - 144 s
     - ``make test TESTS=top_sbas_bits``
   * - Four-satellite search
     - 3.0 million budget
     - 72.6 s
     - 61 s
     - ``make test TESTS=top_acq_search``
   * - Detection, 246 snapshots in three runs, load average 30 to 43,
       later 5
     - 149 million
     - 139 min
     - 124 min
     - ``make detection``
   * - Detection, 800 snapshots in eight runs, load average 16 to 40
     - 515 million
     - 79.6 min
     - 57.1 min per simulation
     - ``make detection``
   * - Default-space detection, 40 snapshots in three runs, load average
       about 10
     - 131 million
     - 36.0 min
     - 35.7 min per simulation
     - ``make detection DETECT_SPACE=default``
   * - Default-space false alarms in the model, 800 skies on three
       processes, load average about 12
     -
     - 73 s
     - 218 s
     - ``make detection-model``
   * - Build of the top-level bench, two compiler jobs
     -
     - 590 s
     - 612 s
     - ``make test``
   * - Bit-period intervals on the tracking path, load average about 45
     - 110 million budget, 1,314 ms of receiver time
     - 59.0 min
     - 9.3 min
     - ``trk_path_bit_update`` from ``dv/tests/long/long.list``
   * - Phase continuity through three sleeps with 50 ms wake periods,
       earlier tree, load average about 35
     - 26.6 million
     - 10.8 min
     - 10.5 min
     - ``top_sleep_proof`` from ``dv/tests/long/long.list``
   * - Phase continuity through three sleeps with 150 ms wake periods, on
       its branch, load average about 28
     - about 67 million
     - 22.2 min
     - about 21 min
     - ``top_sleep_proof`` from ``dv/tests/long/long.list``
   * - Phase continuity through three sleeps with 150 ms wake periods, the
       previous tree, niced beside the final ``.ci/run`` for its first 15
       minutes
     - 74 million budget, 1,720 ms of receiver time
     - 26.5 min
     - 14.8 min
     - ``top_sleep_proof`` from ``dv/tests/long/long.list``
   * - Sleep tests of ``dv/tests/sleep.list``, two at a time, load average
       about 35
     - 1.5 to 6.5 million budget
     - 18 s (``top_sleep_reset``) to 180 s (``top_sleep_acq``), 44 to 55 s
       for the others
     -
     - ``make test TEST_LISTS=dv/tests/sleep.list``

Each release proof should run in ``make test-long`` in under 30 minutes.
The tracking proof took 26.4 minutes of wall time at a load average of 35
to 40 and the phase-continuity proof 22.2 at about 28 (26.5 on the
previous tree beside the final ``.ci/run``), while the cold search (32.6,
second attempt) and the hardware-loop proof miss the limit. The
hardware-loop proof took 55.1 minutes at a load average of about 35 on
its first attempt, and after the second (checker changes that cut its
tracking CPU time by about 4 %) 41.6 minutes of wall time and 30.2
minutes of simulator CPU time on the previous tree, niced beside the final
``.ci/run`` for its first 17 minutes. The cold search spends most of its
time in the bit-by-bit evaluation of the lanes' ripple-carry
accumulators, and the hardware-loop proof needs 1.2 s of receiver time
for its first BITS records. Verilator threads made both slower on this
loaded machine.

Before the bench and drain changes, under a lighter load,
``top_acq_search`` took 228 s and ``top_trk_enable8`` 18.8 s (12.8 s
after).

5.2 Profile of the Top-Level Bench
----------------------------------

The top-level bench was profiled with perf on ``top_trk_enable8``, which
tracks with the ACQ domain off, and on ``top_acq_search``, running the
bench binary with the arguments that ``make test`` gives it. Before the
changes listed below, the assertion-control calls that Verilator makes for
sequence and repetition properties took 19 % of the tracking run, the
sampled copies of the signals that assertions read 11 %, and the kill
decode of the 256 lanes, evaluated in every core cycle with the array
clock stopped, 6 %. In the search, the lanes took 58 %, most of it in the
bit-by-bit evaluation of their ripple-carry accumulators. The property
changes and the lane change leave the assertion control at 11 % and the
sampling at 16 % of the tracking run, and the lanes below 1 %. Run side by
side at a load average of about 38, the bench of the tree before these
changes and that of the previous tree used 9.5 s and 7.3 s of simulator
CPU time for ``top_trk_enable8``, and 93.9 s and 88.5 s for
``top_acq_search``. The search gains little because its time goes to the
lane accumulators, whose ripple-carry form saves area in every lane.

The changes are listed below with their effect in simulation.

.. list-table::
   :header-rows: 1

   * - Change
     - Effect in simulation
   * - Counters and shift registers instead of repetitions and delay ranges
       in the sample path and receiver time checkers
     - no per-cycle state machine or assertion-control calls for those
       properties
   * - Kill lines of a lane decoded inside its clocked processes
     - lane logic evaluated only on the array clock
   * - Verilator runtime library compiled with ``-O2`` instead of ``-Os``
     - cheaper assertion-control calls
   * - NumPy limited to one thread in the model scripts a test starts
     - no spinning BLAS threads beside the simulations
   * - Reset checks of the FIFO, APB and AXI checkers on a registered flag
       that starts at zero, instead of two-cycle sequences
     - no assertion-control calls for a sequence at every edge
   * - Lane chip and single segment end checks of the correlator checker
       run at the array clock edge
     - no sampled copy of the lane signals at every time step
   * - Closed-loop model of the hardware-loop tests started in the
       background once the channels are committed
     - the model's run overlaps the simulation

A later profile, of ``top_loss_lock`` (hardware loops, ACQ domain off),
found the sampled copies at 18 % and the assertion-control calls at 10 %
of the run. Two thirds of the sampled signals were lane signals that the
correlator checker read in a property per lane. With the reset checks on
a registered flag and the lane checks as one vector property, the sampled
copies fell to 9 % and the assertion-control calls out of the profile,
but the vector was then recomputed at every core clock edge (11 %), so
the lane checks were moved into the array clock's edge, a form that was
tested but not profiled. The CPU time of ``top_trk_enable8``, run side by
side at a load average of about 25, went from 9.5 s to 9.2 s with the
vector form. The closed-loop model of ``top_loss_lock`` takes about 1 s of
CPU time, so running the model beside the simulation saves little. In
``top_trk_hwloop4`` it took 15 s.

Verilator threads were measured on the same bench, built with
``--threads 2``, at a load average of about 30. ``top_trk_enable8`` took
42 s of wall time (39 s of simulator CPU time) against 16 s (14 s) on one
thread, and the first 700,000 cycles of ``top_acq_search`` took 445 s
(335 s) against 100 s (72 s). Every bench therefore runs on one thread.

6 Continuous Integration Runs
=============================

``.ci/run`` on a fresh clone of tree ``cb73947``, with an empty home
folder and an empty compiler cache, passed in 72 min 23 s of wall time
beside a layout run of four threads, a synthesis and its timing: lint,
elab, 645 model checks, every proof (955 s), 226 tests on the coverage
builds (3,843 s) with the coverage report (lines 1444/1459, branches
1610/1628, all 50 cover points), and 49 mutant rows (45 killed, 2 proved
equivalent, 2 waived). After it only documents changed.

``.ci/run`` on a fresh clone of tree ``667e6f0``, with an empty home
folder and an empty compiler cache, passed in 53 min 22 s of wall time
at a load average of 5 to 10 on 8 cores: lint, elab, 626 model checks,
every proof (764 s), 213 tests on the coverage builds (2,843 s) with the
coverage report (lines 1440/1457, branches 1610/1628, all 50 cover
points), and 49 mutant rows (45 killed, 2 proved equivalent, 2 waived).
After it only documents, a banner comment of ``mnm_host.sv`` and a check
task shared by four tests of ``tb_host`` changed, and ``make lint`` and
those four tests passed on the result. The run before it, on tree ``17ca662``,
passed every step but the coverage report, which failed on an exclusion
whose line had moved by two lines in ``mnm_tbase_epoch.sv``.

``.ci/run`` on a fresh clone of tree ``8e948f1``, with an empty home
folder and an empty compiler cache, ran for 111 minutes beside seven
layout runs and a synthesis at a load average of 20 to 35 on 8 cores.
Lint, elab, 626 model checks, every proof (1,485 s) and 49 mutant rows (45
killed, 2 proved equivalent, 2 waived) passed, and 192 of the 193 tests
passed on the coverage builds in 5,950 s. ``top_sbas_bits`` reached the
wall-clock limit of 1,200 s at 119 ms of its receiver time, so the run
failed. Only documents and a comment changed after it. The tests that
passed took 1.3 to 2.7 times as long as on the tree before
(``top_acq_search`` 507 s against 258 s, ``top_pwr_job`` 1,165 s against
730 s), and ``top_sbas_bits`` had taken 802 s there.
Run alone afterwards on the same coverage build, with the seed and limits
of the run, at a load average of 13 to 20, ``top_sbas_bits`` passed in
984 s of wall time (461 s of simulator CPU time).

``.ci/run`` on a fresh clone of tree ``781cd08``, with an empty home
folder and an empty compiler cache, passed in 33 min 58 s of wall time
beside two layout runs of four threads each: lint, elab, 534 model
checks, the proofs (807 s), 150 tests on the coverage builds (1,526 s)
with the coverage report, and 49 mutant rows (45 killed, 2 proved
equivalent, 2 waived). Only comments and documents changed after it.
On tree ``9e2494e`` the same checks passed in 30 min 34 s with nothing
else running on the machine (528 model checks, the proofs in 471 s, 146
tests in 908 s), and on the tree before its last RTL change, the reset of
the drop count in ``mnm_fe``, in 20 min 26 s. The same run on the previous tree took 38 min
21 s with five layout runs and a synthesis beside it at the lowest
priority.

The top-level bench built in 271 s, against 1,680 s before its tasks
moved into class methods. An earlier ``make ci JOBS=4`` under a load
average of 30 to 40 spent 943 s of simulator CPU time in all, led by
``top_pwr_job`` (197 s) and ``top_acq_search`` (93 s). A mutant row that
shares the compiler cache of the main build rebuilt ``tb_fe`` and ran its
test in 18 s, against 52 s from an empty cache.

7 Synthesis and Timing
======================

7.1 Block Timing
----------------

On tree ``f3e3aa8`` ``make synth-sta`` times the netlist at the slow and
the fast corner after repair (method in ``syn/sta/README.rst``) and passes.
The RTL of that tree is the RTL of this release. The APB slave answers
from flops, so no path runs from an input of the block to an output. The
figures are given below, with synthesis in 1,523 s beside seven layout
runs and ``.ci/run``, and 395,794 cells, 46,034 buffers, 51,114 flops and
13 SRAM macros as synthesized (405,168 cells after repair). The worst
input path runs from ``paddr`` to a job register of the host, and the
worst register path from a snapshot RAM output to the replay prefetch
FIFO. The crossing check found all 71 synchronizer inputs and outputs to
other domains driven from a flop or a block input. The timing took
1,009 s.

===================== ============ ============
Figure (ns)           Slow         Fast
===================== ============ ============
Register to register  3.705        8.793
Input to register     2.129        4.279
Register to output    5.362        5.970
Input to output       no path      no path
Recovery              10.829       11.633
Removal               0.731        0.300
Hold (ideal clocks)   -0.677       -0.303
===================== ============ ============

On tree ``3038ae0``, before the retiming of Section 7.2, the same run gave
3.248 / 8.438 ns register to register, with the two-step threshold product
of ``mnm_acqctl`` as the worst register path, and 398,701 cells.

Hold before layout is reported and does not fail the run. Its worst paths
are SRAM inputs with a 0.947 ns hold time and flop-to-pin outputs against
the 0.30 ns latency of the port clock. The rest of this section gives the
earlier run at the slow corner under the earlier port rule.

``make synth-sta`` times the netlist of ``make synth`` at the IHP SG13G2
slow corner (1.08 V, 125 C) against ``syn/constraint.sdc`` at 12.219 ns
(81.84 MHz), with ideal clocks and the Liberty default wire load. It
reports the netlist as synthesized, and again after its buffers are
removed and ``repair_design`` has buffered every net to the Liberty
limits, as the flow does before placement. The second figure is the one
that must be met. The netlist timed is that of ``make synth`` on tree
``de0ed6a`` (Section 7.3). Synthesis took 1,888 s and the timing 749 s,
beside four layout runs.

The worst setup slack of each path class is given below.

===================== ========================== ==============================================
Path class            Worst setup slack (ns)     Path
===================== ========================== ==============================================
Register to register  3.264                      ``u_acqctl/u_step`` threshold product to
                                                 ``u_acqcorr`` sample count, 65 cells
Input to register     4.547                      ``paddr`` to a job register of ``u_host``
Register to output    5.240                      ``u_pwr`` calibration tick to ``fe_enable``
Input to output       2.733                      ``paddr`` to ``prdata``
Recovery              10.615                     core reset synchronizer to a ``u_fe`` sample
                                                 FIFO pointer flop
===================== ========================== ==============================================

No path fails at 81.84 MHz. The netlist has 394,431 cells (45,698 of them
buffers), 51,122 flops and 13 SRAM macros as synthesized, and 403,696
cells after repair. As synthesized the worst path has -290.5 ns, because
every module is buffered on its own and the reset nets are not buffered
at all before placement. On tree ``9cce774`` the same run gave 2.435 ns
register to register and 2.491 ns input to output.

The table below gives the cells and flops of each instance as
synthesized, with the cells after repair.

====================================================== ================ ============ ========== =========== ===================
Instance                                               Cells            Buffers      Flops      SRAM macros Cells after repair
====================================================== ================ ============ ========== =========== ===================
``u_acqcorr``                                          200,233          21,180       19,625     1           207,286
``u_acqctl``                                           40,902           5,429        5,256      0           40,152
``u_loop``                                             38,288           4,990        5,046      2           37,983
``u_trkeng``                                           35,822           4,430        8,055      1           35,143
``u_tbase``                                            23,747           2,815        3,995      1           23,767
``u_loop_post``                                        18,470           2,534        3,809      1           18,186
``u_host``                                             14,605           1,716        2,276      2           14,739
``u_pwr``                                              9,606            1,142        1,200      0           9,679
``u_fe``                                               4,562            414          809        0           4,799
``u_snap``                                             3,263            507          651        5           3,360
``u_codegen0``, ``u_codegen1``                         2,256 and 2,283  250 and 256  197 each   0           2,249 and 2,274
Top level, clock gates and reset synchronizers         394              35           6          0           4,079
====================================================== ================ ============ ========== =========== ===================

Tree ``de0ed6a`` precedes the C/N0 change of the loop microprogram, which
is a constant table, and the README and layout-flow commits that followed.

7.2 Unit Timing
---------------

The count table of ``mnm_tbase`` and the bit ring FIFO of ``mnm_host``
moved into RAMs behind the wrapper after an earlier synthesis, and the
lock status copy of ``mnm_tbase`` into its capture RAM. ``make sta`` on
each unit gave the figures below, before and after, at the slow corner
with cells after repair.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Make target
   * - ``mnm_tbase``
     - 34,796 cells, 4,763 flops, 3.469 ns
     - 23,865 cells, 3,995 flops, 3.978 ns
     - ``make sta STA_UNITS=mnm_tbase``
   * - ``mnm_host``
     - 30,225 cells, 6,298 flops, 2.854 ns
     - 17,037 cells, 2,170 flops, 2.962 ns, one more SRAM macro (256 x 32,
       half used)
     - ``make sta STA_UNITS=mnm_host``
   * - ``mnm_loop``
     - 3.521 ns
     - 3.346 ns (propagation rates added)
     - ``make sta STA_UNITS=mnm_loop``

The standard-cell area of ``mnm_tbase`` fell from 588,289 to 422,109 um2
and that of ``mnm_host`` from 633,189 to 274,751 um2, plus the macro
(96,267 um2). The flop tables of ``mnm_trkeng`` were reviewed and none
was changed. Its loop-update store (24 x 88 bits, 2,200 flops) would need
a RAM read latency that the propagation path does not allow, or 16 reads
per channel in the context RAM, whose read port is full. Its block store
needs two reads per cycle, and its fetch and write-back registers are
working registers, not tables. ``mnm_host`` keeps its arbiter staging
register and the ACQ flags of its ring FIFOs, which could go, and
``mnm_acqctl`` still holds its job-queue and record FIFOs in flops (not
reviewed).

The per-unit figures below come from ``make sta``, which synthesizes each
unit alone and times it in the same two steps as ``make synth-sta``. The
rows were measured with the earlier unit SDC. ``make sta`` now reads
``syn/constraint.sdc``, the SDC of the block and of every layout run,
which gives every port a minimum and a maximum delay, and with it
``mnm_pwr`` has 1.762 ns and ``mnm_trkeng`` 4.610 ns. They were measured
while ``make sta`` still mapped every unit flat. It now keeps the same
modules as ``make synth`` (above ``SYNTH_MINIMUM_KEEP_SIZE`` in
``syn/config.mk``), and only ``mnm_fe`` was run again that way, giving
4,069 cells and the same 4.888 ns.

================= ========== ========== ===================
Unit              Cells      Flops      Worst slack (ns)
================= ========== ========== ===================
``mnm_fe``        4,520      809        4.171
``mnm_tbase``     23,865     3,995      3.978
``mnm_pwr``       8,845      1,199      0.650
``mnm_snap``      3,085      651        4.055
``mnm_acqcorr``   312,615    19,283     not measured
``mnm_acqctl``    37,358     5,044      3.813
``mnm_codegen``   2,169      197        5.073
``mnm_trkeng``    34,213     7,926      4.610
``mnm_loop``      32,221     4,587      3.346
``mnm_host``      17,037     2,170      2.962
``mnm_top``       577,237    36,204     0.974
================= ========== ========== ===================

The ``mnm_top`` figure comes from a netlist of an earlier tree, before the
last changes to ``mnm_pwr`` and the timemark capture, which were timed
again as units only. The ``mnm_tbase`` row was measured again after its
capture staging lost a register copy of each report (22,137 cells and
3,812 flops before, same target).

The ``mnm_acqcorr`` row was measured after the lanes changed to a
ripple-carry accumulator that holds by adding zero and a single shift
enable flop, before the fold and centred passes were merged. It was
404,883 cells (1,582 per lane, 212,182 buffers) before and is 312,615
(1,221 per lane, 166,046 of them buffers, 19,283 flops) after, from the
synthesis step of ``make sta STA_UNITS=mnm_acqcorr``. The timing step of
that run was not run to the end, so the ``mnm_acqcorr`` row keeps the
slack of the earlier tree. On the
branch that added the fold, before the lane change, ``make sta`` gave
+4.44 ns for ``mnm_acqctl`` and +2.08 ns for ``mnm_acqcorr``, whose worst
path is the fold frequency adder on the pass descriptor input. Neither
``make sta`` nor ``make synth-sta`` has timed the correlator since
``LANES`` became a parameter. ``make sta STA_UNITS=mnm_acqcorr`` was
stopped after 20 minutes, still in mapping on a loaded machine.

At 16 lanes, the count that ``syn/config.mk`` gives its layout, the
correlator was timed by the steps of ``syn/sta/run.sh`` with
``-G LANES=16`` added to the file list, because ``make sta`` has no lane
setting. Its feedthrough report lists no path from an input to an output.
The held descriptor now keeps the pass as it arrives, and the fold NCO
words are formed from it when the pass moves to the active register, so
the descriptor input reaches only flops. The wiped sample is formed for
all 16 sample values from the NCO registers and the sample input selects
one, and the sample and checkpoint counters load their descriptor fields
unchanged. Before these changes the unit failed on input to register, from
the pass descriptor through the fold NCO adders to the held descriptor
(-0.753 ns). The figures before and after are given below (slow corner,
cells after repair).

===================== ============ ============
Figure                Before       After
===================== ============ ============
Cells after repair    36,208       35,620
Flops                 5,004        4,941
Register to register  5.826 ns     6.955 ns
Input to register     -0.753 ns    2.663 ns
Register to output    4.309 ns     4.307 ns
Input to output       none         none
===================== ============ ============

The worst input path of the 16-lane unit now runs from the sample valid
through the increment of the segment index (2.663 ns), followed by the
abort (2.693 ns) and the abort mask (2.786 ns). The pass descriptor has
4.135 ns.

Three more units were retimed for their layouts, each without moving a
cycle at its ports, and timed again with ``bash syn/sta/run.sh <unit>``
(the steps of ``make sta``) at the slow corner. In ``mnm_acqctl`` the
two-step and exhaustive peak test is decided in the cycle in which the
peak list is copied, so the step entries and the flush strobes start at a
flop. Its register-to-output slack rose from 1.449 ns (34 cells) to
4.068 ns (14 cells), register to register from 3.445 to 3.896 ns, input
to register stays at 4.155 ns, and the 14 input-to-output paths have
3.350 to 3.875 ns against their third of the period. In ``mnm_tbase``
PPS_PERIOD, the sleep time and MEAS_PERIOD_MS reach only flops, the next
pulse target is summed in the tick cycle from copies of the target and
the period of the cycle before, and the completion test of an epoch is
taken for every combination of the two report hits, so the block
compares run beside the channel reductions. The worst input-to-register
slack rose from 1.410 ns (PPS_PERIOD to the next target) to 2.950 ns (the
block mask to the move registers). In ``mnm_loop`` the epoch count to the
bit stage leaves a register, and the status target compare takes the
block that follows the last one from registers, so the block mask input
reaches only the block compare. The worst slack after repair rose from
1.862 ns (the epoch count output) to 3.153 ns with the first change, and
is 3.051 ns with both, still from the block mask through the block
compare into the status registers (13 cells), with 38,938 cells.

The ``mnm_fe`` and ``mnm_tbase`` rows were measured again with ``make sta
STA_UNITS="mnm_fe mnm_tbase"`` after receiver time, epochs, PPS,
timemarks and the sample path learned to cross a sleep. Before that they
were 4,229 cells, 756 flops and 4.888 ns, and 21,790 cells, 3,584 flops
and 4.413 ns. The worst ``mnm_tbase`` path is now the PPS start time
input to the pulse target, and the worst ``mnm_fe`` path the receiver
time input to the jump detector.

The ``mnm_pwr``, ``mnm_acqctl``, ``mnm_trkeng``, ``mnm_loop`` and
``mnm_host`` rows were measured again after the sleep and wake work was
merged, one unit per run of ``make sta STA_UNITS=<unit>``. Before that
they were 2,032 cells, 415 flops and 7.054 ns for ``mnm_pwr``, 21,366
cells, 3,299 flops and 4.103 ns for ``mnm_acqctl``, 38,429 cells, 7,043
flops and 4.629 ns for ``mnm_trkeng``, 35,962 cells, 4,073 flops and
3.844 ns for ``mnm_loop``, and 32,967 cells, 5,873 flops and 2.968 ns for
``mnm_host``. The ``mnm_snap``, ``mnm_acqcorr``, ``mnm_codegen`` and
``mnm_top`` rows predate the sleep work.

The worst ``mnm_pwr`` path now starts at the WAKE_MS input and ends at
the end slot of the duty-cycle wake period, a multiply by 16,368 and a
48-bit add in one cycle behind the 30 % input delay. Its worst path from
register to register is the shift-and-add of the elapsed slots, at
4.543 ns. The worst ``mnm_loop`` path is the epoch count of a propagation
on its way to the bit and lock stage, and the 65-bit sums of the
propagation leave 3.521 ns. The worst ``mnm_trkeng`` path runs from a code
generator input to an engine busy output and the worst ``mnm_host`` path
from ``paddr`` to ``prdata``. The propagation answer reaches the
``mnm_trkeng`` report register with 4.764 ns to spare.

7.3 Synthesis of the Whole Block
--------------------------------

``make synth`` ran the OpenROAD flow's synthesis of the whole block once,
before the flow mapped modules separately, with the result in the first
row below. ABC sizes and buffers each mapped module against the Liberty
wire-load model that the library selects by that module's area. The flat
block fell in the 500k model, which puts about 0.4 pF on a net of fanout
one, so ABC placed a buffer on nearly every net (148,900 buffers with a
single load, 30,703 of them on flop inputs) and built fanout-two buffer
trees on the rest. Trees of more than 64 buffers, where the broadcast
enables, code chips and abort kills would show, hold 9,145 of them. The
flow now maps every module above 300 NAND2 equivalents on its own, each
correlator lane among them (``syn/config.mk``). ``make synth`` of an
earlier tree with that setting gave the second row. Its buffers fell to
39,890, of which 25,577 are the smallest size. Its flops include the loop
filters, the bit and lock stage and the two-step control, and registers
that feed nothing are kept at module boundaries, where the flat netlist
removed them.

The synthesis runs of the whole block are listed below.

============================================== ========= ========= ======== =========== ===============
Tree                                           Cells     Buffers   Flops    SRAM macros Make target
============================================== ========= ========= ======== =========== ===============
Before hierarchical mapping, flat              576,472   306,446   36,205   11          ``make synth``
An earlier tree, modules mapped separately     369,153   39,890    51,744   12          ``make synth``
An earlier tree, with sleep and wake           410,272   48,780    55,148   12          ``make synth``
Tree ``9cce774``                               393,733   45,608    50,903   13          ``make synth``
Tree ``de0ed6a``                               394,431   45,698    51,122   13          ``make synth``
============================================== ========= ========= ======== =========== ===============

``make synth`` took 1,177 s on tree ``9cce774`` with one layout run beside
it, and 1,888 s on tree ``de0ed6a`` beside four layout runs. Tree
``de0ed6a`` carries the reset loop gains, the bit-interval gains, the FLL
handover, the capture abort and the scan control of the sample FIFO
reset synchronizers, and precedes the C/N0 change of the loop
microprogram.

8 Layout
========

8.1 Flow and Checks
-------------------

``make pnr`` lays the block out unit by unit with the stock OpenROAD flow,
because the block is far past what one layout run can take (an earlier
run of the whole block had only reached the end of clock-tree synthesis
after three hours). Every unit runs from ``syn/config.mk`` with the unit
as ``TOP`` and from ``syn/constraint.sdc``. A unit fails on a missing or
unreadable report, an unrouted net, a router DRC violation, a pin over
its capacitance limit, or a negative or missing figure of setup, hold,
recovery, removal, input setup and hold or output setup and hold slack at
the slow (1.08 V, 125 C) or fast (1.32 V, -40 C) corner
(``syn/pnr_check.sh``).

The flow settings that depart from the platform's are given in Section
8.2, each with its reason.

A port of a unit meets a flop of a neighbouring unit on the same clock
tree, so the SDC takes every port delay from a virtual copy of the port's
clock that carries an insertion delay of 0.30 ns, the tree latency of the
smaller units at the fast corner. The two units share each period at the
port. The driving unit must settle an output by half the period after the
virtual edge, and the receiving unit has the other half. An input is taken
to change no earlier than 0.10 ns after that edge, a neighbour's
clock-to-Q at the fast corner, and an output must not change earlier
either. A path from an input of a unit to one of its outputs therefore has
no budget, with one exception. ``mnm_acqctl`` answers the host's strobes,
the sleep stop, the snapshot status and the reacquisition offer in the
cycle in which they arrive, and the ports of those paths share the period
in thirds, so the driving unit, ``mnm_acqctl`` and the receiving unit get
4.07 ns each (``syn/sta/README.rst``). The reset ports of a unit are timed
inputs of their domain, so recovery and removal are checked behind them.
The timing exceptions are the false paths from the block's own reset pins,
``timemark`` and the power and clock acknowledges, and ``scan_en`` and
``cg_test_en`` held at 0. The APB slave answers from flops after one wait
state, so no path runs from an APB input to ``prdata`` or ``pslverr``.

8.2 Flow Settings
-----------------

The settings of ``syn/config.mk`` that depart from the platform's, and
the reason for each, are given below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Units
     - Reason
   * - ``CORE_MARGIN = 25``
     - all
     - With the platform's 17.5 um the core ring reaches to 1 um of the die
       edge, and Metal3 pins placed there broke spacing to its via stacks,
       which the detailed router cannot mend.
   * - ``MAX_ROUTING_LAYER = TopMetal1``
     - all
     - The SRAM macros block Metal2 to Metal4, so a vertical route can cross
       a macro only on TopMetal1.
   * - ``MACRO_PLACE_HALO = 40 40``
     - all
     - With 20 um global routing could not clear the channel between two
       SRAM banks whose pin edges face each other (``mnm_snap``).
   * - ``syn/sram_buffers.tcl`` after the floorplan and after global
       placement
     - all
     - An SRAM output allows only 0.064 pF and repair does not buffer a net
       that a macro drives, so one buffer goes behind each loaded output.
       The buffer removal at the start of timing-driven placement takes the
       first ones out, so they are put in again after it.
   * - ``syn/global_route_setup.tcl`` and ``syn/sram_hold_remove.tcl``
       around global routing
     - all
     - The repair after global routing aims 0.6 ns above the hold margin at
       every SRAM clock pin, because detailed routing shortens the register
       clock tree more than the separate tree of a macro (0.58 ns at the
       context RAM of ``mnm_trkeng``). The target is removed before the
       stage writes its SDC, so the later stages and the final checks see
       ``syn/constraint.sdc`` alone.
   * - ``syn/floorplan_timing.tcl`` before the floorplan
     - all
     - Recovery and removal are left out of the floorplan repair, because
       the reset nets are unbuffered until placement.
   * - ``syn/tbase_floorplan.tcl`` and ``syn/host_floorplan.tcl``
     - ``mnm_tbase``, ``mnm_host``
     - The macro placer put the RAMs along the bottom edge and the pin
       placer then put hundreds of ports on the die edge behind them (730
       of 1,725 in ``mnm_tbase``, 1,397 and 252 beside the corner RAM in
       ``mnm_host``), from where a route could leave only around a RAM end
       or on TopMetal1. The RAMs are placed by hand in the lower left
       corner, pin edges up, and the die edges behind and beside them are
       kept free of pins. Global routing of the pin placement of
       ``mnm_host`` then fell from an overflow of 6,145 to none.
   * - ``CORE_UTILIZATION = 20``
     - ``mnm_host``
     - At 35 % the core is too narrow for both ring RAMs in one row with a
       halo between them.
   * - ``syn/macro_pin_keepout.tcl`` before pin placement
     - ``mnm_loop``
     - The pin placer put 533 ports on the die edge behind the dump store
       RAM, and global routing crowded past the end of the macro. Every die
       edge that a macro lies against is kept free of pins.
   * - ``SKIP_ANTENNA_REPAIR = 1``
     - ``mnm_loop``
     - The antenna repair of global routing put in 579 jumpers and 255
       diodes and the reroute after it did not end. The antennas of this
       unit are repaired after detailed routing, as in every unit.
   * - ``MNM_LOWER_LAYER_ADJUSTMENT = 0.5``
     - ``mnm_trkeng``, ``mnm_loop``
     - The platform takes 5 % off every routing layer, and global routing
       then kept nearly every wire on Metal2 and Metal3 (Metal4 0.4 %
       used). Detailed routing began with 43,575 and 51,673 violations,
       nearly all Metal2 shorts and spacing faults, and ``mnm_trkeng``
       still had 23,057 after its third pass. With half of Metal2 and
       Metal3 kept back, Metal4 and Metal5 carry 8 to 14 % and the first
       pass ends with about half as many violations (Section 8.3).

The flow's own makefile misses an order between stages under a
jobserver, so each unit runs its stages one after another, and ``make
pnr`` runs ``PNR_JOBS`` units side by side with ``-k``, so that every unit
runs to its end and the target fails if any unit failed.

8.3 Results per Unit
--------------------

The layout section of the README (``README.md``) lists the last layout
of each unit with these settings and its tree. The figures below add the
port slacks of the passing units, the state of the units whose run had
not ended when this tree was submitted, and the causes behind the
settings and RTL changes of Sections 8.2 and 7.2.

``mnm_codegen`` (tree ``1b4b1e8``), ``mnm_fe`` (``f48bdb8``), ``mnm_pwr``
(``6f5fc4b``) and ``mnm_snap`` (``31258c5``) passed, and neither their RTL
nor the constraints and settings that they see changed after those trees,
so they were not laid out again. ``mnm_loop_post`` passed on tree
``ad3dc1c``, whose ``mnm_loop_post`` RTL is that of this tree. The only
later change that it sees is the wrapper ``syn/global_route_setup.tcl``,
which for this unit only sources ``syn/sram_hold_add.tcl`` as before. Its
setup slack at the slow corner is 0.013 ns, which the repair after global
routing had left at +0.023 ns with a 0 ns target. The figures of the
five passing units are given below.

======================== =============== ============== ================ =============== =================
Figure (ns)              ``mnm_codegen`` ``mnm_fe``     ``mnm_pwr``      ``mnm_snap``    ``mnm_loop_post``
======================== =============== ============== ================ =============== =================
Setup slow / fast        1.424 / 4.184   0.672 / 3.948  0.288 / 3.255    0.068 / 2.646   0.013 / 2.611
Hold slow / fast         0.473 / 0.193   0.466 / 0.192  0.462 / 0.191    0.466 / 0.189   0.463 / 0.191
Recovery slow / fast     5.499 / 5.871   4.103 / 5.349  3.377 / 5.049    3.659 / 5.198   1.848 / 4.443
Removal slow / fast      0.661 / 0.318   0.664 / 0.281  0.921 / 0.417    1.160 / 0.471   1.573 / 0.661
Output setup slow / fast 1.424 / 4.184   4.982 / 5.635  see below        1.467 / 3.162   1.922 / 3.145
Output hold slow / fast  0.713 / 0.247   0.748 / 0.271  0.784 / 0.269    1.013 / 0.419   1.165 / 0.468
Cells, flops, macros     3,033, 197, 0   5,725, 810, 0  10,226, 1,218, 0 6,014, 656, 5   24,738, 3,791, 1
Area (um2), utilization  40,176, 47.3 %  92,946, 39.6 % 157,477, 38.4 %  796,834, 36.6 % 532,989, 40.6 %
Run time (s), threads    5,064, 2        5,466, 2       9,582, 2         13,362, 2       17,737, 2
Tree                     ``1b4b1e8``     ``f48bdb8``    ``6f5fc4b``      ``31258c5``     ``ad3dc1c``
======================== =============== ============== ================ =============== =================

The input setup and hold figures equal the recovery and removal figures
in every unit, because the reset ports are the inputs with the least
slack. The output setup figure of ``mnm_pwr`` is that of ``core_clk_req``
against the ``aon_clk`` period (15,257.905 / 15,258.420 ns). ``mnm_snap``
reports 14 slew violations, which the requirements do not limit.

The other six units were laid out on this tree with the RTL changes of
Section 7.2 and the settings of Section 8.2. Only ``mnm_trkeng`` had
finished when the tree was submitted. Every one passed global
routing with no overflow, where the earlier runs of ``mnm_host`` and
``mnm_loop`` had failed. Their state is given below, with the worst setup
slack after the repair of global routing (``5_global_route.rpt``), which
aims at 0 ns, and the violations that the detailed router reported last.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tree
     - Setup after global routing (ns)
     - Detailed routing at submission
   * - ``mnm_tbase``
     - ``7b81976``
     - +0.01
     - 16,486 after its first pass
   * - ``mnm_acqctl``
     - ``7b81976``
     - +0.03
     - 13,871 after its first pass
   * - ``mnm_acqcorr``
     - ``7b81976``
     - +0.36
     - no violation, then in the antenna repair of the flow
   * - ``mnm_host``
     - ``7b81976``
     - -0.05 (``u_regs/prdata``)
     - 24,972 after its first pass
   * - ``mnm_trkeng``
     - ``f3e3aa8``
     - +0.02
     - finished, routed with no violation, misses setup (below)
   * - ``mnm_loop``
     - ``f3e3aa8``
     - -0.01 (``u_status``)
     - no violation after its tenth pass, then in the antenna repair and reroute of the flow

The trees ``7b81976`` and ``f3e3aa8`` hold the RTL and settings of this
tree for the units laid out on them. The runs of ``mnm_trkeng`` and
``mnm_loop`` before the lower-layer adjustment of Section 8.2 had begun
detailed routing with 43,575 and 51,673 violations after the first pass,
nearly all Metal2 shorts and spacing faults with Metal4 almost unused,
and ``mnm_trkeng`` still had 23,057 after its third pass. They were
restarted from their clock-tree result with the adjustment. Global
routing then put 8.4 % (``mnm_trkeng``) and 11.5 % (``mnm_loop``) of
Metal4 to use, and the first pass of detailed routing ended with 21,151
and 23,528 violations, about half as many.

``mnm_trkeng`` routed with no DRC violation and no hold violation, so the
SRAM hold target mends its earlier failure at the context RAM, but it
misses setup at the slow corner by 0.348 ns (fast 3.585 ns, hold 0.463 /
0.190 ns, recovery 3.149 / 4.981 ns, removal 1.231 / 0.515 ns), and one
hold buffer sits at its 0.30 pF limit. It has 52,184 cells and 8,052
flops in 1,101,385 um2 (42.4 %) and took 17,273 s. Its failing path was
not analysed.

The repair after global routing aims at a setup slack of 0 ns, so the
units end that stage at a few picoseconds above or below it, and
detailed routing then moves the slack by a few tens of picoseconds either
way (``mnm_loop_post`` lost 0.010 ns). ``mnm_host`` and ``mnm_loop``
ended global routing below zero, on the read data flops of the register
file and on the status registers behind the block mask input, so they
are likely to miss setup after detailed routing. A setup target above
0 ns for the repair (``SETUP_SLACK_MARGIN``) would leave room for the
detailed router and was not tried.

8.4 Reduced Correlator
----------------------

The whole correlator is about 200,000 cells, far past the 40,000 that one
layout may hold, so ``make pnr`` lays ``mnm_acqcorr`` out at 16 of its 256
lanes. ``syn/config.mk`` passes that count to the module parameter
``LANES`` (Section 4 of the unit interfaces, ``doc/units.rst``) when the
correlator is the top, and ``make synth`` and ``make synth-sta`` keep all
256 lanes in the whole block. ``make synth TOP=mnm_acqcorr`` runs the same
synthesis alone and gave the row below. Each lane is 677 cells, and the
code store, the drain with its noncoherent memory in flip-flops and the
pass control are the other 26,733. The same run at 32 lanes gave 50,351
cells. The reduced correlator has no finished layout yet (Section 8.3).

The paths that grow with the lane count (the OR of the lane sums into the
drain and the broadcast shift enable and code chips) are timed at 256
lanes by ``make sta`` and ``make synth-sta`` alone. ``make synth-sta`` on
tree ``9cce774`` timed them in the whole block after ``LANES`` became a
parameter (Section 7.1).

The synthesis of the reduced correlator is given below.

================= ====== ======== ==================================== ==============================
Unit              Lanes  Cells    Flow time of synthesis               Make target
================= ====== ======== ==================================== ==============================
``mnm_acqcorr``   16     37,565   604 s, niced beside other runs       ``make synth TOP=mnm_acqcorr``
================= ====== ======== ==================================== ==============================

9 Gate-Level Simulation
=======================

``make gl`` simulates the netlist of ``make synth`` in Icarus Verilog with
the PDK's cell models and the SRAM models of ``rtl/common/sim``, from X.
After reset every control output of ``mnm_top`` must be known and at its
reset value, and the test ``gl_top_regs`` then reads 28 registers against
their reset values, writes and reads back five, checks four refusals, and
sends a timemark as an EVENT record to the measurement ring, whose burst,
eight words, write pointer and interrupt are checked against the
specification. The bench waits for ``pready`` in the ready cycle of each
access. It passed on the netlist of ``make synth`` of tree ``f3e3aa8``
(561 core cycles, 102 s to compile and simulate beside other runs), and
earlier on those of trees ``3038ae0``, ``fece943`` and ``6f5fc4b`` (561
core cycles),
``de0ed6a`` (506 core cycles, before the APB wait state) and ``9cce774``
(503 core cycles). It runs with zero delays and an ``aon_clk`` of 32 core
periods, not on a routed netlist.
