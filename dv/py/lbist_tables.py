# ============================================================================
# lbist_tables.py : Slice constant tables and GF(2) helpers
# ============================================================================

import json
import os

MASK64 = (1 << 64) - 1
RING_WIDTH = 64
MISR_WIDTH = 64
TOGGLE_WIDTH = 16
COMPACT_WIDTH = 8

REPO_ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFAULT_TABLES = os.path.join(REPO_ROOT, "doc", "gen", "tables.json")


def parity(value):
    return value.bit_count() & 1


class Tables:
    """Constant tables of the specification, read from doc/gen/tables.json."""

    def __init__(self, path=DEFAULT_TABLES):
        with open(path) as handle:
            data = json.load(handle)

        ring = data["ring"]
        if ring["width"] != RING_WIDTH:
            raise ValueError("ring width %d" % ring["width"])
        self.ring_taps = [(tap["src"], tap["dst"]) for tap in ring["taps"]]
        self.ring_poly_low = int(ring["poly_low"], 16)
        self.injectors = {int(c): list(stages) for c, stages in data["injector_stages"].items()}
        self.phase_rows = [tuple(row) for row in data["phase_shifter"]]

        misr = data["misr"]
        if misr["width"] != MISR_WIDTH:
            raise ValueError("MISR width %d" % misr["width"])
        self.misr_poly_low = int(misr["poly_low"], 16)
        self.misr_inj = list(misr["inj_stages"])

        toggle = data["toggle"]
        if toggle["width"] != TOGGLE_WIDTH:
            raise ValueError("toggle LFSR width %d" % toggle["width"])
        self.toggle_poly_low = int(toggle["poly_low"], 16)
        self.part_salt = [int(salt, 16) for salt in data["part_salt"]]

        # Scan-in functional of each chain; XOR keeps a repeated stage honest
        self.phase_masks = [self.row_mask(row) for row in self.phase_rows]

        # Weight networks b and c, absent from tables of an older generator
        self.weight_masks = None
        if "weight_b_taps" in data and "weight_c_taps" in data:
            self.weight_masks = ([self.row_mask(row) for row in data["weight_b_taps"]],
                                 [self.row_mask(row) for row in data["weight_c_taps"]])

        # Tap contributions grouped by source stage
        self._tap_by_src = {}
        for src, dst in self.ring_taps:
            self._tap_by_src[src] = self._tap_by_src.get(src, 0) ^ (1 << dst)

    @staticmethod
    def row_mask(row):
        mask = 0
        for stage in row:
            mask ^= 1 << stage
        return mask

    # ------------------------------------------------------------------------
    # Ring generator
    # ------------------------------------------------------------------------
    def ring_step(self, state, channel_bits=0, channels=0):
        """One ring step. channel_bits bit k is channel k of a C-channel mode."""
        nxt = ((state << 1) | (state >> 63)) & MASK64
        for src, dsts in self._tap_by_src.items():
            if (state >> src) & 1:
                nxt ^= dsts
        if channels:
            for k, stage in enumerate(self.injectors[channels]):
                if (channel_bits >> k) & 1:
                    nxt ^= 1 << stage
        return nxt

    def ring_matrix_columns(self):
        """Column j of the transition matrix as a 64-bit int (image of e_j)."""
        return [self.ring_step(1 << j) for j in range(RING_WIDTH)]

    def scan_in(self, state, chains):
        return [parity(state & self.phase_masks[c]) for c in range(chains)]

    # ------------------------------------------------------------------------
    # Weighted fill
    # ------------------------------------------------------------------------
    def weighted_scan_in(self, state, chains, codes):
        """Scan-in word of one advance, codes[g] the code of group g."""
        if self.weight_masks is None:
            raise SystemExit("FAIL: the constant tables hold no weight networks")
        b_masks, c_masks = self.weight_masks
        word = 0
        for x in range(chains):
            a = parity(state & self.phase_masks[x])
            b = parity(state & b_masks[x])
            c = parity(state & c_masks[x])
            code = codes[x // 16]
            if code == 0:
                bit = a
            elif code == 1:
                bit = a & b
            elif code == 2:
                bit = a | b
            elif code == 3:
                bit = a & b & c
            elif code == 4:
                bit = a | b | c
            else:
                raise SystemExit("FAIL: reserved weight code %d in group %d" % (code, x // 16))
            word |= bit << x
        return word

    # ------------------------------------------------------------------------
    # MISR and toggle-control LFSR
    # ------------------------------------------------------------------------
    def misr_step(self, state, o8):
        nxt = (state << 1) & MASK64
        if (state >> 63) & 1:
            nxt ^= self.misr_poly_low
        for j in range(COMPACT_WIDTH):
            if (o8 >> j) & 1:
                nxt ^= 1 << self.misr_inj[j]
        return nxt

    def toggle_step(self, state):
        nxt = (state << 1) & 0xFFFF
        if (state >> 15) & 1:
            nxt ^= self.toggle_poly_low
        return nxt

    # ------------------------------------------------------------------------
    # Seeds
    # ------------------------------------------------------------------------
    def ring_seed(self, entry, partition):
        return (entry ^ self.part_salt[partition]) | 1

    def toggle_seed(self, entry, partition):
        return (((entry >> 48) ^ (self.part_salt[partition] >> 48)) & 0xFFFF) | 1
