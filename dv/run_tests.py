#!/usr/bin/env python3
import argparse
import concurrent.futures
import fcntl
import json
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL_LIST = ROOT / "rtl" / "dtau.f"
UNIT_DIR = ROOT / "dv" / "unit"
CASE_DIR = ROOT / "dv" / "tests" / "cases"
TB_LIST = ROOT / "dv" / "tb" / "files.f"
GEN_CASE = ROOT / "dv" / "model" / "gen_case.py"
GEN_RING = ROOT / "dv" / "model" / "gen_ring.py"
RING_LIST = ROOT / "dv" / "tb" / "ring_files.f"
KNOWN_FAILURES = ROOT / "dv" / "tests" / "known_failures.txt"
# Concurrent copies of the proof properties. Verilator refuses some of their
# sequences, so only the team simulator runs them.
PROOF_SVA_LIST = ROOT / "formal" / "sva.f"
COVER_LIST = ROOT / "dv" / "coverage" / "files.f"

TOP_BENCH = "dtau_tb"
RING_BENCH = "dtau_ring_tb"   # cases named ring_* or *_ring run three regions
BUILD_DEFINES = {"full": [], "min": ["DTAU_BUILD_MIN"], "reduced": ["DTAU_BUILD_REDUCED"]}
# The model generates top-level cases for these builds only
CASE_BUILDS = ("full", "min")


# ---------------------------------------------------------------------------
# FILE LISTS
# ---------------------------------------------------------------------------


def read_file_list(path, seen=None):
    """Tokens of a file list, with paths made absolute against the repository root."""
    seen = set() if seen is None else seen
    tokens = []
    words = []
    for line in Path(path).read_text().splitlines():
        line = re.sub(r"(//|#).*", "", line).strip()
        words += shlex.split(line)

    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f" and index + 1 < len(words):
            tokens += read_file_list(ROOT / words[index + 1], seen)
            index += 2
            continue
        if word.startswith("+incdir+"):
            tokens += ["+incdir+" + str(ROOT / directory) for directory in word[8:].split("+") if directory]
        elif word.startswith(("+", "-")):
            tokens.append(word)
        else:
            source = (ROOT / word).resolve()
            if source not in seen:
                seen.add(source)
                tokens.append(str(source))
        index += 1
    return tokens


def module_names(tokens):
    names = []
    for token in tokens:
        if token.endswith((".sv", ".v")) and os.path.isfile(token):
            text = Path(token).read_text(errors="replace")
            names += re.findall(r"^\s*module\s+(?:automatic\s+|static\s+)?(\w+)", text, re.M)
    return names


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------


class Bench:
    def __init__(self, name, top, lists):
        self.name = name
        self.top = top
        self.lists = lists
        self.done = threading.Event()
        self.error = None
        self.directory = None


class Test:
    def __init__(self, name, kind, bench, source):
        self.name = name
        self.kind = kind
        self.bench = bench
        self.source = source
        self.passed = False
        self.reason = ""
        self.log = None
        self.seconds = 0.0
        self.clock = [0.0]  # simulator run alone


def discover(only, rtl_list, build, proof_sva=False, cover=False):
    benches = {}
    tests = []
    extra = [COVER_LIST] if cover else []
    refused = []

    for unit in sorted(path for path in UNIT_DIR.glob("*") if path.is_dir()):
        name = unit.name
        tb_file = unit / f"tb_{name}.sv"
        list_file = unit / "files.f"
        if not tb_file.is_file() and not list_file.is_file():
            continue
        bench = Bench(f"tb_{name}", f"tb_{name}", [rtl_list, list_file] + extra)
        benches[bench.name] = bench
        tests.append(Test(name, "unit", bench, unit))

    top_lists = [rtl_list, PROOF_SVA_LIST, TB_LIST] if proof_sva else [rtl_list, TB_LIST]
    top_bench = Bench(TOP_BENCH, TOP_BENCH, top_lists + extra)
    ring_bench = Bench(RING_BENCH, RING_BENCH, [rtl_list, RING_LIST] + extra)
    cases = sorted(CASE_DIR.glob("*.py"))
    if build in CASE_BUILDS:
        for case in cases:
            ring = case.stem.startswith("ring_") or case.stem.endswith("_ring")
            bench = ring_bench if ring else top_bench
            benches[bench.name] = bench
            tests.append(Test(case.stem, "case", bench, case))
    else:
        refused = [case.stem for case in cases]

    names = [test.name for test in tests] + refused
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"error: unit test and case share a name: {' '.join(duplicates)}")

    missing = []
    if only:
        wanted = set(only)
        missing = [name for name in only if name not in names or name in refused]
        tests = [test for test in tests if test.name in wanted]
        used = {test.bench.name for test in tests}
        benches = {name: bench for name, bench in benches.items() if name in used}
    return benches, tests, missing, refused


