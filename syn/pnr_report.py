import json
import math
import re
import sys
from pathlib import Path


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text()


def metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path} is not JSON ({error})")
    value = metrics.get(key)
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
        raise Missing(f"no figure {key} in {path}")
    return value


def figure(text, pattern, source):
    found = re.findall(pattern, text, re.MULTILINE)
    if len(found) != 1:
        raise Missing(f"{len(found)} lines match '{pattern}' in {source}")
    value = float(found[0])
    if not math.isfinite(value):
        raise Missing(f"'{pattern}' is not a figure in {source}")
    return value


def clock_seconds(text):
    parts = [float(part) for part in text.split(":")]
    seconds = 0.0
    for part in parts:
        seconds = 60 * seconds + part
    return seconds


# each flow step's log ends with the line of its time command
ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\. CPU time: user ([0-9.]+) sys ([0-9.]+) "
                     r"\([0-9]+%\)\. Peak memory: ([0-9]+)KB\.$", re.MULTILINE)


def step_times(logs):
    steps = []
    for log in sorted(logs.glob("[0-9]_*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        text = log.read_text(errors="replace")
        found = ELAPSED.findall(text)
        if len(found) != 1 or text.count("Elapsed time:") != 1:
            raise Missing(f"no single time line in {log}")
        wall, user, system, memory = found[0]
        steps.append((log.stem, clock_seconds(wall), float(user) + float(system), int(memory)))
    if not steps:
        raise Missing(f"no step logs in {logs}")
    return steps


def main():
    layout, design, work, timing_path = sys.argv[1], sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
    logs = work / "logs" / "ihp-sg13g2" / design / layout
    reports = work / "reports" / "ihp-sg13g2" / design / layout
    name = f"pnr-{layout}"
    try:
        # timing per corner, from the final database with its extracted parasitics
        timing = read_text(timing_path)
        slacks = {}
        for check in ("setup", "hold"):
            for corner in ("slow", "fast"):
                slacks[check, corner] = figure(
                    timing, rf"^{check} {corner} worst slack (-?[0-9.]+) ns$", timing_path)
        routed = figure(timing, r"^routed nets ([0-9]+)$", timing_path)
        unrouted = figure(timing, r"^unrouted nets ([0-9]+)$", timing_path)

        steps = step_times(logs)

        # the flow's own figures
        route_json = logs / "5_2_route.json"
        finish_json = logs / "6_report.json"
        drc_errors = metric(route_json, "detailedroute__route__drc_errors")
        # the flow checks antennas once more after the last detailed route, the route hold step's
        # too, and that check's count is the one that the step's metrics keep
        antenna_nets = metric(route_json, "detailedroute__antenna__violating__nets")
        drc_markers = len(re.findall(r"^violation type:", read_text(reports / "5_route_drc.rpt"),
                                     re.MULTILINE))
        cells = metric(finish_json, "finish__design__instance__count__stdcell")
        macros = metric(finish_json, "finish__design__instance__count__macros")
        utilization = metric(finish_json, "finish__design__instance__utilization")
        flow_setup = metric(finish_json, "finish__timing__setup__ws")
        flow_hold = metric(finish_json, "finish__timing__hold__ws")

        # the flow's worst slacks count as a cross-check only if they too are on extracted
        # parasitics, which its final report says when it extracts
        finish_log = read_text(logs / "6_report.log")
        if "Falling back to global route-based estimates" in finish_log \
                or not re.search(r"^\[INFO RCX-0045\] Extract [0-9]+ nets", finish_log, re.MULTILINE):
            raise Missing(f"no extraction in {logs / '6_report.log'}")
    except Missing as error:
        print(f"RESULT {name} FAIL {error}")
        return 1

    for step, wall, cpu, memory in steps:
        print(f"MEASURED {name} step {step} wall {wall / 60:.1f} min, processor {cpu / 60:.1f} min,"
              f" peak {memory / 2**20:.2f} GB")
    print(f"MEASURED {name} steps wall {sum(step[1] for step in steps) / 3600:.2f} h")
    for (check, corner), slack in slacks.items():
        print(f"MEASURED {name} {check} worst slack {corner} {slack:.3f} ns")
    print(f"MEASURED {name} flow worst slack setup {flow_setup:.3f} ns, hold {flow_hold:.3f} ns")
    print(f"MEASURED {name} routed nets {routed:.0f}, unrouted nets {unrouted:.0f}")
    print(f"MEASURED {name} router DRC violations {drc_errors:.0f}")
    print(f"MEASURED {name} nets with antenna violations {antenna_nets:.0f}")
    print(f"MEASURED {name} cells {cells:.0f}, macros {macros:.0f}")
    print(f"MEASURED {name} utilization {100 * utilization:.1f} %")

    problems = []
    if unrouted:
        problems.append(f"{unrouted:.0f} unrouted nets")
    if drc_errors or drc_markers:
        problems.append(f"{drc_errors:.0f} DRC violations ({drc_markers} in the DRC report)")
    if antenna_nets:
        problems.append(f"{antenna_nets:.0f} nets with antenna violations")
    for (check, corner), slack in slacks.items():
        if slack < 0:
            problems.append(f"negative {check} slack at the {corner} corner")
    # Both sides time 6_final.odb with the same constraints, propagated clocks and the extracted
    # parasitics, so the worst of the two corners must equal the flow's figure to the rounding.
    for check, flow_slack in (("setup", flow_setup), ("hold", flow_hold)):
        corner_worst = min(slacks[check, corner] for corner in ("slow", "fast"))
        if abs(corner_worst - flow_slack) > 0.002:
            problems.append(f"worst {check} slack {corner_worst:.3f} ns of the corners disagrees"
                            f" with the flow's {flow_slack:.3f} ns")
    if problems:
        print(f"RESULT {name} FAIL {', '.join(problems)}")
        return 1
    print(f"RESULT {name} PASS all nets routed, no DRC or antenna violation,"
          " no negative slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
