#!/usr/bin/env python3
"""LDPC and BCH encoder vectors: slot message words and the expected slot words 32 to 35."""

import argparse
import importlib.util
import pathlib
import random

import galois
import numpy as np

DV = pathlib.Path(__file__).resolve().parent.parent.parent


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# the ldpc reference model, and the bch encoder's own generator for the mixed runs
ldpc_ref = load("pnf_ldpc_ref", DV / "refmodel" / "pnf_ldpc_ref.py")
bch_vectors = load("bch_enc_vectors", DV / "unit" / "bch_enc" / "gen_vectors.py")

ECC_LDPC = 10
DATA_BYTES = 1024
MSG_BYTES = ldpc_ref.MSG_BYTES
MSG_BITS = ldpc_ref.K
SLOT_BYTES = ldpc_ref.SLOT_BYTES
MSG_WORDS = DATA_BYTES // bch_vectors.WORD_BYTES + 1
TAIL_WORDS = 4


def message_of(index, rng):
    if index == 0:
        return bytes(MSG_BYTES)
    if index == 1:
        return bytes([0xFF] * MSG_BYTES)
    return bytes(rng.getrandbits(8) for _ in range(MSG_BYTES))


def ldpc_vectors(code, count, seed):
    # the model's accumulation, checked by H c = 0 and by a systematic solve over GF(2)
    gf2 = galois.GF(2)
    h = code.dense()
    h_parity_inverse = np.linalg.inv(gf2(h[:, MSG_BITS:]))
    rng = random.Random(seed)
    vectors = []
    for index in range(count):
        message = message_of(index, rng)
        bits = np.unpackbits(np.frombuffer(message, dtype=np.uint8))
        codeword = np.asarray(code.encode(bits), dtype=np.uint8)
        parity = codeword[MSG_BITS:]
        if np.any((h.astype(np.int64) @ codeword) % 2):
            raise SystemExit(f"ldpc vector {index}: H c is not zero")
        syndrome = gf2((h[:, :MSG_BITS].astype(np.int64) @ bits) % 2)
        if not np.array_equal(np.asarray(h_parity_inverse @ syndrome, dtype=np.uint8), parity):
            raise SystemExit(f"ldpc vector {index}: the model's parity differs from the GF(2) solve")
        tail = message[DATA_BYTES:] + np.packbits(parity).tobytes()
        assert DATA_BYTES + len(tail) == SLOT_BYTES
        vectors.append((ECC_LDPC, bch_vectors.words_of(message), bch_vectors.words_of(tail)))
    return vectors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", default=str(ldpc_ref.TABLE))
    parser.add_argument("--ldpc", type=int, default=12)
    parser.add_argument("--bch-levels", default="1,5,9")
    parser.add_argument("--per-level", type=int, default=3)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    code = ldpc_ref.Code(ldpc_ref.parse_table(args.table))
    vectors = ldpc_vectors(code, args.ldpc, args.seed)
    for level in (int(text) for text in args.bch_levels.split(",") if text):
        vectors += bch_vectors.level_vectors(level, args.seed, args.per_level)

    lines = []
    for level, message_words, tail_words in vectors:
        assert len(message_words) == MSG_WORDS and len(tail_words) == TAIL_WORDS
        lines.append(f"{level:064x}")
        lines.extend(f"{word:064x}" for word in message_words + tail_words)
    with open(args.out, "w") as handle:
        handle.write(f"{len(vectors):064x}\n" + "\n".join(lines) + "\n")
    print(f"{len(vectors)} vectors, {args.ldpc} ldpc")


if __name__ == "__main__":
    main()
