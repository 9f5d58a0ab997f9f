#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

# CODE
N = 544
K = 514
PARITY = N - K
T = 15
M = 10
FIELD_POLY = 0x409  # x^10 + x^3 + 1
CODEWORD_BITS = N * M
BER_LANE = 2.4e-4

EXP = np.zeros(2 * 1023, dtype=np.int64)
LOG = np.zeros(1024, dtype=np.int64)
value = 1
for power in range(1023):
    EXP[power] = value
    LOG[value] = power
    value <<= 1
    if value & 0x400:
        value ^= FIELD_POLY
EXP[1023:] = EXP[:1023]


def gf_mul(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    product = EXP[(LOG[a] + LOG[b]) % 1023]
    return np.where((a == 0) | (b == 0), 0, product)


# Generator coefficients g[0..30], g[i] the coefficient of x^i
def generator():
    poly = np.array([1], dtype=np.int64)
    for i in range(PARITY):
        shifted = np.concatenate(([0], poly))
        scaled = np.concatenate((gf_mul(poly, EXP[i]), [0]))
        poly = shifted ^ scaled
    return poly


GENERATOR = generator()


# Systematic encoder over a batch. payload[:, 0] is the first symbol in time,
# the coefficient of x^543, and parity[:, 0] the coefficient of x^29.
def encode(payload):
    payload = np.atleast_2d(np.asarray(payload, dtype=np.int64))
    register = np.zeros((payload.shape[0], PARITY), dtype=np.int64)  # register[:, i] holds x^i
    for step in range(K):
        feedback = payload[:, step] ^ register[:, PARITY - 1]
        register[:, 1:] = register[:, :-1]
        register[:, 0] = 0
        register ^= gf_mul(feedback[:, None], GENERATOR[None, :PARITY])
    return np.concatenate((payload, register[:, ::-1]), axis=1)


def syndromes(word):
    word = np.asarray(word, dtype=np.int64)
    degrees = np.arange(N - 1, -1, -1)
    result = []
    for j in range(PARITY):
        terms = gf_mul(word, EXP[(j * degrees) % 1023])
        result.append(int(np.bitwise_xor.reduce(terms)))
    return result


# BITS
# A segment is a run of stream bits. Bit i of its integer is bit i of the
# segment in time, so symbol k of a codeword is (value >> 10k) & 0x3FF.
def symbols_to_int(symbols):
    value = 0
    for k, symbol in enumerate(symbols):
        value |= int(symbol) << (M * k)
    return value


def hex_of(value, bits):
    return format(value, "x").zfill((bits + 3) // 4)


class Stream:
    def __init__(self, name, p, seed):
        self.name = name
        self.p = p
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.segments = []
        self.bits = 0
        self.codewords = 0
        self.true_offset = None

    # Bits that are not a codeword, noisy or not
    def junk(self, bits, fill="random", ber=0.0):
        if fill == "random":
            value = int.from_bytes(self.rng.bytes((bits + 7) // 8), "little") & ((1 << bits) - 1)
        elif fill == "ones":
            value = (1 << bits) - 1
        else:
            value = 0
        self.segments.append(("B", bits, value, self.bit_noise(bits, ber), None))
        self.bits += bits

    # A codeword: tx, its errors as {symbol: pattern}, what the decoder must
    # deliver (T the transmitted codeword, M the other codeword, X unknown) and
    # the other codeword.
    def codeword(self, tx, errors, expect="T", other=None):
        if self.true_offset is None:
            self.true_offset = self.bits % CODEWORD_BITS
        errors = {k: v for k, v in errors.items() if v}
        if expect == "T" and len(errors) > T:
            expect = "X"
        self.segments.append((expect, CODEWORD_BITS, symbols_to_int(tx), errors,
                              None if other is None else symbols_to_int(other)))
        self.bits += CODEWORD_BITS
        self.codewords += 1

    def payload(self, count=1, kind="random"):
        if kind == "zero":
            return np.zeros((count, K), dtype=np.int64)
        if kind == "ones":
            return np.full((count, K), 0x3FF, dtype=np.int64)
        return self.rng.integers(0, 1024, size=(count, K))

    # Random symbol errors at distinct positions with nonzero patterns
    def symbol_errors(self, count, positions=None):
        if positions is None:
            positions = self.rng.choice(N, size=count, replace=False)
        return {int(k): int(self.rng.integers(1, 1024)) for k in positions}

    # Independent bit errors as symbol patterns
    def bit_noise(self, bits, ber):
        errors = {}
        if ber <= 0.0:
            return errors
        count = self.rng.binomial(bits, ber)
        for bit in self.rng.choice(bits, size=count, replace=False):
            errors[int(bit) // M] = errors.get(int(bit) // M, 0) ^ (1 << (int(bit) % M))
        return errors

    # Runs of bit errors, each bit of a run wrong with probability one half
    # and the first always, as a DFE's error propagation leaves them.
    def bursts(self, runs, longest, symbol_limit=T):
        while True:
            errors = {}
            for _ in range(runs):
                length = int(self.rng.integers(1, longest + 1))
                start = int(self.rng.integers(0, CODEWORD_BITS - length))
                for bit in range(start, start + length):
                    if bit == start or self.rng.random() < 0.5:
                        errors[bit // M] = errors.get(bit // M, 0) ^ (1 << (bit % M))
            errors = {k: v for k, v in errors.items() if v}
            if len(errors) <= symbol_limit:
                return errors

    def write(self, folder):
        path = folder / f"{self.name}.str"
        with open(path, "w") as handle:
            handle.write(f"CASE {self.name}\n")
            handle.write(f"P {self.p}\n")
            handle.write(f"SEED {self.seed}\n")
            handle.write(f"OFFSET {self.true_offset if self.true_offset is not None else -1}\n")
            handle.write(f"BITS {self.bits}\n")
            handle.write(f"CODEWORDS {self.codewords}\n")
            for kind, bits, value, errors, other in self.segments:
                handle.write(f"S {kind} {bits} {len(errors)} {hex_of(value, bits)}\n")
                for k in sorted(errors):
                    handle.write(f"E {k} {errors[k]:x}\n")
                if other is not None:
                    handle.write(f"O {hex_of(other, bits)}\n")
            handle.write("END\n")
        return path


# CASES
def clean_start(stream, count=6):
    for tx in encode(stream.payload(count)):
        stream.codeword(tx, {})


def case_mix(stream, count):
    clean_start(stream)
    for tx in encode(stream.payload(count)):
        stream.codeword(tx, stream.symbol_errors(int(stream.rng.integers(0, T + 1))))


def weight_31_difference(stream):
    while True:
        message = np.zeros(K, dtype=np.int64)
        message[int(stream.rng.integers(0, K))] = int(stream.rng.integers(1, 1024))
        difference = encode(message)[0]
        if np.count_nonzero(difference) == PARITY + 1:
            return difference


def case_correct(stream):
    clean_start(stream)
    tx_block = encode(stream.payload(200))
    tx_iter = iter(tx_block)

    # every count from 0 to 15
    for count in range(T + 1):
        stream.codeword(next(tx_iter), stream.symbol_errors(count))

    # 15 errors packed into each word
    for word in range(17):
        positions = stream.rng.choice(np.arange(32 * word, 32 * word + 32), size=T, replace=False)
        stream.codeword(next(tx_iter), stream.symbol_errors(T, positions))

    # parity and the first and last symbols
    parity = np.arange(K, N)
    stream.codeword(next(tx_iter), stream.symbol_errors(T, stream.rng.choice(parity, size=T, replace=False)))
    stream.codeword(next(tx_iter), stream.symbol_errors(1, [0]))
    stream.codeword(next(tx_iter), stream.symbol_errors(1, [N - 1]))
    stream.codeword(next(tx_iter), {0: 0x3FF, N - 1: 0x3FF})
    middle = stream.rng.choice(np.arange(1, N - 1), size=T - 2, replace=False)
    stream.codeword(next(tx_iter), stream.symbol_errors(T, [0, N - 1, *middle]))
    stream.codeword(next(tx_iter), stream.symbol_errors(T, np.arange(N - T, N)))
    stream.codeword(next(tx_iter), stream.symbol_errors(T, np.arange(0, T)))

    # DFE-like bursts
    for runs, longest in ((1, 20), (1, 140), (3, 40), (6, 16), (2, 70)):
        for _ in range(3):
            stream.codeword(next(tx_iter), stream.bursts(runs, longest))

    # all-zero and all-ones codewords
    zero = encode(stream.payload(1, "zero"))[0]
    ones = encode(stream.payload(1, "ones"))[0]
    stream.codeword(zero, {})
    stream.codeword(ones, {})
    stream.codeword(zero, stream.symbol_errors(T))
    stream.codeword(ones, stream.symbol_errors(T))
    stream.codeword(zero, {k: 0x3FF for k in stream.rng.choice(N, size=T, replace=False)})
    stream.codeword(next(tx_iter), {})
    stream.codeword(ones, {int(k): int(ones[k]) ^ 0x3FF for k in range(N) if ones[k] != 0x3FF}, expect="X")

    # 16 to 30 errors, each followed by a clean codeword to keep lock
    for count in range(T + 1, 2 * T + 1):
        stream.codeword(next(tx_iter), stream.symbol_errors(count))
        stream.codeword(next(tx_iter), {})

    # Miscorrection: 16 symbols of a weight-31 codeword difference move the
    # received word to 15 symbols from another codeword.
    for _ in range(6):
        tx = next(tx_iter)
        difference = weight_31_difference(stream)
        nonzero = np.flatnonzero(difference)
        moved = stream.rng.choice(nonzero, size=T + 1, replace=False)
        errors = {int(k): int(difference[k]) for k in moved}
        stream.codeword(tx, errors, expect="M", other=tx ^ difference)
        stream.codeword(next(tx_iter), {})

    for tx in encode(stream.payload(6)):
        stream.codeword(tx, {})


def case_noisy_codewords(stream, lead, count, ber=BER_LANE):
    stream.junk(lead, ber=ber)
    chunk = 500
    while count > 0:
        for tx in encode(stream.payload(min(chunk, count))):
            stream.codeword(tx, stream.bit_noise(CODEWORD_BITS, ber))
        count -= chunk


def case_zero(stream, count, ber):
    for _ in range(count):
        stream.junk(CODEWORD_BITS, fill="zero", ber=ber)


def case_random(stream, count):
    for _ in range(count):
        stream.junk(CODEWORD_BITS)


# Bits inserted between codewords move the true offset forward.
def case_slips(stream):
    clean_start(stream)
    for inserted in (3, 1, 40):
        for tx in encode(stream.payload(40)):
            stream.codeword(tx, stream.symbol_errors(int(stream.rng.integers(0, 9))))
        stream.junk(inserted)
    for tx in encode(stream.payload(90)):
        stream.codeword(tx, stream.symbol_errors(int(stream.rng.integers(0, 9))))


# Runs of uncorrectable codewords, 1 to 4 long, between clean runs
def case_loss(stream):
    clean_start(stream, 12)
    for run in (1, 2, 3, 4):
        for tx in encode(stream.payload(run)):
            stream.codeword(tx, stream.symbol_errors(40))
        for tx in encode(stream.payload(12)):
            stream.codeword(tx, stream.symbol_errors(int(stream.rng.integers(0, 4))))
    for tx in encode(stream.payload(20)):
        stream.codeword(tx, {})


# Long traffic for resets, counters and controls: 0 to 15 errors and an
# uncorrectable codeword now and then, never two in a row.
def case_traffic(stream, count):
    clean_start(stream)
    previous_bad = False
    for tx in encode(stream.payload(count)):
        bad = not previous_bad and stream.rng.random() < 0.05
        count_errors = 24 if bad else int(stream.rng.integers(0, T + 1))
        stream.codeword(tx, stream.symbol_errors(count_errors))
        previous_bad = bad


CASES = {
    "mix_short": (11, lambda s: case_mix(s, 40)),
    "mix": (12, lambda s: case_mix(s, 200)),
    "mix_2k": (25, lambda s: case_mix(s, 2000)),
    "correct": (13, case_correct),
    "hunt_worst": (14, lambda s: case_noisy_codewords(s, CODEWORD_BITS - 1, CODEWORD_BITS + 60)),
    "hunt_near": (15, lambda s: case_noisy_codewords(s, 150, 220)),
    "zero_clean_2k": (16, lambda s: case_zero(s, 2000, 0.0)),
    "zero_noisy_2k": (17, lambda s: case_zero(s, 2000, BER_LANE)),
    "random_2k": (18, lambda s: case_random(s, 2000)),
    "zero_clean_20k": (19, lambda s: case_zero(s, 20000, 0.0)),
    "zero_noisy_20k": (20, lambda s: case_zero(s, 20000, BER_LANE)),
    "random_20k": (21, lambda s: case_random(s, 20000)),
    "slips": (22, case_slips),
    "loss": (23, case_loss),
    "traffic": (24, lambda s: case_traffic(s, 400)),
}


def self_check():
    tx = encode(np.random.default_rng(1).integers(0, 1024, size=(3, K)))
    for word in tx:
        if any(syndromes(word)):
            sys.exit("encoder self-check: nonzero syndrome")
    if int(np.count_nonzero(encode(np.zeros(K, dtype=np.int64)))) != 0:
        sys.exit("encoder self-check: zero payload gave a nonzero codeword")


def main():
    parser = argparse.ArgumentParser(description="Writes a decoder input stream with its codewords.")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--case", action="append", required=True, choices=sorted(CASES))
    parser.add_argument("--p", type=int, default=100)
    args = parser.parse_args()
    if args.p < 8 or args.p > 128 or args.p % 2:
        sys.exit(f"P {args.p} is out of range")
    self_check()
    args.out.mkdir(parents=True, exist_ok=True)
    for name in args.case:
        seed, build = CASES[name]
        stream = Stream(name, args.p, seed)
        build(stream)
        path = stream.write(args.out)
        print(f"{path}: {stream.codewords} codewords, {stream.bits} bits, offset {stream.true_offset}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
