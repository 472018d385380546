# Menominee-GNSS

Menominee-GNSS is a GPS L1 C/A and SBAS baseband subsystem for low-power
trackers, written in SystemVerilog for IHP SG13G2. It takes 1- or 2-bit I/Q
samples at 16.368 Msps, searches a 20 ms snapshot with a 256-lane
time-domain correlator, tracks up to 24 channels on two time-shared engines,
and writes dumps, discriminators, measurements and acquisition results as
32-byte records into rings in system memory over AXI4. Software programs it
over APB.

```
              +------- receiver time to mnm_fe, mnm_snap, mnm_trkeng -------+
              v                                                             |
 fe pins --> mnm_fe --4.092 Msps--> mnm_trkeng <--> mnm_codegen (x2)        |
               |                     |   ^   |                              |
               |             dumps,  |   |   +-- block reports -------> mnm_tbase --> pps
               |        propagation  v   |  NCO updates,                   ^   ^
               |                    mnm_loop   propagation                 |   +-- timemark
               |                     |                                     |
               |                     v  results                            |
               |                    mnm_loop_post -------- bit sync -------+
               |                     |
               |                     +------ reacquisition jobs ------+
               |                                                      v
               +--2.046 Msps--> mnm_snap --> mnm_acqcorr --> mnm_acqctl
                                (SRAM)       (256 lanes)              ^
                                                                      | jobs
   APB <-------------------------> mnm_host --------------------------+
   AXI4 write <------------------- mnm_host <-- records from mnm_acqctl, mnm_loop,
                                               mnm_loop_post, mnm_tbase, mnm_snap
   SoC power controller <--------> mnm_pwr <-- 32.768 kHz
                                   mnm_pwr --> clock enables, power and sleep to the units
```

## Features

The features below are built and tested at the level given in the
verification plan, [doc/verification.rst](doc/verification.rst).

| Unit          | Function                                                                 |
|---------------|--------------------------------------------------------------------------|
| `mnm_fe`      | fe_clk to core_clk sample FIFO with refill and gap samples, fs/4 mix, pulse blanking, AGC statistics, boxcar decimation by 4 and 8 locked to receiver time, front-end disable in sleep, FIFO flush at a receiver time jump |
| `mnm_tbase`   | 48-bit receiver time, measurement epochs with an atomic latch across channels, PPS, timemark, receiver time set at wake, epochs and PPS moved past a sleep with a SKIPPED record |
| `mnm_pwr`     | engine, acquisition and loop clock-gate enables, ACQ and SNAP power handshakes with an ACQ domain reset, 32.768 kHz tick counter, clock calibration, sleep and wake sequence, always-on sleep timer, elapsed slots, duty cycle |
| `mnm_snap`    | 20 ms snapshot in five 1024 x 32 SRAM banks, capture at a receiver time or at once, abort of a waiting or running capture, replay at one sample per cycle behind the capture |
| `mnm_acqcorr` | 256-lane systolic correlator with shared wipeoff or a fold of two or four carrier NCOs summed before the delay line, two code lines loaded at a code block or at any half-chip centre, pipelined drain into a 256 x 32 noncoherent SRAM |
| `mnm_acqctl`  | eight-job queue for host and reacquisition jobs with snapshot tagging and overtaking, exhaustive search, two-step search with early decision at checkpoints over search factors 8, 6, 4 and 2 and a fine step, fold search with group resolution, top-five peak list with neighbour merging, abort and flush, capture abort that ends the jobs on its snapshot, result records |
| `mnm_codegen` | C/A Gold generator from a software G2 state, code NCO, five replicas with programmable spacing, jump by stored LFSR matrix powers |
| `mnm_trkeng`  | two engines at one sample per cycle, shared context RAM, alternating schedule, FULL, RATE and DISABLE commits, latch split, block reports, stop at a block boundary, context propagation at wake |
| `mnm_loop`    | dump store with a channel queue in epoch order, microcoded CORDIC, divider, MAC and 48-bit filter ALU computing the discriminators, the FLL-assisted third-order PLL with a separate FLL step and a hold after loss of lock, a second coefficient set for bit intervals, the carrier-aided DLL, phase and code lock detectors and C/N0 on the quadrature arms of the very early and very late correlators, with NCO updates applied ten blocks after the epoch, carrier and code propagation over a sleep |
| `mnm_loop_post` | bit sync histograms, bit and symbol extraction into BITS records, loss-of-lock events and interrupt, reacquisition jobs into the acquisition queue, bit phase and bit count advanced over a sleep |
| `mnm_host`    | APB registers with shadow-and-commit channel programming, two record rings over AXI4 with drop counting and error stop, coalesced interrupts |

