#!/usr/bin/env python3
"""Run the test lists with coverage, merge the data and check it against the sign-off limits."""

import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
KINDS = ("line", "branch", "toggle")
GATED = ("line", "branch")
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
COVER_RE = re.compile(r"(\w+)\s*:\s*cover\s+property")


def run_lists(args):
    if args.data.exists():
        shutil.rmtree(args.data)
    args.data.mkdir(parents=True)
    runs, lines = [], []
    skipped = 0
    for path in args.lists:
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, epoch, seed = line.split()[:3]
            if any(name.startswith(prefix) for prefix in args.skip):
                skipped += 1
                continue
            tag = f"{name}_s{seed}_e{epoch}"
            runs.append(tag)
            lines.append(f"{line} +verilator+coverage+file+{args.data / (tag + '.dat')}")
    if skipped:
        print(f"coverage: {skipped} runs named {', '.join(p + '*' for p in args.skip)} left out")
    merged_list = args.data / "runs.txt"
    merged_list.write_text("\n".join(lines) + "\n")
    cmd = [sys.executable, str(ROOT / "scripts/run_tests.py"), "--list", str(merged_list),
           "--build", str(args.build), "--out", str(args.out), "--jobs", str(args.jobs)]
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    print(proc.stdout + proc.stderr, end="")
    passed = set(re.findall(r"^PASS\s+(\S+)", proc.stdout, re.M))
    errors = [] if proc.returncode == 0 else ["test runs failed"]
    for tag in runs:
        if tag in passed and not (args.data / f"{tag}.dat").exists():
            errors.append(f"{tag} passed but wrote no coverage data")
    return errors


def merge(data):
    files = sorted(data.glob("*.dat"))
    files = [f for f in files if f.name != "merged.dat"]
    if not files:
        raise SystemExit(f"coverage: no data files in {data}")
    merged = data / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files], cwd=ROOT, check=True)
    return merged, len(files)


def lines_of(span):
    out = set()
    for part in filter(None, (span or "").split(",")):
        lo, _, hi = part.partition("-")
        out.update(range(int(lo), int(hi or lo) + 1))
    return out


def read_points(merged):
    code = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for number, raw in enumerate(merged.read_text(encoding="latin-1").splitlines(), 1):
        match = POINT_RE.match(raw)
        if not match:
            if raw.startswith("#"):
                continue
            raise SystemExit(f"coverage: {merged}:{number}: unparsed line: {raw[:120]!r}")
        fields = dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01")[1:])
        kind = fields["page"].split("/")[0][2:]
        count = int(match.group(2))
        if kind == "user":
            hier = fields["h"].split(".", 1)[1]
            hier = hier.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
            covers[(fields["f"], fields["o"], hier)] += count
        elif kind in KINDS and fields["f"].startswith("rtl/"):
            key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""), fields["o"], fields.get("S", ""))
            code[key] += count
    return code, covers


def read_exclusions(path):
    rules, errors = [], []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 3)
        if len(fields) < 4 or fields[1] not in KINDS:
            errors.append(f"{path}:{number}: expected 'file kind where reason'")
            continue
        rules.append({"file": fields[0], "kind": fields[1], "where": fields[2], "reason": fields[3],
                      "at": f"{path.name}:{number}", "used": 0})
    return rules, errors


