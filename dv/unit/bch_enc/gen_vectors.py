#!/usr/bin/env python3
"""Encoder test vectors from galois: slot message words and the expected slot words 32 to 35."""

import argparse
import multiprocessing
import random

import galois
import numpy as np

CODE_LENGTH = 2**14 - 1
T_STEP = 8
LEVELS = 9
DATA_BYTES = 1024
META_BYTES = 2
MSG_BYTES = DATA_BYTES + META_BYTES
SLOT_BYTES = 1152
WORD_BYTES = 32
MSG_WORDS = DATA_BYTES // WORD_BYTES + 1
TAIL_WORDS = 4
WORKERS = 3


def words_of(data):
    padded = data + bytes(-len(data) % WORD_BYTES)
    return [int.from_bytes(padded[i:i + WORD_BYTES], "little") for i in range(0, len(padded), WORD_BYTES)]


def group_vectors(job):
    levels, seed, count = job
    return [level_vectors(level, seed, count) for level in levels]


def level_vectors(level, seed, count):
    t = T_STEP * level
    code = galois.BCH(CODE_LENGTH, d=2 * t + 1, extension_field=galois.GF(2**14))
    assert code.t == t
    rng = random.Random(seed * 100 + level)
    vectors = []
    for index in range(count):
        if index == 0:
            message = bytes([0xFF] * MSG_BYTES)
        elif index == 1:
            message = bytes(MSG_BYTES)
        else:
            message = bytes(rng.getrandbits(8) for _ in range(MSG_BYTES))
        bits = np.unpackbits(np.frombuffer(message, dtype=np.uint8))
        codeword = code.encode(galois.GF2(bits))
        parity = np.array(codeword[len(bits):], dtype=np.uint8)
        # the parity field is 14 t bits, a shorter generator leaves padding ones at its end
        field = np.ones(14 * t, dtype=np.uint8)
        field[:len(parity)] = parity
        tail = message[DATA_BYTES:] + np.packbits(field).tobytes()
        tail += bytes([0xFF] * (SLOT_BYTES - DATA_BYTES - len(tail)))
        vectors.append((level, words_of(message), words_of(tail)))
    return vectors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--per-level", type=int, default=6)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # every process pays the galois start-up once, so three share the nine codes
    groups = [list(range(first, LEVELS + 1, WORKERS)) for first in range(1, WORKERS + 1)]
    jobs = [(levels, args.seed, args.per_level) for levels in groups]
    with multiprocessing.Pool(WORKERS) as pool:
        results = pool.map(group_vectors, jobs)

    lines = []
    for vectors in sorted((v for group in results for v in group), key=lambda v: v[0][0]):
        for level, message_words, tail_words in vectors:
            assert len(message_words) == MSG_WORDS and len(tail_words) == TAIL_WORDS
            lines.append(f"{level:064x}")
            lines.extend(f"{word:064x}" for word in message_words + tail_words)
    count = len(lines) // (1 + MSG_WORDS + TAIL_WORDS)
    with open(args.out, "w") as handle:
        handle.write(f"{count:064x}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
