#!/usr/bin/env python3
"""Reference model of the LDPC code and its decoder.

Job file, one job per line, '#' starts a comment line:
  hard <limit> <magnitude> <slot>     slot: 2,304 hex digits, slot bytes 0 to 1,151 in order
  llr <limit> <llrs>                  llrs: 9,216 hex digits, one 4-bit sign-magnitude LLR per bit,
                                      bit 0 first (8 = -0, f = -7)
  soft <limit> <magnitudes> <signs> <counts>
                                      magnitudes: 7 hex digits, the magnitude of strobe count 0 first
                                      signs: 2,304 hex digits, packed as a slot
                                      counts: 9,216 hex digits, one strobe count (0 to 6) per bit,
                                      bit 0 first
Result file, one line per job:
  <ok|fail> <iterations> <corrected> <words> <slot>
  words: 9 hex digits, bit w set when slot word w (256 bits) is written, 0 for llr jobs and
         1ffffffff (words 0 to 32) for soft jobs
  slot: 2,304 hex digits, the slot after the decoder's writes (hard), or the decided bits on
        success and the signs of the input on failure (llr and soft)
Message file for encode, one message per line: 2,052 hex digits (slot bytes 0 to 1,025).
"""

import argparse
import pathlib
import re
import sys

import numpy as np

Z = 144
ROWS = 7
COLS = 64
MSG_COLS = 57
N = Z * COLS
K = Z * MSG_COLS
SLOT_BYTES = N // 8
MSG_BYTES = K // 8
WORD_BYTES = 32
DECODED_WORDS = 33
POST_MAX = 63
CHK_MAX = 15
LLR_MAX = 7
ITER_MAX = 63
SOFT_COUNTS = 7
SOFT_WORDS = 144
SOFT_CHUNK = 64
SOFT_WRITTEN = (1 << DECODED_WORDS) - 1
DEFAULT_SOFT_MAG = (7, 6, 5, 4, 3, 2, 1)

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "doc" / "units" / "ldpc_table.rst"
PACKAGE = ROOT / "rtl" / "ldpc" / "pnf_ldpc_code_pkg.sv"


# code

def parse_table(path=TABLE):
    """Base matrix of the specification's table, -1 for an all-zero block."""
    shift = np.full((ROWS, COLS), -2, dtype=np.int64)
    text = pathlib.Path(path).read_text()
    tables = re.split(r"^\.\. list-table:: ", text, flags=re.M)[1:]
    for table in tables:
        title = re.match(r"Base matrix, block columns (\d+) to (\d+)", table)
        if not title:
            continue
        first, last = int(title.group(1)), int(title.group(2))
        records = [re.findall(r"^\s*- (.*?)\s*$", record, flags=re.M)
                   for record in re.split(r"^\s*\* ", table, flags=re.M)[1:]]
        header, body = records[0], records[1:]
        columns = [int(c) for c in header[1:]]
        if columns != list(range(first, last + 1)):
            raise ValueError(f"table of columns {first} to {last}: bad header")
        for cells in body:
            row = int(cells[0])
            if len(cells) != len(columns) + 1:
                raise ValueError(f"row {row} of columns {first} to {last}: {len(cells) - 1} entries")
            for column, cell in zip(columns, cells[1:]):
                if cell in ("\\-", "-"):
                    shift[row, column] = -1
                else:
                    value = int(cell)
                    if not 0 <= value < Z:
                        raise ValueError(f"shift {value} out of range at row {row}, column {column}")
                    shift[row, column] = value
    if (shift == -2).any():
        raise ValueError("the table does not give every entry of the base matrix")
    return shift


class Code:
    def __init__(self, shift=None):
        self.shift = parse_table() if shift is None else shift
        self.layers = []
        checks = np.arange(Z)[:, None]
        for row in range(ROWS):
            columns = np.flatnonzero(self.shift[row] >= 0)
            self.layers.append(columns[None, :] * Z + (checks + self.shift[row, columns][None, :]) % Z)
        self._dense = None

    @property
    def degrees(self):
        return [layer.shape[1] for layer in self.layers]

    def dense(self):
        if self._dense is None:
            h = np.zeros((ROWS * Z, N), dtype=np.uint8)
            for row, layer in enumerate(self.layers):
                np.put_along_axis(h[row * Z:(row + 1) * Z], layer, 1, axis=1)
            self._dense = h
        return self._dense

    def syndrome(self, bits):
        """Parity of every check, for one word or a batch of words."""
        bits = np.asarray(bits, dtype=np.uint8)
        return np.concatenate([np.bitwise_xor.reduce(bits[..., layer], axis=-1) for layer in self.layers], axis=-1)

    def encode(self, message):
        message = np.asarray(message, dtype=np.uint8).reshape(MSG_COLS, Z)
        lam = np.zeros((ROWS, Z), dtype=np.uint8)
        for row in range(ROWS):
            for column in np.flatnonzero(self.shift[row, :MSG_COLS] >= 0):
                lam[row] ^= np.roll(message[column], -self.shift[row, column])
        parity = np.zeros((ROWS, Z), dtype=np.uint8)
        parity[0] = np.bitwise_xor.reduce(lam, axis=0)
        parity[1] = lam[0] ^ np.roll(parity[0], -1)
        for row in range(1, 6):
            parity[row + 1] = lam[row] ^ parity[row] ^ (parity[0] if row == 3 else 0)
        return np.concatenate([message.reshape(-1), parity.reshape(-1)])

    def cycle_counts(self):
        """4-cycles and 6-cycles of H, from the base matrix."""
        s = self.shift
        pairs = {(a, b): np.flatnonzero((s[a] >= 0) & (s[b] >= 0))
                 for a in range(ROWS) for b in range(ROWS) if a != b}
        four = six = 0
        for a in range(ROWS):
            for b in range(ROWS):
                if a == b:
                    continue
                cols = pairs[(a, b)]
                diff = (s[a, cols] - s[b, cols]) % Z
                four += np.sum(diff[:, None] == diff[None, :]) - len(cols)
                for c in range(ROWS):
                    if c in (a, b):
                        continue
                    c1, c2, c3 = pairs[(a, b)], pairs[(b, c)], pairs[(c, a)]
                    d1 = (s[a, c1] - s[b, c1]) % Z
                    d2 = (s[b, c2] - s[c, c2]) % Z
                    d3 = (s[c, c3] - s[a, c3]) % Z
                    closed = ((d1[:, None, None] + d2[None, :, None] + d3[None, None, :]) % Z) == 0
                    distinct = ((c1[:, None, None] != c2[None, :, None])
                                & (c2[None, :, None] != c3[None, None, :])
                                & (c1[:, None, None] != c3[None, None, :]))
                    six += int(np.sum(closed & distinct))
        return int(four) // 4 * Z, six // 6 * Z


