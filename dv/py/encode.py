#!/usr/bin/env python3
# ============================================================================
# encode.py : Test-cube encoder for the ring-generator decompressor
# ============================================================================

import argparse
import os
import sys
import time

import galois
import numpy as np

from lbist_tables import MASK64, REPO_ROOT, Tables, parity

GF2 = galois.GF(2)
CHANNEL_MODES = (8, 4, 2)
WARMUP_FOR_CHANNELS = {8: 8, 4: 16, 2: 32}
U64 = np.uint64


class Encoder:
    """Cube encoder for one channel count, warm-up and partition geometry.

    The solver works in y_t = A^-t x_t, where a channel bit only adds a fixed
    vector (y_{t+1} = y_t + A^-(t+1) B u_t). The consistent y_t form an affine
    subspace, kept as its constraints in reduced echelon form: a care bit adds
    one, and a channel bit that the subspace does not yet hold removes one.
    The constraints of every cycle are stored, and a backward pass picks y_T
    and then each cycle's channel bits.
    """

    def __init__(self, tables, channels, warmup, chain_lens):
        self.tables = tables
        self.channels = channels
        self.warmup = warmup
        self.chain_lens = list(chain_lens)
        self.length = max(self.chain_lens)
        self.last = warmup + self.length - 1

        # Care functionals in y coordinates, (A^T)^t f_c
        chains = len(self.chain_lens)
        functionals = np.array(tables.phase_masks[:chains], dtype=U64)
        self.functionals = np.zeros((self.last + 1, chains), dtype=U64)
        for t in range(self.last + 1):
            self.functionals[t] = functionals
            functionals = self._transpose_step(functionals)

        # Channel generators in y coordinates, A^-(t+1) e_inj
        inverse = np.linalg.inv(GF2(self._matrix()))
        columns = [int(sum(int(inverse[i, j]) << i for i in range(64))) for j in range(64)]
        vectors = [1 << stage for stage in tables.injectors[channels]]
        self.generators = []
        for _ in range(self.last):
            vectors = [self._apply(columns, v) for v in vectors]
            self.generators.append(vectors)

    def _matrix(self):
        matrix = np.zeros((64, 64), dtype=np.uint8)
        for j, column in enumerate(self.tables.ring_matrix_columns()):
            for i in range(64):
                matrix[i, j] = (column >> i) & 1
        return matrix

    @staticmethod
    def _apply(columns, vector):
        result = 0
        while vector:
            low = vector & -vector
            result ^= columns[low.bit_length() - 1]
            vector ^= low
        return result

    def _transpose_step(self, values):
        # (A^T f)[j] = f[j+1] ^ f[dst] for every tap (j, dst)
        result = (values >> U64(1)) | (values << U64(63))
        for src, dst in self.tables.ring_taps:
            result ^= ((values >> U64(dst)) & U64(1)) << U64(src)
        return result

    def care_time(self, chain, cell):
        return self.warmup + cell + self.length - self.chain_lens[chain]

    def encode(self, cares):
        """cares: iterable of (chain, cell, value). Returns channel cycles or None."""
        by_time = {}
        for chain, cell, value in cares:
            t = self.care_time(chain, cell)
            by_time.setdefault(t, []).append((int(self.functionals[t, chain]), value))

        # Forward: y_0 = 0
        rows = [1 << i for i in range(64)]
        consts = [0] * 64
        pivots = list(range(64))
        history = []
        for t in range(self.last + 1):
            for functional, value in by_time.get(t, ()):
                for i, pivot in enumerate(pivots):
                    if (functional >> pivot) & 1:
                        functional ^= rows[i]
                        value ^= consts[i]
                if functional == 0:
                    if value:
                        return None
                    continue
                pivot = (functional & -functional).bit_length() - 1
                for i, row in enumerate(rows):
                    if (row >> pivot) & 1:
                        rows[i] = row ^ functional
                        consts[i] ^= value
                rows.append(functional)
                consts.append(value)
                pivots.append(pivot)
            history.append((list(rows), list(consts), list(pivots)))
            if t == self.last:
                break

            for generator in self.generators[t]:
                hit = -1
                for i, row in enumerate(rows):
                    if (row & generator).bit_count() & 1:
                        if hit < 0:
                            hit = i
                        else:
                            rows[i] = row ^ rows[hit]
                            consts[i] ^= consts[hit]
                if hit >= 0:
                    del rows[hit], consts[hit], pivots[hit]

        # Backward
        y = 0
        for const, pivot in zip(consts, pivots):
            if const:
                y |= 1 << pivot
        cycles = [0] * (self.last + 1)
        for t in range(self.last - 1, -1, -1):
            rows, consts, _ = history[t]
            generators = self.generators[t]
            equations = []
            for row, const in zip(rows, consts):
                mask = 0
                for k, generator in enumerate(generators):
                    if (row & generator).bit_count() & 1:
                        mask |= 1 << k
                equations.append((mask, const ^ ((row & y).bit_count() & 1)))
            bits = solve_small(equations)
            cycles[t] = bits
            for k, generator in enumerate(generators):
                if (bits >> k) & 1:
                    y ^= generator
        if y != 0:
            raise RuntimeError("backward pass did not return to the cleared ring")
        return cycles

    def scan_in_bits(self, cycles, cares):
        """Replays the ring in state coordinates and returns each care cell's bit."""
        wanted = {}
        for chain, cell, _ in cares:
            wanted.setdefault(self.care_time(chain, cell), []).append((chain, cell))
        state = 0
        bits = {}
        for t, channel_bits in enumerate(cycles):
            for chain, cell in wanted.get(t, ()):
                bits[(chain, cell)] = parity(state & self.tables.phase_masks[chain])
            state = self.tables.ring_step(state, channel_bits, self.channels)
        return bits

    def meets(self, cycles, cares):
        bits = self.scan_in_bits(cycles, cares)
        return all(bits[(chain, cell)] == value for chain, cell, value in cares)


