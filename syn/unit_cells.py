#!/usr/bin/env python3
# ============================================================================
# unit_cells.py : Per-unit cell table from hierarchical Yosys statistics
# ============================================================================

import json
import re
import sys

# Rows in print order: indent, label, module. A row counts every instance of
# its module with everything below it, and an indented row only the
# instances inside the row above it.
UNITS = [
    (0, "Partition slices", "wjr_partition_slice"),
    (1, "Decompressor", "wjr_decompressor"),
    (2, "Ring generator", "wjr_ring_gen"),
    (2, "Phase shifter", "wjr_phase_shifter"),
    (2, "Toggle control", "wjr_toggle_ctl"),
    (1, "Weighted fill", "wjr_weight_fill"),
    (1, "Compactor", "wjr_compactor"),
    (1, "MISR", "wjr_misr"),
    (1, "Signature compare", "wjr_sig_compare"),
    (0, "Stream port", "wjr_stream_port"),
    (1, "Ingress parser", "wjr_stream_ingress"),
    (1, "Unpackers", "wjr_stream_unpack"),
    (1, "Mask queues", "wjr_stream_maskq"),
    (1, "Packers", "wjr_stream_pack"),
    (1, "Egress", "wjr_stream_egress"),
    (1, "Dual-clock FIFOs", "wjr_fifo_dc"),
    (0, "Pattern sequencer", "wjr_seq"),
    (1, "Control", "wjr_seq_ctrl"),
    (1, "Mask table", "wjr_seq_masks"),
    (1, "Partition timing", "wjr_seq_part"),
    (1, "Synchronizers", "wjr_seq_sync"),
    (0, "Clock controller", "wjr_clk_ctrl"),
    (1, "OCCs", "wjr_occ"),
    (1, "Reset control", "wjr_reset_ctrl"),
    (1, "Shift divider", "wjr_shift_div"),
    (0, "Register file", "wjr_regfile"),
    (0, "Session control", "wjr_lbist_ctrl"),
    (1, "Start checks", "wjr_pin_check"),
    (0, "Signature unit", "wjr_sig"),
    (1, "Checkpoint walkers", "wjr_ckpt_walk"),
    (1, "Snapshot write", "wjr_snap_write"),
    (1, "Snapshot read", "wjr_snap_read"),
    (1, "Snapshot RAMs", "wjr_ram_1r1w"),
    (0, "Fail collector", "wjr_fail_collect"),
    (1, "Record FIFO", "wjr_fifo_dc"),
    (0, "Fail log", "wjr_fail_log"),
    (0, "TAP and network", "wjr_tap"),
    (0, "Pin router", "wjr_pin_router"),
]

MACROS = {"fakeregfile_128x64"}
FLOP = re.compile(r"^\$_(S?DFFS?R?E?|ALDFFE?|DFFSRE?|SDFFC?E)_")


def base_name(name):
    """Source module name of a uniquified or parameterized module."""
    name = name.lstrip("\\")
    if name.startswith("$paramod"):
        name = name.rsplit("\\", 1)[-1]
    return re.split(r"[$.]", name)[0]


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: unit_cells.py STAT_JSON TOP BUILD")
    path, top, build = sys.argv[1:]
    try:
        with open(path) as handle:
            text = handle.read()
        stat = json.loads(text[text.index("{"):])
    except (OSError, ValueError) as error:
        sys.exit(f"FAIL unit cells {build}: cannot read {path}: {error}")

    modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
    if top not in modules:
        sys.exit(f"FAIL unit cells {build}: top module missing from {path}")

    # Subtree totals: cells, flops, macros
    totals = {}

    def subtree(name):
        if name in totals:
            return totals[name]
        cells = flops = macros = 0
        for kind, count in modules[name]["num_cells_by_type"].items():
            kind = kind.lstrip("\\")
            if kind in modules:
                sub = subtree(kind)
                cells += count * sub[0]
                flops += count * sub[1]
                macros += count * sub[2]
            elif base_name(kind) in MACROS:
                macros += count
            else:
                cells += count
                flops += count if FLOP.match(kind) else 0
        totals[name] = (cells, flops, macros)
        return totals[name]

    # Parent row of each row
    parents = []
    stack = []
    for indent, _, module in UNITS:
        del stack[indent:]
        parents.append(stack[-1] if stack else None)
        stack.append(module)

    # Instances of each row's module under the top
    rows = [[0, 0, 0, 0] for _ in UNITS]

    def walk(name, copies, ancestors):
        base = base_name(name)
        for index, (_, _, module) in enumerate(UNITS):
            if module == base and (parents[index] is None or parents[index] in ancestors):
                row = rows[index]
                row[0] += copies
                for field, value in enumerate(subtree(name)):
                    row[field + 1] += copies * value
        for kind, count in modules[name]["num_cells_by_type"].items():
            kind = kind.lstrip("\\")
            if kind in modules:
                walk(kind, copies * count, ancestors | {base})

    walk(top, 1, frozenset())
    design = subtree(top)

    print(f"Unit cells of {build} (generic gates before flattening)")
    print(f"{'Unit':<28} {'Module':<22} {'Inst':>5} {'Cells':>9} {'Flops':>8} {'Macros':>6}")
    listed = [0, 0, 0]
    for (indent, label, module), row in zip(UNITS, rows):
        count, cells, flops, macros = row
        if count == 0:
            continue
        if indent == 0:
            listed = [listed[0] + cells, listed[1] + flops, listed[2] + macros]
        print(f"{'  ' * indent + label:<28} {module:<22} {count:>5} {cells:>9} {flops:>8} {macros:>6}")
    glue = [design[i] - listed[i] for i in range(3)]
    print(f"{'Top-level glue':<28} {'':<22} {'':>5} {glue[0]:>9} {glue[1]:>8} {glue[2]:>6}")
    print(f"{'Total':<28} {top:<22} {1:>5} {design[0]:>9} {design[1]:>8} {design[2]:>6}")

    if min(glue) < 0:
        sys.exit(f"FAIL unit cells {build}: units overlap, glue is negative")


if __name__ == "__main__":
    main()
