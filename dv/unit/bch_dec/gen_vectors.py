#!/usr/bin/env python3
"""BCH decoder vectors from galois.

One line per case: t_level, fail, corrected count, the received slot and the
expected slot after decoding, each slot as 2,304 hex digits with byte 0 first.
"""
import argparse
import sys

import galois
import numpy as np

MSG_BITS = 8208
SLOT_BITS = 1152 * 8
FIELD_POLY = 0x40A9
FULL_N = 16383
WORD_BITS = 256


def code_for(t_level):
    t = 8 * t_level
    # without extension_field galois builds the code on a different primitive polynomial
    code = galois.BCH(FULL_N, d=2 * t + 1, extension_field=galois.GF(2**14))
    assert code.t == t
    assert int(code.extension_field.irreducible_poly) == FIELD_POLY | (1 << 14)
    return code


def check_bit_order(code, rng):
    message = galois.GF2(rng.integers(0, 2, MSG_BITS))
    codeword = code.encode(message)
    parity = FULL_N - code.k
    assert codeword.size == MSG_BITS + parity
    assert np.array_equal(codeword[:MSG_BITS], message)
    # the vector is highest degree first: its polynomial is a multiple of g(x)
    poly = galois.Poly(codeword[::-1], order="asc")
    assert (poly % code.generator_poly) == 0


def error_counts(t, cases, rng):
    fixed = [0, 1, t, t - 1, t + 1, t + 8, 2, t // 2]
    counts = []
    for index in range(cases):
        if index < len(fixed):
            counts.append(fixed[index])
        elif index % 3 == 2:
            counts.append(int(rng.integers(t + 1, t + 9)))
        else:
            counts.append(int(rng.integers(0, t + 1)))
    return counts


def place_errors(n, count, style, rng):
    if count == 0:
        return np.array([], dtype=int)
    if style == "word" and count <= WORD_BITS:
        start = int(rng.integers(0, n // WORD_BITS)) * WORD_BITS
        return rng.choice(np.arange(start, min(start + WORD_BITS, n)), count, replace=False)
    if style == "parity" and count <= n - MSG_BITS:
        return rng.choice(np.arange(MSG_BITS, n), count, replace=False)
    if style == "edges" and count >= 2:
        rest = rng.choice(np.arange(1, n - 1), count - 2, replace=False)
        return np.concatenate(([0, n - 1], rest))
    if style == "meta" and count >= 16:
        rest = rng.choice(np.concatenate((np.arange(0, 8192), np.arange(8208, n))), count - 16, replace=False)
        return np.concatenate((np.arange(8192, 8208), rest))
    return rng.choice(n, count, replace=False)


def poly_bits(poly, n):
    bits = np.zeros(n, dtype=np.uint8)
    coeffs = np.array(poly.coeffs, dtype=np.uint8)
    if poly.degree > 0 or coeffs[0]:
        bits[n - 1 - poly.degree:] = coeffs
    return bits


def shortened_pattern(code, n, rng):
    """At most t errors, some on degrees of the shortened part, folded into the parity.

    x^i and x^i mod g(x) have the same syndromes, so the locator is exact and has
    roots outside the codeword.
    """
    t = code.t
    weight = int(rng.integers(1, t + 1))
    outside = int(rng.integers(1, weight + 1))
    degrees = set(rng.choice(np.arange(n, FULL_N), outside, replace=False).tolist())
    degrees.add(FULL_N - 1)
    degrees = sorted(degrees)[-outside:]
    pattern = np.zeros(n, dtype=np.uint8)
    for degree in degrees:
        pattern ^= poly_bits(galois.Poly.Degrees([degree]) % code.generator_poly, n)
    inside = rng.choice(n, weight - len(degrees), replace=False)
    pattern[inside] ^= 1
    return pattern


def long_pattern(code, n, rng):
    """One error plus a word of the t - 1 code that the t code rejects, so L > t."""
    t = code.t
    top = code.extension_field.primitive_element ** (2 * t - 1)
    smaller = code.generator_poly // galois.Poly(top.minimal_poly().coeffs, field=galois.GF2)
    cofactor = galois.Poly(galois.GF2(rng.integers(0, 2, n - smaller.degree)))
    pattern = poly_bits(smaller * cofactor, n)
    pattern[int(rng.integers(0, n))] ^= 1
    return pattern


def to_hex(bits):
    return np.packbits(bits).tobytes().hex()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--levels", default="9,1,4")
    parser.add_argument("--cases", type=int, default=24)
    parser.add_argument("--full-cases", type=int, default=0,
                        help="cases at t_level 9, if different from --cases")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    styles = ["random", "shortened", "long", "word", "parity", "edges", "meta", "pad", "random"]
    lines = []
    for t_level in [int(level) for level in args.levels.split(",")]:
        code = code_for(t_level)
        check_bit_order(code, rng)
        t = code.t
        n = MSG_BITS + FULL_N - code.k
        cases = args.full_cases if (t_level == 9 and args.full_cases) else args.cases
        counts = error_counts(t, cases, rng)
        messages = galois.GF2(rng.integers(0, 2, (cases, MSG_BITS)))
        codewords = code.encode(messages)
        received = codewords.copy()
        slots = np.ones((cases, SLOT_BITS), dtype=np.uint8)
        for index, count in enumerate(counts):
            style = styles[index % len(styles)]
            if style == "shortened":
                received[index] ^= galois.GF2(shortened_pattern(code, n, rng))
            elif style == "long":
                received[index] ^= galois.GF2(long_pattern(code, n, rng))
            else:
                received[index, place_errors(n, count, style, rng)] ^= 1
            slots[index, :n] = np.array(received[index], dtype=np.uint8)
            if style == "pad":
                # flips outside the codeword must be ignored and left alone
                noise = rng.choice(np.arange(n, SLOT_BITS), min(8, SLOT_BITS - n), replace=False)
                slots[index, noise] ^= 1
        decoded, errors = code.decode(received, output="codeword", errors=True)
        for index in range(cases):
            expected = slots[index].copy()
            fail = int(errors[index]) < 0
            if not fail:
                expected[:n] = np.array(decoded[index], dtype=np.uint8)
            corrected = 0 if fail else int(errors[index])
            lines.append("%d %d %d %s %s" % (t_level, int(fail), corrected,
                                             to_hex(slots[index]), to_hex(expected)))
        print("t=%d: %d cases, %d failures" % (t, cases, int(np.sum(errors < 0))), file=sys.stderr)
    order = rng.permutation(len(lines))
    with open(args.out, "w") as handle:
        for index in order:
            handle.write(lines[index] + "\n")


if __name__ == "__main__":
    main()
