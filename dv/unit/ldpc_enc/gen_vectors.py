#!/usr/bin/env python3
"""LDPC and BCH encoder vectors: slot message words and the expected slot words 32 to 35."""

import argparse
import importlib.util
import pathlib
import random
import re

import galois
import numpy as np

# the bch vectors of the mixed runs come from the bch encoder's own generator
BCH_GENERATOR = pathlib.Path(__file__).resolve().parent.parent / "bch_enc" / "gen_vectors.py"
_spec = importlib.util.spec_from_file_location("bch_enc_vectors", BCH_GENERATOR)
bch_vectors = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(bch_vectors)

Z = 144
ROWS = 7
COLS = 64
MSG_COLS = 57
ECC_LDPC = 10
DATA_BYTES = 1024
META_BYTES = 2
MSG_BYTES = DATA_BYTES + META_BYTES
MSG_BITS = MSG_BYTES * 8
SLOT_BYTES = 1152
MSG_WORDS = DATA_BYTES // bch_vectors.WORD_BYTES + 1
TAIL_WORDS = 4


def read_base_matrix(path):
    """Base matrix from the list tables of the code's document: a shift or None for an empty block."""
    base = [[None] * COLS for _ in range(ROWS)]
    seen = set()
    tables = []
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith(".. list-table:: Base matrix"):
            tables.append([])
        elif line.startswith(".. "):
            tables.append(None)
        elif tables and tables[-1] is not None and re.match(r"\s+\* - ", line):
            tables[-1].append([line.split("- ", 1)[1].strip()])
        elif tables and tables[-1] and re.match(r"\s+- ", line):
            tables[-1][-1].append(line.split("- ", 1)[1].strip())
    for table in (table for table in tables if table):
        header, body = table[0], table[1:]
        columns = [int(text) for text in header[1:]]
        for cells in body:
            if len(cells) != len(header):
                raise SystemExit(f"{path}: row {cells[0]} has {len(cells)} cells, {len(header)} expected")
            row = int(cells[0])
            for column, text in zip(columns, cells[1:]):
                base[row][column] = None if text == "\\-" else int(text)
                seen.add((row, column))
    if len(seen) != ROWS * COLS:
        raise SystemExit(f"{path}: {len(seen)} base entries found, {ROWS * COLS} expected")
    return base


def build_h(base):
    h = np.zeros((ROWS * Z, COLS * Z), dtype=np.uint8)
    for r, row in enumerate(base):
        for c, shift in enumerate(row):
            if shift is not None:
                for k in range(Z):
                    h[r * Z + k, c * Z + (k + shift) % Z] = 1
    return h


def message_of(index, rng):
    if index == 0:
        return bytes(MSG_BYTES)
    if index == 1:
        return bytes([0xFF] * MSG_BYTES)
    return bytes(rng.getrandbits(8) for _ in range(MSG_BYTES))


def ldpc_vectors(h, count, seed):
    # systematic solve over GF(2): H_p p = H_m m, with H_p inverted once
    gf2 = galois.GF(2)
    h_message = h[:, :MSG_BITS]
    h_parity_inverse = np.linalg.inv(gf2(h[:, MSG_BITS:]))
    rng = random.Random(seed)
    vectors = []
    for index in range(count):
        message = message_of(index, rng)
        bits = np.unpackbits(np.frombuffer(message, dtype=np.uint8))
        syndrome = gf2((h_message.astype(np.int64) @ bits) % 2)
        parity = np.array(h_parity_inverse @ syndrome, dtype=np.uint8)
        codeword = np.concatenate([bits, parity])
        if np.any((h.astype(np.int64) @ codeword) % 2):
            raise SystemExit(f"ldpc vector {index}: H c is not zero")
        tail = message[DATA_BYTES:] + np.packbits(parity).tobytes()
        assert len(tail) == SLOT_BYTES - DATA_BYTES
        vectors.append((ECC_LDPC, bch_vectors.words_of(message), bch_vectors.words_of(tail)))
    return vectors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", required=True)
    parser.add_argument("--ldpc", type=int, default=12)
    parser.add_argument("--bch-levels", default="1,5,9")
    parser.add_argument("--per-level", type=int, default=3)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    h = build_h(read_base_matrix(args.table))
    vectors = ldpc_vectors(h, args.ldpc, args.seed)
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
