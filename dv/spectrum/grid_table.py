#!/usr/bin/env python3
"""Merge the worst bin errors of several spectrum runs into one table"""

import argparse
import json
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("summaries", nargs="+", help="summary.json files written by check_results")
    args = parser.parse_args()

    worst_n, worst_r, worst_window = {}, {}, {}
    settled_n, settled_r = {}, {}
    wide, checked, errors = 0.0, 0, 0
    for path in args.summaries:
        with open(path) as handle:
            summary = json.load(handle)
        for table, merged in ((summary["worst_n"], worst_n), (summary["worst_r"], worst_r),
                              (summary["worst_window"], worst_window),
                              (summary.get("settled_n", {}), settled_n),
                              (summary.get("settled_r", {}), settled_r)):
            for key, value in table.items():
                merged[int(key)] = max(merged.get(int(key), 0.0), value)
        wide = max(wide, summary["wide"])
        checked += summary["checked"]
        errors += summary["errors"]
    print(f"grid_table: {len(args.summaries)} runs, {checked} bin results, {errors} errors")
    print("Block length  worst error (dB)  settled blocks only")
    for length in sorted(worst_n):
        print(f"{length:12d}  {worst_n[length]:16.3f}  {settled_n.get(length, float('nan')):19.3f}")
    print("Ratio  worst error (dB)  settled blocks only")
    for ratio in sorted(worst_r):
        print(f"{ratio:5d}  {worst_r[ratio]:16.3f}  {settled_r.get(ratio, float('nan')):19.3f}")
    print("Settled blocks start 1,024 samples or more after a ratio change.")
    for window in sorted(worst_window):
        print(f"window {'on' if window else 'off'}: worst {worst_window[window]:.3f} dB")
    print(f"wideband: worst {wide:.3f} dB")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