Duty-cycled sleep with holdover and wake propagation is built, and
`core_clk_req` falls while the core sleeps.

The specification is [doc/interface.rst](doc/interface.rst). The unit
interfaces are in [doc/units.rst](doc/units.rst), the review of the plan in
[doc/design_review.rst](doc/design_review.rst), the verification plan with
its cover points in [doc/verification.rst](doc/verification.rst) and the
measured results with their method in [doc/results.rst](doc/results.rst).
The register header for software is
[sw/include/mnm_regs.h](sw/include/mnm_regs.h).

## Layout

| Folder       | Contents                                                         |
|--------------|------------------------------------------------------------------|
| `rtl/`       | the design, one folder per unit, wrappers in `rtl/common/`, file lists `rtl/mnm_top.f` (synthesis) and `rtl/mnm_top_chk.f` (with bound checkers) |
| `dv/model/`  | Python reference model (NumPy): sky generation with truth, sample path, tracking, discriminators, the fixed-point and floating-point hardware loops, acquisition in every mode, records, and the detection and accuracy scripts |
| `dv/tb/`     | testbenches: `top/` for the whole block, one folder per unit testbench |
| `dv/tests/`  | test lists, bench definitions and small case files               |
| `dv/mutants/`| the mutant table and the scripts that draw and run it            |
| `dv/coverage/`| coverage report, exclusions and known misses                    |
| `dv/formal/` | SymbiYosys proofs and their wrappers                             |
| `dv/gl/`     | gate-level testbench for Icarus Verilog                          |
| `doc/`       | specification, unit interfaces, review, verification plan and measured results |
| `syn/`       | OpenROAD flow configuration, the SDC, layout checks and timing scripts |
| `sw/`        | C register header                                                |

## Running

`.ci/run` installs ccache and the Python packages it needs, keeps the
compiler cache in `build/ccache` and the packages in `build/venv`, and runs
`make ci`. The checks also run directly with the targets below.

```
make ci        # lint, elab, model, coverage and formal side by side, then mutants (what .ci/run calls)
make lint      # Verilator -Wall and slang on the synthesized build and the build with checkers
make elab      # Yosys elaboration checks
make model     # the reference model's own checks
make test TESTS=top_regs,tb_fe
make coverage  # the tests of make test on coverage builds, then the coverage report
make formal    # the SymbiYosys proofs
make mutants   # the mutant table, each row on its own copy of the tree
make test-long # the cold-search budget, the tracking, hardware-loop and sleep proofs, GPS bits
make accuracy  # RTL tracking error against the floating-point loop
make cn0       # C/N0 estimate of the model's hardware loops against the sky
make wake-sweep # the phase-continuity proof on the model over wake periods
make detection # detection and false-alarm rates of the acquisition units
make detection-model # false alarms of the default search space in the model
make thresholds # false alarms of the reset thresholds on noise, in the model
make synth     # the whole block in the OpenROAD flow's synthesis
make synth-sta # timing and crossings of the make synth netlist at both corners
make sta STA_UNITS=mnm_fe # synthesis and timing of single units
make gl        # the synthesized netlist in Icarus from X (after make synth)
make pnr       # layout unit by unit (outside CI)
```

`make lint` runs Verilator `-Wall` and slang on the synthesized build and on
the build with checkers. `make elab` reads the design into Yosys with
`read_slang` and fails on a latch outside the clock gate, a combinational
loop, or an undriven or multiply driven net. `make model` runs the
reference model's own checks against physics and hand-worked values.

