#!/usr/bin/env python3
"""Jain index and efficiency of the experiments, as defined in section 3.2 of "A Buffer Management
Mechanism for Achieving Approximately Fair Bandwidth Allocation in High-Speed Networks"."""

import argparse
import json
import pathlib
import sys

import numpy as np

from run_tests import read_known

JAIN_MIN = 0.97
EFFICIENCY_MIN = 0.95
WEIGHTED_TOLERANCE = 0.05
COMMIT_WINDOWS = 8
# figures written by the testbench must agree with the recomputed ones within this
FIGURE_TOLERANCE = 1e-6
# experiments of make test; make experiments names its own with --expect
EXPERIMENTS = ("exp_sixteen", "exp_unresponsive", "exp_weighted", "exp_weighted_line", "exp_commit",
               "exp_weighted_aimd", "exp_weighted_aimd_commit", "exp_weighted_halving")
WEIGHTED = ("exp_weighted", "exp_weighted_line", "exp_weighted_aimd", "exp_weighted_halving", "exp_weighted_paper",
            "exp_weighted_halving_commit")
BATCHES = 10
KNOWN_FAILURES = pathlib.Path(__file__).resolve().parent.parent / "dv/tests/known_failures.txt"
# figure of each target that a known failure can name, in percent against its bound
TARGET_FIGURES = {"share": "deviation"}


def maxmin(demand, weight, capacity):
    """Weighted max-min fair shares; a demand of zero is unlimited."""
    demand = np.asarray(demand, dtype=float)
    weight = np.asarray(weight, dtype=float)
    share = np.zeros_like(demand)
    open_ = np.ones(demand.size, dtype=bool)
    left = capacity
    while open_.any():
        level = left / weight[open_].sum()
        capped = open_ & (demand > 0) & (demand <= level * weight)
        if not capped.any():
            share[open_] = level * weight[open_]
            break
        share[capped] = demand[capped]
        left -= demand[capped].sum()
        open_ &= ~capped
    return share


def jain(x, z):
    r = np.asarray(x) / np.asarray(z)
    return float(r.sum() ** 2 / (r.size * (r * r).sum()))


def load(json_path):
    setup = json.loads(json_path.read_text())
    flows = setup["flows"]
    index = {(f["sig"].lower(), int(f["class"])): i for i, f in enumerate(flows)}
    csv_path = json_path.with_suffix(".csv")
    rows = np.loadtxt(csv_path, delimiter=",", skiprows=1, dtype=str, ndmin=2)
    if rows.shape[0] == 0:
        raise ValueError(f"{csv_path}: no verdicts")
    cycle = rows[:, 0].astype(np.int64)
    flow = np.array([index.get((s.lower(), int(c)), -1) for s, c in zip(rows[:, 1], rows[:, 2])])
    length = rows[:, 3].astype(np.int64)
    admit = rows[:, 4].astype(np.int64) == 1
    if (flow < 0).any():
        raise ValueError(f"{csv_path}: {int((flow < 0).sum())} verdicts of unknown flows")
    if np.any(np.diff(cycle) < 0):
        raise ValueError(f"{csv_path}: verdicts out of order")
    return setup, cycle, flow, length, admit


# Throughput is the departure of admitted bytes from a FIFO drained at the link rate, rebuilt from the
# verdicts alone.
def departures(cycle, length, admit, link):
    keep = admit & (length > 0)
    arrive = cycle[keep].astype(float)
    service = length[keep] / link
    done = np.cumsum(service)
    # Lindley recursion end_k = max(arrive_k, end_k-1) + service_k in closed form
    end = done + np.maximum.accumulate(arrive - (done - service))
    return keep, end - service, end


def interval_rates(setup, cycle, flow, length, admit, intervals):
    link = float(setup["link"])
    keep, start, end = departures(cycle, length, admit, link)
    who = flow[keep]
    n = len(setup["flows"])
    rates = []
    for a, b in intervals:
        overlap = np.clip(np.minimum(end, b) - np.maximum(start, a), 0.0, None) * link
        rates.append(np.bincount(who, weights=overlap, minlength=n) / (b - a))
    return np.array(rates)


def window_rates(setup, cycle, flow, length, admit):
    return interval_rates(setup, cycle, flow, length, admit, setup["windows"])


def deviation(x, z):
    return float(np.max(np.abs(x / z - 1.0)))


