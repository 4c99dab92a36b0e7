#!/usr/bin/env python3
"""Default decoder settings search"""

import argparse
import math
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

SCALES = [0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x0A, 0x0C]
WEIGHTS = [v for v in range(0, 29) if bin(v).count("1") <= 3]
THRESHOLDS = list(range(0, 26))


def measure(settings, args):
    """Mean log10 BER of the model over the search points, and its mean half-iterations"""
    command = [args.ber, "--frames", str(args.frames), "--jobs", str(args.jobs), "--seed", str(args.seed),
               "--snr", args.snr, "--decoders", "model", "--mode", str(args.mode),
               "--iters", str(args.mode), "--es", "1",
               "--window", str(settings["window"]), "--scale", str(settings["scale"]),
               "--weights", ",".join(map(str, settings["weights"])),
               "--thresh", ",".join(map(str, settings["thresh"]))]
    out = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    rows = re.findall(r"^\s+\d+\.\d+\s+(\S+)\s+\d+ fr\s+(\S+) h", out, re.M)
    floor = 1.0 / (args.frames * 239 * 239)
    score = sum(math.log10(max(float(ber), floor)) for ber, _ in rows) / len(rows)
    halves = sum(float(h) for _, h in rows) / len(rows)
    return score, halves


def read_defaults():
    """Register reset values of the header"""
    values = {}
    with open(os.path.join(ROOT, "rtl", "mgw_defs.vh")) as header:
        for line in header:
            match = re.match(r"`define MGW_RST_(\w+)\s+\d+'([hdb])(\w+)", line)
            if match:
                base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
                values[match.group(1)] = int(match.group(3), base)
    return {"scale": values["SCALE"], "window": values["WINDOW"],
            "weights": [values[f"W{i}"] for i in range(1, 7)],
            "thresh": [values[f"T{i}"] for i in range(1, 7)]}


def neighbours(values, current, span):
    index = values.index(current) if current in values else 0
    return values[max(0, index - span):index + span + 1]


def axis_name(name, index):
    return name if index is None else f"{name}{index + 1}"


def search(best, axes, args, label, valid=lambda settings: True):
    """Vary one setting at a time, keeping a change that lowers the score by more than 0.01"""
    best_score, best_halves = measure(best, args)
    print(f"tune: {label} start {best} score {best_score:.3f} halves {best_halves:.2f}", flush=True)
    for round_index in range(args.rounds):
        span = 3 if round_index == 0 else 1
        for name, index, values in axes:
            current = best[name] if index is None else best[name][index]
            for value in neighbours(values, current, span):
                if value == current:
                    continue
                trial = {k: (list(v) if isinstance(v, list) else v) for k, v in best.items()}
                if index is None:
                    trial[name] = value
                else:
                    trial[name][index] = value
                if not valid(trial):
                    continue
                score, halves = measure(trial, args)
                mark = ""
                if score < best_score - 0.01:
                    best, best_score, best_halves, mark = trial, score, halves, "  kept"
                print(f"tune: {label} round {round_index + 1} {axis_name(name, index)}={value}"
                      f" score {score:.3f} halves {halves:.2f}{mark}", flush=True)
        print(f"tune: {label} after round {round_index + 1} {best} score {best_score:.3f}", flush=True)
    return best, best_score


def tune_four(args):
    best = {"scale": 0x04, "window": 2, "weights": [4, 6, 8, 12, 0, 0], "thresh": [6, 8, 10, 12, 0, 0]}
    axes = [("scale", None, SCALES), ("window", None, [0, 1, 2, 3, 4])]
    axes += [("weights", i, WEIGHTS) for i in range(4)]
    axes += [("thresh", i, THRESHOLDS) for i in range(4)]
    return search(best, axes, args, "four")


def tune_six(args):
    """Weights of iterations 5 and 6 at the default window, then their thresholds with the veto in them"""
    best = read_defaults()
    rising = lambda settings: not args.rising or settings["weights"][3] <= settings["weights"][4] <= settings["weights"][5]
    best, _ = search(best, [("weights", i, WEIGHTS) for i in (4, 5)], args, "weights", rising)

    # Thresholds 5 and 6 act only where the window reaches iterations 5 and 6
    wide = dict(best, window=6)
    wide, wide_score = search(wide, [("thresh", i, THRESHOLDS) for i in (4, 5)], args, "thresholds")
    for window in (4, 5):
        score, halves = measure(dict(wide, window=window), args)
        print(f"tune: window {window} score {score:.3f} halves {halves:.2f}", flush=True)
    print(f"tune: window 6 score {wide_score:.3f}", flush=True)
    return dict(best, thresh=wide["thresh"]), None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", type=int, choices=(4, 6), default=4)
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--seed", type=int, default=100001)
    parser.add_argument("--snr", default=None)
    parser.add_argument("--rounds", type=int, default=2)
    parser.add_argument("--rising", action="store_true", help="keep w4 <= w5 <= w6, so the early stop stays open")
    parser.add_argument("--build", default=os.environ.get("BUILD_DIR", "build"))
    args = parser.parse_args()
    if args.snr is None:
        args.snr = "4.45:4.50:0.05" if args.mode == 4 else "4.30:4.40:0.05"

    model_dir = os.path.join(os.path.abspath(args.build), "model")
    args.ber = os.path.join(model_dir, "ber")
    print(f"tune: building {args.ber}", flush=True)
    subprocess.run(["make", "-s", "-C", os.path.join(ROOT, "dv", "model"), "ber", f"BUILD={model_dir}"],
                   check=True)
    best, _ = tune_four(args) if args.mode == 4 else tune_six(args)
    print(f"tune: best {best}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
