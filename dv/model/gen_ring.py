#!/usr/bin/env python3
import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dtau_model import ModelError, ScenarioError  # noqa: E402
from dtau_model.ring import generate  # noqa: E402
from gen_case import load_case  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Generate the files of a three-region ring case.")
    parser.add_argument("case")
    parser.add_argument("--build", default="full", choices=["full", "min", "reduced"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    name = pathlib.Path(args.case).stem
    case = load_case(args.case)
    seed = getattr(case, "SEED", args.seed)
    try:
        ring = generate(case.build, args.build, seed)
    except (ModelError, ScenarioError, AssertionError) as error:
        print(f"gen_ring: {name}: {error}", file=sys.stderr)
        return 1

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for region, sc in enumerate(ring.regions):
        (out / f"drive{region}.txt").write_text("\n".join(sc.drive_lines()) + "\n")
        (out / f"expect{region}.txt").write_text("\n".join(sc.expect_lines()) + "\n")
    (out / "flight.txt").write_text("\n".join(ring.flight_lines()) + "\n")
    frames = sum(len(model.x_lines) for model in ring.models)
    print(f"gen_ring: {name} build {args.build} seed {seed}: END {ring.regions[0].end_cycle}, "
          f"{frames} output frames listed in three regions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