def batch_spread(setup, verdicts, first, last, z):
    """Standard deviation of the lightest flow's mean throughput over its share, from equal batches of the span."""
    begin = float(setup["windows"][first][0])
    step = (float(setup["windows"][last][1]) - begin) / BATCHES
    edges = [(begin + b * step, begin + (b + 1) * step) for b in range(BATCHES)]
    k = int(np.argmin([f["weight"] for f in setup["flows"]]))
    ratio = interval_rates(setup, *verdicts, edges)[:, k] / z[k]
    return float(np.sqrt(ratio.var(ddof=1) / BATCHES))


def span_rate(setup, rates, first, last):
    lengths = np.array([b - a for a, b in setup["windows"]], dtype=float)[first:last + 1]
    return (rates[first:last + 1] * lengths[:, None]).sum(axis=0) / lengths.sum()


def ideal(setup, after_commit):
    key = "weight_after" if after_commit else "weight"
    flows = setup["flows"]
    return maxmin([f["demand"] for f in flows], [f[key] for f in flows], float(setup["link"]))


def recovery(setup, rates, commit):
    """First window after the commit from which every window's fairness index is at target."""
    per_window = [jain(rates[w], ideal(setup, True)) for w in range(commit, len(setup["windows"]))]
    back = None
    for n, value in enumerate(per_window, start=1):
        if value < JAIN_MIN:
            back = None
        elif back is None:
            back = n
    return back, per_window


def evaluate(json_path):
    setup, cycle, flow, length, admit = load(json_path)
    rates = window_rates(setup, cycle, flow, length, admit)
    link = float(setup["link"])
    test = setup["test"]
    nwin = len(setup["windows"])
    commit = int(setup.get("commit_window", -1))
    first, last = nwin - int(setup["measured"]), nwin - 1
    if "span" in setup:
        first, last = setup["span"]
    x = span_rate(setup, rates, first, last)
    z = ideal(setup, commit >= 0 and first >= commit)
    fi = jain(x, z)
    eff = float(x.sum() / link)
    result = {"test": test, "seed": setup["seed"], "windows": f"{first + 1}..{last + 1}", "jain": fi,
              "efficiency": eff, "note": "", "missed": [], "target": "reported only",
              "figures": {"jain": fi, "efficiency": eff}}

    if test == "exp_sixteen":
        result["target"] = f"jain >= {JAIN_MIN}, efficiency >= {EFFICIENCY_MIN}"
        if fi < JAIN_MIN:
            result["missed"].append("jain")
        if eff < EFFICIENCY_MIN:
            result["missed"].append("efficiency")
    elif test == "exp_unresponsive":
        cbr = [i for i, f in enumerate(setup["flows"]) if f["kind"] == "cbr"]
        result["note"] = "unresponsive share " + ", ".join(f"{x[i] / z[i]:.3f}" for i in cbr)
    elif test in WEIGHTED:
        worst = deviation(x, z)
        result["figures"]["deviation"] = worst
        result["target"] = f"every flow within {WEIGHTED_TOLERANCE:.0%} of its weighted share"
        result["note"] = f"largest deviation {worst:.4f}"
        if "span" in setup:
            a, b = setup["beside"]
            beside = deviation(span_rate(setup, rates, a, b), z)
            spread = batch_spread(setup, (cycle, flow, length, admit), first, last, z)
            result["figures"]["deviation_beside"] = beside
            result["figures"]["batch_sd"] = spread
            result["note"] += f", windows {a + 1}..{b + 1} {beside:.4f}, batch sd {spread:.4f}"
        if worst > WEIGHTED_TOLERANCE:
            result["missed"].append("share")
        # loss events come from the sources, not the verdicts, so the testbench's count is taken as logged
        needed = int(setup.get("needed_losses", 0))
        losses = int(setup.get("figures", {}).get("losses", -1))
        if needed and losses < needed:
            result["missed"].append("undecided")
            result["note"] += f"; cannot decide, {losses} loss events of the heaviest flow in the span, {needed} needed"
    elif test == "exp_weighted_aimd_commit":
        worst = float(np.max(np.abs(x / z - 1.0)))
        back, per_window = recovery(setup, rates, commit)
        result["figures"]["deviation"] = worst
        result["figures"]["back"] = float(back) if back else -1.0
        result["target"] = (f"jain >= {JAIN_MIN} per window from window {COMMIT_WINDOWS} after the commit, "
                            f"every flow within {WEIGHTED_TOLERANCE:.0%} of its new share")
        result["note"] = (f"largest deviation {worst:.4f}, " + ("back from window " + str(back) if back else "not back")
                          + ", per window " + " ".join(f"{v:.3f}" for v in per_window))
        if back is None or back > COMMIT_WINDOWS:
            result["missed"].append("recovery")
        if worst > WEIGHTED_TOLERANCE:
            result["missed"].append("share")
    elif test == "exp_commit":
        back, per_window = recovery(setup, rates, commit)
        result["figures"] = {"back": float(back) if back else -1.0}
        result["windows"] = f"{commit + 1}..{nwin}"
        first = commit
        x = span_rate(setup, rates, first, nwin - 1)
        result["jain"] = jain(x, z)
        result["efficiency"] = float(x.sum() / link)
        result["target"] = f"jain >= {JAIN_MIN} per window from window {COMMIT_WINDOWS} after the commit"
        result["note"] = ("back from window " + str(back) if back else "not back") + ", per window " + \
            " ".join(f"{v:.3f}" for v in per_window)
        if back is None or back > COMMIT_WINDOWS:
            result["missed"].append("recovery")
    else:
        raise ValueError(f"{json_path}: unknown experiment {test}")

    result["ok"] = not result["missed"]
    result["flows"] = [(f["name"], x[i], z[i]) for i, f in enumerate(setup["flows"])]
    # every recomputed figure must also have been written by the testbench
    logged = setup.get("figures", {})
    result["mismatch"] = []
    for key, value in result["figures"].items():
        if key not in logged:
            result["mismatch"].append(f"{key} {value:.6f} here, not written by the testbench")
        elif abs(logged[key] - value) > FIGURE_TOLERANCE:
            result["mismatch"].append(f"{key} {logged[key]:.6f} in the testbench, {value:.6f} here")
    return result


