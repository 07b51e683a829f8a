#!/usr/bin/env python3
# ============================================================================
# gen_tables.py : Searches, checks and writes the slice constant tables
# ============================================================================

import argparse
import json
import re
import sys
from itertools import combinations
from pathlib import Path

import galois
import numpy as np

# ============================================================================
# Fixed choices
# ============================================================================
RNG_SEED = 0x57A31D
RING_WIDTH = 64
MISR_WIDTH = 64
TOGGLE_WIDTH = 16
NUM_CHAINS = 512
REDUCED_CHAINS = 128
MAX_CHAIN_LEN = 256
NUM_PARTITIONS = 8
COMPACT_WIDTH = 8
MIN_TAPS = 4
MAX_TAPS = 12
SEPARATION_SPAN = 1024
WEIGHT_SEPARATION = 256

INJ_STAGES_8 = [4 + 8 * k for k in range(8)]
INJ_STAGES_4 = [INJ_STAGES_8[2 * k] for k in range(4)]
INJ_STAGES_2 = [INJ_STAGES_8[4 * k] for k in range(2)]
MISR_INJ_STAGES = [8 * j for j in range(COMPACT_WIDTH)]

OUTPUTS = {
    "package": "rtl/pkg/wjr_lbist_tables_pkg.sv",
    "rst": "doc/gen/tables.rst",
    "json": "doc/gen/tables.json",
}

GF2 = galois.GF(2)
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
    return condition


# ============================================================================
# GF(2) helpers
# ============================================================================
def gf2_matmul(a, b):
    return (a.astype(np.int64) @ b.astype(np.int64)) & 1


def gf2_matpow(matrix, exponent):
    result = np.eye(matrix.shape[0], dtype=np.int64)
    base = matrix.astype(np.int64)
    while exponent:
        if exponent & 1:
            result = gf2_matmul(result, base)
        base = gf2_matmul(base, base)
        exponent >>= 1
    return result


def gf2_rank(rows):
    return int(np.linalg.matrix_rank(GF2(np.array(rows, dtype=np.int64))))


def poly_low_bits(poly, degree):
    # Coefficients below the leading term, bit i = coefficient of x^i
    value = 0
    for exponent, coefficient in zip(poly.nonzero_degrees, poly.nonzero_coeffs):
        if exponent < degree and int(coefficient):
            value |= 1 << int(exponent)
    return value


def poly_text(poly):
    terms = []
    for exponent in sorted((int(e) for e in poly.nonzero_degrees), reverse=True):
        terms.append("1" if exponent == 0 else ("x" if exponent == 1 else f"x^{exponent}"))
    return " + ".join(terms)


def poly_from_low(degree, low):
    coefficients = [1] + [(low >> (degree - 1 - i)) & 1 for i in range(degree)]
    return galois.Poly(coefficients, field=GF2)


# ============================================================================
# Ring generator
# ============================================================================
def ring_matrix(taps):
    matrix = np.zeros((RING_WIDTH, RING_WIDTH), dtype=np.int64)
    for stage in range(RING_WIDTH):
        matrix[stage, (stage + RING_WIDTH - 1) % RING_WIDTH] = 1
    for source, destination in taps:
        matrix[destination, source] ^= 1
    return matrix


def sequence_poly(matrix):
    # Minimal polynomial of the stage-0 sequence from a one-hot start
    state = np.zeros(RING_WIDTH, dtype=np.int64)
    state[RING_WIDTH - 1] = 1
    bits = []
    for _ in range(4 * RING_WIDTH):
        bits.append(int(state[0]))
        state = (matrix @ state) & 1
    return galois.berlekamp_massey(GF2(bits))


def poly_of_matrix(poly, matrix):
    # Horner evaluation of poly at the matrix
    result = np.zeros_like(matrix)
    identity = np.eye(matrix.shape[0], dtype=np.int64)
    for coefficient in poly.coeffs:
        result = gf2_matmul(result, matrix)
        if int(coefficient):
            result ^= identity
    return result


