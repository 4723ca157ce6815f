#!/usr/bin/env python3
"""Decode error patterns of one slot with galois, for the top-level tests.

Each input line is a name, a t_level and the flipped bits of a slot, as bit
numbers of the codeword stream (slot byte b, most significant bit first, is
bits 8b to 8b + 7). Each output line is the name, 1 for a failure or 0, the
corrected count, the number of bits the decoder flips and those bits. A decode depends only on the
syndromes, so the pattern is decoded on its own, as if added to the zero
codeword.
"""
import os
import sys

import galois
import numpy as np

FULL_N = 2**14 - 1
MSG_BITS = 8208


def main():
    source, target = sys.argv[1], sys.argv[2]
    patterns = {}
    with open(source) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                patterns.setdefault(int(fields[1]), []).append((fields[0], [int(bit) for bit in fields[2:]]))

    field = galois.GF(2**14)
    lines = []
    for level, cases in sorted(patterns.items()):
        # without extension_field galois builds the code on another primitive polynomial
        code = galois.BCH(FULL_N, d=16 * level + 1, extension_field=field)
        n = MSG_BITS + FULL_N - code.k
        received = np.zeros((len(cases), n), dtype=np.uint8)
        for row, (_, bits) in enumerate(cases):
            for bit in bits:
                received[row, bit] ^= 1
        decoded, errors = code.decode(galois.GF2(received), output="codeword", errors=True)
        for row, (name, _) in enumerate(cases):
            if errors[row] < 0:
                lines.append("%s 1 0 0" % name)
            else:
                flips = np.nonzero(np.array(decoded[row], dtype=np.uint8) ^ received[row])[0]
                lines.append(" ".join([name, "0", str(int(errors[row])), str(len(flips))] +
                                      [str(int(bit)) for bit in flips]))

    # the reader polls for the file, so it appears only when complete
    with open(target + ".part", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(target + ".part", target)


if __name__ == "__main__":
    main()