# slot packing

def slot_to_bits(slot):
    return np.unpackbits(np.frombuffer(bytes(slot), dtype=np.uint8))


def bits_to_slot(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def hard_llrs(bits, magnitude):
    # a hard magnitude of 0 is taken as 1
    magnitude = max(int(magnitude), 1)
    bits = np.asarray(bits, dtype=np.int64)
    return np.where(bits == 0, magnitude, -magnitude).astype(np.int64)


# soft input

def soft_combine(strobes):
    """Sign and strobe count of every bit from the reads of strobes 0 to SOFT_LEN, one row a strobe."""
    strobes = np.atleast_2d(np.asarray(strobes, dtype=np.uint8))
    signs = strobes[0].copy()
    counts = np.minimum(7, (strobes[1:] != signs).sum(axis=0)).astype(np.int64)
    return signs, counts


def soft_llrs(signs, counts, magnitudes):
    """Channel LLR (1 - 2 x sign) x magnitude[count] of every bit, a magnitude of 0 taken as 1."""
    table = np.maximum(1, np.asarray(magnitudes, dtype=np.int64))
    counts = np.asarray(counts, dtype=np.int64)
    if table.shape != (SOFT_COUNTS,) or table.max() > LLR_MAX:
        raise ValueError("a soft magnitude table holds 7 magnitudes of 0 to 7")
    if counts.min(initial=0) < 0 or counts.max(initial=0) >= SOFT_COUNTS:
        raise ValueError("strobe count outside 0 to 6")
    signs = np.asarray(signs, dtype=np.int64)
    return (1 - 2 * signs) * table[counts]


def soft_mag_from_register(value):
    """Magnitudes of strobe counts 0 to 6 from a SOFT_MAG register value."""
    return tuple((int(value) >> (3 * c)) & 7 for c in range(SOFT_COUNTS))


def store_words(signs, counts):
    """The 144 soft store words of a slot as integers: sign of chunk bit j in bit j, count in 64 + 3j."""
    words = []
    for w in range(SOFT_WORDS):
        value = 0
        for j in range(SOFT_CHUNK):
            bit = w * SOFT_CHUNK + j
            value |= int(signs[bit]) << j
            value |= int(counts[bit]) << (SOFT_CHUNK + 3 * j)
        words.append(value)
    return words


def store_unpack(words):
    """Signs and counts of a slot from its 144 soft store words."""
    if len(words) != SOFT_WORDS:
        raise ValueError(f"{len(words)} soft store words, expected {SOFT_WORDS}")
    signs = np.zeros(N, dtype=np.uint8)
    counts = np.zeros(N, dtype=np.int64)
    for w, value in enumerate(words):
        value = int(value)
        for j in range(SOFT_CHUNK):
            signs[w * SOFT_CHUNK + j] = (value >> j) & 1
            counts[w * SOFT_CHUNK + j] = (value >> (SOFT_CHUNK + 3 * j)) & 7
    return signs, counts


def soft_outcome(signs, result):
    """Slot words 0 to 32 that a soft job writes: the decided bits on success, the signs on failure."""
    bits = result.decided if result.success else np.asarray(signs, dtype=np.uint8)
    return bits_to_slot(bits)[:DECODED_WORDS * WORD_BYTES]


# decoder

class Result:
    def __init__(self, success, iterations, corrected, decided):
        self.success = success
        self.iterations = iterations
        self.corrected = corrected
        self.decided = decided


def decode_batch(code, llrs, limit):
    """Bit-exact layered normalized min-sum, one row of llrs per job."""
    llrs = np.atleast_2d(np.asarray(llrs, dtype=np.int64))
    if np.abs(llrs).max(initial=0) > LLR_MAX:
        raise ValueError("channel LLR outside -7 to +7")
    if not 0 <= int(limit) <= ITER_MAX:
        raise ValueError("iteration limit outside 0 to 63")
    limit = max(1, int(limit))
    jobs = llrs.shape[0]
    post = llrs.copy()
    check = [np.zeros((jobs, Z, d), dtype=np.int64) for d in code.degrees]
    active = np.arange(jobs)
    results = [None] * jobs

    for iteration in range(1, limit + 1):
        changed = np.zeros(len(active), dtype=bool)
        unsatisfied = np.zeros(len(active), dtype=bool)
        for row, layer in enumerate(code.layers):
            old = post[:, layer]
            q = np.clip(old - check[row], -POST_MAX, POST_MAX)
            negative = q < 0
            sign = np.bitwise_xor.reduce(negative, axis=2, keepdims=True)
            magnitude = np.abs(q)
            first = np.argmin(magnitude, axis=2)[..., None]
            m1 = np.take_along_axis(magnitude, first, axis=2)
            np.put_along_axis(magnitude, first, POST_MAX + 1, axis=2)
            m2 = magnitude.min(axis=2, keepdims=True)
            picked = np.where(np.arange(layer.shape[1]) == first, m2, m1)
            scaled = np.minimum(CHK_MAX, (3 * picked) // 4)
            new_check = np.where(negative ^ sign, -scaled, scaled)
            new = np.clip(q + new_check, -POST_MAX, POST_MAX)
            check[row] = new_check
            post[:, layer] = new
            hard = new < 0
            changed |= (hard != (old < 0)).any(axis=(1, 2))
            unsatisfied |= np.bitwise_xor.reduce(hard, axis=2).any(axis=1)

        done = ~changed & ~unsatisfied
        finish = done | (iteration == limit)
        for index in np.flatnonzero(finish):
            job = active[index]
            decided = (post[index] < 0).astype(np.uint8)
            if done[index]:
                channel = (llrs[job, :K] < 0)
                corrected = int(np.count_nonzero(decided[:K] != channel))
            else:
                corrected = 0
            results[job] = Result(bool(done[index]), iteration, corrected, decided)
        keep = ~finish
        active = active[keep]
        post = post[keep]
        check = [c[keep] for c in check]
        if len(active) == 0:
            break
    return results


def decode(code, llrs, limit):
    return decode_batch(code, llrs, limit)[0]


def hard_write(slot, result):
    """Slot after the decoder's writes and the mask of written words."""
    slot = bytearray(slot)
    written = 0
    if result.success:
        decided = bits_to_slot(result.decided)
        for word in range(DECODED_WORDS):
            span = slice(word * WORD_BYTES, (word + 1) * WORD_BYTES)
            if decided[span] != slot[span]:
                slot[span] = decided[span]
                written |= 1 << word
    return bytes(slot), written


# checks

def gf2_parity_solve(code, message):
    """Parity by a systematic solve over GF(2) with galois, independent of the accumulation."""
    import galois

    gf2 = galois.GF(2)
    h = code.dense()
    h_msg = gf2(h[:, :K])
    h_par = gf2(h[:, K:])
    reduced = np.concatenate([h_par, gf2.Identity(h_par.shape[0])], axis=1).row_reduce()
    if not np.array_equal(reduced[:, :h_par.shape[0]], gf2.Identity(h_par.shape[0])):
        raise ValueError("parity part of H is singular")
    inverse = reduced[:, h_par.shape[0]:]
    return inverse @ (h_msg @ gf2(np.asarray(message, dtype=np.uint8)))


def decode_scalar(code, llrs, limit):
    """The decoder algorithm check by check and variable by variable, to check decode_batch."""
    post = [int(x) for x in llrs]
    checks = [[[0] * len(layer[0]) for _ in range(Z)] for layer in code.layers]
    sat = lambda x, bound: max(-bound, min(bound, x))
    limit = max(1, int(limit))
    for iteration in range(1, limit + 1):
        changed = unsatisfied = False
        for row, layer in enumerate(code.layers):
            for k in range(Z):
                variables = [int(v) for v in layer[k]]
                q = [sat(post[v] - checks[row][k][j], POST_MAX) for j, v in enumerate(variables)]
                sign = 0
                for value in q:
                    sign ^= value < 0
                m1 = min(abs(value) for value in q)
                first = [abs(value) for value in q].index(m1)
                m2 = min(abs(value) for j, value in enumerate(q) if j != first)
                for j, v in enumerate(variables):
                    magnitude = min(CHK_MAX, (3 * (m2 if j == first else m1)) // 4)
                    checks[row][k][j] = -magnitude if sign ^ (q[j] < 0) else magnitude
                    new = sat(q[j] + checks[row][k][j], POST_MAX)
                    changed |= (new < 0) != (post[v] < 0)
                    post[v] = new
            for k in range(Z):
                parity = 0
                for v in layer[k]:
                    parity ^= post[v] < 0
                unsatisfied |= bool(parity)
        if not changed and not unsatisfied:
            return True, iteration, [int(x < 0) for x in post]
        if iteration == limit:
            return False, iteration, [int(x < 0) for x in post]


def package_matches(code, path=PACKAGE):
    """The generated RTL constants against the table and the layer schedule rule."""
    text = pathlib.Path(path).read_text()

    def constant(name):
        body = re.search(name + r" = '\{(.*?)\n  \};", text, flags=re.S).group(1)
        rows = {}
        for row, inner in re.findall(r"^    (\d+): '\{(.*?)^    \}", body, flags=re.S | re.M):
            rows[int(row)] = {int(k): int(v) for k, v in re.findall(r"(\d+): \d+'d(\d+)", inner)}
        if not rows:
            rows = {int(r): int(v, 16 if radix == "h" else 10)
                    for r, radix, v in re.findall(r"(\d+): \d+'([dh])([0-9a-f]+)", body)}
        return rows

    valid, shift = constant("LDPC_BASE_VALID"), constant("LDPC_BASE_SHIFT")
    degree, order, order_shift = constant("LDPC_ROW_DEG"), constant("LDPC_ROW_COL"), constant("LDPC_ROW_SHIFT")
    for row in range(ROWS):
        columns = np.flatnonzero(code.shift[row] >= 0)
        if valid[row] != sum(1 << int(c) for c in columns):
            return False
        if any(shift[row].get(int(c), 0) != code.shift[row, c] for c in columns):
            return False
        if any(k not in columns for k in shift[row]) or degree[row] != len(columns):
            return False
        listed = [order[row].get(k, 0) for k in range(len(columns))]
        next_col = 58 + row if row < ROWS - 1 else 57
        prev_col = 57 if row == 0 else 57 + row
        if sorted(listed) != list(columns) or listed[0] != next_col or listed[-1] != prev_col:
            return False
        if any(order_shift[row].get(k, 0) != code.shift[row, c] for k, c in enumerate(listed)):
            return False
    return True


def self_check(code, rng, count=20):
    """Checks of the code, encoder and decoder as (name, detail, passed)."""
    checks = []
    h = code.dense().astype(np.int64)
    checks.append(("row_degrees", f"{' '.join(map(str, code.degrees))}, 186 in all",
                   sum(code.degrees) == 186 and max(code.degrees) <= 27))
    column_weight = h.sum(axis=0).reshape(COLS, Z)
    checks.append(("column_weights", "3 for columns 0 to 57, 2 for 58 to 63",
                   (column_weight[:58] == 3).all() and (column_weight[58:] == 2).all()))
    adjacent = [np.intersect1d(code.layers[r][0] // Z, code.layers[(r + 1) % ROWS][0] // Z) for r in range(ROWS)]
    checks.append(("package_table", "the RTL package holds the table, each layer in schedule order",
                   package_matches(code)))
    checks.append(("layer_overlap", "consecutive layers share one block column",
                   all(len(a) == 1 for a in adjacent)))
    overlap = h @ h.T
    np.fill_diagonal(overlap, 0)
    checks.append(("no_4_cycle", "two checks share at most one variable", overlap.max() <= 1))
    four, six = code.cycle_counts()
    six_direct = int(np.trace(overlap @ overlap @ overlap) // 6 - np.sum(column_weight == 3))
    checks.append(("cycle_count", f"6-cycles of H: {six_direct} from the check graph, {six} from the base matrix",
                   four == 0 and six == six_direct))

    messages = rng.integers(0, 2, size=(count, K), dtype=np.uint8)
    words = np.array([code.encode(m) for m in messages])
    checks.append(("encode_hc", f"H c = 0 over GF(2) for {count} encoded words",
                   not ((h @ words.T.astype(np.int64)) % 2).any()))
    checks.append(("syndrome", "syndrome by layers agrees with H c", not code.syndrome(words).any()))
    solved = gf2_parity_solve(code, messages[:4].T).T
    checks.append(("encode_galois", "parity equals the galois systematic solve for 4 messages",
                   np.array_equal(np.asarray(solved), words[:4, K:])))

    slot = bytes(rng.integers(0, 256, size=SLOT_BYTES, dtype=np.uint8))
    bits = slot_to_bits(slot)
    checks.append(("slot_packing", "round trip, bit 0 is the MSB of byte 0",
                   bits_to_slot(bits) == slot and bits[0] == slot[0] >> 7 and bits[7] == slot[0] & 1))
    llrs = rng.integers(-LLR_MAX, LLR_MAX + 1, size=N)
    checks.append(("llr_hex", "LLR hex round trip", np.array_equal(llr_from_hex(llr_to_hex(llrs)), llrs)))

    clean = decode(code, hard_llrs(words[0], 4), 10)
    checks.append(("clean_slot", "a codeword succeeds in one iteration with nothing corrected",
                   clean.success and clean.iterations == 1 and clean.corrected == 0
                   and np.array_equal(clean.decided, words[0])))

    noisy = words.copy()
    for index in range(count):
        noisy[index, rng.choice(N, size=36, replace=False)] ^= 1
    batch = decode_batch(code, np.array([hard_llrs(w, 4) for w in noisy]), 63)
    single = [decode(code, hard_llrs(w, 4), 63) for w in noisy[:3]]
    checks.append(("batch_single", "batched and single decodes agree",
                   all(a.iterations == b.iterations and a.success == b.success and np.array_equal(a.decided, b.decided)
                       for a, b in zip(batch, single))))

    # scalar transcription against the vectorized decoder, hard and soft inputs, success and failure
    cases = [(hard_llrs(noisy[0], 4), 63), (hard_llrs(noisy[1], 2), 63),
             (rng.integers(-LLR_MAX, LLR_MAX + 1, size=N), 3)]
    soft = hard_llrs(words[2], 1) * rng.integers(0, LLR_MAX + 1, size=N)
    soft[rng.choice(N, size=300, replace=False)] *= -1
    cases.append((soft, 63))
    agree = True
    for llrs, limit in cases:
        fast = decode(code, llrs, limit)
        success, iterations, decided = decode_scalar(code, llrs, limit)
        agree &= fast.success == success and fast.iterations == iterations and list(fast.decided) == decided
    checks.append(("scalar_decoder", f"{len(cases)} jobs decode alike check by check", agree))

    good = [r for r in batch if r.success]
    checks.append(("success_codeword", "every success is a codeword",
                   all(not code.syndrome(r.decided).any() for r in good)))
    sent = sum(r.success and np.array_equal(r.decided, w) for r, w in zip(batch, words))
    checks.append(("design_load", f"36 errors decode to the sent word in {sent} of {count} slots", sent == count))
    corrected = [int(np.count_nonzero(noisy[i, :K] != words[i, :K])) for i in range(count)]
    checks.append(("corrected_count", "corrected count is the number of message bits in error",
                   all(r.corrected == c for r, c in zip(batch, corrected))))

    zero = decode(code, np.zeros(N, dtype=np.int64), 5)
    checks.append(("zero_llr", "all-zero LLRs decide 0 and succeed in one iteration",
                   zero.success and zero.iterations == 1 and not zero.decided.any()))
    failed = decode(code, hard_llrs(rng.integers(0, 2, size=N), 4), 3)
    checks.append(("fail_at_limit", "random input fails at its limit with nothing corrected",
                   not failed.success and failed.iterations == 3 and failed.corrected == 0))

    slot = bits_to_slot(noisy[0])
    written_slot, written = hard_write(slot, batch[0])
    decided_slot = bits_to_slot(words[0])
    cut = DECODED_WORDS * WORD_BYTES
    expected = sum(1 << w for w in range(DECODED_WORDS)
                   if slot[w * WORD_BYTES:(w + 1) * WORD_BYTES] != decided_slot[w * WORD_BYTES:(w + 1) * WORD_BYTES])
    checks.append(("hard_write", "success writes the changed words among 0 to 32",
                   written_slot[:cut] == decided_slot[:cut] and written_slot[cut:] == slot[cut:] and written == expected))

    # soft input
    reads = rng.integers(0, 2, size=(7, 64), dtype=np.uint8)
    signs, counts = soft_combine(reads)
    checks.append(("soft_combine", "strobe 0 gives the sign, each later strobe that differs adds 1",
                   np.array_equal(signs, reads[0]) and np.array_equal(counts, (reads[1:] != reads[0]).sum(axis=0))
                   and soft_combine(np.ones((1, 4), dtype=np.uint8))[1].tolist() == [0, 0, 0, 0]))
    table = (0, 7, 3, 1, 0, 5, 2)
    mapped = soft_llrs([0, 1, 0, 1, 0, 1, 0, 1, 1], [0, 0, 1, 1, 2, 3, 4, 5, 6], table)
    checks.append(("soft_mapping", "(1 - 2 x sign) x magnitude[count], magnitude 0 taken as 1",
                   mapped.tolist() == [1, -1, 7, -7, 3, -1, 1, -5, -2]
                   and soft_mag_from_register(0x0005_3977) == DEFAULT_SOFT_MAG))
    signs = rng.integers(0, 2, size=N, dtype=np.uint8)
    counts = rng.integers(0, SOFT_COUNTS, size=N)
    unpacked = store_unpack(store_words(signs, counts))
    checks.append(("store_words", "store word w holds the signs of bits 64w to 64w + 63 and their counts",
                   np.array_equal(unpacked[0], signs) and np.array_equal(unpacked[1], counts)
                   and store_words(np.eye(1, N, 65, dtype=np.uint8)[0], np.eye(1, N, 127, dtype=np.int64)[0] * 5)[1]
                   == (1 << 1) | (5 << (SOFT_CHUNK + 3 * 63))))

    clean_soft = decode(code, soft_llrs(words[3], np.zeros(N, dtype=np.int64), DEFAULT_SOFT_MAG), 10)
    checks.append(("soft_clean", "a codeword at count 0 succeeds in one iteration with nothing corrected",
                   clean_soft.success and clean_soft.iterations == 1 and clean_soft.corrected == 0))

    # errors of low confidence that hard decoding cannot correct
    soft_rng = np.random.default_rng(5)
    soft_cases = []
    for _ in range(4):
        word, strobe_reads = soft_slot(code, soft_rng, 200, 40, 6, 4)
        soft_cases.append((word,) + soft_combine(strobe_reads))
    soft_results = decode_batch(code, np.array([soft_llrs(s, c, DEFAULT_SOFT_MAG) for _, s, c in soft_cases]), 40)
    hard_results = decode_batch(code, np.array([hard_llrs(s, 4) for _, s, _ in soft_cases]), 40)
    checks.append(("soft_gain", "200 errors and 40 marginal bits within the strobes decode soft, not hard, in 4 slots",
                   all(r.success and np.array_equal(r.decided, w) for r, (w, _, _) in zip(soft_results, soft_cases))
                   and not any(r.success for r in hard_results)))
    checks.append(("soft_corrected", "corrected count is the message bits whose sign was wrong",
                   all(r.corrected == int(np.count_nonzero(s[:K] != w[:K]))
                       for r, (w, s, _) in zip(soft_results, soft_cases))))
    word, signs, counts = soft_cases[0]
    success, iterations, decided = decode_scalar(code, soft_llrs(signs, counts, DEFAULT_SOFT_MAG), 40)
    checks.append(("soft_scalar", "a soft job decodes alike check by check",
                   success == soft_results[0].success and iterations == soft_results[0].iterations
                   and decided == list(soft_results[0].decided)))

    wrong = signs.copy()
    wrong[soft_rng.choice(N, size=600, replace=False)] ^= 1
    soft_lines = [soft_line(40, DEFAULT_SOFT_MAG, signs, counts), soft_line(3, (0,) * 7, wrong, np.zeros(N, dtype=int))]
    soft_fields = [line.split() for line in run_jobs(code, soft_lines)]
    checks.append(("soft_job", "a soft job writes words 0 to 32, the decided bits on success and the signs on failure",
                   [f[:4] for f in soft_fields] == [["ok", str(soft_results[0].iterations),
                                                     str(soft_results[0].corrected), "1ffffffff"],
                                                    ["fail", "3", "0", "1ffffffff"]]
                   and bytes.fromhex(soft_fields[0][4]) == bits_to_slot(word)
                   and bytes.fromhex(soft_fields[1][4]) == bits_to_slot(wrong)))

    jobs = make_jobs(code, np.random.default_rng(3), 3, 36, 4, 63) + [f"llr 5 {llr_to_hex(cases[2][0])}"]
    lines = run_jobs(code, jobs)
    fields = [line.split() for line in lines]
    checks.append(("job_file", "job lines decode to result lines of five fields",
                   len(fields) == 4 and all(len(f) == 5 and len(f[4]) == 2 * SLOT_BYTES for f in fields)
                   and fields[3][0] == "fail" and fields[3][1] == "5"))
    return checks


def agreement(code, count, seed, max_errors=80, limit=ITER_MAX, magnitude=4):
    """Decode sampled slots with the model and with the ldpc package's min-sum decoder."""
    import scipy.sparse
    from ldpc import BpDecoder

    rng = np.random.default_rng(seed)
    reference = BpDecoder(scipy.sparse.csr_matrix(code.dense()), error_rate=36 / N, max_iter=limit,
                          bp_method="minimum_sum", ms_scaling_factor=0.75, schedule="serial",
                          input_vector_type="received_vector")
    errors = rng.integers(0, max_errors + 1, size=count)
    stats = {"slots": count, "both": 0, "agree": 0, "model": 0, "package": 0, "model_sent": 0, "package_sent": 0}
    for start in range(0, count, 64):
        words, received = [], []
        for e in errors[start:start + 64]:
            word = code.encode(rng.integers(0, 2, size=K, dtype=np.uint8))
            noisy = word.copy()
            noisy[rng.choice(N, size=e, replace=False)] ^= 1
            words.append(word)
            received.append(noisy)
        results = decode_batch(code, np.array([hard_llrs(r, magnitude) for r in received]), limit)
        for word, noisy, result in zip(words, received, results):
            decided = np.asarray(reference.decode(noisy), dtype=np.uint8)
            package_ok = bool(reference.converge)
            stats["model"] += result.success
            stats["package"] += package_ok
            stats["model_sent"] += result.success and np.array_equal(result.decided, word)
            stats["package_sent"] += package_ok and np.array_equal(decided, word)
            if result.success and package_ok:
                stats["both"] += 1
                stats["agree"] += np.array_equal(result.decided, decided)
    return stats


def sizing(code, slots, seed, loads=(0, 18, 36, 54, 72), magnitude=4, limit=ITER_MAX):
    """Iteration counts and failure rates at each load, one row per load."""
    rng = np.random.default_rng(seed)
    rows = []
    for errors in loads:
        llrs = []
        for _ in range(slots):
            word = code.encode(rng.integers(0, 2, size=K, dtype=np.uint8))
            word[rng.choice(N, size=errors, replace=False)] ^= 1
            llrs.append(hard_llrs(word, magnitude))
        iterations, failures = [], 0
        for start in range(0, slots, 128):
            for result in decode_batch(code, np.array(llrs[start:start + 128]), limit):
                iterations.append(result.iterations)
                failures += not result.success
        iterations = np.array(iterations)
        rows.append({"errors": errors, "slots": slots, "mean": float(iterations.mean()),
                     "p99": int(np.percentile(iterations, 99, method="higher")),
                     "max": int(iterations.max()), "failures": failures})
    return rows


def circulants_per_clock(degrees, mean_iterations, budget=144, margin=1.2, turnaround=1):
    """Smallest number of circulants per clock that keeps the average slot time in budget."""
    for width in range(1, max(degrees) + 1):
        clocks = sum(-(-d // width) + turnaround for d in degrees)
        if mean_iterations * clocks * margin <= budget:
            return width, clocks
    return None, None


# job files

def llr_from_hex(text):
    packed = np.frombuffer(bytes.fromhex(text), dtype=np.uint8).astype(np.int64)
    values = np.stack([packed >> 4, packed & 15], axis=1).reshape(-1)
    return np.where(values & 8, -(values & 7), values & 7)


def llr_to_hex(llrs):
    llrs = np.asarray(llrs, dtype=np.int64)
    values = np.where(llrs < 0, 8 | -llrs, llrs)
    return "".join(f"{v:x}" for v in values)


def parse_job(line):
    fields = line.split()
    if fields[0] == "hard" and len(fields) == 4:
        limit, magnitude = int(fields[1]), int(fields[2])
        slot = bytes.fromhex(fields[3])
        if len(slot) != SLOT_BYTES or not 0 <= magnitude <= LLR_MAX:
            raise ValueError("bad hard job")
        return "hard", limit, slot, hard_llrs(slot_to_bits(slot), magnitude)
    if fields[0] == "llr" and len(fields) == 3:
        if len(fields[2]) != N:
            raise ValueError("bad llr job")
        return "llr", int(fields[1]), None, llr_from_hex(fields[2])
    if fields[0] == "soft" and len(fields) == 5:
        magnitudes = [int(digit, 16) for digit in fields[2]]
        signs = bytes.fromhex(fields[3])
        if len(magnitudes) != SOFT_COUNTS or len(signs) != SLOT_BYTES or len(fields[4]) != N:
            raise ValueError("bad soft job")
        counts = np.array([int(digit, 16) for digit in fields[4]], dtype=np.int64)
        return "soft", int(fields[1]), signs, soft_llrs(slot_to_bits(signs), counts, magnitudes)
    raise ValueError(f"cannot parse job: {line[:40]}")


def format_result(kind, slot, llrs, result):
    if kind == "hard":
        out, written = hard_write(slot, result)
    else:
        bits = result.decided if result.success else (np.asarray(llrs) < 0).astype(np.uint8)
        out, written = bits_to_slot(bits), SOFT_WRITTEN if kind == "soft" else 0
    status = "ok" if result.success else "fail"
    return f"{status} {result.iterations} {result.corrected} {written:09x} {out.hex()}"


def run_jobs(code, lines):
    jobs = [parse_job(line) for line in lines if line.strip() and not line.startswith("#")]
    out = []
    limits = sorted({job[1] for job in jobs})
    results = [None] * len(jobs)
    for limit in limits:
        index = [i for i, job in enumerate(jobs) if job[1] == limit]
        for start in range(0, len(index), 64):
            part = index[start:start + 64]
            for i, result in zip(part, decode_batch(code, np.array([jobs[i][3] for i in part]), limit)):
                results[i] = result
    for job, result in zip(jobs, results):
        out.append(format_result(job[0], job[2], job[3], result))
    return out


def make_jobs(code, rng, count, errors, magnitude, limit):
    lines = []
    for _ in range(count):
        word = code.encode(rng.integers(0, 2, size=K, dtype=np.uint8))
        word[rng.choice(N, size=errors, replace=False)] ^= 1
        lines.append(f"hard {limit} {magnitude} {bits_to_slot(word).hex()}")
    return lines


def soft_line(limit, magnitudes, signs, counts):
    digits = "".join(f"{int(m):x}" for m in magnitudes)
    return f"soft {limit} {digits} {bits_to_slot(signs).hex()} {''.join(f'{int(c):x}' for c in counts)}"


def soft_slot(code, rng, errors, marginals, strobes, max_distance):
    """A codeword and its reads at strobes 0 to strobes, with soft errors and marginal bits of random distance.

    An error of distance d reads wrong at offsets below d, a marginal bit reads wrong from offset d on, and
    strobe k reads at offset k, so every distance above strobes lies beyond every strobe."""
    word = code.encode(rng.integers(0, 2, size=K, dtype=np.uint8))
    places = rng.choice(N, size=errors + marginals, replace=False)
    distances = rng.integers(1, max_distance + 1, size=errors + marginals)
    offsets = np.arange(strobes + 1)[:, None]
    wrong = np.zeros((strobes + 1, N), dtype=np.uint8)
    wrong[:, places[:errors]] = offsets < distances[None, :errors]
    wrong[:, places[errors:]] = offsets >= distances[None, errors:]
    return word, word[None, :] ^ wrong


def soft_agreement(code, count, seed, magnitudes=DEFAULT_SOFT_MAG, strobes=6, limit=40):
    """Soft jobs decoded by the model and by the ldpc package's min-sum decoder on the same LLRs."""
    import scipy.sparse
    from ldpc import BpDecoder

    rng = np.random.default_rng(seed)
    reference = BpDecoder(scipy.sparse.csr_matrix(code.dense()), error_rate=0.01, max_iter=limit,
                          bp_method="minimum_sum", ms_scaling_factor=0.75, schedule="serial",
                          input_vector_type="received_vector")
    stats = {"slots": count, "both": 0, "agree": 0, "model": 0, "package": 0, "model_sent": 0, "package_sent": 0,
             "hard": 0}
    loads = rng.integers(40, 241, size=count)
    for start in range(0, count, 64):
        words, signs_list, llrs = [], [], []
        for errors in loads[start:start + 64]:
            word, strobe_reads = soft_slot(code, rng, int(errors), int(errors) // 4, strobes, strobes + 2)
            signs, counts = soft_combine(strobe_reads)
            words.append(word)
            signs_list.append(signs)
            llrs.append(soft_llrs(signs, counts, magnitudes))
        results = decode_batch(code, np.array(llrs), limit)
        hard = decode_batch(code, np.array([hard_llrs(s, 4) for s in signs_list]), limit)
        for word, signs, channel, result, hard_result in zip(words, signs_list, llrs, results, hard):
            # the package takes a bit's LLR as log((1 - p) / p) and the received bit as its sign
            magnitude = np.abs(channel).astype(np.float64)
            reference.update_channel_probs(1.0 / (1.0 + np.exp(magnitude)))
            decided = np.asarray(reference.decode(signs.astype(np.uint8)), dtype=np.uint8)
            package_ok = bool(reference.converge)
            stats["hard"] += hard_result.success
            stats["model"] += result.success
            stats["package"] += package_ok
            stats["model_sent"] += result.success and np.array_equal(result.decided, word)
            stats["package_sent"] += package_ok and np.array_equal(decided, word)
            if result.success and package_ok:
                stats["both"] += 1
                stats["agree"] += np.array_equal(result.decided, decided)
    return stats


def report_sizing(code, args):
    """Prints the sizing figures; fails when the design load finds no decoder width."""
    print("magnitude  errors  slots  mean iterations  99th percentile  max  failures")
    designs = {}
    for magnitude in args.magnitudes:
        for row in sizing(code, args.slots, args.seed, loads=args.loads, magnitude=magnitude):
            print(f"{magnitude:9d}  {row['errors']:6d}  {row['slots']:5d}  {row['mean']:15.2f}  {row['p99']:15d}  "
                  f"{row['max']:3d}  {row['failures']:8d}")
            if row["errors"] == 36:
                designs[magnitude] = row
    print(f"row degrees {' '.join(map(str, code.degrees))}")
    status = 0
    for magnitude, design in designs.items():
        width, clocks = circulants_per_clock(code.degrees, design["mean"])
        print(f"magnitude {magnitude}, 36 errors:")
        if width is None:
            print("  no circulant count meets 144 clocks per slot with 20% margin")
            status |= magnitude == 4
            continue
        print("  circulants per clock  clocks per iteration  average slot  with 20% margin")
        candidates = sorted({-(-max(code.degrees) // p) for p in range(1, 5)} | {width - 1, width})
        for candidate in candidates:
            per_iteration = sum(-(-d // candidate) + 1 for d in code.degrees)
            print(f"  {candidate:19d}  {per_iteration:20d}  {design['mean'] * per_iteration:12.1f}  "
                  f"{design['mean'] * per_iteration * 1.2:15.1f}")
        print(f"  circulants per clock {width}, {clocks} clocks per iteration, average slot "
              f"{design['mean'] * clocks:.1f} clocks ({design['mean'] * clocks * 1.2:.1f} with 20% margin), "
              f"99th percentile {design['p99'] * clocks} clocks")
        print(f"  hard iteration limit reset value {design['p99']}")
    return status


def main():
    parser = argparse.ArgumentParser(description="LDPC reference model", formatter_class=argparse.RawDescriptionHelpFormatter,
                                     epilog=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("decode", help="decode a job file")
    run.add_argument("jobs")
    run.add_argument("results")
    enc = sub.add_parser("encode", help="encode a message file into slots")
    enc.add_argument("messages")
    enc.add_argument("slots")
    gen = sub.add_parser("jobs", help="write hard jobs of random codewords with random bit errors")
    gen.add_argument("out")
    gen.add_argument("--count", type=int, default=16)
    gen.add_argument("--errors", type=int, default=36)
    gen.add_argument("--magnitude", type=int, default=4)
    gen.add_argument("--limit", type=int, default=ITER_MAX)
    gen.add_argument("--seed", type=int, default=1)
    sub.add_parser("check", help="run the self-checks")
    agree = sub.add_parser("agree", help="compare decoded codewords with the ldpc package")
    agree.add_argument("--slots", type=int, default=1000)
    agree.add_argument("--seed", type=int, default=1)
    agree.add_argument("--soft", action="store_true", help="soft jobs of six strobes at the reset magnitudes")
    soft = sub.add_parser("softjobs", help="write soft jobs of random codewords read at strobes 0 to 6")
    soft.add_argument("out")
    soft.add_argument("--count", type=int, default=16)
    soft.add_argument("--errors", type=int, default=120)
    soft.add_argument("--limit", type=int, default=40)
    soft.add_argument("--seed", type=int, default=1)
    size = sub.add_parser("sizing", help="iteration counts at the design load and the circulants per clock")
    size.add_argument("--slots", type=int, default=2000)
    size.add_argument("--seed", type=int, default=1)
    size.add_argument("--loads", type=int, nargs="+", default=[0, 18, 36, 54, 72])
    size.add_argument("--magnitudes", type=int, nargs="+", default=[4])
    args = parser.parse_args()

    code = Code()
    if args.command == "decode":
        lines = pathlib.Path(args.jobs).read_text().splitlines()
        pathlib.Path(args.results).write_text("\n".join(run_jobs(code, lines)) + "\n")
    elif args.command == "encode":
        out = []
        for line in pathlib.Path(args.messages).read_text().split():
            message = bytes.fromhex(line)
            if len(message) != MSG_BYTES:
                raise ValueError("a message is 1,026 bytes")
            out.append(bits_to_slot(code.encode(slot_to_bits(message))).hex())
        pathlib.Path(args.slots).write_text("\n".join(out) + "\n")
    elif args.command == "jobs":
        rng = np.random.default_rng(args.seed)
        lines = make_jobs(code, rng, args.count, args.errors, args.magnitude, args.limit)
        pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    elif args.command == "softjobs":
        rng = np.random.default_rng(args.seed)
        lines = []
        for _ in range(args.count):
            _, strobe_reads = soft_slot(code, rng, args.errors, args.errors // 4, 6, 8)
            lines.append(soft_line(args.limit, DEFAULT_SOFT_MAG, *soft_combine(strobe_reads)))
        pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    elif args.command == "agree" and args.soft:
        stats = soft_agreement(code, args.slots, args.seed)
        rate = stats["agree"] / stats["both"] if stats["both"] else 0.0
        print(f"soft slots {stats['slots']} (40 to 240 errors and a quarter as many marginal bits, distances 1 to 8, "
              f"six strobes), hard decodes of the signs {stats['hard']}")
        print(f"model decodes {stats['model']} ({stats['model_sent']} to the sent word), ldpc package decodes "
              f"{stats['package']} ({stats['package_sent']} to the sent word)")
        print(f"both decode {stats['both']}, same codeword {stats['agree']}, agreement {100 * rate:.2f}%")
        return 0 if stats["both"] and stats["agree"] == stats["both"] else 1
    elif args.command == "agree":
        stats = agreement(code, args.slots, args.seed)
        rate = stats["agree"] / stats["both"] if stats["both"] else 0.0
        print(f"slots {stats['slots']} (0 to 80 errors), model decodes {stats['model']} "
              f"({stats['model_sent']} to the sent word), ldpc package decodes {stats['package']} "
              f"({stats['package_sent']} to the sent word)")
        print(f"both decode {stats['both']}, same codeword {stats['agree']}, agreement {100 * rate:.2f}%")
        return 0 if stats["both"] and stats["agree"] == stats["both"] else 1
    elif args.command == "sizing":
        return report_sizing(code, args)
    else:
        checks = self_check(code, np.random.default_rng(1))
        for name, detail, passed in checks:
            print(f"{'PASS' if passed else 'FAIL'} {name} ({detail})")
        failed = sum(not p for _, _, p in checks)
        print(f"{len(checks) - failed} passed, {failed} failed")
        return 1 if failed else 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
