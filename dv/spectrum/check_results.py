#!/usr/bin/env python3
"""Check the bin and wideband results of a spectrum run against NumPy"""

import argparse
import json
import math
import os
import sys
from collections import defaultdict
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from spectrum_ref import (LSB_DB, TOLERANCE_DB, reference_power,  # noqa: E402
                          reference_word, wide_reference_word)

PASSBAND = (0.01, 0.40)
FLOOR_MARGIN_DB = 20.0
LOBE_DB = 10.0
FAULT_MARGIN = 1024


SETTLED_SAMPLES = 1024


def input_lag(ratio):
    # Cycles from the last input cycle of a group of R to its decimated sample. The
    # decimator's delay of 7.5 R + 23.5 cycles falls on the middle of the group, so the
    # group ends (R - 1) / 2 cycles later, 7 R + 24 cycles before the sample.
    return 7 * ratio + 24


def tone_word(amplitude):
    # Word of a passband tone of this amplitude in codes, window compensated
    return 256.0 * math.log2((32.0 * amplitude) ** 2 / 4.0)


class Run:
    def __init__(self, path):
        self.segments = []
        self.blocks = []
        self.faults = []
        self.restarts = [0]
        self.notes = []
        current = None
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                key = words[0]
                if key == "segment":
                    self.segments.append((int(words[2]), int(words[1])))
                elif key == "block":
                    current = {"seq": int(words[1]), "end": int(words[2]),
                               "segment": int(words[3]), "ratio": int(words[4]),
                               "block_log": int(words[5]), "window": int(words[6]),
                               "tag": int(words[7]), "step": int(words[8]),
                               "res": {}, "wide": {}}
                    self.blocks.append(current)
                elif key == "res":
                    site, index = int(words[1]), int(words[2])
                    current["res"][(site, index)] = tuple(int(w) for w in words[3:7])
                elif key == "wide":
                    current["wide"][int(words[1])] = tuple(int(w) for w in words[2:5])
                elif key == "restart":
                    self.restarts.append(int(words[1]))
                elif key == "fault":
                    self.faults.append(tuple(int(w) for w in words[1:4]))
                elif key == "note":
                    self.notes.append(" ".join(words[1:]))


