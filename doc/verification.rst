==================================
Menominee-GNSS Verification Plan
==================================

1 Design
========

Menominee-GNSS is verified in simulation with Verilator against one
transaction-level reference model in Python. The model and the tests are
written from the specification (``doc/interface.rst``), and where the RTL and
the model disagree the specification decides which is fixed. Every expected
value comes from the model or from an independent implementation of the
specification in a testbench, never from the design.

Correctness rests on three properties, and each has its own checks:

* acquisition sums equal to the model bit for bit, with an FFT circular
  correlation of the same wiped samples checking every surface;
* code and carrier phase continuity across context swaps and sleep;
* every dump delivered exactly once and in epoch order.

1.1 Reference model
-------------------

The model in ``dv/model/`` generates each sky with its truth (code phase,
Doppler and Doppler rate, navigation bits, noise) as 16.368 Msps sample
files. It predicts the decimated streams, every drain entry and result of
the acquisition in every mode, the dumps and block reports of the engines,
the fixed-point and floating-point loops, the records of both rings and the
state after each sleep. ``make model`` checks the model itself against
physics and hand-worked values.

The model's own checks (``make model``) compare it with physics: loop
pull-in, the time to phase lock of Section 7.4.1 of the specification at
35 and 45 dB-Hz with PLL gains from 5 Hz to the reset bandwidth, the FLL
hold after a loss of phase lock, fixed against floating point, C/N0 of
exact correlations at 35 and 45 dB-Hz and of the hardware loops on skies
of 30 and 50 dB-Hz within 1 dB, bits equal to the sky's, loss of lock
when the signal is removed, and every search surface against an FFT
correlation. They also
compare propagation with the engine model stepped sample by sample, the
Gold jumps with single steps, the bits across a sleep with a reference of
the bit rules, and the propagated code and carrier with the sky's truth
after 300 ms.

1.2 Unit testbenches
--------------------

The units that are hardest to reach from the pins have testbenches of their
own, built from the file lists in ``dv/tb/``. The correlator, the
acquisition control with a snapshot loaded by backdoor, the engines with
the code generators, and the tracking path with the loops closed are
compared with the model record by record. The correlator bench is also
built with 16 and 32 lanes (``acqcorr_lanes16``, ``acqcorr_lanes32``), and
its expected entries are the model's energies of the first 16 or 32
phases of each pass. The sample path, receiver time, power, snapshot,
loop, bit and lock stage, queue intake and host benches compare with
references of their specification written in the bench.

The unit benches are ``tb_fe``, ``tb_tbase``, ``tb_pwr``, ``tb_snap``,
``tb_acqctl``, ``tb_acq_path``, ``acqcorr_smoke``, ``trk_smoke``,
``tb_loop`` and ``tb_host``. The bit and lock stage is checked against a
reference of its specification in ``loop_post`` and ``loop_post_stall``:
bit sync, BITS and EVENT records, a dump that completes a BITS record and
declares loss of lock, a DISABLE of a lost, synchronized channel with
dumps still in flight and a new FULL commit after it, reacquisition
offers, counts and the record buffer under a stalled host. In
``loop_post_sleep_off`` a sleep of 40,000 blocks follows the last dump of a
disabled channel, which is not propagated, and the MEAS sync flag of that
dump must be taken at the first block after the sleep. The two job sources
of the acquisition queue are checked in ``acq_intake``:
overtaking, snapshot numbers, free places, refusals during a host capture
and a flush, flushed jobs of both sources, a host push and a
reacquisition offer in every cycle of an ACQ_ABORT with FLUSH, and a
reacquisition job passed by 15 to 33 host jobs. The acquisition stop of
sleep entry is checked in ``tb_acqctl_stop``: a running job with jobs
queued, a capture running, and the stop swept across the end of a job,
with the idle level checked in every cycle.

The capture abort of Section 8.10.1 of the specification is checked in
``tb_snap`` and ``tb_acqctl_capture_abort``. The snapshot bench aborts a
capture waiting for a time far ahead, a capture in the cycle of its
request, a capture in mid-write with replay behind it followed by a new
request in the next cycle, and a timed capture in the cycle of its first
sample. It checks the status in the cycle after the abort, the CAPTURE
records and the release of SNAP power. The acquisition control bench
aborts a waiting capture with a job running on it, two queued and a
fresh-capture job behind them, a running capture with the next job taken,
a capture with no job and a capture request in the first access after it,
an abort with no capture, an abort with FLUSH in the same write, and a
waiting capture at the sleep entry stop. Each job must end with the status
and record form that the specification gives. ``acq_path_capture_abort``
runs the real snapshot unit with the control and the correlator: a timed
capture far ahead and a capture in mid-write are aborted with a job
waiting on each, and the fresh captures after them must take the next
snapshot numbers and search their own samples. In ``acq_path_snap_time``
an earlier SNAP_TIME is written and AT_TIME cleared while a timed capture
waits, and the capture must still start at the first snapshot sample at
or after the time of its request.

MEAS_EN clears around an epoch are checked in ``tb_tbase_meas_clear``,
with 24 channels enabled. In 65 cases MEAS_EN is cleared between 600
cycles before the epoch slot and 600 cycles after the three-block limit:
before and after the mask strobe of the latch block, between its reports,
around its last report and while its records are written. In 16 cases
MEAS_EN is set again one to 40 cycles after the clear, and in three of
them cleared again while the latch block is still being reported. In 14
cases no block is processed for three blocks from the latch block, so
that only the three-block rule can close the epoch. A cancelled epoch
must write no MEAS_HDR or MEAS record and leave MEAS_COUNT, a complete one
must be written whole, and the epoch after a quick set must be written
whole with the next epoch count. A clear in the cycle in which the epoch
closes may cancel it or not, but all of its records or none must be
written.

Receiver time, epochs, PPS and timemarks across sleep are checked in
``tb_tbase_sleep`` against bench models of the power and tracking sides
(set forwards and backwards, a resume strobe before the slot strobe of t1
with a timemark on either side of that strobe, epochs and pulses moved and
counted in SKIPPED records, propagation counts in later MEAS records,
timemarks lost during sleep and behind four waiting records).
``tb_tbase_pps_offset`` writes a new OFFSET with EN at 1 in every cycle
from the slot before a pulse to the end of that pulse, for all 25 pairs of
old and new offsets and at four periods and widths. Each pulse must rise
or be skipped as Section 5.3 of the specification gives, rise once and
keep the period, and a pulse high at the write must end at the new offset
within one slot of WIDTH.
``tb_tbase_pps_period`` writes PPS_PERIOD with its access cycle from 8
cycles before a rise to 8 after it, with a shorter, a longer and a zero
period at OFFSET 3 and 0, and requires the rises of Section 5.3.
``tb_tbase_pps_wake_period`` writes PPS_PERIOD with its access cycle from 2
cycles before the ``set`` strobe to 56 after it, for 2679 to 352, 2468 to
4125, 1000 to 64, 64 to 1000 and 2679 to 0, and checks the moved pulse, its
rise cycle, SKIP_COUNT, the SKIPPED record and the two pulses after it
against Sections 9.7.4 and 5.3.
``tb_tbase_pps_wake_enable`` clears PPS_CTRL.EN in each cycle from the
``set`` strobe to 53 cycles after it, once left clear and once set again 1
and 4 cycles later with a new PPS_TIME, and requires no skipped pulse for a
clear before the move ends, the full count after it, no pulse while EN is
0, pulses from the new PPS_TIME, and the move of the new PPS_TIME when EN
is 1 again in the cycle of the move.
``tb_tbase_meas_after_set`` sets MEAS_EN just before the ``set``
of a sleep and at five later points up to one slot after the start of
the resume block, with a multiple of the period placed just before that
block. No epoch may come before the resume block, and the first epoch,
the SKIPPED count and MEAS_COUNT must follow Sections 5.2 and 9.7.3.
``tb_tbase_meas_at_set`` writes MEAS_EN with its access cycle 45, 40, 35,
34, 30, 20, 10, 5, 2, 1 and 0 cycles before the ``set`` strobe and one
cycle after it. Each point is run after a sleep of about one period and
one of about 50 periods at a 1 ms period, once with the resume strobe
three to five cycles after the set and no channel propagated, and once
with the resume after all 24 channels are propagated. The bench computes
the first epoch and the epochs skipped from the rule of Section 9.7.3.
It requires that no MEAS_HDR comes before the resume block, that exactly
one SKIPPED record gives that count, that the first three epochs after
the wake are a period apart, and that MEAS_COUNT equals the number of
headers written. The sample
path across the front-end disable and every phase of a receiver time jump
is checked in ``tb_fe_sleep``. ``tb_pwr_duty`` checks that each sleep of
the duty cycle starts at the slot the specification gives, and that
DUTY_EN set at each of the five phases of a slot starts no sleep before
its wake period has run. It also sets DUTY_EN against a SLEEP_REQ sleep
before the request, in DRAIN, WAKE_TIME and PROPAGATE, in each cycle from
two before to three after the last cycle of PROPAGATE and after the wake,
and on a slot strobe after a wake period has run out. WAKE_MS changes in
the cycle after the rise, so the slot of the next sleep shows which start
and which WAKE_MS the period was taken from. ``tb_pwr_sleep`` places an
AON reset in DRAIN
after the arm handshake, released before DRAIN ends or held until NOTE.
The sleep must end with E = 0 and TIME_UNKNOWN set, and ``core_clk_req``
must stay high from the reset until 12 ticks after the return to AWAKE.

Writes that meet a computation in progress are checked in four more unit
tests. ``tb_pwr_cal_write`` writes CAL_K and CAL_AVG inside the first
calibration window after CAL_EN rises and one tick into the second
window, and each CAL_VALUE must cover the window length that its window
started with. ``tb_fe_threshold_write`` swaps DEC4_THR and DEC8_THR
between 1 and their maximum 32 times, each write taking effect at the
strobe of the last slot of a tracking and a snapshot sample, and the
bench model takes the threshold of each sample from its last slot.
``tb_fe_sleep_blank`` runs six sleeps with blanking on, most slots high
and a hold of 60 slots, so that a hold runs at every jump and the window
of the first slots after it reaches back before it. ``host_ring_ctrl_take``
has the host take a record in the access cycle of an MRING_CTRL write and
in the cycle before it, for EN cleared and set. A record taken in the
access cycle must be dropped or kept by the new EN, and one taken earlier
by the old EN.

1.3 Top level
-------------

The top-level bench ``tb_top`` drives the pins of ``mnm_top`` through
behavioural models of the front end, the SoC power controller and an AXI
memory with random backpressure and error responses, and a host-firmware
task layer. Its tests compare the ring records in memory with the model's
expected files, and they cover each clock domain's reset alone in
mid-traffic, with an access in the first cycle after it. The memory model
can also hold its write responses and release them one at a time, so that
a test chooses which of four outstanding bursts gets an error and reads
the ring registers after each response. ``top_refusal_limits`` writes every
refusal of the register map at its limit and one step past it, some with
unlisted bits set, and after each write reads every register that does not
change on its own against the value expected from the specification.
The host tests check the fields of every record they read from the ring.
An ACQ record of their exhaustive jobs must carry STEP = 0 and FACTOR = 0,
and a rejected job's record must be 0 in every field but the status, tag
and snapshot number. A TIMEMARK record must carry LOST = 0 and
LOST_COUNT = 0, except in the bursts of ``top_records_lost``.

``top_records_lost`` first fills a measurement ring of eight with ACQ
records of rejected jobs and TIMEMARK records, so that the next five are
dropped as full and the first record after them skips their five SEQ
numbers. It then fires timemarks 10 to 12 cycles apart for three blocks
from the latch slot of a 1 ms epoch while 24 channels report it. Each
TIMEMARK record is matched with the timemark at its time, and a timemark
without a record counts as lost. A timemark may be lost only with at least
four of its burst recorded ahead of it. If *A* TIMEMARK records precede a
lost timemark, its loss must be counted by record *A* - 3, or by record
*A* - 2 when record *A* - 3 was formed in the cycle of the loss. The
LOST_COUNT total must equal the number of lost timemarks and the increase
of TMARK_LOST, LOST must be 1 exactly where LOST_COUNT is not 0, and the
first timemark after the bursts must carry no loss.

``top_ring_resize`` sets the measurement ring up at 16 records, reads 11
records from it and then writes SIZE = 6 and SIZE = 11 with RPTR at 11.
Both writes must be refused with ``pslverr`` and leave every register
unchanged. The bench's ring set-up, which clears RPTR before it writes
SIZE, then moves the ring to a new base at 6 records. The next five
records must land in slots 0 to 4 of the new base, the sixth must be
dropped as full, and three more must wrap from slot 5 to slot 1.
``top_sbas_bits`` compares the GEN field of every BITS record with the
generation carried by the channel's dumps and MEAS records.

