#!/usr/bin/env python3
"""Build the top-level testbench and run the test cases against it."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import shutil
import subprocess
import sys
import time
import zlib
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
CASES = ROOT / "dv" / "tests" / "cases"
GENERATOR = ROOT / "dv" / "model" / "gen.py"
EXPECTER = ROOT / "dv" / "model" / "rand_expect.py"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
DESIGN_LISTS = ["rtl/gw.f", "rtl/chk/chk.f"]
TESTBENCH_LIST = "dv/tb/tb.f"
TOP_MODULE = "tb_top"
BUILD_NAME = "tb"
# sources whose line and branch coverage counts towards the target, and lines left out of it
# as (source, line number) with the reason
COVER_SOURCES = "rtl/"
COVER_EXCLUDE = {}

# directed tests of the testbench itself, each run on these seeds
DIRECTED = {
    "regs": [1, 2],
    "push_refusals": list(range(1, 10)),
    "reset_mid": list(range(1, 11)),
    "abort_write": list(range(1, 11)),
    "flat": list(range(1, 13)),
    "push_after_error": list(range(1, 7)),
}

# constrained-random runs: layers drawn by the testbench, expectations from the model
RANDOM_SEEDS = list(range(1, 65))
RANDOM_LAYERS = 24
SOAK_FIRST_SEED = 1000


@dataclass
class Case:
    name: str
    seed: int
    path: Path = None
    directed: str = None
    perf: bool = False
    stim: Path = None
    layers: int = 0
    plusargs: list = field(default_factory=list)


@dataclass
class Result:
    case: Case
    status: str = "FAIL"
    reason: str = ""
    seconds: float = 0.0
    perf: list = field(default_factory=list)


def name_seed(name):
    return zlib.crc32(name.encode()) & 0x7FFF_FFFF


def random_plusargs(seed):
    """Every fourth seed runs against a memory model whose AWREADY waits for W."""
    return ["+aw_waits_w"] if seed % 4 == 0 else []


def random_case(seed, layers=RANDOM_LAYERS):
    return Case(name=f"rand_s{seed}", seed=seed, layers=layers, plusargs=random_plusargs(seed))


def load_cases(include_accuracy, soak=0, layers=RANDOM_LAYERS, soak_base=SOAK_FIRST_SEED):
    cases = []
    paths = sorted(CASES.glob("*.json"))
    if include_accuracy:
        paths += sorted((CASES / "accuracy").glob("*.json"))
    for path in paths:
        name = path.stem if path.parent == CASES else f"{path.parent.name}/{path.stem}"
        text = path.read_text()
        try:
            spec = json.loads(text)
        except json.JSONDecodeError:
            spec = {}
        perf = bool(spec.get("perf")) or name.startswith("perf") or (
            "util_min" in text or "gap_max" in text
        )
        if not isinstance(spec, dict):
            spec = {}
        seed = spec.get("seed", name_seed(name))
        plusargs = [f"+{item}" for item in spec.get("plusargs", [])]
        cases.append(Case(name=name, seed=int(seed), path=path, perf=perf, plusargs=plusargs))
    for test, seeds in DIRECTED.items():
        for seed in seeds:
            cases.append(Case(name=f"dir_{test}_s{seed}", seed=seed, directed=test))
    # a soak replaces the seeds of make test
    seeds = list(range(soak_base, soak_base + soak)) if soak else RANDOM_SEEDS
    cases += [random_case(seed, layers) for seed in seeds]
    return cases


def load_known_failures():
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        known[parts[0]] = parts[1] if len(parts) > 1 else ""
    return known


def selected(case, patterns):
    if not patterns:
        return True
    for pattern in patterns:
        if re.fullmatch(r"rand_s\d+", pattern):
            if case.name == pattern:
                return True
            continue
        if any(c in pattern for c in "*?["):
            if fnmatch.fnmatch(case.name, pattern):
                return True
        elif pattern in case.name:
            return True
    return False


def build(build_dir, coverage, design, jobs):
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "build.log"
    for tool in ("verilator",):
        if shutil.which(tool) is None:
            log.write_text(f"{tool} not found on PATH\n")
            return False, f"{tool} not found"
    sources = []
    if design:
        for item in design:
            sources += ["-F", item] if item.endswith(".f") else [item]
    else:
        for item in DESIGN_LISTS:
            sources += ["-F", item]
    command = [
        "verilator",
        "--binary",
        "-j",
        str(max(1, jobs)),
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-MAKEFLAGS",
        "OPT_FAST=-O2",
        "-MAKEFLAGS",
        "OPT_SLOW=-O0",
        *sources,
        "-F",
        TESTBENCH_LIST,
        "--top-module",
        TOP_MODULE,
        "-Mdir",
        str(build_dir / "obj"),
        "-o",
        "Vtb",
    ]
    if coverage:
        command[1:1] = ["--coverage-line", "--coverage-user"]
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        process = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    binary = build_dir / "obj" / "Vtb"
    if process.returncode != 0 or not binary.exists():
        errors = [line for line in log.read_text().splitlines() if "%Error" in line]
        return False, errors[0] if errors else f"build failed, see {log}"
    print(f"built {binary.relative_to(ROOT)} in {time.time() - start:.0f} s")
    return True, ""


def find_stim(outdir):
    stim = outdir / "stim.txt"
    if stim.exists():
        return stim
    found = sorted(outdir.glob("*.txt"))
    return found[0] if len(found) == 1 else None


def draw_random(case, build_dir, outdir, timeout):
    """Draw the layers in the testbench, then compute their expectations with the model."""
    drawn = outdir / "drawn.txt"
    stim = outdir / "stim.txt"
    command = [
        str(build_dir / "obj" / "Vtb"),
        f"+draw={drawn}",
        f"+seed={case.seed}",
        f"+layers={case.layers}",
        f"+verilator+seed+{case.seed % 0x7FFF_FFFF + 1}",
        f"+verilator+coverage+file+{outdir / 'draw_coverage.dat'}",
    ]
    try:
        with open(outdir / "draw.log", "w") as log:
            process = subprocess.run(
                command, cwd=outdir, stdout=log, stderr=subprocess.STDOUT, timeout=timeout
            )
    except subprocess.TimeoutExpired:
        return None, "drawing timed out"
    text = (outdir / "draw.log").read_text(errors="replace")
    if process.returncode != 0 or "DRAWN" not in text or not drawn.exists():
        failed = re.search(r"^TEST FAILED:? ?(.*)$", text, re.MULTILINE)
        detail = f": {failed.group(1).strip()}" if failed else ""
        return None, f"drawing failed{detail}, see {outdir / 'draw.log'}"
    try:
        expected = subprocess.run(
            [sys.executable, str(EXPECTER), str(drawn), str(stim)],
            cwd=ROOT,
            capture_output=True,
            text=True,
            timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return None, "model timed out"
    (outdir / "expect.log").write_text(expected.stdout + expected.stderr)
    if expected.returncode != 0 or not stim.exists():
        lines = (expected.stderr or expected.stdout).strip().splitlines()
        return None, "model failed: " + (lines[-1] if lines else "no output")
    return stim, ""


def run_case(case, build_dir, timeout, coverage):
    result = Result(case)
    start = time.time()
    outdir = build_dir / "run" / case.name
    if outdir.exists():
        shutil.rmtree(outdir)
    outdir.mkdir(parents=True)
    arguments = [str(build_dir / "obj" / "Vtb")]
    if case.layers:
        stim, reason = draw_random(case, build_dir, outdir, timeout)
        if stim is None:
            result.reason = reason
            result.seconds = time.time() - start
            return result
        case.stim = stim
    if case.directed:
        arguments += [f"+test={case.directed}", f"+seed={case.seed}"]
    else:
        stim = case.stim
        if stim is None:
            if not GENERATOR.exists():
                result.reason = f"generator {GENERATOR.relative_to(ROOT)} missing"
                return result
            try:
                generated = subprocess.run(
                    [sys.executable, str(GENERATOR), str(case.path), str(outdir)],
                    cwd=ROOT,
                    capture_output=True,
                    text=True,
                    timeout=timeout,
                )
            except subprocess.TimeoutExpired:
                result.reason = "generator timed out"
                return result
            (outdir / "gen.log").write_text(generated.stdout + generated.stderr)
            if generated.returncode != 0:
                lines = (generated.stderr or generated.stdout).strip().splitlines()
                result.reason = "generator failed: " + (lines[-1] if lines else "no output")
                return result
            stim = find_stim(outdir)
            if stim is None:
                result.reason = "generator wrote no stimulus file"
                return result
        arguments.append(f"+stim={stim}")
    arguments += case.plusargs
    arguments += ["+verilator+rand+reset+2", f"+verilator+seed+{case.seed % 0x7FFF_FFFF + 1}"]
    if coverage:
        arguments.append(f"+verilator+coverage+file+{outdir / 'coverage.dat'}")
    log_path = outdir / "sim.log"
    try:
        with open(log_path, "w") as log:
            process = subprocess.run(
                arguments, cwd=outdir, stdout=log, stderr=subprocess.STDOUT, timeout=timeout
            )
        returncode = process.returncode
    except subprocess.TimeoutExpired:
        result.reason = f"simulation exceeded {timeout} s"
        result.seconds = time.time() - start
        return result
    result.seconds = time.time() - start
    text = log_path.read_text(errors="replace")
    result.perf = re.findall(r"^PERF (\S+) (\S+)", text, re.MULTILINE)
    passed = re.search(r"^TEST PASSED", text, re.MULTILINE)
    failed = re.search(r"^TEST FAILED:? ?(.*)$", text, re.MULTILINE)
    if passed and not failed and returncode == 0:
        result.status = "PASS"
    elif failed:
        result.reason = failed.group(1).strip()
    else:
        stopped = re.search(r"^\[(\d+)\] %Error: (\S+) Assertion failed", text, re.MULTILINE)
        if stopped:
            result.reason = f"assertion {stopped.group(2)} failed at time {stopped.group(1)}"
        else:
            result.reason = f"no result line, exit code {returncode}"
    return result


COVERAGE_TARGET = 90.0
# the test plan asks for every declared covergroup bin
COVER_BIN_TARGET = 100.0


def cover_bins(merged):
    """Count of every covergroup bin in the merged data, by group and bin name."""
    bins = {}
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(
            item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item
        )
        if fields.get("t") != "covergroup" or fields.get("bin_type") in ("ignore", "illegal"):
            continue
        group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
        name = fields.get("h", fields.get("bin", "")).split(".", 1)[-1]
        key = (group, name)
        bins[key] = bins.get(key, 0) + int(match.group(2))
    return bins


def report_cover_bins(merged):
    bins = cover_bins(merged)
    if not bins:
        print("covergroups: no bins found in the coverage data")
        return False
    groups = sorted({group for group, _ in bins})
    for group in groups:
        names = [name for g, name in bins if g == group]
        hit = sum(1 for name in names if bins[(group, name)] > 0)
        missed = [name for name in names if bins[(group, name)] == 0]
        print(f"{group}: {hit} of {len(names)} bins" + (f", missed {' '.join(missed)}" if missed else ""))
    hit = sum(1 for count in bins.values() if count > 0)
    percent = 100.0 * hit / len(bins)
    print(f"cover bins: {hit} of {len(bins)}, {percent:.1f}% (target {COVER_BIN_TARGET:.0f}%)")
    return percent >= COVER_BIN_TARGET


def merge_coverage(build_dir, results):
    files = [str(build_dir / "run" / r.case.name / "coverage.dat") for r in results]
    files = [f for f in files if Path(f).exists()]
    if not files:
        print("no coverage data written")
        return False
    merged = build_dir / "coverage.dat"
    info = build_dir / "coverage.info"
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(info), *files]
    if subprocess.run(command, cwd=ROOT).returncode != 0:
        print("verilator_coverage failed")
        return False
    summary = subprocess.run(
        ["verilator_coverage", "--report", "summary", str(merged)],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    print(summary.stdout.strip())
    lines = {}
    branches = {}
    source = ""
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif not source.startswith(COVER_SOURCES):
            continue
        elif line.startswith(("DA:", "BRDA:")) and (source, line.split(":")[1].split(",")[0]) in COVER_EXCLUDE:
            continue
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            key = (source, number)
            lines[key] = lines.get(key, False) or int(count) > 0
        elif line.startswith("BRDA:"):
            number, block, branch, count = line[5:].split(",")[:4]
            key = (source, number, block, branch)
            branches[key] = branches.get(key, False) or (count not in ("-", "0"))
    met = True
    for (source, number), reason in sorted(COVER_EXCLUDE.items()):
        print(f"excluded {source}:{number}: {reason}")
    for kind, points in (("lines", lines), ("branches", branches)):
        if not points:
            print(f"rtl {kind}: no coverage points found")
            met = False
            continue
        hit = sum(points.values())
        percent = 100.0 * hit / len(points)
        print(f"rtl {kind}: {hit} of {len(points)}, {percent:.1f}% (target {COVERAGE_TARGET}%)")
        if percent < COVERAGE_TARGET:
            met = False
    if not report_cover_bins(merged):
        met = False
    print(f"merged coverage data in {merged.relative_to(ROOT)}")
    return met


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="case names, substrings or globs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--perf", action="store_true", help="run the performance cases only")
    parser.add_argument("--accuracy", action="store_true", help="add the accuracy layers")
    parser.add_argument("--coverage", action="store_true", help="build with coverage into build/tb_cov")
    parser.add_argument("--no-build", action="store_true", help="reuse the last build")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per case")
    parser.add_argument("--stim", action="append", default=[], help="run a stimulus file as a case")
    parser.add_argument("--design", action="append", default=[],
                        help="file list or source to build instead of the design lists")
    parser.add_argument("--list", action="store_true", help="list the selected cases and stop")
    parser.add_argument("--define", action="append", default=[], metavar="NAME=VALUE",
                        help="Verilog define for the build, which then goes to its own folder")
    parser.add_argument("--cases", help="case folder to use instead of dv/tests/cases")
    parser.add_argument("--soak", type=int, default=0, metavar="N",
                        help="run N random seeds from --soak-base instead of the fixed ones")
    parser.add_argument("--soak-base", type=int, default=SOAK_FIRST_SEED, metavar="SEED",
                        help="first seed of --soak")
    parser.add_argument("--layers", type=int, default=RANDOM_LAYERS,
                        help="layers drawn per random seed")
    args = parser.parse_args()

    global CASES
    if args.cases:
        CASES = Path(args.cases).resolve()
    build_dir = ROOT / "build" / (BUILD_NAME + ("_cov" if args.coverage else ""))
    if args.define:
        args.design = (args.design or DESIGN_LISTS) + [f"+define+{name}" for name in args.define]
        digest = zlib.crc32(" ".join(args.define).encode())
        build_dir = build_dir.with_name(f"{build_dir.name}_{digest:08x}")
    cases = [] if args.stim else load_cases(args.accuracy, args.soak, args.layers, args.soak_base)
    known_names = {case.name for case in cases}
    for pattern in args.patterns:
        match = re.fullmatch(r"rand_s(\d+)", pattern)
        if match and pattern not in known_names:
            cases.append(random_case(int(match.group(1)), args.layers))
    for stim in args.stim:
        path = Path(stim).resolve()
        cases.append(Case(name=path.stem, seed=name_seed(path.stem), stim=path))
    cases = [c for c in cases if selected(c, args.patterns)]
    if args.perf:
        cases = [c for c in cases if c.perf]
    if args.list:
        for case in cases:
            print(case.name)
        return 0
    if not cases:
        print("no case selected")
        print("0 passed, 1 failed")
        return 1

    known = load_known_failures()
    if args.no_build and (build_dir / "obj" / "Vtb").exists():
        built, reason = True, ""
    else:
        built, reason = build(build_dir, args.coverage, args.design, args.jobs)
    if built:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [
                pool.submit(run_case, case, build_dir, args.timeout, args.coverage)
                for case in cases
            ]
            results = []
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                results.append(result)
                print(f"{result.status:5} {result.case.name} ({result.seconds:.0f} s)", flush=True)
        order = {case.name: index for index, case in enumerate(cases)}
        results.sort(key=lambda r: order[r.case.name])
    else:
        results = [Result(case, reason=f"build failed: {reason}") for case in cases]

    for result in results:
        listed = any(fnmatch.fnmatch(result.case.name, name) for name in known)
        if listed and result.status == "FAIL" and built:
            result.status = "XFAIL"
        elif listed and result.status == "PASS":
            result.status = "XPASS"

    width = max(len(r.case.name) for r in results)
    print()
    print(f"{'case':{width}}  result  seconds  detail")
    for result in results:
        detail = result.reason or " ".join(f"{name}={value}" for name, value in result.perf)
        print(f"{result.case.name:{width}}  {result.status:6}  {result.seconds:7.0f}  {detail}")
    rerun_options = "".join(f"--define {name} " for name in args.define)
    for result in results:
        if result.status in ("FAIL", "XFAIL") and result.case.layers:
            print(f"rerun {result.case.name} (seed {result.case.seed}): "
                  f"{sys.executable} {sys.argv[0]} --layers {result.case.layers} "
                  f"{rerun_options}{result.case.name}")
    passed = sum(r.status in ("PASS", "XPASS") for r in results)
    failed = sum(r.status == "FAIL" for r in results)
    xfailed = sum(r.status == "XFAIL" for r in results)
    xpassed = sum(r.status == "XPASS" for r in results)
    if args.coverage and built:
        if not merge_coverage(build_dir, results):
            failed += 1
    print()
    print(f"{xfailed} xfailed, {xpassed} xpassed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
