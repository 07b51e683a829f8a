# ============================================================================
# faultcov_sim.py : Launch-on-capture frames and fault injection with kyupy
# ============================================================================

import numpy as np

from kyupy.logic_sim import LogicSim

from faultcov_netlist import (NUM_DOMAINS, SA0, SA1, STR, FlowError, cone_ops, fanin_closure,
                              table_uses)


class Machine:
    """Bit-parallel good machine of the capture program, one kyupy
    propagation per pulse, with the bits of the other domains held."""

    def __init__(self, fixture, program, patterns):
        self.fixture = fixture
        self.program = program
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
                self.pulses.append((domain, slot, pulse == count - 1))
        self.domain_cells = [np.flatnonzero(fixture.cell_domain == d) for d in range(NUM_DOMAINS)]
        self.scan_in_loc = np.array([locs[self.sim.ppi_offset + i] if i is not None else -1
                                     for i in fixture.scan_in], dtype=np.int64)

    def run(self, state, keep_frames=False, scan_in=None):
        """State words before the program to the state after it, with the
        line values of every pulse when asked for. The scan inputs are zero
        unless their words are given."""
        nbytes = state.shape[1]
        if nbytes not in self.work:
            self.work[nbytes] = np.zeros((self.sim.c_len, 1, nbytes), dtype=np.uint8)
        c = self.work[nbytes]
        self.sim.c = c
        for i, value in self.fixture.input_values(0).items():
            loc = self.sim.c_locs[self.sim.ppi_offset + i]
            if loc >= 0:
                c[loc] = 255 if value else 0
        if scan_in is not None:
            used = self.scan_in_loc >= 0
            c[self.scan_in_loc[used], 0] = scan_in[used]
        state = state.copy()
        frames = []
        self.sim.ops = self.full_ops
        for domain, _, _ in self.pulses:
            c[self.q_loc, 0] = state
            self.sim.c_prop()
            if keep_frames:
                frames.append(c.copy())
            cells = self.domain_cells[domain]
            state[cells] = c[self.d_loc[cells], 0]
        return state, frames