A monitor in ``tb_top`` marks the access cycle of every APB access, the
first cycle of its access phase, from the first cycle after the
synchronized core reset is released. In every test it requires ``pready``
to be high exactly in the cycle after each access cycle and low in every
other cycle and during the core reset, and the other monitors take the
cycle of a write from it. The ``top_apb_*`` tests drive the APB cycle by
cycle and are listed below.

========================= ==========================================================
Test                      Steps
========================= ==========================================================
``top_apb_ready``         400 random reads, accepted and refused writes, unmapped
                          accesses and reads of a WO register, back to back or with
                          up to three idle cycles, each with its outcome
``top_apb_outcome``       each kind of outcome after one of another kind, back to
                          back and with one idle cycle, with ``prdata`` and
                          ``pslverr`` sampled in the middle and at the end of the
                          ready cycle
``top_apb_back_to_back``  113 accesses, each setup phase in the cycle after the
                          ready cycle before it, reads seeing the write just before
                          and refused writes leaving their registers unchanged
``top_apb_reset_held``    an access cut by a core reset in its setup, access or
                          ready cycle and held through the reset, with its access
                          cycle in the first cycle after the release, that of the
                          slot 0 strobe, and its ready cycle in the second
``top_apb_reset_first``   the setup phase in the first cycle after the release,
                          where ``bready`` rises, and RXTIME_LO read in slots 0
                          and 1
``top_apb_rxtime``        RXTIME_LO with its access cycle in every phase of a slot,
                          against the slot strobes counted from the rise of
                          ``bready``
``top_apb_write_effect``  ``irq`` two cycles after the access cycle of an
                          IRQ_ENABLE write and three after an IRQ_STATUS clear,
                          and CYCLE_COUNT after COUNT_CLEAR
========================= ==========================================================

1.4 Common rules
----------------

