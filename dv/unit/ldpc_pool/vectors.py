#!/usr/bin/env python3
"""Join a reference-model job file and its result file into the pool testbench's vector file.

Per job: a line '<limit> <magnitude> <ok> <iterations> <corrected>', then the 36 slot words as
read, then the 36 slot words after the decoder's writes, one 64-digit hex word a line, slot
byte 32w + j in bits 8j + 7 to 8j of word w.
"""

import sys

WORDS = 36
WORD_BYTES = 32


def words(slot_hex):
    data = bytes.fromhex(slot_hex)
    if len(data) != WORDS * WORD_BYTES:
        raise ValueError("a slot is 1,152 bytes")
    return [int.from_bytes(data[WORD_BYTES * w:WORD_BYTES * (w + 1)], "little") for w in range(WORDS)]


def main():
    jobs_path, results_path, out_path = sys.argv[1:4]
    jobs = [line.split() for line in open(jobs_path) if line.strip() and not line.startswith("#")]
    results = [line.split() for line in open(results_path) if line.strip()]
    if len(jobs) != len(results):
        raise ValueError(f"{len(jobs)} jobs and {len(results)} results")
    with open(out_path, "w") as out:
        out.write(f"{len(jobs)}\n")
        for job, result in zip(jobs, results):
            kind, limit, magnitude, slot = job
            status, iterations, corrected, _, after = result
            if kind != "hard":
                raise ValueError("the pool testbench takes hard jobs only")
            out.write(f"{limit} {magnitude} {1 if status == 'ok' else 0} {iterations} {corrected}\n")
            for word in words(slot) + words(after):
                out.write(f"{word:064x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