def excluded(rule, kind, fname, line, arm, source):
    if rule["kind"] != kind or rule["file"] != fname:
        return False
    where = rule["where"]
    if where.startswith("/") and where.endswith("/"):
        text = arm if kind == "toggle" else source.get((fname, line), "")
        return re.search(where[1:-1], text) is not None
    number, _, want_arm = where.partition(":")
    return int(number) == line and (not want_arm or want_arm == arm)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", type=pathlib.Path, nargs="*", default=[])
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build/cov")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build/cov/runs")
    parser.add_argument("--data", type=pathlib.Path, default=ROOT / "build/cov/data")
    parser.add_argument("--exclusions", type=pathlib.Path, default=ROOT / "dv/coverage/exclusions.txt")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--skip", nargs="*", default=[], help="leave out the runs of tests whose names start so")
    args = parser.parse_args()

    errors = run_lists(args) if args.lists else []
    merged, nfiles = merge(args.data)
    code, covers = read_points(merged)
    rules, rule_errors = read_exclusions(args.exclusions)
    errors += rule_errors

    # source text, for pattern exclusions
    source = {}
    for fname in {key[1] for key in code}:
        for number, text in enumerate((ROOT / fname).read_text().splitlines(), 1):
            source[(fname, number)] = text

    # a source line counts once, hit when any line or branch point naming it was hit
    items = collections.defaultdict(int)
    for (kind, fname, line, column, arm, span), count in code.items():
        if kind == "branch":
            items[("branch", fname, line, f"{column}:{arm}", arm)] += count
        elif kind == "toggle":
            items[("toggle", fname, line, arm, arm)] += count
        if kind in ("line", "branch"):
            for number in lines_of(span):
                key = ("line", fname, number, "", "")
                items[key] = max(items[key], count)

    table = collections.defaultdict(lambda: [0, 0, 0])
    for (kind, fname, line, ident, arm), count in sorted(items.items()):
        rule = next((r for r in rules if excluded(r, kind, fname, line, arm, source)), None)
        if rule:
            rule["used"] += 1
            table[(fname, kind)][2] += 1
            if count:
                errors.append(f"{rule['at']}: excluded {kind} {fname}:{line} {ident} was hit {count} times")
            continue
        table[(fname, kind)][0] += 1
        table[(fname, kind)][1] += bool(count)
        if not count and kind in GATED:
            print(f"missed {kind:6} {fname}:{line} {ident}".rstrip())
    errors += [f"{r['at']}: exclusion matches nothing" for r in rules if not r["used"]]

    print(f"\ncoverage of {nfiles} runs, excluded points in brackets")
    print(f"{'file':34} {'lines':>16} {'branches':>16} {'toggles':>18}")
    totals = {kind: [0, 0, 0] for kind in KINDS}
    rtl_files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.v"))
    for fname in rtl_files:
        cells = []
        for kind in KINDS:
            total, hit, skip = table.get((fname, kind), [0, 0, 0])
            for i, value in enumerate((total, hit, skip)):
                totals[kind][i] += value
            cell = f"{100.0 * hit / total:5.1f}% {hit}/{total}" if total else "-"
            cells.append(cell + (f" [{skip}]" if skip else ""))
        print(f"{fname:34} {cells[0]:>16} {cells[1]:>16} {cells[2]:>18}")
    for kind in KINDS:
        total, hit, skip = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        gate = f"limit {args.min:.0f}%" if kind in GATED else "reported only"
        print(f"total {kind:7} {percent:6.2f}% {hit}/{total}, {skip} excluded, {gate}")
        if kind in GATED and percent < args.min:
            errors.append(f"{kind} coverage {percent:.2f}% under {args.min:.0f}%")

    # every declared cover property, in every instance
    print("\ncover points")
    sources = sorted((ROOT / "dv/checkers").glob("*.sv")) + sorted((ROOT / "dv/coverage").glob("*.sv"))
    for path in sources:
        fname = str(path.relative_to(ROOT))
        for label in COVER_RE.findall(path.read_text()):
            found = {h: n for (f, o, h), n in covers.items() if f == fname and o == label}
            if not found:
                print(f"MISSING {fname} {label}: not in the coverage data")
                errors.append(f"cover point {label} not built")
            for hier, count in sorted(found.items()):
                print(f"{'hit   ' if count else 'MISSED'} {count:>10} {hier}")
                if not count:
                    errors.append(f"cover point {hier} missed")

    for error in errors:
        print(f"ERROR {error}")
    print("coverage " + ("FAILED" if errors else "PASSED"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