def solve_small(equations):
    """Solves rows (mask, rhs) over GF(2) with free bits zero."""
    pivots = {}
    for mask, rhs in equations:
        for bit, (pmask, prhs) in pivots.items():
            if (mask >> bit) & 1:
                mask ^= pmask
                rhs ^= prhs
        if mask == 0:
            if rhs:
                raise RuntimeError("backward system inconsistent")
            continue
        bit = mask.bit_length() - 1
        for other, (pmask, prhs) in list(pivots.items()):
            if (pmask >> bit) & 1:
                pivots[other] = (pmask ^ mask, prhs ^ rhs)
        pivots[bit] = (mask, rhs)
    bits = 0
    for bit, (mask, rhs) in pivots.items():
        if rhs:
            bits |= 1 << bit
    return bits


def random_cube(rng, chain_lens, care_count):
    cells = np.array(chain_lens)
    offsets = np.concatenate(([0], np.cumsum(cells)))
    picks = np.sort(rng.choice(int(offsets[-1]), size=care_count, replace=False))
    chains = np.searchsorted(offsets, picks, side="right") - 1
    positions = picks - offsets[chains]
    values = rng.integers(0, 2, size=care_count)
    return list(zip(chains.tolist(), positions.tolist(), values.tolist()))


# ============================================================================
# Dense cross-check
# ============================================================================
def dense_solve(encoder, cares):
    """Full symbolic solve over every channel bit with galois."""
    channels = encoder.channels
    count = channels * (encoder.last + 1)
    state = [0] * 64
    rows = {}
    wanted = {}
    for chain, cell, value in cares:
        wanted.setdefault(encoder.care_time(chain, cell), []).append((chain, cell, value))
    injectors = encoder.tables.injectors[channels]
    taps = encoder.tables.ring_taps
    for t in range(encoder.last + 1):
        for chain, cell, value in wanted.get(t, ()):
            expr = 0
            for stage in encoder.tables.phase_rows[chain]:
                expr ^= state[stage]
            rows[(chain, cell)] = (expr, value)
        nxt = [state[(i + 63) % 64] for i in range(64)]
        for src, dst in taps:
            nxt[dst] ^= state[src]
        for k, stage in enumerate(injectors):
            nxt[stage] ^= 1 << (t * channels + k)
        state = nxt

    order = list(rows.values())
    matrix = np.zeros((len(order), count + 1), dtype=np.uint8)
    for r, (expr, value) in enumerate(order):
        for v in range(count):
            matrix[r, v] = (expr >> v) & 1
        matrix[r, count] = value
    reduced = GF2(matrix).row_reduce()
    solution = 0
    for row in np.array(reduced):
        nonzero = np.flatnonzero(row[:count])
        if nonzero.size == 0:
            if row[count]:
                return None
            continue
        if row[count]:
            solution |= 1 << int(nonzero[0])
    return [(solution >> (t * channels)) & ((1 << channels) - 1) for t in range(encoder.last + 1)]


