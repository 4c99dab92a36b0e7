#!/usr/bin/env python3
"""Write the bounded-distance decoder's test vectors, with expected results from galois."""

import argparse
import inspect
import pathlib

import galois
import numpy as np

WORD = 256
BCH_N = 255
BCH_K = 239
PARITY_POS = 255
REPO = pathlib.Path(__file__).resolve().parents[3]
DEFAULT_OUT = REPO / "dv" / "tests" / "cases" / "bdd_vectors.txt"

# Vectors per error pattern
PLAN = [
    ("weight 0", 600, 0, False),
    ("weight 1", 800, 1, False),
    ("weight 2", 1000, 2, False),
    ("weight 3", 1000, 3, False),
    ("weight 4", 800, 4, False),
    ("parity bit alone", 200, 0, True),
    ("parity bit and one more", 500, 1, True),
    ("parity bit and two more", 500, 2, True),
    ("parity bit and three more", 300, 3, True),
]
RANDOM_WORDS = 400


def decode_with_counts(bch, words):
    """Corrected codewords and corrected-bit counts (-1 on failure) from galois.

    galois names the count switch return_errors from 0.5 and errors before."""
    params = inspect.signature(bch.decode).parameters
    switch = "return_errors" if "return_errors" in params else "errors"
    return bch.decode(words, output="codeword", **{switch: True})


def make_code():
    bch = galois.BCH(BCH_N, BCH_K)
    field = bch.extension_field
    assert int(field.irreducible_poly) == 0x11D
    assert int(bch.alpha) == 2 and bch.c == 1 and bch.is_systematic
    return bch


def extended_decode(bch, words):
    """Decode the BCH part with galois, then apply the overall parity rule."""
    gf2 = galois.GF(2)
    received = words[:, :BCH_N]
    decoded, errors = decode_with_counts(bch, gf2(received))
    bch_flips = np.asarray(decoded, dtype=np.uint8) ^ received
    parity = words.sum(axis=1) & 1
    results = []
    for row, count in enumerate(errors):
        found = [int(pos) for pos in np.nonzero(bch_flips[row])[0]]
        if count < 0:
            results.append(None)
            continue
        assert len(found) == count <= 2
        if parity[row] == 0:
            flips = found + [PARITY_POS] if count == 1 else found
        elif count == 2:
            flips = None
        else:
            flips = found if count == 1 else [PARITY_POS]
        results.append(flips)
    return results


def check_flips(bch, words, results):
    """Every successful decode must leave a codeword with even parity."""
    fixed = [word for word, flips in zip(words, results) if flips is not None]
    fixed = np.array(fixed, dtype=np.uint8)
    for row, flips in enumerate(flips for flips in results if flips is not None):
        fixed[row, flips] ^= 1
    assert np.all(fixed.sum(axis=1) % 2 == 0)
    assert not np.any(np.asarray(bch.detect(galois.GF(2)(fixed[:, :BCH_N]))))


def pick_lr(rng, errors):
    choice = rng.random()
    if errors and choice < 0.45:
        return int(rng.choice(errors))
    if choice < 0.55:
        return PARITY_POS
    return int(rng.integers(0, WORD))


def build(rng, bch):
    gf2 = galois.GF(2)
    words = []
    lrs = []
    for label, count, weight, with_parity in PLAN:
        messages = gf2(rng.integers(0, 2, size=(count, BCH_K), dtype=np.uint8))
        codewords = np.asarray(bch.encode(messages), dtype=np.uint8)
        for codeword in codewords:
            word = np.append(codeword, codeword.sum() & 1).astype(np.uint8)
            pool = BCH_N if with_parity else WORD
            errors = [int(pos) for pos in rng.choice(pool, size=weight, replace=False)]
            if with_parity:
                errors.append(PARITY_POS)
            word[errors] ^= 1
            words.append(word)
            lrs.append(pick_lr(rng, errors))
        print(f"built {count} vectors: {label}")
    for _ in range(RANDOM_WORDS):
        words.append(rng.integers(0, 2, size=WORD, dtype=np.uint8))
        lrs.append(int(rng.integers(0, WORD)))
    print(f"built {RANDOM_WORDS} vectors: random words")
    # Mix the patterns so that neighbours in the pipeline differ
    order = rng.permutation(len(words))
    return np.array(words, dtype=np.uint8)[order], np.array(lrs)[order]


def format_result(flips):
    if flips is None:
        return "0 0 0 0"
    padded = sorted(flips) + [0] * (2 - len(flips))
    return f"1 {len(flips)} {padded[0]} {padded[1]}"


def word_hex(word):
    value = 0
    for pos in np.nonzero(word)[0]:
        value |= 1 << int(pos)
    return f"{value:064x}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, default=DEFAULT_OUT)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    bch = make_code()
    words, lrs = build(rng, bch)

    print("decoding attempt A")
    results_a = extended_decode(bch, words)
    flipped = words.copy()
    flipped[np.arange(len(words)), lrs] ^= 1
    print("decoding attempt B")
    results_b = extended_decode(bch, flipped)
    check_flips(bch, words, results_a)
    check_flips(bch, flipped, results_b)

    lines = [
        f"# Written by dv/unit/bdd/make_vectors.py --seed {args.seed}",
        "# y (hex, bit j = position j), b (hex), then for A and B: ok, flip count, flips (decimal)",
    ]
    for word, lr, res_a, res_b in zip(words, lrs, results_a, results_b):
        lines.append(f"{word_hex(word)} {lr:02x} {format_result(res_a)} {format_result(res_b)}")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")

    for name, results in (("A", results_a), ("B", results_b)):
        counts = {}
        for flips in results:
            key = "fail" if flips is None else f"{len(flips)} flips"
            counts[key] = counts.get(key, 0) + 1
        print(f"attempt {name}: " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    print(f"wrote {len(words)} vectors to {args.out}")


if __name__ == "__main__":
    main()