`make test` builds each testbench with Verilator and runs every list in
`dv/tests/` with fixed seeds, random initial state and assertions on.
`TESTS` picks tests by name and `TEST_LISTS` picks lists. `JOBS` sets the
number of simulations run side by side (the default is the core count, at
most 8). The runner `dv/run_tests.py` compiles through ccache when it is
installed, builds the benches with the longest tests first, and shares
`JOBS` slots between compilers and simulations through a GNU make
jobserver. Every bench runs on one thread. How the runner, `make
coverage`, `make mutants` and `make ci` work in detail is described in
the verification plan (Sections 1.9 and 3).

## Results

The table gives one row per target of the requirements and per sign-off
check, with the make target that measured it and the tree it ran on. A
figure from an earlier tree was measured before the present reset loop
gains, the FLL handover rule, the bit-interval gains, the C/N0 estimator,
the capture abort and the DISABLE bounds of Sections 6.1 to 6.5, 7.4,
7.7 and 8.10.1 of the specification. The method, the further figures and the run
times are in [doc/results.rst](doc/results.rst), and the coverage, proofs
and mutants in [doc/verification.rst](doc/verification.rst).

| Target | Requirement | Measured | Make target | Tree |
|---|---|---|---|---|
| Exhaustive cold search, 32 PRNs, 41 bins, 1 ms dwell | at most 24,000,000 cycles | 21,555,033 cycles | `make test-long` (`top_acq_budget`) | an earlier tree, after the simulation-speed changes |
| Detection rate against the floating-point model, 200 snapshots per C/N0 point | within 5 points, false alarms at most 1 % on absent PRNs | met: at most 1.5 points apart, at most 1 false alarm in 200 per row (limit 2), all 4,800 records equal to the fixed-point model | `make detection DETECT_RUNS=8` | the previous tree (RTL and acquisition model) |
| False alarms in the default search space (41 bins of 500 Hz), 200 skies per point | at most 1 % (2 of 200 per row) | met in the fixed-point model: one two-step false alarm at 42 dB-Hz, none in any other row. The RTL's 240 records on 10 of those skies per point equal the model's. | `make detection-model`, `make detection DETECT_SPACE=default DETECT_SNAPSHOTS=10` | not recorded |
| Carrier and code error standard deviation in steady tracking, against the floating-point loop | within 10 % | ratios of 0.977 (carrier) and 0.977 (code) at 30 dB-Hz, 1.005 and 1.001 at 40 dB-Hz, at the earlier reset gains, and not measured at the present ones (see known issues) | `make accuracy` | an earlier merge of the loop branches |
| Engine clock-enable fraction with eight satellites tracked, snapshot SRAM powered down | at most 25 % per engine | 20.2 % on each engine, and 18.6 % with duty cycling, SNAP request and acknowledge low | `make test TESTS=top_trk_enable8`, `make test TESTS=top_sleep_enable8` | the previous tree, final run of `.ci/run` |
| FLL-to-PLL handover from a 150 Hz residual, PLL bandwidths from 5 Hz to the reset value, reset FLL | phase lock by the time of Section 7.4.1 of the specification | met in the fixed-point model: phase lock held at every dump from 800 ms at 45 dB-Hz, set after 100 ms and held at 1.6 s at 35 dB-Hz, one seed per setting | `make model` (`test_handover`) | this tree |
| C/N0 estimate against the sky, 30 to 50 dB-Hz, windows of 32 dumps or more | mean within 1 dB (Section 7.7) | met in the fixed-point model: mean -0.49 to +0.08 dB for 32-dump windows, 8 skies per point | `make cn0` | the C/N0 change alone, before the reset gain and handover changes were merged |
| Bit-period intervals at the reset registers, 45 and 35 dB-Hz | phase lock kept and the carrier error bounded for 1 s (Section 7.4) | phase lock in every block, carrier phase error at most 0.021 cycle (floating-point loop 0.021) | `make test-long` (`trk_path_bit_update`) | the reset-gain change alone, without the FLL handover and C/N0 changes |
| Shortest wake period of the duty cycle at the reset values | stated in the specification (Section 9.6.5) | 150 ms for channels at 40 dB-Hz or above, in the model on 1 to 3 skies per point, and no period from 70 to 150 ms at 35 dB-Hz | `make wake-sweep` | a merge of the loop changes in the model |
| Lint | Verilator -Wall and slang on each shipped build, every waiver with a reason | passed | `make lint` | `46b510d`, `.ci/run` |
| Elaboration | no unintended latch, combinational loop, undriven or multiply driven net | passed | `make elab` | `46b510d`, `.ci/run` |
| Coverage | 90 % of lines and branches, every cover point of the plan | lines 1446/1462 (98.9 %), branches 1610/1628 (98.9 %), all 50 cover points hit, over 218 passing tests. The other 8 tests ran into the 1,200 s wall-clock limit at a load average of about 25 and passed when run again with a longer limit (774 to 1,071 s each), and one line exclusion pointed at a line that had moved. With it mended, `dv/coverage/report.py` on the same data gives lines 1446/1461 (99.0 %) | `make coverage`, `dv/coverage/report.py` | `46b510d`, `.ci/run` |
| Formal | every proof passes, a bounded proof states its depth | every proof passed (depths in the verification plan, Section 6), 2,554 s with four at a time beside the layout runs | `make formal` | `46b510d`, `.ci/run` |
| Mutants | 30 drawn one-line faults, each killed or proved equivalent, at most two waived | 49 rows: 45 killed, 2 proved equivalent, 2 waived, none survived, on `cb73947`. On this tree the 9 rows on lines of changed files (two of them moved to the lines that now do their jobs) were run again and all were killed | `make mutants` (`dv/mutants/run.sh` on those rows for this tree) | `cb73947`, and this tree for the 9 rows |
| Continuous integration | aims at half an hour | on `46b510d` `.ci/run` ran lint, elaboration, 645 model checks, every proof and the 226 tests, beside seven layout runs and `make synth` at a load average of about 25, and failed on the 8 wall-clock time-outs and the moved exclusion of the coverage row, after 2 h 39 min. Its mutant step was stopped. On `cb73947` it passed in 72 min | `.ci/run` (`make ci`) | `46b510d`, `cb73947` |
| Layout | every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack at the slow and fast corners, with the ports split at half the period (in thirds on the paths through the job queue) | `mnm_codegen`, `mnm_fe`, `mnm_pwr`, `mnm_snap` and `mnm_loop_post` pass. `mnm_trkeng` misses setup by 0.348 ns at the slow corner. `mnm_tbase`, `mnm_acqctl`, `mnm_acqcorr`, `mnm_host` and `mnm_loop` passed global routing and had not finished at submission, so `make pnr` fails (see below and known issues) | `make pnr` | see the layout table |
| Synthesis of the full-size block | synthesized | 395,794 cells, 46,034 buffers, 51,114 flops, 13 SRAM macros | `make synth` (1,523 s beside seven layout runs and `.ci/run`) | `f3e3aa8` |
| Block timing at 81.84 MHz after repair, both corners | no negative setup or recovery slack, every crossing from a flop | met: register to register 3.705 ns slow and 8.793 ns fast, input to register 2.129 and 4.279 ns, register to output 5.362 and 5.970 ns, no path from an input to an output, recovery 10.829 ns, removal 0.731 ns, 71 crossings checked with none through logic | `make synth-sta` | `f3e3aa8` |
| Gate-level simulation from X | one top-level test passes, every control output known after reset | `gl_top_regs` passed (561 core cycles) | `make gl` | `f3e3aa8` |
| Release proofs | tracking from the rings, hardware loops, phase continuity across sleep | all passed with the figures of the results, Section 2, at the earlier reset gains. `top_trk_hwloop4` and `top_sleep_proof` now run at the present reset registers and have not been run on this tree | `make test-long` | an earlier tree for `top_trk_track4`, the tree before this one for `top_trk_hwloop4` and `top_sleep_proof` |
| Release proof run time | under 30 minutes each | `top_trk_track4` 26.4 min and `top_sleep_proof` 22.2 min (26.5 min beside the final `.ci/run`) meet it, `top_acq_budget` 32.6 min and `top_trk_hwloop4` 41.6 min miss | `make test-long` | the previous tree, and the 22.2 min run on its branch |

