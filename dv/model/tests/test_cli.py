# ------------------------------------------------------------------------------
# test_cli.py  Case files and the comparison command
# ------------------------------------------------------------------------------

import contextlib
import io
import os
import sys

import numpy as np

from check import expect, finish, run, scratch_dir
from mnm_model import cli, fe, records, samples


def quiet(argv):
    output = io.StringIO()
    with contextlib.redirect_stdout(output):
        code = cli.main(argv)
    return code, output.getvalue()


def simulated_ring(folder):
    """Interleave the two record sources as a ring would, with SEQ numbers."""
    loop_records = records.read_hex(os.path.join(folder, "records_loop.hex"))
    tbase_records = records.read_hex(os.path.join(folder, "records_tbase.hex"))
    ring = []
    while loop_records or tbase_records:
        if loop_records:
            ring.append(loop_records.pop(0))
        if tbase_records and (len(ring) % 3 == 0 or not loop_records):
            ring.append(tbase_records.pop(0))
    for seq, record in enumerate(ring):
        record.words[0] = (record.words[0] & 0x00FFFFFF) | ((seq & 0xFF) << 24)
    return ring


def check_case_files():
    folder = os.path.join(scratch_dir(), "cli_trk_commits")
    code, _ = quiet(["case", "--case", "trk_commits", "--out", folder])
    expect(code == 0, "case command writes trk_commits")
    for name in ("stimulus.bin", "truth.json", "tracking.bin", "tracking.hex", "snapshot.bin", "commits.txt",
                 "dumps.txt", "reports.txt", "records_loop.hex", "records_tbase.hex", "epochs.txt", "case.txt"):
        expect(os.path.exists(os.path.join(folder, name)), f"{name} written")

    stimulus = samples.read(os.path.join(folder, "stimulus.bin"))
    tracking = np.fromfile(os.path.join(folder, "tracking.bin"), dtype=np.uint8)
    with open(os.path.join(folder, "tracking.hex")) as handle:
        from_hex = np.array([int(line, 16) for line in handle], dtype=np.uint8)
    placed = fe.place(stimulus, [fe.Segment(4096, 0, stimulus.size)], 4096 + stimulus.size)
    expect(np.array_equal(tracking, from_hex) and np.array_equal(tracking, fe.run(placed, fe.FeConfig()).tracking),
           "tracking stream files agree with the sample path")

    ring = simulated_ring(folder)
    path = os.path.join(folder, "ring.bin")
    records.write_binary(path, ring)
    code, text = quiet(["compare", "--case", folder, "--records", path])
    expect(code == 0 and "0 failed" in text, "compare accepts the model's own records", text[-300:])

    code, text = quiet(["compare", "--case", folder, "--dumps", os.path.join(folder, "dumps.txt")])
    expect(code == 0, "compare accepts the model's own dump log")

    last_block = int(dict(line.split() for line in open(os.path.join(folder, "case.txt")))["last_block"])
    late = [record for record in simulated_ring(folder) if record.type in (records.DUMP, records.DISC)
            and record.words[1] & 0xFFFF > last_block - 80]
    short = [record for record in simulated_ring(folder) if record.words not in [r.words for r in late]]
    records.write_binary(path, short)
    code, _ = quiet(["compare", "--case", folder, "--records", path, "--margin", "80", "--no-seq"])
    expect(late and code == 0, "dumps of the last blocks may be missing", len(late))
    code, _ = quiet(["compare", "--case", folder, "--records", path, "--margin", "2", "--no-seq"])
    expect(code != 0, "but not with a smaller margin")

    for index, change in ((40, lambda words: words.__setitem__(5, words[5] ^ 0x100)),
                          (7, lambda words: words.__setitem__(0, words[0] ^ 0x10000)),
                          (None, None)):
        bad = simulated_ring(folder)
        if index is None:
            bad.pop(60)
            name = "a missing record"
        else:
            change(bad[index].words)
            name = f"a changed field in record {index}"
        records.write_binary(path, bad)
        code, _ = quiet(["compare", "--case", folder, "--records", path])
        expect(code != 0, f"compare finds {name}")

    records.write_binary(path, simulated_ring(folder)[:200])
    code, _ = quiet(["compare", "--case", folder, "--records", path])
    expect(code != 0, "compare finds records missing well before the end")


def check_closed_loop_log():
    folder = os.path.join(scratch_dir(), "cli_trk_closed")
    code, _ = quiet(["case", "--case", "trk_closed", "--out", folder])
    expect(code == 0, "case command writes trk_closed")
    commits = os.path.join(folder, "commits.txt")
    code, text = quiet(["compare", "--case", folder, "--commits", commits, "--check-loop",
                        "--dumps", os.path.join(folder, "dumps.txt")])
    expect(code == 0, "host-loop F and V of the case's own log pass the loop check", text[-300:])

    with open(commits) as handle:
        lines = handle.readlines()
    rate = next(number for number, line in enumerate(lines) if line.split()[2] == "1" and number > 50)
    fields = lines[rate].split()
    fields[8] = str((int(fields[8]) + 1) & 0xFFFFFFFF)
    lines[rate] = " ".join(fields) + "\n"
    altered = os.path.join(folder, "commits_altered.txt")
    with open(altered, "w") as handle:
        handle.writelines(lines)
    code, _ = quiet(["compare", "--case", folder, "--commits", altered, "--check-loop"])
    expect(code != 0, "loop check finds a carrier word one LSB off")


if __name__ == "__main__":
    run([check_case_files, check_closed_loop_log])
    sys.exit(finish())
