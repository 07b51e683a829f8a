#!/usr/bin/env python3
# ============================================================================
# misr_div.py : MISR signature as polynomial division over GF(2)
# ============================================================================

import argparse
import sys

import galois
import numpy as np

from lbist_tables import Tables

GF2 = galois.GF(2)


def to_poly(value, width=64):
    coeffs = [(value >> i) & 1 for i in range(width - 1, -1, -1)]
    return galois.Poly(coeffs, field=GF2)


def from_poly(poly):
    value = 0
    for degree, coeff in zip(poly.degrees, poly.coeffs):
        if int(coeff):
            value |= 1 << int(degree)
    return value


CHUNK = 4096
SELF_TEST_LENGTHS = (0, 1, 2, 63, 64, 65, 700, CHUNK, 2 * CHUNK + 5)


def reduce_sequence(bits, modulus):
    """sum_t bits[t] x^(T-1-t) mod P, by Horner over chunks of coefficients.

    galois reduces one long polynomial in about quadratic time, so the
    division is done chunk by chunk from the highest degree down.
    """
    x = galois.Poly.Degrees([1], field=GF2)
    result = galois.Poly.Zero(GF2)
    for start in range(0, len(bits), CHUNK):
        chunk = bits[start:start + CHUNK]
        shift = pow(x, len(chunk), modulus)
        result = (result * shift + galois.Poly(GF2(chunk), field=GF2)) % modulus
    return result


def signature(tables, initial, steps):
    """M_T(x) = (x^T M0(x) + sum_j x^MISR_INJ[j] D_j(x)) mod P(x)."""
    modulus = to_poly(tables.misr_poly_low) + galois.Poly.Degrees([64], field=GF2)
    x = galois.Poly.Degrees([1], field=GF2)
    count = len(steps)
    result = pow(x, count, modulus) * to_poly(initial)
    if count:
        matrix = np.array([[(o8 >> j) & 1 for j in range(8)] for o8 in steps], dtype=np.uint8)
        for j in range(8):
            data = reduce_sequence(matrix[:, j], modulus)
            result += pow(x, tables.misr_inj[j], modulus) * data
    return from_poly(result % modulus)


def step_signature(tables, initial, steps):
    state = initial
    for o8 in steps:
        state = tables.misr_step(state, o8)
    return state


def read_dump(path):
    """Records of B <name> <initial>, S <o8> per step and E <signature>, hex."""
    records = []
    current = None
    try:
        handle = open(path)
    except OSError as error:
        raise SystemExit("FAIL misr_div: cannot read %s (%s)" % (path, error.strerror))
    with handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "B" and len(fields) == 3 and current is None:
                    current = [fields[1], int(fields[2], 16), []]
                elif fields[0] == "S" and len(fields) == 2 and current is not None:
                    current[2].append(int(fields[1], 16))
                elif fields[0] == "E" and len(fields) == 2 and current is not None:
                    records.append((current[0], current[1], current[2], int(fields[1], 16)))
                    current = None
                else:
                    raise ValueError
            except ValueError:
                raise SystemExit("FAIL misr_div: %s line %d not understood: %s"
                                 % (path, number, line.strip()))
    if current is not None:
        raise SystemExit("FAIL misr_div: %s ends inside signature %s" % (path, current[0]))
    return records


def self_test(tables, seed):
    rng = np.random.default_rng(seed)
    failures = 0
    for count in SELF_TEST_LENGTHS:
        initial = int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2))
        steps = [int(v) for v in rng.integers(0, 256, size=count)]
        if signature(tables, initial, steps) != step_signature(tables, initial, steps):
            failures += 1
            print("FAIL division and step rule differ after %d steps" % count)
    return failures


def main():
    parser = argparse.ArgumentParser(description="MISR signature by polynomial division")
    parser.add_argument("dumps", nargs="*")
    parser.add_argument("--self-test", action="store_true",
                        help="compare the division with the MISR step rule on random data")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--tables", default=None)
    args = parser.parse_args()
    tables = Tables(args.tables) if args.tables else Tables()

    failures = 0
    checked = 0
    if args.self_test:
        failures += self_test(tables, args.seed)
        checked += len(SELF_TEST_LENGTHS)
    if not args.dumps and not args.self_test:
        print("FAIL misr_div: no dump given")
        return 1
    for path in args.dumps:
        records = read_dump(path)
        if not records:
            print("FAIL misr_div: %s holds no signature" % path)
            failures += 1
        for name, initial, steps, observed in records:
            expected = signature(tables, initial, steps)
            checked += 1
            if expected != observed:
                failures += 1
                print("FAIL %s: %d steps, division gives %016x, dump has %016x"
                      % (name, len(steps), expected, observed))
    if failures:
        print("FAIL misr_div: %d of %d signatures differ" % (failures, checked))
        return 1
    print("PASS misr_div: %d signatures match the polynomial division" % checked)
    return 0


if __name__ == "__main__":
    sys.exit(main())
