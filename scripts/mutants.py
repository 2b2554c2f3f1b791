#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them against their tests."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", "<"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![-=])>(?![>=])", "<="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]

CONTROL = re.compile(r"\b(if|case|else)\b|\?|valid|ready|busy|pend|state|_we\b|we\b|force|start|done|req|hit|free|live|stale"
                     r"|flush|credit|init|sel|err|load|take|run|drain|seen|pop|push|full|empty|commit|boundary")
# an "end else if" line is kept for its condition
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|module|endmodule|`|\)|\(|begin"
                  r"|end\b(?!\s+else\s+if\b)|default|for\s*\(|assign\s+\w+\s*=\s*\w+\s*;)")
# replication counts and generate conditions are elaboration constants, not logic
CONSTANT = re.compile(r"\{\(|\bif\s*\([A-Z_0-9 ><=!]+\)\s*begin\s*:")

DEFAULT_TEST = "rand_mix"
# seconds of one test run; the testbench's own cycle watchdog ends a hung run long before
TEST_LIMIT = 1800
RANDOM_BYTES = 1 << 20
RESULTS = "results.tsv"
RESULT_FIELDS = ["id", "unit", "test", "result", "waived"]
RESULT_TEXT = {"equivalent": "equivalent (eqy)"}
WAIVER_LIMIT = 2


def unit_of(path):
    name = pathlib.Path(path).stem
    return name.replace("brc_afd_", "").replace("brc_", "lib_")


def candidates(files):
    rows = []
    for path in files:
        macro_only = False
        reset_depth = 0
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            # reset values are left out: datapath registers are reset only for tidiness
            if reset_depth:
                reset_depth -= len(re.findall(r"\bend\b", code))
                if reset_depth > 0:
                    reset_depth += len(re.findall(r"\bbegin\b", code))
                    continue
                # the else branch after the matching end is drawn like any other line
                reset_depth = 0
                code = re.sub(r"^\s*end\b", "", code)
            if re.search(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin", code):
                reset_depth = 1
                continue
            # the macro build is not simulated by the top-level tests
            if re.match(r"\s*`ifdef\s+BRC_ASAP7_MACROS", code):
                macro_only = True
            elif re.match(r"\s*`(else|endif)", code):
                macro_only = False
            if macro_only or not code.strip() or SKIP.match(code) or CONSTANT.search(code):
                continue
            for pattern, new in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path, number, kind))
                    break
    return rows


def random_source(seed, kind, folder):
    """Write the byte stream that shuf draws from and return its path."""
    path = folder / f"random-{kind}-{seed}"
    if kind == "yes":
        # the stream of the first draws, kept so that their rows reproduce
        line = f"brc-afd-{seed}\n".encode()
        data = line * (RANDOM_BYTES // len(line) + 1)
    else:
        # neighbouring seeds give unrelated streams
        data = hashlib.shake_256(f"brc-afd-{seed}".encode()).digest(RANDOM_BYTES)
    path.write_bytes(data[:RANDOM_BYTES])
    return path


def shuf(items, count, source):
    text = "\n".join(f"{p}:{n}" for p, n, _ in items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=text, capture_output=True, text=True, check=True).stdout.split()
    chosen = set(out)
    return [i for i in items if f"{i[0]}:{i[1]}" in chosen]


def mutate(code):
    for pattern, new in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + new + code[match.end():]
    return None


def read_table(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, table):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(table)


def draw(args):
    table = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in table}
    files = [line.strip() for line in (ROOT / "rtl/brc_afd.f").read_text().splitlines()
             if line.strip().startswith("rtl/") and not line.strip().endswith("brc_afd_top.v")]
    if args.files:
        unknown = sorted(set(args.files) - set(files))
        if unknown:
            sys.exit(f"not in the simulated build: {' '.join(unknown)}")
        files = [f for f in files if f in args.files]
    pool = [c for c in candidates(files) if (c[0], str(c[1])) not in taken]
    if args.list:
        for path, number, kind in pool:
            print(f"{path}:{number}\t{kind}\t{(ROOT / path).read_text().splitlines()[number - 1].strip()}")
        return 0
    half = args.count // 2
    with tempfile.TemporaryDirectory() as folder:
        source = random_source(args.seed, args.source, pathlib.Path(folder))
        picked = shuf([c for c in pool if c[2] == "control"], half, source)
        picked += shuf([c for c in pool if c[2] == "data"], args.count - half, source)
    # rows that left the table keep their ids, so new ids follow the highest one
    next_id = max((int(r["id"][1:]) for r in table), default=0) + 1
    for path, number, kind in sorted(picked):
        old = (ROOT / path).read_text().splitlines()[number - 1]
        table.append({"id": f"M{next_id:02d}", "unit": unit_of(path), "class": kind, "file": path,
                      "line": str(number), "old": old.strip(), "new": mutate(old).strip(),
                      "test": DEFAULT_TEST})
        next_id += 1
    write_table(args.table, table)
    print(f"{len(picked)} rows drawn, {len(table)} in the table")