def excused(result, entry):
    figure = result["figures"][TARGET_FIGURES[entry["target"]]]
    # compared as the testbench prints it, with two decimals
    return float(f"{figure * 100:.2f}") <= entry["bound"]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("paths", nargs="+", type=pathlib.Path,
                        help="experiment setup files (.json) or folders holding them")
    parser.add_argument("--flows", action="store_true", help="print the throughput of every flow")
    parser.add_argument("--known", type=pathlib.Path, default=KNOWN_FAILURES,
                        help="known failures, one run, target, bound and reason per line")
    parser.add_argument("--expect", nargs="+", default=EXPERIMENTS,
                        help="experiments whose results every folder must hold")
    args = parser.parse_args()
    known = read_known(args.known)

    files = []
    failed = 0
    for path in args.paths:
        if not path.is_dir():
            files.append(path)
            continue
        found = sorted(path.glob("exp_*.json"))
        for name in args.expect:
            if not any(f.name.startswith(name + "_s") for f in found):
                print(f"{path}: no result of {name}")
                failed += 1
        files += found
    if not files:
        print("fairness: no experiment results found")
        return 1

    passed = expected = 0
    print(f"{'test':<24} {'seed':>4} {'windows':>8} {'jain':>7} {'effic.':>7}  result  target / note")
    for path in files:
        try:
            r = evaluate(path)
        except (OSError, ValueError, KeyError) as err:
            print(f"{path.name}: cannot evaluate: {err}")
            failed += 1
            continue
        verdict = "pass" if r["ok"] else "MISS"
        if r["target"] == "reported only":
            verdict = "report"
        # a known failure excuses only its own target up to its bound, never an undecided run or a
        # disagreement with the testbench
        entry = known.get((r["test"], int(r["seed"])))
        if r["mismatch"]:
            verdict = "DIFF"
            failed += 1
        elif r["ok"] and entry:
            verdict = "LISTED"
            failed += 1
        elif r["ok"]:
            passed += 1
        elif entry and r["missed"] == [entry["target"]] and excused(r, entry):
            verdict = "KNOWN"
            expected += 1
        else:
            failed += 1
        print(f"{r['test']:<24} {r['seed']:>4} {r['windows']:>8} {r['jain']:7.4f} {r['efficiency']:7.4f}  "
              f"{verdict:<6}  {r['target']}" + (f"; {r['note']}" if r["note"] else ""))
        for text in r["mismatch"]:
            print(f"    {text}")
        if verdict == "LISTED":
            print(f"    meets its target, but is listed as a known failure; remove its line from {args.known}")
        elif entry and verdict == "MISS":
            target = entry["target"]
            figure = r["figures"][TARGET_FIGURES[target]]
            print(f"    not excused, because its line covers only a {target} miss up to {entry['bound']:.2f}% "
                  f"and the run misses {', '.join(r['missed'])}, with a {target} figure of {figure * 100:.2f}%")
        if args.flows:
            for name, xi, zi in r["flows"]:
                print(f"    {name:<8} {xi:9.3f} {zi:9.3f} {xi / zi:7.4f}")
    if expected:
        print(f"{expected} known failures, listed in the known issues of the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