def run_check(tables, args):
    rng = np.random.default_rng(args.seed)
    failures = 0
    verdicts = {True: 0, False: 0}
    cases = 0
    for channels in CHANNEL_MODES:
        warmup = 4
        chain_lens = [24] * 48 + [24 - (c % 7) for c in range(16)]
        encoder = Encoder(tables, channels, warmup, chain_lens)
        capacity = channels * (warmup + max(chain_lens))
        for cube_index in range(args.cubes):
            care = int(capacity * (0.3 + 0.8 * cube_index / max(1, args.cubes - 1)))
            cube = random_cube(rng, chain_lens, care)
            fast = encoder.encode(cube)
            dense = dense_solve(encoder, cube)
            cases += 1
            agree = (fast is None) == (dense is None)
            valid = fast is None or encoder.meets(fast, cube)
            dense_valid = dense is None or encoder.meets(dense, cube)
            verdicts[fast is not None] += 1
            if not (agree and valid and dense_valid):
                failures += 1
                print("FAIL cube %d (%d channels, %d care bits): forward %s, dense %s"
                      % (cube_index, channels, care, "ok" if fast else "none",
                         "ok" if dense else "none"))
    if verdicts[True] == 0 or verdicts[False] == 0:
        print("FAIL cross-check saw only one verdict (%d encodable, %d not)"
              % (verdicts[True], verdicts[False]))
        failures += 1
    if failures:
        print("FAIL encode check: %d of %d cubes disagree" % (failures, cases))
        return 1
    print("PASS encode check: %d cubes agree with the dense galois solve (%d encodable, %d not)"
          % (cases, verdicts[True], verdicts[False]))
    return 0


# ============================================================================
# Encoding rates
# ============================================================================
def run_rates(tables, args):
    chain_lens = [args.length] * args.chains
    cells = args.chains * args.length
    start = time.time()
    results = []
    failures = 0
    for density in (0.01, 0.015):
        care = int(cells * density)
        for channels in CHANNEL_MODES:
            warmup = WARMUP_FOR_CHANNELS[channels]
            encoder = Encoder(tables, channels, warmup, chain_lens)
            rng = np.random.default_rng([args.seed, channels, int(density * 1000)])
            t0 = time.process_time()
            encoded = 0
            for _ in range(args.cubes):
                cube = random_cube(rng, chain_lens, care)
                cycles = encoder.encode(cube)
                if cycles is not None:
                    if not encoder.meets(cycles, cube):
                        failures += 1
                    encoded += 1
            elapsed = time.process_time() - t0
            results.append((density, care, channels, warmup, encoded, elapsed))

    print("Encoding rate, %d chains x %d cells, %d random cubes per figure, seed %d"
          % (args.chains, args.length, args.cubes, args.seed))
    print()
    print("  Care bits      Channels  W   Variables  Encoded   Rate     CPU time per cube")
    for density, care, channels, warmup, encoded, elapsed in results:
        variables = channels * (warmup + args.length)
        print("  %4.1f%% %6d   %8d  %2d  %9d  %4d/%-4d %6.2f%%  %8.1f ms"
              % (density * 100, care, channels, warmup, variables, encoded, args.cubes,
                 100.0 * encoded / args.cubes, 1000.0 * elapsed / args.cubes))
    total = time.time() - start
    print()
    print("Run time %.1f s (wall clock)" % total)

    target = [r for r in results if r[0] == 0.01 and r[2] == 8][0]
    rate = 100.0 * target[4] / args.cubes
    print("Target: at least 99%% of 1%% cubes through 8 channels: %.2f%% %s"
          % (rate, "met" if rate >= 99.0 else "NOT MET"))
    if failures:
        print("FAIL encode rates: %d encodings do not meet their cubes" % failures)
        return 1
    print("PASS encode rates: %d figures of %d cubes, every encoding replayed against its cube"
          % (len(results), args.cubes))
    return 0


