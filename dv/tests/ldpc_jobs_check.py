#!/usr/bin/env python3
"""Check the LDPC decoder jobs and programmed LDPC slots of one top-level test
against the bit-exact model.

usage: ldpc_jobs_check.py PREFIX
       ldpc_jobs_check.py --bounds

--bounds checks the error counts on which the reference model's LDPC rules
rest: 12 random errors in the message bits decode, 300 random errors in the
slot fail, and an erased slot fails, at hard magnitude 4 and iteration limits
10 (the reset value) and 12.

PREFIX.ldpc_jobs holds one line per decoder job, as the job monitor saw it at
the pool's ports:

    J number ch buf slot kind magnitude limit fail iterations corrected
      reads cycle WORDS writes [word data]... [! problem]

WORDS is the 36 page-buffer words the job read, each as 64 hex digits, most
significant first, with no space between words. Each write gives the slot word
(0 to 35) and the 64 hex digits written.

Combine jobs (kind 2) and soft decode jobs (kind 3) have lines of their own:

    C number ch buf slot kind strobe0 fail iterations corrected reads cycle
      WORDS writes [word data]... [! problem]
    S number ch buf slot kind MAGNITUDES limit fail iterations corrected
      loaded cycle STORE writes [word data]... [! problem]

MAGNITUDES is the job's magnitude table, one hex digit per strobe count, count
0 first. STORE is the 144 soft store words the decoder loaded, 64 hex digits
each. A combine job must read the whole slot and end with fail 1, 0
iterations, 0 corrected and no write. The signs and counts of a soft job's
input must follow, by the combine rule, from the slot words that the combine
jobs of its slot read since the last one of strobe 0, and its outcome and
writes (every word 0 to 32) must equal the model's decode of that input.

PREFIX.ldpc_programs holds one line per programmed LDPC slot, as the NAND
array holds it after descrambling:

    P page ch ce lun block page slot BYTES

BYTES is the 1,152 slot bytes in slot order, two hex digits each.

Any mismatch, unreadable line or missing input fails the check.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

SLOT_BYTES = 1152
WORD_BYTES = 32
WORDS = SLOT_BYTES // WORD_BYTES
MESSAGE_BITS = 8208
HARD_KINDS = (0, 1)
COMBINE_KIND = 2
SOFT_KIND = 3
STORE_WORDS = 144
STORE_COUNTS = 7
SOFT_WRITTEN_WORDS = 33


def slot_of_words(text):
    if len(text) != 64 * WORDS:
        raise ValueError("slot holds %d hex digits, expected %d" % (len(text), 64 * WORDS))
    data = bytearray()
    for w in range(WORDS):
        data += bytes.fromhex(text[64 * w:64 * (w + 1)])[::-1]
    return bytes(data)


def word_of(data, w):
    return data[WORD_BYTES * w:WORD_BYTES * (w + 1)]


def store_of_words(text):
    if len(text) != 64 * STORE_WORDS:
        raise ValueError("store input holds %d hex digits, expected %d" % (len(text), 64 * STORE_WORDS))
    return [int(text[64 * w:64 * (w + 1)], 16) for w in range(STORE_WORDS)]


def read_writes(fields, first):
    count = int(fields[first])
    if len(fields) != first + 1 + 2 * count:
        raise ValueError("%d fields after %d writes" % (len(fields), count))
    writes, twice = {}, None
    for i in range(count):
        word = int(fields[first + 1 + 2 * i])
        if word in writes:
            twice = twice or "word %d written twice" % word
        writes[word] = bytes.fromhex(fields[first + 2 + 2 * i])[::-1]
    return writes, twice


def read_jobs(path, report):
    """Hard jobs, combine jobs and soft jobs of a dump, in its order."""
    jobs, combines, softs, bad = [], [], [], 0
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            line = line.rstrip("\n")
            if not line:
                continue
            try:
                head, _, note = line.partition(" ! ")
                fields = head.split()
                if fields[0] == "J":
                    values = [int(x) for x in fields[1:13]]
                    loaded = slot_of_words(fields[13])
                    writes, twice = read_writes(fields, 14)
                    jobs.append((values, loaded, writes, note or twice))
                elif fields[0] == "C":
                    values = [int(x) for x in fields[1:12]]
                    loaded = slot_of_words(fields[12])
                    writes, twice = read_writes(fields, 13)
                    combines.append((values, loaded, writes, note or twice))
                elif fields[0] == "S":
                    values = [int(x) for x in fields[1:6]]
                    magnitudes = [int(digit, 16) for digit in fields[6]]
                    if len(magnitudes) != STORE_COUNTS:
                        raise ValueError("%d magnitudes" % len(magnitudes))
                    values += [int(x) for x in fields[7:13]]
                    store = store_of_words(fields[13])
                    writes, twice = read_writes(fields, 14)
                    softs.append((values, magnitudes, store, writes, note or twice))
                else:
                    raise ValueError("not a job line")
            except (ValueError, IndexError) as error:
                report("line %d: unreadable job line (%s)" % (number, error))
                bad += 1
    return jobs, combines, softs, bad


def check_jobs(path, model, report):
    jobs, combines, softs, bad = read_jobs(path, report)
    code = model.Code()
    bad += check_combines(combines, report)
    bad += check_softs(softs, combines, model, code, report)

    # decode in batches of one magnitude and limit
    expected = [None] * len(jobs)
    groups = {}
    for index, (values, loaded, writes, note) in enumerate(jobs):
        kind, magnitude, limit, reads = values[4], values[5], values[6], values[10]
        if note or reads != WORDS or kind not in HARD_KINDS:
            continue
        groups.setdefault((magnitude, limit), []).append(index)
    for (magnitude, limit), members in groups.items():
        for start in range(0, len(members), 64):
            part = members[start:start + 64]
            llrs = np.array([model.hard_llrs(model.slot_to_bits(jobs[i][1]), magnitude) for i in part])
            for i, result in zip(part, model.decode_batch(code, llrs, limit)):
                expected[i] = result

    for index, (values, loaded, writes, note) in enumerate(jobs):
        (job, ch, buf, slot, kind, magnitude, limit, fail, iterations, corrected, reads, cycle) = values
        where = "job %d (ch %d buffer %d slot %d kind %d, taken at clock %d)" % (job, ch, buf, slot, kind, cycle)
        problem = None
        if note:
            problem = note
        elif reads != WORDS:
            problem = "read %d words of the slot" % reads
        elif kind not in HARD_KINDS:
            problem = "kind %d has no model here" % kind
        if problem:
            report("%s: %s" % (where, problem))
            bad += 1
            continue
        want = expected[index]
        got = (bool(fail), iterations, corrected)
        model_says = (not want.success, want.iterations, want.corrected)
        if got != model_says:
            report("%s: fail %d, %d iterations, %d corrected; the model gives fail %d, %d iterations, %d corrected"
                   % (where, got[0], got[1], got[2], model_says[0], model_says[1], model_says[2]))
            bad += 1
            continue
        out, mask = model.hard_write(loaded, want)
        expected_writes = {w: word_of(out, w) for w in range(WORDS) if mask >> w & 1}
        if writes != expected_writes:
            missing = sorted(set(expected_writes) - set(writes))
            extra = sorted(set(writes) - set(expected_writes))
            wrong = sorted(w for w in set(writes) & set(expected_writes) if writes[w] != expected_writes[w])
            report("%s: written words differ from the model's, missing %s, extra %s, wrong data %s"
                   % (where, missing, extra, wrong))
            bad += 1
    return len(jobs), len(combines), len(softs), bad


def check_combines(combines, report):
    bad = 0
    for values, loaded, writes, note in combines:
        job, ch, buf, slot, kind, strobe0, fail, iterations, corrected, reads, cycle = values
        where = "combine job %d (ch %d buffer %d slot %d strobe0 %d, taken at clock %d)" % (job, ch, buf, slot,
                                                                                           strobe0, cycle)
        problem = note
        if not problem and reads != WORDS:
            problem = "read %d words of the slot" % reads
        if not problem and (fail, iterations, corrected) != (1, 0, 0):
            problem = "result fail %d, %d iterations, %d corrected, not fail 1, 0, 0" % (fail, iterations, corrected)
        if not problem and writes:
            problem = "wrote words %s" % sorted(writes)
        if problem:
            report("%s: %s" % (where, problem))
            bad += 1
    return bad


def combined_input(model, combines, ch, buf, slot, before):
    """Signs and counts that the combine jobs of one slot, up to job number before, leave in the store."""
    reads = []
    for values, loaded, writes, note in combines:
        job, c, b, s, strobe0 = values[:4] + [values[5]]
        if (c, b, s) != (ch, buf, slot) or job >= before:
            continue
        if strobe0:
            reads = []
        reads.append(model.slot_to_bits(loaded))
    if not reads or len(reads) > STORE_COUNTS:
        return None, "%d combine jobs since strobe 0" % len(reads)
    return model.soft_combine(np.array(reads)) + (None,)


def check_softs(softs, combines, model, code, report):
    bad = 0
    problems, inputs = {}, {}
    for index, (values, magnitudes, store, writes, note) in enumerate(softs):
        job, ch, buf, slot, kind, limit, fail, iterations, corrected, loaded, cycle = values
        if note:
            problems[index] = note
            continue
        if loaded != STORE_WORDS:
            problems[index] = "loaded %d store words" % loaded
            continue
        signs, counts = model.store_unpack(store)
        if counts.max() >= STORE_COUNTS:
            problems[index] = "a strobe count of 7 in its input"
            continue
        want_signs, want_counts, why = combined_input(model, combines, ch, buf, slot, job)
        if why:
            problems[index] = "no input to compare with, " + why
            continue
        differ = np.flatnonzero((want_signs != signs) | (want_counts != counts))
        if len(differ):
            j = int(differ[0])
            problems[index] = ("%d input bits differ from the combined strobes, first bit %d: sign %d count %d, "
                               "combined sign %d count %d" % (len(differ), j, signs[j], counts[j], want_signs[j],
                                                              want_counts[j]))
            continue
        inputs[index] = (signs, model.soft_llrs(signs, counts, magnitudes))

    expected = {}
    groups = {}
    for index in inputs:
        groups.setdefault(softs[index][0][5], []).append(index)
    for limit, members in groups.items():
        for start in range(0, len(members), 64):
            part = members[start:start + 64]
            for i, result in zip(part, model.decode_batch(code, np.array([inputs[i][1] for i in part]), limit)):
                expected[i] = result

    for index, (values, magnitudes, store, writes, note) in enumerate(softs):
        job, ch, buf, slot, kind, limit, fail, iterations, corrected, loaded, cycle = values
        where = "soft job %d (ch %d buffer %d slot %d, taken at clock %d)" % (job, ch, buf, slot, cycle)
        if index in problems:
            report("%s: %s" % (where, problems[index]))
            bad += 1
            continue
        want = expected[index]
        got = (bool(fail), iterations, corrected)
        model_says = (not want.success, want.iterations, want.corrected)
        if got != model_says:
            report("%s: fail %d, %d iterations, %d corrected; the model gives fail %d, %d iterations, %d corrected"
                   % (where, got[0], got[1], got[2], model_says[0], model_says[1], model_says[2]))
            bad += 1
            continue
        out = model.soft_outcome(inputs[index][0], want)
        expected_writes = {w: word_of(out, w) for w in range(SOFT_WRITTEN_WORDS)}
        if writes != expected_writes:
            missing = sorted(set(expected_writes) - set(writes))
            extra = sorted(set(writes) - set(expected_writes))
            wrong = sorted(w for w in set(writes) & set(expected_writes) if writes[w] != expected_writes[w])
            report("%s: written words differ from the model's, missing %s, extra %s, wrong data %s"
                   % (where, missing, extra, wrong))
            bad += 1
    return bad


def check_programs(path, model, report):
    checked, bad = 0, 0
    code = model.Code()
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] != "P" or len(fields) != 9:
                    raise ValueError("not a program line")
                page, ch, ce, lun, block, page_number, slot = (int(x) for x in fields[1:8])
                data = bytes.fromhex(fields[8])
                if len(data) != SLOT_BYTES:
                    raise ValueError("%d slot bytes" % len(data))
            except ValueError as error:
                report("line %d: unreadable program line (%s)" % (number, error))
                bad += 1
                continue
            checked += 1
            bits = model.slot_to_bits(data)
            if not np.array_equal(code.encode(bits[:MESSAGE_BITS]), bits):
                report("ch %d ce %d lun %d block %d page %d slot %d: the array slot is not the model's codeword of its message"
                       % (ch, ce, lun, block, page_number, slot))
                bad += 1
    return checked, bad


def check_bounds(model):
    code = model.Code()
    rng = np.random.default_rng(1)
    failures = 0

    def batch(errors, span, count):
        llrs = []
        for _ in range(count):
            bits = code.encode(rng.integers(0, 2, model.K).astype(np.uint8))
            bits[rng.choice(span, errors, replace=False)] ^= 1
            llrs.append(model.hard_llrs(bits, 4))
        return np.array(llrs)

    erased = model.hard_llrs(np.ones(model.N, dtype=np.uint8), 4)[None, :]
    sure, failing = batch(12, model.K, 200), batch(300, model.N, 100)
    for limit in (10, 12):
        decoded = sum(r.success for r in model.decode_batch(code, sure, limit))
        worst = max(r.iterations for r in model.decode_batch(code, sure, limit))
        failed = sum(not r.success for r in model.decode_batch(code, failing, limit))
        erased_failed = not model.decode_batch(code, erased, limit)[0].success
        print("limit %d: %d of 200 slots with 12 errors decoded (at most %d iterations), %d of 100 with 300 errors "
              "failed, erased slot %s" % (limit, decoded, worst, failed, "failed" if erased_failed else "decoded"))
        failures += (decoded != 200) + (failed != 100) + (not erased_failed)
    print("LDPC_BOUNDS %s" % ("hold" if failures == 0 else "do not hold"))
    return 1 if failures else 0


def main():
    if sys.argv[1:] == ["--bounds"]:
        import pnf_ldpc_ref as model
        return check_bounds(model)
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    prefix = sys.argv[1]
    label = os.path.basename(prefix)
    jobs_path = prefix + ".ldpc_jobs"
    programs_path = prefix + ".ldpc_programs"
    if not os.path.exists(jobs_path) and not os.path.exists(programs_path):
        print("LDPC_JOBS %s: no LDPC jobs or programmed LDPC pages were dumped, nothing could be checked" % label)
        return 1
    try:
        import pnf_ldpc_ref as model
    except Exception as error:
        print("LDPC_JOBS %s: the bit-exact model cannot run (%s)" % (label, error))
        return 1

    reported = []

    def report(text):
        reported.append(text)
        if len(reported) <= 20:
            print(text)

    jobs, combines, softs, bad_jobs, slots, bad_slots = 0, 0, 0, 0, 0, 0
    if os.path.exists(jobs_path):
        jobs, combines, softs, bad_jobs = check_jobs(jobs_path, model, report)
    if os.path.exists(programs_path):
        slots, bad_slots = check_programs(programs_path, model, report)
    print("LDPC_JOBS %s: %d decoder jobs checked, %d combine jobs, %d soft decode jobs, %d differ from the model; "
          "%d programmed slots checked, %d not codewords"
          % (label, jobs, combines, softs, bad_jobs, slots, bad_slots))
    return 1 if bad_jobs or bad_slots else 0


if __name__ == "__main__":
    sys.exit(main())
