# ------------------------------------------------------------------------------
# test_hwloop.py  Hardware loops, lock, C/N0, bits and loss of lock
# ------------------------------------------------------------------------------

import math
import sys

import numpy as np

from check import expect, finish, run
import synthetic
from mnm_model import cn0, fe, hwloop, records, sky, tbase, trk

RATE = 0.4
SAMPLE_PATH_LOSS_DB = 1.75
SEED_BITS = [int(bit) for bit in np.random.default_rng(71).integers(0, 2, size=400)]


def steady(history, count):
    tail = history[-count:]
    carrier = np.array([row[2] for row in tail])
    code = np.array([row[3] for row in tail])
    locked = np.mean([row[1].phase_lock for row in tail])
    return carrier, code, locked


# ------------------------------------------------------------------------------
# Register decoding and arithmetic
# ------------------------------------------------------------------------------

def check_registers():
    config = hwloop.LoopConfig.from_registers()
    expect(abs(config.pll_k1.value - 6.121) < 0.001 and abs(config.pll_k2.value - 680.1) < 0.1
           and config.pll_k3.mantissa == 37786 and abs(config.fll_k1.value - 373.7) < 0.1
           and abs(config.dll_k1.value - 4198.4) < 0.1 and abs(config.code_aid.value - 42.556) < 0.001,
           "reset coefficients give the gains of the register table")
    expect(abs(config.pll_bit_k1.value - 0.2267) < 0.0001 and abs(config.pll_bit_k2.value - 75.57) < 0.01
           and abs(config.pll_bit_k3.value - 12595) < 0.5 and abs(config.fll_bit_k1.value - 14.95) < 0.01
           and abs(config.fll_bit_k2.value - 5601) < 0.5, "reset bit set gives the gains of the register table")
    expect(config.carrier_gains(1)[0] is config.pll_k1 and config.carrier_gains(20)[4] is config.fll_bit_k2
           and config.carrier_gains(2)[2] is config.pll_bit_k3, "bit intervals of 20 and 2 take the bit set")
    expect(config.fll_enable and not config.dll_order2 and not config.bit_update and config.lock_shift == 5
           and config.cn0_log == 6 and (config.plock_on, config.plock_off) == (128, 77)
           and (config.clock_on, config.clock_off) == (768, 410), "LOOP_CTRL and threshold reset fields")
    expect((config.bsync_count, config.bsync_margin, config.loss_cn0_min, config.loss_count, config.reacq_bins,
            config.reacq_length, config.reacq_segments) == (8, 4, 6400, 100, 5, 2046, 1),
           "bit sync, loss and reacquisition reset fields")
    computed = hwloop.bandwidth_registers()
    expect(all(computed[name] == hwloop.LOOP_REGISTERS[name][1] for name in computed),
           "reset coefficient words are the formulas at 15, 10 and 1 Hz, and 5 and 2 Hz for bits", computed)
    expect(hwloop.Coefficient(3, 1)(-1) == -2 and hwloop.Coefficient(3, 1)(1) == 1,
           "coefficient shift rounds toward minus infinity")
    for bad in ({"LOOP_CTRL": 0x00090501}, {"PLOCK_THR": 0x00810080}, {"NO_SUCH": 1}):
        try:
            hwloop.LoopConfig.from_registers(bad)
            expect(False, f"refused value {bad} rejected")
        except ValueError:
            expect(True, f"refused value {bad} rejected")


def check_log_and_cn0():
    worst = max(abs(hwloop.log_value(x) - 256 * math.log2(x)) for x in range(1, 1 << 16))
    # Half a table step of 5.7 plus the rounding of the table
    expect(worst < 6.5, "L(x) within 6.5/256 of 256 log2 x", worst)
    expect(hwloop.cn0_estimate(1000, 1000) == 0 and hwloop.cn0_estimate(10, 0) == 0,
           "C/N0 is 0 for S <= 0 or S_n = 0")
    value = hwloop.cn0_estimate(64 * 100 * 11, 64 * 100)
    expect(abs(value / 256 - 41.75) < 0.15, "signal to noise ratio of 10 per ms gives 40 dB-Hz and the 1.75 dB loss",
           value / 256)
    expect(hwloop.cn0_estimate(1 << 80, 1) == 65535, "C/N0 saturates at 65535")


def make_dump(acc, carr_freq=0x00123456, code_rate=0x40000000, generation=3, block=500, position=17,
              host_loop=False, channel=5):
    dump = {"channel": channel, "generation": generation, "block": block, "position": position,
            "host_loop": host_loop, "sbas": False, "reacq_enable": False, "carr_freq": carr_freq & 0xFFFFFFFF,
            "code_rate": code_rate}
    dump.update(zip(trk.ACC_NAMES, acc))
    return dump


