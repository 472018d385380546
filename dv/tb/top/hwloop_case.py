#!/usr/bin/env python3
# ==============================================================================
# hwloop_case.py : top-level hardware-loop stimulus and checks
# ==============================================================================

import argparse
import dataclasses
import json
import math
import os
import pickle
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "trkeng"))

import trk_case  # noqa: E402
from mnm_model import acq, fe, gold, hwloop, records, samples, sky, tbase, trk  # noqa: E402

BLOCK = trk.BLOCK
SLOTS_PER_BLOCK = 256
SLOTS_PER_MS = sky.SLOTS_PER_MS
MASK32 = trk.MASK32
UPDATE_DELAY = hwloop.UPDATE_DELAY_BLOCKS
GPS_BIT_MS = 20
SNAPSHOT_SLOTS = 8
ACC_KEYS = ("p_i", "p_q", "e_i", "e_q", "l_i", "l_q", "ve_i", "ve_q", "vl_i", "vl_q")
JOB_WORDS = 7
JOB_FIELDS = ("bin_count", "checkpoint_spacing", "doppler_centre", "doppler_step", "energy_shift", "fresh_capture",
              "g2_init", "mode", "segment_count", "segment_length", "tag", "threshold_coarse", "threshold_fine")
EVENT_CAPTURE = 2

# The testbench compares the sample path output with the first samples of
# the model's stream only, as many as its stream memory holds.
PROBE_SAMPLES = 1 << 22


# ------------------------------------------------------------------------------
# Stimulus
# ------------------------------------------------------------------------------

def loop_registers(entries):
    """Loop and bit-stage registers of the case, by name, in case order."""
    out = {}
    for kind, values in entries:
        if kind == "reg":
            for name, value in values.items():
                if name not in hwloop.LOOP_REGISTERS:
                    raise ValueError(f"unknown loop register {name}")
                out[name] = int(value) & MASK32
    return out


def host_job(values, made):
    """A host job of a case line: one exhaustive search of a snapshot with
    FRESH = 0, centred on a satellite's Doppler or on a given one."""
    prn = int(values["prn"])
    doppler = float(values.get("doppler", 0.0))
    if "sat" in values:
        doppler = float(made.satellites[int(values["sat"])].doppler)
    return acq.Job(g2_init=gold.g2_init(prn), tag=int(values["tag"]), doppler_centre=acq.doppler_word(doppler),
                   doppler_step=acq.doppler_word(float(values.get("step_hz", 500.0))),
                   bins=int(values.get("bins", 1)), segment_length=int(values.get("length", 2046)),
                   segment_count=int(values.get("count", 1)))


def top_prep(args):
    entries = trk_case.read_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    top = trk_case.first(entries, "top")
    time_start = int(top["time_start"])
    period = int(top.get("period_ms", 0))
    first_epoch = int(top.get("first_epoch_ms", 0)) * SLOTS_PER_MS
    made = trk_case.sky_from_case(entries)

    # Satellites that end, in sky time
    stops = [values.get("stop_ms") for kind, values in entries if kind == "sat"]
    for sat, stop in zip(made.satellites, stops):
        if stop is not None:
            sat.stop_slot = int(round(float(stop) * SLOTS_PER_MS))

    stimulus, tracking = trk_case.tracking_stream(made, time_start)
    samples.write(os.path.join(args.out, "stimulus.bin"), stimulus)
    trk_case.write_stream(args.out, tracking[:PROBE_SAMPLES])
    np.asarray(tracking, dtype=np.uint8).tofile(os.path.join(args.out, "tracking_all.bin"))
    with open(os.path.join(args.out, "truth.json"), "w") as handle:
        json.dump(sky.truth(made), handle)

    # Programs for a few candidate blocks around each intended one
    rng = trk_case.case_rng(entries, 2)
    programs = []
    loop_init = []
    for kind, values in entries:
        if kind != "channels":
            continue
        channels = trk_case.channel_list(values["list"])
        block = int(values["block"])
        step = int(values.get("step", 2))
        for index, channel in enumerate(channels):
            line = dict(values)
            line["sat"] = index
            intended = block + index * step
            for candidate in range(intended, intended + 6):
                program = trk_case.program_for(line, made, candidate, time_start, rng)
                program.reacq_enable = bool(int(values.get("reacq", 0)))
                program.sbas = bool(int(values.get("sbas", 0)))
                programs.append([channel, candidate] + trk_case.register_row(program))
            loop_init.append((channel, intended, float(made.satellites[index].doppler), index))
    with open(os.path.join(args.out, "programs.txt"), "w") as handle:
        for row in programs:
            handle.write(" ".join(str(int(value)) for value in row) + "\n")

    host_jobs = [host_job(values, made) for kind, values in entries if kind == "job"]
    with open(os.path.join(args.out, "host_jobs.txt"), "w") as handle:
        for job in host_jobs:
            handle.write(" ".join(str(word) for word in job.registers()[:JOB_WORDS]) + "\n")

    registers = loop_registers(entries)
    with open(os.path.join(args.out, "loop_regs.txt"), "w") as handle:
        for name, value in registers.items():
            handle.write(f"{hwloop.LOOP_REGISTERS[name][0]} {value}\n")

    end_slot = int(round(float(top["end_ms"]) * SLOTS_PER_MS))
    settings = {
        "time_start": time_start,
        "period_ms": period,
        "first_epoch": first_epoch,
        "meas_write": first_epoch - SLOTS_PER_MS // 2 if period else 0,
        "end_slot": end_slot,
        "horizon": end_slot // SLOTS_PER_BLOCK - 8,
        "ring_size": int(top.get("ring_size", 1024)),
        "bit_ring_size": int(top.get("bit_ring_size", 64)),
        "dummy_slots": int(top.get("dummy_slots", 2048)),
        "loss_channel": int(top.get("loss_channel", -1)),
        "acq_bins": int(top.get("acq_bins", 41)),
        "host_jobs": len(host_jobs),
        "jobs_slot": int(round(float(top.get("jobs_ms", 0)) * SLOTS_PER_MS)),
        "reacq_refusals": int(top.get("refusals", 0)),
        "aborted_job": int(top.get("aborted_job", -1)),
    }
    if settings["horizon"] * BLOCK + 8 * BLOCK > tracking.size:
        raise ValueError("sky shorter than the run")
    with open(os.path.join(args.out, "top.txt"), "w") as handle:
        for key, value in settings.items():
            handle.write(f"{key} {value}\n")
    plan = {
        "case": os.path.basename(args.case),
        "settings": settings,
        "registers": registers,
        "loop_init": loop_init,
        "stops": {index: sat.stop_slot for index, sat in enumerate(made.satellites) if sat.stop_slot is not None},
        "checks": {values.get("name"): values for kind, values in entries if kind == "check"},
        "host_jobs": [dataclasses.asdict(job) for job in host_jobs],
    }
    with open(os.path.join(args.out, "plan.json"), "w") as handle:
        json.dump(plan, handle, indent=1)
    print(f"hwloop_case: {len(made.satellites)} satellites, {len(loop_init)} channels, "
          f"{stimulus.size} slots from {time_start}")
    return 0


