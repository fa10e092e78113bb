"""Front-end corner cases: carriers at the plan boundaries and at the residual extremes.

The centres come from the planner constants in edges.py. Carriers that fit together, at
least CENTRE_SPACING_HZ apart, share one case of up to four carriers.
"""
import argparse
import json
import os
import sys

from . import edges

CENTRE_SPACING_HZ = 20e6
FRAMES = 2
NOISELESS_EVM_DB = -38.0
LEVEL_DBFS = -21.0
START_SAMPLES = (20_000, 31_000, 42_000, 53_000)
MODULATIONS = ("qpsk", "16qam", "64qam", "256qam")


def groups(named):
    """Greedy packing of (name, word) pairs into runs of up to four spaced carriers."""
    left = sorted(named, key=lambda item: item[1])
    out = []
    while left:
        group = [left.pop(0)]
        for item in list(left):
            if len(group) == 4:
                break
            hz = edges.word_to_hz(item[1])
            if all(abs(hz - edges.word_to_hz(other[1])) >= CENTRE_SPACING_HZ for other in group):
                group.append(item)
                left.remove(item)
        out.append(group)
    return out


def make_case(name, group, seed):
    carriers = []
    for cid, (centre_name, _) in enumerate(group):
        carriers.append({
            "id": cid,
            "center_hz": centre_name,
            "modulation": MODULATIONS[cid],
            "level_dbfs": LEVEL_DBFS,
            "start_sample": START_SAMPLES[cid],
        })
    return {
        "seed": seed,
        "n_frames": FRAMES,
        "carriers": carriers,
        "stall": {"mode": "none"},
        "targets": {"evm_db_max": NOISELESS_EVM_DB, "lost_symbols_max": 0},
        "stimulus": name + ": " + ", ".join(g[0] for g in group),
    }


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("kind", choices=("edges", "residual"))
    args = parser.parse_args(argv)
    residual = edges.residual_centres()
    if args.kind == "residual":
        # one case of the four most distant extremes
        named = groups(residual)[0]
        cases = [named]
    else:
        taken = {word for _, word in groups(residual)[0]}
        named = [item for item in edges.corner_centres() if item[1] not in taken]
        cases = groups(named)
    os.makedirs(args.out, exist_ok=True)
    for number, group in enumerate(cases):
        name = f"{args.kind}{number}"
        case = make_case(name, group, 40 + number)
        path = os.path.join(args.out, name + ".json")
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(case, handle, indent=1)
        print(f"{name}: " + ", ".join(f"{n} {edges.word_to_hz(w) / 1e6:.6f} MHz" for n, w in group),
              file=sys.stderr)
        print(path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
