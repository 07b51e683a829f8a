#!/usr/bin/env python3
# ============================================================================
# faultcov.py : Fixture-core capture and fault coverage with kyupy
# ============================================================================

import argparse
import io
import multiprocessing
import re
import sys
import time

import numpy as np

import kyupy
from kyupy import numba, verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

# ============================================================================
# Netlist
# ============================================================================
# The gate cells of syn/fixture/wjr_fixture_lib.v
CELLS = TechLib(r"""
BUF   input(A)     output(Y) Y=BUF1(A)       ;
INV   input(A)     output(Y) Y=INV1(A)       ;
AND2  input(A,B)   output(Y) Y=AND2(A,B)     ;
NAND2 input(A,B)   output(Y) Y=NAND2(A,B)    ;
OR2   input(A,B)   output(Y) Y=OR2(A,B)      ;
NOR2  input(A,B)   output(Y) Y=NOR2(A,B)     ;
XOR2  input(A,B)   output(Y) Y=XOR2(A,B)     ;
XNOR2 input(A,B)   output(Y) Y=XNOR2(A,B)    ;
MUX21 input(A,B,S) output(Y) Y=MUX21(A,B,S)  ;
DFF   input(D,CK)  output(Q) Q=DFF(D,CK)     ;
""")

NUM_DOMAINS = 4
SCAN_CHAINS = 512
DOMAIN_CHAINS = 128
FLOP_NAME = re.compile(r'^u_bank([0-9])\.cells_r\[([0-9]+)\]_reg$')
TEST_PORTS = ('i_rst_n', 'i_test_mode', 'i_scan_en')

# Stuck-at 0 and 1, slow-to-rise and slow-to-fall
SA0, SA1, STR, STF = 0, 1, 2, 3
MODEL_NAMES = {SA0: 'stuck-at-0', SA1: 'stuck-at-1', STR: 'slow-to-rise', STF: 'slow-to-fall'}

# Values of the structural analysis
ZERO, ONE, UNKNOWN = 0, 1, 2


class FlowError(Exception):
    pass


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


class Fixture:
    """The flat netlist with its scan cells in load-file order."""

    def __init__(self, netlist, domain_cells):
        self.domain_cells = domain_cells
        self.offsets = np.concatenate([[0], np.cumsum(domain_cells)]).astype(int)
        self.total = int(self.offsets[-1])

        # kyupy reports undriven signals through its log only
        captured = io.StringIO()
        saved, kyupy.log.logfile = kyupy.log.logfile, captured
        try:
            self.circuit = verilog.load(netlist, tlib=CELLS)
        finally:
            kyupy.log.logfile = saved
        problems = [line for line in captured.getvalue().splitlines()
                    if 'not driven' in line or 'unknown' in line.lower()]
        if problems:
            raise FlowError(f'{netlist}: ' + '; '.join(problems[:5]))
        self._remove_dangling_forks()
        self.circuit.eliminate_1to1_forks()
        for position, line in enumerate(self.circuit.lines):
            if line.index != position:
                raise FlowError('kyupy line indices are not consecutive')

        self._map_flops()
        self._map_ports()

    def _remove_dangling_forks(self):
        # Aliases of port bits (assign wire = port) end in forks that nothing
        # reads. kyupy never schedules a stem with such a branch, so they go.
        ios = set(self.circuit.io_nodes)
        while True:
            dangling = [node for node in self.circuit.forks.values()
                        if node not in ios and len(node.outs) == 0]
            if not dangling:
                break
            for node in dangling:
                lines = [line for line in node.ins if line is not None]
                node.remove()
                for line in lines:
                    line.remove()

    def _map_flops(self):
        s_index = {node: i for i, node in enumerate(self.circuit.s_nodes)}
        self.cell_node = [None] * self.total
        unmapped = []
        for node in self.circuit.nodes:
            if 'dff' not in node.kind.lower():
                continue
            match = FLOP_NAME.match(node.name)
            if not match:
                unmapped.append(node.name)
                continue
            domain, bit = int(match.group(1)), int(match.group(2))
            if domain >= NUM_DOMAINS or bit >= self.domain_cells[domain]:
                unmapped.append(node.name)
                continue
            cell = self.offsets[domain] + bit
            if self.cell_node[cell] is not None:
                raise FlowError(f'two flops for bank bit {node.name}')
            self.cell_node[cell] = node
        if unmapped:
            raise FlowError(f'{len(unmapped)} flops map to no bank bit, e.g. '
                            + ', '.join(unmapped[:5]))
        missing = [i for i, node in enumerate(self.cell_node) if node is None]
        if missing:
            raise FlowError(f'{len(missing)} bank bits have no flop, e.g. '
                            + ', '.join(self.cell_label(i) for i in missing[:5]))
        self.cell_s = np.array([s_index[node] for node in self.cell_node])
        self.cell_domain = np.repeat(np.arange(NUM_DOMAINS), self.domain_cells)

        # Every flop must be clocked by its own domain's clock port
        for cell, node in enumerate(self.cell_node):
            line = node.ins[1]
            while line is not None and line.driver.kind == '__fork__':
                line = line.driver.ins[0]
            expected = f'i_clk[{self.cell_domain[cell]}]'
            if line is None or line.driver.name != expected:
                raise FlowError(f'{node.name} is not clocked by {expected}')

    def _map_ports(self):
        self.inputs = {}
        self.outputs = {}
        for i, node in enumerate(self.circuit.io_nodes):
            if node.kind == 'input':
                self.inputs[node.name] = i
            elif node.kind == 'output':
                self.outputs[node.name] = i
        for name in TEST_PORTS:
            if name not in self.inputs:
                raise FlowError(f'the netlist has no input {name}')
        self.scan_out = [i for name, i in self.outputs.items() if name.startswith('o_scan_out[')]
        self.scan_in = [self.inputs.get(f'i_scan_in[{chain}]') for chain in range(SCAN_CHAINS)]

    def cell_label(self, cell):
        domain = int(np.searchsorted(self.offsets, cell, side='right') - 1)
        return f'u_bank{domain}.cells_r[{cell - self.offsets[domain]}]'

    def input_values(self, scan_en):
        """Port values of a test session: reset released, test mode, the given scan enable."""
        values = {}
        for name, i in self.inputs.items():
            values[i] = 0
        values[self.inputs['i_rst_n']] = 1
        values[self.inputs['i_test_mode']] = 1
        values[self.inputs['i_scan_en']] = scan_en
        return values


