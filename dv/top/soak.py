"""Runs top-level tests over a range of seeds in one or both builds, outside the pytest suite."""

import argparse
import multiprocessing
import shutil
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common import ame_sim  # noqa: E402
from common.ame_tb import CLOCK_PERIOD_PS, FigureMiss  # noqa: E402
from test_top import BUILDS, LIST_CHECKS, RANDOM_TESTS, SUITES  # noqa: E402


def module_of(test, build):
    for (module, suite_build), tests in SUITES.items():
        if suite_build == build and test in tests:
            return module
    return None


def seeds(text):
    first, _, last = text.partition("-")
    return range(int(first), int(last or first) + 1)


def cycles_of(results):
    root = ElementTree.parse(results).getroot()
    stops = [float(item.get("value")) for item in root.iter("property") if item.get("name") == "sim_time_stop"]
    return int(max(stops, default=0) * 1000 / CLOCK_PERIOD_PS)


def test_specs(text, build):
    """(test, settings) pairs of a --tests value that the build has, or every random test of the build."""
    if not text:
        return [(test, {}) for test in RANDOM_TESTS if module_of(test, build)]
    specs = []
    for spec in text.split(","):
        test, *settings = spec.split(":")
        if module_of(test, build):
            specs.append((test, dict(setting.split("=", 1) for setting in settings)))
    return specs


def sources_of(build):
    return ame_sim.file_list(BUILDS[build][0]) + LIST_CHECKS


def attach(name, sources):
    """Register an executable already in the build folder, without checking it against the sources."""
    runner = get_runner("verilator")
    runner._set_verilog_sources([])
    runner._set_vhdl_sources([])
    runner._set_sources(sources)
    ame_sim._BUILT[ame_sim.SIM_BUILD / name] = runner


def build_once(build, name, reuse):
    """Build the top of one build, running no test, unless asked to reuse the executable."""
    sources = sources_of(build)
    if reuse and (ame_sim.SIM_BUILD / name / "ame_top").is_file():
        attach(name, sources)
        return
    build_dir = ame_sim.SIM_BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    try:
        ame_sim._build(runner, build_dir, sources, "ame_top", BUILDS[build][1], {})
    except (SystemExit, Exception) as error:
        raise SystemExit(f"build of {build} failed, see {build_dir / 'build.log'}") from error
    ame_sim._BUILT[build_dir] = runner


def run_one(build, name, test, settings, common, seed, sim_seed, max_cycles, log):
    """One run in a folder of its own, kept only when it fails."""
    file_list, defines, features = BUILDS[build]
    label = "_".join([build, test, str(seed)] + list(settings.values()))
    run_dir = ame_sim.SIM_BUILD / name / f"run_{label}"
    shutil.rmtree(run_dir, ignore_errors=True)
    start = time.time()
    try:
        results = ame_sim.run(module_of(test, build), "ame_top", sources_of(build), defines=defines, name=name,
                              testcase=test, max_cycles=max_cycles, seed=seed, expect_tests=1, share_build=True,
                              sim_seed=sim_seed, run_name=run_dir.name,
                              extra_env={"AME_FEATURES": features, "AME_BUILD": str(ame_sim.BUILD),
                                         "AME_SENT_LIMIT": str(max_cycles), **common, **settings})
        verdict, cycles = "pass", cycles_of(results)
    except (AssertionError, FigureMiss) as error:
        kind = "FIGURE" if isinstance(error, FigureMiss) else "FAIL"
        verdict, cycles = f"{kind} ({str(error).splitlines()[0]})", -1
        if (run_dir / "results.xml").is_file():
            cycles = cycles_of(run_dir / "results.xml")
        if (run_dir / "sim.log").is_file():
            shutil.copy(run_dir / "sim.log", log / f"{label}.log")
    if verdict == "pass":
        shutil.rmtree(run_dir, ignore_errors=True)
    return (f"{build} {test} seed={seed} sim_seed={seed if sim_seed is None else sim_seed} cycles={cycles} "
            f"wall={time.time() - start:.0f}s {' '.join(f'{k}={v}' for k, v in settings.items())} {verdict}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--builds", default="default,reduced", help="comma-separated builds")
    parser.add_argument("--tests", help="comma-separated test classes, each with optional settings as in "
                                        "RandomTest:AME_RANDOM_MESSAGES=600, every random test of a build if "
                                        "not given")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="a setting for every run, such as AME_STATE_MESSAGES=300, before those of --tests")
    parser.add_argument("--seeds", type=seeds, default=seeds("1-60"), help="first-last")
    parser.add_argument("--sim-seed", type=int, help="seed of the power-up values, the run seed if not given")
    parser.add_argument("--max-cycles", type=int, default=400_000)
    parser.add_argument("-j", "--jobs", type=int, default=1, help="runs at once")
    parser.add_argument("--name", default="soak", help="prefix of the build folders under build/sim, apart for "
                                                       "each sweep that runs at the same time")
    parser.add_argument("--reuse", action="store_true", help="run the executables already in the build folders")
    parser.add_argument("--log", type=Path, default=ame_sim.BUILD / "soak")
    args = parser.parse_args()

    builds = args.builds.split(",")
    for build in builds:
        if build not in BUILDS:
            raise SystemExit(f"unknown build {build}")
    common = dict(setting.split("=", 1) for setting in args.set)
    plan = {build: test_specs(args.tests, build) for build in builds}
    named = {test for specs in plan.values() for test, _ in specs}
    unknown = [spec.split(":")[0] for spec in args.tests.split(",")] if args.tests else []
    unknown = [test for test in unknown if test not in named]
    if unknown:
        raise SystemExit(f"no build of {', '.join(builds)} has {', '.join(unknown)}")
    args.log.mkdir(parents=True, exist_ok=True)

    # Build each top once before any run. The workers fork from this process
    # and find the builds in ame_sim's table, and the test module is only
    # loaded when a simulation starts, so one executable serves every module.
    for build in builds:
        build_once(build, f"{args.name}_{build}", args.reuse)

    # Seed by seed, so that a sweep cut short has covered every test alike
    runs = [(build, f"{args.name}_{build}", test, settings, common, seed, args.sim_seed, args.max_cycles, args.log)
            for seed in args.seeds for build in builds for test, settings in plan[build]]
    if common:
        with open(args.log / "soak.txt", "a") as summary:
            summary.write(f"settings {' '.join(args.set)}\n")
    failed = []
    context = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=args.jobs, mp_context=context) as pool:
        for line in pool.map(run_one, *zip(*runs)):
            print(line, flush=True)
            with open(args.log / "soak.txt", "a") as summary:
                summary.write(line + "\n")
            if not line.endswith(" pass"):
                failed.append(line)

    print(f"soak: {len(runs)} runs, {len(runs) - len(failed)} passed, {len(failed)} failed")
    for line in failed:
        print(f"soak: {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