# ------------------------------------------------------------------------------
# Checks against the fixed-point model
# ------------------------------------------------------------------------------

def generation_offsets(commits, rtl_dumps):
    """Per channel, the RTL generation minus the model's, which counts FULL
    commits from 1. The generation after reset is not specified."""
    offsets = {}
    for row in rtl_dumps:
        channel, generation, block = row[1], row[2], row[3]
        if channel in offsets:
            continue
        fulls = sum(1 for commit in commits if commit.kind == trk.FULL and commit.channel == channel
                    and commit.block <= block)
        offsets[channel] = (generation - fulls) & 0xFF
    return offsets


def compare_prefix(tally, name, got, want, spare=1):
    """Records that the RTL may have made after the model's horizon are
    allowed at the end of the list."""
    trk_case.compare_lists(tally, name, got[:len(want)], want)
    tally.check(len(want) <= len(got) <= len(want) + spare, f"{name}: {len(got)} entries, {len(want)} expected")


def check_dumps(tally, closed, rtl_dumps, offsets, horizon):
    want = {}
    for dump in closed.dumps:
        row = [(dump["generation"] + offsets.get(dump["channel"], 0)) & 0xFF]
        row += [int(dump[key]) for key in ("block", "position", "host_loop", "sbas", "reacq_enable", "carr_freq",
                                           "code_rate")]
        row += [int(dump[key]) for key in ACC_KEYS]
        want.setdefault(dump["channel"], []).append(row)
    got = {}
    for row in rtl_dumps:
        if row[3] <= horizon:
            got.setdefault(row[1], []).append(row[2:20])
    total = 0
    for channel in sorted(set(want) | set(got)):
        total += len(want.get(channel, []))
        trk_case.compare_lists(tally, f"channel {channel} dumps (generation, block, position, host_loop, sbas, "
                               "reacq_enable, carr_freq, code_rate, P E L VE VL)", got.get(channel, []),
                               want.get(channel, []))

    # Once each and in epoch order, over the whole run
    for channel in sorted({row[1] for row in rtl_dumps}):
        samples_seen = [row[3] * BLOCK + row[4] for row in rtl_dumps if row[1] == channel]
        tally.check(all(b > a for a, b in zip(samples_seen, samples_seen[1:])),
                    f"channel {channel} dumps repeated or out of epoch order")
    tally.note(f"{total} dumps compared bit for bit, {len(rtl_dumps)} seen on the dump interface")


def check_updates(tally, closed, rtl_updates, offsets, horizon):
    want = {}
    for update in closed.updates:
        channel = update["channel"]
        want.setdefault(channel, []).append([(update["generation"] + offsets.get(channel, 0)) & 0xFF,
                                             update["target_block"], update["carr_freq"], update["code_rate"]])
    got = {}
    for row in rtl_updates:
        channel, generation, target, freq, rate, processed = row[:6]
        if target - UPDATE_DELAY > horizon:
            continue
        got.setdefault(channel, []).append([generation, target, freq, rate])
        tally.check(processed < target, f"channel {channel} update for block {target} arrived while block "
                    f"{processed} was processed")
    total = 0
    for channel in sorted(set(want) | set(got)):
        total += len(want.get(channel, []))
        trk_case.compare_lists(tally, f"channel {channel} loop updates (generation, target, carr_freq, code_rate)",
                               got.get(channel, []), want.get(channel, []))
    tally.note(f"{total} loop updates compared bit for bit")