# ============================================================================
# Load and capture files
# ============================================================================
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


def unpack_patterns(words, patterns):
    return np.unpackbits(words, axis=1, bitorder='little')[:, :patterns].T


# ============================================================================
# Good machine
# ============================================================================
class Machine:
    """Bit-parallel good-machine simulation of the capture program."""

    def __init__(self, fixture, program, patterns):
        self.fixture = fixture
        self.program = program
        self.patterns = patterns
        self.nbytes = (patterns + 7) // 8
        self.sim = LogicSim(fixture.circuit, sims=self.nbytes * 8, m=2)
        # Inputs that an op's table ignores (the clock pin of a flop) are
        # replaced by the constant location
        self.inputs = self.sim.ops[:, 2:6].copy()
        tables = self.sim.ops[:, 0] & 0xffff
        for table in np.unique(tables):
            for k in range(4):
                if not table_uses(int(table), k):
                    self.inputs[tables == table, k] = self.sim.zero_idx
        unscheduled = np.flatnonzero((self.sim.c_locs[self.inputs] < 0).any(axis=1))
        if len(unscheduled):
            raise FlowError(f'{len(unscheduled)} gates read a line that kyupy never computes')
        self.work = {self.nbytes: self.sim.c}
        self.full_ops = self.sim.ops
        locs = self.sim.c_locs
        self.q_loc = locs[self.sim.ppi_offset + fixture.cell_s]
        self.d_loc = locs[self.sim.ppo_offset + fixture.cell_s]
        self.pulses = []
        for slot, (domain, count) in enumerate(program):
            for pulse in range(count):
                self.pulses.append((domain, slot, pulse, pulse == count - 1))
        self.domain_cells = [np.flatnonzero(fixture.cell_domain == d) for d in range(NUM_DOMAINS)]
        self.scan_in_loc = np.array([locs[self.sim.ppi_offset + i] if i is not None else -1
                                     for i in fixture.scan_in], dtype=np.int64)

    def set_inputs(self, c, scan_en=0):
        for i, value in self.fixture.input_values(scan_en).items():
            loc = self.sim.c_locs[self.sim.ppi_offset + i]
            if loc >= 0:
                c[loc] = 255 if value else 0

    def run(self, state, keep_frames=False, scan_in=None):
        """State words before the program to the state after it, with the
        line values of every pulse when asked for. The scan inputs are zero
        unless their words are given."""
        nbytes = state.shape[1]
        if nbytes not in self.work:
            self.work[nbytes] = np.zeros((self.sim.c_len, 1, nbytes), dtype=np.uint8)
        c = self.work[nbytes]
        self.sim.c = c
        self.set_inputs(c)
        if scan_in is not None:
            used = self.scan_in_loc >= 0
            c[self.scan_in_loc[used], 0] = scan_in[used]
        state = state.copy()
        frames = []
        self.sim.ops = self.full_ops
        for domain, _, _, _ in self.pulses:
            c[self.q_loc, 0] = state
            self.sim.c_prop()
            if keep_frames:
                frames.append(c.copy())
            cells = self.domain_cells[domain]
            state[cells] = c[self.d_loc[cells], 0]
        return state, frames


def command_capture(args):
    fixture = Fixture(args.netlist, read_layout(args.layout))
    program = parse_program(args.program)
    loads = read_cells_file(args.loads, fixture.total)
    if loads.shape[0] == 0:
        raise FlowError(f'{args.loads}: no patterns')
    if args.patterns and loads.shape[0] != args.patterns:
        raise FlowError(f'{args.loads} holds {loads.shape[0]} patterns, {args.patterns} expected')
    machine = Machine(fixture, program, loads.shape[0])
    final, _ = machine.run(pack_patterns(loads, machine.nbytes))
    write_cells_file(args.captures, unpack_patterns(final, loads.shape[0]), fixture.total)
    print(f'PASS faultcov capture: {loads.shape[0]} patterns, {fixture.total} cells, '
          f'program {args.program}')


