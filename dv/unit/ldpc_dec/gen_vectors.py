#!/usr/bin/env python3
"""Write LDPC decoder jobs and their expected outcomes, taken from the bit-exact reference model."""

import argparse
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "refmodel"))

import pnf_ldpc_ref as ref  # noqa: E402

N = 9216
MSG_BITS = 8208
WORDS = 36
WORD_BITS = 256
KIND_FIRST = 0
KIND_RETRY = 1


def words_of(bits):
    """Slot words of a codeword bit list: bytes in order, each byte most significant bit first."""
    words = []
    for w in range(WORDS):
        value = 0
        for j in range(WORD_BITS // 8):
            byte = 0
            for i in range(8):
                byte = (byte << 1) | bits[w * WORD_BITS + 8 * j + i]
            value |= byte << (8 * j)
        words.append(value)
    return words


def make_case(rng, errors, mag, limit, message="random"):
    if message == "zero":
        msg = [0] * MSG_BITS
    elif message == "one":
        msg = [1] * MSG_BITS
    else:
        msg = [rng.getrandbits(1) for _ in range(MSG_BITS)]
    codeword = ref.encode(msg)
    received = list(codeword)
    for pos in rng.sample(range(N), errors):
        received[pos] ^= 1
    llr = [-mag if bit else mag for bit in received]
    outcome = ref.decode(llr, limit)
    decided = outcome.decided if not outcome.fail else received
    return {
        "errors": errors,
        "mag": mag,
        "limit": limit,
        "fail": int(outcome.fail),
        "iterations": outcome.iterations,
        "corrected": 0 if outcome.fail else outcome.corrected,
        "received": words_of(received),
        "decided": words_of(decided),
    }


def case_list(mode):
    cases = []
    counts = range(0, 37, 4) if mode == "default" else range(0, 37, 1)
    repeat = 2 if mode == "default" else 8
    for errors in counts:
        for index in range(repeat):
            cases.append((errors, 7 - (index + errors) % 4, 20, "random"))
    for errors in (36, 36):
        cases.append((errors, 3, 20, "random"))
    past = (60, 70, 80) if mode == "default" else range(56, 84, 2)
    for errors in past:
        cases.append((errors, 7, 12, "random"))
    cases += [
        (0, 7, 20, "zero"), (12, 7, 20, "zero"), (0, 7, 20, "one"), (12, 5, 20, "one"),
        (36, 7, 1, "random"), (0, 7, 1, "random"), (80, 7, 63, "random"), (30, 7, 63, "random"),
        (8, 0, 20, "random"), (20, 1, 20, "random"),
    ]
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=("default", "long"), default="default")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    cases = case_list(args.mode)
    for number, (errors, mag, limit, message) in enumerate(cases):
        case = make_case(rng, errors, mag, limit, message)
        kind = KIND_RETRY if number % 5 == 4 else KIND_FIRST
        lines.append(f"job {kind} {mag} {limit} {case['fail']} {case['iterations']} "
                     f"{case['corrected']} {errors}")
        lines += [f"in {w:064x}" for w in case["received"]]
        lines += [f"dec {w:064x}" for w in case["decided"]]
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    fails = sum(1 for line in lines if line.startswith("job") and line.split()[4] == "1")
    print(f"ldpc_dec vectors: {len(cases)} jobs, {fails} failing, seed {args.seed}")


if __name__ == "__main__":
    main()