def anchor(args):
    table = read_table(args.table)
    moved = 0
    lost = 0
    for row in table:
        path = ROOT / row["file"]
        recorded = int(row["line"])
        lines = path.read_text().splitlines() if path.exists() else []
        matches = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if not matches:
            print(f"{row['id']} {row['file']}:{recorded} text not found")
            lost += 1
            continue
        # the match nearest the recorded line, the earlier one on a tie
        nearest = min(matches, key=lambda n: (abs(n - recorded), n))
        if nearest != recorded:
            print(f"{row['id']} {row['file']}:{recorded} -> {nearest}")
            row["line"] = str(nearest)
            moved += 1
    write_table(args.table, table)
    print(f"{moved} rows moved, {lost} not found, {len(table)} in the table")
    return 1 if lost else 0


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def split_test(name):
    return name.removesuffix("_e6"), "6" if name.endswith("_e6") else "12"


def snapshot(args):
    """Copy every input of the run once, so that an edit to the tree during the run reaches no build."""
    source = args.build / "snapshot"
    if source.exists():
        shutil.rmtree(source)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, source / folder)
    (source / "table").mkdir()
    for name in (args.table.name, "ci_units.txt", "waivers.txt", "equivalent.txt"):
        if (args.table.parent / name).exists():
            shutil.copy2(args.table.parent / name, source / "table" / name)
    return source


def prepare(work, source):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(source / "rtl", work / "rtl")
    (work / "dv").symlink_to(source / "dv")


def build_env(args):
    """Compiler cache shared by the baseline and every mutant of the run, where ccache is installed."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = str(args.build / "ccache")
    return env


def build_sim(work, epoch, args, jobs=None):
    # small output files, each compiled alone, so that a mutant recompiles only the few files its line
    # reaches and takes every other object from the cache
    build = subprocess.run(["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM",
                            "--x-initial", "unique", "--x-assign", "unique", "-Irtl/include",
                            f"-DAFD_TB_EPOCH_W={epoch}", "--top-module", "brc_afd_tb",
                            "-Mdir", "obj", "-f", "dv/tb/brc_afd_tb.f", "-o", "sim", "-j", str(jobs or args.jobs),
                            "--output-split", "3000", "--output-split-cfuncs", "300", "--output-groups", "0",
                            "-CFLAGS", "-O1"],
                           cwd=work, capture_output=True, text=True, env=build_env(args))
    (work / "build.log").write_text(build.stdout + build.stderr)
    return build.returncode == 0


def test_fails(work, test, log):
    """True when the test fails, False when it passes and None on a wall-clock time-out."""
    try:
        # stderr goes into the same stream, so that the log keeps the order of the first failure
        # older Verilator releases draw a random seed unless one is given
        run = subprocess.run([str(work / "obj/sim"), f"+TEST={test}", "+SEED=1", "+verilator+rand+reset+2",
                              "+verilator+seed+1", f"+LOGDIR={work}"],
                             cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                             timeout=TEST_LIMIT)
    except subprocess.TimeoutExpired:
        log.write_text(f"wall-clock time-out after {TEST_LIMIT} s\n")
        return None
    log.write_text(run.stdout + (f"simulator ended by signal {-run.returncode}\n" if run.returncode < 0 else ""))
    return run.returncode != 0 or "FAILED" in run.stdout or "PASSED" not in run.stdout


def run_one(row, args):
    work = args.build / row["id"]
    prepare(work, args.snapshot)
    if not apply(row, work):
        return "line gone"
    test, epoch = split_test(row["test"])
    if not build_sim(work, epoch, args):
        return "no build"
    fails = test_fails(work, test, work / "run.log")
    if fails is None:
        return "wall-clock time-out"
    return failed_result(work / "run.log") if fails else "survived"


def failed_result(log):
    # a failing check and a runtime error of the simulator both end the run with exit status 1, so the
    # result is taken from the log and not from the exit status
    return "killed" if stopped_by(log) else "crashed"


def baseline(rows, args):
    """Run every test of the rows on the unchanged design, which must pass them all."""
    pairs = sorted({split_test(r["test"]) for r in rows})
    epochs = sorted({e for _, e in pairs})
    works = {epoch: args.build / f"baseline_e{epoch}" for epoch in epochs}
    for epoch in epochs:
        prepare(works[epoch], args.snapshot)
    slots = max(1, args.jobs * args.parallel // len(epochs))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(epochs)) as pool:
        built = dict(zip(epochs, pool.map(lambda e: build_sim(works[e], e, args, slots), epochs)))
    if not all(built.values()):
        return [f"build of EPOCH_W {e}" for e in epochs if not built[e]]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs * args.parallel) as pool:
        results = list(pool.map(lambda p: test_fails(works[p[1]], p[0], works[p[1]] / f"{p[0]}.log"), pairs))
    return [f"{test} at EPOCH_W {epoch}" for (test, epoch), fails in zip(pairs, results) if fails is not False]


EQY_TEMPLATE = """[gold]
read_slang -I {root}/rtl/include --top {top} {gold}
prep -top {top}

