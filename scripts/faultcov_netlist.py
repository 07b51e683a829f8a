# ============================================================================
# faultcov_netlist.py : Fixture-core netlist, scan cells and fault sites
# ============================================================================

import io
import re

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
        bits = np.arange(self.total) - self.offsets[self.cell_domain]
        self.top_cell = bits + DOMAIN_CHAINS >= np.array(self.domain_cells)[self.cell_domain]

        # Every flop must be clocked by its own domain's clock port
        for cell, node in enumerate(self.cell_node):
            expected = f'i_clk[{self.cell_domain[cell]}]'
            if stem_driver(node.ins[1]).name != expected:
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
        """Port values of a test session: reset released, test mode, the given
        scan enable, every functional input at zero."""
        values = {i: 0 for i in self.inputs.values()}
        values[self.inputs['i_rst_n']] = 1
        values[self.inputs['i_test_mode']] = 1
        values[self.inputs['i_scan_en']] = scan_en
        return values


def stem_driver(line):
    while line is not None and line.driver.kind == '__fork__':
        line = line.driver.ins[0]
    return line.driver if line is not None else None


def table_uses(table, k):
    return any(((table >> x) & 1) != ((table >> (x | (1 << k))) & 1) for x in range(16))


# ============================================================================
# Fault sites and their structure
# ============================================================================
# Reasons a fault can never be detected by the capture program
UNTESTABLE_REASONS = (
    ('scan-enable', 'scan-enable network, constant within shift and within capture'),
    ('test-mode', 'test-mode network, held high through the session'),
    ('reset', 'reset network, held released through the session'),
    ('input-pin', 'functional input pins and their fanout, held at zero by the session'),
    ('output-pin', 'functional output pin, read only outside the partition'),
    ('constant', 'constant in the session for another reason'),
    ('blocked', 'every path blocked by a constant side input (isolation and hold legs)'),
    ('cross-domain', 'launch and capture in two domains (transition only)'),
)