# ============================================================================
# Shared pattern set
# ============================================================================
def chain_lengths(length, chains, ragged):
    if ragged <= 1:
        return [length] * chains
    return [length - (c % ragged) for c in range(chains)]


def run_patterns(tables, args):
    lengths = [int(x) for x in args.lengths.split(",")]
    partitions = len(lengths)
    geometry = [chain_lengths(lengths[p], args.chains, args.ragged) for p in range(partitions)]
    rng = np.random.default_rng(args.seed)
    warmups = {c: WARMUP_FOR_CHANNELS[c] for c in CHANNEL_MODES}
    encoders = {(c, p): Encoder(tables, c, warmups[c], geometry[p])
                for c in CHANNEL_MODES for p in range(partitions)}

    cubes = []
    redraws = 0
    for k in range(args.patterns):
        row = []
        for p in range(partitions):
            care = max(1, int(round(args.care_per_cycle * lengths[p])))
            while True:
                cube = random_cube(rng, geometry[p], care)
                encoded = {c: encoders[(c, p)].encode(cube) for c in CHANNEL_MODES}
                if all(encoded[c] is not None for c in CHANNEL_MODES):
                    break
                redraws += 1
            for c in CHANNEL_MODES:
                if not encoders[(c, p)].meets(encoded[c], cube):
                    print("FAIL pattern %d partition %d: %d-channel encoding misses a care bit"
                          % (k, p, c))
                    return 1
            row.append((cube, encoded))
        cubes.append(row)

    os.makedirs(args.out, exist_ok=True)
    for c in CHANNEL_MODES:
        path = os.path.join(args.out, "patterns_c%d.txt" % c)
        with open(path, "w") as handle:
            handle.write("%d %d %d %d %d\n" % (partitions, args.chains, args.patterns, c, warmups[c]))
            for p in range(partitions):
                handle.write(" ".join(str(x) for x in geometry[p]) + "\n")
            for k in range(args.patterns):
                for p in range(partitions):
                    cube, encoded = cubes[k][p]
                    stimulus = encoded[c]
                    handle.write("%d %d %d %d\n" % (k, p, len(stimulus), len(cube)))
                    handle.write(" ".join("%x" % bits for bits in stimulus) + "\n")
                    for chain, cell, value in cube:
                        handle.write("%d %d %d\n" % (chain, cell, value))
        print("wrote %s" % os.path.relpath(path, os.getcwd()))
    print("PASS encode patterns: %d patterns x %d partitions, encoded for 8, 4 and 2 channels "
          "(%d cubes redrawn)" % (args.patterns, partitions, redraws))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Test-cube encoder")
    sub = parser.add_subparsers(dest="command", required=True)

    rates = sub.add_parser("rates")
    rates.add_argument("--chains", type=int, default=512)
    rates.add_argument("--length", type=int, default=256)
    rates.add_argument("--cubes", type=int, default=300)
    rates.add_argument("--seed", type=int, default=2024)

    check = sub.add_parser("check")
    check.add_argument("--cubes", type=int, default=10)
    check.add_argument("--seed", type=int, default=7)

    patterns = sub.add_parser("patterns")
    patterns.add_argument("--lengths", default="32", help="L_p of each partition, comma separated")
    patterns.add_argument("--chains", type=int, default=512)
    patterns.add_argument("--ragged", type=int, default=1,
                          help="chain c is L_p - (c mod N) long; 1 keeps every chain at L_p")
    patterns.add_argument("--patterns", type=int, default=4)
    patterns.add_argument("--care-per-cycle", type=float, default=1.0)
    patterns.add_argument("--seed", type=int, default=31)
    patterns.add_argument("--out", default=os.path.join(REPO_ROOT, "build", "model", "patterns"))

    for command in (rates, check, patterns):
        command.add_argument("--tables", default=None)
    args = parser.parse_args()
    tables = Tables(args.tables) if args.tables else Tables()

    if args.command == "rates":
        return run_rates(tables, args)
    if args.command == "check":
        return run_check(tables, args)
    return run_patterns(tables, args)


if __name__ == "__main__":
    sys.exit(main())
