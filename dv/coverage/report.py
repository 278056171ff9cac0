#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

RTL = "rtl/"


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as data:
        for row in data:
            match = re.match(r"C '(.*)' (\d+)\s*$", row)
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            # instances of one module add up, so a point is keyed by its place in the source
            key = tuple(fields.get(name, "") for name in ("f", "l", "n", "page", "o", "S"))
            points[key] += int(match.group(2))
    return points


def read_exclusions(path, errors):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(table, 1):
            if not row.strip() or row.startswith("#"):
                continue
            cells = row.rstrip("\n").split("\t")
            if len(cells) != 3 or not cells[1].strip() or not cells[2].strip():
                errors.append(f"{path}:{number}: want file, the excluded line's text, and a reason")
                continue
            if not os.path.isfile(cells[0]):
                errors.append(f"{path}:{number}: no file {cells[0]}")
                continue
            # the text names the line, so an edit above it cannot move the exclusion
            with open(cells[0], encoding="utf-8") as source:
                found = [line for line, text in enumerate(source, 1) if text.strip() == cells[1].strip()]
            if len(found) != 1:
                errors.append(f"{path}:{number}: {len(found)} lines of {cells[0]} read '{cells[1].strip()}', want one")
                continue
            rows.append({"file": cells[0], "lines": set(found), "text": f"{cells[0]}:{found[0]}",
                         "points": 0, "hit": 0})
    return rows


def excluded_by(rows, name, line):
    for row in rows:
        if row["file"] == name and line in row["lines"]:
            return row
    return None


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--unhit")
    args = parser.parse_args()

    errors = []
    points = read_points(args.data)
    rows = read_exclusions(args.exclusions, errors)

    # line and branch-arm points of the rtl
    lines = collections.defaultdict(dict)
    arms = collections.defaultdict(lambda: [0, 0])
    unhit_arms = collections.defaultdict(list)
    for (name, line, column, page, kind, spans), count in points.items():
        name = os.path.normpath(name)
        if not name.startswith(RTL) or not (page.startswith("v_line/") or page.startswith("v_branch/")):
            continue
        row = excluded_by(rows, name, int(line))
        if row:
            row["points"] += 1
            row["hit"] += count > 0
            continue
        for number in parse_lines(spans) if spans else {int(line)}:
            if not excluded_by(rows, name, number):
                lines[name][number] = lines[name].get(number, False) or count > 0
        if page.startswith("v_branch/") or kind != "block":
            arms[name][0] += count > 0
            arms[name][1] += 1
            if count == 0:
                unhit_arms[name].append(f"{line}:{kind}")

    if not lines:
        errors.append(f"{args.data}: no line coverage of {RTL}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':32} {'lines':>15} {'branch arms':>15}")
    line_total = [0, 0]
    arm_total = [0, 0]
    for name in sorted(lines):
        line_hit = sum(lines[name].values())
        line_count = len(lines[name])
        arm_hit, arm_count = arms[name]
        line_total[0] += line_hit
        line_total[1] += line_count
        arm_total[0] += arm_hit
        arm_total[1] += arm_count
        print(f"{name:32} {line_hit:5}/{line_count:5} {percent(line_hit, line_count):5.1f}% "
              f"{arm_hit:5}/{arm_count:5} {percent(arm_hit, arm_count):5.1f}%")
    silent = sorted(os.path.join(RTL, name) for name in os.listdir(RTL)
                    if name.endswith(".sv") and os.path.join(RTL, name) not in lines)
    print(f"no line or branch points: {' '.join(silent) or 'none'}")
    line_percent = percent(*line_total)
    arm_percent = percent(*arm_total)
    print(f"{'total':32} {line_total[0]:5}/{line_total[1]:5} {line_percent:5.1f}% "
          f"{arm_total[0]:5}/{arm_total[1]:5} {arm_percent:5.1f}%")

    # exclusions must hide only what no test reaches
    for row in rows:
        print(f"excluded {row['text']}: {row['points']} points")
        if row["points"] == 0:
            errors.append(f"exclusion {row['text']} matches no coverage point")
        if row["hit"]:
            errors.append(f"exclusion {row['text']} was reached by a test")

    # test plan cover points, summed over instances and builds
    with open(args.cover, encoding="utf-8") as source:
        labels = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", source.read(), re.M)
    cover_file = os.path.normpath(args.cover)
    hits = collections.Counter()
    for (name, _, _, page, kind, _), count in points.items():
        if os.path.normpath(name) == cover_file and page.startswith("v_user/"):
            hits[kind] += count
    if not labels:
        errors.append(f"{args.cover}: no cover points")
    unhit = [label for label in labels if hits[label] == 0]
    for label in labels:
        state = "hit" if label not in unhit else "UNHIT"
        print(f"cover {label:28} {state:5} {hits[label]}")

    # cover points of the other checkers are shown, not judged
    others = collections.Counter()
    for (name, line, _, page, kind, _), count in points.items():
        if page.startswith("v_user/") and os.path.normpath(name) != cover_file:
            others[f"{os.path.basename(name)}:{line} {kind}"] += count
    print(f"checker cover points never hit: {' '.join(key for key in sorted(others) if not others[key]) or 'none'}")

    if args.unhit:
        with open(args.unhit, "w", encoding="utf-8") as listing:
            for name in sorted(lines):
                missed = [number for number, hit in lines[name].items() if not hit]
                if missed:
                    listing.write(f"{name} lines {ranges(missed)}\n")
                if unhit_arms[name]:
                    listing.write(f"{name} arms {' '.join(unhit_arms[name])}\n")

    if line_percent < args.minimum:
        errors.append(f"line coverage {line_percent:.1f}% is below {args.minimum:.0f}%")
    if arm_percent < args.minimum:
        errors.append(f"branch-arm coverage {arm_percent:.1f}% is below {args.minimum:.0f}%")
    if unhit:
        errors.append(f"{len(unhit)} cover points never hit: {' '.join(unhit)}")
    for error in errors:
        print(f"FAIL {error}")
    print(f"coverage: lines {line_percent:.1f}%, branch arms {arm_percent:.1f}%, "
          f"cover points {len(labels) - len(unhit)}/{len(labels)}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