def matrix_is_primitive_order(matrix, degree):
    order = (1 << degree) - 1
    identity = np.eye(degree, dtype=np.int64)
    if not np.array_equal(gf2_matpow(matrix, order), identity):
        return False
    for prime in galois.factors(order)[0]:
        if np.array_equal(gf2_matpow(matrix, order // int(prime)), identity):
            return False
    return True


def search_ring(rng):
    forbidden_dst = set(INJ_STAGES_8) | set(INJ_STAGES_4) | set(INJ_STAGES_2)
    allowed_dst = [s for s in range(RING_WIDTH) if s not in forbidden_dst]
    for attempt in range(1, 100000):
        count = int(rng.integers(MIN_TAPS, MAX_TAPS + 1))
        destinations = sorted(int(d) for d in rng.choice(allowed_dst, size=count, replace=False))
        sources = []
        for destination in destinations:
            while True:
                source = int(rng.integers(0, RING_WIDTH))
                if source in sources or source == destination:
                    continue
                if destination == (source + 1) % RING_WIDTH:
                    continue
                break
            sources.append(source)
        taps = list(zip(sources, destinations))
        matrix = ring_matrix(taps)
        poly = sequence_poly(matrix)
        if poly.degree == RING_WIDTH and poly.is_primitive():
            return taps, matrix, poly, attempt
    raise SystemExit("gen_tables: no primitive ring generator found")


def check_ring(taps, matrix, poly):
    check(MIN_TAPS <= len(taps) <= MAX_TAPS, "ring: tap count out of range")
    destinations = [d for _, d in taps]
    check(len(set(destinations)) == len(destinations), "ring: tap destinations not distinct")
    injectors = set(INJ_STAGES_8) | set(INJ_STAGES_4) | set(INJ_STAGES_2)
    check(not (set(destinations) & injectors), "ring: tap destination on an injector stage")
    check(all(d != (s + 1) % RING_WIDTH for s, d in taps), "ring: tap cancels the ring shift")
    check(poly.degree == RING_WIDTH, "ring: polynomial degree is not 64")
    check(poly.is_irreducible(), "ring: polynomial is not irreducible")
    check(poly.is_primitive(), "ring: polynomial is not primitive")
    # An irreducible p with p(M) = 0 and deg p = 64 is the characteristic polynomial of M
    check(not poly_of_matrix(poly, matrix).any(), "ring: polynomial does not annihilate the transition matrix")
    check(matrix_is_primitive_order(matrix, RING_WIDTH), "ring: transition matrix order is not 2^64-1")
    for stages, count in ((INJ_STAGES_8, 8), (INJ_STAGES_4, 4), (INJ_STAGES_2, 2)):
        check(len(stages) == count and len(set(stages)) == count, "ring: injector stages not distinct")
        check(all(0 <= s < RING_WIDTH for s in stages), "ring: injector stage out of range")


# ============================================================================
# Phase shifter
# ============================================================================
def pack_rows(bits):
    weights = np.left_shift(np.uint64(1), np.arange(RING_WIDTH, dtype=np.uint64))
    return np.bitwise_xor.reduce(np.where(bits.astype(bool), weights, np.uint64(0)), axis=-1)


def stage_orbits(matrix, span):
    # Row d + span of stage s holds e_s * M^d packed, for -span <= d <= span
    inverse = np.array(np.linalg.inv(GF2(matrix)), dtype=np.int64)
    orbits = np.zeros((2 * span + 1, RING_WIDTH), dtype=np.uint64)
    forward = np.eye(RING_WIDTH, dtype=np.int64)
    backward = np.eye(RING_WIDTH, dtype=np.int64)
    orbits[span] = pack_rows(forward)
    for distance in range(1, span + 1):
        forward = gf2_matmul(forward, matrix)
        backward = gf2_matmul(backward, inverse)
        orbits[span + distance] = pack_rows(forward)
        orbits[span - distance] = pack_rows(backward)
    return orbits


def search_phase_shifter(rng, matrix):
    triples = np.array(list(combinations(range(RING_WIDTH), 3)), dtype=np.int64)
    orbits = stage_orbits(matrix, SEPARATION_SPAN)
    used = np.zeros((RING_WIDTH, RING_WIDTH), dtype=bool)
    alive = np.ones(len(triples), dtype=bool)
    usage = np.zeros(RING_WIDTH, dtype=np.int64)
    near = set()
    rows = []
    for row in range(NUM_CHAINS):
        # Balance the stage fan-out inside each block of the reduced build
        if row % REDUCED_CHAINS == 0:
            block_usage = np.zeros(RING_WIDTH, dtype=np.int64)
        while True:
            candidates = np.nonzero(alive)[0]
            if len(candidates) == 0:
                return None
            score = block_usage[triples[candidates]].sum(axis=1) * 1000 + usage[triples[candidates]].sum(axis=1)
            best = candidates[score == score.min()]
            pick = int(rng.choice(best))
            a, b, c = (int(x) for x in triples[pick])
            functional = orbits[SEPARATION_SPAN, a] ^ orbits[SEPARATION_SPAN, b] ^ orbits[SEPARATION_SPAN, c]
            if int(functional) in near:
                # A delayed copy of an earlier chain
                alive[pick] = False
                continue
            break
        rows.append([a, b, c])
        near.update(int(v) for v in orbits[:, a] ^ orbits[:, b] ^ orbits[:, c])
        for x, y in ((a, b), (a, c), (b, c)):
            used[x, y] = used[y, x] = True
        block_usage[[a, b, c]] += 1
        usage[[a, b, c]] += 1
        alive &= ~(used[triples[:, 0], triples[:, 1]] | used[triples[:, 0], triples[:, 2]] | used[triples[:, 1], triples[:, 2]])
    return rows


def phase_rows(rows):
    vectors = np.zeros((len(rows), RING_WIDTH), dtype=np.int64)
    for index, stages in enumerate(rows):
        for stage in stages:
            vectors[index, stage] ^= 1
    return vectors


def min_separation(rows, matrix, span):
    # Smallest d <= span with chain c1 = chain c2 delayed by d, in free-running mode
    vectors = phase_rows(rows)
    start = {int(sum(int(b) << i for i, b in enumerate(v))): index for index, v in enumerate(vectors)}
    current = vectors.astype(np.float64)
    step = matrix.astype(np.float64)
    for distance in range(1, span + 1):
        current = np.mod(current @ step, 2.0)
        bits = current.astype(np.int64)
        low = bits[:, :32] @ (1 << np.arange(32, dtype=np.int64))
        high = bits[:, 32:] @ (1 << np.arange(32, dtype=np.int64))
        for index in range(len(rows)):
            key = (int(high[index]) << 32) | int(low[index])
            other = start.get(key)
            if other is not None and other != index:
                return distance
    return None


def check_phase_shifter(rows, matrix):
    check(len(rows) == NUM_CHAINS, "phase shifter: wrong row count")
    check(all(len(set(r)) == 3 and all(0 <= s < RING_WIDTH for s in r) for r in rows), "phase shifter: bad row")
    sets = [frozenset(r) for r in rows]
    check(len(set(sets)) == len(sets), "phase shifter: repeated row")
    pairs = set()
    shared_ok = True
    for r in rows:
        for pair in combinations(sorted(r), 2):
            if pair in pairs:
                shared_ok = False
            pairs.add(pair)
    check(shared_ok, "phase shifter: two chains share more than one stage")
    check(gf2_rank(phase_rows(rows)) == RING_WIDTH, "phase shifter: rank below 64")
    check(gf2_rank(phase_rows(rows[:REDUCED_CHAINS])) == RING_WIDTH, "phase shifter: reduced rank below 64")
    separation = min_separation(rows, matrix, SEPARATION_SPAN)
    check(separation is None, f"phase shifter: chain separation {separation} within {SEPARATION_SPAN}")
    return separation


# ============================================================================
# Weight networks
# ============================================================================
def triple_orbits(forward, rows):
    # Column f holds function f delayed by d ring steps in row d
    rows = np.array(rows, dtype=np.int64).reshape(-1, 3)
    return forward[:, rows[:, 0]] ^ forward[:, rows[:, 1]] ^ forward[:, rows[:, 2]]


def search_weight_network(rng, forward, taken, usage):
    triples = np.array(list(combinations(range(RING_WIDTH), 3)), dtype=np.int64)
    alive = np.ones(len(triples), dtype=bool)
    rows = []
    for row in range(NUM_CHAINS):
        if row % REDUCED_CHAINS == 0:
            block_usage = np.zeros(RING_WIDTH, dtype=np.int64)
        while True:
            candidates = np.nonzero(alive)[0]
            if len(candidates) == 0:
                raise SystemExit("gen_tables: no weight-network row left")
            score = block_usage[triples[candidates]].sum(axis=1) * 1000 + usage[triples[candidates]].sum(axis=1)
            pick = int(rng.choice(candidates[score == score.min()]))
            alive[pick] = False
            stages = [int(x) for x in triples[pick]]
            orbit = triple_orbits(forward, [stages])[:, 0].tolist()
            if taken.isdisjoint(orbit):
                break
        rows.append(stages)
        taken.update(orbit)
        block_usage[stages] += 1
        usage[stages] += 1
    return rows


def search_weight_networks(rng, matrix, phase):
    forward = stage_orbits(matrix, WEIGHT_SEPARATION - 1)[WEIGHT_SEPARATION - 1:]
    taken = set(triple_orbits(forward, phase).ravel().tolist())
    usage = np.zeros(RING_WIDTH, dtype=np.int64)
    for row in phase:
        usage[row] += 1
    b_rows = search_weight_network(rng, forward, taken, usage)
    c_rows = search_weight_network(rng, forward, taken, usage)
    return b_rows, c_rows


def check_weight_networks(matrix, tables):
    # Every function delayed by 0 to 255 steps must be a distinct vector. Two
    # equal vectors f M^i = g M^j put g within |i - j| < 256 cycles of f, and
    # a pair closer than 256 cycles always yields such a collision.
    names = []
    rows = []
    for label, table in tables:
        check(len(table) == NUM_CHAINS, f"weights: {label} table has {len(table)} rows, not {NUM_CHAINS}")
        for index, row in enumerate(table):
            if not check(len(row) == 3 and len(set(row)) == 3 and all(0 <= s < RING_WIDTH for s in row),
                         f"weights: {label}[{index}] is not three distinct ring stages"):
                return None
            names.append(f"{label}[{index}]")
            rows.append(row)
    forward = stage_orbits(matrix, WEIGHT_SEPARATION - 1)[WEIGHT_SEPARATION - 1:]
    orbits = triple_orbits(forward, rows)
    check(bool(np.all(orbits[0] != 0)), "weights: an output function is zero")
    values = orbits.T.ravel()
    order = np.argsort(values, kind="stable")
    repeats = np.nonzero(values[order][1:] == values[order][:-1])[0]
    closest = {}
    for position in repeats:
        f1, d1 = divmod(int(order[position]), WEIGHT_SEPARATION)
        f2, d2 = divmod(int(order[position + 1]), WEIGHT_SEPARATION)
        pair = (min(f1, f2), max(f1, f2))
        closest[pair] = min(closest.get(pair, WEIGHT_SEPARATION), abs(d1 - d2))
    for (f1, f2), distance in sorted(closest.items())[:8]:
        check(False, f"weights: {names[f1]} and {names[f2]} are {distance} cycle(s) apart")
    check(not closest, f"weights: {len(closest)} function pairs closer than {WEIGHT_SEPARATION} cycles")
    return len(rows)


def read_package_tables(text):
    # Rows of the three XOR tables as committed, for the rule check in --check
    tables = {}
    for name in ("PS_TAPS", "WEIGHT_B_TAPS", "WEIGHT_C_TAPS"):
        match = re.search(rf"{name}\[PS_ROWS\]\[3\] = '\{{(.*?)\n  \}};", text, re.S)
        if not check(match is not None, f"weights: {name} not found in the package"):
            continue
        tables[name] = [[int(v) for v in re.findall(r"\d+", row)]
                        for row in re.findall(r"'\{([^{}]*)\}", match.group(1))]
    return tables


# ============================================================================
# MISR, toggle LFSR and salts
# ============================================================================
def galois_step(state, low, width, inject=0):
    carry = (state >> (width - 1)) & 1
    state = ((state << 1) & ((1 << width) - 1)) ^ (low if carry else 0)
    return state ^ inject


def check_misr(low, rng):
    poly = poly_from_low(MISR_WIDTH, low)
    check(poly.is_primitive(), "misr: polynomial is not primitive")
    # Signature equals the remainder of the absorbed data polynomial
    words = [int(rng.integers(0, 1 << COMPACT_WIDTH)) for _ in range(300)]
    state = 0
    for word in words:
        inject = 0
        for j in range(COMPACT_WIDTH):
            if (word >> j) & 1:
                inject |= 1 << MISR_INJ_STAGES[j]
        state = galois_step(state, low, MISR_WIDTH, inject)
    count = len(words)
    data_degree = MISR_INJ_STAGES[-1] + count
    coefficients = [0] * (data_degree + 1)
    for cycle, word in enumerate(words):
        for j in range(COMPACT_WIDTH):
            if (word >> j) & 1:
                coefficients[MISR_INJ_STAGES[j] + count - 1 - cycle] ^= 1
    data = galois.Poly(coefficients[::-1], field=GF2)
    remainder = data % poly
    check(poly_low_bits(remainder, MISR_WIDTH + 1) == state, "misr: Galois step disagrees with division")
    return poly


def check_toggle(low):
    poly = poly_from_low(TOGGLE_WIDTH, low)
    check(poly.is_primitive(), "toggle: polynomial is not primitive")
    state = 1
    period = 0
    while True:
        state = galois_step(state, low, TOGGLE_WIDTH)
        period += 1
        if state == 1 or period > (1 << TOGGLE_WIDTH):
            break
    check(period == (1 << TOGGLE_WIDTH) - 1, "toggle: period is not 2^16-1")
    return poly


def search_salts(rng):
    while True:
        salts = [int(rng.integers(0, 1 << 63, dtype=np.uint64)) << 1 for _ in range(NUM_PARTITIONS)]
        salts = [s & ((1 << 64) - 2) for s in salts]
        if len(set(salts)) == NUM_PARTITIONS and len(set(s >> 49 for s in salts)) == NUM_PARTITIONS:
            return salts


def check_salts(salts):
    check(len(salts) == NUM_PARTITIONS, "salts: wrong count")
    check(all(s & 1 == 0 for s in salts), "salts: bit 0 set")
    check(len(set(salts)) == NUM_PARTITIONS, "salts: not distinct")
    check(len(set(s >> 49 for s in salts)) == NUM_PARTITIONS, "salts: toggle seed bits 63:49 not distinct")


# ============================================================================
# Writers
# ============================================================================
def sv_list(values):
    return "'{" + ", ".join(str(v) for v in values) + "}"


def sv_column(declaration, values):
    # One element a line, as the formatter lays out a long list
    values = [str(v) for v in values]
    lines = [f"  {declaration} = '{{"]
    lines += [f"      {v}," for v in values[:-1]] + [f"      {values[-1]}", "  };"]
    return lines


def write_package(tables):
    ring = tables["ring"]
    lines = [
        "// ============================================================================",
        "// wjr_lbist_tables_pkg.sv : generated by scripts/gen_tables.py, not edited by hand",
        "// ============================================================================",
        "",
        "package wjr_lbist_tables_pkg;",
        "",
        "  // ==========================================================================",
        "  // Ring generator",
        "  // ==========================================================================",
        f"  localparam int unsigned RING_NUM_TAPS = {len(ring['taps'])};",
    ]
    lines += sv_column("localparam int unsigned RING_TAP_SRC[RING_NUM_TAPS]", [t[0] for t in ring["taps"]])
    lines += sv_column("localparam int unsigned RING_TAP_DST[RING_NUM_TAPS]", [t[1] for t in ring["taps"]])
    lines += [
        "",
        "  // Injector stages per channel mode",
        f"  localparam int unsigned INJ_STAGES_8[8] = {sv_list(tables['injectors']['8'])};",
        f"  localparam int unsigned INJ_STAGES_4[4] = {sv_list(tables['injectors']['4'])};",
        f"  localparam int unsigned INJ_STAGES_2[2] = {sv_list(tables['injectors']['2'])};",
        "",
        "  // ==========================================================================",
        "  // Phase shifter",
        "  // ==========================================================================",
        f"  localparam int unsigned PS_ROWS = {NUM_CHAINS};",
        "  localparam int unsigned PS_TAPS[PS_ROWS][3] = '{",
    ]
    rows = tables["phase_shifter"]
    for index, row in enumerate(rows):
        separator = "," if index < len(rows) - 1 else ""
        lines.append(f"      '{{{row[0]}, {row[1]}, {row[2]}}}{separator}  // {index}")
    lines += [
        "  };",
        "",
        "  // ==========================================================================",
        "  // Weight networks",
        "  // ==========================================================================",
    ]
    for name, key in (("WEIGHT_B_TAPS", "weight_b"), ("WEIGHT_C_TAPS", "weight_c")):
        lines += [f"  localparam int unsigned {name}[PS_ROWS][3] = '{{"]
        rows = tables[key]
        for index, row in enumerate(rows):
            separator = "," if index < len(rows) - 1 else ""
            lines.append(f"      '{{{row[0]}, {row[1]}, {row[2]}}}{separator}  // {index}")
        lines += ["  };", ""]
    lines += [
        "  // ==========================================================================",
        "  // MISR and toggle-control LFSR",
        "  // ==========================================================================",
        f"  localparam logic [63:0] MISR_POLY_LOW = 64'h{tables['misr']['poly_low']:016x};",
        f"  localparam int unsigned MISR_INJ_STAGES[8] = {sv_list(tables['misr']['inj_stages'])};",
        f"  localparam logic [15:0] TOGGLE_POLY_LOW = 16'h{tables['toggle']['poly_low']:04x};",
        "",
        "  // ==========================================================================",
        "  // Partition salts",
        "  // ==========================================================================",
        "  localparam logic [63:0] PART_SALT[8] = '{",
    ]
    salts = tables["part_salt"]
    for index, salt in enumerate(salts):
        separator = "," if index < len(salts) - 1 else ""
        lines.append(f"      64'h{salt:016x}{separator}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def rst_table(caption, header, rows, widths=None):
    lines = [f".. list-table:: {caption}", "   :header-rows: 1"]
    if widths:
        lines.append("   :widths: " + " ".join(str(w) for w in widths))
    lines.append("")
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        for cell in row[1:]:
            lines.append(f"     - {cell}".rstrip())
    lines.append("")
    return lines


def write_rst(tables):
    ring = tables["ring"]
    misr = tables["misr"]
    toggle = tables["toggle"]
    lines = [
        ".. Generated by scripts/gen_tables.py. Do not edit by hand.",
        "",
        "Every partition slice uses the constants below. They are produced by",
        f"``scripts/gen_tables.py`` from the fixed random seed 0x{RNG_SEED:X}, which also checks",
        "each property stated in this section and stops with an error if one fails.",
        "The same values are given in machine-readable form in ``doc/gen/tables.json``.",
        "",
        "Ring generator taps",
        "-------------------",
        "",
        "The characteristic polynomial of the ring generator's transition matrix is",
        "",
        f"   {ring['poly_text']}",
        "",
        f"which is primitive. Its coefficients below ``x^64`` are 0x{ring['poly_low']:016X} (bit ``i`` holds the",
        "coefficient of ``x^i``).",
        "",
        "The feedback taps are listed in the following table.",
        "",
    ]
    lines += rst_table("Ring generator feedback taps", ["Tap", "Source stage", "Destination stage"],
                       [[i, s, d] for i, (s, d) in enumerate(ring["taps"])])
    lines += [
        "Channel ``k`` of a mode with ``C`` channels is XORed into the stage given in the",
        "following table.",
        "",
    ]
    inj = tables["injectors"]
    inj_rows = []
    for k in range(8):
        inj_rows.append([k, inj["8"][k], inj["4"][k] if k < 4 else "", inj["2"][k] if k < 2 else ""])
    lines += rst_table("Injector stages", ["Channel", "C = 8", "C = 4", "C = 2"], inj_rows)
    lines += [
        "Phase-shifter taps",
        "------------------",
        "",
        "Row ``c`` of the following table gives the three ring stages of chain ``c``. Any two rows share at most one",
        "stage, rows 0 to 511 and rows 0 to 127 both have rank 64 over GF(2), and in free-running",
        f"operation no chain repeats the sequence of another chain within {SEPARATION_SPAN} cycles.",
        "A build with 128 chains uses rows 0 to 127.",
        "",
    ]
    rows = tables["phase_shifter"]
    quarter = NUM_CHAINS // 4
    header = []
    for _ in range(4):
        header += ["Chain", "Stage a", "Stage b", "Stage c"]
    body = []
    for index in range(quarter):
        cells = []
        for column in range(4):
            chain = index + column * quarter
            cells += [chain] + rows[chain]
        body.append(cells)
    lines += rst_table("Phase shifter taps", header, body)
    lines += [
        "Weight-network taps",
        "-------------------",
        "",
        "Row ``x`` of the following table gives the three ring stages of the weight bits ``b``",
        "and ``c`` of chain ``x``. The 1,536 output functions of the phase shifter and of both",
        f"weight networks are pairwise at least {WEIGHT_SEPARATION} cycles apart in the ring's sequence, counting",
        "equal functions as 0 cycles apart. A build with 128 chains uses rows 0 to 127.",
        "",
    ]
    half = NUM_CHAINS // 2
    header = []
    for _ in range(2):
        header += ["Chain", "b stages", "c stages"]
    body = []
    for index in range(half):
        cells = []
        for column in range(2):
            chain = index + column * half
            cells += [chain, ", ".join(str(v) for v in tables["weight_b"][chain]),
                      ", ".join(str(v) for v in tables["weight_c"][chain])]
        body.append(cells)
    lines += rst_table("Weight-network taps", header, body)
    lines += [
        "MISR polynomial",
        "---------------",
        "",
        "The MISR has the primitive characteristic polynomial",
        "",
        f"   {misr['poly_text']}",
        "",
        f"whose coefficients below ``x^64`` are 0x{misr['poly_low']:016X}. Compactor output ``j``",
        "is XORed into the MISR stage given in the following table.",
        "",
    ]
    lines += rst_table("MISR injector stages", ["Compactor output", "MISR stage"],
                       [[j, s] for j, s in enumerate(misr["inj_stages"])])
    lines += [
        "Toggle-control polynomial",
        "-------------------------",
        "",
        "The 16-bit toggle-control LFSR has the primitive characteristic polynomial",
        "",
        f"   {toggle['poly_text']}",
        "",
        f"whose coefficients below ``x^16`` are 0x{toggle['poly_low']:04X}.",
        "",
        "Partition salts",
        "---------------",
        "",
        "Each partition derives its seeds from a seed-table entry with its own salt from the",
        "following table. Bit 0 of every salt is zero, and bits 63 to 49 differ between any two",
        "partitions.",
        "",
    ]
    lines += rst_table("Partition salts", ["Partition", "Salt"],
                       [[p, f"0x{s:016X}"] for p, s in enumerate(tables["part_salt"])])
    return "\n".join(lines)


def write_json(tables):
    document = {
        "generated_by": "scripts/gen_tables.py",
        "note": "Generated file. Do not edit by hand.",
        "rng_seed": RNG_SEED,
        "ring": {
            "width": RING_WIDTH,
            "taps": [{"src": s, "dst": d} for s, d in tables["ring"]["taps"]],
            "poly_low": f"0x{tables['ring']['poly_low']:016x}",
            "poly": tables["ring"]["poly_text"],
        },
        "injector_stages": {"8": tables["injectors"]["8"], "4": tables["injectors"]["4"],
                            "2": tables["injectors"]["2"]},
        "phase_shifter": tables["phase_shifter"],
        "weight_b_taps": tables["weight_b"],
        "weight_c_taps": tables["weight_c"],
        "misr": {
            "width": MISR_WIDTH,
            "poly_low": f"0x{tables['misr']['poly_low']:016x}",
            "poly": tables["misr"]["poly_text"],
            "inj_stages": tables["misr"]["inj_stages"],
        },
        "toggle": {
            "width": TOGGLE_WIDTH,
            "poly_low": f"0x{tables['toggle']['poly_low']:04x}",
            "poly": tables["toggle"]["poly_text"],
        },
        "part_salt": [f"0x{s:016x}" for s in tables["part_salt"]],
    }
    text = json.dumps(document, indent=1)
    # Keep every innermost list or tap on one line
    text = re.sub(r"\[[^\[\]{}]*\]", lambda m: json.dumps(json.loads(m.group(0))), text)
    text = re.sub(r"\{[^\[\]{}]*\}", lambda m: json.dumps(json.loads(m.group(0))), text)
    return text + "\n"


# ============================================================================
# Main
# ============================================================================
def build_tables():
    rng = np.random.default_rng(RNG_SEED)

    taps, matrix, ring_poly, attempts = search_ring(rng)
    check_ring(taps, matrix, ring_poly)

    phase = None
    while phase is None:
        phase = search_phase_shifter(rng, matrix)
    separation = check_phase_shifter(phase, matrix)

    misr_poly = galois.primitive_poly(2, MISR_WIDTH)
    misr_low = poly_low_bits(misr_poly, MISR_WIDTH)
    check_misr(misr_low, rng)

    toggle_poly = galois.primitive_poly(2, TOGGLE_WIDTH)
    toggle_low = poly_low_bits(toggle_poly, TOGGLE_WIDTH)
    check_toggle(toggle_low)

    salts = search_salts(rng)
    check_salts(salts)

    # Drawn last so that every earlier table keeps its draws
    weight_b, weight_c = search_weight_networks(rng, matrix, phase)
    weight_functions = check_weight_networks(matrix, (("a", phase), ("b", weight_b), ("c", weight_c)))

    tables = {
        "ring": {"taps": taps, "poly_low": poly_low_bits(ring_poly, RING_WIDTH), "poly_text": poly_text(ring_poly)},
        "injectors": {"8": INJ_STAGES_8, "4": INJ_STAGES_4, "2": INJ_STAGES_2},
        "phase_shifter": phase,
        "weight_b": weight_b,
        "weight_c": weight_c,
        "misr": {"poly_low": misr_low, "poly_text": poly_text(misr_poly), "inj_stages": MISR_INJ_STAGES},
        "toggle": {"poly_low": toggle_low, "poly_text": poly_text(toggle_poly)},
        "part_salt": salts,
    }
    summary = {"ring_attempts": attempts, "separation": separation, "weight_functions": weight_functions}
    return tables, summary, matrix


def main():
    parser = argparse.ArgumentParser(description="Generate the slice constant tables.")
    parser.add_argument("--root", default=str(Path(__file__).resolve().parent.parent),
                        help="repository root to write into or check against")
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed files instead of writing them")
    args = parser.parse_args()

    tables, summary, matrix = build_tables()
    root = Path(args.root)
    if args.check:
        package = root / OUTPUTS["package"]
        if check(package.exists(), f"{OUTPUTS['package']} is missing"):
            committed = read_package_tables(package.read_text())
            if len(committed) == 3:
                check_weight_networks(matrix, (("a", committed["PS_TAPS"]), ("b", committed["WEIGHT_B_TAPS"]),
                                               ("c", committed["WEIGHT_C_TAPS"])))
    if failures:
        for message in failures:
            print(f"gen_tables: FAIL {message}", file=sys.stderr)
        return 1

    texts = {"package": write_package(tables), "rst": write_rst(tables), "json": write_json(tables)}
    stale = []
    for key, relative in OUTPUTS.items():
        path = root / relative
        if args.check:
            if not path.exists() or path.read_text() != texts[key]:
                stale.append(relative)
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(texts[key])

    print(f"gen_tables: ring {tables['ring']['poly_text']} after {summary['ring_attempts']} draws")
    print(f"gen_tables: misr {tables['misr']['poly_text']}")
    print(f"gen_tables: toggle {tables['toggle']['poly_text']}")
    print(f"gen_tables: all checks passed, min chain separation > {SEPARATION_SPAN}, "
          f"{summary['weight_functions']} output functions at least {WEIGHT_SEPARATION} cycles apart")
    if stale:
        for relative in stale:
            print(f"gen_tables: FAIL {relative} differs from the generator output", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
