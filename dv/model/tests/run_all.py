# ------------------------------------------------------------------------------
# run_all.py  Runs every model self-check script
# ------------------------------------------------------------------------------

import concurrent.futures
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))


def run_script(name):
    started = time.monotonic()
    process = subprocess.run([sys.executable, os.path.join(HERE, name)], capture_output=True, text=True, cwd=HERE)
    return process, time.monotonic() - started


def main():
    scripts = sorted(name for name in os.listdir(HERE) if name.startswith("test_") and name.endswith(".py"))
    if len(sys.argv) > 1:
        scripts = [name for name in scripts if any(word in name for word in sys.argv[1:])]
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 1) as pool:
        runs = [(name, pool.submit(run_script, name)) for name in scripts]
        for name, future in runs:
            process, seconds = future.result()
            summary = re.findall(r"^(\d+) passed, (\d+) failed$", process.stdout, re.MULTILINE)
            script_passed, script_failed = (int(value) for value in summary[-1]) if summary else (0, 1)
            if process.returncode and not script_failed:
                script_failed = 1
            passed += script_passed
            failed += script_failed
            for line in process.stdout.splitlines():
                if line.startswith("FAIL"):
                    print(f"{name}: {line}")
            if process.returncode:
                sys.stdout.write(process.stderr[-2000:])
            print(f"{name}: {script_passed} passed, {script_failed} failed in {seconds:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
