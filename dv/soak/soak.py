#!/usr/bin/env python3
# =============================================================================
# soak.py : top-level random tests over many seeds in both simulators
# =============================================================================
import argparse
import datetime
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "cov"))
import cov_run  # noqa: E402

SOAK_TESTS = {"rand", "link_deact", "retry_storm"}
DEFAULT_TXNS = 400
REDUCED = "-GREDUCED=1"


# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
def test_of(options):
    for option in options:
        if option.startswith("+TEST="):
            return option.split("=", 1)[1]
    return ""


# Rows that differ only in size, length or seed are run once
def row_key(options):
    kept = []
    for option in options:
        if option == REDUCED or option.startswith("+TXNS="):
            continue
        kept.append(re.sub(r"^@random-init=\d+:", "@random-init=:", option))
    return tuple(sorted(kept))


def read_rows(top_list, soak_list):
    rows = []
    for line in Path(top_list).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if test_of(fields[4:]) in SOAK_TESTS:
            rows.append((fields[0], fields[1], fields[2], fields[4:]))
    for line in Path(soak_list).read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields:
            rows.append((fields[0], "dv/tb/tb.f", "tb", fields[1:]))
    unique = {}
    for row in rows:
        unique.setdefault(row_key(row[3]), row)
    return list(unique.values())


