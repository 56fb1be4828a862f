#!/usr/bin/env python3
"""Build the nonlinear unit's testbench and run its cases with the engine's runner."""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

import run_tests as runner  # noqa: E402

runner.CASES = ROOT / "dv" / "nlu" / "tests" / "cases"
runner.GENERATOR = ROOT / "dv" / "nlu" / "model" / "gen.py"
runner.EXPECTER = ROOT / "dv" / "nlu" / "model" / "rand_expect.py"
runner.DESIGN_LISTS = ["rtl/nlu/nlu.f", "rtl/nlu/chk/chk.f"]
runner.TESTBENCH_LIST = "dv/nlu/tb/tb.f"
runner.TOP_MODULE = "tb_nlu_top"
runner.BUILD_NAME = "nlu_tb"
runner.COVER_SOURCES = "rtl/nlu/"
runner.RANDOM_SEEDS = list(range(1, 33))
runner.RANDOM_LAYERS = 16
runner.DIRECTED = {
    "nlu_regs": [1, 2],
    "nlu_push_checks": [1, 2, 3],
    "nlu_reset_mid": list(range(1, 9)),
    "nlu_abort_write": list(range(1, 9)),
    "nlu_abort_error": list(range(1, 7)),
    "nlu_irq": [1, 2, 3],
}

FUNCTIONS = {"sigmoid": 0, "tanh": 1, "softmax_c": 2, "softmax_s": 3}
LAYOUTS = {"planar": 0, "rows": 1}
WAIVERS = Path(__file__).with_name("coverage_waivers.txt")
# random runs kept as drawn, because their drawing changed after they found a failure
DRAWN = Path(__file__).resolve().parents[1] / "tests" / "cases" / "drawn"


def perf_cases():
    """Every function in both layouts, back-to-back runs, short middle runs, a dependent pair."""
    cases = []
    for layout, layout_code in LAYOUTS.items():
        for function, code in FUNCTIONS.items():
            for width in (8, 16):
                name = f"nlu_perf_{function}{width}_{layout}"
                args = [f"+perf_func={code}", f"+perf_out16={int(width == 16)}",
                        f"+perf_layout={layout_code}"]
                cases.append((name, ["+perf=rate", *args]))
        cases.append((f"nlu_perf_back_to_back_read_{layout}",
                       ["+perf=back_to_back", "+perf_out16=0", f"+perf_layout={layout_code}"]))
        cases.append((f"nlu_perf_back_to_back_write_{layout}",
                       ["+perf=back_to_back", "+perf_out16=1", f"+perf_layout={layout_code}"]))
        for shorts in ("", "two_", "three_"):
            cases.append((f"nlu_perf_{shorts}short_between_{layout}",
                           [f"+perf={shorts}short_between", f"+perf_layout={layout_code}"]))
    cases.append(("nlu_perf_dependent", ["+perf=dependent", "+perf_layout=0"]))
    return [
        runner.Case(name=name, seed=runner.name_seed(name), directed="nlu_perf", perf=True,
                    plusargs=plusargs)
        for name, plusargs in cases
    ]


def load_cases(*args, **kwargs):
    cases = engine_load_cases(*args, **kwargs)
    for case in cases:
        if case.path is not None and not case.name.startswith("nlu_"):
            case.name = "nlu_" + case.name
    for path in sorted(DRAWN.glob("*.txt")):
        case = runner.Case(name=f"nlu_drawn_{path.stem}", seed=runner.name_seed(path.stem))
        case.drawn = path
        cases.append(case)
    if "--perf" in sys.argv:
        cases += perf_cases()
    return cases


def run_case(case, build_dir, timeout, coverage):
    """A kept drawn run gets its expectations from the model first."""
    drawn = getattr(case, "drawn", None)
    if drawn is not None:
        outdir = build_dir / "drawn" / case.name
        outdir.mkdir(parents=True, exist_ok=True)
        stim = outdir / "stim.txt"
        expected = subprocess.run([sys.executable, str(runner.EXPECTER), str(drawn), str(stim)],
                                  cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        if expected.returncode != 0 or not stim.exists():
            lines = (expected.stderr or expected.stdout).strip().splitlines()
            return runner.Result(case, reason="model failed: " + (lines[-1] if lines else "no output"))
        case.stim = stim
    return engine_run_case(case, build_dir, timeout, coverage)


def random_case(seed, layers=runner.RANDOM_LAYERS):
    return runner.Case(name=f"nlu_rand_s{seed}", seed=seed, layers=layers,
                       plusargs=runner.random_plusargs(seed))


def selected(case, patterns):
    exact = [p for p in patterns if re.fullmatch(r"nlu_rand_s\d+", p)]
    if exact and case.name in exact:
        return True
    rest = [p for p in patterns if p not in exact]
    if exact and not rest:
        return False
    return engine_selected(case, rest)


def load_waivers():
    """Excluded lines as 'path:line reason', one a line."""
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                place, reason = line.split(None, 1)
                source, number = place.rsplit(":", 1)
                waivers[(source, number)] = reason.strip()
    return waivers


engine_load_cases = runner.load_cases
engine_selected = runner.selected
engine_run_case = runner.run_case
runner.run_case = run_case
runner.load_cases = load_cases
runner.random_case = random_case
runner.selected = selected
runner.COVER_EXCLUDE = load_waivers()

def whole_suite():
    """True when no case is named, so that the case files must be there."""
    valued = {"--jobs", "--timeout", "--stim", "--design", "--define", "--cases", "--soak",
              "--soak-base", "--layers"}
    arguments = sys.argv[1:]
    if "--perf" in arguments or "--stim" in arguments or "--list" in arguments:
        return False
    skip = False
    for argument in arguments:
        if skip:
            skip = False
        elif argument in valued:
            skip = True
        elif not argument.startswith("-"):
            return False
    return True


if __name__ == "__main__":
    status = runner.main()
    if whole_suite() and not list(runner.CASES.glob("*.json")):
        print(f"no case files in {runner.CASES.relative_to(ROOT)}")
        status = 1
    sys.exit(status)
