#!/usr/bin/env python3
"""Compile and run Verilator testbenches, one build per test folder."""
import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
KNOWN = ROOT / "dv" / "known_failures.txt"


def read_list(path):
    items = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            items.append(line)
    return items


def build(folder, out, jobs):
    out.mkdir(parents=True, exist_ok=True)
    args = ["verilator", "--binary", "--timing", "--assert", "-O2",
            "--x-assign", "unique", "--x-initial", "unique",
            "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
            "-j", str(jobs), "--Mdir", str(out / "obj"), "-o", "sim",
            "--top-module", "tb", "-f", str(folder / "tb.f")]
    extra = folder / "verilator.args"
    if extra.exists():
        args += read_list(extra)
    args += os.environ.get("HFH_VERILATOR_ARGS", "").split()
    log = out / "build.log"
    with log.open("w") as handle:
        result = subprocess.run(args, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0


def run(folder, out, test, timeout):
    name, _, seed = test.partition(":")
    seed = seed or "1"
    cmd = [str(out / "obj" / "sim"), f"+TEST={name}", f"+SEED={seed}",
           f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if os.environ.get("HFH_COVERAGE_DAT"):
        cmd.append(f"+verilator+coverage+file+coverage_{name}_{seed}.dat")
    log = out / f"{name}_{seed}.log"
    try:
        with log.open("w") as handle:
            result = subprocess.run(cmd, cwd=out, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        text = log.read_text()
        ok = result.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    except subprocess.TimeoutExpired:
        ok = False
        text = log.read_text() + "\nwall-clock time-out\n"
    return ok, text


def run_folder(name, opts, known):
    """Build one test folder and run its tests; returns (lines, passed, failed, known)."""
    lines = []
    passed = failed = expected = 0
    folder = (ROOT / name).resolve()
    rel = folder.relative_to(ROOT)
    out = (ROOT / opts.build / rel).resolve()
    tests = read_list(folder / "tests.txt")
    if opts.only:
        tests = [t for t in tests if t.split(":")[0] == opts.only]
    start = time.time()
    if not build(folder, out, opts.folder_jobs):
        lines.append((out / "build.log").read_text()[-4000:])
        lines.append(f"FAIL {rel}: build")
        return lines, 0, max(len(tests), 1), 0
    lines.append(f"built {rel} in {time.time() - start:.0f} s")
    for test in tests:
        key = f"{rel}/{test}"
        start = time.time()
        ok, text = run(folder, out, test, opts.timeout)
        took = time.time() - start
        if ok:
            passed += 1
            lines.append(f"PASS {key} ({took:.0f} s)")
        elif key in known:
            expected += 1
            lines.append(f"KNOWN-FAIL {key} ({took:.0f} s), listed in dv/known_failures.txt")
        else:
            failed += 1
            lines.append(f"FAIL {key} ({took:.0f} s)")
            lines.append("\n".join(text.splitlines()[-30:]))
    return lines, passed, failed, expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()
    known = set(read_list(KNOWN)) if KNOWN.exists() else set()
    workers = max(1, min(len(opts.folders), opts.jobs // 2))
    opts.folder_jobs = max(1, opts.jobs // workers)
    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_folder, name, opts, known) for name in opts.folders]
        for future in futures:
            lines, folder_passed, folder_failed, folder_known = future.result()
            print("\n".join(lines), flush=True)
            passed += folder_passed
            failed += folder_failed
            expected += folder_known
    if expected:
        print(f"{expected} known failures, listed in dv/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