def check_records(tally, expected, got_meas, got_bits):
    """MEAS_HDR and MEAS, BITS and LOSS_LOCK records against the model."""
    want = [record.without_seq() for record in expected["tbase"]]
    have = [record.without_seq() for record in got_meas if record.type in (records.MEAS_HDR, records.MEAS)]
    trk_case.compare_lists(tally, "MEAS_HDR and MEAS records", have[:len(want)], want)
    tally.check(len(want) > 0, "no measurement epoch expected")
    tally.note(f"{sum(1 for r in expected['tbase'] if r.type == records.MEAS_HDR)} measurement epochs compared, "
               f"{len(want)} records")

    channels = sorted(set(expected["bits"]) | {record.channel for record in got_bits})
    for channel in channels:
        want = [record.without_seq() for record in expected["bits"].get(channel, [])]
        have = [record.without_seq() for record in got_bits if record.channel == channel]
        compare_prefix(tally, f"channel {channel} BITS records", have, want)
    tally.note(f"{sum(len(value) for value in expected['bits'].values())} BITS records expected, "
               f"{len(got_bits)} seen")

    losses = [record for record in got_meas if record.type == records.EVENT
              and records.decode_event(record)["code"] == records.EVENT_LOSS_LOCK]
    want_losses = {}
    for channel, entries in expected["events"].items():
        want_losses[channel] = [record.without_seq() for record in entries if record.type == records.EVENT]
    for channel in sorted(set(want_losses) | {record.channel for record in losses}):
        have = [record.without_seq() for record in losses if record.channel == channel]
        compare_prefix(tally, f"channel {channel} EVENT LOSS_LOCK records", have, want_losses.get(channel, []))
    return losses


def check_jobs(tally, closed, rtl_jobs):
    want = []
    for result in closed.results:
        job = result.acq_job
        if job is not None:
            want.append([int(job[key]) for key in JOB_FIELDS] + [int(job["accepted"])])
    have = [row[:len(JOB_FIELDS) + 1] for row in rtl_jobs]
    compare_prefix(tally, "reacquisition offers (acq_job_t fields, taken)", have, want)
    return want


# ------------------------------------------------------------------------------
# Checks against the sky truth
# ------------------------------------------------------------------------------

def meas_series(got_meas):
    """Per channel, (latch time, decoded MEAS) in epoch order."""
    series = {}
    header = None
    for record in got_meas:
        if record.type == records.MEAS_HDR:
            header = records.decode_meas_hdr(record)
        elif record.type == records.MEAS and header is not None:
            meas = records.decode_meas(record)
            series.setdefault(meas["channel"], []).append((header["latch_time"], meas))
    return series


def carrier_residual(sat, time_start, latch_time, meas, slot_of=None):
    slot = (latch_time - time_start if slot_of is None else slot_of(latch_time)) + 1.5
    return meas["carrier_cycles"] + meas["carr_phase"] / 2**32 - float(sat.carrier_cycles_at(slot))


# Chip rate over which the other satellites' power counts as noise, and the
# signal-to-noise loss of the sample path in the C/N0 offset
CHIP_RATE_HZ = 1.023e6
CN0_PATH_DB = 31.75
CN0_MIN_WINDOW = 32


def cn0_reference(made, sat_index):
    """C/N0 that the estimate approaches, C / (N0 + I0), with the power of
    every other satellite of the sky spread over the chip rate."""
    ratios = [10.0 ** (sat.cn0 / 10.0) for sat in made.satellites]
    others = sum(ratios) - ratios[sat_index]
    return 10.0 * math.log10(ratios[sat_index] / (1.0 + others / CHIP_RATE_HZ))


def cn0_sigma(cn0, window):
    """Standard deviation of one estimate in dB."""
    rho = 10.0 ** ((cn0 - CN0_PATH_DB) / 10.0)
    return 4.34 * math.sqrt((rho * rho + 4.0 * rho + 2.0) / window) / rho


