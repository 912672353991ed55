"""Runs top-level tests of one build over a range of seeds, outside the pytest suite."""

import argparse
import shutil
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common import ame_sim  # noqa: E402
from common.ame_tb import CLOCK_PERIOD_PS  # noqa: E402
from test_top import BUILDS, LIST_CHECKS, SUITES  # noqa: E402


def module_of(test, build):
    for (module, suite_build), tests in SUITES.items():
        if suite_build == build and test in tests:
            return module
    raise SystemExit(f"{test} is not a {build} test of the suite")


def seeds(text):
    first, _, last = text.partition("-")
    return range(int(first), int(last or first) + 1)


def cycles_of(results):
    root = ElementTree.parse(results).getroot()
    stops = [float(item.get("value")) for item in root.iter("property") if item.get("name") == "sim_time_stop"]
    return int(max(stops, default=0) * 1000 / CLOCK_PERIOD_PS)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=BUILDS, default="default")
    parser.add_argument("--tests", required=True,
                        help="comma-separated test classes, each with optional settings as in "
                             "RandomTest:AME_RANDOM_MESSAGES=600")
    parser.add_argument("--seeds", type=seeds, default=seeds("1-10"), help="first-last")
    parser.add_argument("--sim-seed", type=int, help="seed of the power-up values, the run seed if not given")
    parser.add_argument("--max-cycles", type=int, default=400_000)
    parser.add_argument("--name", help="build folder under build/sim, soak_<build> if not given, and apart for "
                                           "each sweep that runs at the same time")
    parser.add_argument("--reuse", action="store_true", help="run the executable already in the build folder")
    parser.add_argument("--log", type=Path, default=ame_sim.BUILD / "soak")
    args = parser.parse_args()

    file_list, defines, features = BUILDS[args.build]
    name = args.name or f"soak_{args.build}"
    sources = ame_sim.file_list(file_list) + LIST_CHECKS
    args.log.mkdir(parents=True, exist_ok=True)
    failed = 0

    # The executable is only reused when asked, because it is not checked against the sources
    if args.reuse and (ame_sim.SIM_BUILD / name / "ame_top").is_file():
        runner = get_runner("verilator")
        runner._set_verilog_sources([])
        runner._set_vhdl_sources([])
        runner._set_sources(sources)
        ame_sim._BUILT[ame_sim.SIM_BUILD / name] = runner

    # One build serves every test module, because the test module is only
    # loaded when the simulation starts.
    for spec in args.tests.split(","):
        test, *settings = spec.split(":")
        settings = dict(setting.split("=") for setting in settings)
        module = module_of(test, args.build)
        for seed in args.seeds:
            run_dir = ame_sim.SIM_BUILD / name / f"run_{test}"
            (run_dir / "results.xml").unlink(missing_ok=True)
            start = time.time()
            try:
                results = ame_sim.run(module, "ame_top", sources, defines=defines, name=name,
                                      testcase=test, max_cycles=args.max_cycles, seed=seed, expect_tests=1,
                                      share_build=True, sim_seed=args.sim_seed,
                                      extra_env={"AME_FEATURES": features, "AME_BUILD": str(ame_sim.BUILD),
                                                 "AME_SENT_LIMIT": str(args.max_cycles), **settings})
                verdict, cycles = "pass", cycles_of(results)
            except AssertionError as error:
                failed += 1
                verdict, cycles = f"FAIL ({str(error).splitlines()[0]})", -1
                if (run_dir / "results.xml").is_file():
                    cycles = cycles_of(run_dir / "results.xml")
                if (run_dir / "sim.log").is_file():
                    label = "_".join([args.build, test, str(seed)] + list(settings.values()))
                    shutil.copy(run_dir / "sim.log", args.log / f"{label}.log")
            line = (f"{args.build} {test} seed={seed} sim_seed={args.sim_seed or seed} cycles={cycles} "
                    f"wall={time.time() - start:.0f}s {' '.join(f'{k}={v}' for k, v in settings.items())} {verdict}")
            print(line, flush=True)
            with open(args.log / "soak.txt", "a") as summary:
                summary.write(line + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