# ============================================================================
# Fault universe
# ============================================================================
class Universe:
    """Fault sites of every kyupy line and their structural classes."""

    def __init__(self, machine):
        self.machine = machine
        fixture = machine.fixture
        circuit = fixture.circuit
        sim = machine.sim
        ops = machine.full_ops
        self.lines = len(circuit.lines)
        self.gen_len = sim.c_locs_len

        self.op_of_line = np.full(self.gen_len, -1, dtype=np.int32)
        self.op_of_line[ops[:, 1]] = np.arange(len(ops), dtype=np.int32)
        self.op_out = ops[:, 1].astype(np.int32)

        # Ops reading each line or port location
        inputs = machine.inputs
        readers = [(inputs[:, k], np.arange(len(ops))) for k in range(4)]
        source = np.concatenate([r[0] for r in readers])
        target = np.concatenate([r[1] for r in readers])
        keep = source != sim.zero_idx
        source, target = source[keep], target[keep]
        order = np.lexsort((target, source))
        source, target = source[order], target[order]
        self.readers_ptr = np.searchsorted(source, np.arange(self.gen_len + 1)).astype(np.int32)
        self.readers_idx = target.astype(np.int32)

        # Flop of each D-input op, and the ops in the fanin of each domain
        self.cell_of_d_op = np.full(len(ops), -1, dtype=np.int32)
        d_lines = np.array([node.ins[0].index for node in fixture.cell_node])
        self.cell_of_d_op[self.op_of_line[d_lines]] = np.arange(fixture.total, dtype=np.int32)
        self.domain_ops = []
        for domain in range(NUM_DOMAINS):
            mask = np.zeros(len(ops), dtype=np.bool_)
            start = self.op_of_line[d_lines[fixture.cell_domain == domain]]
            fanin_closure(start, machine.inputs, self.op_of_line, mask)
            self.domain_ops.append(mask)
        self.q_gen = (sim.ppi_offset + fixture.cell_s).astype(np.int32)

        self._classify_lines()
        self._structural()
        self._launch_domains()

    def _classify_lines(self):
        fixture = self.machine.fixture
        circuit = fixture.circuit
        # Lines outside the ops are clock pins and the clock nets feeding them
        self.clock_cells = {}
        cell_of_node = {node: cell for cell, node in enumerate(fixture.cell_node)}
        for line in circuit.lines:
            if self.op_of_line[line.index] >= 0:
                continue
            cells = clock_fanout(line, cell_of_node)
            if cells:
                self.clock_cells[line.index] = np.array(sorted(cells), dtype=np.int32)
        self.data_lines = np.flatnonzero(self.op_of_line[:self.lines] >= 0)
        self.clock_lines = np.array(sorted(self.clock_cells), dtype=np.int32)
        other = set(range(self.lines)) - set(self.data_lines.tolist()) - set(self.clock_cells)
        self.unused_lines = np.array(sorted(other), dtype=np.int32)

    def _structural(self):
        """Constants and observability with the scan enable at each value.

        Flop outputs and scan inputs are unknown, the other ports take their
        test-session values. A line is observable when some path to a flop
        input (capture) or to a flop input or scan output (shift) has no gate
        input at a constant that blocks it.
        """
        machine = self.machine
        fixture = machine.fixture
        sim = machine.sim
        program_domains = {domain for domain, _ in machine.program}
        d_lines = np.array([node.ins[0].index for node in fixture.cell_node])
        self.value = {}
        self.observable = {}
        for mode, scan_en in (('capture', 0), ('shift', 1)):
            values = np.full(self.gen_len, UNKNOWN, dtype=np.int8)
            values[sim.zero_idx] = ZERO
            for i, value in fixture.input_values(scan_en).items():
                name = fixture.circuit.io_nodes[i].name
                if not name.startswith('i_scan_in['):
                    values[sim.ppi_offset + i] = value
            ternary_forward(machine.full_ops, values)
            terminal = np.zeros(self.gen_len, dtype=np.bool_)
            if mode == 'capture':
                for domain in program_domains:
                    terminal[d_lines[fixture.cell_domain == domain]] = True
            else:
                terminal[d_lines] = True
                for i in fixture.scan_out:
                    terminal[fixture.circuit.io_nodes[i].ins[0].index] = True
            observable = terminal.copy()
            ternary_backward(machine.full_ops, values, observable, sim.zero_idx)
            self.value[mode] = values
            self.observable[mode] = observable

    def _launch_domains(self):
        """Domains whose flops reach each line, and whether one domain with
        two pulses or more both launches and captures through the line."""
        machine = self.machine
        launch = np.zeros(self.gen_len, dtype=np.uint8)
        launch[self.q_gen] = 1 << machine.fixture.cell_domain
        propagate_domains(machine.full_ops[:, 1], machine.inputs, launch)
        self.at_speed = np.zeros(self.lines, dtype=np.bool_)
        data = self.data_lines
        for domain, pulses in machine.program:
            if pulses < 2:
                continue
            captured = self.domain_ops[domain][self.op_of_line[data]]
            self.at_speed[data] |= captured & ((launch[data] >> domain) & 1).astype(np.bool_)

    def testable(self, mode, line, model):
        value = self.value[mode][line]
        if not self.observable[mode][line]:
            return False
        if model == SA0:
            return value != ZERO
        if model == SA1:
            return value != ONE
        return value == UNKNOWN


@numba.njit
def propagate_domains(outputs, inputs, launch):
    for op in range(len(outputs)):
        mask = launch[outputs[op]]
        for k in range(4):
            mask |= launch[inputs[op, k]]
        launch[outputs[op]] = mask


@numba.njit
def fanin_closure(start, inputs, op_of_line, mask):
    stack = list(start)
    for op in start:
        mask[op] = True
    while len(stack) > 0:
        op = stack.pop()
        for k in range(4):
            driver = op_of_line[inputs[op, k]]
            if driver >= 0 and not mask[driver]:
                mask[driver] = True
                stack.append(driver)


def clock_fanout(line, cell_of_node):
    """Scan cells whose clock pin the line reaches through forks."""
    cells = set()
    stack = [line]
    while stack:
        current = stack.pop()
        reader = current.reader
        if reader in cell_of_node and current.reader_pin == 1:
            cells.add(cell_of_node[reader])
        elif reader.kind == '__fork__':
            stack.extend(out for out in reader.outs if out is not None)
    return cells


