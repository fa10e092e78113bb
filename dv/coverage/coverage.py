#!/usr/bin/env python3

import argparse
import collections
import pathlib
import re
import sys

UNITS = ["fe", "ddc", "sync", "fft", "chest", "eq", "csr", "common"]
GOAL = 90.0


def parse_points(path):
    points = collections.defaultdict(int)
    raw = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            # instances of one module share a point, hit if any instance hits it
            kind = fields.get("t") or fields.get("page", "").split("/")[0]
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind,
                   fields.get("o", ""), fields.get("S", ""))
            points[key] += int(match.group(2))
            raw.append((key, text))
    return points, raw


def span_lines(line, span):
    lines = {line}
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, root):
    # file | text of the first line | whole text of the last line | reason
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 4 or not all(fields):
            sys.exit(f"{path}:{number}: exclusion needs file | first line | last line | reason")
        name, first_text, last_text, reason = fields
        source = (root / name).read_text().splitlines()
        starts = [index for index, line in enumerate(source, 1) if first_text in line]
        if len(starts) != 1:
            sys.exit(f"{path}:{number}: '{first_text}' found {len(starts)} times in {name}")
        ends = [index for index in range(starts[0], len(source) + 1)
                if source[index - 1].strip() == last_text]
        if not ends:
            sys.exit(f"{path}:{number}: no line '{last_text}' after '{first_text}' in {name}")
        rules.append({"file": name, "first": starts[0], "last": ends[0], "reason": reason,
                      "used": 0})
    return rules


def unit_of(relative):
    parts = pathlib.PurePosixPath(relative).parts
    if len(parts) == 2:
        return "common"
    return parts[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True, type=pathlib.Path)
    parser.add_argument("--root", required=True, type=pathlib.Path)
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--report", required=True, type=pathlib.Path)
    parser.add_argument("--filtered", required=True, type=pathlib.Path)
    args = parser.parse_args()

    root = args.root.resolve()
    points, raw = parse_points(args.dat)
    rules = read_exclusions(args.exclusions, root)

    # rtl points only, exclusions applied
    lines = collections.defaultdict(lambda: collections.defaultdict(list))
    branches = collections.defaultdict(list)
    users = []
    excluded = collections.Counter()
    kept = set()
    for (name, line, column, kind, comment, span), count in sorted(points.items()):
        if kind not in ("line", "branch"):
            users.append((name, line, comment, count))
            kept.add((name, line, column, kind, comment, span))
            continue
        try:
            relative = pathlib.Path(name).resolve().relative_to(root).as_posix()
        except ValueError:
            continue
        if not relative.startswith("rtl/"):
            continue
        rule = next((r for r in rules if r["file"] == relative and r["first"] <= line <= r["last"]), None)
        if rule:
            rule["used"] += 1
            excluded[kind] += 1
            continue
        kept.add((name, line, column, kind, comment, span))
        if kind == "line":
            for number in span_lines(line, span):
                lines[relative][number].append(count)
        elif kind == "branch":
            branches[relative].append((line, column, comment, count))

    # rtl points without exclusions, for the annotated sources
    with open(args.filtered, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, text in raw:
            if key in kept:
                handle.write(text)

    stale = [r for r in rules if not r["used"]]
    for rule in stale:
        print(f"exclusion {rule['file']}:{rule['first']}-{rule['last']} matches no coverage point")

    # per unit figures
    totals = {unit: [0, 0, 0, 0] for unit in UNITS}
    uncovered = []
    for relative in sorted(set(lines) | set(branches)):
        figure = totals[unit_of(relative)]
        for number, counts in sorted(lines[relative].items()):
            figure[1] += 1
            if all(counts):
                figure[0] += 1
            else:
                uncovered.append((relative, number, "line", ""))
        for line, column, comment, count in branches[relative]:
            figure[3] += 1
            if count:
                figure[2] += 1
            else:
                uncovered.append((relative, line, "branch", f"{comment} col {column}"))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    grand = [sum(f[i] for f in totals.values()) for i in range(4)]
    for unit in UNITS + ["total"]:
        figure = grand if unit == "total" else totals[unit]
        if unit == "common" and not figure[1] + figure[3]:
            continue
        print(f"MEASURED coverage_{unit} lines {percent(figure[0], figure[1]):.1f} % "
              f"({figure[0]}/{figure[1]}) branches {percent(figure[2], figure[3]):.1f} % "
              f"({figure[2]}/{figure[3]})")
    print(f"MEASURED coverage_excluded {len(rules)} entries, {excluded['line']} line points, "
          f"{excluded['branch']} branch points")

    user_hit = sum(1 for u in users if u[3])
    print(f"MEASURED coverage_cover_points {user_hit}/{len(users)}")

    # annotated list of what was missed
    with open(args.report, "w", encoding="utf-8") as handle:
        for relative, number, kind, detail in uncovered:
            handle.write(f"{relative}:{number} {kind} {detail}\n".rstrip() + "\n")
        for name, line, comment, count in users:
            handle.write(f"cover {comment} {count}\n")
    print(f"uncovered lines and branches written to {args.report}")

    failed = False
    for name, line, comment, count in users:
        if not count:
            print(f"cover point not hit: {comment}")
    if not users:
        print("no cover points in the coverage database")
    if stale:
        failed = True
    line_total = percent(grand[0], grand[1])
    branch_total = percent(grand[2], grand[3])
    if not grand[1] or not grand[3]:
        print("RESULT coverage FAIL no rtl coverage points")
        return 1
    verdict = "PASS" if line_total >= GOAL and branch_total >= GOAL and not failed else "FAIL"
    print(f"RESULT coverage {verdict} lines {line_total:.1f} %, branches {branch_total:.1f} % "
          f"(goal {GOAL:.0f} %)")
    cover_verdict = "PASS" if users and user_hit == len(users) else "FAIL"
    print(f"RESULT coverage-cover-points {cover_verdict} {user_hit}/{len(users)} hit")
    return 0 if verdict == "PASS" and cover_verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
