#!/usr/bin/env python3
"""Run the simulation test lists and print one summary line."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TB_TOP = "brc_afd_tb"
PASS_RE = re.compile(r"^TEST (\S+) PASSED", re.M)
FAIL_RE = re.compile(r"^TEST (\S+) FAILED(.*)$", re.M)
# a known failure is excused only when every error of the run is a miss of its own listed target
ERROR_RE = re.compile(r"^\[\d+ t=\d+\] ERROR (.*)$", re.M)
ERROR_COUNT_RE = re.compile(r"^SUMMARY .* errors (\d+)$", re.M)
# targets a known failure can name, each with its error and the figure checked against the bound
TARGETS = {"share": re.compile(r"a flow is ([0-9.]+)% from its weighted share, above 5%")}
END_RE = re.compile(r"brc_afd_tb_pkg\.sv:\d+: (Assertion failed in \S+report_and_finish: test failed|Verilog \$stop)$")


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        where = f"{path}:{number}"
        fields = line.split(None, 4)
        if len(fields) < 5:
            sys.exit(f"{where}: a known failure needs a test, a seed, a target, a bound and a reason")
        name, seed, target, bound, reason = fields
        if not seed.isdigit():
            sys.exit(f"{where}: seed {seed} is not a number")
        if target not in TARGETS:
            sys.exit(f"{where}: target {target} cannot be excused, only {', '.join(TARGETS)}")
        if not re.fullmatch(r"\d+\.\d\d%", bound):
            sys.exit(f"{where}: bound {bound} is not a percentage with two decimals")
        if (name, int(seed)) in known:
            sys.exit(f"{where}: {name} seed {seed} is listed twice")
        known[(name, int(seed))] = {"target": target, "bound": float(bound[:-1]), "reason": reason}
    return known


def parse_list(path):
    runs = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        name, epoch, seed = fields[0], fields[1], fields[2]
        runs.append((name, int(epoch), int(seed), fields[3:]))
    return runs


def run_top(build, out, run, timeout):
    name, epoch, seed, extra = run
    tag = f"{name}_s{seed}_e{epoch}"
    log = out / f"{tag}.log"
    binary = build / f"e{epoch}" / f"V{TB_TOP}"
    cmd = [str(binary), f"+TEST={name}", f"+SEED={seed}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", f"+LOGDIR={out}"] + extra
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        text = proc.stdout + proc.stderr
        code = proc.returncode
    except subprocess.TimeoutExpired as err:
        text = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(text)
    passed = code == 0 and PASS_RE.search(text) and not FAIL_RE.search(text)
    failure = FAIL_RE.search(text)
    reason = failure.group(2).strip(" :") if failure else f"exit code {code}"
    return name, seed, tag, bool(passed), reason, log


def excused(log, entry):
    text = log.read_text()
    count = ERROR_COUNT_RE.search(text)
    errors = ERROR_RE.findall(text)
    if not count or not errors or int(count.group(1)) != len(errors):
        return False
    for error in errors:
        miss = TARGETS[entry["target"]].fullmatch(error)
        if not miss or float(miss.group(1)) > entry["bound"]:
            return False
    tool_lines = [line for line in text.splitlines() if re.match(r"^\[?\d*\]? ?%(Error|Fatal|Warning)", line)]
    return all(END_RE.search(line) for line in tool_lines)


def run_unit(flist, build, timeout):
    name = flist.parent.name
    top = flist.stem
    mdir = build / name
    mdir.mkdir(parents=True, exist_ok=True)
    log = mdir / "run.log"
    if not flist.is_file():
        log.write_text(f"no file list {flist}\n")
        return name, None, name, False, "file list missing", log
    vcmd = ["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal", "-Wno-UNUSEDPARAM",
            "--x-initial", "unique", "--x-assign", "unique", "-Irtl/include", "--top-module", top,
            "-Mdir", str(mdir), "-f", str(flist), "-o", top, "-j", "4", "-CFLAGS", "-O1"]
    proc = subprocess.run(vcmd, cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0:
        log.write_text(proc.stdout + proc.stderr)
        return name, None, name, False, "build failed", log
    try:
        proc = subprocess.run([str(mdir / top), "+verilator+rand+reset+2"], cwd=ROOT,
                              capture_output=True, text=True, timeout=timeout)
        text, code = proc.stdout + proc.stderr, proc.returncode
    except subprocess.TimeoutExpired:
        text, code = f"wall-clock time-out after {timeout} s\n", -1
    log.write_text(text)
    passed = code == 0 and re.search(r"PASSED", text) and not re.search(r"FAILED", text)
    return name, None, name, bool(passed), f"exit code {code}", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", type=pathlib.Path, nargs="*")
    parser.add_argument("--unit", type=pathlib.Path, nargs="*")
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path)
    parser.add_argument("--known", type=pathlib.Path, default=ROOT / "dv/tests/known_failures.txt")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    known = read_known(args.known)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.list:
            args.out.mkdir(parents=True, exist_ok=True)

            # fairness.py would read results left from an earlier run as this run's
            for stale in [*args.out.glob("exp_*.json"), *args.out.glob("exp_*.csv")]:
                stale.unlink()

            runs = [r for path in args.list for r in parse_list(path) if not args.only or r[0] in args.only]
            futures = [pool.submit(run_top, args.build, args.out, r, args.timeout) for r in runs]
        else:
            futures = [pool.submit(run_unit, f, args.build, args.timeout) for f in args.unit]
        for future in futures:
            results.append(future.result())

    passed = failed = expected = 0
    for name, seed, tag, ok, reason, log in results:
        entry = known.get((name, seed))
        if ok and entry:
            failed += 1
            print(f"FAIL  {tag}: passes, but is listed as a known failure; remove its line from {args.known}")
        elif ok:
            passed += 1
            print(f"PASS  {tag}")
        elif entry and excused(log, entry):
            expected += 1
            print(f"KNOWN {tag}: {reason} [known issue: {entry['reason']}] log {log}")
        else:
            failed += 1
            note = ""
            if entry:
                note = (f" (listed as a known failure of its {entry['target']} target up to {entry['bound']:.2f}%,"
                        " but it logs another error or a larger miss)")
            print(f"FAIL  {tag}: {reason}{note} log {log}")
    if expected:
        print(f"{expected} known failures, listed in the known issues of the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