def lock_checks(tally, plan, made, series, starts):
    """Lock flags and C/N0 of every MEAS record once the loops have settled,
    up to the end of a satellite's signal. With cn0_mean_db the mean of the
    nonzero estimates from cn0_from_ms after the FULL commit must lie that
    close to the reference C/N0 and each estimate within cn0_sigmas standard
    deviations more, otherwise every estimate within cn0_below_db and
    cn0_above_db of the sky."""
    limits = plan["checks"].get("lock", {})
    settle = float(limits.get("settle_ms", 100.0)) * SLOTS_PER_MS
    sync_ms = float(limits.get("sync_ms", 0.0)) * SLOTS_PER_MS
    below = float(limits.get("cn0_below_db", 5.0))
    above = float(limits.get("cn0_above_db", 2.0))
    mean_db = limits.get("cn0_mean_db")
    sigmas = float(limits.get("cn0_sigmas", 4.0))
    cn0_from = float(limits.get("cn0_from_ms", 0.0)) * SLOTS_PER_MS
    window = 1 << hwloop.LoopConfig.from_registers(plan["registers"]).cn0_log
    if mean_db is not None:
        tally.check(window >= CN0_MIN_WINDOW, f"C/N0 window of {window} dumps for the accuracy check",
                    f"specified from {CN0_MIN_WINDOW}")
    time_start = plan["settings"]["time_start"]
    for channel, _, _, sat_index in plan["loop_init"]:
        sat = made.satellites[sat_index]
        stop = sat.stop_slot + time_start if sat.stop_slot is not None else None
        first = starts[channel] * SLOTS_PER_BLOCK + settle
        rows = [(time, meas) for time, meas in series.get(channel, []) if time >= first
                and (stop is None or time < stop)]
        if not tally.check(len(rows) >= 2, f"channel {channel}: too few measurements to judge lock"):
            continue
        unlocked = [time for time, meas in rows if not (meas["phase_lock"] and meas["code_lock"])]
        tally.check(not unlocked, f"channel {channel}: phase or code lock flag clear after settling",
                    f"at receiver time {unlocked[:3]}")
        if sync_ms:
            late = [time for time, meas in rows if time >= first + sync_ms and not meas["bit_sync"]]
            tally.check(not late, f"channel {channel}: BIT_SYNC clear {sync_ms / SLOTS_PER_MS:.0f} ms after settling",
                        f"at receiver time {late[:3]}")
        estimates = [meas["cn0"] / 256.0 for time, meas in rows
                     if meas["cn0"] and time >= starts[channel] * SLOTS_PER_BLOCK + cn0_from]
        if not tally.check(len(estimates) >= 1, f"channel {channel}: no C/N0 estimate after settling"):
            continue
        low, high = min(estimates), max(estimates)
        if mean_db is None:
            tally.check(low >= sat.cn0 - below and high <= sat.cn0 + above,
                        f"channel {channel}: C/N0 {low:.2f} to {high:.2f} dB-Hz against the sky's {sat.cn0:.1f}",
                        f"allowed {below} dB below to {above} dB above")
            print(f"figure: channel {channel} C/N0 {low:.2f} to {high:.2f} dB-Hz "
                  f"(sky {sat.cn0:.1f}) over {len(estimates)} MEAS records, lock flags set in {len(rows)} records")
            continue

        # Mean and spread against the reference of the whole sky
        reference = cn0_reference(made, sat_index)
        spread = float(mean_db) + sigmas * cn0_sigma(reference, window)
        mean = float(np.mean(estimates))
        tally.check(abs(mean - reference) <= float(mean_db),
                    f"channel {channel}: mean C/N0 {mean:.2f} dB-Hz against {reference:.2f}",
                    f"sky {sat.cn0:.1f} with the other satellites as noise, allowed {mean_db} dB")
        tally.check(reference - spread <= low and high <= reference + spread,
                    f"channel {channel}: C/N0 {low:.2f} to {high:.2f} dB-Hz against {reference:.2f}",
                    f"allowed {spread:.2f} dB, {mean_db} dB and {sigmas:g} sigma of a {window}-dump window")
        print(f"figure: channel {channel} C/N0 mean {mean:.2f} dB-Hz, {low:.2f} to {high:.2f}, against "
              f"{reference:.2f} (sky {sat.cn0:.1f}) over {len(estimates)} MEAS records, lock flags set in "
              f"{len(rows)} records")


