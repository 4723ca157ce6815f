#!/usr/bin/env python3
"""Soft decode jobs for the pool testbench, with the outcomes of the reference model.

The signs, strobe counts and channel values are made as in the decoder's vector script. Per
job: a line '<limit> <magnitudes> <ok> <iterations> <corrected>', then the 36 slot words in
the page buffer before the job (a last strobe), the 36 slot words after it, and the 144 words
of the soft store, one 64-digit hex word a line.
"""

import pathlib
import random
import sys
import tempfile

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "ldpc_dec"))

import gen_vectors as dec  # noqa: E402

CASES = [
    (60, 20, 6, dec.DEFAULT_MAGNITUDES, 20),
    (100, 40, 6, dec.DEFAULT_MAGNITUDES, 30),
    (120, 60, 6, (7, 5, 3, 2, 1, 1, 1), 40),
    (90, 30, 3, (6, 3, 1, 0, 0, 0, 0), 40),
    (0, 0, 6, dec.DEFAULT_MAGNITUDES, 10),
    (400, 100, 6, dec.DEFAULT_MAGNITUDES, 4),
]


def main():
    out_path, count, seed = sys.argv[1], int(sys.argv[2]), int(sys.argv[3])
    rng = random.Random(seed)
    cases = [CASES[i % len(CASES)] for i in range(count)]
    with tempfile.TemporaryDirectory() as tmp:
        folder = pathlib.Path(tmp)
        messages = [rng.randbytes(dec.MSG_BYTES) for _ in cases]
        (folder / "messages.txt").write_text("".join(m.hex() + "\n" for m in messages))
        dec.model("encode", str(folder / "messages.txt"), str(folder / "slots.txt"))
        slots = [bytes.fromhex(line) for line in (folder / "slots.txt").read_text().split()]
        inputs = []
        for (errors, marginals, strobes, _, _), slot in zip(cases, slots):
            codeword = [(slot[i // 8] >> (7 - i % 8)) & 1 for i in range(dec.N)]
            signs, counts = dec.soft_input(rng, codeword, errors, marginals, strobes, 0)
            inputs.append((signs, counts, rng.randbytes(dec.SLOT_BYTES)))
        (folder / "jobs.txt").write_text("".join(
            f"llr {case[4]} {dec.llr_text(dec.soft_llrs(signs, counts, case[3]))}\n"
            for case, (signs, counts, _) in zip(cases, inputs)))
        dec.model("decode", str(folder / "jobs.txt"), str(folder / "results.txt"))
        results = (folder / "results.txt").read_text().splitlines()
    if len(results) != len(cases):
        sys.exit(f"reference model gave {len(results)} results for {len(cases)} soft jobs")

    with open(out_path, "w") as out:
        out.write(f"{len(cases)}\n")
        for case, (signs, counts, strobe), result in zip(cases, inputs, results):
            status, iterations, corrected, _, after = result.split()
            packed = sum(m << (3 * c) for c, m in enumerate(case[3]))
            expected = (dec.words(bytes.fromhex(after))[:dec.WORDS_WRITTEN]
                        + dec.words(strobe)[dec.WORDS_WRITTEN:])
            out.write(f"{case[4]} {packed} {1 if status == 'ok' else 0} {iterations} {corrected}\n")
            for word in dec.words(strobe) + expected + dec.store_words(signs, counts):
                out.write(f"{word:064x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
