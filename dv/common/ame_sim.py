"""Build and run a cocotb testbench on Verilator with the project's flags."""

import hashlib
import os
import re
import sys
import uuid
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_results, get_runner

# The one FigureMiss class of the testbench, whichever way this module was imported
if str(Path(__file__).resolve().parent) not in sys.path:
    sys.path.insert(0, str(Path(__file__).resolve().parent))
from ame_tb import FigureMiss  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("AME_RTL", ROOT / "rtl")).resolve()
BUILD = Path(os.environ.get("AME_BUILD", ROOT / "build")).resolve()
VERILATOR = Path(os.environ.get("VERILATOR", "/usr/local/bin/verilator"))
SEED = int(os.environ.get("AME_SEED", "20240611"))
MAX_CYCLES = 200_000

BUILD_ARGS = [
    "--assert",
    "--x-initial",
    "unique",
    "--x-assign",
    "unique",
    "-O3",
]

# Coverage builds live apart from normal builds and every run leaves its own
# data file, so one merge sees the whole suite.
COVERAGE = os.environ.get("AME_COVERAGE", "0") not in ("", "0")
if COVERAGE:
    # The counters keep Verilator from splitting combinational blocks, so it
    # reports loops that the normal build does not have. UNOPTFLAT only costs
    # speed, and the normal build and lint still fail on it.
    BUILD_ARGS += ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT"]
SIM_BUILD = BUILD / "coverage" / "sim" if COVERAGE else BUILD / "sim"
COVERAGE_DATA = BUILD / "coverage" / "data"


def rtl(*names):
    """Paths of RTL files given by module name, for example rtl("ame_fifo")."""
    return [RTL / f"{name}.sv" for name in names]


def file_list(name):
    """Source files of a shipped build list such as rtl/ame_default.f."""
    path = RTL / name
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f rtl/"):
            sources += file_list(line[len("-f rtl/"):])
        elif line.startswith("-f "):
            raise AssertionError(f"{name}: nested list outside rtl/: {line}")
        elif line.startswith("rtl/"):
            sources.append(RTL / line[len("rtl/"):])
        elif line and not line.startswith(("+", "-")):
            sources.append(ROOT / line)
    return sources


def macro_models():
    return sorted((RTL / "fakeram").glob("fakeram7_*.sv"))


def _build_name(toplevel, parameters, defines, sources):
    key = repr((toplevel, sorted(parameters.items()), sorted(defines.items()),
                [str(s) for s in sources]))
    return f"{toplevel}_{hashlib.sha1(key.encode()).hexdigest()[:10]}"


_BUILT = {}
_READ = {}


def _build(runner, build_dir, sources, toplevel, defines, parameters):
    runner.build(
        sources=sources,
        includes=[RTL],
        defines=defines,
        parameters=parameters,
        build_args=BUILD_ARGS,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        always=True,
        log_file=build_dir / "build.log",
    )

    # Verilator also reads modules from the include folder that the source
    # list does not name, so its own dependency list tells what a model holds
    depend = build_dir / "Vtop__ver.d"
    if depend.is_file():
        words = depend.read_text().split()
        _READ[build_dir] = {Path(word).resolve() for word in words if word.endswith((".sv", ".svh", ".v"))}

    # The model runs from its executable alone. The precompiled headers and
    # objects are about 200 MB a build, and a full run makes over a hundred
    # builds, so they go once the executable is linked.
    for pattern in ("*.gch", "*.o", "*.a", "*.d"):
        for path in build_dir.glob(pattern):
            path.unlink()