## Layout with `make pnr`

`make pnr` lays the block out unit by unit with the stock OpenROAD flow,
because the whole block is far past what one layout run can take. Every
unit runs from `syn/config.mk` with the unit as `TOP` and from
`syn/constraint.sdc`, which gives every port a minimum and a maximum
delay and splits each period at a unit port, half to the unit that drives
it and half to the unit that takes it. The ports of the paths that pass
through the job queue split it in thirds between the driving unit,
`mnm_acqctl` and the receiving unit. A unit's reset ports are timed, so
recovery and removal are checked behind them. `syn/pnr_check.sh` fails the
unit on a missing or unreadable report, an unrouted net, a router DRC
violation, a pin over its capacitance limit, or a negative or missing
setup, hold, recovery, removal, input or output slack at the slow (1.08 V,
125 C) or fast (1.32 V, -40 C) corner.

Every unit is in the unit list of `make pnr`. The correlator, about 200,000 cells, is laid out
at 16 of its 256 lanes through the module parameter `LANES`, while `make
synth` and `make synth-sta` keep all 256 lanes in the whole block.
`mnm_trkeng` (about 52,000 cells) and `mnm_acqctl` (about 48,000) are
laid out whole, above the 40,000 cells past which the requirements allow
reduced sizes. `make pnr` runs `PNR_JOBS` units side by side (4 by
default) with `PNR_CORES` threads each (2), longest first, carries on
past a failing unit and fails at the end if any unit failed. `make
pnr-<unit>` or `make pnr PNR_UNITS=<unit>` runs single units. The flow
settings and the causes of the misses are in
[doc/results.rst](doc/results.rst), Section 8.

