#!/usr/bin/env python3
# ============================================================================
# faultcov.py : Fixture-core LBIST captures and fault coverage with kyupy
# ============================================================================

import argparse
import multiprocessing
import re
import sys
import time

import numpy as np

from faultcov_netlist import (DOMAIN_CHAINS, MODEL_NAMES, NUM_DOMAINS, SA0, SA1, SCAN_CHAINS,
                              STF, STR, UNTESTABLE_REASONS, Fixture, FlowError, Universe,
                              cone_ops)
from faultcov_sim import FaultSim, Machine

TARGETS = {'stuck-at': 95.0, 'transition': 80.0}
GROUP_CHAINS = 16


# ============================================================================
# Pattern files
# ============================================================================
def read_layout(path):
    cells = None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == 'DOMAIN_CELLS':
                cells = [int(word) for word in words[1:]]
    if cells is None or len(cells) != NUM_DOMAINS:
        raise FlowError(f'{path}: no DOMAIN_CELLS line with {NUM_DOMAINS} widths')
    return cells


def parse_program(text):
    slots = []
    for slot in text.split(','):
        match = re.fullmatch(r'([0-9]+):([0-9]+)', slot.strip())
        if not match:
            raise FlowError(f'capture program slot "{slot}" is not d:n')
        domain, pulses = int(match.group(1)), int(match.group(2))
        if domain >= NUM_DOMAINS or not 1 <= pulses <= 4:
            raise FlowError(f'capture program slot "{slot}" out of range')
        if domain in [d for d, _ in slots]:
            raise FlowError(f'domain {domain} appears twice in the capture program')
        slots.append((domain, pulses))
    return slots