Every test has a cycle budget in its list, which the testbench watchdog
enforces. Every run uses a fixed seed, random initial state
(``+verilator+rand+reset+2``) and the bound checkers in
``rtl/*/mnm_*_chk.sv`` and ``rtl/checkers/``, with assertions on. A test
passes only if the simulation prints exactly one pass line for its name and
reports no error or failed assertion. A test that fails and cannot be fixed
at once stays in its list marked ``known`` with its reason.

The sleep rules below are checked by bound checkers that see only the
ports of their unit, so every test that builds the unit runs them.

============================ ================= ==============================================
Checker                      Unit              Rule (section of the specification)
============================ ================= ==============================================
``mnm_pwr_duty_chk``         ``mnm_pwr``       a sleep leaves AWAKE only after SLEEP_REQ or at
                                               the end of a wake period, and the duty cycle
                                               starts it at the first slot strobe at or after
                                               Tw (9.5.5)
``mnm_loop_status_chk``      ``mnm_loop``      ``loop_status`` changes only in the cycle after
                                               a mask strobe and holds the values of each
                                               channel's last result taken at block k_e + D,
                                               or at the first block after a sleep (7.7.1,
                                               9.8.2)
``mnm_loop_post_sync_chk``   ``mnm_loop_post`` ``post_tbase_sync`` changes only in the cycle
                                               after a mask strobe (7.8, 9.8.2)
============================ ================= ==============================================

1.5 Long runs, mutants and formal proofs
----------------------------------------

The figures that need hundreds of millions of cycles run outside CI. The
long runs are listed below.

===================== ==========================================================
Make target           Contents
===================== ==========================================================
``make test-long``    cold-search budget, acquisition into tracking, GPS bits and
                      a second of bit-period intervals on the tracking path,
                      hardware-loop proof, phase continuity across three
                      sleeps
``make accuracy``     carrier and code error of the RTL loop against the
                      floating-point loop
``make detection``    detection rate, false alarms and cycles of each mode of
                      the acquisition units, and with ``make detection-model``
                      the false alarms of the default search space in the
                      fixed-point model
``make thresholds``   false alarms of the reset thresholds on noise and the
                      model's detection rates before and after, in the model
===================== ==========================================================

``make mutants`` applies each row of ``dv/mutants/table.tsv`` (one-line
faults drawn by ``dv/mutants/draw.sh`` and rows added by hand) to a copy of
the tree and runs the test named in the row, which must fail. A row marked
equivalent instead runs its SymbiYosys miter in ``dv/mutants/equiv/``,
which starts the original and the mutated module in reset on the same
inputs and must prove their outputs equal. The table and its last run
are given in Section 7.

``make formal`` runs the SymbiYosys proofs of ``dv/formal/proofs.list``,
which are described with their environments and limits in Section 6.

1.6 Two-step sweeps
-------------------

The ``acqjob_sweep_*`` tests step one satellite per job across the coarse
grid of a two-step search over 41 bins of 500 Hz with a 2046-sample dwell.
Several skies share a test, and each is loaded into the snapshot by
backdoor once the jobs of the sky before it have ended. Every descriptor,
drain entry and ACQ record is compared with the model, and the first peak
of every job must also lie within one bin of JOB_STEP and two half chips of
its satellite in the sky. Each step is a quarter of a coarse bin at the
factor named. At 50 dB-Hz some jobs near a factor-8 border first pass at a
lower factor. The C/N0 of the weak satellites was chosen with the model on
the named seeds, and the job command fails when the first passing coarse
test of a job is not at the factor that its case names. The tests are
listed below.

========================== ===========================================================
Test                       Satellites
========================== ===========================================================
``acqjob_sweep_56_up``     56 dB-Hz, 0 to 10 kHz in steps of 1 kHz, a quarter of a
                           factor-8 bin, so every centre and border of that grid
``acqjob_sweep_56_down``   56 dB-Hz, -1 to -10 kHz in steps of 1 kHz
``acqjob_sweep_50_up``     50 dB-Hz, 0 to 10 kHz in steps of 1 kHz
``acqjob_sweep_50_down``   50 dB-Hz, -1 to -10 kHz in steps of 1 kHz
``acqjob_sweep_f6``        first passing at factor 6, -750 Hz to 3 kHz in steps of
                           750 Hz
``acqjob_sweep_f4``        first passing at factor 4, -1 to 1.5 kHz in steps of
                           500 Hz
``acqjob_sweep_f2_lower``  first passing at factor 2, -1 kHz to -250 Hz in steps of
                           250 Hz
``acqjob_sweep_f2_upper``  first passing at factor 2, 0 to 500 Hz in steps of 250 Hz
========================== ===========================================================

1.7 Job order, abort and flush
------------------------------

The ``acqorder_*`` tests run ``tb_acq_job`` with ``+order``. The bench
drives both job sources of ``mnm_acqctl``: host pushes, and reacquisition
jobs as one-cycle offers on the loop unit's port, repeated every eight
cycles until the queue takes one. The model's ``order`` command orders the
jobs of a case by Sections 8.2 and 8.10 and gives the record of every job
on the snapshot that it names. The bench loads the samples of each snapshot
number when that capture starts, so a job that searches another
snapshot's samples gives other energies. Every round of a case starts from
a core reset, and its captures set SNAP_CTRL.RETAIN, so a snapshot stays
valid between jobs.

The records are compared in the order in which they leave the unit. The
fields compared depend on how the job ended:

==================================== ==========================================
Job                                  Fields compared
==================================== ==========================================
searched                             every field but the cycle count
aborted while running (exhaustive)   status, tag, snapshot, STEP, FACTOR and
                                     SEGMENTS
flushed from the queue               every field, with the cycle count 0
flushed after it was taken for the   every field but the cycle count
next search
==================================== ==========================================

From the cycle in which a flush acts until its last flushed job has
ended, the bench compares QUEUE_LEVEL on the unit's status port with the
flushed jobs still without a record plus the jobs taken since the flush,
in every cycle. Each record of a flushed job, including one taken for the
next search, must therefore free exactly one place, in the first cycle in
which it is valid at the record port. A push counts from the cycle after
its strobe. The model's ``order`` command gives the number of places that
each flush holds, and ``make model`` steps a flush record by record: a
push is refused while the queue is still full of flushed jobs and taken
after the first flushed record, and reacquisition jobs are refused until
the last flushed job has ended.

A flush acts before the running job has offered its last pass, so no job
has been taken for the next search. A late flush is the exception. The
bench then waits until every pass of the round up to the last pass of the
running job has been offered, and the model takes the job that Section 8.3
names. A push that the model can order only while a job of the current
snapshot is unfinished fails the test if that job has already ended.

The unit strobes of ACQ_ABORT are high in the cycle after the register
write, so FLUSH acts in the cycle after the strobe. A host push around a
flush is placed at least two cycles from the strobe, because two APB
writes are at least two cycles apart. A reacquisition offer in the strobe
cycle or the cycle after it must be refused, and so must an offer two
cycles after the strobe when at least two jobs are flushed. A later offer
may be taken only once the record of the last flushed job is valid at the
record port. An offer before the strobe must be taken. Where the model has eight jobs queued at
a flush, the bench checks that the queue reports itself full. The tests
are listed below.

========================== ===========================================================
Test                       Steps
========================== ===========================================================
``acqorder_flush_stale``   ACQ_ABORT with FLUSH while an exhaustive host job runs, a
                           host job of the current snapshot and two
                           reacquisition jobs wait, with a host job of FRESH = 0
                           pushed 6, 4, 3 or 2 cycles before the flush or 2, 3, 4,
                           5, 6, 8 or 12 cycles after it, then host jobs of both
                           kinds and a reacquisition job
``acqorder_flush_fresh``   the same with a host job of FRESH = 1 at each offset
``acqorder_flush_order``   a flush of a host job that has passed a waiting
                           reacquisition job, a flush without ABORT with a
                           reacquisition offer one cycle after the strobe, and a
                           flush without ABORT with a host push 3 cycles before it
                           or 2, 3 or 8 cycles after it
``acqorder_flush_taken``   late flushes with and without ABORT of a host job taken
                           for the next search, also one that has passed a
                           reacquisition job, and a late flush without ABORT of a
                           head with FRESH = 1, which is not taken
``acqorder_flush_full``    ACQ_ABORT with FLUSH, with and without ABORT, while a job
                           runs and eight jobs of both sources are queued, then host
                           pushes that wait for room and, with ABORT, a
                           reacquisition offer two cycles after the strobe
``acqorder_flush_offer``   a reacquisition offer 3 or 1 cycles before ACQ_ABORT with
                           FLUSH, in its strobe cycle or 1, 2 or 5 cycles after it,
                           then jobs of both sources
``acqorder_stamp_wrap``    a reacquisition job passed by 15, 16, 17 and 24 host jobs
                           of the current snapshot, then a second reacquisition job,
                           a fresh host job and a host job of FRESH = 0 naming it
``acqorder_capture_start`` a host job pushed once a reacquisition capture has
                           started, an abort during that capture, ACQ_ABORT with
                           FLUSH while no job runs, and a flush of a fresh host job
                           whose capture has started
``acqorder_interleave``    three host captures between jobs of both sources, fresh
                           host jobs and host jobs of FRESH = 0 naming the newest
                           snapshot
========================== ===========================================================

1.8 Checks by test group
------------------------

The tests compare the following with the model, bit for bit unless a
tolerance is named:

* the decimated streams, on 1- and 2-bit skies, with mixing, blanking, a
  sample gap and a front-end reset (``top_fe_*``);
* every drain entry of the correlator, for 1 ms and 10 ms segments,
  noncoherent sums, back-to-back passes and jobs, the 2045-to-0 wrap, a
  bin border, a bit transition and abort (``acqcorr_*``), and every ACQ
  record of a four-satellite snapshot (``top_acq_search``), with an FFT
  correlation checking each surface;
* every dump and block report of the engines for 1, 8 and 24 channels,
  commits of each kind, the latch split and loop updates (``trkeng_*``),
  and every DUMP, DISC, MEAS_HDR and MEAS record of a 24-channel sky
  (``top_trk_meas24``);
* every pass descriptor, drain entry and ACQ record of two-step and fold
  jobs on the acquisition control and correlator with the snapshot loaded
  by backdoor: coarse-bin borders at every factor, the 2045-to-0 wrap in
  the fine and resolution windows, a bit edge in a 10 ms dwell, aborts in
  every step and checkpoint spacings up to the last segment, with an
  assertion that the drain takes one lane per cycle (``acqjob_*``,
  ``acqcorr_fold``), and a two-step and a fold job from APB to the ACQ
  records in memory (``top_acq_modes``);
* the engines, code generators and the loop unit with the hardware loops
  closed, against the model's closed-loop run: every dump, every loop
  update and the block at which it is merged, the NCO state at each
  update's target block, the loop status of all 24 channels in every
  block, and every DUMP, DISC, BITS and EVENT record and reacquisition
  offer, for pull-in from an FLL start, the FLL-to-PLL handover, a bit
  edge inside the integration, bit sync and bits on GPS and SBAS skies,
  a second of 20 ms intervals at the reset loop registers with phase lock
  and the carrier phase within 0.1 cycle of the truth, in the RTL and in
  the floating-point loop (``trk_path_bit_update``),
  24 epochs in one block, loss of lock with its reacquisition job, a
  channel reprogrammed with its dump in flight, a move between the loop
  modes, and DISABLE commits written before and after the dump that
  declares loss of lock or completes a BITS record (``trk_path_*``), and
  every MEAS record with its lock fields on the 24-channel sky with twelve
  hardware-loop channels (``top_trk_meas24``);
* the whole block with the hardware loops closed and no host loop, against
  the model's closed-loop run on the same samples and commits: every dump
  on the engine-to-loop interface, every loop update and the block it
  arrived in, every MEAS, BITS and LOSS_LOCK record and every
  reacquisition offer. A testbench monitor logs the dumps, because a
  hardware-loop channel writes no DUMP record, and checks that each comes
  once and in epoch order;
* every loop update, lock flag and C/N0 value of ``mnm_loop`` against an
  independent implementation of the loop equations in the bench, with the
  reset coefficients and with random ones, bit-period intervals of GPS and
  SBAS channels with bit sync lost and found, the loop status and update
  deadline with 24 epochs in one block and the idle level at a fixed stop
  before and after the partial records (``tb_loop``), and the status of
  channels left out of a propagation, taken at the first block after a
  sleep 200 blocks past its target (``tb_loop_sleep_gap``);
* registers, every refusal, ring wrap, full and error handling, AXI
  stalls, interrupt coalescing and each reset alone in mid-traffic
  (``top_ring_*``, ``top_axi_*``, ``top_irq_*``, ``top_reset_*``), all with
  and without random AXI backpressure, and an error response on each of
  four outstanding bursts in turn and a BASE or SIZE write with four
  bursts outstanding, with the responses released one at a time, WPTR,
  DROPS, SEQ and the records written from WPTR after the resume checked at
  each step (``top_axi_error_lost``);
* PPS, timemark, power handshakes under random acknowledge delays and
  calibration (``top_pps``, ``top_timemark``, ``top_pwr_*``);
* sleep and wake against the model's run through the same sleeps
  (``top_sleep_*``): t1, the resume block and WAKE_T1 from the noted time,
  the elapsed ticks and the calibration, every propagation request, answer
  and wide report, every dump that the engines deliver, and every
  MEAS_HDR, MEAS, SKIPPED, DUMP, DISC, LOSS_LOCK and BITS record, with the
  sky file slot after each wake found from the tracking samples of block
  R (Section 1.10).

The hardware-loop tests of the whole block are these. Four satellites
with GPS bits are acquired by exhaustive jobs, programmed from the ACQ
records and tracked for 1.2 s, with the lock flags, C/N0, code, frequency
and carrier phase checked against the truth and every bit of the BITS
records against the sky's navigation bits (``top_trk_hwloop4``). One of
four satellites ends in mid-sky, and its channel declares loss of lock
with the interrupt and a reacquisition job whose ACQ record on the fresh
capture equals the search model's, while the others keep lock
(``top_loss_lock``). In the same sky with nine host jobs on a snapshot
retained since the start holding the queue full, the first three offers
are refused and counted in REACQ_REFUSED while the job stays pending, and
after an abort lets the host jobs drain, the fourth offer is taken and
its job ends in its ACQ record, every host job's record equalling the
search model's (``top_reacq_refused``). Two SBAS channels find the 2 ms
symbol edges, and the symbols of two consecutive BITS records per channel
equal the sky's, each record starting at the bit and symbol after the
last of the one before (``top_sbas_bits``). Two channels on an absent PRN
declare loss of lock at their first dump and are disabled in the next
block, one with its commit cycle after the latest handling of that dump,
so its EVENT record and LOST_STATUS bit are kept, and one before the dump
can leave the engines, so neither is made. A third channel is then enabled
and disabled until its DISABLE has had its commit cycle at every offset of
a block, and CH_COMMIT_BLOCK must give a block that the commit cycle allows
(``top_disable_sweep``).

The sleep tests also cover sleep requested with AXI responses outstanding
and W beats waiting, with a search and a capture running, a front-end gap
at wake, epochs, pulses and a lost timemark inside a sleep, a wake request
during entry and a core reset while the clock is stopped followed by an
access in the first cycle after it. FULL, RATE and DISABLE commits written
in entry, after the note and after the set stay pending through the sleep
and take effect at block R (``top_sleep_commits_entry``,
``top_sleep_commits_asleep``). An AON reset while the clock is stopped
ends the sleep with t1 = t0 and TIME_UNKNOWN set before a normal sleep
(``top_sleep_aon_reset``), and a timemark after t1 that finds four EVENT
records waiting is lost and flagged in the next one
(``top_sleep_tmark``). Eleven sleeps of 4 to 10 ticks with no channel
enabled end with a propagation that has nothing to do, so RESUME can come
before the slot strobe that carries t1. The SoC model holds each restart
of ``core_clk`` back by 0 to 4 core cycles, chosen so that the set falls
in every phase of the slot divider, most often in the last cycle before
a slot strobe. Receiver time and SLEEP_STATUS are read every six cycles
from the request to the return to AWAKE, except while the clock can
stop, and are checked against t0 of the SKIPPED record and t1 from the
model, together with WAKE_T1, SLEEP_RESUME, SLEEP_ELAPSED and the slot
strobe of t1 (``top_sleep_fast_wake``). The PPS move at wake against
PPS_PERIOD and PPS_CTRL writes around the ``set`` strobe is tested as
given in Section 1.16.

AON resets are placed at 21 points of a sleep with no channel enabled, one
per sleep of 8 ticks, after an ordinary sleep and before another. The
points are: before the request, the first cycle of ACQ_STOP and one tick
later, the first cycle of DRAIN (``top_sleep_aon_entry``), late in DRAIN
(``top_sleep_aon_drain_late``), through the end of DRAIN
(``top_sleep_aon_drain_end``), 4, 2 and 1 cycles before the note cycle
that the lag below predicts, in it and 1 and 3 cycles after it
(``top_sleep_aon_note_early4`` to ``top_sleep_aon_note_late3``), one tick
into ASLEEP, the fall of ``core_clk_req``, with the clock stopped, 4
cycles after the restart, in WAKE_TIME (``top_sleep_aon_asleep``), after
the set, in PROPAGATE, at the start of RESUME and one tick into it
(``top_sleep_aon_wake``). The points are split over tests because a failed
assertion stops the simulation. DRAIN is held past the arm handshake by
the ACQ power acknowledge, which the SoC model keeps high until it is
released at a falling ``aon_clk`` edge, so the note follows the next
rising edge by a lag measured at the first sleep. At 4 cycles before the
note cycle the tick step has not yet reached the core, so the note follows
the release of the reset. A reset after the handshake and before the set
must end the sleep with E = 0, t1 = t0 and TIME_UNKNOWN. One before the
request or in the first cycle of ACQ_STOP, and one after the set, must
leave the elapsed ticks kept, and one that can meet the handshake may give
either outcome. Every sleep checks SLEEP_COUNT, the WAKE cause,
SLEEP_ELAPSED against the ``aon_clk`` edges from the note to the set,
WAKE_T1 and the ``set`` strobe against t0 and the elapsed slots of Section
9.5.4, SLEEP_RESUME and the ``start`` strobe, the SKIPPED record, one jump
of receiver time to t1 in the slot strobe that follows the set, receiver
time against simulated time after it, and FE_OVERFLOWS, with ``fe_clk``
running through the sleep. Throughout each test ``core_clk_req`` must be
high under the AON reset, and the clock may stop and restart only with
``pwr_fe_disable`` high and ``fe_enable`` low. Five of the points with
three channels tracked (``top_sleep_aon_track``) and the late DRAIN point
with them (``top_sleep_aon_track_drain``) are also compared with the
model.

1.9 Test runner
---------------

``.ci/run`` installs ccache and the Python packages it needs, keeps the
compiler cache in ``build/ccache`` and the packages in ``build/venv``, and
runs ``make ci``. The runner ``dv/run_tests.py`` compiles Verilator's C++
through ccache when it is installed, with ``-O2`` for both the generated
model and Verilator's runtime library. It builds half of ``JOBS`` benches
at a time, starting with the bench whose tests take longest, and hands out
``JOBS`` slots through a GNU make jobserver. The make of each bench runs
one compiler job of its own and takes slots for more, and each simulation
holds one, so the compilers share the cores with the simulations that
have started. While benches are still being built, simulations take at
most half of the slots, so that the largest bench does not compile one
file at a time. Each bench's tests start as soon as it is built, longest
first. Every bench runs on one thread, and the runner limits NumPy in the
model scripts that a test starts to one thread as well.

The top-level bench keeps its bus, ring and check tasks and the ring poll
in class methods, because Verilator inlines every module task at each
call and the tests then compiled into one coroutine that took the C++
compiler most of half an hour.

``make mutants`` applies each row to its own copy of the tree, one row per
core or ``JOBS`` rows at a time. A row marked equivalent runs its
SymbiYosys comparison of the original and the mutated module instead of a
test, and a failed or undecided comparison counts as a survivor. The
copies share the compiler cache of the main build, so a row recompiles
only the generated files that its changed line touches.

``make ci`` runs lint, elaboration, the model checks and the proofs beside
the coverage builds and tests, and starts the mutant rows once the tests
are done. The tests of ``make ci`` run once, on benches built with
Verilator's line and cover-point counters, and the mutant rows are built
the same way so that they share the compiler cache. ``make formal`` runs
the proofs of ``dv/formal/proofs.list`` four at a time and fails on a
failed, errored or undecided proof or a missing tool.

1.10 Limits of the tests
------------------------

The known weaknesses of the tests are given below. Each also
has a line in the known issues of the README.

After each wake, the sleep tests find the sky-file slot that block R
holds by matching its tracking samples against the file near the slot
written at the receiver time jump, because the refill phase of the sample
FIFO is not visible at the pins. A gap driven at wake is placed the same
way. The model predicts everything after block R from that slot.

The path of ``mnm_tbase`` for a wake before the note cannot be reached
with the power unit's sequence, in which a wake request during entry
gives the shortest sleep. It is kept and tested in ``tb_tbase_sleep``.

The count table of ``mnm_tbase`` has no reset and is cleared by a
24-cycle sweep after reset, so a propagation report in those cycles would
be lost. A checker asserts that none comes.

``tb_loop`` and the two-step references in ``tb_acqctl`` were written with
the RTL, so they are not independent. The independent checks of the same
logic are ``trk_path_*`` and ``acqjob_*``. ``tb_acqctl_abort_end``
measures a job's end cycle on the design, but only to aim its stimulus.

The DISABLE tests (``trk_path_disable_*``, ``top_disable_sweep``,
``top_sleep_commits_entry``) place each commit cycle against the dumps of
its channel by the bounds of Sections 6.1 and 7.12 of the specification,
and where a dump is left open they accept either outcome if every compared
value follows the same one (Section 1.11). The model still accepts a FULL
commit in the bit and lock stage before every dump of the block before
its block of effect, where the specification puts the acceptance at the
commit cycle. The two differ only for a dump of the old generation handled
between the start of processing of that block and the commit cycle, which
then offers no reacquisition job in the model, and no test makes such a
dump. ``top_disable_sweep`` aims its DISABLE writes by the CH_COMMIT
timing that it measures on the APB, and its first two DISABLE commits at
the first dump of their channel computed from the FULL program in the
testbench. For a DISABLE written in sleep entry the testbench does not log
whether entry step 2 had ended at the write, so the check also accepts the
DISABLE before the channel's partial BITS record when that record was made
before the write.

The job-order tests of ``tb_acq_job`` (``acqorder_*``) mask the cycle count
of a flushed job that was taken for the next search, and place a flush
late in a job by counting pass handshakes.
A host push and a reacquisition offer in the same cycle around a flush are
driven by the intake bench (``acq_intake``) only. That bench reads two
internal signals of the intake to aim its stimulus.

A host job with FRESH = 0 pushed after a flush has ended can find the
current snapshot already released and is then rejected, as Section 8.2 of
the specification allows. Software that pushes such jobs after a flush
must hold the snapshot with SNAP_CTRL.RETAIN.

``top_records_lost`` loses timemarks outside a sleep only because EVENT
records wait while 24 channels report a 1 ms epoch, and the specification
gives that wait only as the 1,200-cycle spacing it advises. The test fails
if no timemark of its three bursts is lost, so a design that writes an
epoch's records sooner would fail it without breaking the specification.
It lost 60 of 961 timemarks in ``make test TESTS=top_records_lost``.

``top_sbas_bits`` compares the GEN field of its BITS records with the
generation of the channel's dumps and MEAS records, not with the value
counted from reset that Section 6.5 of the specification gives.

The cycle in which the snapshot unit stores a sample is not seen at the
pins, and the specification does not give its delay after the sample path.
``top_snap_abort_start`` therefore accepts either outcome of a capture
abort near sample 0 (Section 1.12). The capture-abort tests do not check
the 64-cycle limit on the aborted job's record, because records reach
memory through the host FIFO and the AXI port. They do not drive an abort
against the last sample of a capture, CAPTURE together with ABORT in one
write, an abort with a job taken for the next search, or an abort in the
cycle in which the running job ends.

No measurement test sets MEAS_EN in PROPAGATE or RESUME so that its
first epoch falls before the resume block, because receiver time at the
set cannot be chosen from the pins. The latch block of such an epoch is
never processed, and Section 9.7.3 of the specification leaves it to the
three-block rule of Section 5.2 without saying so. The tests accept
either outcome for it, and none of their runs made one.

The PPS tests of Section 1.16 place a write before the ``set`` strobe only
by aiming it from the tick step before it, so the strobe cycle and the
cycle after it, the last whose PPS_PERIOD write the move takes, are hit
only where a write lands. No top-level test clears PPS_CTRL.EN in the
cycle in which the move ends, which ``tb_tbase_pps_wake_enable`` does on
the unit. The other sleep tests predict
the pulses of a PPS_PERIOD that no write changes across their sleeps.

1.11 DISABLE against a dump in flight
-------------------------------------

Section 7.12 of the specification accepts a DISABLE in the bit and lock
stage in its commit cycle, the cycle after the access cycle of the
CH_COMMIT write. A dump that leaves the engines in the commit cycle or
later is ignored, one that the stage has handled before it at the latest
times of Section 7.12 is handled, and any other is handled in full or
ignored in full. The model places every DISABLE whose commit cycle is known
against the dumps of its channel with these bounds (Section 6 of
``dv/tb/trk_path/README.rst``). The assertion ``a_report_time`` of
``mnm_trkeng_chk`` checks the window of Section 6.1 at every block report
in every test that contains the engines, and the stage bound was derived
from the RTL of ``mnm_loop`` and ``mnm_loop_post`` without an assertion.
Where dumps are open, it gives every
consistent outcome, in which the open dumps are handled up to one instant
and ignored after it. A run passes when one outcome matches every compared
value, so the open dump's own records, the loop state after it and every
later record that depends on it must follow the same outcome. In the sweep
tests each DISABLE has a generation of its own, and the outcome is chosen
per generation. A dump whose outcome is fixed is compared against that
outcome alone.

The tests that issue a DISABLE of an enabled channel are listed below.

=============================== ========================================= ==============================
Test                            DISABLE written                           Outcome open for
=============================== ========================================= ==============================
``trk_path_disable_hw``         against the dump that declares loss of    dumps whose commit cycle falls
                                lock, in its own block, one block after   between their latest leaving
                                it (offsets 200 and 9), two blocks after  and their latest handling
                                it (random offset) and ten and eleven
                                blocks after it
``trk_path_disable_host``       against the dump that completes a BITS    the same
                                record, in its own block and one block
                                after it (offsets 210 and 9)
``trk_path_disable_open_hw``    one block after the loss-of-lock dump at  all but the write past the
                                offsets 9 and 255, two blocks after it    window
                                at the last offset of its window and at
                                the first offset past it
``trk_path_disable_open_host``  one block after the BITS dump at offset   all but the write past the
                                9, two blocks after it at the last offset window
                                of its window and at the first past it
``trk_path_disable_sweep_0``    one block after the loss-of-lock dump,    the middle offsets, and the
to ``_3``                       with the commit cycle at every offset of  block of effect at offsets 0
                                a block across the four tests             to 3 and 1276 to 1279
``top_disable_sweep``           one block after the loss-of-lock dump at  the block of effect at offsets
                                offsets 1200 (handled) and 30 (ignored),  0 to 3 and 1276 to 1279
                                then every offset of a block with no
                                dump in flight
``top_sleep_commits_entry``     in sleep entry, after the stop block is   a dump of its channel still
                                fixed                                     in the loop, and its partial
                                                                          BITS record
``top_sleep_commits_asleep``    after the note                            none
``top_pslverr``,                within six blocks of the channel's FULL   none
``top_refusal_limits``          commit
=============================== ========================================= ==============================

In the sweep tests the RTL handled some open dumps and ignored others, so
both outcomes of an open dump are reached.

A write after the note comes after entry step 2, which finishes every dump
made before the stop block and makes the partial records. The first epoch
after a FULL commit gives no dump and the next comes at least 63 blocks
later, so a DISABLE within six blocks of the FULL commit finds no dump of
its channel.

1.12 Capture abort
------------------

The capture-abort tests run on ``tb_top`` and write ACQ_ABORT with
CAPTURE = 1. The first access after each abort reads ACQ_STATUS, then
SNAP_T0 is read, and both must hold the entries of Section 8.10.1 of the
specification for a dropped or a stopped capture. The EVENT CAPTURE
records in the ring must be exactly those of the captures that started,
and a capture requested after an aborted one must take the number after
it. The ACQ record of a job on the aborted snapshot must be rejected, with
only the status, tag and snapshot number set. The running job's record
must be aborted with STEP, FACTOR and SEGMENTS at 0, and every searched
job's record must equal the model's on the snapshot it names. The SNAP
power request is watched on the pins. It may fall only after its
acknowledge, and with RETAIN = 0 the bench waits 1,000 cycles for it.

The tests are listed below.

============================ ============================================================
Test                         Steps
============================ ============================================================
``top_snap_abort_wait``      an abort with no capture, then timed captures 4 ms ahead
                             dropped with SNAP power on, while the power-up is under way
                             and with RETAIN, a job of FRESH = 0 that names the last of
                             them and is rejected, and nothing started after the capture
                             time
``top_snap_abort_running``   a capture stopped 4 ms in while a 41-bin job searches it, a
                             job of FRESH = 0 waits on it, and a fresh job and a job on
                             the fresh snapshot wait behind them
``top_snap_abort_flush``     the jobs of ``top_snap_abort_running`` ended by one write
                             with CAPTURE and FLUSH 2 ms into the capture, a capture in
                             the next access refused, and the flushed fresh job's number
                             given to the next capture
``top_snap_abort_start``     the action cycle placed from 4 cycles before to 6 cycles
                             after the cycle in which sample 0 of a timed capture leaves
                             the sample path
``top_snap_abort_sleep``     a sleep requested with a timed capture 50 ms ahead and a job
                             on it, then one requested with a capture running, which an
                             ACQ_ABORT write stops in ACQ_STOP
``top_snap_abort_recapture`` a capture now written in the first access after the abort,
                             once after a dropped capture and run to its end, once after
                             a stopped one, each searched by two jobs
============================ ============================================================

In ``top_snap_abort_start`` the cycle of sample 0 is predicted one sample
period (40 cycles) after the sample before it leaves the sample path, and
the prediction is checked afterwards. The bench reads the sample-path
output inside ``mnm_top`` for this, as the acquisition tests do for their
snapshot samples. Sample 0 may be stored in any later
cycle, so each point may drop or stop the capture. The outcome must change
once across the points, from dropped to stopped, and the test prints the
first point that stops it.

1.13 Requests at the job queue
------------------------------

The collision tests run on ``tb_top`` and place two requests on the job
queue in one cycle or in adjacent APB accesses, which are three cycles
apart. Each expected outcome is taken from Sections 7.11, 8.2, 8.10,
8.10.1, 9.5 and 11 of the specification: ``pslverr`` of each write,
ACQ_STATUS, SNAP_T0, the REACQ counts and REACQ_PENDING, and the ACQ and
EVENT records in the ring, in ring order. A job that is flushed or
rejected while queued must have a record with only its status, tag and
snapshot number set, and every searched job's record must equal the
model's.

The reacquisition tests commit one hardware-loop channel with REACQ_EN
on receiver noise. LOSS_CFG.COUNT is 1 and CN0_MIN 0xFFFF,
LOOP_CTRL.CN0_LOG is 0, so that every dump completes a C/N0 window, and
both CLOCK_THR thresholds are 0xFFF. Every dump is then bad, and the
channel is declared lost at its first dump. Its code rate of 0x3FF00000
puts an epoch in every 64th block, and DLL_K1 and CODE_AID at 0 keep
that rate, so a pending job is offered every 81,920 cycles. The
bench holds seven host jobs and a running one, so that each offer is
refused, learns the period from two offers, and aims the next request
from the last offer. It reads the offer (``post_acq_job``,
``acq_post_job_ready``) and the push strobe (``host_acq_push``) inside
``mnm_top``, because Section 7.11 places the host push against the offer
by their cycles at the intake. The offset that was reached is measured
from them and decides the expected outcome, and each test requires the
offsets it names to have been reached. A new generation is committed
whenever no job is left pending.

The tests are listed below.

============================== ==========================================================
Test                           Steps
============================== ==========================================================
``top_collide_capture_push``   a capture in the access after a capture, after a push of a
                               job with FRESH = 1, and after a push that follows a
                               capture, each refused with SNAP_CTRL unchanged, and the
                               two pushed jobs searched on the snapshots they name
``top_collide_flush``          two pushes in the accesses after the one that fills the
                               queue, pushes from the access after ACQ_ABORT with ABORT
                               and FLUSH refused until a flushed job has ended, a job
                               pushed in the accesses before and after such a flush, and
                               a push in the access after a flush without ABORT
``top_collide_capture_abort``  a job of FRESH = 0 pushed 3 to 80 cycles before a capture
                               abort of a timed capture, with ACQ_KEEP 0 and 1, with a
                               capture or a second push in the next access, and a job of
                               FRESH = 1 pushed 3 to 128 cycles before a capture abort
``top_collide_sleep``          SLEEP_STATUS, JOB_PUSH and a capture in the accesses
                               after SLEEP_REQ, then a push and a capture each in the
                               access before SLEEP_REQ
``top_collide_reacq_push``     the push strobe from 2 cycles before to 2 cycles after an
                               offer with six jobs queued, and in the offer cycle with
                               five queued
``top_collide_reacq_flush``    the offer from 1 cycle before to 2 cycles after the access
                               cycle of ACQ_ABORT with ABORT and FLUSH, and in and 1 cycle
                               after that of a flush alone
``top_collide_reacq_capture``  the offer from 2 cycles before to 3 cycles after the
                               access cycle of a SNAP_CTRL capture, with nothing queued
============================== ==========================================================

In ``top_collide_reacq_capture`` a capture whose access cycle is the
cycle of an offer that the queue takes must be refused, and the job must
be queued, counted in REACQ_PUSHED and end in an ACQ record on the
snapshot after the host one. The access cycle is taken as the first
cycle of the access phase, so the test does not depend on the number of
wait states.

In ``top_collide_capture_abort`` a capture in the first access after a
capture abort must be refused exactly when the job that the abort found
is still queued or running in the access cycle of the capture (Sections
8.10.1 and 10.2). The testbench takes that job state from the status port
of ``mnm_acqctl`` (BUSY and QUEUE_LEVEL, as ACQ_STATUS reads them),
sampled by the write monitor in the access cycle, and not from the
refusal. CAPTURING must be 0 in that cycle. An accepted capture is
withdrawn by a capture abort in the next access, and SNAP_ID and the
EVENT CAPTURE records must then show whether it had started. At every
lead of the sweep the job runs in the action cycle, ends aborted and is
no longer running by the access cycle of the capture, so all eight
captures are accepted and the refusal is not reached.

The specification does not give the cycle in which a pushed job starts
or requests its capture. ``top_collide_capture_abort`` therefore accepts
either end of a job of FRESH = 0 (aborted while it runs, rejected while
it waits) and each end of a job of FRESH = 1 (run, capture dropped,
capture stopped), but the outcome may move only in that order as the
push moves earlier. In ``top_collide_sleep`` the capture before
SLEEP_REQ must find ``snap_pwr_ack`` low in the access cycle of
SLEEP_REQ, so it still waits when entry starts.

1.14 MEAS_EN cleared around epochs
----------------------------------

The clear tests run on ``tb_top`` with three or four hardware-loop
channels and measurement epochs every millisecond. Each writes MEAS_CTRL
with MEAS_EN = 0 at a chosen access cycle against one epoch and sets
MEAS_EN again 300 cycles later. The bench finds the slot 0 strobe from
RXTIME_LO reads in every phase of a slot (Section 5.1 of the
specification), places each write on its target access cycle and logs
every MEAS_CTRL write with that cycle.

The model gives each epoch one outcome from the logged writes and the
schedule of its latch block, by Sections 5.2 and 6.1. The last report of
a block in which the busier engine has *K* channels comes 64 *K* + 2 to
64 *K* + 106 cycles after the strobe of the block's last slot. A clear up
to two cycles before that window cancels the epoch, and one from two
cycles after it leaves the epoch written. The two cycles cover a report
and a write that meet inside ``mnm_tbase``. Between these bounds the
epoch is open, and it must then be written whole or not at all. A clear
whose access cycle follows the epoch's MEAS_HDR offered on W, with W held
off, must leave the epoch written. A set arms again the epochs 512 slots
after it, even one that a clear had cancelled. Every written epoch is
compared record by record with the model, which numbers the written
epochs alone, and four blocks after each latch block MEAS_COUNT must equal
the number of MEAS_HDR records in the ring.

The tests are listed below, with each clear given in cycles from the
strobe of the latch block's last slot unless stated.

======================== ======== ===============================================
Test                     Channels Clears, one epoch each
======================== ======== ===============================================
``top_meas_clear_latch`` 3        38, 12 and 60 (cancelled), then one epoch
                                  without a clear
``top_meas_clear_early`` 4        600 cycles before the strobe of the epoch
                                  slot, -40 (after the epoch slot) and 100
                                  (cancelled), then one epoch without a clear
``top_meas_clear_late``  4        128 (cancelled), 180 (open), after the
                                  MEAS_HDR is offered (written) and again at
                                  4480, past the three-block limit, which
                                  cancels the next epoch until the set arms it
                                  again, and 236 (written)
======================== ======== ===============================================

1.15 Measurement epochs across sleep
------------------------------------

The tests of this section run on ``tb_top`` with four hardware-loop
channels, a measurement period of 1 ms and sleeps of 8 to 45 ticks. Each
places a sleep request or a MEAS_CTRL write by receiver time against the
latch block of an epoch, by a state read from SLEEP_STATUS, or by the tick
step that comes one ``aon_clk`` period before the set. The testbench logs
every MEAS_CTRL access with its ``pslverr`` and the receiver time of the
cycle after its access cycle, and ``meas_sleep_case.py`` derives the
expected epochs from that log and the logged sleeps by Sections 5.2, 9.4
and 9.7.3 of the specification. The first epoch of a write that sets
MEAS_EN is the first multiple of the period at least 512 slots after that
receiver time, and for a write after the set strobe not before block R.
An epoch whose latch block is before the stop block is
completed in entry. One at or after it is moved at the set to the first
multiple at or after the start of block R, and the epochs passed over are
counted as skipped. A clear cancels the epoch that is not yet complete.

A clear is judged against the strobe of the last slot of the latch block.
By Section 6.1 the last of four channels reports 130 to 234 cycles after
that strobe. A clear whose access cycle can be no later than 129 cycles
after it cancels the epoch, and one at least 250 cycles after it finds the
epoch complete. Between the two either outcome is accepted, and the ring
decides which one is compared.

Each test checks that every MEAS_HDR is followed by one MEAS record for
each channel of its mask, in ascending order and with its epoch count,
that the epoch counts run from 0 without a gap, that the latch slots are
the expected epochs, that MEAS_COUNT at the end equals the epochs written,
that each wake makes one SKIPPED record with the expected epochs skipped,
and that each MEAS_CTRL write is refused exactly when MEAS_EN is already
1. The records are also compared with the model's run across the sleeps,
as in the other sleep tests. The tests are listed below.

================================ =========================================================
Test                             Steps
================================ =========================================================
``top_sleep_meas_latch``         SLEEP_REQ 12 and 100 cycles after the strobe of the last
                                 slot of a latch block, and 8 slots before it
``top_sleep_meas_clear_entry``   SLEEP_REQ 12 cycles after that strobe and a clear in the
                                 next access, then MEAS_EN set again after the wake
``top_sleep_meas_clear_request`` the same with the clear first
``top_sleep_meas_clear_asleep``  SLEEP_REQ 1,000 slots before an epoch, then a clear in
                                 ASLEEP, WAKE_TIME and PROPAGATE of three sleeps, with
                                 MEAS_EN set again once AWAKE or in RESUME
``top_sleep_meas_clear_wake``    SLEEP_REQ 1,000 slots before an epoch and a clear in the
                                 first access that reads AWAKE, for sleeps of 30 and 45
                                 ticks
``top_sleep_meas_set_entry``     a clear in the access before SLEEP_REQ and a set in
                                 entry, a refused second set, and a set in the access
                                 before SLEEP_REQ
``top_sleep_meas_set_asleep``    a set in ASLEEP and in WAKE_TIME
``top_sleep_meas_near_set``      a set 12 cycles, a clear 12 cycles and a set 3 cycles
                                 before the set strobe
``top_sleep_meas_after_set``     a clear 20, 150 and 400 cycles after the set strobe, each
                                 in PROPAGATE, with MEAS_EN set again once AWAKE
================================ =========================================================

A write near the set strobe is aimed from the first TICK_COUNT step read
in WAKE_TIME, because the set follows at the next step, 2,497 or 2,498
cycles later. The test fails if the write lands on the other side of the
set. In ``top_sleep_meas_near_set`` the writes landed 13, 12 and 4 cycles
before it, and in ``top_sleep_meas_after_set`` 21, 151 and 400 cycles
after it.

A clear that takes effect within 82 cycles after the set strobe may come
before or after the end of the epoch move (Section 9.7.3 of the
specification), so the SKIPPED record of that wake may count the skipped
epochs or none, and both are accepted there.

1.16 PPS across sleep
---------------------

The tests of this section run on ``tb_top`` with no channel enabled, the
nominal calibration, sleeps of 29 ticks and PPS_CTRL with OFFSET 3 and
WIDTH 27. The testbench logs every PPS register access with its access
cycle, every rise and fall of ``pps``, and the ``note`` and ``set`` strobes
and the jump of receiver time of each sleep. After each wake it reads
SLEEP_ELAPSED, SLEEP_RESUME, WAKE_T1 and SKIP_COUNT. ``sleep_pps_case.py``
runs the model's PPS over the logged writes and sleeps by Sections 5.3 and
9.7.4 of the specification. It compares every rise by slot and cycle, every
fall of a pulse that no note cut short, the SKIPPED record of each wake and
SKIP_COUNT, and it checks t1, WAKE_T1 and the resume block. Slot strobes
stay five cycles apart through every stop of the clock, so they are placed
from the jump of receiver time at each wake.

A write 2 or more cycles after the ``set`` strobe waits for the probe of
the strobe and lands in the cycle it names. An earlier one is aimed from
the tick step before the set, as in Section 1.15, and lands within a few
cycles of its aim. The model takes the cycle in which each write landed. A
train of seven PPS_PERIOD writes 3 cycles apart, each with a value of its
own, straddles the set, so one write lands at or before the cycle after the
strobe and the next one 2 to 4 cycles after it, and the moved pulse shows
which of them the move took as P. The period tests fail unless one wake has
such a pair. A case that the rules leave open to one cycle fails as
undecided (see the readings of the model's README). The tests are listed
below.

=========================== ===================================================
Test                        Steps
=========================== ===================================================
``top_sleep_pps_shorter``   PPS_TIME 344 and PPS_PERIOD 2679, one sleep per
                            write of 352, the first made 48 cycles after the
                            set strobe with the fifth pulse to move, then
                            writes aimed at 200, 12 and 1 cycles before the
                            strobe and at 0 and 1 cycles after it, made 2, 3,
                            10, 25, 40, 51, 52, 53 and 200 cycles after it,
                            and in two trains, each sleep requested just
                            after a pulse and 2679 written back after the
                            moved pulse and two more, then 0 written 20
                            cycles after a set
``top_sleep_pps_longer``    the same with PPS_TIME 296, 2468 and 4125, and
                            the first write made 45 cycles after the set
                            strobe
``top_sleep_pps_clear``     EN cleared by a write aimed at 12 cycles before
                            the set strobe and made 2, 3, 25, 49, 80 and 400
                            cycles after it, and set again 6,000 slots after
                            the resume block
``top_sleep_pps_clear_set`` EN cleared 10 cycles after the set strobe and set
                            again 30 cycles after it with the first pulse
                            before the resume block, cleared 5 cycles after
                            it and set again in RESUME, and PPS_PERIOD 1500
                            written 20 cycles and a clear 48 cycles after it
                            with EN set again once AWAKE
=========================== ===================================================

In ``make test`` the writes aimed at 200, 12 and 1 cycles before the set
strobe landed 199, 12 and 1 cycles before it in ``top_sleep_pps_shorter``
and 199 and 13 cycles before it and in the strobe cycle in
``top_sleep_pps_longer``. Those aimed at 0 and 1 cycles after it landed in
the strobe cycle in ``top_sleep_pps_shorter``, and 1 cycle before it and in
it in ``top_sleep_pps_longer``. The last write of a train taken as P landed
in the strobe cycle and 1 cycle after it in ``top_sleep_pps_shorter``, and
1 cycle after it and 1 cycle before it in ``top_sleep_pps_longer``. The
first sleep of each test moved its fifth pulse, due at slot 11060 and
10168, to slots 29813 and 29912 with 7 and 8 pulses skipped. The clear
aimed at 12 cycles before the strobe landed 11 before it.

2 Test Lists
============

``make test`` runs every list in ``dv/tests/``. The lists are given below.

===================== ==========================================================
List                  Contents
===================== ==========================================================
``tests.list``        RAM, FIFO, synchronizer, clock-gate and isolation
                      wrappers and the protocol checkers
``units.list``        unit testbenches
``sample.list``       sample streams, receiver time, PPS, timemark and power at
                      the top level
``acq.list``          correlator, acquisition jobs of every mode, the
                      top-level searches, capture aborts and requests that
                      meet at the job queue
``trk.list``          engines and code generators, top-level tracking and
                      MEAS_EN cleared around epochs
``trk_path.list``     tracking path with the hardware loops closed
``hwloop.list``       loss of lock, reacquisition offers refused by a full
                      queue and retried, SBAS symbol sync and BITS
                      generations, and DISABLE commit cycles at every offset
                      of a block at the top level
``host.list``         registers, refusals, the APB wait state, rings set up
                      again at a smaller size, records dropped by a full ring,
                      timemarks lost behind four waiting records, AXI errors
                      on each of four outstanding bursts and stalls,
                      interrupts and resets at the top level
``sleep.list``        sleep and wake at the top level, measurement epochs
                      against sleep entry, wake and MEAS_CTRL writes, and the
                      PPS move against PPS_PERIOD and PPS_CTRL writes
``sleep_gaps.list``   commits in sleep entry and while asleep, AON resets
                      through entry and wake and a timemark after t1, at the
                      top level
===================== ==========================================================

3 Coverage
==========

3.1 Measurement
---------------

``make coverage`` (``dv/run_tests.py --coverage``, then
``dv/coverage/report.py``) runs the tests of ``make test`` on benches built with
Verilator's ``--coverage-line`` and ``--coverage-user``. Each test writes
its own data file, ``dv/coverage/report.py`` merges them with
``verilator_coverage`` and reports lines, branches and cover points. The
testbench files are kept out of the counters by
``dv/coverage/coverage.vlt``. The checkers and the SRAM macro models are
instrumented but left out of the figures by the exclusion list.

Verilator counts two kinds of code point. A line point is a block of
statements, such as the body of an ``always`` process or one arm of an
``if`` or ``case``. A branch point is one arm of an ``if`` or ``case``, and
an ``if`` without ``else`` has an implicit empty ``else`` arm of its own.
The report takes lines as the line points and branches as the branch points
of the design files. A point that sits in a module with several instances
counts once, and it is hit when any instance executes it at least once.

3.2 Goals
---------

The goals are listed below. ``make coverage`` fails when a goal is missed,
when a test fails, when a data file is missing or cannot be read, or when
an exclusion has no reason or matches no point.
A missed cover point that is listed in ``dv/coverage/known.txt`` with a
reason does not fail the target.

========================== =====================================================
Measure                    Goal
========================== =====================================================
Lines of the design        at least 90 %
Branches of the design     at least 90 %
Cover points of Section 4  every point hit by at least one test
========================== =====================================================

3.3 Exclusions
--------------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file,
the line range and the reason. The report prints each exclusion with the
number of points it removed.
An exclusion by line range is checked only for matching some point, not
for staying on the code it names.

4 Cover Points
==============

Each cover point is a ``cover property`` at the end of a unit's bound
checker, so it appears in Verilator's coverage data under the checker's
name. The table lists the corner cases of the requirements and the
collisions of the specification (``doc/interface.rst``, Section 11) that
the RTL can observe, with the test that is expected to hit each.

The corner cases of the requirements are stimulus conditions, so each is
observed through the event in the RTL that it causes. They map to cover
points as below.

=============================================== ===================================
Corner case                                     Cover points
=============================================== ===================================
Doppler exactly on a coarse-bin border          ``c_peak_merge_bins``
A peak at the 2045-to-0 code-phase wrap         ``c_pass_across_wrap``,
                                                ``c_peak_merge_wrap``
A navigation-bit transition in a 10 ms dwell    ``c_segment_10ms``
A channel reprogrammed with its dump in flight  ``c_update_old_generation``
A front-end sample gap during wake              ``c_gap_at_wake``
=============================================== ===================================

The cover points are listed below.

========================================= ====================== ============================================== ==========================
Cover point                               Checker                Observes                                       Expected test
========================================= ====================== ============================================== ==========================
``c_gap_entry``                           ``mnm_fe_chk``         a front-end entry with its valid bit low,      ``top_fe_gap``
                                                                 while awake
``c_gap_at_wake``                         ``mnm_fe_chk``         the same within 4096 slots of the front end's  ``top_sleep_gap``
                                                                 restart at wake
``c_time_jump``                           ``mnm_fe_chk``         receiver time set at wake, FIFO flushed        ``tb_fe_sleep``
``c_segment_10ms``                        ``mnm_acqcorr_chk``    a pass with a 20,460-sample coherent segment   ``acqcorr_dwell``
``c_pass_across_wrap``                    ``mnm_acqcorr_chk``    a pass whose 256 phases cross 2045 to 0        ``acqjob_borders``
``c_abort_midpass``                       ``mnm_acqcorr_chk``    an abort with a pass in the lanes              ``acqcorr_abort``
``c_sample_in_abort``                     ``mnm_acqcorr_chk``    a sample offered with ready high in an abort   ``acqcorr_abort``
                                                                 cycle, which is not taken
``c_drain_in_abort``                      ``mnm_acqcorr_chk``    a drain entry of a flushed pass in its abort   ``acqcorr_abort``
                                                                 cycle
``c_peak_merge_bins``                     ``mnm_acqctl_chk``     a cell merged into a peak of the next bin, as  ``acqjob_borders``
                                                                 a Doppler on a bin border gives
``c_peak_merge_wrap``                     ``mnm_acqctl_chk``     a cell merged into a peak across 2045 to 0     ``acqjob_fold``
``c_host_and_reacq_push``                 ``mnm_acqctl_chk``     a host push and a reacquisition job in one     ``acq_intake``
                                                                 cycle
``c_queue_full``                          ``mnm_acqctl_chk``     the job queue full                             ``acqjob_borders``
``c_abort_no_job``                        ``mnm_acqctl_chk``     an abort with no job running                   ``tb_acqctl``
``c_abort_at_job_end``                    ``mnm_acqctl_chk``     an abort in the cycle a job ends               ``tb_acqctl_abort_end``
``c_abort_first_step``                    ``mnm_acqctl_chk``     an abort in a coarse or group step             ``acqjob_abort``
``c_abort_second_step``                   ``mnm_acqctl_chk``     an abort in a fine or resolution step          ``acqjob_abort``
``c_coarse_pass_flush``                   ``mnm_acqctl_chk``     a coarse test passing with passes in flight    ``acqjob_borders``
``c_coarse_extension``                    ``mnm_acqctl_chk``     a passing coarse test extended upwards         ``acqjob_two_step``
``c_extension_second_bin``                ``mnm_acqctl_chk``     an extension bin followed by another           ``tb_acqctl_steps``
``c_replay_behind_capture``               ``mnm_snap_chk``       a replay read while the capture runs           ``top_acq_queue``
``c_abort_waiting``                       ``mnm_snap_chk``       a capture abort before the first sample        ``tb_snap``
``c_abort_running``                       ``mnm_snap_chk``       a capture abort in mid-write                   ``tb_snap``
``c_capture_abort_run``                   ``mnm_acqctl_chk``     a capture abort with a job running on it       ``tb_acqctl_capture_abort``
``c_capture_abort_next``                  ``mnm_acqctl_chk``     a capture abort with a job taken next          ``tb_acqctl_capture_abort``
``c_capture_abort_reject``                ``mnm_acqctl_chk``     a queued job rejected for an aborted snapshot  ``tb_acqctl_capture_abort``
``c_capture_abort_stop``                  ``mnm_acqctl_chk``     a waiting capture aborted by sleep entry       ``tb_acqctl_capture_abort``
``c_full_commit_disabled``                ``mnm_trkeng_chk``     a FULL commit to a disabled channel            ``trkeng_commits``
``c_disable_commit_disabled``             ``mnm_trkeng_chk``     a DISABLE commit to a disabled channel         ``trkeng_commits``
``c_update_dropped_disabled``             ``mnm_trkeng_chk``     a loop update for a disabled channel, or one   ``trkeng_random``
                                                                 arriving as its DISABLE takes effect
``c_update_old_generation``               ``mnm_trkeng_chk``     a loop update of an old generation dropped,    ``trk_path_inflight``
                                                                 as a commit against a dump in flight gives
``c_record_drop``                         ``mnm_loop_post_chk``  a record dropped by the full record buffer     ``loop_post_stall``
``c_reacq_refused``                       ``mnm_loop_post_chk``  a reacquisition job refused by a full queue    ``loop_post``
``c_reacq_cancelled``                     ``mnm_loop_post_chk``  a pending job cancelled by a new generation    ``loop_post``
``c_bits_with_loss``                      ``mnm_loop_post_chk``  a BITS and a loss-of-lock record at one dump   ``loop_post``
``c_clear_against_count``                 ``mnm_loop_post_chk``  POST_CLEAR against a count increment           ``loop_post_clear``
``c_disable_filling``                     ``mnm_loop_post_chk``  a DISABLE of a channel whose BITS record being ``loop_post``
                                                                 filled holds whole bits
``c_disable_dump_ignored``                ``mnm_loop_post_chk``  a dump of a disabled channel ignored by the     ``loop_post``
                                                                 bit and lock stage
``c_wake_during_entry``                   ``mnm_pwr_chk``        a wake request as the AON domain accepts the   ``top_sleep_wake_entry``
                                                                 sleep
``c_core_reset_asleep``                   ``mnm_pwr_chk``        a core reset while the core clock is stopped   ``top_sleep_reset``
``c_aon_reset_asleep``                    ``mnm_pwr_chk``        an AON reset during a sleep                    ``tb_pwr_sleep``
``c_sleep_request_at_duty_end``           ``mnm_pwr_chk``        SLEEP_REQ in the cycle a wake period ends      ``tb_pwr_duty_request``
``c_shadow_write_refused``                ``mnm_host_chk``       a shadow write refused during a pending commit ``top_pslverr``
``c_commit_refused``                      ``mnm_host_chk``       a commit refused                               ``top_pslverr``
``c_job_push_refused``                    ``mnm_host_chk``       JOB_PUSH refused on a full queue               ``top_acq_queue``
``c_capture_refused``                     ``mnm_host_chk``       a host capture refused against queued jobs     ``top_acq_queue``
``c_sleep_request_refused``               ``mnm_host_chk``       SLEEP_REQ refused during a sleep               ``tb_host``
``c_records_same_cycle``                  ``mnm_host_chk``       two or more records offered in one cycle       ``top_axi_stall``
``c_ring_drop``                           ``mnm_host_chk``       a record dropped by a full ring                ``top_ring_full``
``c_axi_error``                           ``mnm_host_chk``       an AXI error response                          ``top_axi_error``
``c_epochs_skipped``                      ``mnm_tbase_chk``      epochs or pulses skipped in a sleep            ``top_sleep_events``
========================================= ====================== ============================================== ==========================

5 Results
=========

5.1 Run
-------

The figures below come from the coverage builds of this tree, run two
simulations at a time on the shared 8-core machine at a load average of 22
to 33. The run was not made by one call of ``make coverage``. The test
runner was called with ``--coverage`` several times on the same build
folder, because the top-level bench alone took 80 minutes of wall time to
build with the counters under that load, and ``dv/coverage/report.py`` then
read every data file. All 116 tests of the lists ran and passed,
among them the three unit tests of Section 5.4.

The benches ``tb_top`` and ``tb_trk_path`` of this run were built before
two cover-point connections were corrected. Their data count
``c_reacq_cancelled`` in every cycle of a cancel condition instead of on
the dump alone, and ``c_update_dropped_disabled`` without the updates
cleared by a DISABLE. The points that the report takes from them are
therefore checked against the other benches in Section 5.4.

5.2 Lines and branches
----------------------

The figures of the run are given below per unit, after the exclusions of
Section 5.3. Lines and branches are counted as in Section 3.1.

=================== ========== ========== ========== ============ ========== ==========
Unit                Lines hit  Lines      Lines %    Branches hit Branches   Branches %
=================== ========== ========== ========== ============ ========== ==========
Common wrappers     27         27         100.0      40           40         100.0
``mnm_acqcorr``     45         45         100.0      124          124        100.0
``mnm_acqctl``      106        108        98.1       160          162        98.8
``mnm_codegen``     16         16         100.0      18           18         100.0
``mnm_fe``          76         76         100.0      73           76         96.1
``mnm_host``        246        246        100.0      202          204        99.0
``mnm_loop``        416        423        98.3       196          196        100.0
``mnm_loop_post``   52         54         96.3       129          132        97.7
``mnm_pwr``         73         73         100.0      117          120        97.5
``mnm_snap``        53         55         96.4       62           62         100.0
``mnm_tbase``       124        127        97.6       172          176        97.7
``mnm_trkeng``      95         102        93.1       218          220        99.1
Total               1329       1352       98.3       1511         1530       98.8
=================== ========== ========== ========== ============ ========== ==========

5.3 Exclusions
--------------

The exclusions of the run are listed below in groups, with the points that
each group removed. The reason of each line is in the exclusion list.

============================================== =========== =============
Exclusion                                      Line points Branch points
============================================== =========== =============
Protocol checkers (``rtl/checkers/``)          21          26
Unit checkers (``rtl/*/mnm_*_chk.sv``)         98          182
SRAM macro models (``rtl/common/sim/``)        27          20
RAM wrapper backdoor and collision model       9           8
Scan bypass of the reset synchronizer          0           2
Default arms of nine state machine cases       9           0
============================================== =========== =============