[gate]
read_slang -I {root}/rtl/include --top {top} {gate}
prep -top {top}

[strategy sby]
use sby
depth 2
engine smtbmc yices
"""


def prove_equivalent(row, args):
    """Prove with eqy that the mutated module equals the original one."""
    work = args.build / row["id"] / "equiv"
    if work.exists():
        shutil.rmtree(work)
    (work / "rtl").mkdir(parents=True)
    shutil.copytree(args.snapshot / "rtl", work / "rtl", dirs_exist_ok=True)
    if not apply(row, work):
        return False
    top = pathlib.Path(row["file"]).stem
    files = [line.strip() for line in (args.snapshot / "rtl/brc_afd.f").read_text().splitlines()
             if line.strip().startswith("rtl/")]
    gold = " ".join(str(args.snapshot / f) for f in files)
    gate = " ".join(str(work / f) for f in files)
    config = work / "equiv.eqy"
    config.write_text(EQY_TEMPLATE.format(root=args.snapshot, top=top, gold=gold, gate=gate))
    proof = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "eqy")], cwd=work,
                           capture_output=True, text=True)
    (work / "eqy.log").write_text(proof.stdout + proof.stderr)
    return proof.returncode == 0 and "Successfully proved designs equivalent" in proof.stdout


def read_reasons(path):
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            ident, _, reason = line.partition(" ")
            if ident.strip() and not ident.startswith("#"):
                if not reason.strip():
                    raise SystemExit(f"{path.name}: {ident.strip()} has no reason")
                reasons[ident.strip()] = reason.strip()
    return reasons


def run(args):
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    args.snapshot = snapshot(args)
    table_folder = args.snapshot / "table"
    table = read_table(table_folder / args.table.name)
    enabled = set()
    units_file = table_folder / "ci_units.txt"
    if units_file.exists():
        enabled = {l.split("#", 1)[0].strip() for l in units_file.read_text().splitlines()} - {""}
    rows = [r for r in table if (not args.ci or r["unit"] in enabled) and (not args.only or r["id"] in args.only)]
    results_file = args.build / RESULTS
    if results_file.exists():
        results_file.unlink()
    waived = read_reasons(table_folder / "waivers.txt")
    equivalent = read_reasons(table_folder / "equivalent.txt")
    if len(waived) > WAIVER_LIMIT:
        print(f"waivers.txt waives {len(waived)} rows, at most {WAIVER_LIMIT} may be waived")
        return 1
    failures = 0
    # a mutant counts as killed only by a test that the unchanged design passes
    broken = baseline(rows, args)
    for name in broken:
        print(f"unchanged design fails {name}")
    if broken:
        print(f"0 passed, {len(rows)} failed")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        results = list(pool.map(lambda row: run_one(row, args), rows))
    records = []
    for row, result in zip(rows, results):
        note = ""
        waiver = "no"
        if result == "survived" and row["id"] in equivalent:
            result = "equivalent" if prove_equivalent(row, args) else "survived, equivalence not proved"
        if result == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
            waiver = "yes"
        elif result not in ("killed", "equivalent"):
            if row["id"] in waived:
                note = " (waiver ignored, only a surviving row can be waived)"
            failures += 1
        print(f"{row['id']} {row['unit']:10s} {row['test']:24s} {result}{note}")
        records.append({"id": row["id"], "unit": row["unit"], "test": row["test"], "result": result,
                        "waived": waiver})
    # written last, so that only a finished run has it
    with results_file.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=RESULT_FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(records)
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


# names of the bound checkers as the results table gives them
CHECKERS = {
    "brc_afd_config_chk": "configuration checker",
    "brc_afd_counters_chk": "counter checker",
    "brc_afd_decide_chk": "drop decision checker",
    "brc_afd_fairshare_chk": "fair-share checker",
    "brc_afd_fwd_chk": "forwarding checker",
    "brc_afd_lookup_chk": "lookup checker",
    "brc_afd_meter_chk": "meter checker",
    "brc_afd_sched_chk": "scheduler checker",
    "brc_afd_store_chk": "store checker",
    "brc_afd_top_chk": "top-level checker",
    "brc_fifo_chk": "FIFO checker",
}
CHECKER_FAIL = re.compile(r"%Error: \S*?(\w+_chk)\.sv:\d+: Assertion failed")
BENCH_ERROR = re.compile(r"^\[\d+ t=\d+\] ERROR (.*)$")
# messages of the testbench's own port checks, everything else comes from the test
WATCHDOG = re.compile(r"watchdog: ")
APB_CHECK = re.compile(r"(timed )?apb[ _]")
VERDICT_CHECK = re.compile(r"verdict |vrd_valid |model record |model shared verdict |flow \w+ dropped within "
                           r"|desc_ready |more than 32 |output not low in reset|\d+ descriptors or flush writes ")


def stopped_by(log):
    """Name the check that reported the first failure in a test log, or None."""
    if not log.exists():
        return None
    text = log.read_text(errors="replace")
    if "PASSED" in text and "FAILED" not in text:
        return None
    for line in text.splitlines():
        checker = CHECKER_FAIL.search(line)
        if checker:
            return CHECKERS.get(checker.group(1), checker.group(1))
        error = BENCH_ERROR.match(line)
        if error:
            message = error.group(1)
            if WATCHDOG.match(message):
                return "cycle watchdog"
            if APB_CHECK.match(message):
                return "scoreboard (APB)"
            if VERDICT_CHECK.match(message):
                return "scoreboard (verdict)"
            return "test check"
    return None


def report(args):
    results_file = args.build / RESULTS
    if not results_file.exists():
        print(f"no finished run in {args.build}", file=sys.stderr)
        return 1
    with results_file.open() as handle:
        records = list(csv.DictReader(handle, delimiter="\t"))
    rows = []
    unknown = 0
    for record in records:
        result = RESULT_TEXT.get(record["result"], record["result"])
        if record["waived"] == "yes":
            result += ", waived"
        stop = ""
        if record["result"] == "killed":
            stop = stopped_by(args.build / record["id"] / "run.log")
            if stop is None:
                print(f"{record['id']}: no failing check found in its log", file=sys.stderr)
                stop = "unknown"
                unknown += 1
        rows.append((record["id"], f"``{record['test']}``", result, stop))
    header = ("Row", "Test", "Result", "Stopped by")
    widths = [max(len(cell) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)
    return 1 if unknown else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("draw")
    one.add_argument("--table", type=pathlib.Path, required=True)
    one.add_argument("--count", type=int, default=30)
    one.add_argument("--seed", type=int, default=1)
    one.add_argument("--source", choices=["shake", "yes"], default="shake",
                     help="random stream for shuf: SHAKE-256 of the seed, or the repeated seed line of rows M01 to M50")
    one.add_argument("--files", nargs="+", help="draw only from these RTL files")
    one.add_argument("--list", action="store_true", help="print the pool and draw nothing")
    two = sub.add_parser("run")
    two.add_argument("--table", type=pathlib.Path, required=True)
    two.add_argument("--build", type=pathlib.Path, required=True)
    two.add_argument("--ci", action="store_true")
    two.add_argument("--only", nargs="*")
    two.add_argument("--jobs", type=int, default=2)
    two.add_argument("--parallel", type=int, default=3)
    three = sub.add_parser("anchor")
    three.add_argument("--table", type=pathlib.Path, required=True)
    four = sub.add_parser("report")
    four.add_argument("--build", type=pathlib.Path, required=True)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "anchor": anchor, "report": report}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
