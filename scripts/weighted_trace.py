#!/usr/bin/env python3
"""Figures of the weighted experiments from their per-window traces (+TRACE=file)."""

import argparse
import csv
import pathlib
import sys

import numpy as np

LINK = 3125.0 / 48.0


def load(path):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    if not rows:
        raise ValueError(f"{path}: empty trace")
    names = list(dict.fromkeys(row["flow"] for row in rows))
    windows = len(rows) // len(names)
    table = {}
    for key in rows[0]:
        if key == "flow":
            continue
        values = np.array([float(row[key]) for row in rows[:windows * len(names)]])
        table[key] = values.reshape(windows, len(names))
    return names, table


def batch_spread(series, batches=10):
    """Standard deviation of the mean of the series, from the means of equal batches of it."""
    means = np.array([part.mean() for part in np.array_split(series, batches)])
    return float(means.std(ddof=1) / np.sqrt(batches))


def held_after_cut(cuts, r_only):
    """For every window with a loss event, the following windows that still have drops on R alone."""
    runs = []
    w = 0
    while w < cuts.size:
        if cuts[w] > 0:
            n = 0
            while w + 1 + n < cuts.size and r_only[w + 1 + n] > 0:
                n += 1
            runs.append(n)
        w += 1
    return runs


def summary(path, first, last):
    names, t = load(path)
    last = min(last, t["window"].shape[0])
    sel = slice(first - 1, last)
    length = t["length"][sel]
    weight = t["weight"][sel]
    share = LINK * length * weight / weight.sum(axis=1, keepdims=True)
    window_share = LINK * 16384.0 / weight.sum(axis=1)

    lines = [f"{path.name}: windows {first}..{last}"]
    below = t["below_qmin"][sel, 0]
    ratio = t["ar"][sel, 0] / window_share
    lines.append(f"  average below QMIN {below.mean():.3f} of the time, in {int((below > 0).sum())} windows, "
                 f"lowest average {t['avg_min'][sel, 0].min() / t['qmin'][0, 0]:.3f} QMIN; "
                 f"above QMAX {t['above_qmax'][sel, 0].mean():.3f}")
    lines.append(f"  AR over the weight-1 share: median {np.median(ratio):.2f}, max {ratio.max():.2f}, "
                 f"above 1.05 in {int((ratio > 1.05).sum())} windows")

    adm = t["adm_bytes"][sel] / share
    count = t["c"][sel] / (t["allot"][sel] * length / 16384.0)
    drops = t["drp_pkts"][sel].sum(axis=0)
    r_only = t["r_only_drops"][sel].sum(axis=0)
    expect = (t["adm_pkts"][sel] - t["admit_expect"][sel]).sum(axis=0)
    sd_expect = np.sqrt(t["admit_var"][sel].sum(axis=0))
    for i, name in enumerate(names):
        cuts = t["cuts"][sel, i]
        held = held_after_cut(cuts, t["r_only_drops"][sel, i])
        peaks = count[:, i][cuts > 0]
        cwnd = t["cwnd"][sel, i]
        total = adm[:, i].mean()
        lines.append(
            f"  {name}: admitted/share {total:.3f}, per window sd {adm[:, i].std():.3f}, "
            f"batch sd of the mean {batch_spread(adm[:, i]):.4f}; "
            f"loss events {int(cuts.sum())} (max {int(cuts.max())} in a window); "
            f"drops {int(drops[i])}, on R alone {int(r_only[i])}; "
            f"windows dropped on R after a loss event {np.mean(held) if held else 0:.2f} (max {max(held, default=0)}); "
            f"C/allotment in loss windows {peaks.mean() if peaks.size else 0:.2f} (max {peaks.max() if peaks.size else 0:.2f}); "
            f"admits minus expectation {expect[i]:+.0f} packets ({expect[i] / sd_expect[i] if sd_expect[i] else 0:+.1f} sd); "
            f"mean window {cwnd.mean():.0f} bytes")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("traces", nargs="+", type=pathlib.Path)
    parser.add_argument("--first", type=int, default=1, help="first window, counted from 1")
    parser.add_argument("--last", type=int, default=1 << 30)
    args = parser.parse_args()
    status = 0
    for path in args.traces:
        try:
            print("\n".join(summary(path, args.first, args.last)))
        except (OSError, ValueError, KeyError) as err:
            print(f"{path}: cannot read: {err}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
