#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL faults
# =============================================================================
"""Usage:
  mutants.py draw --count N --seed S [--units u1,u2]   add N rows to mutants.tsv
  mutants.py redraw --seed S                           replace rows whose line is gone
  mutants.py run [--units u1,u2] [--ids M01,M02]        run rows against their tests
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
MAX_WAIVERS = 2
# Each row runs its list with this many simulator jobs
JOBS_PER_ROW = 2
HEADER = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|pend|credit|busy|hit|wait|grant|done|stall|full|empty|live|owe|age")

# Unit folders and the test that covers each
UNITS = {
    "link": ("rtl/link", "link"),
    "regs": ("rtl/regs", "regs"),
    "excl": ("rtl/excl", "excl"),
    "admit": ("rtl/admit", "admit"),
    "snp": ("rtl/snp", "snp"),
    "sf": ("rtl/sf", "sf"),
    "mem": ("rtl/mem", "mem"),
    "trk": ("rtl/trk", "trk"),
    "ram": ("rtl/ram", "sf"),
    "dvm": ("rtl/dvm", "dvm"),
}


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for raw in handle:
                if raw.startswith("#") or not raw.strip():
                    continue
                fields = raw.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(HEADER, fields)))
    return rows


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for raw in handle:
                if raw.startswith("#") or not raw.strip():
                    continue
                ident, reason = raw.rstrip("\n").split("\t", 1)
                waived[ident] = reason
    return waived


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL.\n")
        handle.write("# old and new are the whole source line before and after the fault.\n")
        handle.write("\t".join(HEADER) + "\n")
        for row in rows:
            handle.write("\t".join(row[key] for key in HEADER) + "\n")


def is_code(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    if re.match(r"^(module|endmodule|import|input|output|parameter|localparam|logic|typedef|`|assert|property|cover)", stripped):
        return False
    return True


ASSIGNMENT = re.compile(r"^\s*[\w.\[\]:+\-' ]+<=")


def apply_operator(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        position = code.find(old)
        # A nonblocking assignment is no comparison
        if old == "<=" and ASSIGNMENT.match(code) and position == code.find("<="):
            position = code.find(old, position + 2)
        if position >= 0:
            return old, new, text[:position] + new + text[position + len(old):]
    return None


def candidates(unit):
    folder, _ = UNITS[unit]
    result = []
    for name in sorted(os.listdir(os.path.join(ROOT, folder))):
        if not name.endswith(".sv") or name.endswith("_chk.sv"):
            continue
        path = os.path.join(folder, name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if is_code(text) and apply_operator(text):
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    result.append((path, number, kind, text.rstrip("\n")))
    return result


def shuffled(items, seed):
    # shuf with a fixed random source keeps the draw repeatable
    with tempfile.NamedTemporaryFile("w", suffix=".seed") as source:
        source.write((str(seed) * 4096)[:65536])
        source.flush()
        text = "\n".join(str(index) for index in range(len(items)))
        order = subprocess.run(["shuf", "--random-source=" + source.name], input=text,
                               text=True, capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def next_number(rows):
    return max([int(row["id"][1:]) for row in rows] + [0]) + 1


def line_present(row):
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        return any(text.rstrip("\n") == row["old"] for text in handle)


def redraw(args):
    # A row whose line is gone leaves the table, and a new row of the same
    # unit and kind is drawn for it; rows that remain are never edited
    rows = read_table()
    kept = [row for row in rows if line_present(row)]
    gone = [row for row in rows if not line_present(row)]
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = next_number(rows)
    added = []
    for row in gone:
        pool = [item for item in candidates(row["unit"])
                if item[2] == row["kind"] and (item[0], item[3]) not in taken]
        pool = shuffled(pool, args.seed + int(row["id"][1:]))
        if not pool:
            print("NO-CANDIDATE %s: unit %s has no %s line left" % (row["id"], row["unit"], row["kind"]))
            return 1
        path, number, kind, text = pool[0]
        _, _, mutated = apply_operator(text)
        test = "alu" if "atomic" in path else UNITS[row["unit"]][1]
        new_row = {"id": "M%02d" % next_id, "unit": row["unit"], "kind": kind, "file": path,
                   "line": str(number), "old": text, "new": mutated, "test": test}
        print("GONE %s %s:%s, redrawn as %s %s:%d" % (row["id"], row["file"], row["line"],
                                                     new_row["id"], path, number))
        added.append(new_row)
        taken.add((path, text))
        next_id += 1
    write_table(kept + added)
    print("redraw: %d rows gone, %d drawn" % (len(gone), len(added)))
    return 0


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    units = args.units.split(",")
    pool = []
    for unit in units:
        pool += [(unit,) + item for item in candidates(unit)]
    pool = shuffled(pool, args.seed)
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    added = 0
    next_id = next_number(rows)
    for unit, path, number, kind, text in pool:
        if (path, text) in taken or want[kind] == 0:
            continue
        _, _, mutated = apply_operator(text)
        test = "alu" if "atomic" in path else UNITS[unit][1]
        rows.append({"id": "M%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "old": text, "new": mutated, "test": test})
        taken.add((path, text))
        want[kind] -= 1
        next_id += 1
        added += 1
        if added == args.count:
            break
    write_table(rows)
    print("added %d rows" % added)


def run_row(row, work):
    """Apply one row to its own copy and run its list; returns (status, label)."""
    copy = os.path.join(work, row["id"])
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    # The line is found by its text, nearest its drawn number, since
    # later edits above it move it
    places = [number for number, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    if not places:
        return "GONE", "%s %s:%s (run mutants.py redraw and commit the table)" % (
            row["id"], row["file"], row["line"])
    index = min(places, key=lambda number: abs(number + 1 - int(row["line"])))
    lines[index] = row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    lists = [os.path.join("dv", "tests", "cases", row["test"] + ".list")]
    build = subprocess.run(["make", "-s", "build-check", "CHECK_LISTS=" + " ".join(lists)],
                           cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        return "NO-BUILD", "%s %s:%s" % (row["id"], row["file"], row["line"])
    # One failing test kills the row, so the rest of the list is not started
    env = dict(os.environ, BUILD=os.path.join("build", "test"), KNOWN="", STOP_ON_FAIL="1",
               JOBS=str(JOBS_PER_ROW))
    result = subprocess.run(["bash", "tools/regress.sh"] + lists, cwd=copy, env=env,
                            capture_output=True, text=True)
    # Only a test that ran and failed kills a row: a missing list or a test
    # without a result is no kill
    failed = re.findall(r"^FAIL \S+ rc=(\d+) ", result.stdout, re.MULTILINE)
    label = "%s %s:%d" % (row["id"], row["file"], index + 1)
    if any(code != "124" for code in failed):
        return "KILLED", label
    if failed:
        return "TIMEOUT", label
    if result.returncode != 0:
        return "NO-RUN", label
    return "SURVIVED", label


def run(args):
    rows = read_table()
    if not args.units and not args.ids:
        print("mutants: no unit or row selected")
        return 1
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("mutants: the selection holds no row")
        return 1
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    waived = read_waivers()
    # Rows proved equivalent by eqy are not waivers; the rest are capped
    unproved = [ident for ident, reason in waived.items() if not reason.startswith("Equivalent:")]
    if len(unproved) > MAX_WAIVERS:
        print("mutants: %d waivers, at most %d are allowed" % (len(unproved), MAX_WAIVERS))
        return 1
    killed = survived = broken = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, work), rows))
    for row, (status, label) in zip(rows, results):
        if status in ("GONE", "NO-BUILD", "NO-RUN"):
            broken += 1
            print("%s %s" % (status, label))
        elif status == "KILLED":
            killed += 1
            print("KILLED " + label)
        elif status == "SURVIVED" and row["id"] in waived:
            print("WAIVED %s (%s)" % (label, waived[row["id"]]))
        else:
            survived += 1
            print("%s %s" % (status, label))
    print("mutants: %d killed, %d survived, %d not built, not run or gone" % (killed, survived, broken))
    # A row that cannot run is no pass: the table must be redrawn first
    return 1 if survived or broken else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--units", default=",".join(UNITS))
    redraw_parser = sub.add_parser("redraw")
    redraw_parser.add_argument("--seed", type=int, required=True)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // JOBS_PER_ROW),
                            help="rows run at once")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "redraw":
        return redraw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