The table below gives the last layout of each unit with these settings,
with the tree it ran on. The area is that of the cells and macros,
without fill. Neither the RTL of a unit nor the constraints and flow
settings that it sees changed after the tree of its row. `mnm_codegen`,
`mnm_fe`, `mnm_pwr` and `mnm_snap` were not laid out again after their
trees. The runs of this tree ran with `PNR_CORES=2` (`mnm_trkeng` 3
until its restart), seven at a time beside `.ci/run`, `make synth` and
simulations, at a load average of 18 to 32 on 8 cores, which is why they
took several times as long as on an idle machine.

| Unit | Tree | Cells placed | Area, utilization | Routed, DRC | Setup slow / fast (ns) | Hold slow / fast (ns) | Run time | Result |
|---|---|---|---|---|---|---|---|---|
| `mnm_codegen` | `1b4b1e8` | 3,033 | 40,176 um2, 47.3 % | yes, 0 | 1.424 / 4.184 | 0.473 / 0.193 | 5,064 s | pass, recovery 5.499 / 5.871, removal 0.661 / 0.318 |
| `mnm_fe` | `f48bdb8` | 5,725 | 92,946 um2, 39.6 % | yes, 0 | 0.672 / 3.948 | 0.466 / 0.192 | 5,466 s | pass, recovery 4.103 / 5.349, removal 0.664 / 0.281 |
| `mnm_pwr` | `6f5fc4b` | 10,226 | 157,477 um2, 38.4 % | yes, 0 | 0.288 / 3.255 | 0.462 / 0.191 | 9,582 s | pass, recovery 3.377 / 5.049, removal 0.921 / 0.417 |
| `mnm_snap` | `31258c5` | 6,014 | 796,834 um2, 36.6 % | yes, 0 | 0.068 / 2.646 | 0.466 / 0.189 | 13,362 s | pass, recovery 3.659 / 5.198, removal 1.160 / 0.471, 14 slew violations reported |
| `mnm_loop_post` | `ad3dc1c` | 24,738 | 532,989 um2, 40.6 % | yes, 0 | 0.013 / 2.611 | 0.463 / 0.191 | 17,737 s | pass, recovery 1.848 / 4.443, removal 1.573 / 0.661 |
| `mnm_tbase` | `7b81976` | | | no overflow in global routing, detailed routing: 16,486 after its first pass | +0.01 after the repair of global routing | | | no result, still routing at submission |
| `mnm_acqctl` | `7b81976` | | | no overflow in global routing, detailed routing: 13,871 after its first pass | +0.03 after the repair of global routing | | | no result, still routing at submission |
| `mnm_acqcorr` | `7b81976`, 16 lanes | | | no overflow in global routing, detailed routing reached no violation, then in the antenna repair of the flow | +0.36 after the repair of global routing | | | no result, still running at submission |
| `mnm_host` | `7b81976` | | | no overflow in global routing, detailed routing: 24,972 after its first pass | -0.05 after the repair of global routing | | | no result, still routing at submission |
| `mnm_trkeng` | `f3e3aa8` | 52,184 | 1,101,385 um2, 42.4 % | yes, 0 | -0.348 / 3.585 | 0.463 / 0.190 | 17,273 s | fail: setup at the slow corner (path not analysed), and one hold buffer at its 0.30 pF limit (-0.00), recovery 3.149 / 4.981, removal 1.231 / 0.515 |
| `mnm_loop` | `f3e3aa8` | | | no overflow in global routing, detailed routing reached no violation, then in the antenna repair and reroute of the flow | -0.01 after the repair of global routing | | | no result, still running at submission |

