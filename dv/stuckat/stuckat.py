#!/usr/bin/env python3
# ============================================================================
# stuckat.py  Stuck-at coverage of checker trees and fence gate
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

import numpy as np
from kyupy import logic, verilog
from kyupy.circuit import Line
from kyupy.logic_sim import LogicSim2V
from kyupy.techlib import TechLib

TARGET = 99.0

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
            for pattern, bit in enumerate(bits):
                frame[self.index[name], pattern] = logic.ONE if bit else logic.ZERO
        return frame

    def simulator(self, patterns):
        if patterns not in self.simulators:
            self.simulators[patterns] = LogicSim2V(self.circuit, sims=patterns)
        return self.simulators[patterns]

    def run(self, frames, outputs, line=-1, model=2):
        sim = self.simulator(max(8, frames[0].shape[1]))
        result = []
        for step, frame in enumerate(frames):
            if step == 0:
                sim.s_assign[:, :frame.shape[1]] = frame
            else:
                sim.s_assign[sim.pi_s_locs, :frame.shape[1]] = frame[sim.pi_s_locs]
                sim.s_assign[sim.ppio_s_locs] = sim.s_result[sim.ppio_s_locs]
            sim.s_to_c()
            sim.c_prop(fault_line=line, fault_model=model)
            sim.c_to_s()
            result.append(sim.s_result[[self.index[name] for name in outputs], :frame.shape[1]] == logic.ONE)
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
    def __init__(self, netlist):
        leaves = sum(1 for node in netlist.circuit.io_nodes if node.name.startswith('i_leaf[')) // 2
        super().__init__(netlist, f'comparator tree, {leaves} leaves')
        self.outputs = ['o_root[1]', 'o_root[0]']

        # Four equal pattern pairs, then the complements a = 0 and a = 1
        words = []
        for column in leaf_columns(leaves):
            code = [column >> phase & 1 for phase in range(PHASES)]
            words.append([pair(c, 1 - c) for c in code] + [pair(0, 0), pair(1, 1)])
        values = port_bits('i_leaf', leaves, 2, words)
        values['i_rst_n'] = [1] * 6
        self.test = netlist.frame(values, 6)
        self.expect_code = np.array([True] * PHASES + [False] * 2)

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
        return bool(np.any(self.root_code(self.test, line, model) != self.expect_code))

    def mission(self, line=-1, model=2):
        return self.root_code(self.random, line, model)


# ----------------------------------------------------------------------------
# Fence gate
# ----------------------------------------------------------------------------
GATE_STEPS = range(7, 10)
MISSION_CYCLES = 200


class Fence(Structure):
    def __init__(self, netlist):
        super().__init__(netlist, 'fence gate and probe')
        self.outputs = ['o_gate_probe[1]', 'o_gate_probe[0]']
        opened = {'open0_r': 1, 'shut1_r': 0, 'failstop0_r': 0, 'running1_r': 1}

        # Alarm words per self-test step as the alarm registers show them
        alarm = [pair(1, 0)] * 3 + [pair(0, 1), pair(0, 1), pair(1, 0), pair(1, 0)]
        alarm += [pair(0, 0), pair(1, 1), pair(1, 0)]
        self.test = []
        for step, word in enumerate(alarm):
            values = port_bits('i_alarm', 2, 2, [[word], [word]])
            values.update({'i_rst_n': [1], 'i_gate_test': [step in GATE_STEPS]})
            if step == 0:
                values.update({name: [bit] for name, bit in opened.items()})
            self.test.append(netlist.frame(values, 1))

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
            if 'i_close' in netlist.index:
                values['i_close'] = self.rng.random(patterns) < 0.02
            for copy in range(2):
                values[f'i_reopen[{copy}]'] = reopen
                values[f'i_failstop[{copy}]'] = failstop
            values.update({'i_rst_n': [1] * patterns, 'i_gate_test': [1] * patterns})
            if cycle == 0:
                values.update({name: [bit] * patterns for name, bit in opened.items()})
            self.random.append(netlist.frame(values, patterns))

    def detected(self, line=-1, model=2):
        probe = self.netlist.run(self.test, self.outputs, line, model)
        return any(bool(probe[step].any()) for step in GATE_STEPS)

    # A transfer leaves only when both copies admit it, so blocking is the
    # safe side and one copy alone admitting is too.
    def mission(self, line=-1, model=2):
        probe = np.array(self.netlist.run(self.random, self.outputs, line, model))
        return probe[:, 0] & probe[:, 1]


