#!/usr/bin/env python3
# ============================================================================
# check_polys.py : Primitivity and consistency of the slice tables
# ============================================================================

import argparse
import os
import re
import sys

import galois
import numpy as np

from lbist_tables import DEFAULT_TABLES, MASK64, REPO_ROOT, Tables

GF2 = galois.GF(2)
DEFAULT_PACKAGE = os.path.join(REPO_ROOT, "rtl", "pkg", "wjr_lbist_tables_pkg.sv")
SEPARATION_CYCLES = 1024

failures = []
checks = 0


def check(condition, text):
    global checks
    checks += 1
    print("%s %s" % ("ok  " if condition else "FAIL", text))
    if not condition:
        failures.append(text)


def poly_from_low(width, low):
    coeffs = [1] + [(low >> i) & 1 for i in range(width - 1, -1, -1)]
    return galois.Poly(coeffs, field=GF2)


def matrix_from_columns(columns, width):
    matrix = np.zeros((width, width), dtype=np.uint8)
    for j, column in enumerate(columns):
        for i in range(width):
            matrix[i, j] = (column >> i) & 1
    return GF2(matrix)


def check_characteristic(name, matrix, stated):
    """The characteristic polynomial of matrix equals stated, which is primitive.

    galois's characteristic_poly() takes minutes at 64 x 64, so the check goes
    through the minimal polynomial instead. When stated is irreducible of full
    degree and stated(A) = 0, it is the minimal and the characteristic
    polynomial. Berlekamp-Massey on one stage's sequence confirms it apart.
    """
    width = matrix.shape[0]
    check(stated.degree == width and stated.is_primitive(),
          "%s stated polynomial %s is primitive" % (name, stated))

    # Cayley-Hamilton by Horner
    identity = GF2(np.eye(width, dtype=np.uint8))
    value = GF2(np.zeros((width, width), dtype=np.uint8))
    for coeff in stated.coeffs:
        value = value @ matrix
        if coeff:
            value = value + identity
    check(not np.any(value), "%s transition matrix is a root of the stated polynomial" % name)

    state = GF2(np.array([(0x9E3779B97F4A7C15 >> i) & 1 for i in range(width)], dtype=np.uint8))
    sequence = []
    for _ in range(4 * width):
        sequence.append(int(state[0]))
        state = matrix @ state
    minimal = galois.berlekamp_massey(GF2(sequence))
    check(minimal == stated, "%s Berlekamp-Massey minimal polynomial equals the stated one" % name)


# ============================================================================
# Ring generator
# ============================================================================
def check_ring(tables):
    # Transition matrix straight from the stage rule
    matrix = np.zeros((64, 64), dtype=np.uint8)
    for i in range(64):
        matrix[i, (i + 63) % 64] ^= 1
    for src, dst in tables.ring_taps:
        matrix[dst, src] ^= 1
    ring = GF2(matrix)

    stepped = matrix_from_columns(tables.ring_matrix_columns(), 64)
    check(np.array_equal(ring, stepped), "ring step function matches the transition matrix")

    stated = poly_from_low(64, tables.ring_poly_low)
    check_characteristic("ring", ring, stated)
    check(np.linalg.matrix_rank(ring) == 64, "ring transition matrix is invertible")

    for channels, stages in sorted(tables.injectors.items()):
        check(len(stages) == channels and len(set(stages)) == channels
              and all(0 <= s < 64 for s in stages),
              "%d-channel injector stages are distinct ring stages" % channels)
    return ring


# ============================================================================
# Phase shifter
# ============================================================================
def check_phase_shifter(tables, ring):
    rows = tables.phase_rows
    check(len(rows) >= 512, "phase shifter has at least 512 rows")
    check(all(len(set(row)) == 3 and all(0 <= s < 64 for s in row) for row in rows),
          "every phase-shifter row names three distinct stages")

    shared = max(len(set(a) & set(b)) for i, a in enumerate(rows) for b in rows[i + 1:])
    check(shared <= 1, "any two phase-shifter rows share at most one stage (max %d)" % shared)

    for count in (128, 512):
        block = np.zeros((count, 64), dtype=np.uint8)
        for c in range(count):
            for stage in rows[c]:
                block[c, stage] = 1
        rank = np.linalg.matrix_rank(GF2(block))
        check(rank == 64, "phase-shifter rows 0 to %d have rank 64 (rank %d)" % (count - 1, rank))

    # Chain c repeats chain c2 shifted by d when f_c = f_c2 * A^d
    transpose = np.array(ring).T
    images = np.array([sum(int(transpose[j, i]) << j for j in range(64)) for i in range(64)],
                      dtype=np.uint64)
    current = np.array(tables.phase_masks[:512], dtype=np.uint64)
    start = {int(f): c for c, f in enumerate(current)}
    check(len(start) == 512, "phase-shifter functionals are distinct")
    clash = None
    for shift in range(1, SEPARATION_CYCLES):
        nxt = np.zeros_like(current)
        for i in range(64):
            nxt ^= ((current >> np.uint64(i)) & np.uint64(1)) * images[i]
        current = nxt
        for c, value in enumerate(current.tolist()):
            if value in start:
                clash = (c, start[value], shift)
                break
        if clash:
            break
    check(clash is None, "no chain repeats another chain within %d cycles%s"
          % (SEPARATION_CYCLES, "" if clash is None else " (chain %d = chain %d shifted %d)" % clash))