A run that had not ended at submission has no result. Its setup figure
is the worst slack after the repair of global routing, which aims at
0 ns, and the routing column gives the violations that the detailed
router reported last, with the pass and the share of the unit that it
had covered. The trees `7b81976` and `f3e3aa8` hold the RTL and settings
of this tree for their units. All five passing units ran with 2
threads.

## Known issues

The items below are open. A test marked `known` in the lists would run in
CI and be reported without failing it, and none is marked now. No cover
point is listed as a known miss, and no proof is marked `known` in
`dv/formal/proofs.list`. The sections named are those of [doc/results.rst](doc/results.rst) (results) and
[doc/verification.rst](doc/verification.rst) (verification).

- `mnm_acqctl` keeps 14 paths from an input port to an output port, through which it answers the host's strobes, the sleep stop, the snapshot status and the reacquisition offer in the cycle in which they arrive. Registering them would move by a cycle outcomes that the specification fixes (Sections 7.11, 8.10.1, 9.5.2 and 10.2), so the ports of these paths share the period in thirds instead of halves (`syn/constraint.sdc`, results 8.1), which leaves the driving and receiving units 4.07 ns on those ports.
- `make pnr` has passed for `mnm_codegen`, `mnm_fe`, `mnm_pwr`, `mnm_snap` and `mnm_loop_post` on the present rule, and fails for `mnm_trkeng`, which routed with no DRC violation and no hold violation but misses setup at the slow corner by 0.348 ns (path not analysed) and has one hold buffer at its 0.30 pF capacitance limit (second attempt under the present rule, first with the lower-layer adjustment). The layouts of `mnm_tbase`, `mnm_acqctl`, `mnm_acqcorr`, `mnm_host` and `mnm_loop` with the RTL and flow changes of this tree all passed global routing with no overflow but had not finished when the tree was submitted (`mnm_acqcorr` and `mnm_loop` had reached no detailed-routing violation and were in the antenna repair of the flow), so whether they pass is not known, and `make pnr` fails. Their worst setup slack after the repair of global routing was +0.01, +0.03, +0.36, -0.05 and -0.01 ns. That repair aims at 0 ns, so `mnm_host` (read data flops of the register file) and `mnm_loop` (status registers behind the block mask input) are likely to miss setup by a few tens of picoseconds, and the others may. A setup target above 0 ns for the repair (`SETUP_SLACK_MARGIN` of the flow) was not tried (results 8.3).
- `make pnr` takes many hours. On this tree the seven runs, side by side with 2 threads each beside `.ci/run` and `make synth`, spent 1 to 3 hours in detailed routing alone, and `mnm_loop_post` took 17,737 s. The layer adjustment of Metal2 and Metal3 that halved the violations after the first pass of detailed routing in `mnm_trkeng` and `mnm_loop` is set for those two units only, and was not tried on the others (results 8.2).
- `syn/pnr_check.sh` does not read the antenna report that the flow writes after detailed routing (`drt_antennas.log`), so a layout with antenna violations left after the flow's own repair would pass.
- The hold repair after clock-tree synthesis inserts 4,894 hold buffers at 2,454 endpoints in `mnm_loop` (worst hold -1.260 ns before it, at the operand register of the datapath), 2,480 in `mnm_trkeng` and 2,053 in `mnm_acqctl`, against 252 to 862 in the other units laid out on this tree. The cause was not analysed. Both `mnm_loop` and `mnm_trkeng` take more than one gated clock as separate ports, whose trees a unit layout does not balance against each other.
- At 35 dB-Hz no wake period from 70 to 150 ms keeps phase lock after every wake at the reset values, so Section 9.6.5 of the specification asks for wakes of at least 150 ms for channels at 40 dB-Hz or above, a rule measured on one to three model skies per point and 300 ms sleeps (results 4.1).
- `top_trk_hwloop4` and `top_sleep_proof` now run at the reset loop registers, and neither has been run against the RTL with the FLL handover and the C/N0 change, because each takes 40 to 60 minutes on a loaded machine (results 4.2).
- Propagation runs on its own serial multiplier and divider in `mnm_loop` (about 400 flops), not on the microprogram's multiplier-accumulator and ALU, so the loop unit carries a second multiplier (results 4.1).
- The wake-before-note path of `mnm_tbase` cannot be reached with the power unit's sequence, so it is tested in `tb_tbase_sleep` only (verification 1.10).
- The sleep tests locate the sky-file slot after each wake by matching samples, because the refill phase of the sample FIFO is not visible at the pins (verification 1.10).
- The cold search (32.6 min) and the hardware-loop proof (41.6 min) miss the 30-minute aim for a release proof, because the lanes' ripple-carry accumulators are evaluated bit by bit and the hardware-loop proof needs 1.2 s of receiver time (results 5.1).
- The tracking proof's 4 ms snapshot at 1.5 times the fifth peak does not detect 42 dB-Hz, so its weakest satellite is at 44 dB-Hz (results 4.2).
- Two-step search saves cycles only on strong signals (117.1 % of the exhaustive cycles in 41 bins, 246.9 % in 5 bins) and detects less at 47 dB-Hz, because a job that finds nothing runs every coarse checkpoint. The savings are reported, not required (results 3.5).
- The false alarms of the default search space were counted in the fixed-point model alone, on 200 skies per point, and the RTL ran only 10 of those skies per point, so no RTL figure decides that target (results 3.4).
- At 35 dB-Hz the phase lock flag can come and go for a second or more after a pull-in, and a first dump can declare phase lock from its own sums, which keeps the FLL idle for 64 dumps, so Section 7.4.1 bounds the first lock there and not every dump (results 4.2).
- Bit sync does not wait for phase lock at reset (BSYNC_CFG.PLOCK_REQ = 0), so a channel with BIT_UPDATE set before it locks can enter bit intervals during the FLL pull-in and lose the carrier near 35 dB-Hz. Section 7.4 tells software to set PLOCK_REQ, and hardware does not hold bit intervals back until phase lock.
- `make accuracy` has not been run at the new reset gains with the FLL handover. A run of one seed per point on the reset-gain tree without it gave a carrier ratio of 1.174 at 30 dB-Hz (0.994 at 40 dB-Hz), against 0.907 over the four seeds of the full run on the fixed-point model (results 4.2).
- The C/N0 accuracy of Section 7.7 was measured in the model only (`make cn0`), before the Butterworth reset gains and the FLL handover were merged. Windows of 32 dumps at 30 dB-Hz give an estimate of 0 in about 2 % of cases, windows of eight dumps are held only within 6 dB in the top-level tests, and the reset CN0_MIN of 25 dB-Hz is now reached by about one window of noise alone in seven (results 4.2).
- `tb_loop` and the two-step references of `tb_acqctl` were written with the RTL, so they are not independent checks (verification 1.10).
- The DISABLE checks place each write by the bounds of Sections 6.1, 6.5 and 7.12 and accept either outcome of a dump left open. The handling bound of the bit and lock stage in Section 7.12 was derived from the RTL without an assertion, the model still accepts a FULL commit one block before its block of effect rather than at its commit cycle, and `top_sleep_commits_entry` matches all three of its allowed outcomes, so it does not tell them apart (verification 1.10 and 1.11).
- 19 mutant rows are chosen by hand beside the 30 drawn, two equivalences are proved by SymbiYosys miters instead of eqy or mcy because they hold only from reset, and both waivers are used (verification 7).
- `make gl` runs the synthesized netlist with zero delays, not a routed netlist (results 9).
- The host record proofs are bounded (depths 10 to 24) with a reduced environment, because PDR did not close them in 15 minutes (verification 6.2).
- The sample FIFO proofs do not cover the decimators or the blanking decision, the overflow proof is bounded, and a sample lost within five core cycles before an fe reset is never counted in FE_OVERFLOWS (verification 6.4).
- The bound proof of the job queue (`acq_queue_bound`) leaves host capture aborts out of its environment, because with them the bound fails (PDR, and `a_pop_gap` in a 29-cycle bounded trace whose free capturing flag is high with no capture requested), and that trace has not been analysed, so it is not known whether a job can wait without bound after a capture abort (verification 6.3).
- The job queue proofs cut the search out at a queue of 3 places, the invariants of the bound proof on the state of `mnm_acqctl` have no SVA copy in simulation yet, and a failing PDR queue proof ends in ERROR because its trace cannot be converted (verification 6.3).
- `trkeng_prove` runs at 4 channels, and the tracking proofs leave out a core reset after the first cycle and the clock gates and assume the block spacing (verification 6.5).
- The count table of `mnm_tbase` has no reset and is cleared by a 24-cycle sweep, so a propagation report in those cycles would be lost. A checker asserts that none comes (verification 1.10).
- Coverage counters cost up to about 30 % more simulation time, and exclusions by line range are checked only for matching some point (verification 3.3 and 5.5).
- The reset COARSE of REACQ_THRESHOLD was checked on receiver noise alone, because the cross-correlation of the satellites in view was not modelled (results 3.3).
- The job-order tests aim a late flush by counting pass handshakes (verification 1.10).
- A host job with FRESH = 0 pushed after a flush can be rejected, as Section 8.2 of the specification allows, so software must hold the snapshot with SNAP_CTRL.RETAIN (verification 1.10).
- Section 6.5 lets a commit whose access cycle falls in the strobe cycle of a block's final slot, or up to 7 core cycles after it, take effect at that block or the next, because Section 4.6 bounds the sample delivery delay but does not fix it. The engine testbench checks the block of effect with two cycles of slack, so the boundary cycle itself is not checked.
- The capture-abort tests accept either outcome of an abort near sample 0, do not check the 64-cycle record limit at the top level, and do not drive an abort against the last sample, with ABORT in the same write, with a job taken for the next search or at the end of the running job. The job-queue proofs model the snapshot unit as a free input that does not clear its capturing flag after an abort (verification 1.10 and 6.3).
- A SNAP power-up already under way at a capture abort completes before the power request falls (Section 8.10.1).
- A write to AGC_WINDOW can end the running window one slot early and raise an AGC interrupt for the short window (Section 4.5), because the window restarts at the first slot strobed two cycles after the write.
- `top_records_lost` needs at least one timemark lost outside a sleep, which depends on how long EVENT records wait behind the epoch records of 24 channels, a wait the specification does not give (verification 1.10).
- No top-level test sets MEAS_EN after the set so that the lead of Section 5.2 alone would place its first epoch before the resume block, because receiver time at the set cannot be chosen from the pins. `tb_tbase_meas_after_set` checks that case on the unit (verification 1.15).
- The latch checker `a_latch_flag_matches` accepts the latch flag on a report of a block whose broadcast a MEAS_EN clear withdrew, and also after a clear in the very cycle in which the epoch closes, where no further report can come. No assertion checks the reverse, a report without the latch flag for a block that started with the broadcast valid.
- The PPS tests place a write before the `set` strobe of a wake only by aiming it from the tick step, so the strobe cycle and the cycle after it are hit only where a write lands. The clears of PPS_CTRL.EN in each cycle around the end of the move are made on the unit by `tb_tbase_pps_wake_enable` (verification 1.10).
- `top_sbas_bits` compares the GEN field of BITS records with the generation of the channel's dumps and MEAS records, not with the value counted from reset that Section 6.5 of the specification gives (verification 1.10).
- TMARK_LO and TMARK_HI have no copy taken at the first read, unlike RXTIME_LO and RXTIME_HI, so a timemark that comes between the two reads gives a value made of two marks. The TIMEMARK EVENT record carries the value whole. This was found by reading `mnm_host` and has not been simulated.
