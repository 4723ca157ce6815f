#!/usr/bin/env python3
"""Checks the slot patterns of the soft recovery tests against the bit-exact LDPC model.

Every pattern must fail hard decoding at the reset hard settings, at the center read and at every
retry offset (negative, so each retry read equals the center read), and its soft decode must end
as the tests expect. The patterns are built as in soft_patterns.svh. The check runs on the all-zero
codeword, which min-sum decodes exactly as any other codeword under the same error pattern.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "refmodel"))
import pnf_ldpc_ref as ref  # noqa: E402

HARD_MAGNITUDE = 4
HARD_LIMIT = 10
SOFT_LIMIT = 40
SLOTS = 16
ERROR_STRIDE = 61
SLOT_STRIDE = 577
WORD_BITS = 256
WORDS_PER_SLOT = 36
RESET_MAGNITUDES = [7, 6, 5, 4, 3, 2, 1]
STRONG_ONE = [7, 1, 5, 4, 3, 2, 1]

# kind: error count, distance of error i
KINDS = {
    "recover": (120, lambda i: 1 + i % 3),
    "fail": (400, lambda i: 9),
    "marginal": (120, lambda i: 1 + i % 3),
    "near": (120, lambda i: 1),
}

# kind, SOFT_LEN, magnitude table, soft decode succeeds
CASES = [
    ("recover", 6, RESET_MAGNITUDES, True),
    ("marginal", 6, RESET_MAGNITUDES, True),
    ("fail", 6, RESET_MAGNITUDES, False),
    ("near", 1, STRONG_ONE, True),
    ("near", 6, RESET_MAGNITUDES, True),
]


def error_bits(kind, slot):
    count, distance = KINDS[kind]
    return [((slot * SLOT_STRIDE + i * ERROR_STRIDE) % ref.N, distance(i)) for i in range(count)]


def marginal_bits(kind, slot, wrong):
    if kind != "marginal":
        return []
    found = []
    for word in range(WORDS_PER_SLOT):
        for m in range(2):
            j = word * WORD_BITS + (slot * 37 + m * 101 + 13) % WORD_BITS
            if j not in wrong:
                found.append(j)
    return found


def slot_llrs(kind, slot, soft_len, magnitudes):
    errors = error_bits(kind, slot)
    wrong = {j for j, _ in errors}
    hard = np.full(ref.N, HARD_MAGNITUDE, dtype=np.int64)
    hard[list(wrong)] = -HARD_MAGNITUDE
    soft = np.full(ref.N, max(magnitudes[0], 1), dtype=np.int64)
    for j, distance in errors:
        count = soft_len - distance + 1 if distance <= soft_len else 0
        soft[j] = -max(magnitudes[count], 1)
    for j in marginal_bits(kind, slot, wrong):
        soft[j] = max(magnitudes[soft_len], 1)
    return hard, soft


def main():
    code = ref.Code()
    bad = 0
    for kind, soft_len, magnitudes, succeeds in CASES:
        pairs = [slot_llrs(kind, slot, soft_len, magnitudes) for slot in range(SLOTS)]
        hard = ref.decode_batch(code, [h for h, _ in pairs], HARD_LIMIT)
        soft = ref.decode_batch(code, [s for _, s in pairs], SOFT_LIMIT)
        hard_ok = sum(r.success for r in hard)
        soft_ok = sum(r.success for r in soft)
        want = SLOTS if succeeds else 0
        good = hard_ok == 0 and soft_ok == want
        bad += not good
        iterations = max(r.iterations for r in soft)
        print(f"SOFT_CASE {kind} soft_len {soft_len} magnitudes {magnitudes}: hard decodes {hard_ok} of {SLOTS}, "
              f"soft decodes {soft_ok} of {SLOTS} (most iterations {iterations}), expected 0 and {want}: "
              f"{'ok' if good else 'WRONG'}")
    print(f"{len(CASES) - bad} cases ok, {bad} wrong")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