def bit_checks(tally, plan, made, series, got_bits, slot_of=None):
    """BITS records against the navigation bits of the sky. The carrier
    phase of the MEAS records against the truth, taken modulo one cycle,
    tells whether the PLL settled on the signal's phase (bits equal the
    symbols) or half a cycle off it (every bit inverted). slot_of maps
    receiver time to the sky slot, which is time - time_start without a
    sleep. With contiguous=1 in the case's check, each record must also
    take up the bit numbers and the sky's symbols where the one before it
    ended, from bit 0 of the generation."""
    time_start = plan["settings"]["time_start"]
    slot_of = slot_of or (lambda time: time - time_start)
    minimum = int(plan["checks"].get("bits", {}).get("records", 1))
    contiguous = bool(int(plan["checks"].get("bits", {}).get("contiguous", 0)))
    for channel, _, _, sat_index in plan["loop_init"]:
        sat = made.satellites[sat_index]
        period = sat.nav_period
        mine = [records.decode_bits(record) for record in got_bits if record.channel == channel]
        if not tally.check(len(mine) >= minimum, f"channel {channel}: {len(mine)} BITS records",
                           f"at least {minimum} expected") or not mine:
            continue
        tally.check(all(entry["sbas"] == (sat.nav == "sbas") for entry in mine),
                    f"channel {channel}: BITS record SBAS flag", f"satellite navigation {sat.nav}")
        before = mine[0]["time"] + mine[0]["count"] * period * SLOTS_PER_MS
        locked = [(time, meas) for time, meas in series.get(channel, []) if meas["phase_lock"] and time < before]
        if not tally.check(len(locked) >= 2, f"channel {channel}: no phase-locked MEAS record to resolve the sign"):
            continue
        residual = np.array([carrier_residual(sat, time_start, time, meas, slot_of) for time, meas in locked])
        centre = float(np.angle(np.mean(np.exp(2j * np.pi * residual))) / (2 * np.pi))
        inverted = abs(centre) > 0.25
        mismatched = 0
        total = 0
        following = None
        for entry in mine:
            count = entry["count"]
            tally.check(count == 32 or (1 <= count < 32 and entry["bits"] >> count == 0),
                        f"channel {channel}: BITS record at {entry['time']} holds {count} bits and no bit past them",
                        f"bits 0x{entry['bits']:08x}")
            # The record time is the epoch sample that starts the first bit.
            slot = slot_of(entry["time"]) + 1.5
            chips, fraction = sat.code_position(np.int64(math.floor(slot)))
            whole = int(chips) + float(fraction)
            epoch = int(round(whole / gold.CODE_LENGTH))
            offset = whole - epoch * gold.CODE_LENGTH
            tally.check(abs(offset) < 1.0, f"channel {channel}: BITS record time {entry['time']} is "
                        f"{offset:.2f} chip from a code epoch")
            tally.check((epoch + sat.symbol_offset) % period == 0,
                        f"channel {channel}: BITS record time {entry['time']} not on a bit edge",
                        f"code epoch {epoch}, symbol offset {sat.symbol_offset}")
            first_symbol = (epoch + sat.symbol_offset) // period
            if contiguous:
                number, symbol = following or (0, first_symbol)
                tally.check(entry["first_bit"] == number and first_symbol == symbol,
                            f"channel {channel}: BITS record at {entry['time']} starts at bit {entry['first_bit']} "
                            f"and sky symbol {first_symbol}", f"bit {number} and symbol {symbol} expected")
                tally.check(count == 32, f"channel {channel}: BITS record at {entry['time']} holds {count} bits",
                            "32 expected in a run without sleep")
                following = ((entry["first_bit"] + count) & MASK32, first_symbol + count)
            for index in range(min(count, 32)):
                want = sat.symbols[first_symbol + index] ^ int(inverted)
                have = (entry["bits"] >> index) & 1
                total += 1
                mismatched += int(have != want)
        tally.check(mismatched == 0, f"channel {channel}: {mismatched} of {total} bits differ from the sky",
                    f"carrier {'inverted' if inverted else 'upright'}, phase centre {centre:.3f} cycle")
        print(f"figure: channel {channel} {total} {'SBAS symbols' if sat.nav == 'sbas' else 'bits'} in "
              f"{len(mine)} {'contiguous ' if contiguous else ''}BITS records equal the sky's navigation data "
              f"({'inverted' if inverted else 'upright'}, carrier phase centre {centre:+.3f} cycle)")


def generation_checks(tally, plan, commits, rtl_dumps, got_meas, got_bits):
    """The GEN field of every BITS record against the generation of its
    channel, which a channel with one FULL commit keeps for the whole run.
    The same generation must be carried by the channel's dumps on the loop
    interface and by its MEAS records in the measurement ring. Its value
    after reset is not specified, so it is not compared with a number."""
    for channel, _, _, _ in plan["loop_init"]:
        fulls = sum(1 for commit in commits if commit.kind == trk.FULL and commit.channel == channel)
        if not tally.check(fulls == 1, f"channel {channel}: {fulls} FULL commits", "one expected"):
            continue
        dumps = {row[2] for row in rtl_dumps if row[1] == channel}
        meas = {record.generation for record in got_meas if record.type == records.MEAS and record.channel == channel}
        bits = [record.generation for record in got_bits if record.type == records.BITS and record.channel == channel]
        tally.check(len(dumps) == 1, f"channel {channel}: dump generations {sorted(dumps)}", "one expected")
        tally.check(meas == dumps, f"channel {channel}: MEAS record generations {sorted(meas)}",
                    f"dump generations {sorted(dumps)}")
        if not tally.check(len(bits) >= 2, f"channel {channel}: {len(bits)} BITS records for the generation check"):
            continue
        matched = 0
        for index, generation in enumerate(bits):
            matched += tally.check({generation} == dumps, f"channel {channel}: BITS record {index} generation "
                                   f"{generation}", f"dump generations {sorted(dumps)}, MEAS generations {sorted(meas)}")
        if matched == len(bits) and meas == dumps:
            print(f"figure: channel {channel} {len(bits)} BITS records carry generation {bits[0]}, as its dumps and "
                  f"MEAS records do")


def capture_times(got_meas):
    """Snapshot number to capture time, from the EVENT CAPTURE records."""
    captures = {}
    for record in got_meas:
        if record.type == records.EVENT:
            event = records.decode_event(record)
            if event["code"] == EVENT_CAPTURE:
                captures[event["value"]] = event["time"]
    return captures


def model_acq_record(tally, stimulus, time_start, t0, search, snapshot):
    """The search model's ACQ record of a job on the snapshot captured at t0,
    or None if the model's snapshot stream does not start there."""
    count = search.pass_samples
    placed = fe.place(stimulus, [fe.Segment(time_start, 0, stimulus.size)], (count + 1) * SNAPSHOT_SLOTS,
                      first_slot=t0)
    path = fe.run(placed, fe.FeConfig(), first_slot=t0)
    if not tally.check(path.snapshot_first * SNAPSHOT_SLOTS == t0 or path.snapshot_first == 0,
                       "snapshot stream of the model starts at the capture"):
        return None
    return acq.run_job(search, path.snapshot[:count], snapshot=snapshot).record()


