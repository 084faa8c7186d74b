#!/usr/bin/env python3
"""Generate the input tables and the run plan of a spectrum case"""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cases import read_case  # noqa: E402
from spectrum_ref import grid_word, render_site, word_of  # noqa: E402


def site_source(case, site):
    # A build with more sites than the case reuses the case's sites in turn
    defined = sorted(set(case.components) | set(case.bins))
    return defined[site % len(defined)] if defined else 0


def step_words(case, step, source, bins):
    # Words of one site's bins for one step, after rotation and disables
    listed = case.bins.get(source, [])
    block = 1 << step.block_log
    words = []
    for index in range(bins):
        if listed:
            mode, frequency, offset = listed[(index - step.rotate) % len(listed)]
        else:
            mode, frequency, offset = "grid", (index + 1) / (2.0 * bins + 2), 0
        word = word_of(frequency) if mode == "exact" else grid_word(frequency, block, offset)
        words.append(word)
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--ratios", default=None, help="comma list overriding the case")
    parser.add_argument("--sites", type=int, required=True)
    parser.add_argument("--bins", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    case = read_case(args.case)
    ratios = [int(r) for r in args.ratios.split(",")] if args.ratios else case.ratios
    if not ratios:
        sys.exit("gen_vectors: no ratios")
    os.makedirs(args.out, exist_ok=True)
    start = time.time()
    print(f"gen_vectors: {os.path.basename(args.case)}, ratios {ratios}, "
          f"{args.sites} sites x {args.bins} bins", flush=True)

    meta = {"sites": args.sites, "bins": args.bins, "settle": case.settle, "ratios": [],
            "tones": {}, "quiet": {}}
    plan = [f"sites {args.sites} bins {args.bins} settle {case.settle}"]
    for site in range(args.sites):
        source = site_source(case, site)
        meta["tones"][site] = [
            {"kind": part.kind, "frequency": str(part.args["frequency"]),
             "amplitude": part.args["amplitude"]}
            for part in case.components.get(source, []) if part.kind in ("tone", "square")]
        if source in case.quiet:
            meta["quiet"][site] = case.quiet[source]

        # The wideband word is checked only where every part of the input is in the passband
        meta.setdefault("wide_check", {})[site] = all(
            (part.kind == "tone" and 0.01 <= float(part.args["frequency"]) <= 0.40)
            or (part.kind in ("noise", "chirp") and part.args["low"] >= 0.01 and part.args["high"] <= 0.40)
            for part in case.components.get(source, []))

    # Tables per ratio
    for ratio in ratios:
        folder = os.path.join(args.out, f"R{ratio}")
        os.makedirs(folder, exist_ok=True)
        plan.append(f"ratio {ratio}")
        entry = {"ratio": ratio, "steps": []}
        for site in range(args.sites):
            source = site_source(case, site)
            components = case.components.get(source, [])
            dc = case.dc.get(source, 2048.0)
            seed = args.seed * 1000003 + source * 131 + ratio
            codes, ideal = render_site(components, ratio, dc, seed)
            signal = render_site([p for p in components if p.kind in ("tone", "square")],
                                 ratio, dc, seed)[1]
            if signal.size != codes.size:
                signal = np.resize(signal, codes.size)
            path = os.path.join(folder, f"site{site}.u16")
            codes.astype("<u2").tofile(path)
            np.savez(os.path.join(folder, f"site{site}.npz"), codes=codes, signal=signal)
            plan.append(f"table {site} {codes.size} {os.path.abspath(path)}")

        # Settings of each step run at this ratio
        for step in case.steps:
            if step.ratios is not None and ratio not in step.ratios:
                continue
            plan.append(f"step {step.block_log} {step.window} {step.hold}")
            words = {}
            disabled = []
            for site in range(args.sites):
                source = site_source(case, site)
                words[site] = step_words(case, step, source, args.bins)
                for index, word in enumerate(words[site]):
                    enable = 0 if (source, index) in step.disable else 1
                    if not enable:
                        disabled.append([site, index])
                    plan.append(f"word {site} {index} {word} {enable}")
            entry["steps"].append({"block_log": step.block_log, "window": step.window,
                                   "words": words, "disabled": disabled})
        meta["ratios"].append(entry)
        print(f"gen_vectors: R = {ratio} done, {time.time() - start:.1f} s", flush=True)

    for site, first, last in case.fault:
        plan.append(f"fault {site} {first} {last}")
    with open(os.path.join(args.out, "plan.txt"), "w") as handle:
        handle.write("\n".join(plan) + "\n")
    with open(os.path.join(args.out, "meta.json"), "w") as handle:
        json.dump(meta, handle)
    print(f"gen_vectors: plan of {len(ratios)} ratios and {len(case.steps)} steps each "
          f"written to {args.out}", flush=True)


if __name__ == "__main__":
    main()
