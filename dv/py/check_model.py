#!/usr/bin/env python3
# ============================================================================
# check_model.py : Reference-model trace against a galois matrix model
# ============================================================================

import argparse
import sys

import galois
import numpy as np

from lbist_tables import Tables
from misr_div import signature

GF2 = galois.GF(2)


def next_entry(checks, lengths, partition, first):
    """Next checkpoint of a partition; the first invalid entry ends the table."""
    for entry in range(first, 16):
        if not checks[entry][0]:
            break
        if checks[entry][1] == partition and checks[entry][3] < lengths[partition]:
            return entry
    return 16


class MatrixModel:
    """Ring, phase shifter and compactor as GF(2) matrices."""

    def __init__(self, tables, chains):
        self.tables = tables
        self.chains = chains
        ring = np.zeros((64, 64), dtype=np.uint8)
        for i in range(64):
            ring[i, (i + 63) % 64] ^= 1
        for src, dst in tables.ring_taps:
            ring[dst, src] ^= 1
        self.ring = GF2(ring)
        self.inject = {}
        for channels, stages in tables.injectors.items():
            matrix = np.zeros((64, channels), dtype=np.uint8)
            for k, stage in enumerate(stages):
                matrix[stage, k] = 1
            self.inject[channels] = GF2(matrix)
        phase = np.zeros((chains, 64), dtype=np.uint8)
        for c in range(chains):
            for stage in tables.phase_rows[c]:
                phase[c, stage] ^= 1
        self.phase = GF2(phase)

    def vector(self, value, width=64):
        return GF2(np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8))

    @staticmethod
    def value(vector):
        return sum(int(bit) << i for i, bit in enumerate(np.array(vector)))

    def step(self, state, channels=0, bits=0):
        nxt = self.ring @ state
        if channels:
            nxt = nxt + self.inject[channels] @ self.vector(bits, channels)
        return nxt

    def scan_in(self, state):
        return self.value(self.phase @ state)


class Trace:
    def __init__(self, path):
        with open(path) as handle:
            self.lines = [line.split() for line in handle if line.strip()]
        self.position = 0

    def peek(self):
        return self.lines[self.position] if self.position < len(self.lines) else None

    def take(self, tag=None):
        line = self.peek()
        if line is None:
            raise SystemExit("FAIL check_model: trace ends early")
        if tag is not None and line[0] != tag:
            raise SystemExit("FAIL check_model: expected %s at trace line %d, got %s"
                             % (tag, self.position + 1, " ".join(line)))
        self.position += 1
        return line