class Universe:
    """Fault sites of every kyupy line and their structural classes."""

    def __init__(self, machine):
        self.machine = machine
        fixture = machine.fixture
        sim = machine.sim
        ops = machine.full_ops
        self.lines = len(fixture.circuit.lines)
        self.gen_len = sim.c_locs_len

        self.op_of_line = np.full(self.gen_len, -1, dtype=np.int32)
        self.op_of_line[ops[:, 1]] = np.arange(len(ops), dtype=np.int32)
        self.op_out = ops[:, 1].astype(np.int32)

        # Ops reading each line or port location
        inputs = machine.inputs
        source = np.concatenate([inputs[:, k] for k in range(4)])
        target = np.concatenate([np.arange(len(ops))] * 4)
        keep = source != sim.zero_idx
        source, target = source[keep], target[keep]
        order = np.lexsort((target, source))
        source, target = source[order], target[order]
        self.readers_ptr = np.searchsorted(source, np.arange(self.gen_len + 1)).astype(np.int32)
        self.readers_idx = target.astype(np.int32)

        # Flop of each D-input op, and the ops in the fanin of each domain
        self.cell_of_d_op = np.full(len(ops), -1, dtype=np.int32)
        self.d_lines = np.array([node.ins[0].index for node in fixture.cell_node])
        self.cell_of_d_op[self.op_of_line[self.d_lines]] = np.arange(fixture.total, dtype=np.int32)
        self.domain_ops = []
        for domain in range(NUM_DOMAINS):
            mask = np.zeros(len(ops), dtype=np.bool_)
            start = self.op_of_line[self.d_lines[fixture.cell_domain == domain]]
            fanin_closure(start, inputs, self.op_of_line, mask)
            self.domain_ops.append(mask)
        self.q_gen = (sim.ppi_offset + fixture.cell_s).astype(np.int32)

        self._classify_lines()
        self._structure()
        self._launch_domains()

    def _classify_lines(self):
        fixture = self.machine.fixture
        # Lines outside the ops are clock pins and the clock nets feeding them
        self.clock_cells = {}
        cell_of_node = {node: cell for cell, node in enumerate(fixture.cell_node)}
        for line in fixture.circuit.lines:
            if self.op_of_line[line.index] >= 0:
                continue
            cells = clock_fanout(line, cell_of_node)
            if cells:
                self.clock_cells[line.index] = np.array(sorted(cells), dtype=np.int32)
        self.data_lines = np.flatnonzero(self.op_of_line[:self.lines] >= 0)
        self.clock_lines = np.array(sorted(self.clock_cells), dtype=np.int32)
        other = set(range(self.lines)) - set(self.data_lines.tolist()) - set(self.clock_cells)
        self.unused_lines = np.array(sorted(other), dtype=np.int32)

    def _structure(self):
        """Constants and observability in capture and in shift.

        The constants come from kyupy's four-valued simulation with every scan
        cell and scan input unknown and the other ports at their session
        values. A line is observable when some path to a terminal has no gate
        input at a constant that blocks it. The terminals are the flop inputs
        of the captured domains in capture, and in shift the flop inputs of
        cells with an upstream cell and the scan outputs, because a fault
        there changes the response that the unload carries. The flop inputs
        of the first cell of each chain, whose faults change only the load,
        are the terminals of the load mode.
        """
        machine = self.machine
        fixture = machine.fixture
        self.sim4 = LogicSim(fixture.circuit, sims=8, m=4)
        program_domains = {domain for domain, _ in machine.program}
        self.value = {}
        self.observable = {}
        for mode, scan_en in (('capture', 0), ('shift', 1), ('load', 1)):
            values = self._constants(fixture.input_values(scan_en))
            terminal = np.zeros(self.gen_len, dtype=np.bool_)
            if mode == 'capture':
                for domain in program_domains:
                    terminal[self.d_lines[fixture.cell_domain == domain]] = True
            elif mode == 'load':
                terminal[self.d_lines[fixture.top_cell]] = True
            else:
                terminal[self.d_lines[~fixture.top_cell]] = True
                for i in fixture.scan_out:
                    terminal[fixture.circuit.io_nodes[i].ins[0].index] = True
            observable = terminal.copy()
            blocked_backward(machine.full_ops, values, observable, machine.sim.zero_idx)
            self.value[mode] = values
            self.observable[mode] = observable

        # Port each constant of capture follows: the first whose release to
        # unknown makes the line unknown
        self.constant_source = np.full(self.gen_len, '', dtype=object)
        for key, ports in (('scan-enable', ['i_scan_en']), ('test-mode', ['i_test_mode']),
                           ('reset', ['i_rst_n']),
                           ('input-pin', [name for name in fixture.inputs
                                          if name.startswith('i_req_')])):
            session = fixture.input_values(0)
            for name in ports:
                session[fixture.inputs[name]] = None
            released = self._constants(session) == UNKNOWN
            follows = released & (self.value['capture'] != UNKNOWN) & (self.constant_source == '')
            self.constant_source[follows] = key

    def _constants(self, port_values):
        """Line values of kyupy's four-valued simulation with every scan cell
        and scan input unknown, and the ports at the given values (None for
        unknown)."""
        fixture = self.machine.fixture
        sim4 = self.sim4
        # Bit planes 0 and 1 of every simulation: unknown is 1 and 0
        sim4.s[0, :, 0] = 255
        sim4.s[0, :, 1] = 0
        for i, value in port_values.items():
            if value is not None and not fixture.circuit.io_nodes[i].name.startswith('i_scan_in['):
                sim4.s[0, i, :2] = 255 if value else 0
        sim4.s_to_c()
        sim4.c_prop()
        values = np.full(self.gen_len, UNKNOWN, dtype=np.int8)
        located = np.flatnonzero(sim4.c_locs[:self.gen_len] >= 0)
        bits = sim4.c[sim4.c_locs[located], :, 0] & 1
        values[located[(bits[:, 0] == 0) & (bits[:, 1] == 0)]] = ZERO
        values[located[(bits[:, 0] == 1) & (bits[:, 1] == 1)]] = ONE
        values[self.machine.sim.zero_idx] = ZERO
        return values

    def _launch_domains(self):
        """Whether one domain with two pulses or more both launches and
        captures through each line."""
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

    def reason(self, line, model):
        """Structural reason of a fault that no mode can test."""
        circuit = self.machine.fixture.circuit
        kyupy_line = circuit.lines[line]
        if model in (STR, STF) and self.testable('capture', line, model):
            return 'cross-domain'
        reader = kyupy_line.reader
        if reader is not None and reader.kind == 'output' and not reader.name.startswith('o_scan'):
            return 'output-pin'
        if self.constant_source[line]:
            return self.constant_source[line]
        if self.value['capture'][line] != UNKNOWN:
            return 'constant'
        return 'blocked'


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


def blocked_backward(ops, values, observable, zero_idx):
    """Marks the inputs of observable gates whose change can reach the
    output with the other inputs at their values (unknown ones free)."""
    for op in ops[::-1]:
        if not observable[op[1]]:
            continue
        table = int(op[0]) & 0xffff
        inputs = [values[op[k]] for k in range(2, 6)]
        for k in range(4):
            source = op[2 + k]
            if source == zero_idx or observable[source]:
                continue
            combos = [0]
            for j, value in enumerate(inputs):
                if j == k or value == ZERO:
                    continue
                if value == UNKNOWN:
                    combos = combos + [combo | (1 << j) for combo in combos]
                else:
                    combos = [combo | (1 << j) for combo in combos]
            if any(((table >> combo) & 1) != ((table >> (combo | (1 << k))) & 1)
                   for combo in combos):
                observable[source] = True