def check_first_steps():
    # Prompt on the I axis and equal early and late give zero errors, so the
    # first update returns the dump's own rates.
    unit = hwloop.LoopUnit()
    result = unit.process_dump(make_dump([20000, 0, 9000, 0, 9000, 0, 300, -200, 100, 50], carr_freq=-5000))
    expect(result.first and result.update == {"channel": 5, "generation": 3, "target_block": 510,
                                              "carr_freq": (-5000) & 0xFFFFFFFF, "code_rate": 0x40000000},
           "first dump with zero errors keeps F and V", result.update)
    expect(result.interval.fll_valid is False and result.records == [], "no FLL and no records on a hardware loop")

    # Two dumps worked by hand from the register values at reset. The first
    # prompt lies at 45 degrees, so phase lock is not declared and the FLL
    # assists at the second.
    unit = hwloop.LoopUnit()
    first = unit.process_dump(make_dump([14000, 14000, 9000, 0, 9000, 0, 300, -200, 100, 50], carr_freq=-5000))
    acc = [16000, 9000, 9500, 1000, 8000, -500, 100, 300, -200, 100]
    second = unit.process_dump(make_dump(acc, carr_freq=first.update["carr_freq"], block=564, position=16))
    e_p1 = first.interval.e_p
    e_p, e_f, e_d = second.interval.e_p, second.interval.e_f, second.interval.e_d
    a = 50145 * e_p1 >> 13
    b = ((-5000) << 16) + a + (43529 * e_p1 >> 6)
    offset = trk.signed(first.update["carr_freq"] - (b >> 16), 32)
    e_g = e_f + (offset * 4092 >> 16)
    a += 50145 * e_p >> 13
    a_f = 47828 * e_g >> 7
    b += a + a_f + (43529 * e_p >> 6) + (56014 * e_g >> 1)
    carr_freq = ((b + 37786 * e_p) & ((1 << 48) - 1)) >> 16
    step = max(-(1 << 25), min((1 << 25) - 1, trk.signed(carr_freq - ((-5000) & 0xFFFFFFFF), 32)))
    code = (((0x40000000 << 16) + (33587 * e_d >> 3) + (43577 * step >> 10)) & ((1 << 48) - 1)) >> 16
    expect(not first.phase_lock and second.interval.fll_valid and e_f != 0 and e_d != 0 and offset != 0
           and unit.channels[5].a_f == a_f
           and (second.update["carr_freq"], second.update["code_rate"]) == (carr_freq, code),
           "second update equals the hand-worked steps of Sections 7.4 and 7.5",
           (second.update, carr_freq, code, e_p, e_f, e_d))

    # Lock filters and C/N0 window from the first dump of a generation
    unit = hwloop.LoopUnit(hwloop.LoopConfig.from_registers({"LOOP_CTRL": 0x00010501}))
    first = unit.process_dump(make_dump([20000, 0, 0, 0, 0, 0, 300, -200, 100, 50], host_loop=True))
    p = 20000 ** 2 >> 12
    n = (300 ** 2 + 200 ** 2 + 100 ** 2 + 50 ** 2) >> 13
    state = unit.channels[5]
    expect((state.p_f, state.q_f, state.n_f) == (p << 8, p << 8, n << 8) and first.phase_lock and first.code_lock
           and not first.cn0_valid, "filters set from the first dump and both locks declared", (state.p_f, n))
    second = unit.process_dump(make_dump([0, 20000, 0, 0, 0, 0, 300, -200, 100, 50], host_loop=True, block=564))
    q_f = (p << 8) + ((((-20000 ** 2) >> 12) << 8) - (p << 8) >> 5)
    expect(second.cn0_valid and state.q_f == q_f and second.phase_lock,
           "second dump filters with h = 5 and completes a window of two", (state.q_f, q_f))
    noise = (200 ** 2 + 50 ** 2) >> 12
    expect(second.cn0 == hwloop.cn0_estimate(2 * p, 2 * noise), "window C/N0 from S_p and the quadrature S_n",
           (second.cn0, hwloop.cn0_estimate(2 * p, 2 * noise)))
    kinds = [records.Record(words).type for _, words in second.records]
    expect(kinds == [records.DUMP, records.DISC] and second.update is None, "host-loop dump gives DUMP and DISC only")
    floating = hwloop.FloatLoop()
    results = [floating.process_dump(make_dump(acc, host_loop=True, block=block)) for acc, block in
               (([20000, 0, 0, 0, 0, 0, 300, -200, 100, 50], 500), ([0, 20000, 0, 0, 0, 0, 300, -200, 100, 50], 564))]
    expect(results[1].interval.fll_valid and results[1].records == [] and results[1].update is None,
           "float loop runs host-loop dumps without records")


def check_update_application():
    made = sky.make_preset("four_sats", "hwloop_updates", int(sky.SLOTS_PER_MS * 60))
    path = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    stream = trk.Stream(path.tracking, path.tracking_first)
    last_block = path.tracking.size // trk.BLOCK - 1
    sat = made.satellites[1]
    start = [trk.Commit(block=20, channel=1, kind=trk.FULL,
                        program=trk.program_from_truth(made, sat, 20, 0, 0, host_loop=False))]
    blocks = [dump["block"] for dump in hwloop.run_closed_loop(stream, start, last_block).dumps]

    # A RATE commit, then a FULL commit and a DISABLE while updates are in flight
    restart = blocks[5] + 4
    commits = start + [
        trk.Commit(block=blocks[2] + 20, channel=1, kind=trk.RATE, carr_freq=12345, code_rate=0x40000100),
        trk.Commit(block=restart, channel=1, kind=trk.FULL,
                   program=trk.program_from_truth(made, sat, restart, 0, 0, host_loop=False, doppler_error=30.0))]
    first_run = hwloop.run_closed_loop(stream, commits, last_block)
    stop = first_run.dumps[-3]["block"] + 6
    commits.append(trk.Commit(block=stop, channel=1, kind=trk.DISABLE))
    out = hwloop.run_closed_loop(stream, commits, last_block)
    dumps = out.dumps
    rate_block = blocks[2] + 20
    carried = all(later["carr_freq"] == update["carr_freq"] and later["code_rate"] == update["code_rate"]
                  for update, earlier, later in zip(out.updates, dumps, dumps[1:])
                  if update["applied"] and later["generation"] == earlier["generation"]
                  and not earlier["block"] < rate_block <= later["block"])
    expect(carried, "the next dump of a generation carries the applied update")
    dropped = [(update["generation"], update["target_block"]) for update in out.updates if not update["applied"]]
    expect(len(dropped) == 2 and dropped[0][0] == 1 and restart <= dropped[0][1] and dropped[1][1] >= stop,
           "updates of an old generation and after DISABLE are dropped", (dropped, restart, stop))
    after_rate = next(index for index, dump in enumerate(dumps) if dump["block"] > rate_block)
    expect(dumps[after_rate]["generation"] == 1 and not out.results[after_rate].first
           and out.results[after_rate].interval.fll_valid, "a RATE commit keeps the generation and the loop state")
    update = out.results[after_rate].update
    expect((dumps[after_rate]["carr_freq"], dumps[after_rate]["code_rate"]) == (12345, 0x40000100)
           and abs(trk.signed(update["carr_freq"] - out.updates[after_rate - 1]["carr_freq"], 32)) < 20000
           and dumps[after_rate + 1]["carr_freq"] == update["carr_freq"],
           "the loop ignores the rates of a RATE commit and its next update overrides them")
    restarted = next(index for index, dump in enumerate(dumps) if dump["generation"] == 2)
    expect(out.results[restarted].first and dumps[restarted]["carr_freq"] == commits[2].program.carr_freq & 0xFFFFFFFF,
           "the first dump after a FULL commit restarts the loop from the committed rates")


def sign_dumps(signs, channel=3, sbas=False, generation=1, first_block=1000):
    """Host-loop dumps 64 blocks apart with the given prompt signs."""
    out = []
    for index, sign in enumerate(signs):
        dump = make_dump([20000 * sign, 500, 0, 0, 0, 0, 300, -200, 100, 50], host_loop=True, channel=channel,
                         generation=generation, block=first_block + 64 * index, position=index % 64)
        dump["sbas"] = sbas
        out.append(dump)
    return out


