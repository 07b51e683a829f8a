#!/usr/bin/env python3
# ============================================================================
# faultcov.py : Fixture-core LBIST captures and fault coverage with kyupy
# ============================================================================

import argparse
import hashlib
import inspect
import multiprocessing
import os
import re
import sys
import time

import numpy as np

import faultcov_netlist
import faultcov_sim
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


def read_chain_len(path):
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2 and words[0] == 'CHAIN_LEN':
                return int(words[1])
    raise FlowError(f'{path}: no CHAIN_LEN line')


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
    return state, scan_in, np.packbits(bits, bitorder='little')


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
            if fault_sim.detect_capture(int(line), int(model)).any():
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
            fast = fault_sim.detect_capture(line, model).any() if label == 'simulated' else False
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


# Classes of a fault that neither simulation detects
CAPTURE_TESTABLE, SHIFT_TESTABLE, UNTESTABLE = 'capture', 'shift', 'untestable'
CLASS_TEXT = {CAPTURE_TESTABLE: 'undetected, structurally testable in capture',
              SHIFT_TESTABLE: 'undetected, structurally testable in shift only',
              UNTESTABLE: 'structurally untestable'}


def fault_class(universe, line, model):
    if line in universe.clock_cells:
        return CAPTURE_TESTABLE
    if universe.testable('capture', line, model) and (model in (SA0, SA1)
                                                      or universe.at_speed[line]):
        return CAPTURE_TESTABLE
    if universe.testable('shift', line, model) or universe.testable('load', line, model):
        return SHIFT_TESTABLE
    return UNTESTABLE


# ============================================================================
# Shift simulation of the pattern windows
# ============================================================================
def window_blocks(windows, size):
    return [(first, min(size, windows - first)) for first in range(0, windows, size)]


