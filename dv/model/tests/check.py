# ------------------------------------------------------------------------------
# check.py  Pass and fail bookkeeping for the model self-checks
# ------------------------------------------------------------------------------

import os
import sys
import traceback

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

RESULTS = {"passed": 0, "failed": 0}


def expect(condition, name, detail=""):
    if condition:
        RESULTS["passed"] += 1
        print(f"PASS {name}")
    else:
        RESULTS["failed"] += 1
        print(f"FAIL {name} {detail}")
    return bool(condition)


def run(checks):
    """Run check functions. An exception counts as a failure."""
    for function in checks:
        try:
            function()
        except Exception:
            RESULTS["failed"] += 1
            print(f"FAIL {function.__name__} raised")
            traceback.print_exc()


def finish():
    print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed")
    return 1 if RESULTS["failed"] or not RESULTS["passed"] else 0


def scratch_dir():
    root = os.environ.get("MNM_MODEL_BUILD")
    if root is None:
        here = os.path.dirname(os.path.abspath(__file__))
        root = os.path.join(here, "..", "..", "..", "build", "model")
    os.makedirs(root, exist_ok=True)
    return os.path.abspath(root)