class Tables:
    def __init__(self, folder):
        self.folder = folder
        self.cache = {}

    def site(self, ratio, site):
        key = (ratio, site)
        if key not in self.cache:
            data = np.load(os.path.join(self.folder, f"R{ratio}", f"site{site}.npz"))
            self.cache[key] = (data["codes"].astype(np.float64), data["signal"])
        return self.cache[key]

    def block(self, ratio, site, phase, count):
        codes, signal = self.site(ratio, site)
        index = (phase + np.arange(count)) % codes.size
        return codes[index], signal[index]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--summary", default=None, help="write the worst errors as JSON")
    args = parser.parse_args()

    with open(os.path.join(args.vectors, "meta.json")) as handle:
        meta = json.load(handle)
    run = Run(args.results)
    tables = Tables(args.vectors)
    sites, bins = meta["sites"], meta["bins"]
    plans = [entry["steps"] for entry in meta["ratios"]]
    tones = {int(site): [(Fraction(t["frequency"]), t["amplitude"]) for t in parts]
             for site, parts in meta["tones"].items()}
    quiet = {int(site): value for site, value in meta["quiet"].items()}
    wide_check = {int(site): value for site, value in meta["wide_check"].items()}
    errors = []
    worst_n = defaultdict(float)
    worst_r = defaultdict(float)
    worst_w = defaultdict(float)
    settled_n = defaultdict(float)
    settled_r = defaultdict(float)
    wide_worst = 0.0
    checked = 0
    quiet_checked = 0
    print(f"check_results: {len(run.blocks)} blocks, {sites} sites x {bins} bins", flush=True)
    if not run.blocks:
        errors.append("no block results in the run")
    if not run.segments:
        errors.append("no input segment in the run")

    first_start = run.segments[0][0] if run.segments else 0
    first_ratio = run.segments[0][1] if run.segments else 4
    settled_from = first_start + meta["settle"] * first_ratio
    previous = None
    block_worst = {}
    for block in run.blocks:
        ratio, block_log, window = block["ratio"], block["block_log"], block["window"]
        length = 1 << block_log
        count = length * ratio
        first = block["end"] - count + 1
        label = f"block {block['seq']} (tag {block['tag']}, R {ratio}, N {length}, window {window})"

        # Validity: first block after reset or after a ratio change, and faults
        expect_valid = previous is not None and not (
            block["tag"] != previous["tag"] and ratio != previous["ratio"])
        fault_sites = {}
        for site, start, stop in run.faults:
            if first - FAULT_MARGIN <= start <= block["end"] + FAULT_MARGIN or \
                    first - FAULT_MARGIN <= stop <= block["end"] + FAULT_MARGIN or \
                    (start <= first and stop >= block["end"]):
                inside = start <= block["end"] and stop >= first
                fault_sites[site] = "invalid" if inside and start >= first and stop <= block["end"] else "either"
        previous = block

        # The reference takes the input cycles that reached the block's samples, so that lines
        # within one window width of each other keep the relative phases the bins saw
        source_first = first - input_lag(ratio)
        segment = [s for s in run.segments if s[0] <= block["end"]][-1:]
        if segment and (segment[0][0] > source_first or segment[0][1] != ratio):
            segment = []
        if block["step"] < 0:
            # Settings from reset: only the valid bits are known
            for site in range(sites):
                wide = block["wide"].get(site)
                if wide is None or wide[1] != 0:
                    errors.append(f"{label}: site {site} wideband valid bit set in the first block")
                for index in range(bins):
                    result = block["res"].get((site, index))
                    if result is None or result[2] != 0:
                        errors.append(f"{label}: site {site} bin {index} OK set in the first block")
            continue
        if block["segment"] >= len(plans) or block["step"] >= len(plans[block["segment"]]):
            errors.append(f"{label}: no plan for this segment and step")
            continue
        plan = plans[block["segment"]][block["step"]]
        measure = expect_valid and bool(segment) and first >= settled_from
        for site in range(sites):
            wide = block["wide"].get(site)
            fault = fault_sites.get(site)
            site_valid = expect_valid and fault != "invalid"
            if wide is None:
                errors.append(f"{label}: no wideband result for site {site}")
            elif fault != "either" and wide[1] != int(site_valid):
                errors.append(f"{label}: site {site} wideband valid bit {wide[1]}, expected {int(site_valid)}")
            elif wide[2] != block["tag"]:
                errors.append(f"{label}: site {site} wideband tag {wide[2]}, expected {block['tag']}")
            words = plan["words"][str(site)]
            results = [block["res"].get((site, index)) for index in range(bins)]
            for index, result in enumerate(results):
                if result is None:
                    errors.append(f"{label}: no result for site {site} bin {index}")
                    continue
                word, power, ok, tag = result
                if word != words[index]:
                    errors.append(f"{label}: site {site} bin {index} word {word}, planned {words[index]}")
                if tag != block["tag"]:
                    errors.append(f"{label}: site {site} bin {index} tag {tag}, expected {block['tag']}")
                want_ok = int(site_valid and [site, index] not in plan["disabled"])
                if fault != "either" and ok != want_ok:
                    errors.append(f"{label}: site {site} bin {index} OK {ok}, expected {want_ok}")
            if not measure or fault is not None or wide is None:
                continue

            # Reference powers of the block on the same codes
            phase = source_first - segment[-1][0]
            codes, signal = tables.block(ratio, site, phase, count)
            present = [r for r in results if r is not None]
            word_list = [r[0] for r in present]
            refs = reference_power(codes, ratio, length, window, word_list)

            # Floor: the codes less their tones, plus the supply level's leakage, which
            # is the same transform of the block mean
            floors = reference_power(codes - signal, ratio, length, window, word_list)
            floors += reference_power(np.full(count, codes.mean()), ratio, length, window,
                                      word_list, remove_mean=False)
            for result, ref, floor in zip(present, refs, floors):
                word, power, ok, tag = result
                expected = reference_word(ref, length, window)
                frequency = word / float(1 << 24)
                near = [a for f, a in tones.get(site, [])
                        if PASSBAND[0] <= f <= PASSBAND[1] and f * length >= 1
                        and abs(float(f) - frequency) * length <= 0.5]
                if site in quiet:
                    amplitude, margin = quiet[site]
                    limit = tone_word(amplitude) - margin / LSB_DB
                    quiet_checked += 1
                    if power > limit:
                        errors.append(f"{label}: site {site} word {word} read {power * LSB_DB:.2f} dB, "
                                      f"above the limit {limit * LSB_DB:.2f} dB")
                if not near or ref <= 0.0:
                    continue
                if floor > 0.0 and 10.0 * math.log10(ref / floor) < FLOOR_MARGIN_DB:
                    continue
                if expected < tone_word(max(near)) - LOBE_DB / LSB_DB:
                    continue
                error_db = (power - expected) * LSB_DB
                checked += 1
                block_worst[block["seq"]] = max(block_worst.get(block["seq"], 0.0), abs(error_db))
                worst_n[length] = max(worst_n[length], abs(error_db))
                worst_r[ratio] = max(worst_r[ratio], abs(error_db))
                worst_w[window] = max(worst_w[window], abs(error_db))
                restart = max(r for r in run.restarts if r <= first) if first >= 0 else 0
                if first - restart >= SETTLED_SAMPLES * ratio:
                    settled_n[length] = max(settled_n[length], abs(error_db))
                    settled_r[ratio] = max(settled_r[ratio], abs(error_db))
                if abs(error_db) > TOLERANCE_DB:
                    errors.append(f"{label}: site {site} word {word} ({frequency:.6f}) read {power}, "
                                  f"reference {expected:.1f}, error {error_db:+.3f} dB")

            # Wideband word against the input's power below the output Nyquist rate
            if wide_check.get(site, False):
                wide_ref = wide_reference_word(codes, ratio, length)
                wide_error = (wide[0] - wide_ref) * LSB_DB
                wide_worst = max(wide_worst, abs(wide_error))
                if abs(wide_error) > TOLERANCE_DB:
                    errors.append(f"{label}: site {site} wideband read {wide[0]}, reference "
                                  f"{wide_ref:.1f}, error {wide_error:+.3f} dB")

    # Last block before each apply and first block after it, by kind of change
    changes = {}
    for old, new in zip(run.blocks, run.blocks[1:]):
        if old["tag"] == new["tag"] or old["step"] < 0 or new["step"] < 0:
            continue
        if old["seq"] not in block_worst or new["seq"] not in block_worst:
            continue
        old_plan = plans[old["segment"]][old["step"]]
        new_plan = plans[new["segment"]][new["step"]]
        words_changed = old_plan["words"] != new_plan["words"]
        key = (1 << old["block_log"], 1 << new["block_log"], words_changed)
        count, worst_old, worst_new = changes.get(key, (0, 0.0, 0.0))
        changes[key] = (count + 1, max(worst_old, block_worst[old["seq"]]),
                        max(worst_new, block_worst[new["seq"]]))
    if changes:
        print("check_results: applies mid-block, worst error of the last old and first new block")
        for (old_n, new_n, words_changed), (count, worst_old, worst_new) in sorted(changes.items()):
            print(f"  N {old_n:4d} -> {new_n:4d}{', words changed' if words_changed else '':15s}"
                  f" {count:3d} applies  old {worst_old:.3f} dB  new {worst_new:.3f} dB")

    # Report
    print("check_results: worst bin error per block length")
    for length in sorted(worst_n):
        print(f"  N {length:5d}  {worst_n[length]:.3f} dB")
    print("check_results: worst bin error per ratio")
    for ratio in sorted(worst_r):
        print(f"  R {ratio:3d}  {worst_r[ratio]:.3f} dB")
    for window in sorted(worst_w):
        print(f"check_results: window {'on' if window else 'off'}, worst {worst_w[window]:.3f} dB")
    print(f"check_results: worst wideband error {wide_worst:.3f} dB")
    print(f"check_results: blocks starting {SETTLED_SAMPLES} samples or more after a ratio change: "
          + ", ".join(f"N {n} {settled_n[n]:.3f} dB" for n in sorted(settled_n)))
    print(f"check_results: {checked} bin results checked against the reference, "
          f"{quiet_checked} against a quiet limit")
    if checked == 0 and not quiet_checked:
        errors.append("no bin result was checked")
    if args.summary:
        with open(args.summary, "w") as handle:
            json.dump({"worst_n": worst_n, "worst_r": worst_r, "worst_window": worst_w,
                       "settled_n": settled_n, "settled_r": settled_r,
                       "wide": wide_worst, "checked": checked, "errors": len(errors)}, handle)
    # Sites and bins that repeat the case's own print the same line, so print each once
    unique = list(dict.fromkeys(errors))
    for text in unique[:40]:
        print(f"  error: {text}")
    if len(unique) > 40:
        print(f"  ... {len(unique) - 40} more errors")
    print(f"check_results: {'PASS' if not errors else 'FAIL'} ({len(errors)} errors)")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