# ----------------------------------------------------------------------------
# Fault unit reaction trees
# ----------------------------------------------------------------------------
REACT_CODES = {'R_LOG': 0, 'R_IRQ': 1, 'R_NMI': 2, 'R_REC': 3, 'R_STOP': 4}


def reset_reactions(rtl):
    # Register reset values, sources listed from 63 down to 0
    constants = dict(re.findall(r'localparam int (\w+) = (\d+);', (rtl / 'hwd_pkg.sv').read_text()))
    text = (rtl / 'hwd_regs_pkg.sv').read_text()
    body = re.search(r"REACT_RESET = react_table_t'\(\{(.*?)\}\);", text, re.S).group(1)
    table = []
    for count, code in re.findall(r'(?:\{(\w+)\{)?(R_[A-Z]+)', re.sub(r'//.*', '', body)):
        table += [REACT_CODES[code]] * int(constants.get(count, count or 1))
    return table[::-1]


class FaultUnit(Structure):
    def __init__(self, netlist, rtl):
        reactions = reset_reactions(rtl)
        sources = len(reactions)
        trees = sum(1 for name in netlist.index if name.startswith('root[')) // 2
        super().__init__(netlist, f'fault unit, {trees} trees of {sources} leaves')
        self.outputs = [f'root[{bit}]' for bit in range(2 * trees)]
        self.checks = [f'column_error[{bit}]' for bit in range(trees)]

        # Phase register as pseudo input through all four values
        def frame(src, inject, phase):
            patterns = len(phase)
            values = port_bits('i_src', sources, 2, src)
            values.update(port_bits('i_react', sources, 3, [[code] * patterns for code in reactions]))
            values.update({f'i_inject[{source}]': inject[source] for source in range(sources)})
            values['i_rst_n'] = [1] * patterns
            for bit, name in enumerate(sorted(netlist.registers)):
                values[name] = [value >> bit & 1 for value in phase]
            return netlist.frame(values, patterns)

        healthy = [[pair(1, 0)] * PHASES] * sources
        self.test = frame(healthy, [[0] * PHASES] * sources, list(range(PHASES)))

        # Random code words, half the patterns with one failing or injected source
        t, f = random_code(self.rng, (sources, MISSION))
        inject = np.zeros((sources, MISSION), dtype=int)
        for pattern in range(1, MISSION, 2):
            source = self.rng.integers(sources)
            if self.rng.random() < 0.5:
                f[source, pattern] = t[source, pattern]
            else:
                inject[source, pattern] = 1
        self.random = frame(pair(t, f).tolist(), inject.tolist(), self.rng.integers(0, PHASES, MISSION))

    def root_code(self, frame, line=-1, model=2):
        root = self.netlist.run([frame], self.outputs, line, model)[0]
        return root[0::2] ^ root[1::2]

    # A non-code root or a root off its expected column
    def detected(self, line=-1, model=2):
        check = self.netlist.run([self.test], self.checks, line, model)[0]
        return bool(np.any(~self.root_code(self.test, line, model)) or np.any(check))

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
                 if net.name.startswith(('react_mask[', 'idle_mask['))]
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
def measure(structure):
    if structure.detected():
        raise RuntimeError(f'{structure.title}: the fault-free netlist fails its own test')
    sites = structure.netlist.fault_sites()
    rows = {}
    missed = []
    for (line, name), region in zip(sites, structure.regions(sites)):
        row = rows.setdefault(region, [0, 0, 0, 0])
        for model in (0, 1):
            row[0] += 1
            if structure.detected(line.index, model):
                row[1] += 1
            elif structure.unsafe(line.index, model):
                row[3] += 1
                missed.append(f'{region}: {name} s-a-{model} unsafe')
            else:
                row[2] += 1
                missed.append(f'{region}: {name} s-a-{model} safe')
    return rows, missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlists', type=Path, required=True)
    parser.add_argument('--rtl', type=Path, default=Path('rtl'))
    parser.add_argument('--out', type=Path, required=True)
    args = parser.parse_args()

    structures = [
        lambda: Comparator(Netlist(args.netlists / 'cmp.v')),
        lambda: Fence(Netlist(args.netlists / 'fence.v')),
        lambda: FaultUnit(Netlist(args.netlists / 'fcu.v'), args.rtl),
    ]

    table = []
    report = []
    for build in structures:
        structure = build()
        rows, missed = measure(structure)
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


if __name__ == '__main__':
    sys.exit(main())