# ============================================================================
# MISR and toggle-control LFSR
# ============================================================================
def check_galois_register(name, width, low, step):
    poly = poly_from_low(width, low)
    check(poly.is_primitive(), "%s polynomial %s is primitive" % (name, poly))
    columns = [step(1 << j) for j in range(width)]
    check_characteristic(name, matrix_from_columns(columns, width), poly)


def check_seeds(tables):
    salts = tables.part_salt
    check(len(salts) == 8, "eight partition salts")
    check(all(salt & 1 == 0 for salt in salts), "bit 0 of every salt is zero")
    tops = [salt >> 49 for salt in salts]
    check(len(set(tops)) == len(tops), "salt bits 63 to 49 differ between partitions")


# ============================================================================
# RTL constant package against the tables
# ============================================================================
def sv_numbers(text):
    values = []
    for token in re.findall(r"(?:\d+'h[0-9a-fA-F_]+|\b\d+\b)", text):
        if "'h" in token:
            values.append(int(token.split("'h")[1].replace("_", ""), 16))
        else:
            values.append(int(token))
    return values


def sv_param(source, name):
    match = re.search(r"localparam\s+[^;]*?\b%s\b(?:\s*\[[^\]]*\])*\s*=\s*(.*?);" % name,
                      source, re.S)
    if not match:
        return None
    body = re.sub(r"//[^\n]*", "", match.group(1))
    return sv_numbers(body)


def check_package(tables, path):
    if not os.path.exists(path):
        check(False, "RTL constant package %s exists" % os.path.relpath(path, REPO_ROOT))
        return
    with open(path) as handle:
        source = handle.read()
    expected = {
        "RING_TAP_SRC": [src for src, _ in tables.ring_taps],
        "RING_TAP_DST": [dst for _, dst in tables.ring_taps],
        "INJ_STAGES_8": tables.injectors[8],
        "INJ_STAGES_4": tables.injectors[4],
        "INJ_STAGES_2": tables.injectors[2],
        "PS_TAPS": [stage for row in tables.phase_rows for stage in row],
        "MISR_POLY_LOW": [tables.misr_poly_low],
        "MISR_INJ_STAGES": tables.misr_inj,
        "TOGGLE_POLY_LOW": [tables.toggle_poly_low],
        "PART_SALT": tables.part_salt,
    }
    for name, values in expected.items():
        found = sv_param(source, name)
        check(found == values, "RTL package %s matches the specification tables" % name)

    # The RTL needs no ring polynomial, but one that is given must agree
    found = sv_param(source, "RING_POLY_LOW")
    if found is not None:
        check(found == [tables.ring_poly_low], "RTL package RING_POLY_LOW matches the specification tables")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tables", default=DEFAULT_TABLES)
    parser.add_argument("--package", default=DEFAULT_PACKAGE)
    args = parser.parse_args()

    tables = Tables(args.tables)
    ring = check_ring(tables)
    check_phase_shifter(tables, ring)
    check_galois_register("MISR", 64, tables.misr_poly_low,
                          lambda state: tables.misr_step(state, 0))
    check(len(set(tables.misr_inj)) == 8, "MISR injector stages are distinct")
    check_galois_register("toggle-control", 16, tables.toggle_poly_low, tables.toggle_step)
    check_seeds(tables)
    check_package(tables, args.package)

    if failures:
        print("FAIL check_polys: %d of %d checks failed" % (len(failures), checks))
        return 1
    print("PASS check_polys: %d checks" % checks)
    return 0


if __name__ == "__main__":
    sys.exit(main())