5.4 Cover points
----------------

Every cover point of Section 4 was hit except ``c_bits_with_loss``, which
no test of the run reached. A directed case in ``tb_loop_post`` was added
after the run. It makes the bad dumps of an SBAS channel end at the dump
that completes its BITS record, and the bench checks that the BITS record
comes before the EVENT record. ``loop_post`` alone, on a coverage build,
then hit ``c_bits_with_loss`` and the two points added for a DISABLE,
``c_disable_filling`` and ``c_disable_dump_ignored``. The other tests were
not rerun with counters.

Three points were hit only by the unit tests added for them:
``tb_pwr_duty_request`` (SLEEP_REQ in the cycle a wake period ends),
``loop_post_clear`` (POST_CLEAR held through the drops of a stall, with
every count read back as 0) and ``tb_acqctl_abort_end`` (an abort moved
across the end of a job one cycle at a time, with one record per job and
one job per abort). ``c_reacq_cancelled`` was hit with its corrected
connection by the ``loop_post`` tests, and ``c_update_dropped_disabled`` by
``trkeng_random`` with the earlier connection, which is narrower than the
corrected one.

5.5 Cost
--------

The cost of the counters was measured by running the bench binaries of
``make test`` and of ``make coverage`` one after the other with the same
seed on the loaded machine. The simulator CPU time that Verilator reports
is given below for two runs of each.