class Checker:
    def __init__(self, tables, chains):
        self.tables = tables
        self.model = MatrixModel(tables, chains)
        self.chains = chains
        self.failures = 0
        self.checks = 0

    def expect(self, condition, text):
        self.checks += 1
        if not condition:
            self.failures += 1
            if self.failures <= 20:
                print("FAIL %s" % text)

    def lens(self, chain_len, ragged):
        if ragged <= 1:
            return [chain_len] * self.chains
        return [chain_len - (c % ragged) for c in range(self.chains)]

    def check_beats(self, trace, name, words, expected_header, payload_bits, payload_width):
        beats = []
        while trace.peek() and trace.peek()[0] == "Q":
            line = trace.take("Q")
            beats.append((int(line[1]), int(line[2], 16)))
        total = (len(payload_bits) * payload_width + 63) // 64
        self.expect(len(beats) == 2 + total, "%s: %d beats, expected %d" % (name, len(beats), 2 + total))
        if len(beats) != 2 + total:
            return
        self.expect(all(last == (i == len(beats) - 1) for i, (last, _) in enumerate(beats)),
                    "%s: tlast on the last beat only" % name)
        self.expect(beats[0][1] == expected_header[0], "%s: header beat 0 %016x, expected %016x"
                    % (name, beats[0][1], expected_header[0]))
        self.expect(beats[1][1] == expected_header[1], "%s: header beat 1 %016x, expected %016x"
                    % (name, beats[1][1], expected_header[1]))
        payload = 0
        for i, (_, data) in enumerate(beats[2:]):
            payload |= data << (64 * i)
        expected = 0
        for t, bits in enumerate(payload_bits):
            for b in range(payload_width):
                if (bits >> b) & 1:
                    expected |= 1 << (t * payload_width + b)
        self.expect(payload == expected, "%s: payload bits" % name)

    # ------------------------------------------------------------------------
    # Compression loads
    # ------------------------------------------------------------------------
    def compress(self, trace, fields):
        channels, warmup, chain_len, ragged = (int(x) for x in fields[1:5])
        name = "compress C=%d W=%d L_p=%d" % (channels, warmup, chain_len)
        stim = [int(trace.take("U")[1], 16) for _ in range(warmup + chain_len)]
        state = self.model.vector(0)
        for t in range(warmup):
            state = self.model.step(state, channels, stim[t])
        loads = []
        for j in range(chain_len):
            expected = self.model.scan_in(state)
            got = int(trace.take("I")[1], 16)
            self.expect(got == expected, "%s: scan-in of real load cycle %d" % (name, j))
            loads.append(expected)
            state = self.model.step(state, channels, stim[warmup + j])
        lens = self.lens(chain_len, ragged)
        for c in range(self.chains):
            line = trace.take("X")
            cells = int(line[2], 16)
            expected = 0
            for x in range(lens[c]):
                expected |= ((loads[x + chain_len - lens[c]] >> c) & 1) << x
            self.expect(int(line[1]) == c and cells == expected, "%s: cells of chain %d" % (name, c))

        header = trace.take("PACKET")
        partition, pattern, last, mask = int(header[2]), int(header[3]), int(header[4]), int(header[5], 16)
        beats = (len(stim) * channels + 63) // 64
        beat0 = 1 | (partition << 8) | (beats << 16) | (last << 28) | (pattern << 32)
        self.check_beats(trace, name + " pattern packet", None, (beat0, mask), stim, channels)

    # ------------------------------------------------------------------------
    # LBIST loads
    # ------------------------------------------------------------------------
    def fill(self, state, enable, entry, codes):
        """Scan-in word from a GF(2) ring state, weighted when the entry's enable is set."""
        if (enable >> entry) & 1:
            return self.tables.weighted_scan_in(self.model.value(state), self.chains, codes)
        return self.model.scan_in(state)

    @staticmethod
    def codes(text):
        value = int(text, 16)
        return [(value >> (3 * g)) & 7 for g in range(32)]

    def lbist(self, trace, fields):
        partition, weight, reload, patterns, chain_len = (int(x) for x in fields[1:6])
        enable = int(fields[6], 16)
        codes = self.codes(fields[7])
        name = "lbist p=%d w=%d R=%d enable %04x" % (partition, weight, reload, enable)
        seeds = [int(trace.take("E")[1], 16) for _ in range(16)]
        salt = self.tables.part_salt[partition]
        state = toggle = None
        for k in range(patterns):
            entry = (k // reload) % 16 if reload else 0
            if k == 0 or (reload and k % reload == 0):
                state = self.model.vector((seeds[entry] ^ salt) | 1)
                toggle = (((seeds[entry] >> 48) ^ (salt >> 48)) & 0xFFFF) | 1
            line = trace.take("P")
            self.expect(int(line[1]) == k and int(line[2], 16) == self.model.value(state)
                        and int(line[3], 16) == toggle and int(line[4]) == entry,
                        "%s: start state of pattern %d" % (name, k))
            for j in range(chain_len):
                got = int(trace.take("I")[1], 16)
                self.expect(got == self.fill(state, enable, entry, codes),
                            "%s: scan-in of pattern %d cycle %d" % (name, k, j))
                hold = False
                if weight:
                    hold = (toggle & 7) < weight
                    toggle = self.tables.toggle_step(toggle)
                if not hold:
                    state = self.model.step(state)
        got = int(trace.take("F")[1], 16)
        self.expect(got == self.fill(state, enable, entry, codes), "%s: final-pass scan-in" % name)

    # ------------------------------------------------------------------------
    # Unload, observation and MISR
    # ------------------------------------------------------------------------
    def observe(self, trace, fields):
        channels, chain_len, ragged, responses = (int(x) for x in fields[1:5])
        initial = int(fields[5], 16)
        session_len = int(fields[6])
        name = "observe C=%d L_p=%d" % (channels, chain_len)
        lens = self.lens(chain_len, ragged)
        static_mask = 0x21
        steps = []
        unknown_hits = 0
        for r in range(responses):
            line = trace.take("R")
            first, pattern_mask = int(line[1]), int(line[2], 16)
            value, unknown = [], []
            for c in range(self.chains):
                cells = trace.take("X")
                value.append(int(cells[2], 16))
                unknown.append(int(cells[3], 16))
            next_bits = [int(trace.take("I")[1], 16) for _ in range(chain_len)]
            masked = 0xFFFFFFFF if first else static_mask | pattern_mask
            folded_all = []
            for i in range(chain_len):
                o8 = 0
                hit = False
                for c in range(self.chains):
                    if (masked >> (c // 16)) & 1:
                        continue
                    if i < lens[c]:
                        bit = (value[c] >> i) & 1
                        hit |= bool((unknown[c] >> i) & 1)
                    else:
                        index = max(0, i - lens[c] - (session_len - chain_len))
                        bit = (next_bits[index] >> c) & 1
                    o8 ^= bit << (c % 8)
                unknown_hits += hit
                o4 = (o8 & 0xF) ^ (o8 >> 4)
                o2 = (o4 & 0x3) ^ (o4 >> 2)
                folded = {8: o8, 4: o4, 2: o2}[channels]
                line = trace.take("O")
                self.expect(int(line[1], 16) == o8 and int(line[2], 16) == folded,
                            "%s: response %d step %d o8 %s, expected %02x/%02x"
                            % (name, r, i, " ".join(line[1:]), o8, folded))
                folded_all.append(folded)
                if not first:
                    steps.append(o8)
            misr = int(trace.take("M")[1], 16)
            self.expect(misr == signature(self.tables, initial, steps),
                        "%s: MISR after response %d against the polynomial division" % (name, r))
            if not first:
                header = trace.take("PACKET")
                partition, pattern = int(header[2]), int(header[3])
                beats = (chain_len * channels + 63) // 64
                beat0 = 8 | (partition << 8) | (beats << 16) | (pattern << 32)
                beat1 = chain_len | (channels << 16)
                self.check_beats(trace, name + " response packet", None, (beat0, beat1),
                                 folded_all, channels)
        line = trace.take("XCOUNT")
        self.expect(int(line[1]) == unknown_hits, "%s: unknown-bit count %s, expected %d"
                    % (name, line[1], unknown_hits))
        self.expect(unknown_hits > 0, "%s: the trace exercises the unknown-bit report" % name)

    # ------------------------------------------------------------------------
    # LBIST sessions: reloads, mask table, snapshots, checkpoints, fail log
    # ------------------------------------------------------------------------
    def session(self, trace, fields):
        tag = fields[1]
        chains, patterns, reload, interval, weight = (int(x) for x in fields[2:7])
        active = int(fields[7], 16)
        start = int(fields[8])
        name = "session %s" % tag
        seeds = [int(trace.take("E")[1], 16) for _ in range(16)]
        enable = int(trace.take("WE")[1], 16)
        parts = [p for p in range(8) if (active >> p) & 1]
        lens, static, xsrc, golden, codes = {}, {}, {}, {}, {}
        for p in parts:
            line = trace.take("L")
            static[p] = int(line[2], 16)
            lens[p] = [int(x) for x in line[3:]]
            codes[p] = self.codes(trace.take("WC")[2])
            xsrc[p] = {}
            while trace.peek()[0] == "XS":
                line = trace.take("XS")
                xsrc[p][int(line[2])] = int(line[3], 16)
            golden[p] = int(trace.take("G")[2], 16)
        defect = None
        if trace.peek()[0] == "D":
            defect = tuple(int(x) for x in trace.take("D")[1:5])
        masks = [tuple(int(x, 16) if i == 3 else int(x) for i, x in enumerate(trace.take("MT")[1:5]))
                 for _ in range(16)]
        checks = []
        for _ in range(16):
            line = trace.take("CP")
            checks.append((int(line[1]), int(line[2]), int(line[3]), int(line[4]), int(line[5], 16)))
        snaps_got = []
        while trace.peek()[0] == "N":
            line = trace.take("N")
            entry = {"k": int(line[1]), "seed": int(line[2]), "mask": int(line[3]),
                     "reload": int(line[4]), "parts": {}}
            for p in parts:
                part = trace.take("NP")
                entry["parts"][int(part[1])] = (int(part[2], 16), int(part[3], 16), int(part[4], 16),
                                                int(part[5]), int(part[6]))
            snaps_got.append(entry)
        fails_got = []
        while trace.peek()[0] == "F":
            fails_got.append(tuple(int(x, 16) if i == 4 else int(x)
                                   for i, x in enumerate(trace.take("F")[1:6])))
        sigs_got = {}
        for p in parts:
            line = trace.take("Z")
            sigs_got[int(line[1])] = (int(line[2], 16), int(line[3]))
        trace.take("ENDSESSION")

        longest = max(max(lens[p]) for p in parts)
        length = {p: max(lens[p]) for p in parts}
        full = (1 << 256) - 1

        def lmask(n):
            return (1 << n) - 1

        def seed(entry, p):
            salt = self.tables.part_salt[p]
            return ((entry ^ salt) | 1, (((entry >> 48) ^ (salt >> 48)) & 0xFFFF) | 1)

        def capture(p, cells):
            out = []
            for c in range(chains):
                base = c - c % 16
                partner = base + (c % 16 + 1) % 16
                neighbour = base + (c % 16 + 5) % 16
                v = cells[c] ^ ((cells[c] >> 1) & cells[partner]) ^ (~cells[neighbour] & full)
                v &= lmask(lens[p][c])
                if defect and p == defect[0] and c == defect[1]:
                    v = (v & ~(1 << defect[2])) | (defect[3] << defect[2])
                out.append(v)
            return out

        # Reference run from pattern 0, snapshots taken with every field
        ring, toggle, misr, ptr = {}, {}, {}, {}
        seed_ptr = 0
        for p in parts:
            ring[p], toggle[p] = seed(seeds[0], p)
            misr[p] = 0
            ptr[p] = next_entry(checks, length, p, 0)
        mask_ptr = 0
        snaps, fails = [], []
        captured, pending = {}, {p: 0 for p in parts}
        for k in range(patterns):
            if reload and k and k % reload == 0:
                seed_ptr = (seed_ptr + 1) % 16
                for p in parts:
                    ring[p], toggle[p] = seed(seeds[seed_ptr], p)
            snap = None
            if interval and k and k % interval == 0:
                snap = {"k": k, "seed": seed_ptr, "mask": mask_ptr,
                        "reload": reload - k % reload if reload else 0, "parts": {}}
            loads = {}
            for p in parts:
                if snap:
                    snap["parts"][p] = [ring[p], toggle[p]]
                bits = []
                for j in range(length[p]):
                    bits.append(self.fill(self.model.vector(ring[p]), enable, seed_ptr, codes[p]))
                    hold = False
                    if weight:
                        hold = (toggle[p] & 7) < weight
                        toggle[p] = self.tables.toggle_step(toggle[p])
                    if not hold:
                        ring[p] = self.tables.ring_step(ring[p])
                loads[p] = bits
                if k:
                    self.unload(p, k - 1, captured[p], bits, lens[p], length[p], longest,
                                static[p] | pending[p], misr, ptr, checks, fails, length)
                if snap:
                    done = ptr[p] >= 16
                    snap["parts"][p] += [misr[p], int(done), 0 if done else ptr[p]]
                cells = []
                for c in range(chains):
                    v = 0
                    for x in range(lens[p][c]):
                        v |= ((bits[x + length[p] - lens[p][c]] >> c) & 1) << x
                    cells.append(v)
                captured[p] = capture(p, cells)
            if snap:
                snaps.append(snap)
            pending = {p: 0 for p in parts}
            while mask_ptr < 16 and masks[mask_ptr][0] and masks[mask_ptr][2] <= k:
                if masks[mask_ptr][2] == k:
                    pending[masks[mask_ptr][1]] |= masks[mask_ptr][3]
                mask_ptr += 1
            if mask_ptr < 16 and not masks[mask_ptr][0]:
                mask_ptr = 16
        for p in parts:
            held = self.fill(self.model.vector(ring[p]), enable, seed_ptr, codes[p])
            self.unload(p, patterns - 1, captured[p], [held] * length[p], lens[p], length[p],
                        longest, static[p] | pending[p], misr, ptr, checks, fails, length)
        for p in parts:
            if misr[p] != golden[p]:
                fails.append((p, 2, patterns - 1, length[p] - 1, misr[p]))

        # A restart trace holds the snapshots and fail records from its start
        if start >= 0:
            snaps = [s for s in snaps if s["k"] >= start]
            fails = [f for f in fails if f[1] == 2 or (f[2], f[3]) >= (start, 0)]
        self.expect(len(snaps_got) == len(snaps), "%s: %d snapshots, expected %d"
                    % (name, len(snaps_got), len(snaps)))
        for got, exp in zip(snaps_got, snaps):
            self.expect(got["k"] == exp["k"] and got["seed"] == exp["seed"]
                        and got["mask"] == exp["mask"] and got["reload"] == exp["reload"],
                        "%s: snapshot %d global part %s, expected %s"
                        % (name, exp["k"], [got[x] for x in ("k", "seed", "mask", "reload")],
                           [exp[x] for x in ("k", "seed", "mask", "reload")]))
            for p in parts:
                self.expect(tuple(got["parts"][p]) == tuple(exp["parts"][p]),
                            "%s: snapshot %d partition %d %s, expected %s"
                            % (name, exp["k"], p, got["parts"][p], exp["parts"][p]))
        key = lambda f: (f[1] == 2, f[2], f[3], f[0])
        self.expect(fails_got == sorted(fails, key=key),
                    "%s: fail records %s, expected %s" % (name, fails_got[:4], fails[:4]))
        order = [(f[2], f[3]) for f in fails_got if f[1] == 1]
        self.expect(order == sorted(order), "%s: fail records out of step order" % name)
        for p in parts:
            self.expect(sigs_got[p][0] == misr[p], "%s: signature of partition %d" % (name, p))
        if tag == "good":
            self.expect(not fails and any(c[0] for c in checks),
                        "%s: good run with checkpoints and no fail record" % name)
        if tag == "defect":
            self.expect(any(f[1] == 1 for f in fails) and any(f[1] == 2 for f in fails),
                        "%s: defect gives checkpoint and golden records" % name)

    def unload(self, p, k, captured, next_bits, lens, length, longest, masked, misr, ptr,
               checks, fails, lengths):
        for i in range(length):
            o8 = 0
            for c in range(len(lens)):
                if (masked >> (c // 16)) & 1:
                    continue
                if i < lens[c]:
                    bit = (captured[c] >> i) & 1
                else:
                    index = max(0, i - lens[c] - (longest - length))
                    bit = (next_bits[index] >> c) & 1
                o8 ^= bit << (c % 8)
            misr[p] = self.tables.misr_step(misr[p], o8)
            while ptr[p] < 16 and checks[ptr[p]][2] < k:
                ptr[p] = next_entry(checks, lengths, p, ptr[p] + 1)
            e = ptr[p]
            if e < 16 and checks[e][2] == k and checks[e][3] == i:
                if misr[p] != checks[e][4]:
                    fails.append((p, 1, k, i, misr[p]))
                ptr[p] = next_entry(checks, lengths, p, e + 1)

    def end_packet(self, trace, fields):
        count = int(fields[2])
        beats = []
        while trace.peek() and trace.peek()[0] == "Q":
            line = trace.take("Q")
            beats.append((int(line[1]), int(line[2], 16)))
        self.expect(beats == [(0, 2 | (count << 32)), (1, 0)], "end-of-set packet")


def main():
    parser = argparse.ArgumentParser(description="Reference-model trace check")
    parser.add_argument("trace")
    parser.add_argument("--chains", type=int, default=128)
    args = parser.parse_args()
    tables = Tables()
    checker = Checker(tables, args.chains)
    trace = Trace(args.trace)
    records = 0
    while trace.peek() is not None:
        fields = trace.take()
        if fields[0] == "COMPRESS":
            checker.compress(trace, fields)
            records += 1
        elif fields[0] == "LBIST":
            checker.lbist(trace, fields)
            records += 1
        elif fields[0] == "OBSERVE":
            checker.observe(trace, fields)
            records += 1
        elif fields[0] == "SESSION":
            checker.session(trace, fields)
            records += 1
        elif fields[0] == "PACKET" and fields[1] == "end":
            checker.end_packet(trace, fields)
        elif fields[0] == "END":
            checker.expect(int(fields[1]) == records, "trace holds %s records, read %d"
                           % (fields[1], records))
        else:
            print("FAIL check_model: unexpected trace line: %s" % " ".join(fields))
            return 1
    if records == 0:
        print("FAIL check_model: empty trace")
        return 1
    if checker.failures:
        print("FAIL check_model: %d of %d checks failed" % (checker.failures, checker.checks))
        return 1
    print("PASS check_model: %d records, %d checks against the matrix model"
          % (records, checker.checks))
    return 0


if __name__ == "__main__":
    sys.exit(main())
