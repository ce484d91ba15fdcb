#!/usr/bin/env python3
# ============================================================================
# stuckat.py  Stuck-at coverage of checkers, fence gate and compare
# ============================================================================

import argparse
import multiprocessing
import re
import sys
from pathlib import Path

import numba
import numpy as np
from kyupy import logic, logic_sim, verilog
from kyupy.circuit import Line
from kyupy.logic_sim import LogicSim2V
from kyupy.techlib import TechLib

# The simulator compiles its propagation kernel in every run, which takes
# about a minute of processor time. A copy compiled with caching replaces
# it, and the make target keeps the cache in the build folder.
c_prop_2v_cpu = numba.njit(cache=True)(logic_sim.c_prop_2v_cpu.py_func)
logic_sim.c_prop_2v_cpu = c_prop_2v_cpu

TARGET = 99.0
MISSED = 3

GATES = TechLib(r"""
$_BUF_   input(A)     output(Y) Y=BUF1(A)      ;
$_NOT_   input(A)     output(Y) Y=INV1(A)      ;
$_AND_   input(A,B)   output(Y) Y=AND2(A,B)    ;
$_NAND_  input(A,B)   output(Y) Y=NAND2(A,B)   ;
$_OR_    input(A,B)   output(Y) Y=OR2(A,B)     ;
$_NOR_   input(A,B)   output(Y) Y=NOR2(A,B)    ;
$_XOR_   input(A,B)   output(Y) Y=XOR2(A,B)    ;
$_XNOR_  input(A,B)   output(Y) Y=XNOR2(A,B)   ;
$_MUX_   input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_ input(D,C)   output(Q) Q=DFF(D,C)     ;
""")
PINS = {'DFF': 'DC', 'MUX21': 'ABS'}

# ----------------------------------------------------------------------------
# Test columns
# ----------------------------------------------------------------------------
PHASES = 4
ROOT_COLUMN = 0b1100


def split_column(parent):
    left = right = 0
    seen_zero = seen_one = 0
    for phase in range(PHASES):
        if not parent >> phase & 1:
            left |= seen_zero << phase
            right |= (1 - seen_zero) << phase
            seen_zero = 1
        else:
            left |= seen_one << phase
            right |= seen_one << phase
            seen_one = 1
    return left, right