def table_uses(table, k):
    return any(((table >> x) & 1) != ((table >> (x | (1 << k))) & 1) for x in range(16))


def ternary_forward(ops, values):
    for op in ops:
        table = int(op[0]) & 0xffff
        values[op[1]] = ternary_eval(table, [values[op[k]] for k in range(2, 6)])


def ternary_eval(table, inputs):
    results = set()
    for combo in ternary_combinations(inputs):
        results.add((table >> combo) & 1)
        if len(results) == 2:
            return UNKNOWN
    return results.pop()


def ternary_combinations(inputs):
    combos = [0]
    for k, value in enumerate(inputs):
        if value == UNKNOWN:
            combos = combos + [combo | (1 << k) for combo in combos]
        elif value == ONE:
            combos = [combo | (1 << k) for combo in combos]
    return combos


def ternary_backward(ops, values, observable, zero_idx):
    for op in ops[::-1]:
        if not observable[op[1]]:
            continue
        table = int(op[0]) & 0xffff
        inputs = [values[op[k]] for k in range(2, 6)]
        for k in range(4):
            source = op[2 + k]
            if source == zero_idx or observable[source]:
                continue
            others = list(inputs)
            others[k] = ZERO
            for combo in ternary_combinations(others):
                if ((table >> combo) & 1) != ((table >> (combo | (1 << k))) & 1):
                    observable[source] = True
                    break


# ============================================================================
# Fault simulation
# ============================================================================
@numba.njit
def cone_ops(start_op, start_gen, readers_ptr, readers_idx, op_out, domain_mask, stamp, tag,
             scratch):
    """Ops of one domain's fanin that the fault site or the given flop
    outputs reach, in schedule order."""
    count = 0
    if start_op >= 0 and domain_mask[start_op]:
        stamp[start_op] = tag
        scratch[count] = start_op
        count += 1
    for g in start_gen:
        for k in range(readers_ptr[g], readers_ptr[g + 1]):
            reader = readers_idx[k]
            if domain_mask[reader] and stamp[reader] != tag:
                stamp[reader] = tag
                scratch[count] = reader
                count += 1
    head = 0
    while head < count:
        out = op_out[scratch[head]]
        head += 1
        for k in range(readers_ptr[out], readers_ptr[out + 1]):
            reader = readers_idx[k]
            if domain_mask[reader] and stamp[reader] != tag:
                stamp[reader] = tag
                scratch[count] = reader
                count += 1
    return np.sort(scratch[:count])