def read_known_failures(build):
    """Names listed for this build. A line is a name, optionally followed by the builds it applies to."""
    if not KNOWN_FAILURES.is_file():
        return set()
    names = set()
    for line in KNOWN_FAILURES.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and (len(words) == 1 or build in words[1:]):
            names.add(words[0])
    return names


# ---------------------------------------------------------------------------
# SIMULATORS
# ---------------------------------------------------------------------------


class Slots:
    """Counts busy cores so builds and runs together stay within --jobs."""

    def __init__(self, count):
        self.semaphore = threading.BoundedSemaphore(count)

    def __enter__(self):
        self.semaphore.acquire()

    def __exit__(self, *exc):
        self.semaphore.release()


def run_logged(command, log, cwd, timeout, slots, clock=None):
    """Exit status of the command, or None on a time-out. Its run time, not
    counting the wait for a slot, is added to clock[0] where given."""
    with slots, open(log, "a") as handle:
        start = time.monotonic()
        handle.write("$ " + " ".join(shlex.quote(str(word)) for word in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(
                [str(word) for word in command],
                cwd=cwd,
                stdout=handle,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                timeout=timeout,
            )
        except subprocess.TimeoutExpired:
            handle.write(f"\ntimed out after {timeout} s\n")
            return None
        except OSError as error:
            handle.write(f"\ncannot start: {error}\n")
            return 127
        finally:
            if clock is not None:
                clock[0] += time.monotonic() - start
    return result.returncode


class Verilator:
    def __init__(self, coverage=False):
        self.coverage = coverage

    def build(self, bench, file_list, defines, duts, directory, log, timeout, slots, threads):
        command = [
            "verilator", "--binary", "--timing", "--assert",
            "--x-initial", "unique", "--x-assign", "unique",
            "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", bench.top,
            "-f", file_list,
            "-Mdir", directory / "obj", "-o", "sim",
            "-j", str(threads),
            # The C++ compile is most of a build and a run takes seconds, so
            # the model is compiled without optimization.
            "-MAKEFLAGS", "OPT_FAST=-O0",
        ]
        if self.coverage:
            command += ["--coverage-line", "--coverage-user"]
        command += [f"+define+{define}" for define in defines]
        return run_logged(command, log, directory, timeout, slots)

    def run(self, directory, run_dir, seed, plusargs, log, timeout, slots, clock):
        command = [directory / "obj" / "sim", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        if self.coverage:
            command.append(f"+verilator+coverage+file+{run_dir / 'coverage.dat'}")
        return run_logged(command + plusargs, log, run_dir, timeout, slots, clock)


class Hook:
    """A simulator driven through a hook script with build and run steps."""

    def __init__(self, command):
        self.command = [str(ROOT / word) if (ROOT / word).is_file() else word for word in shlex.split(command)]

    def build(self, bench, file_list, defines, duts, directory, log, timeout, slots, threads):
        command = self.command + ["build", "--top", bench.top, "--file-list", file_list, "--out", directory]
        command += [word for define in defines for word in ("--define", define)]
        command += [word for dut in duts for word in ("--dut", dut)]
        return run_logged(command, log, ROOT, timeout, slots)

    def run(self, directory, run_dir, seed, plusargs, log, timeout, slots, clock):
        command = self.command + ["run", "--out", directory, "--seed", str(seed), "--"] + plusargs
        return run_logged(command, log, run_dir, timeout, slots, clock)


# ---------------------------------------------------------------------------
# RUNNER
# ---------------------------------------------------------------------------


class Runner:
    def __init__(self, args, simulator):
        self.args = args
        self.simulator = simulator
        self.slots = Slots(args.jobs)
        self.out = Path(args.out).resolve() / args.sim / args.build
        self.print_lock = threading.Lock()

    def say(self, text):
        with self.print_lock:
            print(text, flush=True)

    def build_bench(self, bench, bench_count):
        bench.directory = self.out / "bench" / bench.name
        shutil.rmtree(bench.directory, ignore_errors=True)
        bench.directory.mkdir(parents=True)
        log = bench.directory / "build.log"
        try:
            for path in bench.lists:
                if not path.is_file():
                    raise FileNotFoundError(f"{path.relative_to(ROOT)} missing")
            tokens = []
            seen = set()
            for path in bench.lists:
                tokens += read_file_list(path, seen)
            rtl_modules = module_names(read_file_list(bench.lists[0]))

            file_list = bench.directory / "files.f"
            file_list.write_text("\n".join(tokens) + "\n")
            # The two top-level benches build side by side with half the
            # threads each, which also bounds the memory of their compilers.
            large = bench.name in (TOP_BENCH, RING_BENCH)
            if large:
                threads = max(1, self.args.jobs // 2)
            else:
                threads = max(1, self.args.jobs // max(1, bench_count))

            start = time.monotonic()
            status = self.simulator.build(
                bench, file_list, BUILD_DEFINES[self.args.build], rtl_modules,
                bench.directory, log, self.args.build_timeout, self.slots, threads,
            )
            seconds = time.monotonic() - start
            if status is None:
                bench.error = f"{bench.name} build timed out"
            elif status != 0:
                bench.error = f"{bench.name} build failed"
            else:
                self.say(f"built {bench.name} in {seconds:.1f} s")
        except (OSError, ValueError) as error:
            bench.error = str(error)
        finally:
            bench.done.set()

    def relative(self, path):
        try:
            return str(Path(path).relative_to(ROOT))
        except ValueError:
            return str(path)

    def run_test(self, test):
        start = time.monotonic()
        run_dir = self.out / "run" / test.name
        shutil.rmtree(run_dir, ignore_errors=True)
        run_dir.mkdir(parents=True)
        test.log = run_dir / "run.log"
        seed = self.args.seed
        try:
            plusargs = [f"+seed={seed}"]

            if test.kind == "case":
                gen_log = run_dir / "gen.log"
                ring = test.bench.name == RING_BENCH
                command = [
                    sys.executable, GEN_RING if ring else GEN_CASE, test.source,
                    "--build", self.args.build, "--seed", str(seed), "--out", run_dir,
                ]
                status = run_logged(command, gen_log, ROOT, self.args.timeout, self.slots)
                if status != 0:
                    test.reason = "case generation failed"
                    test.log = gen_log
                    return
                files = [f"+drive={run_dir / 'drive.txt'}", f"+expect={run_dir / 'expect.txt'}"]
                plusargs = ([f"+ring={run_dir}"] if ring else files) + plusargs

            test.bench.done.wait()
            if test.bench.error:
                test.reason = test.bench.error
                build_log = test.bench.directory / "build.log" if test.bench.directory else None
                test.log = build_log if build_log and build_log.is_file() else None
                return

            status = self.simulator.run(
                test.bench.directory, run_dir, seed, plusargs, test.log, self.args.timeout, self.slots,
                test.clock,
            )
            text = test.log.read_text(errors="replace")
            final = re.findall(r"^.*\bTEST (PASSED|FAILED)\b", text, re.M)
            if status is None:
                test.reason = "timed out"
            elif status != 0:
                test.reason = f"simulator exit status {status}"
            elif not final:
                test.reason = "no TEST PASSED line"
            elif "FAILED" in final:
                test.reason = "TEST FAILED"
            else:
                test.passed = True

            check = test.source / "check.py" if test.kind == "unit" else None
            if test.passed and check is not None and check.is_file():
                check_log = run_dir / "check.log"
                status = run_logged([sys.executable, check, run_dir], check_log, ROOT, self.args.timeout, self.slots)
                if status != 0:
                    test.passed = False
                    test.reason = "check.py failed"
                    test.log = check_log
        except OSError as error:
            test.passed = False
            test.reason = str(error)
        finally:
            test.seconds = time.monotonic() - start
            if test.passed:
                self.say(f"PASS {test.name} ({test.seconds:.1f} s)")
            else:
                where = f" ({self.relative(test.log)})" if test.log else ""
                self.say(f"FAIL {test.name}: {test.reason}{where}")

    def go(self, benches, tests):
        # Benches build while the cases are generated, runs wait for their bench.
        # The two top-level benches take longest to build and most cases wait
        # for them, so they claim the first slots.
        workers = len(benches) + len(tests) + 1
        order = sorted(benches.values(), key=lambda bench: bench.name not in (RING_BENCH, TOP_BENCH))
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            jobs = []
            for bench in order:
                jobs.append(pool.submit(self.build_bench, bench, len(benches)))
                # Slots go roughly in the order of arrival, so a short pause
                # lets each large build take its slot first.
                time.sleep(0.05)
            # Ring cases run three tops and unit tests are short, so the long
            # runs start first and the short ones fill the end.
            rank = {RING_BENCH: 0, TOP_BENCH: 1}
            runs = sorted(tests, key=lambda test: rank.get(test.bench.name, 2))
            jobs += [pool.submit(self.run_test, test) for test in runs]
            for job in jobs:
                job.result()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="", help="space-separated test names")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILD_DEFINES), default="full")
    parser.add_argument("--sim", default="verilator", help="simulator name, used in the output path")
    parser.add_argument("--hook", default="", help="hook command for a simulator other than Verilator")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--timeout", type=int, default=600, help="seconds per case generation or run")
    parser.add_argument("--build-timeout", type=int, default=2400)
    parser.add_argument("--rtl-list", default=str(RTL_LIST), help="RTL file list in place of rtl/dtau.f")
    parser.add_argument("--coverage", action="store_true", help="Verilator only, with line and cover point counts")
    args = parser.parse_args()

    if args.coverage and (args.sim != "verilator" or args.hook):
        sys.exit("error: coverage is counted in Verilator only")
    if args.sim != "verilator" and not args.hook:
        sys.exit(f"error: no hook for simulator '{args.sim}'")
    simulator = Hook(args.hook) if args.hook else Verilator(args.coverage)

    benches, tests, missing, refused = discover(
        args.tests.split(), Path(args.rtl_list).resolve(), args.build, args.sim != "verilator",
        args.coverage,
    )
    known = read_known_failures(args.build)
    runner = Runner(args, simulator)

    # Another run into the same folder would delete this one's files
    runner.out.mkdir(parents=True, exist_ok=True)
    lock = open(runner.out / ".lock", "w")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except BlockingIOError:
        print(f"waiting for another run in {runner.relative(runner.out)}", flush=True)
        fcntl.flock(lock, fcntl.LOCK_EX)

    print(f"{len(tests)} tests, build {args.build}, seed {args.seed}, simulator {args.sim}, {args.jobs} jobs", flush=True)
    if refused:
        print(f"{len(refused)} top-level cases not run: the model generates no cases for the "
              f"{args.build} build", flush=True)

    start = time.monotonic()
    runner.go(benches, tests)

    passed = 0
    failed = []
    for name in missing:
        if name in refused:
            print(f"FAIL {name}: no case for the {args.build} build")
        else:
            print(f"FAIL {name}: no such test")
        failed.append(name)
    for test in tests:
        if test.name in known:
            if test.passed:
                print(f"unexpected pass: {test.name} (remove it from known_failures.txt)")
                failed.append(test.name)
            else:
                print(f"known failure: {test.name}")
        elif test.passed:
            passed += 1
        else:
            failed.append(test.name)

    seconds = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    summary = {
        "build": args.build,
        "seed": args.seed,
        "simulator": args.sim,
        "seconds": round(seconds, 1),
        "cpu_seconds": round(cpu, 1),
        "tests": {
            test.name: {
                "passed": test.passed, "reason": test.reason, "seconds": round(test.seconds, 1),
                "run_seconds": round(test.clock[0], 1),
            }
            for test in tests
        },
    }
    (runner.out / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")

    if not tests and not missing:
        print("no tests found")
        print("0 passed, 0 failed")
        return 1
    print(f"{seconds:.0f} s, {cpu:.0f} s of processor time in builds, generation and runs")
    if failed:
        print("failed: " + " ".join(failed))
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