======================== ==================== ====================
Test                     Without counters     With counters
======================== ==================== ====================
``trkeng_one``           1.07 to 1.18 s       1.34 to 1.48 s
``tb_pwr_sleep``         2.25 to 2.29 s       2.23 to 2.40 s
``tb_acqctl_abort_end``  0.71 s               0.91 to 0.94 s
======================== ==================== ====================

The counters add up to about 30 % of simulation time on these benches.
Because ``make ci`` runs the tests once, on the coverage builds, the
target adds that share of the test time, the merge and report (9 s of wall
time for 112 data files), and the same share in the mutant runs, which are
built with the counters to keep the compiler cache of the test builds.
The added wall time of a whole ``make ci`` was not measured, because
``make ci`` was not run.

5.6 Final run
-------------

The figures of Sections 5.1 to 5.5 come from an earlier run of 116 tests.
``make coverage`` in the final run of ``.ci/run`` on tree ``781cd08`` ran
the 150 tests of ``make test`` and gave the figures below per unit. Its exclusions remove the checker modules, the
protocol checkers, the SRAM macro models, the simulation-only backdoor
tasks of the RAM wrapper, the scan bypass of the reset synchronizer and
the default arms of nine state machines, each with its reason in
``dv/coverage/exclusions.txt``.

=================== ==================== ====================
Unit                Lines                Branches
=================== ==================== ====================
Common wrappers     27/27, 100 %         40/40, 100 %
``mnm_acqcorr``     45/45, 100 %         124/124, 100 %
``mnm_acqctl``      105/107, 98.1 %      174/176, 98.9 %
``mnm_codegen``     16/16, 100 %         18/18, 100 %
``mnm_fe``          76/76, 100 %         73/76, 96.1 %
``mnm_host``        252/252, 100 %       202/204, 99.0 %
``mnm_loop``        450/457, 98.5 %      214/214, 100 %
``mnm_loop_post``   66/66, 100 %         149/152, 98.0 %
``mnm_pwr``         74/74, 100 %         119/122, 97.5 %
``mnm_snap``        53/55, 96.4 %        62/62, 100 %
``mnm_tbase``       134/137, 97.8 %      172/176, 97.7 %
``mnm_trkeng``      95/102, 93.1 %       218/220, 99.1 %
Total               1393/1414, 98.5 %    1565/1584, 98.8 %
=================== ==================== ====================

