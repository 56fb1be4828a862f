#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf, an even share per unit and half in control
      logic, and appends rows to mutants.tsv. Rows already in the table are
      kept as they are.
run:  applies each row to a copy of the tree and runs the row's test. A row
      whose line has moved is applied where its old text is found nearest to
      the recorded line; a row whose old text is gone fails.

--block nlu keeps the nonlinear unit's own table in dv/nlu/mutants, with its
own units, tests and row ids.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FOLDER = Path(__file__).parent
TABLE = FOLDER / "mutants.tsv"
DROPPED = FOLDER / "dropped.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

UNIT_TESTS = {
    "csr": "unit-csr",
    "dma": "unit-dma",
    "act_buf": "unit-act_buf",
    "wgt": "unit-datapath",
    "mult_bank": "unit-datapath",
    "pe_array": "unit-datapath",
    "acc_buf": "unit-acc_buf",
    "post": "unit-post",
    "seq": "unit-seq",
}
UNIT_DIRS = {unit: f"rtl/{unit}" for unit in UNIT_TESTS}
EXCLUDED = set()
PREFIX = "M"
LINT = ["-F", "rtl/gw.f", "--top", "gw_top"]
TOP_RUNNER = "dv/run_tests.py"
SHARED = {}

# the nonlinear unit's table, chosen with --block nlu
NLU = {
    "folder": ROOT / "dv" / "nlu" / "mutants",
    "tests": {
        "csr": "unit-nlu-csr",
        "seq": "unit-nlu-seq",
        "eval": "unit-nlu-eval",
        "table": "unit-nlu-datapath",
        "reduce": "unit-nlu-datapath",
        "out": "unit-nlu-out",
    },
    "excluded": {"rtl/nlu/eval/gw_nlu_exp_tables.sv"},
    "prefix": "N",
    "lint": ["-F", "rtl/nlu/nlu.f", "--top", "gw_nlu_top"],
    "runner": "dv/nlu/tb/run_nlu.py",
    # test inputs that do not depend on the RTL: make variable, folder and target,
    # made once in build/mutants and read by every row
    "shared": {"NLU_EVAL_VECTORS": ("nlu_eval_vectors", "done")},
}

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + 1'b1", " - 1'b1"),
    (" - 1'b1", " + 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" < ", " <= "),
    ("<= 1'b1;", "<= 1'b0;"),
    ("<= 1'b0;", "<= 1'b1;"),
    ("= 1'b1;", "= 1'b0;"),
    ("= 1'b0;", "= 1'b1;"),
    (" & ", " | "),
    (" | ", " & "),
    ("(!", "("),
    (" ~", " "),
]

CONTROL = re.compile(
    r"valid|ready|state|count|ptr|done|first|last|end|flush|squash|busy|"
    r"credit|pending|full|empty|err|abort|hold|stall|wrap|issue|grant|idle"
)
BUILD_FAILED = re.compile(r"^%Error: (Exiting due to|.*exited with)", re.MULTILINE)
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|assert|bind|for)")


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return old, new
    return None


def candidates():
    pools = {}
    for unit in UNIT_TESTS:
        pools[unit] = {"control": [], "data": []}
        for path in sorted((ROOT / UNIT_DIRS[unit]).glob("*.sv")):
            rel = path.relative_to(ROOT).as_posix()
            if rel in EXCLUDED:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or not mutate(text):
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                pools[unit][kind].append(f"{unit}\t{rel}\t{number}")
    return pools