class FaultSim:
    """Serial faults, bit-parallel patterns, on the frames of one block."""

    def __init__(self, universe):
        self.universe = universe
        self.machine = universe.machine
        self.stamp = np.zeros(len(self.machine.full_ops), dtype=np.int32)
        self.scratch = np.zeros(len(self.machine.full_ops), dtype=np.int32)
        self.tag = 0
        self.frames = None

    def load_block(self, state, valid, scan_in):
        self.valid = valid
        self.final, self.frames = self.machine.run(state, keep_frames=True, scan_in=scan_in)

    def _cone(self, fault_op, starts, domain):
        self.tag += 1
        universe = self.universe
        return cone_ops(fault_op, starts, universe.readers_ptr, universe.readers_idx,
                        universe.op_out, universe.domain_ops[domain], self.stamp, self.tag,
                        self.scratch)

    def transitions(self, line, model):
        """Capture frame and excited patterns of every launch and capture
        pair of consecutive pulses of one slot."""
        pairs = []
        loc = self.machine.sim.c_locs[line]
        for launch, (_, slot, _, _) in enumerate(self.machine.pulses[:-1]):
            capture = launch + 1
            if self.machine.pulses[capture][1] != slot:
                continue
            before = self.frames[launch][loc, 0]
            after = self.frames[capture][loc, 0]
            if model == STR:
                mask = ~before & after & self.valid
            else:
                mask = before & ~after & self.valid
            if mask.any():
                pairs.append((capture, mask))
        return pairs

    def detect(self, line, model):
        """Mask of the patterns of the block that detect the fault."""
        universe = self.universe
        if line in universe.clock_cells:
            return self._run(line, model, None, hold=universe.clock_cells[line])
        if model in (SA0, SA1):
            return self._run(line, model, None)
        detected = np.zeros_like(self.valid)
        for pair in self.transitions(line, model):
            detected |= self._run(line, model, pair)
            if detected.any():
                break
        return detected

    def reference(self, line, model):
        """The same detection by plain simulation of the whole netlist: every
        pulse of the faulty machine, then its final state against the good
        one."""
        machine = self.machine
        sim = machine.sim
        hold = self.universe.clock_cells.get(line)
        if hold is not None or model in (SA0, SA1):
            runs = [None]
        else:
            runs = self.transitions(line, model)
        detected = np.zeros_like(self.valid)
        for run in runs:
            # Before its capture frame a transition fault has had no effect
            start = 0 if run is None else run[0]
            state = self.frames[start][machine.q_loc, 0].copy()
            for frame_index in range(start, len(machine.pulses)):
                domain = machine.pulses[frame_index][0]
                c = self.frames[frame_index].copy()
                c[machine.q_loc, 0] = state
                if hold is not None:
                    fault_line, mask, fault_model = -1, self.valid, SA0
                elif run is None:
                    fault_line, mask, fault_model = line, self.valid, model
                elif frame_index == run[0]:
                    fault_line, mask, fault_model = line, run[1], SA0 if model == STR else SA1
                else:
                    fault_line, mask, fault_model = -1, self.valid, SA0
                sim.c = c
                sim.ops = machine.full_ops
                sim.c_prop(fault_line=fault_line, fault_mask=mask, fault_model=fault_model)
                cells = machine.domain_cells[domain]
                if hold is not None:
                    cells = np.setdiff1d(cells, hold)
                state[cells] = c[machine.d_loc[cells], 0]
            detected |= np.bitwise_or.reduce((state ^ self.final) & self.valid, axis=0)
        return detected

    def detect_load(self, loads):
        """Mask of the patterns whose capture exposes chains that load a
        constant, given as (top cell, value) pairs."""
        machine = self.machine
        fixture = machine.fixture
        diff = {}
        for top, value in loads:
            domain = fixture.cell_domain[top]
            for cell in range(top, fixture.offsets[domain] - 1, -DOMAIN_CHAINS):
                loaded = self.frames[0][machine.q_loc[cell], 0]
                bits = (loaded ^ (255 if value else 0)) & self.valid
                if bits.any():
                    diff[cell] = bits
        return self._run(-1, SA0, None, initial=diff)

    def reference_load(self, loads):
        """detect_load by plain simulation of the whole netlist."""
        machine = self.machine
        fixture = machine.fixture
        sim = machine.sim
        state = self.frames[0][machine.q_loc, 0].copy()
        for top, value in loads:
            domain = fixture.cell_domain[top]
            for cell in range(top, fixture.offsets[domain] - 1, -DOMAIN_CHAINS):
                state[cell] = 255 if value else 0
        for frame_index, (domain, _, _, _) in enumerate(machine.pulses):
            c = self.frames[frame_index].copy()
            c[machine.q_loc, 0] = state
            sim.c = c
            sim.ops = machine.full_ops
            sim.c_prop()
            cells = machine.domain_cells[domain]
            state[cells] = c[machine.d_loc[cells], 0]
        return np.bitwise_or.reduce((state ^ self.final) & self.valid, axis=0)

    def _run(self, line, model, transition, hold=None, initial=None):
        machine = self.machine
        universe = self.universe
        sim = machine.sim
        c_locs = sim.c_locs
        fault_op = universe.op_of_line[line] if hold is None and line >= 0 else -1
        fault_loc = c_locs[line]
        detected = np.zeros_like(self.valid)
        diff = dict(initial) if initial else {}
        first = 0 if transition is None else transition[0]
        for frame_index in range(first, len(machine.pulses)):
            domain, _, _, last = machine.pulses[frame_index]
            frame = self.frames[frame_index]
            if transition is None:
                active = hold is None and line >= 0
                mask = self.valid
                fault_model = model
            else:
                active = frame_index == transition[0]
                mask = transition[1]
                fault_model = SA0 if model == STR else SA1
            if not active and not diff and hold is None:
                break
            if active and not diff:
                good = frame[fault_loc, 0] & mask
                if (fault_model == SA0 and not good.any()) or \
                        (fault_model == SA1 and np.array_equal(good, mask)):
                    active = False
            new_diff = {}
            if active or diff:
                starts = universe.q_gen[list(diff)] if diff else np.zeros(0, dtype=np.int32)
                ops = self._cone(fault_op if active else -1, starts, domain)
                if len(ops) > 0:
                    out_locs = c_locs[universe.op_out[ops]]
                    diff_cells = np.array(list(diff), dtype=np.int64)
                    q_locs = machine.q_loc[diff_cells]
                    saved_out = frame[out_locs].copy()
                    saved_q = frame[q_locs].copy()
                    for cell, bits in diff.items():
                        frame[machine.q_loc[cell], 0] ^= bits
                    sim.c = frame
                    sim.ops = machine.full_ops[ops]
                    sim.c_prop(fault_line=line if active else -1, fault_mask=mask,
                               fault_model=fault_model)
                    reached = universe.cell_of_d_op[ops]
                    reached = reached[reached >= 0]
                    reached = reached[machine.fixture.cell_domain[reached] == domain]
                    faulty = frame[machine.d_loc[reached], 0].copy()
                    frame[out_locs] = saved_out
                    frame[q_locs] = saved_q
                    good = frame[machine.d_loc[reached], 0]
                    change = (faulty ^ good) & self.valid
                    for position in np.flatnonzero(change.any(axis=1)):
                        new_diff[int(reached[position])] = change[position]
            if hold is not None:
                # Held cells keep their faulty state instead of their good next state
                for cell in hold[machine.fixture.cell_domain[hold] == domain]:
                    held = frame[machine.q_loc[cell], 0] ^ diff.get(int(cell), 0)
                    change = (held ^ frame[machine.d_loc[cell], 0]) & self.valid
                    new_diff.pop(int(cell), None)
                    if change.any():
                        new_diff[int(cell)] = change
            diff = {cell: bits for cell, bits in diff.items()
                    if machine.fixture.cell_domain[cell] != domain}
            diff.update(new_diff)
            if last:
                for cell, bits in diff.items():
                    if machine.fixture.cell_domain[cell] == domain:
                        detected |= bits
                if detected.any():
                    return detected
        return detected