def check_bit_sync_rules():
    # Bit edges at dumps with m mod 20 = 7, and one stray sign flip at m = 50
    bits = [int(bit) for bit in np.random.default_rng(5).integers(0, 2, size=80)]
    signs = [1 - 2 * bits[(m + 13) // 20] for m in range(1200)]
    signs[50] = -signs[49]
    signs[51] = signs[49]
    edges = [m for m in range(1, 1200) if signs[m] != signs[m - 1] and m % 20 == 7]
    unit = hwloop.LoopUnit()
    results = [unit.process_dump(dump) for dump in sign_dumps(signs)]
    sync = next(index for index, result in enumerate(results) if result.bit_sync)
    # Bins 10 and 11 hold one each, so bin 7 needs 8 counts and a lead of 4
    expect(sync == edges[7], "bit sync at the eighth edge in bin 7", (sync, edges[:9]))
    state = unit.bit_stage.channel(3)
    expect(state.lead == 7 and state.histogram[10] == 1 and state.histogram[11] == 1 and sum(state.histogram) == 10,
           "histogram bins", state.histogram)
    bit_records = [records.decode(records.Record(words)) for result in results for ring, words in result.records
                   if ring == hwloop.BIT_RING]
    first_bit = (sync + 13) // 20
    want = sum(bits[first_bit + index] << index for index in range(32))
    dump = sign_dumps(signs)[sync - 1]
    expect(len(bit_records) >= 1 and bit_records[0]["bits"] == want and bit_records[0]["first_bit"] == 0
           and bit_records[0]["time"] == 4 * (64 * dump["block"] + dump["position"]),
           "first BITS record from the synchronizing bit, timed at the epoch before it")
    expect(all(record["first_bit"] == 32 * index for index, record in enumerate(bit_records)) and
           [record["bits"] for record in bit_records[1:]] == [sum(bits[first_bit + 32 * k + i] << i for i in range(32))
                                                             for k in range(1, len(bit_records))],
           "later BITS records", len(bit_records))

    # A MARGIN of 0 is taken as 1, so the tie of dump 2 does not synchronize
    unit = hwloop.LoopUnit(hwloop.LoopConfig.from_registers({"BSYNC_CFG": 0x00000002}))
    results = [unit.process_dump(dump) for dump in sign_dumps([1, -1, 1, -1, -1, 1], sbas=True)]
    expect([result.bit_sync for result in results] == [False, False, False, True, True, True],
           "SBAS with COUNT 2 and MARGIN 0 synchronizes at the third transition",
           [result.bit_sync for result in results])

    # PLOCK_REQ skips a transition of a dump without phase lock (h = 0 makes
    # the lock detector follow each dump)
    config = hwloop.LoopConfig.from_registers({"BSYNC_CFG": 0x00010101, "LOOP_CTRL": 0x00060001})
    unit = hwloop.LoopUnit(config)
    dumps = sign_dumps([1, -1, 1])
    dumps[0]["p_q"] = dumps[1]["p_q"] = 20000
    results = [unit.process_dump(dump) for dump in dumps]
    expect([result.bit_sync for result in results] == [False, False, True] and unit.bit_stage.channel(3).lead == 2,
           "PLOCK_REQ skips a transition without phase lock", [result.phase_lock for result in results])

    # SBAS symbols of two code periods
    unit = hwloop.LoopUnit()
    symbols = [int(bit) for bit in np.random.default_rng(6).integers(0, 2, size=200)]
    signs = [1 - 2 * symbols[(m + 1) // 2] for m in range(380)]
    results = [unit.process_dump(dump) for dump in sign_dumps(signs, sbas=True)]
    sbas_records = [records.decode(records.Record(words)) for result in results for ring, words in result.records
                    if ring == hwloop.BIT_RING]
    sync = next(index for index, result in enumerate(results) if result.bit_sync)
    first = (sync + 1) // 2
    expect(sync % 2 == 1 and sbas_records and sbas_records[0]["sbas"]
           and sbas_records[0]["bits"] == sum(symbols[first + i] << i for i in range(32)),
           "SBAS symbol sync and record", sync)

    # A new generation restarts bit sync
    more = sign_dumps([1, -1] * 5, generation=2, first_block=200000)
    results = [unit.process_dump(dump) for dump in more]
    expect(not any(result.bit_sync for result in results[:1]) and unit.bit_stage.channel(3).count == 10,
           "a new generation clears bit sync")


def check_loss_rules():
    strong = [20000, 500, 0, 0, 0, 0, 300, -200, 100, 50]
    weak = [200, 50, 0, 0, 0, 0, 3000, -2000, 1000, 500]

    def run_pattern(pattern, host_loop=False, values=None):
        unit = hwloop.LoopUnit(hwloop.LoopConfig.from_registers(values or {"LOSS_CFG": 3 << 16,
                                                                           "LOOP_CTRL": 0x00060001}),
                               queue_accepts=lambda job: False)
        out = []
        for index, good in enumerate(pattern):
            dump = make_dump(strong if good else weak, host_loop=host_loop, block=1000 + 64 * index)
            dump["reacq_enable"] = True
            out.append(unit.process_dump(dump))
        return unit, out

    pattern = [1, 0, 0, 0, 0, 1, 0, 0, 0]
    unit, out = run_pattern(pattern)
    expect([result.loss_of_lock for result in out] == [False, False, False, True, False, False, False, False, True]
           and [result.lost for result in out] == [False, False, False, True, True, False, False, False, True],
           "loss declared at the third bad dump in a row, cleared by a good one",
           [(result.code_lock, result.loss_of_lock) for result in out])
    events = [records.decode(records.Record(words)) for result in out for ring, words in result.records]
    expect(len(events) == 2 and events[0]["reacq"] and not events[1]["reacq"]
           and unit.registers()["REACQ_REFUSED"] == 6 and unit.registers()["REACQ_PENDING"] == 1 << 5,
           "the second loss finds the refused job still pending and makes none", (events, unit.registers()))
    _, out = run_pattern(pattern, host_loop=True)
    expect(not any(result.loss_of_lock or result.lost for result in out), "no loss of lock in host-loop mode")
    _, out = run_pattern([1] * 4, values={"LOSS_CFG": (2 << 16) | 0x5000, "LOOP_CTRL": 0x00000001})
    expect([result.loss_of_lock for result in out] == [False, True, False, False] and out[0].code_lock,
           "C/N0 below CN0_MIN on every window of one dump makes dumps bad", [result.cn0 for result in out])

    # Windows of four dumps: the C/N0 rule applies from the first estimate on
    unit, out = run_pattern([1] * 8, values={"LOSS_CFG": (3 << 16) | 0x5000, "LOOP_CTRL": 0x00020001})
    events = [records.decode(records.Record(words)) for result in out for ring, words in result.records]
    expect([result.loss_of_lock for result in out] == [False] * 5 + [True, False, False]
           and len(events) == 1 and events[0]["cn0_valid"] and events[0]["cn0"] == out[5].cn0,
           "bad by C/N0 from the first estimate of the generation on, with CN0_VALID set", events)

    # With COUNT at 65535 the count saturates at COUNT, and only the dump that
    # brings it there declares. The count is preset to save 65,533 dumps.
    unit = hwloop.LoopUnit(hwloop.LoopConfig.from_registers({"LOSS_CFG": 0xFFFF << 16, "LOOP_CTRL": 0x00060001}))
    out = [unit.process_dump(make_dump(weak, block=1000))]
    unit.bit_stage.channel(5).bad_count = 65533
    out += [unit.process_dump(make_dump(weak, block=1064 + 64 * index)) for index in range(4)]
    expect([result.loss_of_lock for result in out] == [False, False, True, False, False]
           and unit.bit_stage.channel(5).bad_count == 65535,
           "a COUNT of 65535 is declared once and the saturated count declares no more",
           [result.loss_of_lock for result in out])


def check_bits_with_loss():
    # Every dump is bad once a C/N0 estimate exists, and LOSS_CFG.COUNT is
    # chosen so that the dump completing the first BITS record declares the
    # loss. The BITS record must come first (Section 10.5).
    bits = [int(bit) for bit in np.random.default_rng(9).integers(0, 2, size=80)]
    signs = [1 - 2 * bits[(m + 13) // 20] for m in range(1200)]
    dumps = sign_dumps(signs)
    for dump in dumps:
        dump["host_loop"] = False

    def run_with(loss_count):
        config = hwloop.LoopConfig.from_registers({"LOSS_CFG": (loss_count << 16) | 0xFFFF})
        unit = hwloop.LoopUnit(config)
        return [unit.process_dump(dict(dump)) for dump in dumps]

    results = run_with(0)
    completing = next(index for index, result in enumerate(results)
                      if any(ring == hwloop.BIT_RING for ring, _ in result.records))
    estimated = next(index for index, result in enumerate(results) if result.cn0_valid)
    expect(estimated < completing, "a C/N0 estimate exists before the first BITS record", (estimated, completing))
    results = run_with(completing - estimated + 1)
    made = [(ring, records.Record(words).type) for ring, words in results[completing].records]
    expect(made == [(hwloop.BIT_RING, records.BITS), (hwloop.MEAS_RING, records.EVENT)]
           and results[completing].loss_of_lock
           and not any(result.loss_of_lock for result in results[:completing]),
           "a dump that completes a BITS record and declares loss makes the BITS record first", made)


def check_meas_status():
    def result(block, phase_lock, code_lock, cn0, bit_sync=False):
        return hwloop.LoopResult(channel=4, generation=1, block=block, position=5, first=False, host_loop=True,
                                 phase_lock=phase_lock, code_lock=code_lock, cn0=cn0, bit_sync=bit_sync)

    history = hwloop.StatusHistory([result(100, True, True, 9000, True), result(164, False, True, 8000)])
    expect([history.meas_status(4, block) for block in (109, 110, 173, 174)]
           == [(0, 0), (7, 9000), (7, 9000), (2, 8000)] and history.meas_status(5, 176) == (0, 0),
           "MEAS status takes a dump at block k + D", [history.meas_status(4, block) for block in (109, 110, 173, 174)])
    expect(history.status_at(4, 109) == (False, False, 0) and history.status_at(4, 110) == (True, True, 9000),
           "loop status takes a dump at block k + D")

    report = trk.BlockReport(channel=4, block=112, generation=1, restart=False, wraps=0, epoch=False, latch=True)
    out = tbase.measurements([report], [112 * 256 + 4], status=history.meas_status)
    decoded = records.decode_meas(out[1])
    expect(decoded["phase_lock"] and decoded["code_lock"] and decoded["bit_sync"] and decoded["cn0"] == 9000
           and out[1].words[7] & 0xFFFF == 0, "MEAS record carries flags and C/N0", decoded)
    plain = tbase.measurements([report], [112 * 256 + 4])[1].words
    expect(plain[0] == out[1].words[0] & ~0xE000 and plain[1:7] == out[1].words[1:7] and plain[7] == 0,
           "MEAS status fields are 0 without a loop status", plain)


# ------------------------------------------------------------------------------
# Loops on synthetic dumps
# ------------------------------------------------------------------------------

def pull_in_channel(seed, cn0=45.0, error_hz=40.0):
    doppler = 1523.7
    return synthetic.SyntheticChannel(
        seed, cn0, doppler, synthetic.word(doppler + error_hz), synthetic.word(1.023e6 + doppler / 1540.0),
        code_error_chips=0.2, phase_cycles=0.3, rate_hz_per_s=RATE, bits=SEED_BITS)


def check_pull_in():
    history = synthetic.run(pull_in_channel(11), synthetic.loop_unit(), 1500)
    carrier, code, locked = steady(history, 300)
    expect(abs(carrier.mean()) < 0.3 and carrier.std() < 1.5, "carrier pulls in from 40 Hz to within 0.3 Hz",
           (carrier.mean(), carrier.std()))
    expect(abs(code.mean()) < 0.03 and code.std() < 0.05, "code pulls in from 0.2 chip", (code.mean(), code.std()))
    expect(locked > 0.95 and all(row[1].code_lock for row in history[-300:]), "phase and code lock held", locked)
    first_lock = next(index for index, row in enumerate(history) if row[1].phase_lock)
    expect(abs(history[first_lock][2]) < 10.0, "phase lock declared only once the carrier error is below 10 Hz",
           history[first_lock][2])
    updates = [row[1].update for row in history]
    expect(all(update["target_block"] == row[0]["block"] + 10 for update, row in zip(updates, history)),
           "every update aims at block k + 10")

    no_fll = synthetic.run(pull_in_channel(11, error_hz=8.0), synthetic.loop_unit({"LOOP_CTRL": 0x00060500}), 1500)
    carrier, _, locked = steady(no_fll, 300)
    expect(abs(carrier.mean()) < 0.3 and locked > 0.95, "PLL alone pulls in from 8 Hz", (carrier.mean(), locked))


def float_state(state):
    """Float channel state equal to a fixed-point one."""
    return hwloop.FloatChannel(
        generation=state.generation, a=float(state.a), a_f=float(state.a_f), b=float(state.b), c=float(state.c),
        f0=float(trk.signed(state.f0, 32)), v0=float(state.v0),
        previous_prompt=None if state.previous_prompt is None else tuple(float(v) for v in state.previous_prompt),
        previous_length=state.previous_length, p_f=state.p_f / 256.0, q_f=state.q_f / 256.0, n_f=state.n_f / 256.0,
        phase_lock=state.phase_lock, code_lock=state.code_lock, unlocked=state.unlocked)


def check_float_agreement():
    # One step of each loop from the same state and dump
    channel = pull_in_channel(12)
    fixed = synthetic.loop_unit({"LOOP_CTRL": 0x00060503})
    floating = synthetic.loop_unit({"LOOP_CTRL": 0x00060503}, float_loop=True)
    worst_freq = worst_rate = 0
    for index in range(1200):
        dump = channel.next_dump()
        if index:
            floating.channels[0] = float_state(fixed.channels[0])
        result = fixed.process_dump(dump)
        other = floating.process_dump(dump)
        channel.apply(result.update)
        worst_freq = max(worst_freq, abs(trk.signed(result.update["carr_freq"] - other.update["carr_freq"], 32)))
        worst_rate = max(worst_rate, abs(trk.signed(result.update["code_rate"] - other.update["code_rate"], 32)))
    # Angles within 3 LSB of atan give 2.2 words through PLL_K3 and 1.3
    # through FLL_K2, and the truncations of the terms add one word.
    expect(worst_freq <= 6 and worst_rate <= 3, "fixed and float steps agree within 6 and 3 words",
           (worst_freq, worst_rate))

    # Both loops closed over the same noise
    fixed = synthetic.run(pull_in_channel(12), synthetic.loop_unit(), 1200)
    floating = synthetic.run(pull_in_channel(12), synthetic.loop_unit(float_loop=True), 1200)
    fixed_carrier, fixed_code, _ = steady(fixed, 600)
    float_carrier, float_code, _ = steady(floating, 600)
    ratio_carrier = fixed_carrier.std() / float_carrier.std()
    ratio_code = fixed_code.std() / float_code.std()
    expect(abs(ratio_carrier - 1) < 0.1 and abs(ratio_code - 1) < 0.1,
           "closed-loop error deviations of fixed and float within 10 percent", (ratio_carrier, ratio_code))


def check_cn0_estimate():
    for cn0 in (35.0, 45.0):
        doppler = -2210.0
        channel = synthetic.SyntheticChannel(int(cn0), cn0, doppler, synthetic.word(doppler),
                                             synthetic.word(1.023e6 + doppler / 1540.0), bits=SEED_BITS)
        unit = synthetic.loop_unit()
        estimates = []
        for _ in range(64 * 24):
            result = unit.process_dump(channel.next_dump())
            if result.update is not None:
                channel.apply(result.update)
            if result.cn0_valid:
                estimates.append(result.cn0 / 256.0)
        # The NCO error makes the prompt lose a little power, so the window
        # after pull-in is used. These dumps carry none of the loss of the
        # sample path, so the estimate reads the loss correction above.
        mean = float(np.mean(estimates[4:]))
        expect(abs(mean - cn0 - SAMPLE_PATH_LOSS_DB) < 1.0,
               f"C/N0 estimate of exact correlations within 1 dB of {cn0:.0f} dB-Hz and the loss correction",
               (mean, estimates[:6]))


def check_cn0_on_sky():
    # Small hand-over errors let the loops settle in 300 ms. At 30 dB-Hz one
    # window spreads by 2 dB, so four channels are pooled there.
    for cn0_db, count, size in ((30.0, 4, 64), (50.0, 1, 32)):
        run = cn0.measure(cn0_db, f"hwloop_cn0_{cn0_db:g}", 1000.0, count=count, settle_ms=300.0,
                          doppler_error=2.0, code_error=0.02)
        values = [value for value in run.estimates[size] if value > 0]
        mean = float(np.mean(values))
        expect(len(values) >= 20 and abs(mean - cn0_db) <= cn0.ACCURACY_DB,
               f"sky at {cn0_db:.0f} dB-Hz: mean of {len(values)} windows of {size} dumps within 1 dB",
               (mean, float(np.std(values))))
        whole = float(np.mean(run.whole))
        expect(abs(whole - cn0_db) <= cn0.ACCURACY_DB,
               f"sky at {cn0_db:.0f} dB-Hz: estimate over all settled dumps within 1 dB", run.whole)


def check_loss_of_lock():
    doppler = 812.5
    channel = synthetic.SyntheticChannel(21, 42.0, doppler, synthetic.word(doppler),
                                         synthetic.word(1.023e6 + doppler / 1540.0), bits=SEED_BITS, channel=6)
    offers = []

    def queue(job):
        offers.append(job)
        return len(offers) > 2

    unit = hwloop.LoopUnit(hwloop.LoopConfig.from_registers({"LOSS_CFG": (60 << 16) | 0x1900}), queue_accepts=queue)
    unit.full_commit(6, 1, 0x3A5)
    events = []
    removed = 600
    for index in range(1000):
        if index == removed:
            channel.signal_on = False
        dump = channel.next_dump()
        dump["reacq_enable"] = True
        result = unit.process_dump(dump)
        if result.update is not None:
            channel.apply(result.update)
        for ring, words in result.records:
            record = records.Record(words)
            if record.type == records.EVENT:
                events.append((index, result, record, dump))
    expect(len(events) == 1 and removed < events[0][0] < removed + 200,
           "one LOSS_LOCK event within 200 dumps of removing the signal", [event[0] for event in events])
    if not events:
        return
    index, result, record, dump = events[0]
    decoded = records.decode_event(record)
    expect(decoded["code"] == records.EVENT_LOSS_LOCK and decoded["channel"] == 6 and decoded["generation"] == 1
           and decoded["time"] == 4 * (64 * dump["block"] + dump["position"]) and decoded["reacq"]
           and decoded["cn0"] == result.cn0 and decoded["cn0_valid"],
           "LOSS_LOCK record fields", decoded)
    expect(not result.code_lock and result.lost, "loss declared with code lock clear")
    expect(len(offers) == 3 and [job["accepted"] for job in offers] == [False, False, True],
           "job offered at the declaring dump and the next two, taken at the third", len(offers))
    job = offers[0]
    expect(job["tag"] == 0x86 and job["g2_init"] == 0x3A5 and job["fresh_capture"] == 1 and job["mode"] == 0
           and job["doppler_centre"] == (2 * result.carr_freq) & 0xFFFFFFFF and job["bin_count"] == 5
           and job["doppler_step"] == 0x00100400 and job["segment_length"] == 2046,
           "reacquisition job fields", job)
    registers = unit.registers()
    expect((registers["REACQ_PUSHED"], registers["REACQ_REFUSED"], registers["REACQ_CANCELLED"],
            registers["REACQ_PENDING"], registers["LOST_STATUS"]) == (1, 2, 0, 0, 1 << 6),
           "job counters and status registers", registers)


def check_bit_update():
    channel = pull_in_channel(31, cn0=48.0, error_hz=5.0)
    unit = synthetic.loop_unit()
    history = synthetic.run(channel, unit, 600)

    # BIT_UPDATE is set with every coefficient at reset
    unit.set_config(hwloop.LoopConfig.from_registers({"LOOP_CTRL": 0x00060505}))
    history += synthetic.run(channel, unit, 3000)
    sync_index = next(index for index, row in enumerate(history) if row[1].bit_sync)
    after = [index for index, row in enumerate(history) if row[1].update is not None and index > 640]
    spacing = set(np.diff(after).tolist())
    expect(sync_index < 600 and spacing == {20}, "after bit sync one update per 20 dumps", (sync_index, sorted(spacing)[:5]))
    intervals = [history[index][1].interval.length for index in after]
    expect(set(intervals) == {20}, "bit intervals have N = 20")
    starts = {history[index - 19][1].bits == [] for index in after}
    expect(all(history[index][1].bits for index in after), "each interval closes at the dump that completes a bit", starts)
    carrier, code, locked = steady(history, 600)
    expect(locked > 0.95 and abs(carrier.mean()) < 0.3, "lock held with bit-period updates",
           (locked, carrier.mean()))

    # The bit set alone steps the filter in a bit interval
    values = {"LOOP_CTRL": 0x00060505, "PLL_BIT_K1": 0, "PLL_BIT_K2": 0, "PLL_BIT_K3": 0, "FLL_BIT_K1": 0,
              "FLL_BIT_K2": 0}
    unit.set_config(hwloop.LoopConfig.from_registers(values))
    held = synthetic.run(channel, unit, 200)
    rates = [row[1].update["carr_freq"] for row in held if row[1].update is not None]
    steps = np.diff(rates)
    expect(len(rates) == 10 and steps.max() - steps.min() <= 1,
           "a zero bit set leaves A alone to step F, whatever PLL_K1 to FLL_K2 hold", steps.tolist())


def bit_switch_run(seed, cn0, float_loop):
    """A channel pulled in with one-period intervals for 1 s, then 1.2 s
    with BIT_UPDATE = 1, all other registers at reset."""
    channel = synthetic.SyntheticChannel(seed, cn0, 1523.7, synthetic.word(1563.7),
                                         synthetic.word(1.023e6 + 1523.7 / 1540.0), code_error_chips=0.2,
                                         phase_cycles=0.3, rate_hz_per_s=RATE, bits=SEED_BITS)
    unit = synthetic.loop_unit(float_loop=float_loop)
    before = synthetic.run(channel, unit, 1000)
    unit.set_config(hwloop.LoopConfig.from_registers({"LOOP_CTRL": 0x00060505}))
    after = synthetic.run(channel, unit, 1200)
    return before, after


def check_bit_update_reset():
    for cn0 in (35.0, 45.0):
        for float_loop in (False, True):
            name = f"{cn0:.0f} dB-Hz, {'float' if float_loop else 'fixed'}"
            before, after = bit_switch_run(4, cn0, float_loop)
            expect(all(row[1].phase_lock for row in before[-200:]), f"phase lock before the switch at {name}")
            lengths = {row[1].interval.length for row in after[100:] if row[1].interval is not None}
            locked = np.mean([row[1].phase_lock for row in after])
            worst = max(abs(row[2]) for row in after)
            expect(lengths == {20} and locked == 1.0 and worst < 8.0,
                   f"1.2 s of bit intervals at reset gains keep phase lock, carrier error at most "
                   f"{worst:.1f} Hz at {name}", (lengths, locked, worst))


def check_bit_update_from_commit():
    # BIT_UPDATE is set before the channel starts, and bit sync waits for
    # phase lock, so the first bit interval finds the FLL pull-in over
    channel = synthetic.SyntheticChannel(1, 35.0, 1523.7, synthetic.word(1563.7),
                                         synthetic.word(1.023e6 + 1523.7 / 1540.0), code_error_chips=0.2,
                                         phase_cycles=0.3, rate_hz_per_s=RATE, bits=SEED_BITS)
    unit = synthetic.loop_unit({"LOOP_CTRL": 0x00060505, "BSYNC_CFG": 0x00010408})
    history = synthetic.run(channel, unit, 2600)
    start = next((index for index, row in enumerate(history)
                  if row[1].interval is not None and row[1].interval.length == 20), len(history))
    after = history[start:]
    locked = np.mean([row[1].phase_lock for row in after]) if after else 0.0
    worst = max((abs(row[2]) for row in after), default=math.inf)
    expect(len(after) > 1000 and locked == 1.0 and worst < 8.0,
           f"35 dB-Hz with BIT_UPDATE and PLOCK_REQ from the commit: bit intervals from {start} ms keep phase "
           f"lock, carrier error at most {worst:.1f} Hz", (start, locked, worst))


def response_run(error_hz, rate, ms, control, float_loop):
    """(ms, carrier error in Hz, phase error in cycles, phase lock) of a
    strong signal without data bits, the NCO started error_hz off."""
    channel = synthetic.SyntheticChannel(5, 60.0, 1523.7, synthetic.word(1523.7 + error_hz),
                                         synthetic.word(1.023e6 + 1523.7 / 1540.0), rate_hz_per_s=rate)
    unit = synthetic.loop_unit({"LOOP_CTRL": control}, float_loop=float_loop)
    rows = []
    for index in range(ms):
        result = unit.process_dump(channel.next_dump())
        if result.update is not None:
            channel.apply(result.update)
        rows.append((index, channel.carrier_error_hz(), channel.true_phase(channel.sample) - channel.nco_phase,
                     result.phase_lock))
    return rows


def settled(rows, column, limit):
    """First ms from which the column stays within limit."""
    return 1 + max((row[0] for row in rows if abs(row[column]) > limit), default=-1)


def check_reset_response():
    for float_loop in (False, True):
        name = "float" if float_loop else "fixed"

        # FLL pull-in from the residual that acquisition leaves
        rows = response_run(150.0, 0.0, 1500, 0x00060501, float_loop)
        lock = 1 + max(row[0] for row in rows if not row[3])
        within = settled(rows, 1, 1.0)
        expect(lock < 800 and within < 800,
               f"150 Hz pull-in: phase lock from {lock} ms, carrier within 1 Hz from {within} ms ({name})",
               (lock, within))

        # PLL alone on a frequency step and a frequency ramp
        rows = response_run(5.0, 0.0, 1000, 0x00060500, float_loop)
        peak = max(abs(row[2]) for row in rows) * 360.0
        within = settled(rows, 2, 1.0 / 360.0)
        overshoot = max(row[1] for row in rows)
        expect(peak < 40.0 and within < 600 and overshoot < 2.5,
               f"5 Hz step: peak phase error {peak:.1f} deg, within 1 deg from {within} ms, frequency overshoot "
               f"{overshoot:.2f} Hz ({name})", (peak, within, overshoot))
        rows = response_run(0.0, 10.0, 1000, 0x00060500, float_loop)
        peak = max(abs(row[2]) for row in rows) * 360.0
        within = settled(rows, 2, 1.0 / 360.0)
        expect(peak < 6.0 and within < 300,
               f"10 Hz/s ramp: peak phase error {peak:.1f} deg, within 1 deg from {within} ms ({name})",
               (peak, within))


# ------------------------------------------------------------------------------
# Closed loop on a sky
# ------------------------------------------------------------------------------

def sky_run(preset, seed, ms, satellite, sbas=False, doppler_error=25.0, config=None):
    made = sky.make_preset(preset, seed, int(sky.SLOTS_PER_MS * ms))
    sat = made.satellites[satellite]
    path = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    stream = trk.Stream(path.tracking, path.tracking_first)
    program = trk.program_from_truth(made, sat, 20, 0, 0, host_loop=False, code_error=0.1,
                                     doppler_error=doppler_error)
    program.sbas = sbas
    commits = [trk.Commit(block=20, channel=2, kind=trk.FULL, program=program)]
    out = hwloop.run_closed_loop(stream, commits, path.tracking.size // trk.BLOCK - 1, config)
    return made, sat, out


def check_bits_on_sky():
    # SBAS symbols synchronize within the pull-in, whose phase flips would
    # split a record, so its edges are counted only with phase lock
    plock_required = hwloop.LoopConfig.from_registers({"BSYNC_CFG": 0x00010408})
    for preset, seed, ms, satellite, sbas in (("single_strong", "hwloop_bits", 1400, 0, False),
                                              ("sbas", "hwloop_sbas", 500, 1, True)):
        made, sat, out = sky_run(preset, seed, ms, satellite, sbas, config=plock_required if sbas else None)
        bit_records = [records.decode(records.Record(words)) for words in out.records_of(hwloop.BIT_RING)]
        name = "SBAS" if sbas else "GPS"
        expect(len(bit_records) >= 1, f"{name}: BITS records made", len(bit_records))
        if not bit_records:
            continue
        period = sat.nav_period
        matched = True
        for index, record in enumerate(bit_records):
            epoch = int(sat.code_epoch_at(record["time"] + 8))
            first = int(sat.symbol_index(epoch))
            truth = sat.symbols[first:first + 32]
            got = [(record["bits"] >> bit) & 1 for bit in range(32)]
            aligned = (epoch + sat.symbol_offset) % period == 0
            same = got == truth or got == [1 - bit for bit in truth]
            matched = matched and aligned and same and record["first_bit"] == 32 * index
            matched = matched and record["sbas"] == sbas and record["channel"] == 2 and record["count"] == 32
        expect(matched, f"{name}: every BITS record starts on a symbol edge and equals the sky's symbols")
        # An epoch falls on a whole tracking sample, so the step moves by one
        steps = {b["time"] - a["time"] - 32 * period * sky.SLOTS_PER_MS for a, b in zip(bit_records, bit_records[1:])}
        expect(steps <= {-4, 0, 4}, f"{name}: records 32 symbols apart", steps)


def check_accuracy_on_sky():
    made = sky.make_preset("four_sats", "hwloop_accuracy", int(sky.SLOTS_PER_MS * 1000))
    path = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    stream = trk.Stream(path.tracking, path.tracking_first)
    strong = made.satellites[:2]
    commits = [trk.Commit(block=20 + index, channel=index, kind=trk.FULL,
                          program=trk.program_from_truth(made, sat, 20 + index, 0, 0, host_loop=False,
                                                         code_error=0.05, doppler_error=10.0))
               for index, sat in enumerate(strong)]
    last_block = path.tracking.size // trk.BLOCK - 1
    deviations = {}
    for name, unit in (("fixed", hwloop.LoopUnit()), ("float", hwloop.FloatLoop())):
        out = hwloop.run_closed_loop(stream, commits, last_block, unit=unit)
        for index, sat in enumerate(strong):
            rows = np.array(hwloop.truth_errors([state for state in out.nco if state.channel == index], made, sat))
            tail = rows[len(rows) // 2:]
            deviations[name, index] = (tail[:, 1].std(), tail[:, 3].std())
    for index, sat in enumerate(strong):
        fixed, floating = deviations["fixed", index], deviations["float", index]
        ratios = (fixed[0] / floating[0], fixed[1] / floating[1])
        expect(all(abs(ratio - 1) < 0.1 for ratio in ratios) and fixed[0] < 0.05 and fixed[1] < 0.03,
               f"{sat.cn0:.0f} dB-Hz: carrier and code error deviations of fixed and float within 10 percent",
               (fixed, floating))


def check_expected_records():
    made = sky.make_preset("four_sats", "hwloop_expected", int(sky.SLOTS_PER_MS * 40))
    path = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    stream = trk.Stream(path.tracking, path.tracking_first)
    commits = [trk.Commit(block=20 + channel, channel=channel, kind=trk.FULL,
                          program=trk.program_from_truth(made, made.satellites[index], 20 + channel, 0, 0,
                                                         host_loop=host_loop))
               for index, (channel, host_loop) in enumerate(((4, True), (7, False)))]
    last_block = path.tracking.size // trk.BLOCK - 1
    epochs = tbase.epoch_slots(2000, 5, last_block * 256)
    expected = hwloop.expected_records(stream, commits, last_block, epochs, offsets={4: 2, 7: 255})
    loop_records = expected["loop"]
    meas = [record for record in expected["tbase"] if record.type == records.MEAS]
    expect(set(loop_records) == {4} and {record.generation for record in loop_records[4]} == {3}
           and {(record.channel, record.generation) for record in meas} == {(4, 3), (7, 0)},
           "DUMP, DISC and MEAS generations shifted by the offsets", {(r.channel, r.generation) for r in meas})
    closed = expected["closed"]
    expect(len(loop_records[4]) == 2 * len(closed.results_of(4)) and len(meas) == 2 * len(epochs)
           and any(record.flags for record in meas), "one DUMP and DISC per host-loop dump, flags in MEAS records")


def check_loss_on_sky():
    made = sky.make_preset("single_strong", "hwloop_loss", int(sky.SLOTS_PER_MS * 300))
    quiet = sky.make_preset("noise_only", "hwloop_loss_quiet", int(sky.SLOTS_PER_MS * 600))
    sat = made.satellites[0]
    signal = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    noise = fe.stream_from_sky(quiet, fe.FeConfig(), 0, quiet.slots)
    cut = 300 * 4092 // 64 * 64
    tracking = np.concatenate([signal.tracking[:cut], noise.tracking[cut:noise.tracking.size]])
    stream = trk.Stream(tracking, 0)
    program = trk.program_from_truth(made, sat, 20, 0, 0, host_loop=False)
    program.reacq_enable = True
    commits = [trk.Commit(block=20, channel=9, kind=trk.FULL, program=program)]
    # CN0_MIN is 26.75 dB-Hz, because about one window of 64 dumps of noise
    # alone in seven reads 25 dB-Hz or more
    config = hwloop.LoopConfig.from_registers({"LOSS_CFG": (50 << 16) | 0x1AC0})
    out = hwloop.run_closed_loop(stream, commits, tracking.size // trk.BLOCK - 1, config=config)
    events = [(index, result) for index, result in enumerate(out.results) if result.loss_of_lock]
    cut_block = cut // trk.BLOCK
    expect(len(events) == 1 and events[0][1].block > cut_block, "one loss of lock, after the signal is removed",
           [result.block for _, result in events])
    expect(out.results[0].acq_job is None and any(result.acq_job for result in out.results),
           "reacquisition job offered")
    status = out.history().status_at(9, cut_block)
    expect(status[0] and status[1] and status[2] > 256 * 45, "locked with C/N0 above 45 dB-Hz before the cut",
           status)


# ------------------------------------------------------------------------------
# DISABLE write against a dump in flight
# ------------------------------------------------------------------------------

def check_disable_write():
    # Channel 3 is third of four scheduled channels, so it is in place 1
    history = {channel: [(0, True)] for channel in (1, 2, 3, 5)}
    dump = {"channel": 3, "block": 100, "position": 40, "host_loop": False}
    host = {"channel": 5, "block": 100, "position": 12, "host_loop": True}
    strobe = 101 * 1280 - 5
    expect(hwloop.commit_blocks((strobe, strobe)) == [100] and hwloop.commit_blocks((strobe + 1, strobe + 1)) == [100, 101]
           and hwloop.commit_blocks((strobe + 8, strobe + 8)) == [100, 101]
           and hwloop.commit_blocks((strobe + 9, strobe + 9)) == [101],
           "a commit cycle 1 to 8 cycles after the strobe of the last slot of a block leaves the block of effect open")
    timing = hwloop.DumpTimes(history)
    leave, handled = timing.add(dump, [host])
    expect(leave == (strobe + 2 + 128, strobe + 10 + 128 + 96),
           "the second channel of an engine sends its dump 128 to 224 cycles after the mask strobe")
    expect(handled == leave[1] + 40 + 328 + 424,
           "the stage handles it within 40 cycles of the loop time of itself and a dump that may leave first")
    expect(hwloop.DumpTimes(history).add(dump)[1] == leave[1] + 40 + 328, "a lone dump waits for nothing else")
    times = (leave, handled)

    def disable(write, channel=3, block=100):
        return (block, trk.DISABLE, channel, None, None, write)

    expect(hwloop.disable_side((leave[0] - 30, leave[0]), times) == hwloop.IGNORED,
           "a dump that leaves in the commit cycle or later is ignored")
    expect(hwloop.disable_side((handled + 1, handled + 17), times) == hwloop.HANDLED,
           "a dump handled before the commit cycle is handled")
    expect(hwloop.disable_side((leave[0] - 8, leave[0] + 1), times) == hwloop.OPEN and
           hwloop.disable_side((handled - 16, handled), times) == hwloop.OPEN,
           "a commit cycle at either end of the window leaves the outcome open")

    choices = hwloop.OpenChoices()
    expect(not choices.before(disable((leave[0] + 40, leave[0] + 56)), dump, times),
           "an open dump is handled before the acceptance unless a cut says otherwise")
    expect(choices.orders and choices.orders[-1]["open"] and not choices.orders[-1]["ignored"],
           "the open dump is recorded as open and handled")
    choices = hwloop.OpenChoices({(3, 101): 0})
    expect(choices.before(disable((leave[0] + 40, leave[0] + 56)), dump, times) and choices.orders[-1]["ignored"],
           "a cut of 0 puts the acceptance before the first open dump")
    expect(not choices.before(disable((leave[0] + 40, leave[0] + 56), channel=5), dump, times),
           "a write of another channel in the window waits for a later dump")
    expect(choices.before(disable(None), dump, times) and not choices.before(disable(None, block=101), dump, times),
           "an accept without a commit cycle, as of a FULL commit, comes before every dump of the block before its own")
    accepts = hwloop.commit_accepts([trk.Commit(block=101, channel=3, kind=trk.DISABLE)])
    expect(hwloop.commit_window(101) == (101 * 1280 - 4, 102 * 1280 + 3) and accepts[0][5] == hwloop.commit_window(101)
           and hwloop.disable_side(accepts[0][5], times) == hwloop.OPEN,
           "a DISABLE without a known commit cycle is placed by the window of its block of effect")

    # A FULL after a held DISABLE of the same channel waits for it
    unit = hwloop.LoopUnit()
    choices = hwloop.OpenChoices()
    accepts = [disable((handled + 1, handled + 17)), (100, trk.FULL, 3, 2, 0x3EC, None)]
    hwloop.take_accepts(unit, accepts, dump, times, choices)
    expect(len(accepts) == 2 and not unit.bit_stage.channel(3).closed,
           "the DISABLE and the FULL after it are both held for a dump handled before the commit cycle")
    later = {"channel": 3, "block": 180, "position": 0, "host_loop": False}
    hwloop.take_accepts(unit, accepts, later, hwloop.DumpTimes(history).add(later), choices)
    state = unit.bit_stage.channel(3)
    expect(not accepts and state.closed and state.reopened and unit.bit_stage.commits[3] == (2, 0x3EC),
           "both are applied in order before a dump that leaves after the commit cycle")


if __name__ == "__main__":
    run([check_registers, check_log_and_cn0, check_first_steps, check_update_application, check_bit_sync_rules, check_loss_rules,
         check_bits_with_loss, check_meas_status, check_pull_in, check_float_agreement, check_cn0_estimate,
         check_cn0_on_sky,
         check_loss_of_lock, check_bit_update, check_bit_update_reset, check_bit_update_from_commit,
         check_reset_response, check_bits_on_sky, check_accuracy_on_sky, check_expected_records,
         check_loss_on_sky, check_disable_write])
    sys.exit(finish())