# Options of one row at one size, with the run made longer
def sized(options, size, txns_scale, cycle_limit):
    kept = [o for o in options if o != REDUCED and not o.startswith("+CYCLE_LIMIT=")]
    if size == "reduced":
        kept.insert(0, REDUCED)
    txns = DEFAULT_TXNS
    for option in kept:
        if option.startswith("+TXNS="):
            txns = int(option.split("=", 1)[1])
    kept = [o for o in kept if not o.startswith("+TXNS=")]
    kept.append(f"+TXNS={txns * txns_scale}")
    kept.append(f"+CYCLE_LIMIT={cycle_limit}")
    return kept


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
class Soak:
    def __init__(self, args):
        self.args = args
        self.root = Path(args.build)
        self.lock = threading.Lock()
        self.results = self.root / "results.tsv"
        for folder in ("lists", "sim", "verilator", "data"):
            (self.root / folder).mkdir(parents=True, exist_ok=True)
        self.binaries = {}

    def record(self, fields):
        with self.lock:
            with open(self.results, "a") as out:
                out.write("\t".join(str(f) for f in fields) + "\n")
            print(" ".join(str(f) for f in fields[:6]), flush=True)

    def run_sim(self, name, file_list, top, seed, options):
        list_file = self.root / "lists" / f"{name}.list"
        list_file.write_text(f"{name} {file_list} {top} {seed} {' '.join(options)}\n")
        env = dict(os.environ, BUILD=str(self.root / "sim"), JOBS="1",
                   TEST_TIMEOUT=str(self.args.timeout))
        env.pop("TESTS", None)
        env.pop("KNOWN", None)
        start = time.time()
        result = subprocess.run([self.args.regress, str(list_file)], env=env,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        passed = result.returncode == 0 and f"PASS {name}" in result.stdout
        return passed, time.time() - start, self.root / "sim" / f"{name}.log"

    def build_verilator(self, size):
        params = [REDUCED] if size == "reduced" else []
        key = cov_run.build_name(self.args.tb_list, "tb", params)
        folder = self.root / "verilator" / key
        log = self.root / "verilator" / f"build_{key}.log"
        ok, seconds = cov_run.build(folder, self.args.tb_list, "tb", params, 1, log)
        print(f"{'BUILT' if ok else 'FAIL build'} verilator {size} ({seconds:.0f}s)", flush=True)
        self.binaries[size] = folder / "Vsim" if ok else None

    def run_verilator(self, name, size, seed, options):
        binary = self.binaries.get(size)
        if binary is None:
            return False, 0.0, "build failed"
        _, plusargs = cov_run.split_options([o for o in options if o != REDUCED])
        passed, code, seconds, log = cov_run.run(
            binary, name, seed, plusargs, self.root / "data", self.root / "verilator",
            self.args.timeout)
        (self.root / "data" / f"{name}.dat").unlink(missing_ok=True)
        return passed, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-list", default="dv/tests/cases/top.list")
    parser.add_argument("--soak-list", default="dv/soak/soak.list")
    parser.add_argument("--build", default="build/soak")
    parser.add_argument("--regress", required=True)
    parser.add_argument("--tb-list", default="dv/cov/cov_tb.f")
    parser.add_argument("--seeds", type=int, default=50)
    parser.add_argument("--first-seed", type=int, default=1001)
    parser.add_argument("--txns-scale", type=int, default=2)
    parser.add_argument("--cycle-limit", type=int, default=2000000)
    parser.add_argument("--sizes", default="reduced,full")
    parser.add_argument("--sims", default="sim,verilator")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--until", help="UTC time HH:MM after which no run starts")
    args = parser.parse_args()

    soak = Soak(args)
    rows = read_rows(args.top_list, args.soak_list)
    sizes = args.sizes.split(",")
    sims = args.sims.split(",")
    deadline = None
    if args.until:
        hour, minute = (int(x) for x in args.until.split(":"))
        now = datetime.datetime.now(datetime.timezone.utc)
        deadline = now.replace(hour=hour, minute=minute, second=0, microsecond=0).timestamp()

    # One seed of every row, size and simulator before the next seed
    jobs = []
    for index in range(args.seeds):
        seed = args.first_seed + index
        for name, file_list, top, options in rows:
            for size in sizes:
                for sim in sims:
                    # The random start state is a simulator option with no
                    # Verilator equivalent for one module alone
                    if sim == "verilator" and any(o.startswith("@") for o in options):
                        continue
                    run_options = sized(options, size, args.txns_scale, args.cycle_limit)
                    run_name = f"{re.sub('^top_', '', name)}_{size}_{seed}"
                    jobs.append((sim, size, run_name, name, file_list, top, seed, run_options))

    pending = list(jobs)
    queue_lock = threading.Lock()
    failures = []
    counts = {"run": 0, "pass": 0}

    def next_job():
        with queue_lock:
            if deadline and time.time() > deadline:
                return None
            for position, job in enumerate(pending):
                if job[0] == "verilator" and job[1] not in soak.binaries:
                    continue
                return pending.pop(position)
            return None if not pending else "wait"

    def worker(builds):
        for size in builds:
            soak.build_verilator(size)
        while True:
            job = next_job()
            if job is None:
                return
            if job == "wait":
                time.sleep(5)
                continue
            sim, size, run_name, row, file_list, top, seed, options = job
            if sim == "sim":
                passed, seconds, log = soak.run_sim(run_name, file_list, top, seed, options)
            else:
                passed, seconds, log = soak.run_verilator(run_name, size, seed, options)
            txns = next(o for o in options if o.startswith("+TXNS="))
            soak.record(["PASS" if passed else "FAIL", sim, size, row, seed, txns,
                         f"{seconds:.0f}s", log, " ".join(options)])
            with queue_lock:
                counts["run"] += 1
                counts["pass"] += passed
                if not passed:
                    failures.append((sim, size, row, seed, log))

    # The Verilator builds take one worker each while the others run
    builds = [[] for _ in range(args.jobs)]
    if "verilator" in sims:
        for position, size in enumerate(sizes):
            builds[position % args.jobs].append(size)
    threads = [threading.Thread(target=worker, args=(builds[k],)) for k in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    print(f"soak: {counts['run']} of {len(jobs)} runs made, {counts['pass']} passed, "
          f"{len(failures)} failed", flush=True)
    for sim, size, row, seed, log in failures:
        print(f"FAIL {sim} {size} {row} seed {seed} log={log}", flush=True)
    if counts["run"] < len(jobs):
        print(f"NOT RUN {len(jobs) - counts['run']} runs (deadline reached)", flush=True)
    return 1 if failures or counts["run"] < len(jobs) else 0


if __name__ == "__main__":
    sys.exit(main())