class ShiftCheck:
    """Two shift cycles from random cell states and scan inputs.

    A fault that changes the input of a cell with a cell upstream of it, or a
    scan output, corrupts the response bits that the unload carries past it.
    A fault that changes only the input of the top cell of a chain, whose
    shift source is i_scan_in, corrupts the load of that chain alone, and it
    is credited only when the capture program detects that faulty load.
    """

    def __init__(self, universe, seed, patterns=256):
        self.universe = universe
        machine = universe.machine
        fixture = machine.fixture
        sim = machine.sim
        rng = np.random.default_rng(seed)
        nbytes = patterns // 8
        self.valid = np.full(nbytes, 255, dtype=np.uint8)
        scan_in = [sim.c_locs[sim.ppi_offset + i] for i in fixture.scan_in if i is not None]
        scan_out = [sim.c_locs[sim.ppo_offset + i] for i in fixture.scan_out]
        bits = np.arange(fixture.total) - fixture.offsets[fixture.cell_domain]
        widths = np.array(fixture.domain_cells)[fixture.cell_domain]
        self.top = np.flatnonzero(bits + DOMAIN_CHAINS >= widths)
        inner = np.flatnonzero(bits + DOMAIN_CHAINS < widths)
        self.unload_observed = np.concatenate([machine.d_loc[inner],
                                               np.array(scan_out, dtype=np.int64)])
        self.all_ops = np.ones(len(machine.full_ops), dtype=np.bool_)
        self.stamp = np.zeros(len(machine.full_ops), dtype=np.int32)
        self.scratch = np.zeros(len(machine.full_ops), dtype=np.int32)
        self.tag = 0

        c = np.zeros((sim.c_len, 1, nbytes), dtype=np.uint8)
        machine.set_inputs(c, scan_en=1)
        state = rng.integers(0, 256, (fixture.total, nbytes), dtype=np.uint8)
        self.frames = []
        sim.ops = machine.full_ops
        for _ in range(2):
            c[scan_in, 0] = rng.integers(0, 256, (len(scan_in), nbytes), dtype=np.uint8)
            c[machine.q_loc, 0] = state
            sim.c = c
            sim.c_prop()
            self.frames.append(c.copy())
            state = c[machine.d_loc, 0].copy()

    def shows(self, line, model):
        """UNLOAD, or LOAD with the top cells and the values they load
        (None for a transition fault), or None when nothing changes."""
        universe = self.universe
        machine = universe.machine
        sim = machine.sim
        if line in universe.clock_cells:
            # A held cell differs from its shifted value in about half the cycles
            cells = universe.clock_cells[line]
            frame = self.frames[0]
            if not (frame[machine.q_loc[cells], 0] ^ frame[machine.d_loc[cells], 0]).any():
                return None, None
            return (LOAD, None) if np.isin(cells, self.top).all() else (UNLOAD, None)
        loc = sim.c_locs[line]
        if model in (SA0, SA1):
            frame, mask, fault_model = self.frames[0], self.valid, model
        else:
            before, after = self.frames[0][loc, 0], self.frames[1][loc, 0]
            mask = (~before & after) if model == STR else (before & ~after)
            frame, fault_model = self.frames[1], SA0 if model == STR else SA1
            if not mask.any():
                return None, None
        self.tag += 1
        ops = cone_ops(universe.op_of_line[line], np.zeros(0, dtype=np.int32),
                       universe.readers_ptr, universe.readers_idx, universe.op_out,
                       self.all_ops, self.stamp, self.tag, self.scratch)
        out_locs = sim.c_locs[universe.op_out[ops]]
        saved = frame[out_locs].copy()
        good_unload = frame[self.unload_observed].copy()
        good_top = frame[machine.d_loc[self.top], 0].copy()
        sim.c = frame
        sim.ops = machine.full_ops[ops]
        sim.c_prop(fault_line=line, fault_mask=mask, fault_model=fault_model)
        unload = bool((frame[self.unload_observed] ^ good_unload).any())
        faulty_top = frame[machine.d_loc[self.top], 0].copy()
        frame[out_locs] = saved
        if unload:
            return UNLOAD, None
        changed = np.flatnonzero((faulty_top ^ good_top).any(axis=1))
        if len(changed) == 0:
            return None, None
        if model not in (SA0, SA1):
            return LOAD, None
        loads = []
        for position in changed:
            values = faulty_top[position]
            if not (values == values[0]).all() or values[0] not in (0, 255):
                return LOAD, None
            loads.append((int(self.top[position]), int(values[0] & 1)))
        return LOAD, loads


# ============================================================================
# Coverage run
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
    fault_sim = FaultSim(context.universe)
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
    """Block 0 checks of the cone-limited simulation against the full
    netlist, and of the structurally skipped faults, which must stay
    undetected."""
    context = CONTEXT
    fault_sim = FaultSim(context.universe)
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


def fault_name(universe, line, model):
    circuit = universe.machine.fixture.circuit
    kyupy_line = circuit.lines[line]
    return (f'{MODEL_NAMES[model]} {kyupy_line.driver.name}/{kyupy_line.driver_pin}'
            f'->{kyupy_line.reader.name}/{kyupy_line.reader_pin}')


def nearest_cells(universe, line):
    """Scan cells whose D input the line reaches without crossing a flop."""
    machine = universe.machine
    cells = set()
    stamp = np.zeros(len(machine.full_ops), dtype=np.int32)
    scratch = np.zeros(len(machine.full_ops), dtype=np.int32)
    for domain in range(NUM_DOMAINS):
        ops = cone_ops(universe.op_of_line[line], np.zeros(0, dtype=np.int32),
                       universe.readers_ptr, universe.readers_idx, universe.op_out,
                       universe.domain_ops[domain], stamp, domain + 1, scratch)
        reached = universe.cell_of_d_op[ops]
        cells.update(int(cell) for cell in reached[reached >= 0])
    return cells


