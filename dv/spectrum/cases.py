"""Reader of the spectrum case files in dv/tests/cases"""

import os
import shlex

from spectrum_ref import Component, parse_fraction


class Case:
    def __init__(self):
        self.ratios = []
        self.settle = 0
        self.dc = {}
        self.components = {}
        self.bins = {}
        self.quiet = {}
        self.steps = []
        self.fault = []


class Step:
    def __init__(self, block_log, window):
        self.block_log = block_log
        self.window = window
        self.hold = 0
        self.rotate = 0
        self.disable = []
        self.ratios = None


CONTENT = ("settle", "dc", "tone", "square", "noise", "chirp", "bin", "quiet")


def read_case(path, case=None, content_only=False):
    top = case is None
    case = case or Case()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            if words[0] == "include":
                # Signals and bins of another case; its ratios and steps stay behind
                read_case(os.path.join(os.path.dirname(path), words[1]), case, True)
                continue
            if content_only and words[0] not in CONTENT:
                continue
            try:
                parse_line(case, words)
            except (ValueError, IndexError, KeyError) as error:
                raise SystemExit(f"{path}:{number}: {error}: {line.strip()}")
    if top and not case.steps:
        raise SystemExit(f"{path}: no step lines")
    return case


def parse_line(case, words):
    key, args = words[0], words[1:]
    if key == "ratios":
        case.ratios = expand_ratios(args)
    elif key == "settle":
        case.settle = int(args[0])
    elif key == "dc":
        case.dc[int(args[0])] = float(args[1])
    elif key == "tone":
        site = int(args[0])
        part = Component("tone", {"frequency": parse_fraction(args[1]),
                                  "amplitude": float(args[2]),
                                  "phase": float(args[3]) if len(args) > 3 else 0.0})
        case.components.setdefault(site, []).append(part)
    elif key == "square":
        site = int(args[0])
        part = Component("square", {"frequency": parse_fraction(args[1]),
                                    "amplitude": float(args[2])})
        case.components.setdefault(site, []).append(part)
    elif key == "noise":
        site = int(args[0])
        part = Component("noise", {"low": float(args[1]), "high": float(args[2]),
                                   "rms": float(args[3]),
                                   "repeat": int(args[4]) if len(args) > 4 else 1})
        case.components.setdefault(site, []).append(part)
    elif key == "chirp":
        site = int(args[0])
        part = Component("chirp", {"low": float(args[1]), "high": float(args[2]),
                                   "amplitude": float(args[3]),
                                   "repeat": int(args[4]) if len(args) > 4 else 1})
        case.components.setdefault(site, []).append(part)
    elif key == "bin":
        # bin SITE exact FREQ | bin SITE grid FREQ OFFSET
        site, mode = int(args[0]), args[1]
        if mode not in ("exact", "grid"):
            raise ValueError(f"unknown bin mode {mode}")
        offset = int(args[3]) if mode == "grid" and len(args) > 3 else 0
        case.bins.setdefault(site, []).append((mode, parse_fraction(args[2]), offset))
    elif key == "quiet":
        # quiet SITE AMPLITUDE DB: every bin at least DB below a passband tone of AMPLITUDE
        case.quiet[int(args[0])] = (float(args[1]), float(args[2]))
    elif key == "step":
        step = Step(int(args[0]), int(args[1]))
        rest = args[2:]
        while rest:
            word = rest.pop(0)
            if word == "hold":
                step.hold = int(rest.pop(0))
            elif word == "rotate":
                step.rotate = int(rest.pop(0))
            elif word == "disable":
                site, bin_index = rest.pop(0).split(".")
                step.disable.append((int(site), int(bin_index)))
            elif word == "ratios":
                step.ratios = expand_ratios(rest.pop(0).split(","))
            else:
                raise ValueError(f"unknown step option {word}")
        if not 6 <= step.block_log <= 12:
            raise ValueError("block length log2 must be 6 to 12")
        case.steps.append(step)
    elif key == "fault":
        # fault SITE FROM TO: site fault input high over those output samples of the first step
        case.fault.append((int(args[0]), int(args[1]), int(args[2])))
    else:
        raise ValueError(f"unknown keyword {key}")


def expand_ratios(args):
    ratios = []
    for arg in args:
        if ":" in arg:
            low, high = (int(x) for x in arg.split(":"))
            ratios += list(range(low, high + 1, 2))
        else:
            ratios.append(int(arg))
    for ratio in ratios:
        if ratio % 2 or not 4 <= ratio <= 64:
            raise ValueError(f"ratio {ratio} is not even from 4 to 64")
    return ratios