def compare_acq(tally, what, record, want):
    """An ACQ record against the model's, with the cycle count left out."""
    have = records.Record(list(record.words))
    have.words[2] &= 0xFF
    want.words[2] &= 0xFF
    trk_case.compare_lists(tally, f"{what} (cycles left out)", [have.without_seq()], [want.without_seq()])


def host_job_checks(tally, plan, case_dir, got_meas):
    """ACQ records of the host jobs, in push order. The aborted job is checked
    for the fields that do not depend on the cycle of the abort, the others
    against the search model on the host snapshot."""
    time_start = plan["settings"]["time_start"]
    stimulus = samples.read(os.path.join(case_dir, "stimulus.bin"))
    captures = capture_times(got_meas)
    jobs = plan["host_jobs"]
    results = [record for record in got_meas if record.type == records.ACQ and record.generation < hwloop.REACQ_TAG]
    tally.check(len(results) == len(jobs), f"{len(results)} ACQ records of host jobs", f"{len(jobs)} pushed")
    aborted = int(plan["settings"].get("aborted_job", -1))
    snapshot = None
    for index, (record, fields) in enumerate(zip(results, jobs)):
        decoded = records.decode_acq(record)
        tally.check(decoded["tag"] == fields["tag"], f"host ACQ record {index} tag 0x{decoded['tag']:02x}",
                    f"job tag 0x{fields['tag']:02x}")
        snapshot = decoded["snapshot"] if snapshot is None else snapshot
        tally.check(decoded["snapshot"] == snapshot, f"host job 0x{fields['tag']:02x} on snapshot "
                    f"{decoded['snapshot']}", f"first host job on {snapshot}")
        if index == aborted:
            tally.check(decoded["status"] == 2 and decoded["step"] == 0 and (record.words[1] >> 29) == 0,
                        f"host job 0x{fields['tag']:02x} ended aborted in the exhaustive search",
                        f"status {decoded['status']}, step {decoded['step']}, factor {record.words[1] >> 29}")
            continue
        if not tally.check(snapshot in captures, f"EVENT CAPTURE of snapshot {snapshot} in the ring"):
            continue
        want = model_acq_record(tally, stimulus, time_start, captures[snapshot], acq.Job(**fields), snapshot)
        if want is None:
            continue
        compare_acq(tally, f"ACQ record of host job tag 0x{fields['tag']:02x}", record, want)
        status = {0: "detected", 1: "not detected", 2: "aborted", 3: "rejected"}[decoded["status"]]
        print(f"figure: host job tag 0x{fields['tag']:02x} on snapshot {snapshot}: {status}, "
              f"E1 {decoded['energies'][0]}, E5 {decoded['energies'][4]}")


def reacq_checks(tally, plan, case_dir, got_meas, jobs, losses):
    """The ACQ record of each reacquisition job against the search model run
    on the snapshot that its capture took."""
    time_start = plan["settings"]["time_start"]
    stimulus = samples.read(os.path.join(case_dir, "stimulus.bin"))
    captures = capture_times(got_meas)
    results = [record for record in got_meas if record.type == records.ACQ and record.generation >= hwloop.REACQ_TAG]
    taken = [job for job in jobs if job[-1]]
    tally.check(len(results) == len(taken), f"{len(results)} ACQ records of reacquisition jobs",
                f"{len(taken)} jobs taken")
    for record, job in zip(results, taken):
        fields = dict(zip(JOB_FIELDS, job))
        decoded = records.decode_acq(record)
        snapshot = decoded["snapshot"]
        if not tally.check(snapshot in captures, f"EVENT CAPTURE of snapshot {snapshot} in the ring"):
            continue
        t0 = captures[snapshot]
        loss_time = min((records.decode_event(loss)["time"] for loss in losses), default=0)
        tally.check(t0 > loss_time, f"snapshot {snapshot} captured at {t0}, before the loss of lock at {loss_time}")
        search = acq.Job(g2_init=fields["g2_init"], tag=fields["tag"], doppler_centre=fields["doppler_centre"],
                         doppler_step=fields["doppler_step"], bins=fields["bin_count"],
                         segment_length=fields["segment_length"], segment_count=fields["segment_count"],
                         checkpoint=fields["checkpoint_spacing"], energy_shift=fields["energy_shift"],
                         mode=fields["mode"], fresh=bool(fields["fresh_capture"]),
                         threshold_coarse=fields["threshold_coarse"], threshold_fine=fields["threshold_fine"])
        want = model_acq_record(tally, stimulus, time_start, t0, search, snapshot)
        if want is None:
            continue
        compare_acq(tally, f"ACQ record of job tag 0x{fields['tag']:02x}", record, want)
        status = {0: "detected", 1: "not detected", 2: "aborted", 3: "rejected"}[decoded["status"]]
        print(f"figure: reacquisition job tag 0x{fields['tag']:02x} on snapshot {snapshot} captured at receiver "
              f"time {t0}: {status}, E1 {decoded['energies'][0]}, E5 {decoded['energies'][4]}")


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

# ------------------------------------------------------------------------------
# Closed-loop run beside the simulation
# ------------------------------------------------------------------------------
# The testbench starts top-model in the background once the channels are
# committed and measurements are enabled. top-check uses its run only if the
# commits, the MEAS_EN write and the loop registers at the end of the
# simulation are the ones that it was made from.

