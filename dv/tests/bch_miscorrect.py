#!/usr/bin/env python3
"""Write slot error patterns that galois decodes to a codeword other than the programmed one.

Each input line is a name, a t_level, a seed, a flip count f and a metadata
flag. The pattern is the codeword of a message with one or two set data bits (and one
set metadata bit when the flag is 1), with f further bits flipped. Added
to the programmed codeword it lies within f <= t bits of another codeword, so a
decoder takes it there. Each output line is the name, the t_level and the
pattern as bit numbers of the codeword stream, which is the input format of
bch_decide.py.
"""
import os
import sys

import galois
import numpy as np

FULL_N = 2**14 - 1
MSG_BITS = 8208
DATA_BITS = 8192


def main():
    source, target = sys.argv[1], sys.argv[2]
    requests = {}
    with open(source) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                requests.setdefault(int(fields[1]), []).append((fields[0], [int(value) for value in fields[2:5]]))

    field = galois.GF(2**14)
    lines = []
    for level, cases in sorted(requests.items()):
        code = galois.BCH(FULL_N, d=16 * level + 1, extension_field=field)
        n = MSG_BITS + FULL_N - code.k
        for name, (seed, flips, meta) in cases:
            generator = np.random.default_rng(seed)
            message = np.zeros(MSG_BITS, dtype=np.uint8)
            ones = generator.choice(DATA_BITS, size=int(generator.integers(1, 3)), replace=False)
            message[ones] = 1
            if meta:
                message[DATA_BITS + int(generator.integers(MSG_BITS - DATA_BITS))] = 1
            pattern = np.array(code.encode(galois.GF2(message)), dtype=np.uint8)
            pattern[generator.choice(n, size=flips, replace=False)] ^= 1
            bits = np.nonzero(pattern)[0]
            lines.append(" ".join([name, str(level)] + [str(int(bit)) for bit in bits]))

    # the reader polls for the file, so it appears only when complete
    with open(target + ".part", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(target + ".part", target)


if __name__ == "__main__":
    main()
