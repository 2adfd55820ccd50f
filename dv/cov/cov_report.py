#!/usr/bin/env python3
# =============================================================================
# cov_report.py : per-unit line and branch summary
# =============================================================================
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
# Every line of the data is a comment or a point, and anything else means the
# file was cut short or the format changed, so it stops the report.
def read_points(data_file):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    text = Path(data_file).read_text(errors="replace")
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            raise SystemExit(f"FAIL {data_file}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        yield fields, int(match.group(2))


def source_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_waivers(waiver_file):
    if not Path(waiver_file).is_file():
        raise SystemExit(f"FAIL {waiver_file}: no such waiver file")
    waivers = []
    for number, line in enumerate(Path(waiver_file).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or len(fields[2].strip()) < 10:
            raise SystemExit(f"FAIL {waiver_file}:{number}: waiver has no reason")
        waivers.append(
            {"file": fields[0], "pattern": re.compile(fields[1]), "reason": fields[2],
             "used": 0, "where": f"{waiver_file}:{number}"})
    return waivers


# Source files that the report covers, as they stand in the tree
class Scope:
    def __init__(self, prefix, skips):
        self.prefix = prefix
        self.skips = [re.compile(skip) for skip in skips]

    def holds(self, file_name):
        return file_name.startswith(self.prefix) and \
            not any(skip.fullmatch(file_name) for skip in self.skips)

    def files(self):
        root = Path(self.prefix)
        names = [str(path) for path in root.rglob("*") if path.is_file()]
        return [name for name in names if self.holds(name)]


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
def read_cover_waivers(waiver_file):
    if not Path(waiver_file).is_file():
        raise SystemExit(f"FAIL {waiver_file}: no such cover waiver file")
    waivers = []
    for number, line in enumerate(Path(waiver_file).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2 or len(fields[1].strip()) < 10:
            raise SystemExit(f"FAIL {waiver_file}:{number}: cover waiver has no reason")
        waivers.append({"pattern": re.compile(fields[0]), "reason": fields[1].strip(),
                        "used": 0, "where": f"{waiver_file}:{number}"})
    return waivers


# Bins of the test plan's cover groups: each is hit or waived with a reason
def report_cover_points(data_file, source, waiver_file, listing):
    bins = defaultdict(int)
    for fields, count in read_points(data_file):
        if fields.get("t") == "covergroup" and re.fullmatch(source, fields.get("f", "")):
            bins[fields["h"]] += count
    if not bins:
        print(f"FAIL no cover group bins reported from {source}")
        return 1
    waivers = read_cover_waivers(waiver_file)
    groups = defaultdict(lambda: [0, 0, 0])
    status = 0
    lines = []
    for name, count in sorted(bins.items()):
        group = name.split(".")[0]
        groups[group][1] += 1
        if count:
            groups[group][0] += 1
            lines.append(f"hit     {count:>8}  {name}")
            continue
        reason = next((w for w in waivers if w["pattern"].fullmatch(name)), None)
        if reason:
            reason["used"] += 1
            groups[group][2] += 1
            lines.append(f"waived  {0:>8}  {name}  ({reason['reason']})")
        else:
            lines.append(f"MISSED  {0:>8}  {name}")
            print(f"FAIL cover point {name} not hit and not waived")
            status = 1
    print(f"{'cover group':<20} {'hit':>5} {'waived':>7} {'bins':>5}")
    total = [0, 0, 0]
    for group, (hit, count, waived_count) in sorted(groups.items()):
        print(f"{group:<20} {hit:>5} {waived_count:>7} {count:>5}")
        total = [total[0] + hit, total[1] + count, total[2] + waived_count]
    print(f"{'total':<20} {total[0]:>5} {total[2]:>7} {total[1]:>5}")
    # A waived bin that is now hit is good news, so it is reported, not failed
    for waiver in waivers:
        if not waiver["used"]:
            print(f"NOTE {waiver['where']}: cover waiver matches no missed bin, remove it")
    if listing:
        Path(listing).write_text("\n".join(lines) + "\n")
        print(f"cover points listed in {listing}")
    return status


# -----------------------------------------------------------------------------
# Lines and branches
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--title", default="RTL", help="block named in the heading")
    parser.add_argument("--scope", default="rtl/", help="path prefix of the counted sources")
    parser.add_argument("--skip", action="append", default=[],
                        help="sources under the scope that are not counted (regex)")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--units", required=True, help="units that must report")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write uncovered lines here")
    parser.add_argument("--cover-waivers", help="cover point waivers; checks the cover groups")
    parser.add_argument("--cover-source", default="dv/cov/.*",
                        help="files of the cover groups (regex)")
    parser.add_argument("--cover-list", help="write every cover bin here")
    parser.add_argument("data")
    args = parser.parse_args()

    print(f"==== {args.title} coverage ====")
    if not Path(args.data).is_file():
        print(f"FAIL {args.data}: no coverage data")
        return 1

    # Waivers apply to a report only when they name one of its files, so that
    # both blocks can share one waiver file and each still checks its own. A
    # waiver that names no file of the tree at all fails in every report.
    scope = Scope(args.scope, args.skip)
    files = scope.files()
    tree = Scope(args.scope.split("/")[0] + "/", []).files()
    status = 0
    waivers = []
    for waiver in read_waivers(args.waivers):
        if any(re.fullmatch(waiver["file"], name) for name in files):
            waivers.append(waiver)
        elif not any(re.fullmatch(waiver["file"], name) for name in tree):
            print(f"FAIL {waiver['where']}: waiver names no source file")
            status = 1
    sources = {}

    def text_of(file_name, line):
        if file_name not in sources:
            sources[file_name] = Path(file_name).read_text().splitlines()
        lines = sources[file_name]
        return lines[line - 1] if 0 < line <= len(lines) else ""

    def waived(file_name, line):
        for waiver in waivers:
            if re.fullmatch(waiver["file"], file_name) and \
                    waiver["pattern"].search(text_of(file_name, line)):
                waiver["used"] += 1
                return True
        return False

    # Points of the scope merged over instances and builds
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for fields, count in read_points(args.data):
        file_name = fields.get("f", "")
        if not scope.holds(file_name):
            continue
        for line in source_lines(fields):
            line_hits[(file_name, line)] += count
        if fields.get("o") in BRANCH_KINDS:
            key = (file_name, int(fields["l"]), fields.get("n"), fields["o"])
            branch_hits[key] += count

    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    uncovered = []
    for (file_name, line), count in sorted(line_hits.items()):
        unit = file_name.split("/")[1]
        if waived(file_name, line):
            totals[unit][4] += 1
            continue
        totals[unit][1] += 1
        if count:
            totals[unit][0] += 1
        else:
            uncovered.append(f"{file_name}:{line}: {text_of(file_name, line).strip()}")
    for (file_name, line, _, kind), count in sorted(branch_hits.items()):
        unit = file_name.split("/")[1]
        if waived(file_name, line):
            continue
        totals[unit][3] += 1
        if count:
            totals[unit][2] += 1
        else:
            uncovered.append(
                f"{file_name}:{line}: [{kind}] {text_of(file_name, line).strip()}")

    # Table
    print(f"{'unit':<8} {'lines':^13} {'line %':>7} {'branches':^13} {'branch %':>9}")
    grand = [0, 0, 0, 0, 0]
    for unit in sorted(set(totals) | set(args.units.split())):
        line_hit, line_total, branch_hit, branch_total, _ = totals.get(unit, [0] * 5)
        if unit in args.units.split() and line_total == 0:
            print(f"{unit:<8} FAIL no coverage points reported")
            status = 1
            continue
        grand = [a + b for a, b in zip(grand, totals[unit])]
        print(f"{unit:<8} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>7.1f}"
              f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>9.1f}")
    line_pct = percent(grand[0], grand[1])
    branch_pct = percent(grand[2], grand[3])
    print(f"{'total':<8} {grand[0]:>6}/{grand[1]:<6} {line_pct:>7.1f}"
          f" {grand[2]:>6}/{grand[3]:<6} {branch_pct:>9.1f}")
    print(f"waived lines: {grand[4]}")

    # Waivers that no longer match anything
    for waiver in waivers:
        if not waiver["used"]:
            print(f"FAIL {waiver['where']}: waiver matches no coverage point")
            status = 1

    if args.uncovered:
        Path(args.uncovered).write_text("\n".join(uncovered) + "\n")
        print(f"uncovered points listed in {args.uncovered}")

    if min(line_pct, branch_pct) < args.min:
        print(f"FAIL {args.title} coverage below {args.min:.0f}%: "
              f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        status = 1
    else:
        print(f"PASS {args.title} coverage lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
    if args.cover_waivers:
        status |= report_cover_points(args.data, args.cover_source, args.cover_waivers,
                                      args.cover_list)
    return status


if __name__ == "__main__":
    sys.exit(main())