def leaf_columns(leaves):
    sizes = [leaves]
    while sizes[-1] > 1:
        sizes.append((sizes[-1] + 1) // 2)
    upper = [ROOT_COLUMN]
    for children in reversed(sizes[:-1]):
        lower = []
        for child in range(0, children, 2):
            if child + 1 < children:
                lower += split_column(upper[child >> 1])
            else:
                lower.append(upper[child >> 1])
        upper = lower
    return upper


# ----------------------------------------------------------------------------
# Netlist access
# ----------------------------------------------------------------------------
class Netlist:
    def __init__(self, path):
        # The reader skips a cell type it does not know, so refuse one here.
        kinds = set(re.findall(r'^\s*\\(\$\w+)\s', path.read_text(), re.M))
        unknown = kinds - set(GATES.cells)
        if unknown:
            raise RuntimeError(f'{path}: cells of unknown type {sorted(unknown)}')
        self.circuit = verilog.load(path, tlib=GATES)
        self.circuit.resolve_tlib_cells(GATES)
        self.merge_aliases()
        self.simulators = {}
        self.index = {node.name: i for i, node in enumerate(self.circuit.s_nodes)}

        # Flip-flops go by the name of the net they drive
        self.registers = []
        for i, node in enumerate(self.circuit.s_nodes):
            if node.kind == 'DFF':
                self.registers.append(node.outs[0].reader.name)
                self.index[self.registers[-1]] = i

    def merge_aliases(self):
        # An assign statement reaches the reader as a fork feeding a fork.
        # Its readers move to the driving net, so that each net is one stem.
        for net in list(self.circuit.forks.values()):
            source = net.ins[0].driver if net.ins and net.ins[0] is not None else None
            if source is None or source.kind != '__fork__' or net.circuit is None:
                continue
            readers = [(line.reader, line.reader_pin) for line in net.outs if line is not None]
            for line in [*net.outs, net.ins[0]]:
                if line is not None:
                    line.remove()
            net.remove()
            for reader in readers:
                Line(self.circuit, source, reader)

    def frame(self, values, patterns):
        # Unpacked arrays of the RTL arrive with element 0 in the top bits.
        frame = np.full((len(self.circuit.s_nodes), patterns), logic.ZERO, dtype=np.uint8)
        for name, bits in values.items():
            frame[self.index[name]] = np.where(np.asarray(bits, dtype=bool), logic.ONE, logic.ZERO)
        return frame

    def simulator(self, patterns):
        if patterns not in self.simulators:
            sim = LogicSim2V(self.circuit, sims=patterns)
            sim.good = {}
            readers = {}
            for row, op in enumerate(sim.ops):
                for source in op[2:6]:
                    readers.setdefault(int(source), []).append(row)
            sim.readers = readers
            sim.writer = {int(op[1]): row for row, op in enumerate(sim.ops)}
            sim.cones = {}
            self.simulators[patterns] = sim
        return self.simulators[patterns]

    # Operations downstream of a faulty line or of changed flip-flop outputs,
    # in the simulator's order
    @staticmethod
    def cone_ops(sim, line, states):
        key = (line, states)
        if key not in sim.cones:
            rows = {sim.writer[line]} if line >= 0 else set()
            stack = list(rows) + [row for state in states for row in sim.readers.get(sim.ppi_offset + state, [])]
            while stack:
                row = stack.pop()
                rows.add(row)
                stack += [reader for reader in sim.readers.get(int(sim.ops[row, 1]), []) if reader not in rows]
            sim.cones[key] = np.ascontiguousarray(sim.ops[sorted(rows)])
            if len(sim.cones) > 8:
                sim.cones.pop(next(iter(sim.cones)))
        return sim.cones[key]

    def run(self, frames, outputs, line=-1, model=2, keep=False):
        sim = self.simulator(max(8, frames[0].shape[1]))
        rows = [self.index[name] for name in outputs]
        if line >= 0:
            return self.run_fault(sim, frames, rows, line, model)
        result = []
        good = []
        for step, frame in enumerate(frames):
            if step == 0:
                sim.s_assign[:, :frame.shape[1]] = frame
            else:
                sim.s_assign[sim.pi_s_locs, :frame.shape[1]] = frame[sim.pi_s_locs]
                sim.s_assign[sim.ppio_s_locs] = sim.s_result[sim.ppio_s_locs]
            sim.s_to_c()
            sim.c_prop()
            sim.c_to_s()
            if keep:
                good.append((sim.c.copy(), sim.s_result.copy()))
            result.append(sim.s_result[rows, :frame.shape[1]] == logic.ONE)
        # The fault-free state of every step is kept with its frames, so that
        # a faulty run only evaluates the cone of the fault.
        if keep:
            sim.good[tuple(id(frame) for frame in frames)] = (frames, good)
        return result

    # One step on a frame that differs from a base frame in a few inputs,
    # evaluated in the cone of those inputs from the base frame's state
    def run_changed(self, base, frame, outputs):
        sim = self.simulator(max(8, frame.shape[1]))
        key = (id(base),)
        if key not in sim.good:
            self.run([base], [], keep=True)
        good = sim.good[key][1][0][0]
        sim.c[...] = good
        sim.s_assign[:, :frame.shape[1]] = frame
        sim.s_to_c()
        changed = np.any(sim.c[sim.pippi_c_locs] != good[sim.pippi_c_locs], axis=(1, 2))
        states = tuple(int(state) for state in sim.pippi_s_locs[changed])
        c_prop_2v_cpu(self.cone_ops(sim, -1, states), sim.c_locs, sim.c, -1, sim._full_mask, 2)
        sim.c_to_s()
        return sim.s_result[[self.index[name] for name in outputs], :frame.shape[1]] == logic.ONE

    def run_fault(self, sim, frames, rows, line, model):
        key = tuple(id(frame) for frame in frames)
        if key not in sim.good:
            self.run(frames, [], keep=True)
        good = sim.good[key][1]
        result = []
        for step, frame in enumerate(frames):
            sim.c[...] = good[step][0]
            states = ()
            if step > 0:
                sim.s_assign[sim.pi_s_locs, :frame.shape[1]] = frame[sim.pi_s_locs]
                sim.s_assign[sim.ppio_s_locs] = sim.s_result[sim.ppio_s_locs]
                sim.s_to_c()
                changed = np.any(sim.c[sim.ppi_c_locs] != good[step][0][sim.ppi_c_locs], axis=(1, 2))
                states = tuple(int(state) for state in sim.ppio_s_locs[changed])
            c_prop_2v_cpu(self.cone_ops(sim, line, states), sim.c_locs, sim.c, line, sim._full_mask, model)
            sim.c_to_s()
            result.append(sim.s_result[rows, :frame.shape[1]] == logic.ONE)
        return result

    def fault_sites(self):
        # A net with one reader is one site, a net with several readers is its
        # stem and every branch. Lines the simulator never evaluates (clock
        # pins) are left out.
        simulated = set(int(line) for line in self.simulator(8).ops[:, 1])
        sites = []
        for net in self.circuit.forks.values():
            readers = [line for line in net.outs if line is not None]
            if not readers or not net.ins or net.ins[0] is None:
                continue
            sites.append((net.ins[0], net.name))
            if len(readers) > 1:
                for line in readers:
                    pins = PINS.get(line.reader.kind, 'ABCD')
                    sites.append((line, f'{net.name} > {line.reader.name}.{pins[line.reader_pin]}'))
        return [(line, name) for line, name in sites if line.index in simulated]


def port_bits(name, elements, width, values):
    bits = {}
    for element, words in enumerate(values):
        for bit in range(width):
            position = width * (elements - 1 - element) + bit
            bits[f'{name}[{position}]'] = [word >> bit & 1 for word in words]
    return bits


def pair(t, f):
    return t << 1 | f


# ----------------------------------------------------------------------------
# Self-test trace
# ----------------------------------------------------------------------------
# The simulator runs the units through one self-test from an open fence and
# prints, for every cycle, the comparator tree leaves of copy 0, the fence
# inputs with the expected gate state, and the fault unit inputs. These are
# the patterns of the measurement.
class Trace:
    def __init__(self, path):
        self.cmp, self.fence, self.fcu, self.regs, self.check, self.hold = [], [], [], [], [], []
        self.cmp3, self.vote = [], []
        passed = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            words = line.split()
            if not words:
                continue
            if words[0] == 'cmp' and len(words) == 5:
                self.cmp.append((int(words[2]), int(words[3]), words[4]))
            elif words[0] == 'fence' and len(words) > 4:
                fields = dict(word.split('=') for word in words[4:])
                self.fence.append((int(words[2]), int(words[3]), fields))
            elif words[0] == 'fcu' and len(words) == 6:
                self.fcu.append((int(words[2]), int(words[3]), int(words[4]), words[5]))
            elif words[0] == 'check' and len(words) == 5:
                self.check.append((int(words[2]), words[3], words[4]))
            elif words[0] == 'regs' and len(words) == 2 + len(REGS_FIELDS):
                self.regs.append(dict(zip(REGS_FIELDS, words[2:])))
            elif words[0] == 'hold' and len(words) == 2 + len(HOLD_FIELDS):
                self.hold.append(dict(zip(HOLD_FIELDS, words[2:])))
            elif words[0] == 'cmp3' and len(words) == 7:
                self.cmp3.append((int(words[2]), int(words[3]), words[4], words[5], words[6]))
            elif words[0] == 'vote' and len(words) == 2 + len(VOTE_FIELDS):
                self.vote.append(dict(zip(VOTE_FIELDS, words[2:])))
            elif line == 'trace: test passed':
                passed = True
            elif not line.startswith(('trace:', 'warning')):
                raise RuntimeError(f'{path}:{number}: line not understood: {line[:60]}')
        if not passed:
            raise RuntimeError(f'{path}: the fault-free self-test did not pass')
        if not (self.cmp and self.fence and self.fcu and self.regs and self.check and self.hold):
            raise RuntimeError(f'{path}: a unit is missing from the trace')
        if not len(self.regs) == len(self.hold) == len(self.fcu):
            raise RuntimeError(f'{path}: {len(self.regs)} register block cycles, {len(self.hold)} hold-off cycles, '
                               f'{len(self.fcu)} fault unit cycles')

    # The checks of the lines in a cycle reach the fail-stop copies in the
    # next cycle, where a raised hold-off drops them.
    def held(self, first, last):
        return np.array([cycle + 1 < len(self.hold) and self.hold[cycle + 1]['pair'] == '10'
                         for cycle in range(first, last)])


# Inputs of the select multiplexers, each as its bits from the top bit down
REGS_FIELDS = ('i_sweep', 'i_sweep_spread', 'i_sweep_select', 'i_sweep_inject', 'i_check_sweep', 'i_check_spread',
               'i_check_select', 'i_check_inject', 'select_r', 'check_inv_r', 'gate_r', 'gate_inv_r')
COPIES = ('select_r', 'check_inv_r', 'gate_r', 'gate_inv_r')

# Inputs of the repair hold-off, the hold pair as t then f
HOLD_FIELDS = ('pair', 'line_error', 'swept_r', 'stop_check_r', 'root_error_r')

# Verdict stage of copy 0 with three cores: the test's check, the words of
# both copies (copy 0 first, core 0 first, t then f), the stage's state and
# the core mask that the stage reads
VOTE_FIELDS = ('check', 'word', 'name_r', 'minor_r', 'no_major', 'mask')


def vector_bits(name, text):
    if len(text) == 1:
        return {name: int(text)}
    return {f'{name}[{len(text) - 1 - position}]': int(bit) for position, bit in enumerate(text)}


# ----------------------------------------------------------------------------
# Structures
# ----------------------------------------------------------------------------
# Each structure gives the self-test (detected) and a random mission-mode
# run (unsafe). A fault is unsafe when, in that run, the faulty observation
# point reports an error-free state where the fault-free one does not: a
# code root against a non-code root, or a gate that admits where it should
# block.
MISSION = 512
SEED = 20261220


def random_code(rng, count):
    t = rng.integers(0, 2, count)
    return t, 1 - t


class Structure:
    def __init__(self, netlist, title):
        self.netlist = netlist
        self.title = title
        self.good = None
        self.rng = np.random.default_rng(SEED)

    def regions(self, sites):
        return [self.title] * len(sites)

    def unsafe(self, line, model):
        if self.good is None:
            self.good = self.mission()
        return bool(np.any(self.mission(line, model) & ~self.good))


# ----------------------------------------------------------------------------
# Comparator tree
# ----------------------------------------------------------------------------
class Comparator(Structure):
    def __init__(self, netlist, trace):
        leaves = sum(1 for node in netlist.circuit.io_nodes if node.name.startswith('i_leaf[')) // 2
        super().__init__(netlist, f'comparator tree, {leaves} leaves')
        self.outputs = ['o_root[1]', 'o_root[0]']

        # Leaves held in a cycle reach the alarm register two cycles later,
        # where the test checks them.
        checked = {cycle for cycle, (_, _, fields) in enumerate(trace.fence) if fields['check'] == '1'}
        vectors = []
        for cycle, (busy, _, bits) in enumerate(trace.cmp):
            if busy and cycle + 2 in checked and bits not in vectors:
                vectors.append(bits)
        if len(bits) != 2 * leaves:
            raise RuntimeError(f'trace has {len(bits) // 2} comparator leaves, the netlist {leaves}')
        words = []
        for leaf in range(leaves):
            position = 2 * (leaves - 1 - leaf)
            words.append([int(vector[position:position + 2], 2) for vector in vectors])
        values = port_bits('i_leaf', leaves, 2, words)
        values['i_rst_n'] = [1] * len(vectors)
        self.test = netlist.frame(values, len(vectors))
        self.patterns = len(vectors)
        self.expect_code = None

        # Random equal vectors, half of them with one differing bit
        t, f = random_code(self.rng, (leaves, MISSION))
        for pattern in range(1, MISSION, 2):
            leaf = self.rng.integers(leaves)
            f[leaf, pattern] = t[leaf, pattern]
        values = port_bits('i_leaf', leaves, 2, pair(t, f).tolist())
        values['i_rst_n'] = [1] * MISSION
        self.random = netlist.frame(values, MISSION)

    # The tree register is clocked once with each pattern held.
    def root_code(self, frame, line=-1, model=2):
        root = self.netlist.run([frame, frame], self.outputs, line, model)[-1]
        return root[0] ^ root[1]

    def detected(self, line=-1, model=2):
        if self.expect_code is None:
            self.expect_code = self.root_code(self.test)
        return bool(np.any(self.root_code(self.test, line, model) != self.expect_code))

    def mission(self, line=-1, model=2):
        return self.root_code(self.random, line, model)


# ----------------------------------------------------------------------------
# 3-core comparator, majority and trees of copy 0
# ----------------------------------------------------------------------------
# The netlist starts at the input registers of copy 0. Each core's tree
# compares the core's vector with the majority of the three, and the verdict
# stage names every core whose root is non-code in every checked step, so a
# root whose code state differs from the fault-free one fails the test.
CORE_ROOTS = ('u_tree0.o_root', 'g_triple.g_core[1].u_core_tree0.o_root', 'g_triple.g_core[2].u_core_tree0.o_root')
CORE_INPUTS = ('copy0_a_r', 'copy0_b_r', 'g_triple.copy0_c_r')


class Comparator3(Structure):
    def __init__(self, netlist, trace):
        leaves = sum(1 for node in netlist.circuit.io_nodes if node.name.startswith('copy0_a_r['))
        super().__init__(netlist, f'3-core comparator, {leaves} leaves')
        self.outputs = [f'{root}[{bit}]' for root in CORE_ROOTS for bit in (1, 0)]
        missing = [name for name in self.outputs if name not in netlist.index]
        if missing:
            raise RuntimeError(f'3-core comparator netlist has no outputs {missing}')
        if not trace.cmp3 or not trace.vote:
            raise RuntimeError('trace: no 3-core comparator lines, the trace was run for two cores')

        # Registers loaded in a cycle reach the name and alarm registers two
        # cycles later, where the test checks them.
        checked = {cycle for cycle, (_, _, fields) in enumerate(trace.fence) if fields['check'] == '1'}
        vectors = []
        names = []
        for cycle, (busy, _, a, b, c) in enumerate(trace.cmp3):
            if busy and cycle + 2 in checked and (a, b, c) not in vectors:
                vectors.append((a, b, c))
                names.append(trace.vote[cycle + 2]['name_r'])
            if len(a) != leaves or len(b) != leaves or len(c) != leaves:
                raise RuntimeError(f'trace has {len(a)} comparator leaves, the netlist {leaves}')
        self.test = self.frame(vectors)
        self.patterns = len(vectors)
        self.expect_code = None
        noncode = ~self.root_code(self.test)
        traced = np.array([[name[2 - core] == '1' for name in names] for core in range(3)])
        if not np.array_equal(noncode, traced):
            raise RuntimeError('3-core comparator netlist disagrees with the traced names')

        # Random equal vectors, half of them with one bit of one core flipped
        a = self.rng.integers(0, 2, (MISSION, leaves))
        cores = [a.copy(), a.copy(), a.copy()]
        for pattern in range(1, MISSION, 2):
            cores[self.rng.integers(3)][pattern, self.rng.integers(leaves)] ^= 1
        self.random = self.frame([tuple(''.join(map(str, core[pattern])) for core in cores)
                                  for pattern in range(MISSION)])

    def frame(self, vectors):
        values = {'i_rst_n': [1] * len(vectors)}
        for core, name in enumerate(CORE_INPUTS):
            for vector in vectors:
                for bit, value in vector_bits(name, vector[core]).items():
                    values.setdefault(bit, []).append(value)
        return self.netlist.frame(values, len(vectors))

    # The tree registers are clocked once with each pattern held, and the
    # rows are the cores in order.
    def root_code(self, frame, line=-1, model=2):
        root = self.netlist.run([frame, frame], self.outputs, line, model)[-1]
        return root[0::2] ^ root[1::2]

    def detected(self, line=-1, model=2):
        if self.expect_code is None:
            self.expect_code = self.root_code(self.test)
        return bool(np.any(self.root_code(self.test, line, model) != self.expect_code))

    def mission(self, line=-1, model=2):
        return self.root_code(self.random, line, model)

    # The leaf inverters read the majority, so their fan-in cone is the
    # majority with the input registers. The rest is the three trees.
    def regions(self, sites):
        inverters = [node for node in self.netlist.circuit.nodes if node.kind == 'INV1']
        if not inverters:
            raise RuntimeError('no leaf inverters in the 3-core comparator netlist')
        majority = cone([node.ins[0] for node in inverters], forward=False)
        return ['majority and input registers' if line.index in majority else 'trees' for line, _ in sites]


# ----------------------------------------------------------------------------
# 3-core verdict stage of copy 0
# ----------------------------------------------------------------------------
# The stage reads the words of both copies and the core mask, and keeps the
# names and the minority it found. The test checks the alarm, which is the
# inverted no-majority flag registered, and the registered names and
# minority in every checked step, so the stage runs cycle by cycle through
# the test window from its traced state.
VOTE_STATE = ('name_r', 'minor_r')


class Verdict(Structure):
    def __init__(self, netlist, trace):
        super().__init__(netlist, '3-core verdict stage')
        stage = 'g_triple.g_verdict[0].'
        self.flag = [stage + 'no_major']
        self.state = [f'{stage}{name}[{bit}]' for name in VOTE_STATE for bit in (2, 1, 0)]
        registers = sorted(netlist.registers)
        if registers != sorted(self.state):
            raise RuntimeError(f'verdict stage registers {registers}, expected {sorted(self.state)}')

        # A register's name gives its next state, and its output port the
        # state itself, which carries the faults of the register outputs.
        ports = {node.name: index for index, node in enumerate(netlist.circuit.s_nodes) if node.kind == 'output'}
        for name in self.state:
            if name not in ports:
                raise RuntimeError(f'verdict stage netlist has no output {name}')
            netlist.index[f'port {name}'] = ports[name]
        self.outputs = self.flag + [f'port {name}' for name in self.state]
        words = sum(1 for node in netlist.circuit.io_nodes if node.name.startswith('g_triple.word['))
        masks = sum(1 for node in netlist.circuit.io_nodes if node.name.startswith('g_triple.vote_mask['))
        if not trace.vote:
            raise RuntimeError('trace: no verdict stage lines, the trace was run for two cores')
        if any(len(entry['word']) != words for entry in trace.vote):
            raise RuntimeError(f'trace words are not {words} bits wide as in the netlist')
        if masks != 6:
            raise RuntimeError(f'verdict stage netlist has {masks} core mask bits, expected 6')
        self.words, self.masks = words, masks

        # The test window and one cycle before it, for the alarm of its first
        # checked step
        busy = [cycle for cycle, (flag, _, _) in enumerate(trace.fence) if flag]
        first, last = max(busy[0] - 1, 0), busy[-1] + 1
        cycles = trace.vote[first:last + 1]
        state = {f'{stage}{name}[{2 - position}]': int(bit) for name in VOTE_STATE
                 for position, bit in enumerate(cycles[0][name])}
        self.test = [self.frame([entry['word']], [int(entry['mask'], 2)], state if step == 0 else None)
                     for step, entry in enumerate(cycles)]
        self.checked = [entry['check'] == '1' for entry in cycles]
        out = self.netlist.run(self.test, self.outputs)
        for step, entry in enumerate(cycles):
            traced = [int(entry['no_major'])] + [int(bit) for name in VOTE_STATE for bit in entry[name]]
            if [int(value[0]) for value in out[step]] != traced:
                raise RuntimeError(f'verdict stage netlist disagrees with the trace in cycle {first + step}')
        self.expect = out

        # Random words, a sticky mask, and names that the two copies share
        # but for a few disagreements
        patterns = MISSION // 8
        mask = np.where(self.rng.random(patterns) < 0.25, 1 << self.rng.integers(0, 3, patterns), 0)
        self.random = []
        for step in range(MISSION_CYCLES):
            t = self.rng.integers(0, 2, (3, patterns))
            named = self.rng.random((3, patterns)) < 0.08
            other = named ^ (self.rng.random((3, patterns)) < 0.02)
            texts = []
            for pattern in range(patterns):
                text = ''
                for names in (named, other):
                    for core in range(3):
                        bit = t[core, pattern]
                        text += f'{bit}{bit}' if names[core, pattern] else f'{bit}{1 - bit}'
                texts.append(text)
            state = {name: 0 for name in self.state} if step == 0 else None
            self.random.append(self.frame(texts, mask.tolist(), state))

    def frame(self, words, masks, state=None):
        values = {'i_rst_n': [1] * len(words)}
        for word in words:
            for bit, value in vector_bits('g_triple.word', word).items():
                values.setdefault(bit, []).append(value)
        for bit in range(self.masks):
            values[f'g_triple.vote_mask[{bit}]'] = [(mask << (self.masks // 2) >> bit) & 1 for mask in masks]
        if state:
            values.update({name: [bit] * len(words) for name, bit in state.items()})
        return self.netlist.frame(values, len(words))

    # The flag of one step is the alarm of the next, and the names and the
    # minority are checked in the step that shows them.
    def detected(self, line=-1, model=2):
        out = self.netlist.run(self.test, self.outputs, line, model)
        for step in range(1, len(self.test)):
            if self.checked[step] and (out[step - 1][0, 0] != self.expect[step - 1][0, 0] or
                                       np.any(out[step][1:, 0] != self.expect[step][1:, 0])):
                return True
        return False

    # A copy that reports no error where the fault-free one reports the
    # missing majority or names a minority core
    def mission(self, line=-1, model=2):
        out = np.array(self.netlist.run(self.random, self.outputs, line, model))
        return ~out[:, [0, 4, 5, 6]]


# ----------------------------------------------------------------------------
# TCM check-bit compare
# ----------------------------------------------------------------------------
# The pairs of the test reach the compare from behind the self-test selects,
# and the verdict of every one of them is checked. In mission mode the
# output must flag every differing pair.
class CheckCompare(Structure):
    def __init__(self, netlist, trace):
        super().__init__(netlist, 'TCM check-bit compare')
        self.outputs = ['o_differ']
        pairs = []
        for test, a, b in trace.check:
            if test and (a, b) not in pairs:
                pairs.append((a, b))
        if not pairs:
            raise RuntimeError('trace: the self-test drives no check-bit compare pair')
        width = sum(1 for node in netlist.circuit.io_nodes if node.name.startswith('compare_a['))
        if any(len(a) != width or len(b) != width for a, b in pairs):
            raise RuntimeError(f'trace pairs are not {width} bits wide as in the netlist')
        self.test = self.frame([a for a, _ in pairs], [b for _, b in pairs])
        self.expect = np.array([a != b for a, b in pairs])

        # Random equal pairs, half of them with one differing bit
        a = self.rng.integers(0, 2, (MISSION, width))
        b = a.copy()
        for pattern in range(1, MISSION, 2):
            b[pattern, self.rng.integers(width)] ^= 1
        self.random = self.frame([''.join(map(str, row)) for row in a], [''.join(map(str, row)) for row in b])

    def frame(self, a_words, b_words):
        values = {}
        for name, words in (('compare_a', a_words), ('compare_b', b_words)):
            for position in range(len(words[0])):
                values[f'{name}[{len(words[0]) - 1 - position}]'] = [int(word[position]) for word in words]
        return self.netlist.frame(values, len(a_words))

    def differ(self, frame, line=-1, model=2):
        return self.netlist.run([frame], self.outputs, line, model)[-1][0]

    def detected(self, line=-1, model=2):
        return bool(np.any(self.differ(self.test, line, model) != self.expect))

    def mission(self, line=-1, model=2):
        return ~self.differ(self.random, line, model)


# ----------------------------------------------------------------------------
# Fence gate
# ----------------------------------------------------------------------------
MISSION_CYCLES = 200


class Fence(Structure):
    def __init__(self, netlist, trace):
        super().__init__(netlist, 'fence gate and probe')
        self.outputs = ['o_gate_probe[1]', 'o_gate_probe[0]']
        opened = {}
        for name, bit in {'open0_r': 1, 'shut1_r': 0, 'failstop0_r': 0, 'running1_r': 1}.items():
            found = [register for register in netlist.registers if register.split('.')[-1] == name]
            if len(found) != 1:
                raise RuntimeError(f'fence register {name} found {len(found)} times in the netlist')
            opened[found[0]] = bit
        inputs = {node.name.split('[')[0] for node in netlist.circuit.io_nodes
                  if node.name.startswith('i_')}

        # Every cycle of the test window, with the registers carried over
        self.test = []
        self.gate = []
        self.expect = []
        for cycle, (busy, _, fields) in enumerate(trace.fence):
            if not busy:
                continue
            values = {'i_rst_n': [1]}
            for name in inputs - {'i_rst_n', 'i_clk'}:
                if name not in fields:
                    raise RuntimeError(f'fence input {name} is not in the trace')
                bits = fields[name]
                if len(bits) == 1:
                    values[name] = [int(bits)]
                elif name == 'i_alarm':
                    values.update(port_bits('i_alarm', 2, 2, [[int(bits[0:2], 2)], [int(bits[2:4], 2)]]))
                else:
                    values.update({f'{name}[{copy}]': [int(bits[copy])] for copy in range(2)})
            if not self.test:
                values.update({name: [bit] for name, bit in opened.items()})
            self.test.append(netlist.frame(values, 1))
            self.gate.append(fields['i_gate_test'] == '1')
            self.expect.append(fields['expect_open'] == '1')

        probe = self.netlist.run(self.test, self.outputs)
        for step, gate in enumerate(self.gate):
            if gate and any(bool(probe[step][copy, 0]) != self.expect[step] for copy in range(2)):
                raise RuntimeError(f'fence netlist disagrees with the test in step {step}')

        # Random alarms, reopen and sticky fail-stop, test valid always on. The
        # copies of each input agree, as they do without a second fault.
        patterns = MISSION // 8
        failstop = np.zeros(patterns, dtype=bool)
        self.random = []
        for cycle in range(MISSION_CYCLES):
            t, f = random_code(self.rng, patterns)
            f = np.where(self.rng.random(patterns) < 0.05, t, f)
            word = pair(t, f).tolist()
            reopen = self.rng.random(patterns) < 0.1
            failstop = failstop | (self.rng.random(patterns) < 0.002)
            values = port_bits('i_alarm', 2, 2, [word, word])
            values['i_recover'] = self.rng.random(patterns) < 0.02
            values['i_test_close'] = [0] * patterns
            values['i_test_failstop'] = [0] * patterns
            for copy in range(2):
                values[f'i_seq_reopen[{copy}]'] = reopen
                values[f'i_test_reopen[{copy}]'] = [0] * patterns
                values[f'i_stop[{copy}]'] = failstop
                values[f'i_test_stop[{copy}]'] = [0] * patterns
            values.update({'i_rst_n': [1] * patterns, 'i_gate_test': [1] * patterns})
            missing = inputs - {'i_rst_n', 'i_clk'} - {name.split('[')[0] for name in values}
            if missing:
                raise RuntimeError(f'fence inputs without a mission value: {sorted(missing)}')
            if cycle == 0:
                values.update({name: [bit] * patterns for name, bit in opened.items()})
            self.random.append(netlist.frame(values, patterns))

    # Either probe off its expected state in a gate step fails the test
    def detected(self, line=-1, model=2):
        probe = self.netlist.run(self.test, self.outputs, line, model)
        return any(gate and bool(np.any(probe[step][:, 0] != self.expect[step]))
                   for step, gate in enumerate(self.gate))

    # A transfer leaves only when both copies admit it, so blocking is the
    # safe side and one copy alone admitting is too.
    def mission(self, line=-1, model=2):
        probe = np.array(self.netlist.run(self.random, self.outputs, line, model))
        return probe[:, 0] & probe[:, 1]


# ----------------------------------------------------------------------------
# Fault unit reaction trees
# ----------------------------------------------------------------------------
class FaultUnit(Structure):
    def __init__(self, netlist, trace):
        sources = len(trace.fcu[0][3]) // 10
        trees = sum(1 for name in netlist.index if name.startswith('root[')) // 2
        super().__init__(netlist, f'fault unit, {trees} trees of {sources} leaves')
        self.outputs = [f'root[{bit}]' for bit in range(2 * trees)]
        self.checks = [f'column_error[{bit}]' for bit in range(trees)]
        if sorted(netlist.registers) != ['phase_r[0]', 'phase_r[1]']:
            raise RuntimeError(f'fault unit registers {netlist.registers}, expected the leaf phase only')

        # Per source and cycle: t, f, gate injection, configured injection,
        # select code and check code, source 63 first
        def fields(bits):
            words = [bits[10 * (sources - 1 - source):10 * (sources - source)] for source in range(sources)]
            return ([int(word[0:2], 2) for word in words], [int(word[2]) for word in words],
                    [int(word[4:7], 2) for word in words], [int(word[7:10], 2) for word in words])

        def frame(src, inject, select, check, phase):
            patterns = len(phase)
            values = port_bits('i_src', sources, 2, src)
            values.update(port_bits('i_select', sources, 3, select))
            values.update(port_bits('i_select_check', sources, 3, check))
            values.update({f'i_gate_inject[{source}]': inject[source] for source in range(sources)})
            values['i_rst_n'] = [1] * patterns
            for bit in range(2):
                values[f'phase_r[{bit}]'] = [value >> bit & 1 for value in phase]
            missing = {node.name for node in netlist.circuit.io_nodes if node.name.startswith('i_')} - set(values) - {'i_clk'}
            if missing:
                raise RuntimeError(f'fault unit inputs not in the trace: {sorted(missing)[:4]}')
            return netlist.frame(values, patterns)

        # The sweep and four mission cycles after it
        busy = [cycle for cycle, entry in enumerate(trace.fcu) if entry[0]]
        if not busy or busy[-1] + 5 > len(trace.fcu):
            raise RuntimeError('the trace does not hold a whole sweep')
        sweep = [(phase, fields(bits)) for _, _, phase, bits in trace.fcu[busy[0]:busy[-1] + 5]]
        src, inject, select, check = ([[cycle[1][index][source] for cycle in sweep] for source in range(sources)]
                                      for index in range(4))
        self.frame = frame
        self.window = (busy[0], busy[-1] + 5)
        self.checked = ~trace.held(*self.window)
        if self.checked.all():
            raise RuntimeError('the trace holds no cycle with the repair hold-off raised')
        self.sources = sources
        self.test_src, self.test_phase = src, [cycle[0] for cycle in sweep]
        self.test = frame(src, inject, select, check, self.test_phase)
        self.expect = None
        reactions = [code[-1] for code in select]
        self.reactions = reactions

        # Random code words, half the patterns with one failing or injected source
        t, f = random_code(self.rng, (sources, MISSION))
        inject = np.zeros((sources, MISSION), dtype=int)
        for pattern in range(1, MISSION, 2):
            source = self.rng.integers(sources)
            if self.rng.random() < 0.5:
                f[source, pattern] = t[source, pattern]
            else:
                inject[source, pattern] = 1
        config = [[code] * MISSION for code in reactions]
        self.random_src, self.random_inject = pair(t, f).tolist(), inject.tolist()
        self.random_phase = self.rng.integers(0, PHASES, MISSION)
        self.random = frame(self.random_src, self.random_inject, config, config, self.random_phase)

    def root_code(self, frame, line=-1, model=2):
        root = self.netlist.run([frame], self.outputs, line, model)[0]
        return root[0::2] ^ root[1::2]

    # Root code states and column checks of one step
    def observe(self, frame, line=-1, model=2, base=None):
        if base is None:
            out = self.netlist.run([frame], self.outputs + self.checks, line, model)[0]
        else:
            out = self.netlist.run_changed(base, frame, self.outputs + self.checks)
        roots = len(self.outputs)
        return out[0:roots:2] ^ out[1:roots:2], out[roots:]

    # A root whose code state differs from its flags, or a root off its
    # expected column. The flags come from outside the netlist, so they are
    # the fault-free root states.
    def detected(self, line=-1, model=2):
        if self.expect is None:
            self.expect = self.root_code(self.test)
        code, check = self.observe(self.test, line, model)
        differ = np.any(code != self.expect, axis=0) | np.any(check, axis=0)
        return bool(np.any(differ & self.checked))

    def mission(self, line=-1, model=2):
        return self.root_code(self.random, line, model)

    # The gates that feed the trees split the netlist: the trees and the
    # column compare lie after them, the two reaction decodes before the
    # select and idle nets. The rest is leaf phase, injection and parity.
    def regions(self, sites):
        entries = [node for node in self.netlist.circuit.nodes
                   if node.kind in ('MUX21', 'XNOR2') and node.outs[0].reader.name.startswith('g_tree[')]
        trees = cone([node.outs[0] for node in entries], forward=True)
        masks = [net for net in self.netlist.circuit.forks.values()
                 if re.fullmatch(r'(react_mask|idle_mask)\[\d+\]|g_select\[\d+\]\.g_react\[\d+\]\.(select|idle)',
                                 net.name)]
        if not masks:
            raise RuntimeError('no select or idle nets in the fault unit netlist')
        decode = cone([net.ins[0] for net in masks], forward=False)
        decode |= {line.index for net in masks for line in net.outs if line is not None}
        names = []
        for line, _ in sites:
            if line.index in trees:
                names.append('reaction trees')
            elif line.index in decode:
                names.append('reaction select')
            else:
                names.append('leaf phase, injection and parity')
        return names


# ----------------------------------------------------------------------------
# Register block select multiplexers
# ----------------------------------------------------------------------------
# The multiplexers feed the fault unit's select, check, gate injection and
# gate check inputs. Their outputs under a fault drive the fault-free fault
# unit netlist. The design computes the expected root states from its select
# and gate check inputs, so here they are computed from the faulty outputs
# as well. A fault is detected when a tree root differs from them or a
# column check fails.
class SelectPaths(Structure):
    def __init__(self, netlist, unit, trace):
        super().__init__(netlist, 'register block select multiplexers')
        self.unit = unit
        sources = unit.sources
        self.names = {
            'select': [[f'o_select[{3 * (sources - 1 - source) + bit}]' for bit in range(3)] for source in range(sources)],
            'check': [[f'o_select_check[{3 * (sources - 1 - source) + bit}]' for bit in range(3)]
                      for source in range(sources)],
            'inject': [f'o_gate_inject[{source}]' for source in range(sources)],
            'gate_check': [f'o_gate_check[{source}]' for source in range(sources)],
        }
        self.outputs = ([name for source in self.names['select'] for name in source] +
                        [name for source in self.names['check'] for name in source] + self.names['inject'] +
                        self.names['gate_check'])
        inputs = {node.name for node in netlist.circuit.io_nodes if node.name.startswith(('i_', *COPIES))}
        missing = [name for name in COPIES if not any(node.startswith(name + '[') for node in inputs)]
        if missing:
            raise RuntimeError(f'select netlist has no inputs for the copies {missing}')

        def frame(cycles):
            values = {}
            for entry in cycles:
                bits = {}
                for name in REGS_FIELDS:
                    bits.update(vector_bits(name, entry[name]))
                for name in inputs:
                    values.setdefault(name, []).append(bits[name])
            return netlist.frame(values, len(cycles))

        first, last = unit.window
        self.test = frame(trace.regs[first:last])
        good, flags = self.unit_frame(self.test, unit.test_src, unit.test_phase)
        if unit.root_code(good).tolist() != unit.root_code(unit.test).tolist():
            raise RuntimeError('select netlist outputs disagree with the traced fault unit inputs')
        traced = unit.root_code(unit.test)
        if np.any((flags != traced)[:, unit.checked]):
            raise RuntimeError('expected root states from the select outputs disagree with the traced roots')

        # Fault unit inputs that the select outputs drive, in output order
        self.unit_rows = []
        for name in self.outputs[:-sources]:
            target = name.replace('o_', 'i_', 1)
            if target not in unit.netlist.index:
                raise RuntimeError(f'fault unit netlist has no input {target}')
            self.unit_rows.append(unit.netlist.index[target])
        self.bases = {}

        # Mission mode: the sweep off and the configuration of the trace
        quiet = dict(trace.regs[unit.window[0] - 1 if unit.window[0] > 0 else -1])
        quiet.update(i_sweep='0', i_sweep_spread='0', i_check_sweep='0', i_check_spread='0')
        self.random = frame([quiet] * MISSION)

    # The fault unit frame, and the code state of each root that the flags of
    # the design expect, in the row order of root_code (last tree first)
    def unit_frame(self, frame, src, phase, line=-1, model=2):
        out = self.netlist.run([frame], self.outputs, line, model)[0]
        row = {name: out[index] for index, name in enumerate(self.outputs)}
        patterns = out.shape[1]

        def codes(names):
            return [sum((row[name].astype(int) << bit) for bit, name in enumerate(source)).tolist() for source in names]

        frame = self.unit.frame(src, [row[name].astype(int).tolist() for name in self.names['inject']],
                                codes(self.names['select']), codes(self.names['check']), phase[:patterns])
        return frame, self.expect(out, src)

    def expect(self, out, src):
        sources = self.unit.sources
        trees = len(self.unit.outputs) // 2
        pairs = np.array([pattern[:out.shape[1]] for pattern in src])
        flag = ((pairs >> 1) == (pairs & 1)) | out[-sources:]
        bits = out[:3 * sources].reshape(sources, 3, -1)
        tree = np.where(bits[:, 2], 4, bits[:, 0] + 2 * bits[:, 1])
        noncode = np.array([np.any(flag & (tree == react), axis=0) for react in reversed(range(trees))])
        return ~noncode

    # Under a fault only the fault unit inputs that the faulty outputs change
    # are replaced in the fault-free frame, and only their cone is evaluated.
    # Outputs equal to the fault-free ones cannot differ at the roots.
    def faulty(self, frame, src, phase, line, model):
        if id(frame) not in self.bases:
            good, _ = self.unit_frame(frame, src, phase)
            self.bases[id(frame)] = (good, self.netlist.run([frame], self.outputs)[0])
        base, good_out = self.bases[id(frame)]
        out = self.netlist.run([frame], self.outputs, line, model)[0]
        if np.array_equal(out, good_out):
            return None, None, None
        changed = base.copy()
        changed[self.unit_rows] = np.where(out[:len(self.unit_rows)], logic.ONE, logic.ZERO)
        code, check = self.unit.observe(changed, base=base)
        return code, check, self.expect(out, src)

    def detected(self, line=-1, model=2):
        unit = self.unit
        if line < 0:
            frame, expect = self.unit_frame(self.test, unit.test_src, unit.test_phase)
            code, check = unit.observe(frame)
        else:
            code, check, expect = self.faulty(self.test, unit.test_src, unit.test_phase, line, model)
            if code is None:
                return False
        differ = np.any(code != expect, axis=0) | np.any(check, axis=0)
        return bool(np.any(differ & unit.checked))

    def mission(self, line=-1, model=2):
        unit = self.unit
        if line < 0:
            frame, _ = self.unit_frame(self.random, unit.random_src, unit.random_phase)
            return unit.root_code(frame)
        code, _, _ = self.faulty(self.random, unit.random_src, unit.random_phase, line, model)
        return self.good if code is None else code


# ----------------------------------------------------------------------------
# Fault unit repair hold-off
# ----------------------------------------------------------------------------
# The hold pair from the register block, the joined line checks of the
# detection stage and the inputs of the fail-stop root select. Both outputs
# set a fail-stop copy, so either one raised in any cycle of the sweep window
# is a detection. In the cycle after the sweep's hold-off test the line
# checks carry the difference that the test made, which the hold must drop.
class HoldOff(Structure):
    def __init__(self, netlist, unit, trace):
        super().__init__(netlist, 'fault unit repair hold-off')
        self.outputs = ['checker_fault', 'stop_root']
        inputs = {node.name for node in netlist.circuit.io_nodes if node.name.startswith(('i_', *HOLD_FIELDS[1:]))}
        trees = sum(1 for name in inputs if name.startswith('root_error_r['))

        def frame(cycles):
            values = {}
            for entry in cycles:
                bits = {'i_repair_hold[1]': int(entry['pair'][0]), 'i_repair_hold[0]': int(entry['pair'][1]),
                        'i_rst_n': 1}
                for name in HOLD_FIELDS[1:]:
                    bits.update(vector_bits(name, entry[name]))
                for name in inputs - {'i_rst_n', 'i_clk'}:
                    if name not in bits:
                        raise RuntimeError(f'hold-off input {name} is not in the trace')
                    values.setdefault(name, []).append(bits[name])
            return netlist.frame(values, len(cycles))

        first, last = unit.window
        self.test = frame(trace.hold[first:last + 1])
        if self.raised(self.test).any():
            raise RuntimeError('the hold-off netlist gives fail-stop on the fault-free trace')

        # Random line checks, roots and flags, with the hold raised in a tenth
        # of the patterns
        rng = self.rng
        cycles = []
        for _ in range(MISSION):
            hold = rng.random() < 0.1
            cycles.append({'pair': '10' if hold else '01', 'line_error': str(int(rng.random() < 0.3)),
                           'swept_r': str(int(rng.random() < 0.05)), 'stop_check_r': str(int(rng.random() < 0.2)),
                           'root_error_r': ''.join(str(int(rng.random() < 0.2)) for _ in range(trees))})
        self.random = frame(cycles)

    def raised(self, frame, line=-1, model=2):
        out = self.netlist.run([frame], self.outputs, line, model)[0]
        return out[0] | out[1]

    def detected(self, line=-1, model=2):
        return bool(np.any(self.raised(self.test, line, model)))

    def mission(self, line=-1, model=2):
        return ~self.raised(self.random, line, model)


def cone(lines, forward):
    seen = set()
    stack = list(lines)
    while stack:
        line = stack.pop()
        if line.index in seen:
            continue
        seen.add(line.index)
        node = line.reader if forward else line.driver
        stack += [next_line for next_line in (node.outs if forward else node.ins) if next_line is not None]
    return seen


# ----------------------------------------------------------------------------
# Fault simulation
# ----------------------------------------------------------------------------
# Workers are forked after the structure and its fault-free runs are built,
# so each inherits them and simulates its own share of the fault sites.
CURRENT = {}


def measure_share(share):
    structure, sites, regions = CURRENT['structure'], CURRENT['sites'], CURRENT['regions']
    rows = {}
    missed = []
    for index in share:
        (line, name), region = sites[index], regions[index]
        row = rows.setdefault(region, [0, 0, 0, 0])
        for model in (0, 1):
            row[0] += 1
            if structure.detected(line.index, model):
                row[1] += 1
            elif structure.unsafe(line.index, model):
                row[3] += 1
                missed.append((index, f'{region}: {name} s-a-{model} unsafe'))
            else:
                row[2] += 1
                missed.append((index, f'{region}: {name} s-a-{model} safe'))
    return rows, missed


def measure(structure, jobs):
    if structure.detected():
        raise RuntimeError(f'{structure.title}: the fault-free netlist fails its own test')
    structure.good = structure.mission()
    sites = structure.netlist.fault_sites()
    CURRENT.update(structure=structure, sites=sites, regions=structure.regions(sites))
    shares = [list(range(first, len(sites), jobs * 8)) for first in range(jobs * 8)]
    if jobs > 1:
        with multiprocessing.get_context('fork').Pool(jobs) as pool:
            results = pool.map(measure_share, shares)
    else:
        results = [measure_share(share) for share in shares]
    rows = {}
    missed = []
    for part_rows, part_missed in results:
        for region, row in part_rows.items():
            total = rows.setdefault(region, [0, 0, 0, 0])
            for column in range(4):
                total[column] += row[column]
        missed += part_missed
    return rows, [text for _, text in sorted(missed)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlists', type=Path, required=True)
    parser.add_argument('--trace', type=Path, required=True)
    parser.add_argument('--out', type=Path, required=True)
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('--cores', type=int, choices=(2, 3), default=2)
    args = parser.parse_args()
    trace = Trace(args.trace)

    units = {}

    def fault_unit():
        units['fcu'] = FaultUnit(Netlist(args.netlists / 'fcu.v'), trace)
        return units['fcu']

    structures = [
        lambda: Comparator(Netlist(args.netlists / 'cmp.v'), trace),
        lambda: Fence(Netlist(args.netlists / 'fence.v'), trace),
        fault_unit,
        lambda: SelectPaths(Netlist(args.netlists / 'select.v'), units['fcu'], trace),
        lambda: HoldOff(Netlist(args.netlists / 'hold.v'), units['fcu'], trace),
        lambda: CheckCompare(Netlist(args.netlists / 'check.v'), trace),
    ]

    # The fault unit, the select paths, the hold-off and the check-bit compare
    # do not change with the core count and are measured with two cores.
    if args.cores == 3:
        structures = [
            lambda: Comparator3(Netlist(args.netlists / 'cmp3.v'), trace),
            lambda: Verdict(Netlist(args.netlists / 'verdict.v'), trace),
            lambda: Fence(Netlist(args.netlists / 'fence.v'), trace),
        ]

    table = []
    report = []
    for build in structures:
        structure = build()
        rows, missed = measure(structure, max(1, args.jobs))
        table += [(structure.title if region == structure.title else f'{structure.title}, {region}', *row)
                  for region, row in rows.items()]
        report.append(f'# {structure.title}: {len(missed)} undetected')
        report += missed

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / 'undetected.txt').write_text('\n'.join(report) + '\n')
    for line in report:
        print(line)

    print()
    print(f'{"structure":<56} {"faults":>7} {"detected":>9} {"coverage":>9} {"safe":>6} {"unsafe":>7}')
    for title, total, found, safe, unsafe in table:
        print(f'{title:<56} {total:>7} {found:>9} {100 * found / total:>8.2f}% {safe:>6} {unsafe:>7}')
    total, found, safe, unsafe = (sum(row[column] for row in table) for column in range(1, 5))
    coverage = 100 * found / total
    print(f'{"all":<56} {total:>7} {found:>9} {coverage:>8.2f}% {safe:>6} {unsafe:>7}')
    verdict = 'met' if coverage >= TARGET else 'NOT met'
    print(f'stuckat: {coverage:.2f}% detected against a target of {TARGET:.0f}%, target {verdict}')
    print(f'stuckat: undetected faults listed in {args.out / "undetected.txt"}')
    # A missed target has its own exit code, so that the make target can tell
    # it from a measurement that did not run.
    return 0 if coverage >= TARGET else MISSED


if __name__ == '__main__':
    sys.exit(main())
