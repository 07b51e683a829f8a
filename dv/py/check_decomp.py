#!/usr/bin/env python3
# ============================================================================
# check_decomp.py : Decompressor trace against a galois matrix model
# ============================================================================

import argparse
import sys

import galois
import numpy as np

from lbist_tables import Tables

GF2 = galois.GF(2)


def bits_vector(value, width):
    return GF2(np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8))


def vector_value(vector):
    return sum(int(bit) << i for i, bit in enumerate(np.array(vector)))


def main():
    parser = argparse.ArgumentParser(description="Decompressor trace check")
    parser.add_argument("trace")
    args = parser.parse_args()
    tables = Tables()

    ring = np.zeros((64, 64), dtype=np.uint8)
    for i in range(64):
        ring[i, (i + 63) % 64] ^= 1
    for src, dst in tables.ring_taps:
        ring[dst, src] ^= 1
    ring = GF2(ring)
    inject = {}
    for channels, stages in tables.injectors.items():
        matrix = np.zeros((64, channels), dtype=np.uint8)
        for k, stage in enumerate(stages):
            matrix[stage, k] = 1
        inject[channels] = GF2(matrix)

    # P <partition> <chains>, then per edge its inputs (C line) and the
    # outputs seen after it (O line)
    with open(args.trace) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines or lines[0][0] != "P":
        print("FAIL check_decomp: trace has no P line")
        return 1
    partition, chains = int(lines[0][1]), int(lines[0][2])
    phase = np.zeros((chains, 64), dtype=np.uint8)
    for c in range(chains):
        for stage in tables.phase_rows[c]:
            phase[c, stage] ^= 1
    phase = GF2(phase)
    salt = tables.part_salt[partition]
    powers = {0: GF2(np.eye(64, dtype=np.uint8))}

    def power(n):
        if n not in powers:
            powers[n] = power(n - 1) @ ring
        return powers[n]

    state = None
    anchor = None
    run = 0
    toggle = None
    checks = 0
    power_steps = 0
    failures = 0
    edges = 0
    pending = None
    for number, line in enumerate(lines[1:], 2):
        if line[0] == "C":
            pending = line
            continue
        if line[0] != "O" or pending is None:
            print("FAIL check_decomp: line %d not understood: %s" % (number, " ".join(line)))
            return 1
        clear, state_load = int(pending[1]), int(pending[2])
        ring_in, toggle_in = int(pending[3], 16), int(pending[4], 16)
        seed_load, entry = int(pending[5]), int(pending[6], 16)
        advance, injecting, channels = int(pending[7]), int(pending[8]), int(pending[9])
        channel, weight = int(pending[10], 16), int(pending[11])
        pending = None
        edges += 1

        # Ring update, highest priority first
        plain = False
        changed = True
        if clear:
            state = bits_vector(0, 64)
            toggle = None
        elif state_load:
            state = bits_vector(ring_in, 64)
            toggle = toggle_in
        elif seed_load:
            state = bits_vector((entry ^ salt) | 1, 64)
            toggle = (((entry >> 48) ^ (salt >> 48)) & 0xFFFF) | 1
        elif advance and state is not None:
            hold = False
            # Fill acts only on advances that inject no channel data
            if weight and not injecting:
                if toggle is None:
                    print("FAIL check_decomp: line %d holds on an unknown toggle state" % number)
                    return 1
                hold = (toggle & 7) < weight
                toggle = tables.toggle_step(toggle)
            if hold:
                changed = False
            elif injecting:
                mask = (1 << channels) - 1
                state = ring @ state + inject[channels] @ bits_vector(channel & mask, channels)
            else:
                plain = True
        else:
            changed = False

        # A run of plain steps is A^n applied to the state it started from
        if plain:
            if anchor is None:
                anchor = state
                run = 0
            run += 1
            state = power(run) @ anchor
            power_steps += 1
        elif changed:
            anchor = None

        if state is None:
            continue
        expected_scan = vector_value(phase @ state)
        expected_ring = vector_value(state)
        scan, ring_state, toggle_state = int(line[1], 16), int(line[2], 16), int(line[3], 16)
        checks += 1
        if scan != expected_scan or ring_state != expected_ring:
            failures += 1
            if failures <= 10:
                print("FAIL line %d: ring %016x, model %016x, scan-in %s" % (
                    number, ring_state, expected_ring,
                    "matches" if scan == expected_scan else "differs"))
        if toggle is not None:
            checks += 1
            if toggle_state != toggle:
                failures += 1
                if failures <= 10:
                    print("FAIL line %d: toggle %04x, model %04x" % (number, toggle_state, toggle))

    if checks == 0 or power_steps == 0:
        print("FAIL check_decomp: nothing checked (%d checks, %d plain steps)" % (checks, power_steps))
        return 1
    if failures:
        print("FAIL check_decomp: %d of %d checks failed" % (failures, checks))
        return 1
    print("PASS check_decomp: %d edges, %d output checks, %d plain steps as matrix powers, "
          "partition %d, %d chains" % (edges, checks, power_steps, partition, chains))
    return 0


if __name__ == "__main__":
    sys.exit(main())