def shuf(lines, count, seed):
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def load():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def quotas(count, only=""):
    """Rows per unit and kind: an even share per unit, half of them control."""
    units = [unit for unit in UNIT_TESTS if not only or unit in only.split(",")]
    share = [count // len(units)] * len(units)
    for index in range(count - sum(share)):
        share[index] += 1
    plan = {}
    control_left = count // 2
    for index, unit in enumerate(units):
        control = min(share[index] - share[index] // 2 if index % 2 else share[index] // 2,
                      control_left)
        control_left -= control
        plan[unit] = {"control": control, "data": share[index] - control}
    return plan


def draw(args):
    rows = load()
    dropped = []
    if DROPPED.exists():
        with DROPPED.open() as handle:
            dropped = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows + dropped}
    next_id = max((int(row["id"][1:]) for row in rows + dropped), default=0) + 1
    pools = candidates()
    for unit, wanted in quotas(args.count, args.units).items():
        for kind in ("control", "data"):
            other = "data" if kind == "control" else "control"
            pool = [e for e in pools[unit][kind] if tuple(e.split("\t")[1:]) not in taken]
            if len(pool) < wanted[kind]:
                pool += [e for e in pools[unit][other] if tuple(e.split("\t")[1:]) not in taken]
            for entry in shuf(pool, wanted[kind], f"{args.seed}-{unit}-{kind}"):
                unit_name, rel, number = entry.split("\t")
                taken.add((rel, number))
                text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
                old, new = mutate(text)
                kind_seen = "control" if CONTROL.search(text) else "data"
                rows.append({
                    "id": f"{PREFIX}{next_id:02d}",
                    "unit": unit_name,
                    "kind": kind_seen,
                    "file": rel,
                    "line": number,
                    "old": text.strip(),
                    "new": text.replace(old, new, 1).strip(),
                    "test": UNIT_TESTS[unit_name],
                })
                next_id += 1
    save(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    files = subprocess.run(
        ["git", "ls-files", "-co", "--exclude-standard"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout.splitlines()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def locate(lines, row):
    """Index of the row's old text, the nearest match to its recorded line."""
    recorded = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda i: (abs(i - recorded), i))


def built_at(folder, since):
    """Time the newest test binary under folder was linked, or None."""
    times = [path.stat().st_mtime for path in folder.rglob("*")
             if path.is_file() and os.access(path, os.X_OK) and path.stat().st_mtime >= since]
    return max(times, default=None)


def timed(row, timeout):
    started = time.time()
    mutant, status, tail = run_one(row, timeout)
    finished = time.time()
    built = built_at(ROOT / "build" / "mutants" / row["id"] / "build", started)
    spent = f"{finished - started:.0f} s"
    if built is not None:
        spent += f" (build {built - started:.0f} s, run {finished - built:.0f} s)"
    return mutant, status, tail, spent


def run_one(row, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    copy_tree(work)
    path = work / row["file"]
    if not path.exists():
        return row["id"], "line gone", f"{row['file']} no longer exists"
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return row["id"], "line gone", f"no line of {row['file']} reads: {row['old']}"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    moved = f"found at line {index + 1}" if index + 1 != int(row["line"]) else ""

    # slang elaborates the whole block in about a second, where a Verilator lint per row cost
    # more than the unit build; Verilator errors in the test's own build are caught below
    lint = subprocess.run(
        ["slang", "--quiet", *LINT],
        cwd=work, capture_output=True, text=True,
    )
    if lint.returncode != 0:
        return row["id"], "build error", moved + "\n" + (lint.stdout + lint.stderr)[-400:]

    if row["id"] in listed("equivalent.txt"):
        mutant, status, tail = prove_equivalent(row, work, path)
        return mutant, status, moved + "\n" + tail

    test = row["test"]
    if test.startswith("top:"):
        command = [sys.executable, TOP_RUNNER, "--jobs", "1", test[4:]]
    else:
        # a test may carry make variables that narrow it, such as the runs of a testbench
        command = ["make", f"ROOT={work}", *shared_args(), *test.split()]
    # rows run side by side under the runner's own job count, so each make starts afresh
    # rather than joining the job server of a make that called the runner
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env["TMPDIR"] = "/tmp"
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", moved
    output = result.stdout + result.stderr
    if result.returncode == 0:
        status = "survived"
    elif BUILD_FAILED.search(output):
        status = "build error"
    else:
        status = "killed"
    return row["id"], status, moved + "\n" + output[-400:]


def listed(name):
    return {line.split()[0] for line in (FOLDER / name).read_text().splitlines()
            if line.strip() and not line.startswith("#")}


def prove_equivalent(row, work, mutated):
    proof = work / "eqy"
    proof.mkdir()
    shutil.copy2(ROOT / row["file"], proof / "gold.sv")
    shutil.copy2(mutated, proof / "gate.sv")
    folder = FOLDER / "eqy"
    env = dict(os.environ, TMPDIR="/tmp")
    if (folder / f"{row['id']}.eqy").exists():
        script = (folder / f"{row['id']}.eqy").read_text()
        (proof / "proof.eqy").write_text(script.replace("@ROOT@", str(ROOT)))
        result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=proof, capture_output=True,
                                text=True, env=env)
        proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    else:
        # eqy's per-partition SAT does not finish on the wide adder trees, so these
        # rows use Yosys's structural equivalence passes directly
        script = (folder / f"{row['id']}.ys").read_text()
        (proof / "proof.ys").write_text(script.replace("@ROOT@", str(ROOT)))
        result = subprocess.run(["yosys", "-q", "proof.ys"], cwd=proof, capture_output=True,
                                text=True, env=env)
        proved = result.returncode == 0
    return row["id"], "equivalent" if proved else "not proved", result.stdout[-400:]


def shared_args():
    return [f"{name}={ROOT / 'build' / 'mutants' / folder}" for name, (folder, _) in SHARED.items()]


def make_shared():
    for name, (folder, target) in SHARED.items():
        path = ROOT / "build" / "mutants" / folder
        subprocess.run(["make", "--no-print-directory", f"{name}={path}", f"{path}/{target}"],
                       cwd=ROOT, check=True, env=dict(os.environ, TMPDIR="/tmp"))


def run(args):
    rows = load()
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    make_shared()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(timed, row, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            mutant, status, tail, spent = future.result()
            results[mutant] = status
            note = tail.splitlines()[0] if tail.startswith("found at") else ""
            print(f"{mutant} {status} in {spent} {note}".rstrip(), flush=True)
            if status not in ("killed", "survived", "equivalent"):
                print(tail.strip())
    waived = listed("waived.txt")
    gone = sorted(m for m, s in results.items() if s == "line gone")
    failed = [m for m, s in results.items()
              if s not in ("killed", "equivalent") and (m not in waived or m in gone)]
    print(f"{sum(s == 'killed' for s in results.values())} killed, "
          f"{sum(s == 'equivalent' for s in results.values())} proved equivalent, "
          f"{len(waived & set(results))} waived, {len(failed)} not accounted for")
    if gone:
        print("old text gone, row to be redrawn: " + " ".join(gone))
    return 1 if failed else 0


def select(block):
    global FOLDER, TABLE, DROPPED, UNIT_TESTS, UNIT_DIRS, EXCLUDED, PREFIX, LINT, TOP_RUNNER, SHARED
    if block == "engine":
        return
    FOLDER = NLU["folder"]
    TABLE = FOLDER / "mutants.tsv"
    DROPPED = FOLDER / "dropped.tsv"
    UNIT_TESTS = NLU["tests"]
    UNIT_DIRS = {unit: f"rtl/nlu/{unit}" for unit in UNIT_TESTS}
    EXCLUDED = NLU["excluded"]
    PREFIX = NLU["prefix"]
    LINT = NLU["lint"]
    TOP_RUNNER = NLU["runner"]
    SHARED = NLU["shared"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=["engine", "nlu"], default="engine")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="grasswren")
    draw_parser.add_argument("--units", default="")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--units", default="")
    args = parser.parse_args()
    select(args.block)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
