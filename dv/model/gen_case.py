#!/usr/bin/env python3
import argparse
import importlib.util
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dtau_model import ModelError, Scenario, ScenarioError  # noqa: E402


def load_case(path):
    spec = importlib.util.spec_from_file_location(pathlib.Path(path).stem, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser(description="Generate drive and expect files for a case.")
    parser.add_argument("case")
    parser.add_argument("--build", default="full", choices=["full", "min", "reduced"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    case = load_case(args.case)
    seed = getattr(case, "SEED", args.seed)
    scenario = Scenario(args.build, seed)
    try:
        case.build(scenario)
        scenario.finish()
    except (ModelError, ScenarioError, AssertionError) as error:
        print(f"gen_case: {pathlib.Path(args.case).stem}: {error}", file=sys.stderr)
        return 1

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "drive.txt").write_text("\n".join(scenario.drive_lines()) + "\n")
    (out / "expect.txt").write_text("\n".join(scenario.expect_lines()) + "\n")
    model = scenario.model
    print(f"gen_case: {pathlib.Path(args.case).stem} build {args.build} seed {seed}: "
          f"END {scenario.end_cycle}, "
          f"{len(model.x_lines)} output frames listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