def window_block(block):
    """Good state before the shift of load k and the scan inputs of the
    window of every pattern k of the block."""
    context = CONTEXT
    first, count = context.window_blocks[block]
    nbytes = (count + 7) // 8
    bits = np.zeros(nbytes * 8, dtype=np.uint8)
    bits[:count] = 1
    valid = np.packbits(bits, bitorder='little')
    patterns = np.arange(first + 1, first + 1 + count)
    shift = context.shift_rows
    start = context.window_start[:, first // 8:first // 8 + nbytes]
    shift_in = [pack_patterns(shift[patterns - 1, advance], nbytes)
                for advance in range(shift.shape[1])]
    reload_in = [pack_patterns(shift[patterns, advance], nbytes)
                 for advance in range(shift.shape[1])]
    capture_in = pack_patterns(context.scan_rows[patterns], nbytes)
    window_sim = FaultSim(context.universe, context.observed)
    window_sim.load_block(start, capture_in, valid, shift_in, reload_in)
    return window_sim, patterns


def shift_chunk(chunk):
    """First detecting pattern and shift of every fault of the chunk."""
    context = CONTEXT
    faults = context.faults[chunk]
    first = np.full(len(faults), -1, dtype=np.int64)
    phase = np.zeros(len(faults), dtype=np.int64)
    remaining = np.arange(len(faults))
    for block in range(len(context.window_blocks)):
        if len(remaining) == 0:
            break
        window_sim, patterns = window_block(block)
        still = []
        for position in remaining:
            line, model = faults[position]
            detected, shift = window_sim.detect(int(line), int(model))
            hits = np.flatnonzero(np.unpackbits(detected, bitorder='little')[:len(patterns)])
            if len(hits):
                first[position] = patterns[hits[0]]
                phase[position] = shift
            else:
                still.append(position)
        remaining = np.array(still, dtype=np.int64)
    return chunk, first, phase


def check_window(sample, seed):
    """Stuck-at faults that the shift cannot see must be detected by the
    window exactly where the capture simulation detects them, and the good
    window must load the loads and capture the captures of the same
    patterns."""
    context = CONTEXT
    universe = context.universe
    window_sim, patterns = window_block(0)
    count = len(patterns)
    nbytes = (count + 7) // 8
    loads = pack_patterns(context.rows[patterns], nbytes)
    if not np.array_equal(window_sim.loaded & window_sim.valid, loads & window_sim.valid):
        raise FlowError('the good shift of the window does not load the loads file')
    fault_sim = FaultSim(universe, context.observed)
    fault_sim.load_block(loads, pack_patterns(context.scan_rows[patterns], nbytes),
                         window_sim.valid)
    if not np.array_equal(window_sim.captured & window_sim.valid,
                          fault_sim.final & window_sim.valid):
        raise FlowError('the good capture of the window differs from the capture simulation')
    pool = [i for i, (line, model) in enumerate(context.faults)
            if model in (SA0, SA1) and line not in universe.clock_cells
            and universe.testable('capture', int(line), int(model))
            and not universe.testable('shift', int(line), int(model))
            and not universe.testable('load', int(line), int(model))]
    picks = np.random.default_rng(seed).choice(pool, size=min(sample, len(pool)), replace=False)
    mismatches = []
    detected = 0
    for pick in picks:
        line, model = (int(x) for x in context.faults[pick])
        window, _ = window_sim.detect(line, model, whole=True)
        capture = fault_sim.reference(line, model)
        if not np.array_equal(window, capture):
            mismatches.append((line, model))
        detected += int(capture.any())

    # A fault on a branch that only feeds o_scan_out changes that bit alone,
    # so the good scan outputs give its detecting patterns
    circuit = universe.machine.fixture.circuit
    branches = [line.index for line in circuit.lines
                if line.reader is not None and line.reader.kind == 'output'
                and line.reader.name.startswith('o_scan_out[')
                and line.driver.kind == '__fork__']
    picks = np.random.default_rng(seed).choice(branches, size=min(sample, len(branches)),
                                               replace=False)
    loc = universe.machine.sim.c_locs
    shifts = 0
    for line in picks:
        chain = int(re.search(r'\[([0-9]+)\]', circuit.lines[line].reader.name).group(1))
        if not context.observed_chains[chain]:
            continue
        for model in (SA0, SA1, STR, STF):
            expected = np.zeros_like(window_sim.valid)
            for index, (phase, _, launch, _, _) in enumerate(window_sim.cycles):
                good = window_sim.frames[index][loc[line], 0]
                if phase == FaultSim.CAPTURE:
                    continue
                if model == SA0:
                    expected |= good
                elif model == SA1:
                    expected |= ~good
                elif launch >= 0:
                    before = window_sim.frames[launch][loc[line], 0]
                    expected |= ~before & good if model == STR else before & ~good
            expected &= window_sim.valid
            window, _ = window_sim.detect(int(line), model, whole=True)
            if not np.array_equal(window, expected):
                mismatches.append((int(line), model))
            shifts += 1
    return len(picks), detected, shifts, mismatches


def read_shift_rows(path, windows, patterns, chain_len):
    rows = read_cells_file(path, SCAN_CHAINS)
    if rows.shape[0] != (windows + 1) * chain_len:
        raise FlowError(f'{path} holds {rows.shape[0]} lines, {(windows + 1) * chain_len} '
                        f'expected for {windows + 1} loads of {chain_len} advances')
    # Row k - 1 of the result holds the advances of load k
    shift = np.zeros((patterns + 1, chain_len, SCAN_CHAINS), dtype=np.uint8)
    shift[:windows + 1] = rows.reshape(windows + 1, chain_len, SCAN_CHAINS)
    return shift


def cache_key(args, faults, simulated):
    """Inputs of the capture simulation: files, settings, fault list and the
    code that simulates it."""
    digest = hashlib.sha256()
    for path in (args.netlist, args.loads, args.scan_in):
        with open(path, 'rb') as handle:
            digest.update(handle.read())
    digest.update(inspect.getsource(faultcov_netlist).encode())
    for part in (faultcov_sim.Machine, faultcov_sim.FaultSim):
        digest.update(inspect.getsource(part).encode())
    for function in (block_schedule, block_state, simulate_chunk, pack_patterns,
                     read_cells_file):
        digest.update(inspect.getsource(function).encode())
    digest.update(f'{args.program} {args.masked_groups} {args.seed} {args.chunks}'.encode())
    digest.update(faults.tobytes())
    digest.update(simulated.tobytes())
    return digest.hexdigest()[:16]


def command_coverage(args):
    start = time.time()
    fixture = Fixture(args.netlist, read_layout(args.layout))
    chain_len = read_chain_len(args.layout)
    program = parse_program(args.program)
    rows = read_cells_file(args.loads, fixture.total)
    patterns = rows.shape[0]
    if patterns == 0 or (args.patterns and patterns != args.patterns):
        raise FlowError(f'{args.loads} holds {patterns} patterns, {args.patterns} expected')
    if not 1 <= args.shift_patterns < patterns:
        raise FlowError(f'{args.shift_patterns} shift windows for {patterns} patterns')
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
    context.rows = rows
    context.words = pack_patterns(rows, (patterns + 7) // 8)
    scan_rows = read_cells_file(args.scan_in, SCAN_CHAINS)
    if scan_rows.shape[0] != patterns:
        raise FlowError(f'{args.scan_in} holds {scan_rows.shape[0]} lines, {patterns} expected')
    context.scan_rows = scan_rows
    context.scan_words = pack_patterns(scan_rows, (patterns + 7) // 8)
    context.patterns = patterns
    context.blocks = block_schedule(patterns)
    context.faults = faults
    context.simulated = simulated
    context.observed = observed_cells(fixture, int(args.masked_groups, 16))
    context.observed_chains = ((int(args.masked_groups, 16) >> (np.arange(SCAN_CHAINS)
                                                                // GROUP_CHAINS)) & 1) == 0
    if not context.observed.any():
        raise FlowError('every chain group is masked')

    print(f'netlist: {len(fixture.circuit.lines)} lines, {len(machine.full_ops)} ops, '
          f'{fixture.total} scan cells, {int(simulated.sum())} of {len(faults)} faults to '
          f'simulate in capture, setup {time.time() - start:.0f} s', flush=True)
    checks = check_simulator(args.check, args.seed)
    for label, (checked, _, mismatches) in checks.items():
        for line, model in mismatches[:10]:
            print(f'MISMATCH {label} ' + fault_name(universe, line, model))
        if mismatches:
            raise FlowError(f'self-check of {label} faults failed on {len(mismatches)} '
                            f'of {checked}')
    print(f'capture self-check passed at {time.time() - start:.0f} s', flush=True)

    # Capture simulation, kept between runs of the same inputs
    cache = os.path.join(args.cache_dir, f'capture_{cache_key(args, faults, simulated)}.npy')
    if os.path.exists(cache):
        first = np.load(cache)
        print(f'capture results from {cache}', flush=True)
    else:
        order = np.random.default_rng(args.seed).permutation(np.flatnonzero(simulated))
        chunks = [order[k::args.chunks] for k in range(args.chunks)]
        first = np.full(len(faults), -1, dtype=np.int64)
        with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
            for done, (chunk, result) in enumerate(pool.imap_unordered(simulate_chunk, chunks)):
                first[chunk] = result
                print(f'capture chunk {done + 1}/{len(chunks)} at {time.time() - start:.0f} s',
                      flush=True)
        os.makedirs(args.cache_dir, exist_ok=True)
        np.save(cache, first)

    # Shift simulation of every fault that the captures leave undetected
    windows = args.shift_patterns
    context.shift_rows = read_shift_rows(args.shift, windows, patterns, chain_len)
    state = Machine(fixture, program, windows)
    context.window_start, _ = state.run(pack_patterns(rows[:windows], state.nbytes),
                                        scan_in=pack_patterns(scan_rows[:windows], state.nbytes))
    context.window_blocks = window_blocks(windows, args.window_block)
    checked, detected, shifts, mismatches = check_window(args.check_window, args.seed)
    for line, model in mismatches[:10]:
        print('MISMATCH window ' + fault_name(universe, line, model))
    if mismatches:
        raise FlowError(f'window self-check failed on {len(mismatches)} of '
                        f'{checked + shifts} faults')
    checks['window'] = (checked, detected, shifts)
    print(f'window self-check passed at {time.time() - start:.0f} s', flush=True)

    order = np.random.default_rng(args.seed).permutation(np.flatnonzero(first < 0))
    chunks = [order[k::args.chunks] for k in range(args.chunks)]
    shift_first = np.full(len(faults), -1, dtype=np.int64)
    shift_phase = np.zeros(len(faults), dtype=np.int64)
    with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
        for done, (chunk, result, phase) in enumerate(pool.imap_unordered(shift_chunk, chunks)):
            shift_first[chunk] = result
            shift_phase[chunk] = phase
            print(f'shift chunk {done + 1}/{len(chunks)} at {time.time() - start:.0f} s',
                  flush=True)
    context.shift_simulated = len(order)
    report(args, universe, faults, first, shift_first, shift_phase, checks,
           time.time() - start)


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


def saturation(selected, shift_first, windows):
    """Faults first detected by the shift simulation in each doubling
    range of window patterns."""
    ranges = []
    low = 1
    high = 32
    while low <= windows:
        high = min(high, windows)
        count = int((selected & (shift_first >= low) & (shift_first <= high)).sum())
        ranges.append(f'{low}-{high}: {count}')
        low, high = high + 1, 2 * high
    return ', '.join(ranges)


def report(args, universe, faults, first, shift_first, shift_phase, checks, elapsed):
    fixture = universe.machine.fixture
    context = CONTEXT
    lines = []
    out = lines.append
    undetected = (first < 0) & (shift_first < 0)
    classes = np.array([fault_class(universe, int(line), int(model)) if undetected[i] else ''
                        for i, (line, model) in enumerate(faults)], dtype=object)
    reasons = np.array([universe.reason(int(line), int(model)) if classes[i] == UNTESTABLE
                        else '' for i, (line, model) in enumerate(faults)], dtype=object)
    stuck = np.isin(faults[:, 1], (SA0, SA1))
    windows = args.shift_patterns

    out(f'Fault coverage of wjr_fixture_core ({args.netlist})')
    out(f'  patterns          {context.patterns} from {args.loads}')
    out(f'  capture program   {args.program}')
    out(f'  capture scan-in   {args.scan_in}')
    out(f'  shift windows     patterns 1 to {windows} for {context.shift_simulated} faults, '
        f'scan inputs from {args.shift}')
    out(f'  scan cells        {fixture.total} '
        f'({" + ".join(str(n) for n in fixture.domain_cells)}), '
        f'{int(context.observed.sum())} in chain groups the MISR observes unmasked '
        f'(masked groups {args.masked_groups})')
    out(f'  lines             {universe.lines} ({len(universe.data_lines)} data, '
        f'{len(universe.clock_lines)} clock, {len(universe.unused_lines)} unconnected)')
    out(f'  run time          {elapsed:.0f} s with {args.jobs} processes')
    checked, detected, _ = checks['simulated']
    out(f'  self-check        {checked} simulated faults, cone-limited equals whole-netlist '
        f'kyupy propagation on the first capture block ({detected} detected)')
    checked, _, _ = checks['skipped']
    out(f'                    {checked} faults not simulated in capture, none detected by '
        f'whole-netlist propagation on the first capture block')
    checked, detected, shifts = checks['window']
    out(f'                    {checked} stuck-at faults outside the shift path, window '
        f'detection equals capture detection on the first window block ({detected} detected)')
    out(f'                    {shifts} faults on branches to o_scan_out, window detection '
        f'equals the good scan outputs at the stuck value or in the transition')
    out('                    good window: the first shift loads the loads file, and the')
    out('                    capture program leaves the captures of the capture simulation')
    out('  Capture simulation: a fault is detected when the capture program leaves a scan')
    out('  cell of an unmasked chain group different from the good machine.')
    out('  Shift simulation: every fault that the captures leave undetected is simulated')
    out(f'  over the window of each pattern k from 1 to {windows}, which starts from the good')
    out('  response of pattern k - 1 and runs the shift of load k, the capture program and')
    out('  the shift of load k + 1 with the fault present in every cycle. A fault is')
    out('  detected when a scan output of an unmasked chain differs from the good machine')
    out('  on an advance. Transition faults act where the good machine makes the')
    out('  transition between two consecutive shift advances (at the shift clock) or two')
    out('  consecutive pulses of one slot. Every scan output enters the MISR, whose')
    out('  aliasing (2^-64) is neglected.')
    out('')

    results = {}
    for label, selected in (('stuck-at', stuck), ('transition', ~stuck)):
        target = TARGETS[label]
        total = int(selected.sum())
        by_capture = int((selected & (first >= 0)).sum())
        by_shift = int((selected & (shift_first >= 0)).sum())
        in_unload = int((selected & (shift_first >= 0) & (shift_phase == FaultSim.UNLOAD)).sum())
        in_reload = by_shift - in_unload
        count = {name: int((selected & (classes == name)).sum())
                 for name in (CAPTURE_TESTABLE, SHIFT_TESTABLE, UNTESTABLE)}
        headline = percent(by_capture + by_shift, total)
        capture_only = percent(by_capture, total)
        results[label] = (headline, capture_only, target)
        out(f'{label} faults                                   {total:8d}')
        out(f'  detected by the capture simulation                {by_capture:8d}')
        out(f'  detected by the shift simulation                  {by_shift:8d}')
        out(f'    first in the unload of the response before      {in_unload:8d}')
        out(f'    first in the unload after the capture           {in_reload:8d}')
        for name in (CAPTURE_TESTABLE, SHIFT_TESTABLE, UNTESTABLE):
            out(f'  {CLASS_TEXT[name]:50s}{count[name]:8d}')
        for key, text in UNTESTABLE_REASONS:
            number = int((selected & (reasons == key)).sum())
            if number:
                out(f'    {text:72s} {number:6d}')
        out(f'  coverage, capture and shift simulation            {headline:8.2f} %  '
            f'target {target:.0f} % {"met" if headline >= target else "missed"}')
        out(f'  coverage, capture simulation alone                {capture_only:8.2f} %')
        curve = []
        for block, (begin, size) in enumerate(context.blocks):
            end = begin + size
            if end in (256, 1024, 4096, 16384) or block == len(context.blocks) - 1:
                hit = int((selected & (first >= 0) & (first <= block)).sum())
                curve.append(f'{end}: {percent(hit, total):.2f}')
        out('  capture coverage by pattern count (%)             ' + ', '.join(curve))
        out('  shift detections by first window pattern          '
            + saturation(selected, shift_first, windows))
        out('')

    # Undetected faults that some mode can reach, grouped by the cells they reach
    clusters = {}
    for index in np.flatnonzero((classes == CAPTURE_TESTABLE) | (classes == SHIFT_TESTABLE)):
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
            for index in np.flatnonzero(undetected):
                line, model = int(faults[index, 0]), int(faults[index, 1])
                label = reasons[index] or classes[index]
                handle.write(f'{label:13s} {fault_name(universe, line, model)} '
                             f'{cell_ranges(fixture, nearest_cells(universe, line)) or "-"}\n')
    for label, (headline, capture_only, target) in results.items():
        print(f'RESULT {label} {headline:.2f} % from the capture and shift simulation '
              f'(target {target:.0f} %, {"met" if headline >= target else "missed"}), '
              f'{capture_only:.2f} % from the capture simulation alone')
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
    coverage.add_argument('--scan-in', required=True, help='scan inputs during each capture')
    coverage.add_argument('--shift', required=True,
                          help='scan inputs of every advance of loads 1 to the windows + 1')
    coverage.add_argument('--shift-patterns', type=int, default=1024,
                          help='patterns whose windows the shift simulation runs')
    coverage.add_argument('--window-block', type=int, default=1024)
    coverage.add_argument('--check-window', type=int, default=100)
    coverage.add_argument('--cache-dir', required=True,
                          help='folder of the capture results of earlier runs')
    coverage.add_argument('--masked-groups', default='0',
                          help='hex mask of the chain groups the MISR does not observe')
    coverage.add_argument('--report', required=True)
    coverage.add_argument('--jobs', type=int, default=2)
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
