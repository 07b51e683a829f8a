# ============================================================================
# faultcov_sim.py : Launch-on-capture frames and fault injection with kyupy
# ============================================================================

import numpy as np

from kyupy.logic_sim import LogicSim

from faultcov_netlist import NUM_DOMAINS, SA0, SA1, STR, FlowError, cone_ops, table_uses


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
    """Serial faults and bit-parallel patterns on the frames of one block.

    kyupy's c_prop injects the fault. Each pulse propagates only the ops of
    the pulsed domain that the fault site or a differing cell reaches, and a
    fault is detected when an observed cell differs after the program.
    """

    def __init__(self, universe, observed):
        self.universe = universe
        self.machine = universe.machine
        self.observed = observed
        self.stamp = np.zeros(len(self.machine.full_ops), dtype=np.int32)
        self.scratch = np.zeros(len(self.machine.full_ops), dtype=np.int32)
        self.tag = 0
        self.frames = None

    def load_block(self, state, valid, scan_in):
        self.valid = valid
        self.final, self.frames = self.machine.run(state, keep_frames=True, scan_in=scan_in)

    def transitions(self, line, model):
        """Capture frame and excited patterns of every launch and capture
        pair of consecutive pulses of one slot."""
        pairs = []
        loc = self.machine.sim.c_locs[line]
        pulses = self.machine.pulses
        for launch in range(len(pulses) - 1):
            capture = launch + 1
            if pulses[capture][1] != pulses[launch][1]:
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
        hold = self.universe.clock_cells.get(line)
        if hold is not None:
            return self._run(line, model, None, hold=hold)
        if model in (SA0, SA1):
            return self._run(line, model, None)
        detected = np.zeros_like(self.valid)
        for pair in self.transitions(line, model):
            detected |= self._run(line, model, pair)
            if detected.any():
                break
        return detected

    def reference(self, line, model):
        """The same detection by kyupy's propagation of the whole netlist on
        every pulse of the faulty machine."""
        machine = self.machine
        sim = machine.sim
        hold = self.universe.clock_cells.get(line)
        runs = [None] if hold is not None or model in (SA0, SA1) else self.transitions(line, model)
        detected = np.zeros_like(self.valid)
        for run in runs:
            # Before its capture frame a transition fault has had no effect
            start = 0 if run is None else run[0]
            state = self.frames[start][machine.q_loc, 0].copy()
            for frame_index in range(start, len(machine.pulses)):
                domain = machine.pulses[frame_index][0]
                c = self.frames[frame_index].copy()
                c[machine.q_loc, 0] = state
                fault_line, mask, fault_model = -1, self.valid, SA0
                if hold is None and run is None:
                    fault_line, fault_model = line, model
                elif hold is None and frame_index == run[0]:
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

    def _run(self, line, model, transition, hold=None):
        machine = self.machine
        universe = self.universe
        sim = machine.sim
        c_locs = sim.c_locs
        cell_domain = machine.fixture.cell_domain
        fault_op = universe.op_of_line[line] if hold is None else -1
        fault_loc = c_locs[line]
        detected = np.zeros_like(self.valid)
        diff = {}
        first = 0 if transition is None else transition[0]
        for frame_index in range(first, len(machine.pulses)):
            domain, _, last = machine.pulses[frame_index]
            frame = self.frames[frame_index]
            if transition is None:
                active = hold is None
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
                new_diff = self._propagate(frame, domain, diff, line if active else -1,
                                           fault_op if active else -1, mask, fault_model)
            if hold is not None:
                # Held cells keep their faulty state instead of their good next state
                for cell in hold[cell_domain[hold] == domain]:
                    held = frame[machine.q_loc[cell], 0] ^ diff.get(int(cell), 0)
                    change = (held ^ frame[machine.d_loc[cell], 0]) & self.valid
                    new_diff.pop(int(cell), None)
                    if change.any():
                        new_diff[int(cell)] = change
            diff = {cell: bits for cell, bits in diff.items() if cell_domain[cell] != domain}
            diff.update(new_diff)
            if last:
                for cell, bits in diff.items():
                    if cell_domain[cell] == domain and self.observed[cell]:
                        detected |= bits
                if detected.any():
                    return detected
        return detected

    def _propagate(self, frame, domain, diff, fault_line, fault_op, mask, fault_model):
        """Cells of the domain whose next state differs, by kyupy's
        propagation of the reached ops with the fault injected."""
        machine = self.machine
        universe = self.universe
        sim = machine.sim
        self.tag += 1
        starts = universe.q_gen[list(diff)] if diff else np.zeros(0, dtype=np.int32)
        ops = cone_ops(fault_op, starts, universe.readers_ptr, universe.readers_idx,
                       universe.op_out, universe.domain_ops[domain], self.stamp, self.tag,
                       self.scratch)
        if len(ops) == 0:
            return {}
        out_locs = sim.c_locs[universe.op_out[ops]]
        q_locs = machine.q_loc[np.array(list(diff), dtype=np.int64)]
        saved_out = frame[out_locs].copy()
        saved_q = frame[q_locs].copy()
        for cell, bits in diff.items():
            frame[machine.q_loc[cell], 0] ^= bits
        sim.c = frame
        sim.ops = machine.full_ops[ops]
        sim.c_prop(fault_line=fault_line, fault_mask=mask, fault_model=fault_model)
        reached = universe.cell_of_d_op[ops]
        reached = reached[reached >= 0]
        reached = reached[machine.fixture.cell_domain[reached] == domain]
        faulty = frame[machine.d_loc[reached], 0].copy()
        frame[out_locs] = saved_out
        frame[q_locs] = saved_q
        change = (faulty ^ frame[machine.d_loc[reached], 0]) & self.valid
        return {int(reached[p]): change[p] for p in np.flatnonzero(change.any(axis=1))}
