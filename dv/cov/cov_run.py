#!/usr/bin/env python3
# =============================================================================
# cov_run.py : build and run the coverage test subset
# =============================================================================
import argparse
import concurrent.futures
import hashlib
import os
import subprocess
import sys
import time
from pathlib import Path

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--coverage-line",
    "--coverage-user",
    "--assert",
    "--timescale",
    "1ps/1ps",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-ENUMVALUE",
    # Compile without optimization. The unit testbench programs become single
    # coroutines of several hundred thousand lines, and the runs are short.
    "-MAKEFLAGS",
    "OPT_FAST=-O0",
]


# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------
def read_lists(list_files):
    tests = {}
    for list_file in list_files:
        for line in Path(list_file).read_text().splitlines():
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            name, file_list, top, seed = fields[:4]
            tests[name] = (file_list, top, seed, fields[4:])
    return tests


def read_selection(select_file):
    names = []
    for line in Path(select_file).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def split_options(options):
    params = []
    plusargs = []
    index = 0
    while index < len(options):
        option = options[index]
        if option == "-G":
            params.append("-G" + options[index + 1])
            index += 1
        elif option.startswith("-G"):
            params.append(option)
        elif option == "-initreg":
            # Random register start, drawn from the run seed
            plusargs.append("+verilator+rand+reset+2")
            index += 1
        elif option.startswith("+"):
            plusargs.append(option)
        else:
            raise ValueError(f"option {option} has no coverage equivalent")
        index += 1
    return params, plusargs


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def build_name(file_list, top, params):
    digest = hashlib.sha1(" ".join([file_list, top] + params).encode()).hexdigest()
    return f"{top}_{digest[:8]}"


def build(build_dir, file_list, top, params, make_jobs, log):
    command = (
        ["verilator"]
        + VERILATOR_FLAGS
        + ["--top-module", top, "-f", file_list]
        + params
        + ["-Mdir", str(build_dir), "-o", "Vsim"]
    )
    stamp = build_dir / "command.txt"
    binary = build_dir / "Vsim"
    text = " ".join(command)
    command += ["-j", str(make_jobs)]
    if binary.exists() and stamp.exists() and stamp.read_text() == text and \
            not sources_changed(build_dir, stamp):
        return True, 0.0
    start = time.time()
    stamp.unlink(missing_ok=True)
    with open(log, "w") as out:
        result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode == 0:
        # The stamp carries the start time, so that a source edited while
        # the build ran makes the next run build again.
        stamp.write_text(text)
        os.utime(stamp, (start, start))
    return result.returncode == 0, time.time() - start


# Sources that Verilator read for a build, from its dependency file
def sources_changed(build_dir, stamp):
    deps = list(build_dir.glob("*__ver.d"))
    if not deps:
        return True
    built = stamp.stat().st_mtime
    text = deps[0].read_text().replace("\\\n", " ")
    inputs = text.split(":", 1)[1].split() if ":" in text else []
    return any(not Path(name).exists() or Path(name).stat().st_mtime > built
               for name in inputs)


def run(binary, name, seed, plusargs, data_dir, log_dir, timeout):
    data = data_dir / f"{name}.dat"
    log = log_dir / f"{name}.log"
    data.unlink(missing_ok=True)
    command = [
        str(binary),
        f"+verilator+seed+{seed}",
        f"+verilator+coverage+file+{data}",
    ] + plusargs
    start = time.time()
    try:
        with open(log, "w") as out:
            result = subprocess.run(
                command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout
            )
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    passed = code == 0 and "TEST PASSED" in log.read_text(errors="replace")
    if not passed:
        data.unlink(missing_ok=True)
    return passed and data.exists(), code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--select", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", help="tests that fail and stay selected")
    parser.add_argument("--swap-list", action="append", default=[],
                        help="OLD=NEW: build tests of file list OLD from NEW")
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    started = time.time()
    tests = read_lists(args.lists)
    selection = read_selection(args.select)
    known = set(read_selection(args.known)) if args.known else set()
    unknown = [name for name in selection if name not in tests]
    if unknown:
        print("FAIL unknown tests in selection: " + " ".join(unknown), flush=True)
        return 1

    root = Path(args.build)
    data_dir = root / "runs"
    log_dir = root / "logs"
    for folder in (data_dir, log_dir):
        folder.mkdir(parents=True, exist_ok=True)
    for stale in data_dir.glob("*.dat"):
        stale.unlink()

    swaps = dict(item.split("=", 1) for item in args.swap_list)

    # Group the runs by build
    builds = {}
    runs = []
    for name in selection:
        file_list, top, seed, options = tests[name]
        file_list = swaps.get(file_list, file_list)
        try:
            params, plusargs = split_options(options)
        except ValueError as error:
            print(f"FAIL {name}: {error}", flush=True)
            return 1
        key = build_name(file_list, top, params)
        builds[key] = (file_list, top, params)
        runs.append((name, key, seed, plusargs))

    # Builds: the top level gets half the cores for its compile, and the
    # small unit builds share the rest one core each to keep the load at JOBS.
    failures = 0
    large = [key for key in builds if builds[key][1] == "tb"]
    small = [key for key in builds if key not in large]
    large_jobs = max(1, args.jobs // 2) if small else args.jobs
    small_workers = max(1, args.jobs - large_jobs) if large else args.jobs
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as large_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=small_workers) as small_pool:
        pending = {}
        for key in large:
            future = large_pool.submit(
                build, root / key, *builds[key], large_jobs, log_dir / f"build_{key}.log")
            pending[future] = key
        small_jobs = max(1, small_workers // max(1, len(small)))
        for key in small:
            future = small_pool.submit(
                build, root / key, *builds[key], small_jobs, log_dir / f"build_{key}.log")
            pending[future] = key
        for future in concurrent.futures.as_completed(pending):
            key = pending[future]
            ok, seconds = future.result()
            built[key] = ok
            file_list, top, params = builds[key]
            state = "BUILT" if ok else "FAIL build"
            print(f"{state} {key} ({top} {' '.join(params)}) {seconds:.0f}s", flush=True)
            if not ok:
                print(f"     log={log_dir / f'build_{key}.log'}", flush=True)
                failures += 1

    # Runs
    known_failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {}
        for name, key, seed, plusargs in runs:
            if not built[key]:
                print(f"FAIL {name} (build {key} failed)", flush=True)
                failures += 1
                continue
            future = pool.submit(
                run, root / key / "Vsim", name, seed, plusargs, data_dir, log_dir,
                args.timeout)
            pending[future] = name
        for future in concurrent.futures.as_completed(pending):
            name = pending[future]
            passed, code, seconds, log = future.result()
            if passed:
                print(f"PASS {name} ({seconds:.0f}s)", flush=True)
            elif name in known:
                print(f"KNOWN-FAIL {name} rc={code} ({seconds:.0f}s) log={log}", flush=True)
                known_failures += 1
            else:
                print(f"FAIL {name} rc={code} ({seconds:.0f}s) log={log}", flush=True)
                failures += 1

    print(f"coverage runs: {len(runs)} selected, {failures} failed, "
          f"{known_failures} known failures (doc/known_issues.rst), "
          f"{time.time() - started:.0f}s", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