def read_args(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            match = re.fullmatch(r'\+([A-Z_]+)=(\S+)', line)
            if not match:
                raise FlowError(f'{path}: unparsed line "{line}"')
            values[match.group(1)] = match.group(2)
    return values


def read_cells_file(path, total):
    """Rows of cell bits, one per pattern, bit 0 of domain 0 first."""
    digits = (total + 3) // 4
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle):
            text = line.strip()
            if len(text) != digits or not re.fullmatch(r'[0-9a-fA-F]+', text):
                raise FlowError(f'{path}:{number + 1}: not a line of {digits} hex digits')
            value = int(text, 16)
            if value >> total:
                raise FlowError(f'{path}:{number + 1}: bits above the {total} cells are set')
            raw = np.frombuffer(value.to_bytes((total + 7) // 8, 'little'), dtype=np.uint8)
            rows.append(np.unpackbits(raw, bitorder='little')[:total])
    return np.array(rows, dtype=np.uint8).reshape(-1, total)


def write_cells_file(path, rows, total):
    digits = (total + 3) // 4
    with open(path, 'w') as handle:
        for row in rows:
            value = int.from_bytes(np.packbits(row, bitorder='little').tobytes(), 'little')
            handle.write(f'{value:0{digits}x}\n')


def pack_patterns(rows, nbytes):
    """Pattern rows (patterns x cells) to bit-parallel words (cells x bytes)."""
    padded = np.zeros((nbytes * 8, rows.shape[1]), dtype=np.uint8)
    padded[:rows.shape[0]] = rows
    return np.packbits(padded.T, axis=1, bitorder='little')


def command_capture(args):
    fixture = Fixture(args.netlist, read_layout(args.layout))
    loads = read_cells_file(args.loads, fixture.total)
    if loads.shape[0] == 0:
        raise FlowError(f'{args.loads}: no patterns')
    if args.patterns and loads.shape[0] != args.patterns:
        raise FlowError(f'{args.loads} holds {loads.shape[0]} patterns, {args.patterns} expected')
    machine = Machine(fixture, parse_program(args.program), loads.shape[0])
    final, _ = machine.run(pack_patterns(loads, machine.nbytes))
    rows = np.unpackbits(final, axis=1, bitorder='little')[:, :loads.shape[0]].T
    write_cells_file(args.captures, rows, fixture.total)
    print(f'PASS faultcov capture: {loads.shape[0]} patterns, {fixture.total} cells, '
          f'program {args.program}')


# ============================================================================
# Fault simulation of the pattern blocks
# ============================================================================
class Context:
    pass


CONTEXT = Context()


def block_schedule(patterns):
    """Pattern blocks that double from 256 to 2048 patterns."""
    blocks = []
    first = 0
    size = 256
    while first < patterns:
        blocks.append((first, min(size, patterns - first)))
        first += size
        if first >= 512:
            size = min(2 * size, 2048)
    return blocks


def block_state(block):
    context = CONTEXT
    first, count = context.blocks[block]
    nbytes = (count + 7) // 8
    state = context.words[:, first // 8:first // 8 + nbytes].copy()
    scan_in = context.scan_words[:, first // 8:first // 8 + nbytes].copy()
    bits = np.zeros(nbytes * 8, dtype=np.uint8)
    bits[:count] = 1
    return state, np.packbits(bits, bitorder='little'), scan_in


def simulate_chunk(chunk):
    """First detecting block of every fault of the chunk, -1 for none."""
    context = CONTEXT
    faults = context.faults[chunk]
    first = np.full(len(faults), -1, dtype=np.int64)
    remaining = np.arange(len(faults))
    fault_sim = FaultSim(context.universe, context.observed)
    for block in range(len(context.blocks)):
        if len(remaining) == 0:
            break
        fault_sim.load_block(*block_state(block))
        still = []
        for position in remaining:
            line, model = faults[position]
            if fault_sim.detect(int(line), int(model)).any():
                first[position] = block
            else:
                still.append(position)
        remaining = np.array(still, dtype=np.int64)
    return chunk, first


def check_simulator(sample, seed):
    """On the first block, the cone-limited simulation must equal kyupy's
    whole-netlist propagation, and no structurally skipped fault may be
    detected by it."""
    context = CONTEXT
    fault_sim = FaultSim(context.universe, context.observed)
    fault_sim.load_block(*block_state(0))
    rng = np.random.default_rng(seed)
    results = {}
    for label, pool in (('simulated', np.flatnonzero(context.simulated)),
                        ('skipped', np.flatnonzero(~context.simulated))):
        picks = rng.choice(pool, size=min(sample, len(pool)), replace=False)
        mismatches = []
        detected = 0
        for pick in picks:
            line, model = (int(x) for x in context.faults[pick])
            full = fault_sim.reference(line, model).any()
            fast = fault_sim.detect(line, model).any() if label == 'simulated' else False
            if fast != full:
                mismatches.append((line, model))
            detected += int(full)
        results[label] = (len(picks), detected, mismatches)
    return results


def observed_cells(fixture, masked_groups):
    """Cells whose chain group the MISR sees unmasked."""
    chains = (fixture.cell_domain * DOMAIN_CHAINS
              + (np.arange(fixture.total) - fixture.offsets[fixture.cell_domain]) % DOMAIN_CHAINS)
    return ((masked_groups >> (chains // GROUP_CHAINS)) & 1) == 0


# Classes of a fault that the capture program does not detect
SHIFT, LOAD_ONLY, UNTESTABLE, UNDETECTED = 'shift', 'load-only', 'untestable', 'undetected'


def fault_class(universe, line, model):
    if line in universe.clock_cells:
        return SHIFT
    if universe.testable('capture', line, model):
        if model in (STR, STF) and not universe.at_speed[line]:
            return UNTESTABLE
        return UNDETECTED
    if universe.testable('shift', line, model):
        return SHIFT
    if universe.testable('load', line, model):
        return LOAD_ONLY
    return UNTESTABLE


def command_coverage(args):
    start = time.time()
    fixture = Fixture(args.netlist, read_layout(args.layout))
    program = parse_program(args.program)
    rows = read_cells_file(args.loads, fixture.total)
    patterns = rows.shape[0]
    if patterns == 0 or (args.patterns and patterns != args.patterns):
        raise FlowError(f'{args.loads} holds {patterns} patterns, {args.patterns} expected')
    machine = Machine(fixture, program, 256)
    universe = Universe(machine)

    # Stuck-at faults on every line, transition faults on every data line
    faults = [(line, model) for line in range(universe.lines) for model in (SA0, SA1)]
    faults += [(int(line), model) for line in universe.data_lines for model in (STR, STF)]
    faults = np.array(faults, dtype=np.int64)

    # A fault that is constant or blocked in capture, or a transition with no
    # same-domain launch and capture, cannot change a captured cell
    clock = np.isin(faults[:, 0], universe.clock_lines)
    simulated = np.array([bool(clock[i]) or (universe.testable('capture', int(line), int(model))
                                             and (model in (SA0, SA1) or universe.at_speed[line]))
                          for i, (line, model) in enumerate(faults)])

    context = CONTEXT
    context.universe = universe
    context.words = pack_patterns(rows, (patterns + 7) // 8)
    del rows
    if args.scan_in:
        scan_rows = read_cells_file(args.scan_in, SCAN_CHAINS)
        if scan_rows.shape[0] != patterns:
            raise FlowError(f'{args.scan_in} holds {scan_rows.shape[0]} lines, {patterns} expected')
    else:
        scan_rows = np.zeros((patterns, SCAN_CHAINS), dtype=np.uint8)
    context.scan_words = pack_patterns(scan_rows, (patterns + 7) // 8)
    context.patterns = patterns
    context.blocks = block_schedule(patterns)
    context.faults = faults
    context.simulated = simulated
    context.observed = observed_cells(fixture, int(args.masked_groups, 16))
    if not context.observed.any():
        raise FlowError('every chain group is masked')

    print(f'netlist: {len(fixture.circuit.lines)} lines, {len(machine.full_ops)} ops, '
          f'{fixture.total} scan cells, {int(simulated.sum())} of {len(faults)} faults to '
          f'simulate, setup {time.time() - start:.0f} s', flush=True)
    checks = check_simulator(args.check, args.seed)
    for label, (checked, _, mismatches) in checks.items():
        for line, model in mismatches[:10]:
            print(f'MISMATCH {label} ' + fault_name(universe, line, model))
        if mismatches:
            raise FlowError(f'self-check of {label} faults failed on {len(mismatches)} '
                            f'of {checked}')
    print(f'self-check passed at {time.time() - start:.0f} s', flush=True)

    order = np.random.default_rng(args.seed).permutation(np.flatnonzero(simulated))
    chunks = [order[k::args.chunks] for k in range(args.chunks)]
    first = np.full(len(faults), -1, dtype=np.int64)
    with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
        for done, (chunk, result) in enumerate(pool.imap_unordered(simulate_chunk, chunks)):
            first[chunk] = result
            print(f'chunk {done + 1}/{len(chunks)} at {time.time() - start:.0f} s', flush=True)
    report(args, universe, faults, first, checks, time.time() - start)


# ============================================================================
# Report
# ============================================================================
def percent(part, whole):
    return 100.0 * part / whole if whole else 0.0


def fault_name(universe, line, model):
    kyupy_line = universe.machine.fixture.circuit.lines[line]
    return (f'{MODEL_NAMES[model]} {kyupy_line.driver.name}/{kyupy_line.driver_pin}'
            f'->{kyupy_line.reader.name}/{kyupy_line.reader_pin}')


def nearest_cells(universe, line):
    """Scan cells whose D input the line reaches without crossing a flop."""
    if line in universe.clock_cells:
        return set(int(cell) for cell in universe.clock_cells[line])
    ops = len(universe.machine.full_ops)
    stamp = np.zeros(ops, dtype=np.int32)
    scratch = np.zeros(ops, dtype=np.int32)
    cells = set()
    for domain in range(NUM_DOMAINS):
        reached = cone_ops(universe.op_of_line[line], np.zeros(0, dtype=np.int32),
                           universe.readers_ptr, universe.readers_idx, universe.op_out,
                           universe.domain_ops[domain], stamp, domain + 1, scratch)
        reached = universe.cell_of_d_op[reached]
        cells.update(int(cell) for cell in reached[reached >= 0])
    return cells


def cell_ranges(fixture, cells):
    parts = []
    for domain in range(NUM_DOMAINS):
        bits = sorted(cell - fixture.offsets[domain] for cell in cells
                      if fixture.offsets[domain] <= cell < fixture.offsets[domain + 1])
        if not bits:
            continue
        ranges = []
        low = previous = bits[0]
        for bit in bits[1:] + [None]:
            if bit is not None and bit == previous + 1:
                previous = bit
                continue
            ranges.append(f'{low}' if low == previous else f'{low}:{previous}')
            if bit is not None:
                low = previous = bit
        if len(ranges) > 4:
            ranges = ranges[:4] + [f'... ({len(bits)} bits)']
        parts.append(f'u_bank{domain}[{",".join(ranges)}]')
    return ' '.join(parts)


def report(args, universe, faults, first, checks, elapsed):
    fixture = universe.machine.fixture
    context = CONTEXT
    lines = []
    out = lines.append
    classes = np.array([fault_class(universe, int(line), int(model)) if first[i] < 0 else ''
                        for i, (line, model) in enumerate(faults)], dtype=object)
    reasons = np.array([universe.reason(int(line), int(model)) if classes[i] == UNTESTABLE
                        else '' for i, (line, model) in enumerate(faults)], dtype=object)
    stuck = np.isin(faults[:, 1], (SA0, SA1))

    out(f'Fault coverage of wjr_fixture_core ({args.netlist})')
    out(f'  patterns          {context.patterns} from {args.loads}')
    out(f'  capture program   {args.program}')
    out(f'  capture scan-in   {args.scan_in or "zero"}')
    out(f'  scan cells        {fixture.total} '
        f'({" + ".join(str(n) for n in fixture.domain_cells)}), '
        f'{int(context.observed.sum())} in chain groups the MISR observes unmasked '
        f'(masked groups {args.masked_groups})')
    out(f'  lines             {universe.lines} ({len(universe.data_lines)} data, '
        f'{len(universe.clock_lines)} clock, {len(universe.unused_lines)} unconnected)')
    out(f'  run time          {elapsed:.0f} s with {args.jobs} processes')
    checked, detected, _ = checks['simulated']
    out(f'  self-check        {checked} simulated faults, cone-limited equals whole-netlist '
        f'kyupy propagation on the first block ({detected} detected)')
    checked, _, _ = checks['skipped']
    out(f'                    {checked} structurally skipped faults, none detected by '
        f'whole-netlist propagation on the first block')
    out('  Headline rule: a fault is detected when kyupy\'s simulation of the capture program')
    out('  leaves a scan cell of an unmasked chain group different from the good machine.')
    out('  Every such cell is unloaded into the MISR, whose aliasing (2^-64) is neglected.')
    out('  Shift-path rule: a fault that is blocked or constant in capture but structurally')
    out('  observable in shift at the input of a cell with an upstream cell, or at a scan')
    out('  output, corrupts the unload of every pattern whose shifted data excite it. Its')
    out('  transition faults are tested at the shift clock, not at speed. A fault that only')
    out('  changes the load of the first cell of a chain is not credited.')
    out('')

    results = {}
    for label, selected in (('stuck-at', stuck), ('transition', ~stuck)):
        target = TARGETS[label]
        total = int(selected.sum())
        detected = int((selected & (first >= 0)).sum())
        count = {name: int((selected & (classes == name)).sum())
                 for name in (SHIFT, LOAD_ONLY, UNTESTABLE, UNDETECTED)}
        headline = percent(detected, total)
        credited = percent(detected + count[SHIFT], total)
        ceiling = percent(total - count[SHIFT] - count[LOAD_ONLY] - count[UNTESTABLE], total)
        results[label] = (headline, credited, ceiling, target)
        out(f'{label} faults                          {total:8d}')
        out(f'  detected by the capture program          {detected:8d}')
        out(f'  undetected, structurally testable        {count[UNDETECTED]:8d}')
        out(f'  shift path, unload                       {count[SHIFT]:8d}')
        out(f'  shift path, chain load only              {count[LOAD_ONLY]:8d}')
        out(f'  untestable by the capture program        {count[UNTESTABLE]:8d}')
        for key, text in UNTESTABLE_REASONS:
            number = int((selected & (reasons == key)).sum())
            if number:
                out(f'    {text:68s} {number:6d}')
        out(f'  coverage from the captures               {headline:8.2f} %  target {target:.0f} % '
            f'{"met" if headline >= target else "missed"}')
        out(f'  highest reachable from the captures      {ceiling:8.2f} %')
        out(f'  with the shift-path credit               {credited:8.2f} %')
        curve = []
        for block, (begin, size) in enumerate(context.blocks):
            end = begin + size
            if end in (256, 1024, 4096, 16384) or block == len(context.blocks) - 1:
                hit = int((selected & (first >= 0) & (first <= block)).sum())
                curve.append(f'{end}: {percent(hit, total):.2f}')
        out('  captures by pattern count (%)            ' + ', '.join(curve))
        out('')

    # Undetected, structurally testable faults grouped by the cells they reach
    clusters = {}
    for index in np.flatnonzero(classes == UNDETECTED):
        cells = nearest_cells(universe, int(faults[index, 0]))
        clusters.setdefault(cell_ranges(fixture, cells) or 'no scan cell', []).append(index)
    out('Undetected, structurally testable faults by the scan cells they reach')
    for key, members in sorted(clusters.items(), key=lambda item: (-len(item[1]), item[0]))[
            :args.clusters]:
        models = {}
        for index in members:
            name = MODEL_NAMES[int(faults[index, 1])]
            models[name] = models.get(name, 0) + 1
        summary = ', '.join(f'{number} {name}' for name, number in sorted(models.items()))
        example = fault_name(universe, int(faults[members[0], 0]), int(faults[members[0], 1]))
        out(f'  {len(members):6d}  {key}  ({summary})')
        out(f'          e.g. {example}')
    out('')

    text = '\n'.join(lines)
    print(text)
    with open(args.report, 'w') as handle:
        handle.write(text + '\n')
    if args.undetected:
        with open(args.undetected, 'w') as handle:
            for index in np.flatnonzero(first < 0):
                line, model = int(faults[index, 0]), int(faults[index, 1])
                label = reasons[index] or classes[index]
                handle.write(f'{label:13s} {fault_name(universe, line, model)} '
                             f'{cell_ranges(fixture, nearest_cells(universe, line)) or "-"}\n')
    for label, (headline, credited, ceiling, target) in results.items():
        print(f'RESULT {label} {headline:.2f} % from the captures (target {target:.0f} %, '
              f'{"met" if headline >= target else "missed"}), at most {ceiling:.2f} % reachable '
              f'from the captures, {credited:.2f} % with the shift-path credit')
    print(f'PASS faultcov coverage: report in {args.report}')


# ============================================================================
# Command line
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description='Fixture-core capture and fault coverage')
    commands = parser.add_subparsers(dest='command', required=True)
    capture = commands.add_parser('capture', help='good-machine capture of every load')
    coverage = commands.add_parser('coverage', help='stuck-at and transition fault coverage')
    for command in (capture, coverage):
        command.add_argument('--netlist', required=True)
        command.add_argument('--layout', required=True)
        command.add_argument('--loads', required=True)
        command.add_argument('--program')
        command.add_argument('--args', help='plusargs file that gives +PROGRAM and +PATTERNS')
        command.add_argument('--patterns', type=int, default=0)
    capture.add_argument('--captures', required=True)
    coverage.add_argument('--scan-in', help='scan inputs during each capture, zero without it')
    coverage.add_argument('--masked-groups', default='0',
                          help='hex mask of the chain groups the MISR does not observe')
    coverage.add_argument('--report', required=True)
    coverage.add_argument('--jobs', type=int, default=4)
    coverage.add_argument('--chunks', type=int, default=32)
    coverage.add_argument('--check', type=int, default=300)
    coverage.add_argument('--seed', type=int, default=1)
    coverage.add_argument('--clusters', type=int, default=30)
    coverage.add_argument('--undetected', help='list of every undetected fault and its class')

    args = parser.parse_args()
    if args.args:
        values = read_args(args.args)
        if args.program is None:
            args.program = values.get('PROGRAM')
        if not args.patterns and 'PATTERNS' in values:
            args.patterns = int(values['PATTERNS'])
    if args.program is None:
        parser.error('no capture program: give --program or --args')
    try:
        if args.command == 'capture':
            command_capture(args)
        else:
            command_coverage(args)
    except (FlowError, OSError) as error:
        print(f'FAIL faultcov {args.command}: {error}')
        sys.exit(1)


if __name__ == '__main__':
    main()