Every one of the 42 cover points of Section 4 was hit in that run, and
none is listed as a known miss.

6 Formal Proofs
===============

6.1 Proofs
----------

``make formal`` proves properties of the host record path, the loop's
dump capture, the acquisition job queue, the front end's sample FIFO and
the tracking engine's context ownership and block timing with SymbiYosys
on the shipped modules at reduced sizes, against an environment limited by
``assume`` to the interface rules. Each property is also written as
concurrent SVA in ``mnm_host_chk``, ``mnm_loop_chk``,
``mnm_acqctl_queue_chk``, ``mnm_acqctl_intake_chk``, ``mnm_fe_chk``, the
common FIFO checker ``mnm_chk_fifo`` or ``mnm_trkeng_own_chk``, so every
simulation that binds the checkers runs it. ``mnm_trkeng_own_chk`` is
bound by every test that builds ``mnm_trkeng``.

The sample FIFO proofs (``sample_fifo.sby``) model ``fe_clk`` and
``core_clk`` as free clocks and a 48-bit receiver time that a set may load
at any slot. The queue proofs run ``mnm_acqctl`` with a queue of 3 places
and the search cut out. The proofs are listed below with the size at
which each runs.

.. list-table::
   :header-rows: 1
   :widths: 16 44 26 14

   * - Proof
     - Property
     - Size
     - Mode
   * - ``host_rec_axi``
     - at most four bursts outstanding, AW no later than the first W beat,
       WLAST on the eighth beat, AW and W held, FIFO slots released in pop
       order
     - ``mnm_host_axi`` and ring registers, FIFO heads from the
       environment, rings of 2 to 4 records
     - BMC, depth 15
   * - ``host_rec_wptr``
     - WPTR moves only on a live OKAY, in issue order, bursts go to the
       next free record, never up to RPTR, and never from a stopped or
       disabled ring
     - as above, with responses allowed once AW is taken
     - BMC, depth 10
   * - ``host_rec_data``
     - every record reaches its FIFO as its source gave it, with SEQ, and
       leaves on W once, in order and unchanged
     - arbiter, two 2-slot FIFOs and the AXI master, 2 of 5 sources
     - BMC, depth 24
   * - ``loop_capture_prove``
     - no dump is lost, and dumps are queued once, in arrival order, within
       24 cycles, after their slot is written
     - ``mnm_loop_capture``, dumps at least 24 cycles apart
     - unbounded (PDR)
   * - ``acq_queue_records``
     - every job pushed is waiting, running or ended, a job leaves the
       queue once and ends in one ACQ record, which the host takes in end
       order, no record is made into a full record queue, ACQ_STOP ends
       with no job or record left, and the order stamps of the two queue
       heads never lie more than the reacquisition places apart
     - ``mnm_acqctl`` with a queue of 3 places, search cut out
     - unbounded (PDR)
   * - ``acq_queue_order``
     - jobs of both sources leave the queue in push order, the host job
       first in a cycle with both, except that a host job with FRESH = 0
       passes a reacquisition job whose capture has not started (the
       overtaking of Section 8.2)
     - as above
     - unbounded (k-induction, 4 steps)
   * - ``acq_queue_current``
     - a host job that passes a waiting reacquisition job names the current
       snapshot
     - as above
     - unbounded (k-induction, 4 steps)
   * - ``acq_queue_bound``
     - while a job waits, another leaves the queue at least every 18
       cycles, with searches of 4 to 6 cycles and records taken within 1
       cycle
     - as above, without watched jobs
     - unbounded (PDR)
   * - ``acq_queue_flush``
     - a job queued or taken for the next search when a flush acts ends
       aborted, no job leaves the queue ahead of an earlier flushed job,
       and a job pushed later is never dropped or cancelled by the flush
     - as above
     - unbounded (PDR)
   * - ``sample_fifo_fifo4``, ``sample_fifo_fifo8``
     - a watched entry leaves once, in its place and unchanged, nothing is
       popped that was not written, no push into a full FIFO, the read
       level never above the entries held
     - ``mnm_async_fifo`` of 4 entries of 2 bits and of the shipped 8
       entries of 5 bits, both clocks and both resets free
     - unbounded (k-induction, depth 24)
   * - ``sample_fifo_slots``
     - entries leave only at slots or in a discard after a jump, each slot
       delivers the popped entry unchanged or is counted once in FE_GAPS,
       popping starts with four entries held, a running slot that pops
       nothing starts a refill, and the FIFO order above
     - ``mnm_fe`` with the shipped FIFO, both clocks and both resets free,
       a slot every five core cycles, 48-bit receiver time, any slot a jump
     - unbounded (k-induction, depth 36)
   * - ``sample_fifo_run``
     - FE_START holds the receiver time of the first slot that pops after
       a refill, every later slot of the run pops the next entry at slot
       FE_START + k, and every slot reaches the decimator input once, three
       cycles later, with its time and jump flag, mixed as Section 4.3
       gives it or 0 when the blanking unit blanks it
     - as ``sample_fifo_slots``
     - unbounded (k-induction, depth 36)
   * - ``sample_fifo_overflow``
     - FE_OVERFLOWS never exceeds the samples lost, and every lost sample
       (offered and refused by a FIFO out of reset) is counted within five
       core edges
     - ``mnm_fe`` with the FIFO write ready free but low in reset and high
       at the first edge out of it, ``core_clk`` at least as fast as
       ``fe_clk``, the fe reset through a reset synchronizer and never
       within five core edges after a loss
     - BMC, depth 34
   * - ``trkeng_prove``
     - a context is held by one engine at a time, from the read of its word
       0 to the write of its last word, every access lies inside the hold,
       a fetch starts only on a context that is written back, none is held
       at a block start, write-back gives every word back in order, a FULL
       or RATE commit is taken once by the fetch of its channel within the
       block it was armed for, PENDING and DONE follow the commit, and a
       propagation read or write never meets an engine's hold
     - ``mnm_trkeng`` at 4 channels, code NCO outputs, context words, block
       numbers and RAM contents free, both engines idle at every processed
       block boundary (assumed, proved by ``trkeng_time4``)
     - unbounded (k-induction, 12 steps)
   * - ``trkeng_time``, ``trkeng_time4``
     - each engine is idle at most 62 + 64 k cycles after the block
       boundary, where k is the number of channels dealt to it, so both
       engines are idle and no block start is pending at every processed
       block boundary
     - ``mnm_trkeng`` at 24 channels (``trkeng_time``) and at 4
       (``trkeng_time4``), environment as above, processed block
       boundaries 1280 cycles apart
     - unbounded (k-induction, 4 steps)