class FaultSim:
    """Serial faults and bit-parallel patterns over the cycles of one block.

    A block is the capture program alone, or a window of the shift of load
    k, the capture program and the shift of load k + 1. kyupy's c_prop
    injects the fault in every cycle. Each cycle propagates only the gates
    of the clocked domains that the fault site or a differing cell reaches,
    on top of the good machine's values of that cycle.
    """

    CAPTURE, UNLOAD, RELOAD = 0, 1, 2

    def __init__(self, universe, observed):
        self.universe = universe
        self.machine = universe.machine
        self.observed = observed
        machine = self.machine
        fixture = machine.fixture
        ops = machine.full_ops
        chains = len(fixture.scan_out)
        names = {node.name: i for i, node in enumerate(fixture.circuit.io_nodes)}
        scan_out_lines = np.array([fixture.circuit.io_nodes[names[f'o_scan_out[{chain}]']]
                                   .ins[0].index for chain in range(chains)])
        scan_out_ops = universe.op_of_line[scan_out_lines]
        if (scan_out_ops < 0).any():
            raise FlowError('a scan output is never computed')

        # Chain of every scan-output gate whose chain group the MISR observes
        per_domain = chains // NUM_DOMAINS
        chain_of_cell = (fixture.cell_domain * per_domain
                         + (np.arange(fixture.total) - fixture.offsets[fixture.cell_domain])
                         % per_domain)
        observed_chains = np.zeros(chains, dtype=np.bool_)
        observed_chains[chain_of_cell[observed]] = True
        self.chain_of_op = np.full(len(ops), -1, dtype=np.int64)
        self.chain_of_op[scan_out_ops[observed_chains]] = np.flatnonzero(observed_chains)

        # Gates a shift can carry to a cell or an observed scan output
        self.shift_ops = np.zeros(len(ops), dtype=np.bool_)
        for mask in universe.domain_ops:
            self.shift_ops |= mask
        fanin_closure(scan_out_ops[observed_chains], machine.inputs, universe.op_of_line,
                      self.shift_ops)
        self.stamp = np.zeros(len(ops), dtype=np.int32)
        self.scratch = np.zeros(len(ops), dtype=np.int32)
        self.tag = 0

    def load_block(self, start, capture_in, valid, shift_in=(), reload_in=()):
        """Good machine of one block. start holds the cell words before the
        first cycle, capture_in the scan-input words of the capture, and
        shift_in and reload_in those of every advance of the two shifts."""
        machine = self.machine
        sim = machine.sim
        self.valid = valid
        c = np.zeros((sim.c_len, 1, start.shape[1]), dtype=np.uint8)

        # Cycle schedule: (phase, domain or -1 for a shift, at-speed launch
        # cycle or -1, scan enable, scan inputs)
        self.cycles = []
        for advance, words in enumerate(shift_in):
            self.cycles.append((self.UNLOAD, -1, len(self.cycles) - 1 if advance else -1, 1, words))
        for domain, _, _ in machine.pulses:
            previous = len(self.cycles) - 1
            same_slot = (previous >= 0 and self.cycles[previous][0] == self.CAPTURE
                         and self.cycles[previous][1] == domain)
            self.cycles.append((self.CAPTURE, domain, previous if same_slot else -1, 0,
                                capture_in))
        for advance, words in enumerate(reload_in):
            self.cycles.append((self.RELOAD, -1, len(self.cycles) - 1 if advance else -1, 1,
                                words))

        # Good machine, every line of every cycle kept
        self.frames = []
        self.states = []
        state = start.copy()
        for _, domain, _, scan_en, words in self.cycles:
            self._set_inputs(c, scan_en, words)
            c[machine.q_loc, 0] = state
            self.states.append(state.copy())
            sim.c = c
            sim.ops = machine.full_ops
            sim.c_prop()
            self.frames.append(c.copy())
            cells = slice(None) if domain < 0 else machine.domain_cells[domain]
            state[cells] = c[machine.d_loc[cells], 0]
        self.states.append(state)
        self.loaded = self.states[len(shift_in)]
        self.captured = self.states[len(shift_in) + len(machine.pulses)]
        self.final = state

    def _set_inputs(self, c, scan_en, words):
        fixture = self.machine.fixture
        sim = self.machine.sim
        for i, value in fixture.input_values(scan_en).items():
            loc = sim.c_locs[sim.ppi_offset + i]
            if loc >= 0:
                c[loc] = 255 if value else 0
        used = self.machine.scan_in_loc >= 0
        c[self.machine.scan_in_loc[used], 0] = words[used]

    def excitation(self, line, model):
        """Patterns of every cycle where the fault changes the good value,
        None where it changes nothing. A transition fault acts only in the
        capture cycle of a launch and capture pair."""
        loc = self.machine.sim.c_locs[line]
        masks = []
        for index, (_, _, launch, _, _) in enumerate(self.cycles):
            good = self.frames[index][loc, 0]
            if model == SA0:
                mask = self.valid & good
            elif model == SA1:
                mask = self.valid & ~good
            elif launch < 0:
                mask = None
            else:
                before = self.frames[launch][loc, 0]
                mask = self.valid & (~before & good if model == STR else before & ~good)
            masks.append(mask if mask is not None and mask.any() else None)
        return masks

    def detect_capture(self, line, model):
        """Patterns whose capture leaves an observed cell different. Each
        launch and capture pair of a transition fault runs on its own, with
        the later pulses fault-free."""
        if model in (SA0, SA1) or line in self.universe.clock_cells:
            return self._simulate(line, model, settled=True)[1]
        detected = np.zeros_like(self.valid)
        for index, mask in enumerate(self.excitation(line, model)):
            if mask is not None:
                only = [None] * len(self.cycles)
                only[index] = mask
                detected |= self._simulate(line, model, only, settled=True)[1]
                if detected.any():
                    break
        return detected

    def detect(self, line, model, whole=False):
        """Patterns of a window that detect the fault at a scan output, and
        the shift (UNLOAD or RELOAD) that first shows it. Without whole, the
        run ends with the first shift that detects it."""
        detected, _, phase = self._simulate(line, model, None, whole)
        return detected, phase

    def _simulate(self, line, model, excited=None, whole=True, settled=False):
        """Scan-output detection, final cell detection and the phase of the
        first scan-output detection. With settled, the run ends at the last
        pulse of the first domain whose observed cells differ, because no
        later pulse changes them."""
        machine = self.machine
        cell_domain = machine.fixture.cell_domain
        hold = self.universe.clock_cells.get(line)
        detected = np.zeros_like(self.valid)
        first_phase = 0
        fault_op = -1
        fault_model = SA0
        if hold is None:
            if excited is None:
                excited = self.excitation(line, model)
            active = [index for index, mask in enumerate(excited) if mask is not None]
            if not active:
                return detected, detected.copy(), 0
            first, last = active[0], active[-1]
            fault_op = self.universe.op_of_line[line]
            fault_model = SA0 if model in (SA0, STR) else SA1
        else:
            first, last = 0, len(self.cycles) - 1
        diff = {}
        for index in range(first, len(self.cycles)):
            phase, domain, _, _, _ = self.cycles[index]
            if index > last and not diff:
                break
            if hold is not None:
                inject = None
            elif model in (SA0, SA1):
                # Once the machines differ, the good values no longer tell
                # where a stuck line changes anything
                inject = self.valid if diff or excited[index] is not None else None
            else:
                inject = excited[index]
            changed, observed = {}, {}
            if inject is not None or diff:
                changed, observed = self._propagate(index, diff, -1 if inject is None else fault_op,
                                                    line, inject, fault_model)
            if hold is not None:
                held = hold if domain < 0 else hold[cell_domain[hold] == domain]
                frame = self.frames[index]
                for cell in held:
                    value = frame[machine.q_loc[cell], 0] ^ diff.get(int(cell), 0)
                    change = (value ^ frame[machine.d_loc[cell], 0]) & self.valid
                    changed.pop(int(cell), None)
                    if change.any():
                        changed[int(cell)] = change
            if domain < 0:
                diff = changed
            else:
                diff = {cell: bits for cell, bits in diff.items() if cell_domain[cell] != domain}
                diff.update(changed)
            for bits in observed.values():
                detected |= bits
            if observed and not first_phase:
                first_phase = phase
            following = self.cycles[index + 1] if index + 1 < len(self.cycles) else None
            if phase and detected.any() and not whole:
                if following is None or following[0] != phase:
                    break
            if settled and changed and (following is None or following[1] != domain):
                if any(self.observed[cell] for cell in changed):
                    break
        cells = np.zeros_like(self.valid)
        for cell, bits in diff.items():
            if self.observed[cell]:
                cells |= bits
        return detected, cells, first_phase

    def _propagate(self, index, diff, fault_op, line, mask, fault_model):
        """Cells of the cycle's clocked domains whose next state differs and
        observed scan outputs that differ, by kyupy's propagation of the
        reached gates with the fault injected."""
        machine = self.machine
        universe = self.universe
        sim = machine.sim
        phase, domain, _, _, _ = self.cycles[index]
        frame = self.frames[index]
        gates = self.shift_ops if domain < 0 else universe.domain_ops[domain]
        self.tag += 1
        cells = np.array(list(diff), dtype=np.int64)
        starts = universe.q_gen[cells] if len(cells) else np.zeros(0, dtype=np.int32)
        ops = cone_ops(fault_op, starts, universe.readers_ptr, universe.readers_idx,
                       universe.op_out, gates, self.stamp, self.tag, self.scratch)
        if len(ops) == 0:
            return {}, {}
        out_locs = sim.c_locs[universe.op_out[ops]]
        q_locs = machine.q_loc[cells]
        saved_out = frame[out_locs].copy()
        saved_q = frame[q_locs].copy()
        for cell, bits in diff.items():
            frame[machine.q_loc[cell], 0] ^= bits
        sim.c = frame
        sim.ops = machine.full_ops[ops]
        if fault_op >= 0:
            sim.c_prop(fault_line=line, fault_mask=mask, fault_model=fault_model)
        else:
            sim.c_prop()
        reached = universe.cell_of_d_op[ops]
        keep = reached >= 0
        if domain >= 0:
            keep[keep] = machine.fixture.cell_domain[reached[keep]] == domain
        chains = self.chain_of_op[ops] if phase != self.CAPTURE else np.full(len(ops), -1)
        watch = keep | (chains >= 0)
        faulty = (frame[out_locs[watch], 0] ^ saved_out[watch, 0]) & self.valid
        frame[out_locs] = saved_out
        frame[q_locs] = saved_q
        hits = np.flatnonzero(watch)
        differ = faulty.any(axis=1)
        changed = {int(reached[hits[p]]): faulty[p] for p in np.flatnonzero(differ & keep[hits])}
        observed = {int(chains[hits[p]]): faulty[p]
                    for p in np.flatnonzero(differ & (chains[hits] >= 0))}
        return changed, observed

    def reference(self, line, model):
        """Capture detection of a capture-only block by kyupy's propagation
        of the whole netlist on every pulse of the faulty machine."""
        machine = self.machine
        sim = machine.sim
        hold = self.universe.clock_cells.get(line)
        runs = [None]
        if hold is None and model not in (SA0, SA1):
            runs = [(index, mask) for index, mask in enumerate(self.excitation(line, model))
                    if mask is not None]
        detected = np.zeros_like(self.valid)
        for run in runs:
            # Before its capture cycle a transition fault has had no effect
            start = 0 if run is None else run[0]
            state = self.states[start].copy()
            for index in range(start, len(self.cycles)):
                domain = self.cycles[index][1]
                c = self.frames[index].copy()
                c[machine.q_loc, 0] = state
                fault_line, mask, fault_model = -1, self.valid, SA0
                if hold is None and run is None:
                    fault_line, fault_model = line, model
                elif hold is None and index == run[0]:
                    fault_line, mask, fault_model = line, run[1], SA0 if model == STR else SA1
                sim.c = c
                sim.ops = machine.full_ops
                sim.c_prop(fault_line=fault_line, fault_mask=mask, fault_model=fault_model)
                cells = machine.domain_cells[domain]
                if hold is not None:
                    cells = np.setdiff1d(cells, hold)
                state[cells] = c[machine.d_loc[cells], 0]
            differ = (state ^ self.final) & self.valid
            detected |= np.bitwise_or.reduce(differ[self.observed], axis=0)
        return detected
