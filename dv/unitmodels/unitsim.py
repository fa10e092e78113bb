import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.environ.get("IW_ROOT", os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..")))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))


def simulate(sim, stim, out, cycles, seed, columns):
    cmd = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+stim={stim}", f"+out={out}",
           f"+cycles={cycles}"]
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=300, check=False)
    except (OSError, subprocess.TimeoutExpired) as error:
        return None, f"simulator did not run: {error}"
    text = result.stdout + result.stderr
    if result.returncode != 0 or "Assertion failed" in text or "%Error" in text or "%Warning" in text:
        return None, f"simulation failed, rc {result.returncode}: {text.strip()[-600:]}"
    rows = []
    with open(out, encoding="ascii") as handle:
        for number, line in enumerate(handle):
            fields = line.split()
            if len(fields) != columns:
                return None, f"output line {number} unparsed: {line.strip()!r}"
            try:
                rows.append([int(field, 16) if i >= 2 else int(field) for i, field in enumerate(fields)])
            except ValueError:
                return None, f"output line {number} unparsed: {line.strip()!r}"
    if len(rows) < cycles:
        return None, f"simulation gave {len(rows)} of {cycles} output lines"
    return np.array(rows[:cycles], dtype=np.int64), ""


def signed(values, bits):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def package_ints(path, name):
    """Integer list or scalar of a localparam in a generated SystemVerilog package."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(rf"localparam\s+int(?:\s+unsigned)?\s+{name}\b[^=]*=\s*('\{{[^}}]*\}}|-?\d+)", text)
    if not match:
        raise KeyError(f"{name} not in {path}")
    return [int(v) for v in re.findall(r"-?\d+", match.group(1))]
