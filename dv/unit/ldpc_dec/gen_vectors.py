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
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"ldpc_dec vectors: {len(cases)} jobs, {fails} failing, seed {args.seed}")


if __name__ == "__main__":
    main()