The assumption of ``trkeng_prove`` is the property of ``trkeng_time4``,
which holds for every environment of ``trkeng_prove`` in which processed
block boundaries are 1280 cycles apart.

``make formal`` took 807 s of wall time in the final run of ``.ci/run`` on
tree ``781cd08``, four proofs at a time beside two layout runs, and 471 s
on tree ``9e2494e`` on an idle machine.

6.2 Host record path
--------------------

Cover runs show that the depths of the host record proofs reach four
bursts outstanding, a WPTR wrap, a FULL_DROP, a burst after an error and a
resume, and the second record of a ring on W.

The host record proofs are bounded (depths 10 to 24), with a reduced
environment (2 of 5 sources, rings of up to 4 records, 2-slot FIFOs, a
slave that may answer before the last W beat in the WPTR proof, RPTR
moving only forward, no sleep drain hold), because PDR did not close them
in 15 minutes.

6.3 Acquisition job queue
-------------------------

The queue proofs drive ``mnm_acqctl`` (``QUEUE_DEPTH`` of 3, against 8 in
``mnm_top``) from a host that writes its registers under the APB timing
and the refusals of Section 8.2, a loop unit that offers reacquisition
jobs in any cycle, a free snapshot unit and correlator, and a sleep stop
that stays high until the queue is idle. The search itself is cut out.
The outputs of the step, pass and peak modules are free inputs, bound
only by the rules that a test runs only for a running job and a job ends
from the decision stage of its test (``a_test_owner``, ``a_decide_busy``
and ``a_end_from_decide`` in ``mnm_acqctl_queue_chk`` check these in
simulation). Outside the bound proof a search also never ends into a full
record queue, which ``a_record_space`` checks in simulation. The field
checks of a job are free, so any job may be rejected. Two watched jobs,
chosen by free inputs, carry the order and record properties.

With the bound of ``acq_queue_bound``, a job leaves the queue within
(A + 1) x 18 cycles of its push, where A is the number of jobs waiting
ahead of it plus the host jobs that pass it, for searches of at most
T = 6 cycles. One wait can span two searches, because the next exhaustive
job may be taken while the running one has just started, so the 18 cycles
are 2T plus 6 cycles of dispatch, capture and record hand-over.

The host of the bound proof writes no capture abort (Section 8.10.1 of the
specification). With the capture abort in its environment, where the
snapshot unit's capturing flag is a free input, PDR reported a failure of
the bound after 26 minutes and gave no trace. A bounded run of the same
task (SymbiYosys ``mode bmc``, ``smtbmc yices``, depth 40) then failed
``a_pop_gap`` in a trace of 29 cycles, in which that flag is high while
no capture has been requested. The trace has not been analysed further,
so it is not known whether the failure needs a capturing flag that the
snapshot unit never gives or shows a wait in the RTL. Without the
capture abort the bound proof passed in 156 s. The other queue proofs
keep the capture abort in their environment. A sleep stop still drops a
waiting capture in the bound proof.

``acq_queue_cover`` reaches a host and a reacquisition push of both
watched jobs in one cycle, the sleep stop with both queued, a full queue,
an overtaking and flushed records in queue order within the depth of 15,
and ``acq_queue_cover_bound`` reaches a wait of 16 cycles within 30. The
order, record, flush and stop properties also run in every simulation
that binds ``mnm_acqctl_queue_chk``, a scoreboard that holds a waiting job
to 8 cycles while no search runs and the record queue is empty. The stamp
window and the refusal of reacquisition jobs during a flush run in
``mnm_acqctl_intake_chk``.

All five queue proofs are unbounded. ``acq_queue_order`` and
``acq_queue_current`` close by k-induction of 4 steps, and
``acq_queue_records``, ``acq_queue_flush`` and ``acq_queue_bound`` by PDR.
PDR closed ``acq_queue_flush`` in 126 s (``dv/formal/run.sh`` of ``make
formal``, queue proofs one at a time). In the same way, under a load
average of about 8 on 8 cores, the order, snapshot and bound proofs took
10 s, 5 s and 59 s, and the bound proof took 642 s under a load average
of 13 to 20.

The order, snapshot and bound proofs close only because the wrapper also
asserts invariants of the queue state beside their properties. The intake
FIFOs' pointers follow their levels, reacquisition entries carry
consecutive order stamps, host stamps never fall behind the reacquisition
head, a captured head is the one that the order rule chose, and each
watched job is in the one place that its stage names. For the bound proof,
the record FIFO also follows its level, a pending host push finds a place,
a flush counts no more jobs than are queued, a next job outlives the
running one only when it is cancelled, and once the sleep stop has seen
the queue idle at most one job or record is left. These invariants run
only in the proofs. Those of the watched jobs and of the sleep stop
describe the wrapper's own reference state, and the scoreboard of
``mnm_acqctl_queue_chk`` checks the order they support in simulation.
Those of the intake state (FIFO pointers, order stamps and the captured
head) are also concurrent SVA in ``mnm_acqctl_intake_chk``, which every
bench that builds ``mnm_acqctl`` binds. Those of the bound proof on the
state of ``mnm_acqctl`` (room for a pending push, the flush count, the
cancelled next job and the record FIFO) have no SVA copy yet and are
proved only at a queue of 3 places.

