#!/usr/bin/env python3
"""Write LDPC decoder jobs with the outcomes of the bit-exact reference model, run by its command line."""

import argparse
import pathlib
import random
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "refmodel" / "pnf_ldpc_ref.py"

N = 9216
MSG_BYTES = 1026
SLOT_BYTES = 1152
WORD_BYTES = 32
KIND_FIRST = 0
KIND_RETRY = 1
KIND_SOFT = 3
STORE_WORDS = N // 64
WORDS_WRITTEN = 33
# strobe count c to magnitude, the register's reset value
DEFAULT_MAGNITUDES = (7, 6, 5, 4, 3, 2, 1)


def model(*args):
    subprocess.run([sys.executable, str(MODEL), *args], check=True)


def words(slot):
    return [int.from_bytes(slot[w * WORD_BYTES:(w + 1) * WORD_BYTES], "little")
            for w in range(SLOT_BYTES // WORD_BYTES)]


def case_list(mode):
    """(bit errors, hard magnitude, iteration limit, message)"""
    cases = []
    counts = range(0, 37, 4) if mode == "default" else range(0, 37)
    repeat = 2 if mode == "default" else 6
    for errors in counts:
        for index in range(repeat):
            cases.append((errors, (4, 7, 5, 3)[(index + errors) % 4], 20, "random"))
    past = (60, 70, 80) if mode == "default" else range(56, 84, 2)
    for errors in past:
        cases.append((errors, 4, 12, "random"))
    cases += [
        (0, 4, 20, "zero"), (12, 4, 20, "zero"), (0, 4, 20, "one"), (12, 6, 20, "one"),
        (36, 4, 1, "random"), (0, 4, 1, "random"), (80, 4, 63, "random"), (36, 4, 63, "random"),
        (8, 0, 20, "random"), (20, 1, 20, "random"), (36, 4, 0, "random"),
    ]
    return cases


def soft_case_list(mode):
    """(center errors, marginal bits, strobes, magnitudes, iteration limit, saturated counts)"""
    cases = [
        (0, 0, 6, DEFAULT_MAGNITUDES, 20, 0),
        (60, 0, 6, DEFAULT_MAGNITUDES, 20, 0),
        (100, 40, 6, DEFAULT_MAGNITUDES, 30, 0),
        (140, 60, 6, DEFAULT_MAGNITUDES, 63, 0),
        (120, 80, 4, (7, 5, 3, 2, 1, 1, 1), 40, 0),
        (90, 30, 2, (6, 3, 1, 0, 0, 0, 0), 40, 0),
        (80, 20, 6, (7, 0, 0, 0, 0, 0, 0), 30, 0),
        (100, 40, 6, (5, 4, 4, 3, 2, 1, 0), 30, 40),
        (60, 0, 1, (7, 2, 7, 7, 7, 7, 7), 1, 0),
        (60, 0, 3, DEFAULT_MAGNITUDES, 0, 0),
        (400, 100, 6, DEFAULT_MAGNITUDES, 6, 0),
        (300, 0, 0, DEFAULT_MAGNITUDES, 10, 0),
    ]
    if mode == "long":
        cases += [(e, e // 2, 6, DEFAULT_MAGNITUDES, 63, 0) for e in range(40, 260, 20)]
    return cases


def soft_input(rng, codeword, errors, marginals, strobes, saturated):
    """Signs and strobe counts of a slot read as the NAND model reads it with soft entry k at
    offset k: an error of distance d reads wrong below offset d, a marginal bit from offset d
    on, and a distance past the last strobe is never counted."""
    signs = list(codeword)
    counts = [0] * N
    chosen = rng.sample(range(N), errors + marginals + saturated)
    for position in chosen[:errors]:
        signs[position] ^= 1
        counts[position] = max(0, strobes - rng.randint(1, strobes + 2) + 1)
    for position in chosen[errors:errors + marginals]:
        counts[position] = max(0, strobes - rng.randint(1, strobes + 2) + 1)
    # the count field can hold 7, which no table of six strobes reaches
    for position in chosen[errors + marginals:]:
        counts[position] = 7
    return signs, counts


def soft_llrs(signs, counts, magnitudes):
    """Channel value of every bit: the sign read at the center, the magnitude of its count, a
    magnitude of 0 taken as 1 and a count of 7 taken as 6."""
    llrs = []
    for sign, count in zip(signs, counts):
        magnitude = max(1, magnitudes[min(count, len(magnitudes) - 1)])
        llrs.append(-magnitude if sign else magnitude)
    return llrs


def llr_text(llrs):
    return "".join(f"{(8 | -v) if v < 0 else v:x}" for v in llrs)


def store_words(signs, counts):
    words = []
    for w in range(STORE_WORDS):
        value = 0
        for j in range(64):
            value |= signs[64 * w + j] << j
            value |= counts[64 * w + j] << (64 + 3 * j)
        words.append(value)
    return words


def soft_jobs(seed, mode, folder):
    """Soft jobs after the hard ones, drawn from their own seed so that the hard jobs do not
    change. The page buffer holds a random last strobe that differs from the center read."""
    rng = random.Random(seed + 1000)
    cases = soft_case_list(mode)
    messages = [rng.randbytes(MSG_BYTES) for _ in cases]
    (folder / "soft_messages.txt").write_text("".join(m.hex() + "\n" for m in messages))
    model("encode", str(folder / "soft_messages.txt"), str(folder / "soft_slots.txt"))
    slots = [bytes.fromhex(line) for line in (folder / "soft_slots.txt").read_text().split()]
    inputs = []
    for (errors, marginals, strobes, magnitudes, limit, saturated), slot in zip(cases, slots):
        codeword = [(slot[i // 8] >> (7 - i % 8)) & 1 for i in range(N)]
        signs, counts = soft_input(rng, codeword, errors, marginals, strobes, saturated)
        inputs.append((signs, counts, rng.randbytes(SLOT_BYTES)))
    (folder / "soft_jobs.txt").write_text("".join(
        f"llr {case[4]} {llr_text(soft_llrs(signs, counts, case[3]))}\n"
        for case, (signs, counts, _) in zip(cases, inputs)))
    model("decode", str(folder / "soft_jobs.txt"), str(folder / "soft_results.txt"))
    results = (folder / "soft_results.txt").read_text().splitlines()
    if len(results) != len(cases):
        sys.exit(f"reference model gave {len(results)} results for {len(cases)} soft jobs")

    lines = []
    fails = 0
    for case, (signs, counts, strobe), result in zip(cases, inputs, results):
        errors, _, _, magnitudes, limit, _ = case
        status, iterations, corrected, _, out = result.split()
        fails += status == "fail"
        packed = sum(m << (3 * c) for c, m in enumerate(magnitudes))
        expected = words(bytes.fromhex(out))[:WORDS_WRITTEN] + words(strobe)[WORDS_WRITTEN:]
        lines.append(f"job {KIND_SOFT} {packed} {limit} {int(status == 'fail')} {iterations} "
                     f"{corrected} {errors} {(1 << WORDS_WRITTEN) - 1}")
        lines += [f"in {w:064x}" for w in words(strobe)]
        lines += [f"out {w:064x}" for w in expected]
        lines += [f"store {w:064x}" for w in store_words(signs, counts)]
    return lines, len(cases), fails


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=("default", "long"), default="default")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    cases = case_list(args.mode)
    with tempfile.TemporaryDirectory() as tmp:
        folder = pathlib.Path(tmp)
        messages = []
        for _, _, _, kind in cases:
            if kind == "zero":
                messages.append(bytes(MSG_BYTES))
            elif kind == "one":
                messages.append(b"\xff" * MSG_BYTES)
            else:
                messages.append(rng.randbytes(MSG_BYTES))
        (folder / "messages.txt").write_text("".join(m.hex() + "\n" for m in messages))
        model("encode", str(folder / "messages.txt"), str(folder / "slots.txt"))
        slots = [bytes.fromhex(line) for line in (folder / "slots.txt").read_text().split()]

        received = []
        for (errors, _, _, _), slot in zip(cases, slots):
            bits = bytearray(slot)
            for pos in rng.sample(range(N), errors):
                bits[pos // 8] ^= 0x80 >> (pos % 8)
            received.append(bytes(bits))
        (folder / "jobs.txt").write_text("".join(
            f"hard {limit} {mag} {slot.hex()}\n" for (_, mag, limit, _), slot in zip(cases, received)))
        model("decode", str(folder / "jobs.txt"), str(folder / "results.txt"))
        results = (folder / "results.txt").read_text().splitlines()

    if len(results) != len(cases):
        sys.exit(f"reference model gave {len(results)} results for {len(cases)} jobs")
    lines = []
    fails = 0
    for number, ((errors, mag, limit, _), slot, result) in enumerate(zip(cases, received, results)):
        status, iterations, corrected, written, out = result.split()
        fails += status == "fail"
        kind = KIND_RETRY if number % 5 == 4 else KIND_FIRST
        lines.append(f"job {kind} {mag} {limit} {int(status == 'fail')} {iterations} {corrected} "
                     f"{errors} {int(written, 16)}")
        lines += [f"in {w:064x}" for w in words(slot)]
        lines += [f"out {w:064x}" for w in words(bytes.fromhex(out))]
    with tempfile.TemporaryDirectory() as tmp:
        soft_lines, soft_count, soft_fails = soft_jobs(args.seed, args.mode, pathlib.Path(tmp))
    pathlib.Path(args.out).write_text("\n".join(lines + soft_lines) + "\n")
    print(f"ldpc_dec vectors: {len(cases)} hard jobs, {fails} failing, {soft_count} soft jobs, "
          f"{soft_fails} failing, seed {args.seed}")


if __name__ == "__main__":
    main()
