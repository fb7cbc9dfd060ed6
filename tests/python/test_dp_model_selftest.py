#!/usr/bin/env python3
"""Self-test of the C channel datapath model: builds model/tools/cedar_dp_selftest with cc
into build/ and runs it. The self-test checks the model against cases worked out by hand
from the specification's "Channel datapath" chapter; any failed check fails this test.
"""

import os
import re
import shutil
import subprocess
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD_DIR = os.path.join(REPO, "build", "py", "dp_model_selftest")
FLAGS = ["-std=c99", "-O2", "-Wall", "-Wextra", "-Werror"]


def main():
    compiler = shutil.which("cc")
    if compiler is None:
        print("FAIL: cc not found on PATH; the model self-test cannot be built")
        return 1
    os.makedirs(BUILD_DIR, exist_ok=True)
    binary = os.path.join(BUILD_DIR, "cedar_dp_selftest")
    sources = [os.path.join(REPO, "model", "tools", "cedar_dp_selftest.c"),
               os.path.join(REPO, "model", "cedar_dp_model.c")]
    subprocess.run([compiler] + FLAGS + ["-o", binary] + sources, check=True)
    result = subprocess.run([binary], capture_output=True, text=True, check=False)
    print(result.stdout.strip())
    if result.returncode != 0 or not re.search(r"checks, 0 failed$", result.stdout, re.M):
        print("FAIL: model self-test")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