def closed_inputs(case_dir, plan):
    read_rows = trk_case.read_rows
    return {"commits": read_rows(os.path.join(case_dir, "commits.log")),
            "writes": read_rows(os.path.join(case_dir, "writes.log")),
            "meas": read_rows(os.path.join(case_dir, "meas.log")),
            "horizon": plan["settings"]["horizon"],
            "registers": plan["registers"]}


def queue_after_refusals(refusals):
    """Acceptance by a job queue that the host keeps full through the first
    reacquisition offers and then frees."""
    offers = [0]

    def accepts(job):
        offers[0] += 1
        return offers[0] > refusals
    return accepts


def logged_commits(rows, writes):
    """Commits from the log. A DISABLE with a line in the write log carries
    its commit cycle, so the model places it against the dumps of its
    channel by that cycle (Section 7.12 of the specification)."""
    cycles = {(row[0], row[1]): row[2] for row in writes}
    commits = []
    for row in rows:
        commit = trk_case.commit_from_log(row)
        cycle = cycles.get((commit.block, commit.channel))
        if commit.kind == trk.DISABLE and cycle is not None:
            commit.write = (cycle, cycle)
        commits.append(commit)
    return commits


def check_disable_writes(tally, plan, writes, closed, expected, got_meas):
    """Block of effect of every timed DISABLE by its commit cycle, the
    offsets that the sweep reached, and the fixed outcomes it must show."""
    wrong = [row for row in writes if row[0] not in hwloop.commit_blocks((row[2], row[2]))]
    tally.check(not wrong, f"{len(wrong)} DISABLE commits took effect at a block that their commit cycle excludes",
                "first (block, channel, commit cycle) " + str(wrong[:1]))

    # The EVENT records of these channels show the outcome of each dump, so
    # none may be missing or extra at the end of the list
    losses = [record for record in got_meas if record.type == records.EVENT
              and records.decode_event(record)["code"] == records.EVENT_LOSS_LOCK]
    for channel in sorted({row[1] for row in writes}):
        want = [record.without_seq() for record in expected["events"].get(channel, [])
                if record.type == records.EVENT]
        have = [record.without_seq() for record in losses if record.channel == channel]
        trk_case.compare_lists(tally, f"channel {channel} EVENT LOSS_LOCK records with timed DISABLE commits", have,
                               want)
    spec = plan["checks"].get("disable_sweep")
    if spec is None:
        return
    channel = int(spec["channel"])
    offsets = {row[2] % hwloop.BLOCK_CYCLES for row in writes if row[1] == channel}
    missing = sorted(set(range(hwloop.BLOCK_CYCLES)) - offsets)
    tally.check(not missing, f"DISABLE of channel {channel} at {len(missing)} offsets never written",
                f"first {missing[:8]}")
    orders = getattr(closed, "disable_orders", [])
    sides = {"handled" if not order["ignored"] else "ignored" for order in orders if not order["open"]}
    tally.check(sides == {"handled", "ignored"}, "DISABLE commits against a dump handled and ignored for certain",
                f"have {sorted(sides)}")
    tally.note(f"{len(writes)} DISABLE commit cycles checked, channel {channel} at {len(offsets)} offsets, "
               f"fixed outcomes {sorted(sides)}")


def closed_run(case_dir, plan, inputs):
    horizon = inputs["horizon"]
    tracking = np.fromfile(os.path.join(case_dir, "tracking_all.bin"), dtype=np.uint8)
    stream = trk.Stream(tracking, 0)
    config = hwloop.LoopConfig.from_registers(plan["registers"])
    commits = logged_commits(inputs["commits"], inputs["writes"])
    in_range = [commit for commit in commits if commit.block <= horizon]
    epochs = tbase.epoch_slots(inputs["meas"][0][0], plan["settings"]["period_ms"], horizon * SLOTS_PER_BLOCK)
    latches = [tbase.latch_sample(slot) for slot in epochs]
    unit = hwloop.LoopUnit(config, queue_accepts=queue_after_refusals(plan["settings"].get("reacq_refusals", 0)))
    return hwloop.run_closed_loop(stream, in_range, horizon, unit=unit, latches=latches)


def top_model(args):
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    inputs = closed_inputs(args.dir, plan)
    # The loop unit holds a lambda and is not needed after the run
    run = closed_run(args.dir, plan, inputs)
    closed = dataclasses.replace(run, unit=None)
    closed.disable_orders = run.disable_orders
    partial = os.path.join(args.dir, "closed.pkl.part")
    with open(partial, "wb") as handle:
        pickle.dump({"inputs": inputs, "closed": closed}, handle, protocol=pickle.HIGHEST_PROTOCOL)
    os.replace(partial, os.path.join(args.dir, "closed.pkl"))
    print(f"hwloop_case: closed-loop run to block {inputs['horizon']} in {time.process_time():.0f} s of CPU")
    return 0


