#!/usr/bin/env python3
"""Default decoder settings search"""

import argparse
import math
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BER = os.path.join(ROOT, "build", "model", "ber")

SCALES = [0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x0A, 0x0C]
WEIGHTS = [v for v in range(0, 29) if bin(v).count("1") <= 3]
THRESHOLDS = list(range(0, 20))


def measure(settings, args):
    """Mean log10 BER of the model over the search points"""
    command = [BER, "--frames", str(args.frames), "--jobs", str(args.jobs), "--seed", str(args.seed),
               "--snr", args.snr, "--decoders", "model", "--iters", "4", "--es", "1",
               "--window", str(settings["window"]), "--scale", str(settings["scale"]),
               "--weights", ",".join(map(str, settings["weights"])),
               "--thresh", ",".join(map(str, settings["thresh"]))]
    out = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    values = [float(m) for m in re.findall(r"^\s+\d+\.\d+\s+(\S+)", out, re.M)]
    floor = 1.0 / (args.frames * 239 * 239)
    return sum(math.log10(max(v, floor)) for v in values) / len(values)


def neighbours(values, current, span):
    index = values.index(current) if current in values else 0
    return values[max(0, index - span):index + span + 1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--seed", type=int, default=100001)
    parser.add_argument("--snr", default="4.45:4.50:0.05")
    parser.add_argument("--rounds", type=int, default=2)
    args = parser.parse_args()

    subprocess.run(["make", "-s", "-C", os.path.join(ROOT, "dv", "model"), "ber"], check=True)
    best = {"scale": 0x04, "window": 2, "weights": [4, 6, 8, 12], "thresh": [6, 8, 10, 12]}
    best_score = measure(best, args)
    print(f"tune: start {best} score {best_score:.3f}", flush=True)

    # Vary one setting at a time
    for round_index in range(args.rounds):
        span = 3 if round_index == 0 else 1
        axes = [("scale", None, SCALES), ("window", None, [0, 1, 2, 3, 4])]
        axes += [("weights", i, WEIGHTS) for i in range(4)]
        axes += [("thresh", i, THRESHOLDS) for i in range(4)]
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
                score = measure(trial, args)
                mark = ""
                if score < best_score - 0.01:
                    best, best_score, mark = trial, score, "  kept"
                print(f"tune: round {round_index + 1} {name}{'' if index is None else index + 1}={value}"
                      f" score {score:.3f}{mark}", flush=True)
        print(f"tune: after round {round_index + 1} {best} score {best_score:.3f}", flush=True)

    print(f"tune: best {best}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