The bound holds for searches
of 4 to 6 cycles and a host that takes each ACQ record within one cycle.
The environment leaves out resets after the first cycle, the snapshot
unit's timing (its status bits are free), ACQ power and every job field
but the mode, FRESH and two tag bits. The rule that a host job with
FRESH = 0 names the newest host or started snapshot is checked by the
tests, not proved.

A failing queue proof on PDR (``records``, ``flush`` and ``bound``) ends
in ERROR, not FAIL, because ``yosys-witness``
cannot convert ABC's trace of this wrapper. The log gives the failing
output and frame, and an smtbmc run of the same task gives the trace.
``acq_queue_cover_bound`` needs smtbmc to step 29. It took 229 s in the
run that timed ``acq_queue_flush``, 593 s in the final ``.ci/run`` beside
two layout runs and 16 minutes on a more loaded machine, past the 5
minutes aimed at for one proof.

6.4 Sample FIFO
---------------

The sample FIFO proofs run in SymbiYosys's multiclock mode, in which each
clock may rise at any step of the global clock, so they hold for any rate
and phase of ``fe_clk`` against ``core_clk``, the ratio of 5 included.
Their one assumption, apart from those of ``sample_fifo_overflow`` given
below, is that both resets are asserted at the start. After that the
resets, the sample inputs, ``pwr_fe_disable`` and the configuration are
free, and the wrapper makes a slot every five core cycles. Receiver time
is the full 48-bit count, and a set may load any value at any slot, so the
proofs also cover a set to the value that would have followed (no jump)
and the wrap of the count. Each proof takes one watched entry, chosen by a
free input at its push, and the k-induction closes with invariants on the
pointers, their synchronized copies, the reset synchronizers and the
watched FIFO word.

The cover runs (``sample_fifo_cover4``, ``sample_fifo_cover``) reach the
watched entry leaving a full FIFO, the watched entry delivered as the
first entry after reset and behind the first four, a discard with entries
left, a running slot that finds the FIFO empty and a full FIFO, at step 15
in the FIFO alone and by step 34 in the unit, inside the base cases of
depths 24 and 36. The five tasks took 81 s one at a time under a load
average of about 35 (``dv/formal/run.sh`` on their rows,
``sample_fifo_slots`` 60 s), before receiver time was widened from 8 to
48 bits.

``sample_fifo_run`` follows each slot from the FIFO to the decimator
input. Its reference takes FE_START from the first slot that pops while
the unit is running and counts the pops of the run, and it mixes each
delivered entry by the table of Section 4.3 of the specification. The
blanking decision is taken from ``mnm_fe_blank``, whose window and hold
are not proved.

``sample_fifo_overflow`` frees the FIFO's write ready, so a refusal can
come at any edge, and checks FE_OVERFLOWS against a count of the samples
offered and refused while the FIFO is out of reset. It is bounded because
no k-induction of the drop count across an fe reset was tried in the time
available. Its depth was cut from 40 to 34 steps, because depth 40 took
739 s under a load average of about 8. ``sample_fifo_cover_overflow``
reaches two losses counted at step 25 and a count after a core reset that
followed a loss at step 33, inside the depth of 34.

On this tree ``dv/formal/run.sh``, two at a time, took 28 s for
``sample_fifo_slots``, 6 s for ``sample_fifo_cover``, 178 s for
``sample_fifo_run``, 82 s for ``sample_fifo_overflow`` and 8 s for
``sample_fifo_cover_overflow``. ``sample_fifo_fifo4``,
``sample_fifo_fifo8`` and ``sample_fifo_cover4`` were not run again,
because their wrapper and the FIFO did not change.

Both wrappers hold ``scan_en`` of the FIFO at 0, so the proofs cover
mission mode only. After the side reset synchronizers of the FIFO were
put under ``scan_en``, all eight sample FIFO tasks passed again in
``dv/formal/run.sh``, one at a time and niced under a load average of
about 45: ``fifo4`` 11 s, ``fifo8`` 21 s, ``cover4`` 4 s, ``slots``
186 s, ``run`` 864 s, ``overflow`` 370 s, ``cover_overflow`` 29 s and
``cover`` 49 s.

The overflow proof found one fault and one limit. On the tree before the
change of the drop count's reset, a core reset alone made FE_OVERFLOWS
count samples refused while the core reset held the FIFO write side in
reset, and add again the drops counted before the reset (failed
``a_overflow_once`` at step 19). A scratch testbench of ``mnm_fe``, not
kept, with ``fe_clk`` at the slot rate so that the FIFO never fills, read
FE_OVERFLOWS as 0 before and 11 after a core reset of 40 core cycles. The
drop counter and the refused-write flag of the fe side now take the
FIFO's own write-side reset (fe reset or core reset, synchronized to
``fe_clk``), which the FIFO gives as an output, instead of ``fe_rst_n``.
The limit is that an fe reset shorter than two ``fe_clk`` edges lets the
stale drop count in the four-stage core pipeline be added again once the
two-stage up flag has risen. The specification gives every reset a
synchronized release of two edges, and the proof drives ``fe_rst_n``
through a reset synchronizer, so it does not cover a shorter pulse.

The new assertions of ``mnm_fe_chk`` (FE_START, the decimator input and
FE_OVERFLOWS) and ``a_own_idle_bound`` of ``mnm_trkeng_own_chk`` held with
the fix in ``tb_fe``, ``tb_fe_sleep``, ``trk_smoke``, ``top_reset_core``,
``top_reset_fe``, ``top_fe_reset``, ``top_fe_mix_up`` and ``top_fe_blank``
(``make test``, two at a time). No other test was run on this change, and
``make lint`` passed.

On copies of ``rtl/`` with a planted fault, the proofs failed with a
counterexample. A read valid flag computed from the read pointer before
the pop (a pop at empty) failed the level invariant at step 15, and
``a_pop_written`` at step 15 once the invariants were removed. A read
pointer crossed in binary instead of Gray code failed the pointer
invariant at step 17, and ``a_push_room`` at step 24 without the
invariants. A popped entry with its valid bit low that was not counted as
a gap failed ``a_gap_counted`` and ``a_slot_sample`` at step 23. The
proofs do not model a synchronizer sampling a word while it changes, so a
crossing that is not Gray coded but decodes correctly would be caught only
by the pointer invariant.

The same properties as SVA in ``mnm_fe_chk`` and ``mnm_chk_fifo`` held in
``tb_fe``, ``tb_fe_sleep``, 17 other tests of ``units.list`` and 17 of the
18 tests of ``sample.list`` (``make test``, two at a time, niced, load
average about 30). ``top_pwr_job`` reached the 1,200 s wall-clock limit
without an error, and ``tb_loop``, ``trk_smoke``, ``acqcorr_smoke``,
``tb_host`` and ``acq_intake`` were not run. The three FIFO wrapper tests
of ``tests.list`` passed before the checks were held off until the first
reset, which only removes checks.

The sample FIFO proofs observe the FIFO ports and the slot pipeline inside
``mnm_fe`` up to the decimator input. The decimators and the blanking
decision are not proved. ``sample_fifo_overflow`` is bounded (depth 34,
from reset), frees the FIFO's write ready, and assumes ``core_clk`` at
least as fast as ``fe_clk`` and an fe reset that lasts two ``fe_clk``
edges. A sample lost within five core cycles before an fe reset is never
counted in FE_OVERFLOWS, because the reset clears the fe-side count before
the core side has seen it. The proof assumes that no fe reset comes then,
and ``a_overflow_counted`` stops checking until the next core reset once
one has. Which entry starts a run also depends on entries written within
the synchronizer delay before the core finds the FIFO empty. Such an entry
is popped first although it was written before the FIFO was found empty,
so Section 9.7.2 of the specification holds for entry k only up to that
delay.

6.5 Tracking engines
--------------------

``trkeng_prove`` takes as given that both engines are idle at every block
boundary that starts processing. ``trkeng_time`` proves that assumption
at the shipped 24 channels and ``trkeng_time4`` at the 4 channels of
``trkeng_prove``, on the same environment with processed block boundaries
at least 1280 cycles apart (64 tracking samples of 20 core cycles, the
spacing that ``a_trk_spacing`` of ``mnm_fe_chk`` checks, and the blocks
around a receiver time jump are skipped). They prove that an engine with
k channels is idle no later than 62 + 64 k cycles after the boundary,
which is 830 cycles for the 12 channels that each engine gets at most.
The budget is the first fetch, one channel per 64 cycles with the next
fetch started at position 16 and ready before position 63, and the last
write-back. Their 27 auxiliary invariants in ``mnm_trkeng_time_fv.sv``
bound the elapsed cycles by the phase of each engine, the fetch age by the
words read and the jump step, and the write-back by its word, so the
proofs are inductive in 4 steps. The same bound is asserted by
``a_own_idle_bound`` of ``mnm_trkeng_own_chk`` in every simulation. A
fetch started at position 40 instead of 16 on a copy of ``rtl/`` failed
the induction of ``trkeng_time`` at the auxiliary ``a_issue_wait``. No
trace from reset was sought for it, because a block with two channels on
one engine needs several commits first.

In ``trkeng_prove``, thirty-three auxiliary invariants in
``mnm_trkeng_fv.sv`` tie the reference ownership to the engine,
propagation and commit state, so that the properties are inductive in 12
steps. No cover run goes with the proof, because every case of interest
(two contexts on one engine, a channel moving between engines, a
propagation of an enabled channel) needs a processed block of about 100
cycles first, beyond what a cover run reaches in minutes. The proof took
54 s in ``dv/formal/run.sh`` (the script of ``make formal``) run on it
alone, at a load average of about 30. On this tree, at a load average of
about 5, ``dv/formal/run.sh`` on the three tracking rows, two at a time,
took 3 s for ``trkeng_prove``, 2 s for ``trkeng_time4`` and 26 s for
``trkeng_time``. A second run of the two timing rows, at a higher load,
took 27 s and 136 s.

Each of four faults planted on a copy of ``rtl/`` gave a counterexample
from reset under the same environment. They are listed below.

.. list-table::
   :header-rows: 1

   * - Fault on a copy of ``rtl/``
     - First failed assertion
   * - a fetched channel stays in ``remaining_q`` of ``mnm_trkeng_ctl``, so
       it is fetched again before its write-back
     - the auxiliary ``a_remaining_above_fetch`` at step 6 (without the
       auxiliary invariants a BMC run was stopped at step 27, before the
       second fetch)
   * - engine 1 of ``mnm_trkeng_sched`` gets every scheduled channel
     - ``a_fetch_returned`` at step 7
   * - a taken commit stays pending in ``mnm_trkeng_sched``, so it would be
       merged again
     - ``a_pending`` at step 7
   * - ``held`` of ``mnm_trkeng_prop`` rises without waiting for idle
       engines, so propagation starts during the last block
     - the auxiliary ``a_held_idle`` at step 6, and ``a_prop_read_free`` at
       step 8 without the auxiliary invariants

``trkeng_prove`` runs at 4 channels only, and it and the timing proofs
leave out a core reset after the first cycle and the engine clock gates.
The timing proofs take the 1280-cycle spacing of processed block
boundaries as given. That spacing comes from the sample path and the
skipped blocks around a receiver time jump, which no proof covers.

7 Mutants
=========

The mutant table ``dv/mutants/table.tsv`` holds 49 deliberate one-line
faults, each run against its test by ``make mutants``. Thirty were drawn
by ``dv/mutants/draw.sh``, three per unit, and 19 were chosen by hand on
lines of the loop filters, the bit and lock stage, the two-step search and
fold, and the sleep and wake logic. The requirement is that rows are
drawn by the script, so the hand-chosen rows are additional to the drawn
set, and several use faults outside its operator list.

In the last run of ``make mutants`` (inside the final ``.ci/run`` on this
tree), 45 rows were killed, two were proved equivalent and two survived as
waived equivalents. The two waived rows are drawn rows, each waived with
its reason, so the two waivers allowed are used.

The two proved equivalent (``mnm_fe_agc.sv:48`` and ``mnm_pwr_cal.sv:67``)
each change a reset value, and the miters
``dv/mutants/equiv/fe_agc_reset.sby`` and ``pwr_cal_reset.sby`` run both
modules from reset on the same free inputs, with resets free afterwards,
and prove the outputs equal by PDR. Run alone (``make mutants`` on a table
of those two rows, niced, two rows at a time, load average about 35), both
were proved equivalent, in 227 s and 128 s. They are proved by SymbiYosys
miters, not by eqy or mcy as the requirements name. eqy was not tried,
because each equivalence holds only from reset.
