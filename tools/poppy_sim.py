#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys

BENCH_FILE = "bench.json"


def base_command(bench):
    command = ["poppy", "sim", "-f", bench["file_list"], "--top", bench["top"]]
    for define in bench["defines"]:
        command += ["-D", define]
    return command


def build(args):
    bench = {
        "top": args.top,
        "file_list": os.path.abspath(args.file_list),
        "defines": args.define,
        "duts": args.dut,
        "threads": args.threads,
    }
    os.makedirs(args.out, exist_ok=True)

    # The simulator compiles and runs in one call, so the build step only
    # checks that the bench elaborates and keeps the settings for the runs.
    command = base_command(bench) + ["--lint-only"]
    print(" ".join(command), flush=True)
    status = subprocess.run(command).returncode
    if status == 0:
        with open(os.path.join(args.out, BENCH_FILE), "w") as handle:
            json.dump(bench, handle, indent=1)
    return status


def run(args):
    with open(os.path.join(args.out, BENCH_FILE)) as handle:
        bench = json.load(handle)

    command = base_command(bench)
    command += ["--seed", str(args.seed), "--threads", str(bench["threads"])]

    # Random start state of every flop in the design, the bench stays in four
    # states so its own checks still see x.
    if bench["duts"]:
        command.append(f"--two-state=random:{args.seed}")
        for module in bench["duts"]:
            command += ["--two-state-module", module]

    command += args.plusargs
    print(" ".join(command), flush=True)
    return subprocess.run(command).returncode


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    build_parser = commands.add_parser("build")
    build_parser.add_argument("--top", required=True)
    build_parser.add_argument("--file-list", required=True)
    build_parser.add_argument("--out", required=True)
    build_parser.add_argument("--define", action="append", default=[])
    build_parser.add_argument("--dut", action="append", default=[])
    build_parser.add_argument("--threads", type=int, default=1)

    run_parser = commands.add_parser("run")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--seed", type=int, default=1)
    run_parser.add_argument("plusargs", nargs="*")

    args = parser.parse_args()
    if args.command == "build":
        return build(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