def command_coverage(args):
    start = time.time()
    fixture = Fixture(args.netlist, read_layout(args.layout))
    program = parse_program(args.program)
    rows = read_cells_file(args.loads, fixture.total)
    patterns = rows.shape[0]
    if args.patterns and patterns != args.patterns:
        raise FlowError(f'{args.loads} holds {patterns} patterns, {args.patterns} expected')
    if patterns == 0:
        raise FlowError(f'{args.loads}: no patterns')
    machine = Machine(fixture, program, 256)
    universe = Universe(machine)

    # Stuck-at faults on every line, transition faults on every data line
    faults = []
    for line in range(universe.lines):
        faults.append((line, SA0))
        faults.append((line, SA1))
    for line in universe.data_lines:
        faults.append((int(line), STR))
        faults.append((int(line), STF))
    faults = np.array(faults, dtype=np.int64)

    # A fault that the structural analysis finds constant or blocked in
    # capture cannot change any cell, so it is not simulated
    clock = np.isin(faults[:, 0], universe.clock_lines)
    simulated = np.array([bool(clock[i]) or (universe.testable('capture', int(line), int(model))
                                             and (model in (SA0, SA1) or universe.at_speed[line]))
                          for i, (line, model) in enumerate(faults)])

    context = CONTEXT
    context.fixture = fixture
    context.universe = universe
    context.loads = args.loads
    context.words = pack_patterns(rows, (patterns + 7) // 8)
    del rows
    if args.scan_in:
        scan_rows = read_cells_file(args.scan_in, SCAN_CHAINS)
        if scan_rows.shape[0] != patterns:
            raise FlowError(f'{args.scan_in} holds {scan_rows.shape[0]} lines, {patterns} expected')
    else:
        scan_rows = np.zeros((patterns, SCAN_CHAINS), dtype=np.uint8)
    context.scan_words = pack_patterns(scan_rows, (patterns + 7) // 8)
    context.scan_in_source = args.scan_in or 'zero'
    context.patterns = patterns
    context.blocks = block_schedule(patterns)
    context.faults = faults
    context.simulated = simulated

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
    done = 0
    with multiprocessing.get_context('fork').Pool(args.jobs) as pool:
        for chunk, result in pool.imap_unordered(simulate_chunk, chunks):
            first[chunk] = result
            done += 1
            print(f'chunk {done}/{len(chunks)} at {time.time() - start:.0f} s', flush=True)
    elapsed = time.time() - start
    report(args, universe, faults, first, checks, elapsed)


# ============================================================================
# Report
# ============================================================================
def percent(part, whole):
    return 100.0 * part / whole if whole else 0.0


def simulate_loads(items, sample, seed):
    """Indices of the items whose faulty chain loads the capture program
    detects, after a block 0 check of a sample against plain simulation."""
    context = CONTEXT
    fault_sim = FaultSim(context.universe)
    effects = sorted({tuple(loads) for _, loads in items})
    fault_sim.load_block(*block_state(0))
    rng = np.random.default_rng(seed)
    for pick in rng.choice(len(effects), size=min(sample, len(effects)), replace=False):
        loads = list(effects[pick])
        if fault_sim.detect_load(loads).any() != fault_sim.reference_load(loads).any():
            raise FlowError(f'faulty chain load {loads}: cone-limited and full simulation disagree')
    detected = set()
    remaining = list(effects)
    for block in range(len(context.blocks)):
        if not remaining:
            break
        if block:
            fault_sim.load_block(*block_state(block))
        still = []
        for loads in remaining:
            if fault_sim.detect_load(list(loads)).any():
                detected.add(loads)
            else:
                still.append(loads)
        remaining = still
    return {index for index, loads in items if tuple(loads) in detected}, len(effects)


# Classes of a fault that the capture program does not detect
SHIFT, SHIFT_LOAD, SHIFT_UNSHOWN, UNTESTABLE, CROSS, UNDETECTED = (
    'shift', 'shift-load', 'shift-unshown', 'untestable', 'cross', 'undetected')
UNLOAD, LOAD = 'unload', 'load'
TARGETS = {'stuck-at': 95.0, 'transition': 80.0}


def fault_class(universe, line, model):
    if line in universe.clock_cells:
        return SHIFT
    capture = universe.testable('capture', line, model)
    if not capture:
        return SHIFT if universe.testable('shift', line, model) else UNTESTABLE
    if model in (STR, STF) and not universe.at_speed[line]:
        return CROSS
    return UNDETECTED


def report(args, universe, faults, first, checks, elapsed):
    machine = universe.machine
    fixture = machine.fixture
    context = CONTEXT
    lines = []
    out = lines.append
    classes = np.array([fault_class(universe, int(line), int(model)) if first[i] < 0 else ''
                        for i, (line, model) in enumerate(faults)], dtype=object)

    # The shift-path class is credited only where two shift cycles show the
    # fault on the unload path, or where the capture exposes its faulty load
    shift_check = ShiftCheck(universe, args.seed)
    load_items = []
    for index in np.flatnonzero(classes == SHIFT):
        kind, loads = shift_check.shows(int(faults[index, 0]), int(faults[index, 1]))
        if kind == LOAD and loads:
            load_items.append((index, loads))
        if kind != UNLOAD:
            classes[index] = SHIFT_UNSHOWN
    credited, effects = simulate_loads(load_items, args.check, args.seed)
    for index in credited:
        classes[index] = SHIFT_LOAD
    stuck = np.isin(faults[:, 1], (SA0, SA1))

    out(f'Fault coverage of wjr_fixture_core ({args.netlist})')
    out(f'  patterns          {context.patterns} from {args.loads}')
    out(f'  capture program   {args.program}')
    out(f'  capture scan-in   {context.scan_in_source}')
    out(f'  scan cells        {fixture.total} ({" + ".join(str(n) for n in fixture.domain_cells)})')
    out(f'  lines             {universe.lines} ({len(universe.data_lines)} data, '
        f'{len(universe.clock_lines)} clock, {len(universe.unused_lines)} unconnected)')
    out(f'  run time          {elapsed:.0f} s with {args.jobs} processes')
    checked, detected, _ = checks['simulated']
    out(f'  self-check        {checked} simulated faults, cone-limited equals full-netlist '
        f'simulation on the first block ({detected} detected)')
    checked, _, _ = checks['skipped']
    out(f'                    {checked} structurally skipped faults, none detected by '
        f'full-netlist simulation on the first block')
    out(f'                    {min(args.check, effects)} of {effects} faulty chain loads, '
        f'cone-limited equals full-netlist simulation on the first block')
    out('  A fault counts as detected when any cell differs from the good machine after the')
    out('  capture program. Every cell is unloaded into the MISR, whose aliasing (2^-64) is')
    out('  neglected.')
    out('')

    results = {}
    for label, selected in (('stuck-at', stuck), ('transition', ~stuck)):
        target = TARGETS[label]
        total = int(selected.sum())
        detected = int((selected & (first >= 0)).sum())
        count = {name: int((selected & (classes == name)).sum())
                 for name in (SHIFT, SHIFT_LOAD, SHIFT_UNSHOWN, UNTESTABLE, CROSS, UNDETECTED)}
        plain = percent(detected, total)
        shift = count[SHIFT] + count[SHIFT_LOAD]
        credited = percent(detected + shift, total)
        testable = total - count[UNTESTABLE] - count[CROSS]
        over_testable = percent(detected + shift, testable)
        results[label] = (plain, credited, over_testable, target)
        out(f'{label} faults                      {total:8d}')
        out(f'  detected by the capture program      {detected:8d}')
        out(f'  shift-path class, unload path        {count[SHIFT]:8d}')
        out(f'  shift-path class, load detected      {count[SHIFT_LOAD]:8d}')
        out(f'  shift-path class, not credited       {count[SHIFT_UNSHOWN]:8d}')
        out(f'  constant or blocked in both modes    {count[UNTESTABLE]:8d}')
        if label == 'transition':
            out(f'  no same-domain launch and capture    {count[CROSS]:8d}')
        out(f'  undetected, structurally testable    {count[UNDETECTED]:8d}')
        out(f'  coverage                             {plain:8.2f} %  '
            f'target {target:.0f} % {"met" if plain >= target else "missed"}')
        out(f'  coverage with shift credit           {credited:8.2f} %  '
            f'target {target:.0f} % {"met" if credited >= target else "missed"}')
        out(f'  with shift credit, testable faults   {over_testable:8.2f} %  '
            f'target {target:.0f} % {"met" if over_testable >= target else "missed"}')
        curve = []
        for block, (start, size) in enumerate(context.blocks):
            end = start + size
            if end in (256, 1024, 4096, 16384) or block == len(context.blocks) - 1:
                hit = int((selected & (first >= 0) & (first <= block)).sum())
                curve.append(f'{end}: {percent(hit, total):.2f}')
        out('  coverage by pattern count (%)        ' + ', '.join(curve))
        out('')

    # Undetected faults grouped by the scan cells they reach
    clusters = {}
    for index in np.flatnonzero(classes == UNDETECTED):
        line, model = int(faults[index, 0]), int(faults[index, 1])
        cells = nearest_cells(universe, line)
        key = cell_ranges(fixture, cells) if cells else 'no scan cell'
        clusters.setdefault(key, []).append(index)
    out('Undetected, structurally testable faults by the scan cells they reach')
    for key, members in sorted(clusters.items(), key=lambda item: (-len(item[1]), item[0]))[
            :args.clusters]:
        models = {}
        for index in members:
            name = MODEL_NAMES[int(faults[index, 1])]
            models[name] = models.get(name, 0) + 1
        summary = ', '.join(f'{count} {name}' for name, count in sorted(models.items()))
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
                cells = nearest_cells(universe, line) if line not in universe.clock_cells \
                    else set(int(cell) for cell in universe.clock_cells[line])
                handle.write(f'{classes[index]:13s} {fault_name(universe, line, model)} '
                             f'{cell_ranges(fixture, cells) or "-"}\n')
    for label, (plain, credited, over_testable, target) in results.items():
        print(f'RESULT {label} {plain:.2f} %, {credited:.2f} % with shift credit, '
              f'{over_testable:.2f} % of testable faults with shift credit '
              f'(target {target:.0f} %)')
    print(f'PASS faultcov coverage: report in {args.report}')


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


# ============================================================================
# Command line
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description='Fixture-core capture and fault coverage')
    commands = parser.add_subparsers(dest='command', required=True)

    capture = commands.add_parser('capture', help='good-machine capture of every load')
    capture.add_argument('--netlist', required=True)
    capture.add_argument('--layout', required=True)
    capture.add_argument('--loads', required=True)
    capture.add_argument('--captures', required=True)
    capture.add_argument('--program')
    capture.add_argument('--args', help='plusargs file that gives +PROGRAM and +PATTERNS')
    capture.add_argument('--patterns', type=int, default=0)

    coverage = commands.add_parser('coverage', help='stuck-at and transition fault coverage')
    coverage.add_argument('--netlist', required=True)
    coverage.add_argument('--layout', required=True)
    coverage.add_argument('--loads', required=True)
    coverage.add_argument('--program')
    coverage.add_argument('--scan-in', help='scan inputs during each capture, zero without it')
    coverage.add_argument('--args', help='plusargs file that gives +PROGRAM and +PATTERNS')
    coverage.add_argument('--patterns', type=int, default=0)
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
