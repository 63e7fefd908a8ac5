#!/usr/bin/env python3
import argparse
import heapq
import json
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import traceback

ROOT = pathlib.Path(__file__).resolve().parent.parent
KNOWN = ROOT / "dv" / "known_failures.txt"

VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O2",
             "--x-assign", "unique", "--x-initial", "unique",
             "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
             "--top-module", "tb"]
# Line coverage includes the branch arms. Toggle coverage is left out, because it
# costs far more run time and no sign-off figure needs it.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_CONFIG = ROOT / "dv" / "coverage.vlt"

# Unit models are compiled at -O0. Each unit testbench runs its tests from one
# initial block, a coroutine of up to 106,000 lines that gcc takes minutes to
# optimize, and most unit tests run for seconds (a folder with long tests sets
# -CFLAGS -O1 in its verilator.args). Every module task and function is inlined
# at each call, so a testbench keeps its large helpers in class methods.
# Top-level models are optimized and grouped into few files, because every file
# costs about a second of headers.
SPLIT = {"top": ["--output-split", "20000", "--output-split-cfuncs", "20000",
                 "--output-groups", "8"],
         "unit": ["--output-split", "4000", "--output-split-cfuncs", "4000"]}
CXX_OPT = {"top": "-O2", "unit": "-O0"}

CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime,locale"


def read_list(path):
    items = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            items.append(line)
    return items


def split_test(test):
    name, _, seed = test.partition(":")
    return name, seed or "1"


def selected(test, wanted):
    """A listed test is selected by its name alone or by name:seed."""
    return test in wanted or split_test(test)[0] in wanted