def run(test_module, toplevel, sources, *, parameters=None, defines=None,
        name=None, max_cycles=MAX_CYCLES, seed=SEED, testcase=None,
        extra_env=None, expect_tests=None, share_build=False, sim_seed=None, run_name=None):
    """Build toplevel from sources and run the cocotb tests in test_module.

    The test module is looked up next to the calling pytest file. The
    power-up values follow sim_seed, or the run seed if it is not given, and
    a shared build runs in the folder run_name, run_<testcase> if not given.
    Raises FigureMiss when the only failures are tests that raised
    FigureMiss, and AssertionError when the build or any other test fails,
    the simulator stops early, or the results file is missing or holds no
    test.
    """
    parameters = dict(parameters or {})
    defines = dict(defines or {})
    sources = [Path(s) for s in sources]
    if "AME_SYNTH_MACROS" in defines:
        sources += [m for m in macro_models() if m not in sources]
    for source in sources:
        if not source.is_file():
            raise AssertionError(f"missing source {source}")
    if not VERILATOR.is_file():
        raise AssertionError(f"missing verilator at {VERILATOR}")

    # The runner finds Verilator on PATH. Its makefiles call python3 with the
    # runner's PYTHONPATH, so python3 must be the interpreter running us.
    path = [str(Path(sys.executable).parent), str(VERILATOR.parent)]
    if not os.environ["PATH"].startswith(os.pathsep.join(path)):
        os.environ["PATH"] = os.pathsep.join(path + [os.environ["PATH"]])
    caller_dir = Path(sys._getframe(1).f_code.co_filename).resolve().parent
    for path in (caller_dir, ROOT / "dv"):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))

    name = name or _build_name(toplevel, parameters, defines, sources)
    build_dir = SIM_BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)

    # A shared build is made once per process and every test case runs in a
    # folder of its own. Callers keep the tests of one build in one process
    # (pytest-xdist groups), so two processes never build the same folder.
    test_dir = build_dir
    if share_build:
        test_dir = build_dir / (run_name or f"run_{testcase}")
        test_dir.mkdir(parents=True, exist_ok=True)

    runner = _BUILT.get(build_dir) if share_build else None
    try:
        if runner is None:
            runner = get_runner("verilator")
            _build(runner, build_dir, sources, toplevel, defines, parameters)
            _BUILT[build_dir] = runner
    except (SystemExit, Exception) as error:
        raise AssertionError(
            f"build of {toplevel} failed, see {build_dir / 'build.log'}") from error

    # A mutant run of a model without the mutated file would repeat its
    # baseline run, which the mutant table has already seen pass
    mutated = os.environ.get("AME_MUTANT_FILE")
    if mutated and build_dir in _READ and Path(mutated).resolve() not in _READ[build_dir]:
        print(f"{toplevel}: the model does not read the mutated {Path(mutated).name}, so this run equals the baseline")
        return None

    # A results file left by an earlier run must never stand for this one
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)

    env = {
        "COCOTB_RANDOM_SEED": str(seed),
        "RANDOM_SEED": str(seed),
        "AME_SEED": str(seed),
        "AME_MAX_CYCLES": str(min(max_cycles, int(os.environ.get("AME_MAX_CYCLES", max_cycles)))),
    }
    env.update(extra_env or {})
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed if sim_seed is None else sim_seed}"]
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        data = COVERAGE_DATA / f"{name}_{testcase or test_module}_{uuid.uuid4().hex[:12]}.dat"
        plusargs.append(f"+verilator+coverage+file+{data}")

        # A purely structural file has no coverage point, so the report learns
        # from this list that it was simulated
        data.with_suffix(".sources").write_text("".join(f"{source}\n" for source in sources))

    # Under pytest the runner exits with 1 when a test failed and the
    # simulator ended normally; the results file then tells which failed
    runner_failed = False
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            testcase=testcase,
            # The runner's filter takes every test whose name ends in the
            # testcase, which would run LongIcebergLevelRateTest with
            # IcebergLevelRateTest, so the name is anchored at its dot
            test_filter=rf"\.{re.escape(testcase)}$" if testcase else None,
            seed=seed,
            plusargs=plusargs,
            extra_env=env,
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(results),
            log_file=test_dir / "sim.log",
        )
    except SystemExit as error:
        if error.code != 1:
            raise AssertionError(
                f"simulation of {toplevel} failed ({error}), "
                f"see {test_dir / 'sim.log'}") from error
        runner_failed = True
    except Exception as error:
        raise AssertionError(
            f"simulation of {toplevel} failed ({error}), "
            f"see {test_dir / 'sim.log'}") from error

    if not results.is_file():
        raise AssertionError(f"no results file from {toplevel} at {results}")
    tests, failed = get_results(results)
    if tests == 0:
        raise AssertionError(f"no test ran in {test_module}")
    if expect_tests is not None and tests != expect_tests:
        raise AssertionError(f"{tests} tests ran in {test_module}, expected {expect_tests}")
    if failed or runner_failed:
        misses = figure_misses(results)
        if failed and len(misses) == failed:
            raise FigureMiss(f"{failed} of {tests} tests missed only a figure: " + " | ".join(misses))
        raise AssertionError(f"{failed} of {tests} tests failed, see {test_dir / 'sim.log'}")
    return results


def figure_misses(results):
    """Messages of the tests in a results file that failed by raising FigureMiss. A test that failed or
    errored any other way is left out, so the list is shorter than the failure count."""
    misses = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        outcome = [element for element in case if element.tag in ("failure", "error")]
        if len(outcome) == 1 and outcome[0].tag == "failure" and outcome[0].get("type") == "FigureMiss":
            misses.append(outcome[0].get("message", ""))
    return misses