def closed_from_model(case_dir, plan, limit_s=7200):
    """The background run if it used the final inputs, or None."""
    running = os.path.join(case_dir, "closed.running")
    waited = 0
    while os.path.exists(running) and waited < limit_s:
        time.sleep(1)
        waited += 1
    path = os.path.join(case_dir, "closed.pkl")
    if not os.path.exists(path):
        return None
    with open(path, "rb") as handle:
        saved = pickle.load(handle)
    if saved["inputs"] != closed_inputs(case_dir, plan):
        print("hwloop_case: the background run used other inputs, running the model again")
        return None
    return saved["closed"]


def top_check(args):
    tally = trk_case.Tally()
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    settings = plan["settings"]
    horizon = settings["horizon"]
    read_rows = trk_case.read_rows
    tracking = np.fromfile(os.path.join(args.dir, "tracking_all.bin"), dtype=np.uint8)
    stream = trk.Stream(tracking, 0)
    config = hwloop.LoopConfig.from_registers(plan["registers"])
    made = sky.load_truth(os.path.join(args.dir, "truth.json"))

    writes = read_rows(os.path.join(args.dir, "writes.log"))
    commits = logged_commits(read_rows(os.path.join(args.dir, "commits.log")), writes)
    tally.check(len(commits) > 0, "commit log is empty")
    got_meas = records.read_hex(os.path.join(args.dir, "ring.hex"))
    got_bits = records.read_hex(os.path.join(args.dir, "bits.hex"))
    rtl_dumps = read_rows(os.path.join(args.dir, "dumps.log"))
    rtl_updates = read_rows(os.path.join(args.dir, "updates.log"))
    rtl_jobs = read_rows(os.path.join(args.dir, "jobs.log"))
    meas_rows = read_rows(os.path.join(args.dir, "meas.log"))
    tally.check(len(meas_rows) == 1, "MEAS_EN write logged")
    epochs = []
    if meas_rows:
        before, after = meas_rows[0][:2]
        epochs = tbase.epoch_slots(before, settings["period_ms"], horizon * SLOTS_PER_BLOCK)
        tally.check(epochs == tbase.epoch_slots(after, settings["period_ms"], horizon * SLOTS_PER_BLOCK),
                    "MEAS_EN write too close to an epoch boundary")

    steps = {(b.seq - a.seq) & 0xFF for a, b in zip(got_meas, got_meas[1:])}
    tally.check(steps <= {1}, "measurement ring SEQ does not step by one", f"steps {sorted(steps)}")
    steps = {(b.seq - a.seq) & 0xFF for a, b in zip(got_bits, got_bits[1:])}
    tally.check(steps <= {1}, "bit ring SEQ does not step by one", f"steps {sorted(steps)}")

    offsets = generation_offsets(commits, rtl_dumps)
    in_range = [commit for commit in commits if commit.block <= horizon]
    closed = closed_from_model(args.dir, plan) if epochs else None
    tally.note("model: closed-loop run " + ("made beside the simulation" if closed is not None else "made now"))
    if closed is None and epochs:
        closed = closed_run(args.dir, plan, closed_inputs(args.dir, plan))
    expected = hwloop.expected_records(stream, in_range, horizon, epochs, offsets, config=config, closed=closed)
    closed = expected["closed"]
    tally.note(f"model: {len(closed.dumps)} dumps, {len(closed.updates)} updates, "
               f"{sum(len(value) for value in expected['bits'].values())} BITS records up to block {horizon}")

    if writes:
        check_disable_writes(tally, plan, writes, closed, expected, got_meas)
    check_dumps(tally, closed, rtl_dumps, offsets, horizon)
    check_updates(tally, closed, rtl_updates, offsets, horizon)
    losses = check_records(tally, expected, got_meas, got_bits)
    jobs = check_jobs(tally, closed, rtl_jobs)

    series = meas_series(got_meas)
    starts = {}
    for commit in commits:
        if commit.kind == trk.FULL:
            starts[commit.channel] = commit.block
    if "lock" in plan["checks"]:
        lock_checks(tally, plan, made, series, starts)
    if "truth" in plan["checks"]:
        # The truth tolerances hold while a satellite is in the sky
        kept = dict(plan)
        kept["loop_init"] = [row for row in plan["loop_init"] if made.satellites[row[3]].stop_slot is None]
        got_tbase = [record for record in got_meas if record.type in (records.MEAS_HDR, records.MEAS)]
        trk_case.truth_checks(tally, args.dir, kept, got_tbase, commits)
    if "bits" in plan["checks"]:
        bit_checks(tally, plan, made, series, got_bits)
        if int(plan["checks"]["bits"].get("generation", 0)):
            generation_checks(tally, plan, commits, rtl_dumps, got_meas, got_bits)
    if jobs:
        reacq_checks(tally, plan, args.dir, got_meas, jobs, losses)
    if plan.get("host_jobs"):
        host_job_checks(tally, plan, args.dir, got_meas)
    refusals = settings.get("reacq_refusals", 0)
    refused = sum(1 for job in jobs if not job[-1])
    tally.check(refused == refusals, f"model refused {refused} reacquisition offers", f"{refusals} intended")
    return tally.done()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="hwloop_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("top-prep")
    command.add_argument("--case", required=True)
    command.add_argument("--out", required=True)
    command.set_defaults(handler=top_prep)
    command = commands.add_parser("top-model")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=top_model)
    command = commands.add_parser("top-check")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=top_check)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