def run_counted(cmd, timeout=None, **kwargs):
    """subprocess.run that gives the exit status, the CPU seconds of the process
    and the children it waited for, and whether the wall-clock limit stopped it.
    CPU time is kept because wall time on a shared machine says little."""
    process = subprocess.Popen(cmd, **kwargs)
    expired = threading.Event()

    # Signal the pid directly, because Popen.kill polls and could reap the child
    # before the wait below sees its usage
    def expire():
        expired.set()
        try:
            os.kill(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


# JOB POOL
class JobServer:
    """GNU make jobserver on a named pipe, shared by the builds and the simulations."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.folder = pathlib.Path(tempfile.mkdtemp(prefix="hfh-jobs-"))
        self.path = self.folder / "fifo"
        os.mkfifo(self.path)
        self.read_end = os.open(self.path, os.O_RDONLY | os.O_NONBLOCK)
        self.write_end = os.open(self.path, os.O_WRONLY)
        os.set_blocking(self.read_end, True)
        os.write(self.write_end, b"+" * jobs)

    def acquire(self):
        while True:
            try:
                token = os.read(self.read_end, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def release(self, token):
        os.write(self.write_end, token)

    def make_flags(self):
        return f"-j{self.jobs} --jobserver-auth=fifo:{self.path}"

    def close(self):
        os.close(self.read_end)
        os.close(self.write_end)
        shutil.rmtree(self.folder, ignore_errors=True)


class Scheduler:
    """Runs tasks on a fixed number of workers, each task holding one job token.

    A task returns further tasks, which become ready at once. Lower priority
    values start first.
    """

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.server = JobServer(self.jobs)
        self.lock = threading.Condition()
        self.ready = []
        self.running = 0
        self.count = 0
        self.errors = 0

    def add(self, priority, task):
        with self.lock:
            heapq.heappush(self.ready, (priority, self.count, task))
            self.count += 1
            self.lock.notify_all()

    def worker(self):
        while True:
            with self.lock:
                while not self.ready and self.running:
                    self.lock.wait()
                if not self.ready:
                    self.lock.notify_all()
                    return
                _, _, task = heapq.heappop(self.ready)
                self.running += 1
            token = self.server.acquire()
            follow = []
            try:
                follow = task(self) or []
            except Exception:  # noqa: BLE001
                traceback.print_exc()
                self.errors += 1
            finally:
                self.server.release(token)
            for priority, next_task in follow:
                self.add(priority, next_task)
            with self.lock:
                self.running -= 1
                self.lock.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        self.server.close()


# OBJECT CACHE
def ccache_env(cache_dir):
    if not shutil.which("ccache") or not cache_dir:
        return {}
    pathlib.Path(cache_dir).mkdir(parents=True, exist_ok=True)
    return {"OBJCACHE": "ccache", "CCACHE_DIR": str(cache_dir), "CCACHE_BASEDIR": str(ROOT),
            "CCACHE_NOHASHDIR": "1", "CCACHE_SLOPPINESS": CCACHE_SLOPPINESS,
            "CCACHE_MAXSIZE": os.environ.get("CCACHE_MAXSIZE", "8G")}


def ccache_counts(cache_dir):
    if not shutil.which("ccache") or not cache_dir:
        return None
    result = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True,
                            env=dict(os.environ, CCACHE_DIR=str(cache_dir)))
    counts = {}
    for line in result.stdout.splitlines():
        key, _, value = line.partition("\t")
        if value.strip().isdigit():
            counts[key] = int(value)
    return counts


def ccache_summary(before, after):
    if before is None or after is None:
        return "ccache: not installed, every object compiled"
    diff = {key: after.get(key, 0) - before.get(key, 0) for key in after}
    hits = diff.get("direct_cache_hit", 0) + diff.get("preprocessed_cache_hit", 0)
    misses = diff.get("cache_miss", 0)
    total = hits + misses
    rate = 100.0 * hits / total if total else 0.0
    return f"ccache: {hits} hits, {misses} misses ({rate:.0f}% hit rate)"


# BUILDS
class Build:
    """One Verilator testbench, shared by the test folders whose file lists and
    arguments differ only in their own test package."""

    def __init__(self, folders, out, sources, args, kind):
        self.folders = folders
        self.out = out
        self.sources = sources
        self.args = args
        self.kind = kind
        self.suites = [folder.name for folder in folders if suite_package(folder)]
        self.ok = None
        self.seconds = 0.0
        self.cpu = 0.0

    @property
    def binary(self):
        return self.out / "obj" / "sim"


def local_entry(entry, folder):
    path = entry.split("+incdir+", 1)[-1]
    return path.startswith(str(folder) + "/")


def suite_package(folder):
    return (ROOT / folder / f"{folder.name}_tests_pkg.sv").exists()


def folder_kind(folder):
    return "top" if folder.parts[:2] == ("dv", "top") else "unit"


def folder_args(folder):
    extra = ROOT / folder / "verilator.args"
    return read_list(extra) if extra.exists() else []


def plan_builds(folders, build_root):
    """Group test folders into builds; folders with a test package share one when
    everything else they compile is the same."""
    groups = {}
    for folder in folders:
        entries = read_list(ROOT / folder / "tb.f")
        args = folder_args(folder)
        if suite_package(folder):
            shared = tuple(e for e in entries if not local_entry(e, folder))
            first = next(i for i, e in enumerate(entries) if local_entry(e, folder))
            key = (shared, first, tuple(args))
        else:
            key = (folder,)
        groups.setdefault(key, []).append(folder)

    builds = []
    for members in groups.values():
        first = members[0]
        if len(members) == 1:
            out = build_root / first
        else:
            out = build_root / first.parent / "-".join(sorted(f.name for f in members))
        sources = read_list(ROOT / first / "tb.f")
        builds.append(Build(members, out, sources, folder_args(first), folder_kind(first)))
    return builds


def suite_source(build):
    """The package that hands a +SUITE and +TEST pair to its folder's test factory."""
    lines = ["package tb_suites_pkg;", "  import hfh_env_pkg::*;", "",
             "  function automatic hfh_base_test create_test(string suite, string name, hfh_env env);",
             "    hfh_base_test test;"]
    for suite in build.suites:
        lines += [f'    if (suite == "" || suite == "{suite}") begin',
                  f"      test = {suite}_tests_pkg::{suite}_create_test(name, env);",
                  "      if (test != null) return test;",
                  "    end"]
    lines += ["    return null;", "  endfunction", "endpackage", ""]
    return "\n".join(lines)


def file_list(build, cwd):
    """Merged tb.f: the first folder's list with every folder's own files and the
    suite package in place of the first folder's own files."""
    if not build.suites:
        return build.sources
    generated = build.out / "tb_suites_pkg.sv"
    generated.parent.mkdir(parents=True, exist_ok=True)
    generated.write_text(suite_source(build))
    merged = []
    placed = False
    for entry in build.sources:
        if not local_entry(entry, build.folders[0]):
            merged.append(entry)
        elif not placed:
            for folder in build.folders:
                merged += [e for e in read_list(ROOT / folder / "tb.f") if local_entry(e, folder)]
            merged.append(os.path.relpath(generated, cwd))
            placed = True
    return merged


def compile_build(build, server, coverage=False, cache_dir=None, cwd=ROOT, cxx_opt=""):
    """Verilate and compile one testbench; the C++ compile takes job tokens from
    the shared job server."""
    start = time.time()
    build.out.mkdir(parents=True, exist_ok=True)
    listing = build.out / "tb.f"
    listing.write_text("\n".join(file_list(build, cwd)) + "\n")
    obj = build.out / "obj"
    if build.binary.exists():
        build.binary.unlink()
    args = VERILATOR + SPLIT[build.kind] + ["--Mdir", os.path.relpath(obj, cwd), "-o", "sim",
                                            "-f", os.path.relpath(listing, cwd)]
    args += build.args
    if coverage:
        args += COVERAGE_ARGS + [str(COVERAGE_CONFIG.relative_to(ROOT))]
    args += os.environ.get("HFH_VERILATOR_ARGS", "").split()
    opt = cxx_opt or CXX_OPT[build.kind]
    make = ["make", "-C", str(obj), "-f", "Vtb.mk", f"OPT_FAST={opt}", f"OPT_GLOBAL={opt}"]
    env = dict(os.environ, **ccache_env(cache_dir))
    env["MAKEFLAGS"] = server.make_flags()
    log = build.out / "build.log"
    with log.open("w") as handle:
        status, build.cpu, _ = run_counted(args, cwd=cwd, stdout=handle,
                                           stderr=subprocess.STDOUT)
        if status == 0:
            handle.flush()
            status, cpu, _ = run_counted(make, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                         env=env)
            build.cpu += cpu
    build.ok = status == 0 and build.binary.exists()
    build.seconds = time.time() - start
    return build.ok


def build(folder, out, jobs):
    """Build one test folder into out/obj/sim on its own job server."""
    folder = pathlib.Path(os.path.relpath((ROOT / folder).resolve(), ROOT))
    plan = Build([folder], pathlib.Path(out), read_list(ROOT / folder / "tb.f"),
                 folder_args(folder), folder_kind(folder))
    server = JobServer(max(1, jobs))
    token = server.acquire()
    try:
        return compile_build(plan, server, cache_dir=default_cache(pathlib.Path(out)))
    finally:
        server.release(token)
        server.close()


def default_cache(out):
    if os.environ.get("CCACHE_DIR"):
        return pathlib.Path(os.environ["CCACHE_DIR"])
    path = (ROOT / out).resolve()
    while path.parent != path and path.name != "build":
        path = path.parent
    return (path if path.name == "build" else ROOT / "build") / "ccache"


# RUNS
def run(binary, out, test, timeout, suite="", coverage_file=None):
    """Run one test in its own folder under out; returns (ok, log text)."""
    ok, text, _ = run_timed(binary, out, test, timeout, suite, coverage_file)
    return ok, text


def run_timed(binary, out, test, timeout, suite="", coverage_file=None):
    """As run, with the test's CPU seconds last."""
    name, seed = split_test(test)
    work = out / f"{name}_{seed}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    cmd = [str(binary), f"+TEST={name}", f"+SEED={seed}",
           f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if suite:
        cmd.append(f"+SUITE={suite}")
    if coverage_file:
        cmd.append(f"+verilator+coverage+file+{coverage_file}")
    log = out / f"{name}_{seed}.log"
    with log.open("w") as handle:
        status, cpu, expired = run_counted(cmd, timeout=timeout, cwd=work, stdout=handle,
                                           stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    ok = status == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    if expired:
        ok = False
        text += "\nwall-clock time-out\n"
    return ok, text, cpu


class Suite:
    """Every build and test of one invocation, with the results as they come in."""

    def __init__(self, opts, folders):
        self.opts = opts
        self.build_root = (ROOT / opts.build).resolve()
        self.known = set(read_list(KNOWN)) if KNOWN.exists() else set()
        self.tests = {}
        for folder in folders:
            tests = read_list(ROOT / folder / "tests.txt")
            if opts.only:
                tests = [t for t in tests if selected(t, opts.only.split(","))]
            self.tests[folder] = tests
        if opts.only and not any(self.tests.values()):
            sys.exit(f"--only {opts.only}: no listed test matches")
        self.builds = [b for b in plan_builds(folders, self.build_root)
                       if not opts.only or any(self.tests[f] for f in b.folders)]
        self.lock = threading.Lock()
        self.passed = self.failed = self.expected = 0
        self.records = []

    def report(self, text):
        with self.lock:
            print(text, flush=True)

    def count(self, key, status, seconds, cpu=0.0):
        with self.lock:
            self.records.append({"key": key, "status": status, "seconds": round(seconds, 1),
                                 "cpu": round(cpu, 1)})
            if status == "passed":
                self.passed += 1
            elif status == "known":
                self.expected += 1
            else:
                self.failed += 1

    def folder_out(self, folder):
        return self.build_root / folder

    def build_task(self, build):
        def task(scheduler):
            names = ", ".join(str(f) for f in build.folders)
            ok = compile_build(build, scheduler.server, self.opts.coverage, self.opts.cache_dir,
                               cxx_opt=self.opts.cxx_opt)
            if not ok:
                tail = (build.out / "build.log").read_text(errors="replace")[-4000:]
                lines = [tail]
                for folder in build.folders:
                    lines.append(f"FAIL {folder}: build")
                    self.count(f"{folder}: build", "failed", build.seconds, build.cpu)
                    with self.lock:
                        self.failed += max(len(self.tests[folder]), 1) - 1
                self.report("\n".join(lines))
                return []
            self.report(f"built {names} in {build.seconds:.0f} s ({build.cpu:.0f} s CPU)")
            follow = []
            for folder in build.folders:
                out = self.folder_out(folder)
                out.mkdir(parents=True, exist_ok=True)
                link = out / "sim"
                if link.is_symlink() or link.exists():
                    link.unlink()
                if out != build.out:
                    link.symlink_to(os.path.relpath(build.binary, out))
                for index, test in enumerate(self.tests[folder]):
                    priority = (0 if build.kind == "top" else 2, index)
                    follow.append((priority, self.test_task(build, folder, test)))
            return follow
        return task

    def test_task(self, build, folder, test):
        def task(scheduler):
            out = self.folder_out(folder)
            name, seed = split_test(test)
            key = f"{folder}/{test}"
            coverage_file = out / f"coverage_{name}_{seed}.dat" if self.opts.coverage else None
            suite = folder.name if build.suites else ""
            start = time.time()
            ok, text, cpu = run_timed(build.binary, out, test, self.opts.timeout, suite,
                                      coverage_file)
            took = time.time() - start
            if ok:
                self.count(key, "passed", took, cpu)
                self.report(f"PASS {key} ({took:.0f} s)")
            elif key in self.known:
                self.count(key, "known", took, cpu)
                self.report(f"KNOWN-FAIL {key} ({took:.0f} s), listed in dv/known_failures.txt")
            else:
                self.count(key, "failed", took, cpu)
                self.report(f"FAIL {key} ({took:.0f} s)\n" + "\n".join(text.splitlines()[-30:]))
            return []
        return task

    def clear_coverage(self):
        for folder in self.tests:
            for stale in self.folder_out(folder).glob("coverage_*.dat"):
                stale.unlink()

    def run(self):
        start = time.time()
        before = ccache_counts(self.opts.cache_dir)
        self.clear_coverage()
        scheduler = Scheduler(self.opts.jobs)
        # Top-level builds first: their tests are the longest
        for build in sorted(self.builds, key=lambda b: (b.kind != "top", str(b.out))):
            scheduler.add((1, 0 if build.kind == "top" else 1), self.build_task(build))
        scheduler.run()
        wall = time.time() - start
        if scheduler.errors:
            print(f"FAIL runner: {scheduler.errors} tasks raised an exception")
            self.failed += scheduler.errors

        build_seconds = sum(b.seconds for b in self.builds)
        build_cpu = sum(b.cpu for b in self.builds)
        tests = [r for r in self.records if ": build" not in r["key"]]
        test_seconds = sum(r["seconds"] for r in tests)
        test_cpu = sum(r["cpu"] for r in tests)
        summary = {"wall": round(wall, 1), "jobs": self.opts.jobs, "coverage": self.opts.coverage,
                   "builds": {str(b.out.relative_to(self.build_root)): round(b.seconds, 1)
                              for b in self.builds},
                   "build_cpu": {str(b.out.relative_to(self.build_root)): round(b.cpu, 1)
                                 for b in self.builds},
                   "tests": sorted(self.records, key=lambda r: r["key"])}
        self.build_root.mkdir(parents=True, exist_ok=True)
        (self.build_root / "times.json").write_text(json.dumps(summary, indent=1) + "\n")
        print(f"{len(self.builds)} builds ({build_seconds:.0f} s, {build_cpu:.0f} s CPU), "
              f"{len(self.records)} results ({test_seconds:.0f} s, {test_cpu:.0f} s CPU), "
              f"{wall:.0f} s on {self.opts.jobs} jobs")
        print(ccache_summary(before, ccache_counts(self.opts.cache_dir)))
        if self.expected:
            print(f"{self.expected} known failures, listed in dv/known_failures.txt")
        print(f"{self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="test names or name:seed entries, comma separated")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and keep a .dat per test")
    parser.add_argument("--cxx-opt", default="", help="C++ optimization for every build, e.g. -O1")
    parser.add_argument("--cache-dir", default="", help="ccache folder, BUILD/../ccache by default")
    opts = parser.parse_args()
    opts.cache_dir = pathlib.Path(opts.cache_dir) if opts.cache_dir else default_cache(
        pathlib.Path(opts.build))
    folders = []
    for name in opts.folders:
        folder = pathlib.Path(os.path.relpath((ROOT / name).resolve(), ROOT))
        if folder not in folders:
            folders.append(folder)
    return Suite(opts, folders).run()


if __name__ == "__main__":
    sys.exit(main())
