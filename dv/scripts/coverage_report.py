#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged lcov file, with reasoned exclusions."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Blocks whose figures are printed and judged on their own as well as in the total
BLOCKS = {"tme_cdr": re.compile(r"^rtl/tme_cdr(_\w+)?\.sv$"),
          "tme_rsfec": re.compile(r"^rtl/tme_(rsfec(_\w+)?|gf_pkg)\.sv$")}


def read_exclusions(path):
    excluded = {}
    if not path.exists():
        return excluded
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"{path}:{number}: expected file, line and a reason separated by tabs")
        excluded[(fields[0], int(fields[1]))] = fields[2]
    return excluded


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            source = Path(text[3:]).resolve()
            try:
                source = str(source.relative_to(ROOT))
            except ValueError:
                source = str(source)
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            key = int(line)
            lines[source][key] = lines[source].get(key, 0) + int(count)
        elif text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
    return lines, branches


# Cover properties are the points on the user page. A point's name is its
# comment, and its hierarchy tells the instances of one checker apart.
def read_cover_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not text.startswith("C "):
            continue
        match = pattern.match(text)
        if not match:
            sys.exit(f"{path}:{number}: unparsed coverage line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if not fields.get("page", "").startswith("v_user"):
            continue
        name = fields.get("o", "")
        if not name:
            sys.exit(f"{path}:{number}: cover point without a name")
        points[name] += int(match.group(2))
    return points


# Cover points that no test reaches yet, each with its reason. They stay in the
# report and in the known issues of the README, and do not fail the stage.
def read_known_misses(path):
    known = {}
    if not path.exists():
        return known
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"{path}:{number}: expected a cover point and a reason separated by a tab")
        known[fields[0]] = fields[1]
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", type=Path)
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.tsv")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--missed", type=Path, help="write every missed line and branch here")
    parser.add_argument("--data", type=Path, help="merged coverage data with the cover points")
    parser.add_argument("--known-misses", type=Path,
                        default=ROOT / "dv" / "coverage_known_misses.tsv")
    args = parser.parse_args()

    if not args.info.exists():
        print(f"coverage: {args.info} does not exist")
        return 1
    excluded = read_exclusions(args.exclusions)
    lines, branches = read_info(args.info)
    sources = sorted(name for name in set(lines) | set(branches) if name.startswith("rtl/"))
    if not sources:
        print("coverage: no rtl/ source in the coverage data")
        return 1

    used = set()
    missed = []
    totals = [0, 0, 0, 0]
    block_totals = {block: [0, 0, 0, 0] for block in BLOCKS}
    print(f"{'file':34} {'lines':>13} {'branches':>13}")
    for name in sources:
        line_hit = line_all = branch_hit = branch_all = 0
        for line, count in sorted(lines[name].items()):
            if (name, line) in excluded:
                used.add((name, line))
                continue
            line_all += 1
            line_hit += count > 0
            if count == 0:
                missed.append(f"{name}:{line} line")
        for (line, block, branch), count in sorted(branches[name].items()):
            if (name, line) in excluded:
                used.add((name, line))
                continue
            branch_all += 1
            branch_hit += count > 0
            if count == 0:
                missed.append(f"{name}:{line} branch {branch}")
        counts = [line_hit, line_all, branch_hit, branch_all]
        totals = [total + count for total, count in zip(totals, counts)]
        for block, pattern in BLOCKS.items():
            if pattern.match(name):
                block_totals[block] = [total + count
                                       for total, count in zip(block_totals[block], counts)]
        print(f"{name:34} {line_hit:5}/{line_all:<5} {branch_hit:5}/{branch_all:<5}")

    stale = sorted(set(excluded) - used)
    for name, line in stale:
        print(f"coverage: exclusion {name}:{line} matches no coverage point")
    line_rate = 100.0 * totals[0] / max(totals[1], 1)
    branch_rate = 100.0 * totals[2] / max(totals[3], 1)
    print(f"coverage: lines {totals[0]}/{totals[1]} ({line_rate:.1f}%), "
          f"branches {totals[2]}/{totals[3]} ({branch_rate:.1f}%), "
          f"{len(used)} excluded lines, minimum {args.minimum:.0f}%")
    below = line_rate < args.minimum or branch_rate < args.minimum
    for block, (line_hit, line_all, branch_hit, branch_all) in block_totals.items():
        if line_all == 0 or branch_all == 0:
            print(f"coverage: no line or branch of {block} in the coverage data")
            below = True
            continue
        block_lines = 100.0 * line_hit / line_all
        block_branches = 100.0 * branch_hit / branch_all
        print(f"coverage: {block} lines {line_hit}/{line_all} ({block_lines:.1f}%), "
              f"branches {branch_hit}/{branch_all} ({block_branches:.1f}%), minimum {args.minimum:.0f}%")
        if block_lines < args.minimum or block_branches < args.minimum:
            below = True
    if args.missed:
        args.missed.write_text("\n".join(missed) + "\n")
    if below:
        print(f"coverage: {len(missed)} missed points")
        for point in missed:
            print(f"  missed {point}")

    # cover points
    never = []
    if args.data:
        if not args.data.exists():
            print(f"coverage: {args.data} does not exist")
            return 1
        points = read_cover_points(args.data)
        if not points:
            print("coverage: no cover point in the coverage data")
            return 1
        print(f"{'cover point':34} {'hits':>13}")
        for name, count in sorted(points.items()):
            print(f"{name:34} {count:13}")
            if count == 0:
                never.append(name)
        print(f"coverage: cover points {len(points) - len(never)}/{len(points)} hit")
        known = read_known_misses(args.known_misses)
        for name in never:
            if name in known:
                print(f"coverage: cover point {name} never hit, a known issue: {known[name]}")
            else:
                print(f"coverage: cover point {name} never hit")
        for name in sorted(set(known) - set(never)):
            print(f"coverage: cover point {name} is listed as a known miss but was hit")
        unknown = [name for name in never if name not in known]
        unlisted = [name for name in known if name not in points]
        for name in unlisted:
            print(f"coverage: known miss {name} names no cover point")
        never = unknown + unlisted

    if stale or never or totals[1] == 0 or totals[3] == 0:
        return 1
    return 1 if below else 0


if __name__ == "__main__":
    sys.exit(main())
