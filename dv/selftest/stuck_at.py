#!/usr/bin/env python3
"""Stuck-at coverage of the self-test patterns on a synthesized voter or health manager.

The netlist is simulated with kyupy, clock by clock, through the sequence
that ery_selftest applies in a job over the whole table. A health job opens
with an exchange of the live registers and the saved bank, runs one step of
three clocks per row (the decide strobe and a row's load on the first), followed by an exchange pair where the row asks for one
(an exchange, a held clock and an exchange), and closes with an exchange before
the drain. A fault counts as detected when
it changes an output that the duplicate comparator sees (every output and the
next-state vector with its decoded controls) on a clock whose comparison
reaches the job's result.

The job is simulated from several start states, each reached from reset
through the unit's own inputs, and a fault counts only where every one of
them detects it. The faults are simulated side by side, one fault per slot of
kyupy's bit-parallel simulation, each through every clock in sequence. The
propagation is kyupy's two-valued one on 64-bit words, with a stuck-at per
slot. With --settle, the faults are instead simulated one at a time with
every segment of the job (each row and the way to the start state) in its own
slot, starting from the state that the segment before left behind. For a
faulty circuit that state is not known in advance, so the segments are run
again with the end states of the previous run until the start states no
longer change. Both give the same result, and the second is far slower; it
is kept to cross-check the first.

Faults sit on the stem of every net and on each branch of a net with more
than one reader, both polarities, clock nets left out. Every one of them is
in the coverage. Undetected faults are sorted into classes: the live leg of
the test multiplexers, the test enable, the reset, tied constants, lines
that reach no compared output, and logic.

With --pair, the fault-free netlists of both copies are run from every start
state and every compared output of copy A is checked against the complement
of copy B on every clock after reset.
"""

import argparse
import json
import multiprocessing
import os
import re
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import liberty_cells  # noqa: E402
from kyupy import numba, verilog  # noqa: E402
from kyupy.logic_sim import LogicSim  # noqa: E402
from kyupy.sim import (AND2, AND3, AND4, AO21, AO22, AO211, AOI21, AOI22, AOI211, BUF1,  # noqa: E402
                       INV1, MUX21, NAND2, NAND3, NAND4, NOR2, NOR3, NOR4, OA21, OA22, OA211,
                       OAI21, OAI22, OAI211, OR2, OR3, OR4, XNOR2, XNOR3, XNOR4, XOR2, XOR3,
                       XOR4)

STEP_CLOCKS = 3
# exchange, held clock, exchange
PAIR_EXCHANGES = (True, False, True)
# clocks after the test port is released: the voter result stays two clocks, a health job
# has restored its live state with the closing exchange, and the last clock only carries
# the comparator's flag
DRAIN_CLOCKS = {'voter': 4, 'health': 2}
# clocks that the event records of a live decision take to drain, so that the next decision
# and the job start on an idle unit
LIVE_GAP = 14

# health_in_t from the decide strobe down, and whole with the load ahead of it
DECISION_BITS = 95
HEALTH_IN_BITS = 203

# core bank reset values that reach the health manager
PERSIST_LIMIT = 3
DEGRADED_CYCLES = 1000
AUTO_RESYNC = 0

# inputs that the job does not drive: the live inputs, and the core bank values, which
# stay constant while a job runs
UNDRIVEN = {
    'voter': ['in_i'],
    'health': ['in_i', 'persist_limit_i', 'degraded_cycles_i', 'auto_resync_i'],
}

COMPARED = {
    'voter': ['valid_o', 'out_o'],
    'health': ['health_o', 'probation_count_o', 'persist_count_o', 'degraded_remaining_o',
               'decide_done_o', 'cmd_taken_o', 'event_valid_o', 'event_o', 'next_o'],
}

TIE_CELLS = ('sg13g2_tiehi', 'sg13g2_tielo')

ROW = re.compile(r"8'd(\d+): begin\s+vote_o\s*=\s*vote_in_t'\(\d+'h([0-9a-f_]+)\);"
                 r"\s+health_in_o\s*=\s*health_in_t'\((\d+)'h([0-9a-f_]+)\);"
                 r"\s+health_cfg_o\s*=\s*health_cfg_t'\(\d+'h([0-9a-f_]+)\);"
                 r"\s+health_state_o\s*=\s*health_state_t'\(\d+'h([0-9a-f_]+)\);"
                 r"(?:\s+health_xchg_o\s*=\s*1'b([01]);)?\s+end")


def read_table(path):
    """Rows of the generated table as (vote, health_in, health_cfg, health_state, xchg)
    integers, and the width of health_in."""
    text = open(path).read()
    rows = []
    widths = set()
    for match in ROW.finditer(text):
        assert int(match[1]) == len(rows)
        values = tuple(int(match[k].replace('_', ''), 16) for k in (2, 4, 5, 6))
        rows.append(values + (int(match[7] or 0),))
        widths.add(int(match[3]))
    cases = len(re.findall(r"8'd\d+: begin", text))
    assert rows and len(rows) == cases and len(widths) == 1, f'table rows of {path} not read'
    return rows, widths.pop()


def split_row(unit, row, xchg=0):
    """A candidate of rtl/gen/selftest_table.py as a table row of this script."""
    if unit == 'voter':
        return (row[0], 0, 0, 0, 0)
    (health_in, _), (cfg, _), (state, _) = row
    return (0, health_in, cfg, state, xchg)


def job_rows(rows, first, count):
    size = len(rows)
    count = count or size
    return [rows[(first + i) % size] for i in range(count)]


def pack(fields):
    word = 0
    for value, size in fields:
        assert 0 <= value < (1 << size), (value, size)
        word = (word << size) | value
    return word


def live_decision(isolate=0, resync=0, demand_attr=0, committed=0, chan=0):
    """health_in_t of a live decision with four good frames that agree, but for the channels
    in demand_attr."""
    good = (1 << 11) | (1 << 10)
    fields = [(1, 1)] + [(good, 12)] * 4
    fields += [(0xF, 4), (0, 4), (0xF, 4), (0, 1), (demand_attr, 4), (0xF ^ demand_attr, 4),
               (0, 4), (0, 4)]
    fields += [(committed, 1), (0, 1), (chan, 2), (0, 1), (0, 2)]
    fields += [(isolate, 4), (resync, 4), (0, 1), (0, 1)]
    return pack(fields)


# Start states of the job. Each is reached from reset by the unit's own inputs, so that a
# fault acts on the way there as well.
#   reset     the state after reset, with the saved bank at its reset value
#   degraded  1oo1 on channel 0 with the degraded timer running, the other channels isolated,
#             in resync and in probation, and the bank holding the result of a one-row job
#             whose decision counts dropped records. Live decisions alone never drop a
#             record, because a decision waits until the records of the one before have gone
#             out, so the bank carries the nonzero drop count.
#   voting    (voter) the live word of a 2oo4 vote that energizes some outputs
START_STATES = {'voter': ('reset', 'voting'), 'health': ('reset', 'degraded')}

# start-up probation ends after 16 clean decisions
HEALTH_DEGRADED = (
    [live_decision()] * 17
    + [live_decision(isolate=0xE)]
    + [live_decision(resync=0x6)]
    + [live_decision(committed=1, chan=2)]
    + [live_decision(demand_attr=0x1)] * 2
)

VOTER_LIVE_WORDS = (
    pack([(0, 32), (1, 1), (0x15, 5), (0xFFFF_0000, 32), (0xFF00_FF00, 32), (0xF0F0_F0F0, 32),
          (0xCCCC_CCCC, 32), (1, 1), (0xF, 4), (4, 3), (0, 1), (0, 1)]),
)
class Job:
    """Input values of every clock from reset on, the clocks whose comparison reaches the job's
    result, and the table row that each clock belongs to (-1 outside a row)."""

    def __init__(self):
        self.clocks = []
        self.window = []
        self.owner = []

    def add(self, values, compared=False, owner=-1):
        self.clocks.append(values)
        self.window.append(compared)
        self.owner.append(owner)


def idle_values(unit):
    idle = {'rst_ni': 1, 'test_en_i': 0}
    if unit == 'health':
        idle.update(persist_limit_i=PERSIST_LIMIT, degraded_cycles_i=DEGRADED_CYCLES,
                    auto_resync_i=AUTO_RESYNC, test_xchg_i=0)
    return idle


def test_values(unit, row=None, width=HEALTH_IN_BITS, decide=False, xchg=False):
    """Test port values of one clock. A clock without a row is an exchange or the held clock
    of a pair, and carries no pattern. A row's load goes with its decide strobe."""
    values = dict(idle_values(unit), test_en_i=1)
    if unit == 'voter':
        values['test_in_i'] = row[0]
        return values
    if row is None:
        values['test_xchg_i'] = int(xchg)
        return values
    _, health_in, health_cfg, health_state, _ = row
    decide_bit = 1 << (DECISION_BITS - 1)
    load_bit = 1 << (width - 1) if width > DECISION_BITS else 0
    strobes = (decide_bit | (health_in & load_bit)) if decide else 0
    values['test_in_i'] = (health_in & ~(decide_bit | load_bit)) | strobes
    values['test_cfg_i'] = health_cfg
    values['test_state_i'] = health_state
    return values


def add_job(job, unit, rows, width, drain=True, compared=True, base=0):
    """The clocks of one job over rows, as ery_selftest applies them."""
    # the comparator flags a clock on the next, so the start clock's comparison is counted too
    if compared and job.clocks:
        job.window[-1] = True
    if unit == 'health':
        job.add(test_values(unit, xchg=True), compared)
    for index, row in enumerate(rows):
        for clock in range(STEP_CLOCKS):
            job.add(test_values(unit, row, width, decide=clock == 0), compared, base + index)
        if unit == 'health' and row[4]:
            for xchg in PAIR_EXCHANGES:
                job.add(test_values(unit, xchg=xchg), compared, base + index)
    if unit == 'health':
        job.add(test_values(unit, xchg=True), compared)
    if drain:
        last = DRAIN_CLOCKS[unit] - 1
        for clock in range(DRAIN_CLOCKS[unit]):
            job.add(idle_values(unit), compared and clock < last)


def dropping_row(table):
    """The first row with a loaded state whose decision counts dropped records."""
    for index, row in enumerate(table):
        state = row[3]
        if (state >> 101) != 0 and (state & 0xFF) != 0:
            return index
    raise ValueError('no table row loads a nonzero drop count')


def stimulus(unit, rows, width=HEALTH_IN_BITS, start='reset', table=None, drain=True):
    """The job over rows, from reset through the way to the start state."""
    job = Job()
    idle = idle_values(unit)
    job.add(dict(idle, rst_ni=0))
    job.add(dict(idle))
    job.add(dict(idle))
    if start == 'degraded':
        for word in HEALTH_DEGRADED:
            job.add(dict(idle, in_i=word))
            for _ in range(LIVE_GAP - 1):
                job.add(dict(idle))
        add_job(job, unit, [table[dropping_row(table)]], width, compared=False)
        for _ in range(LIVE_GAP):
            job.add(dict(idle))
    elif start == 'voting':
        for word in VOTER_LIVE_WORDS:
            job.add(dict(idle, in_i=word))
    else:
        assert start == 'reset', start
    add_job(job, unit, rows, width, drain)
    return job


class Netlist:

    def __init__(self, path, liberty):
        tlib = liberty_cells.load(liberty)
        self.circuit = verilog.load(path, tlib=tlib, branchforks=False)
        self.sites, self.clock_only = self.fault_sites(tlib)
        self.circuit.resolve_tlib_cells(tlib)
        self.s_nodes = self.circuit.s_nodes
        self.observed = None
        self.ports = {}
        for index, node in enumerate(self.s_nodes):
            if node.kind in ('input', 'output'):
                match = re.fullmatch(r'(\w+?)(?:\[(\d+)\])?', node.name)
                name, bit = match[1], int(match[2] or 0)
                self.ports.setdefault(name, {})[bit] = index
        self.flops = [i for i, n in enumerate(self.s_nodes) if 'dff' in n.kind.lower()]

    def classify(self, unit):
        """Fault classes by site name for the faults that the test port cannot reach.

        An undriven input holds its live or configured value through the job, the reset
        stays inactive, a gate that reads an undriven input or the state port is a test
        multiplexer, whose live leg is closed while test_en is high, a tie cell holds its
        net, and a line without a path to a compared output is seen by no comparison.
        The classes name where a fault sits, they are not proofs that it is untestable.
        """
        undriven = tuple(UNDRIVEN[unit])
        mux_cells = set()
        for node in self.cells:
            if any(self.port_of(line) in undriven + ('test_state_i',) for line in node[1]):
                mux_cells.add(node[0])
        classes = {}
        for line, name in self.sites:
            net, _, branch = name.partition('>')
            port = re.sub(r'\[\d+\]$', '', net)
            if port in undriven:
                classes[name] = 'undriven input'
            elif net in self.tied:
                classes[name] = 'tied constant'
            elif port == 'rst_ni':
                classes[name] = 'reset'
            elif branch and branch.rsplit('.', 1)[0] in mux_cells:
                classes[name] = 'test multiplexer'
            elif not branch and self.readers.get(net) and self.readers[net] <= mux_cells:
                classes[name] = 'test multiplexer'
            elif port == 'test_en_i' or net in self.enable_tree:
                classes[name] = 'test enable'
            elif self.observed is not None and line not in self.observed:
                classes[name] = 'not compared'
            else:
                classes[name] = 'logic'
        return classes

    def observe(self, outputs):
        """Lines with a path to a compared output, through logic and registers."""
        seen = set()
        queue = [line for node in self.circuit.io_nodes
                 if self.port_of(node.name) in outputs for line in node.ins if line is not None]
        while queue:
            line = queue.pop()
            if line.index in seen:
                continue
            seen.add(line.index)
            queue.extend(l for l in line.driver.ins if l is not None and l.index not in seen)
        self.observed = seen

    @staticmethod
    def port_of(name):
        return re.sub(r'\[\d+\]$', '', name)

    def fault_sites(self, tlib):
        """Stem of every net and each branch of a net with fanout, clock nets left out."""
        circuit = self.circuit
        sites = []
        clock_only = 0
        self.cells = []
        self.readers = {}
        self.enable_tree = set()
        self.tied = set()
        self.clock_sites = []
        for node in circuit.nodes:
            if node.kind.startswith(TIE_CELLS):
                self.tied.update(line.reader.name.strip() for line in node.outs if line is not None)
            if node.kind in tlib.cells:
                nets = [line.driver.name.strip() for line in node.ins if line is not None]
                self.cells.append((node.name.strip(), nets))
                for net in nets:
                    self.readers.setdefault(net, set()).add(node.name.strip())
        # buffers and inverters of the test enable
        grown = True
        self.enable_tree = {'test_en_i'}
        while grown:
            grown = False
            for node in circuit.nodes:
                if node.kind in tlib.cells and re.match(r'sg13g2_(buf|inv)_', node.kind):
                    source = node.ins[0].driver.name.strip() if node.ins[0] is not None else ''
                    out = node.outs[0].reader.name.strip() if node.outs[0] is not None else ''
                    if source in self.enable_tree and out and out not in self.enable_tree:
                        self.enable_tree.add(out)
                        grown = True
        for fork in circuit.forks.values():
            if len(fork.ins) == 0 or fork.ins[0] is None:
                continue
            readers = [line for line in fork.outs if line is not None]
            pins = []
            for line in readers:
                reader = line.reader
                if reader.kind in tlib.cells:
                    pins.append(tlib.pin_name(reader.kind, line.reader_pin))
                else:
                    pins.append(reader.kind)
            if readers and all(p == 'CLK' for p in pins):
                self.clock_sites.append((fork.name.strip(), [self.q_net(line.reader, tlib)
                                                             for line in readers]))
                continue
            name = fork.name.strip()
            sites.append((fork.ins[0].index, name))
            if len(readers) > 1:
                for line, pin in zip(readers, pins):
                    if pin != 'CLK':
                        sites.append((line.index, f'{name}>{line.reader.name.strip()}.{pin}'))
        return sites, clock_only

    @staticmethod
    def q_net(flop, tlib):
        """Flop name and the net on its Q pin where the flop resets to 0, else None."""
        name = flop.name.strip()
        outs = [line for line in flop.outs if line is not None]
        if 'dfrbpq' not in flop.kind or len(outs) != 1:
            return name, None
        return name, outs[0].reader.name.strip()

    def clock_outcomes(self, found):
        """Faults of the clock nets, which kyupy does not simulate, from their equivalents.

        A flop whose clock pin is stuck keeps the value that the reset gave it, which is
        the fault Q stuck-at-0 of a flop with a clear. The stem of a clock net is detected
        where a branch of it is. Flops of other kinds count as undetected.
        """
        outcomes = []
        for stem, flops in self.clock_sites:
            hits = []
            for flop, q in flops:
                hit = q is not None and found.get((q, 0), False)
                hits.append(hit)
                if len(flops) > 1:
                    outcomes += [(f'{stem}>{flop}.CLK', model, hit, 0) for model in (0, 1)]
            outcomes += [(stem, model, any(hits), 0) for model in (0, 1)]
        return outcomes


class SegmentSim:
    """The job cut into segments (the way to the start state, each row, the opening and the
    closing), every segment in a simulation slot of its own."""

    def __init__(self, netlist, unit, job):
        self.netlist = netlist
        cuts = [0] + [k for k in range(1, len(job.clocks))
                      if job.owner[k] != job.owner[k - 1] or job.owner[k] == -1
                      and job.window[k] != job.window[k - 1]] + [len(job.clocks)]
        self.segments = [(cuts[k], cuts[k + 1]) for k in range(len(cuts) - 1)]
        self.window = np.array(job.window)
        self.flops = np.array(netlist.flops)
        self.data_locs = np.array([loc for name in COMPARED[unit]
                                   for _, loc in sorted(netlist.ports[name].items())])
        # every clock drives every input, so that no value is left over from a clock before
        names = sorted({name for values in job.clocks for name in values})
        # segments of one length share a simulation
        self.groups = []
        lengths = sorted({end - begin for begin, end in self.segments})
        for length in lengths:
            members = [k for k, (b, e) in enumerate(self.segments) if e - b == length]
            sim = LogicSim(netlist.circuit, sims=len(members), m=2)
            nbytes = sim.s.shape[-1]
            inputs = []
            for clock in range(length):
                values = [job.clocks[self.segments[k][0] + clock] for k in members]
                locs, planes = [], []
                for name in names:
                    for bit, loc in netlist.ports[name].items():
                        bits = np.array([(v.get(name, 0) >> bit) & 1 for v in values], dtype=bool)
                        locs.append(loc)
                        planes.append(np.packbits(bits, bitorder='little')[:nbytes])
                inputs.append((np.array(locs), np.array(planes)))
            self.groups.append((members, sim, nbytes, inputs))

    def run(self, start, fault=None):
        """End states of every segment from its start state, and its compared outputs per
        job clock."""
        line, model = fault if fault else (-1, 2)
        end = np.zeros_like(start)
        outputs = np.zeros((len(self.window), len(self.data_locs)), dtype=bool)
        for members, sim, nbytes, inputs in self.groups:
            count = len(members)
            sim.s[0, self.flops, 0] = np.packbits(start[:, members], axis=-1,
                                                  bitorder='little')[:, :nbytes]
            for clock, (locs, planes) in enumerate(inputs):
                sim.s[0, locs, 0] = planes
                sim.s_to_c()
                sim.c_prop(fault_line=line, fault_model=model)
                sim.c_to_s()
                data = np.unpackbits(sim.s[1, self.data_locs, 0], axis=-1,
                                     bitorder='little')[:, :count].astype(bool)
                for slot, k in enumerate(members):
                    outputs[self.segments[k][0] + clock] = data[:, slot]
                sim.s_ppo_to_ppi()
            flops = np.unpackbits(sim.s[0, self.flops, 0], axis=-1, bitorder='little')
            end[:, members] = flops[:, :count].astype(bool)
        return end, outputs

    def settle(self, fault=None, good=None, start=None):
        """Start states of all segments made consistent; returns (detected, rounds, outputs).
        The first segment starts from zero, which its reset clock overwrites."""
        count = len(self.segments)
        if start is None:
            start = np.zeros((len(self.flops), count), dtype=bool)
        first = np.array([b for b, _ in self.segments])
        # every round makes at least one more segment exact
        for rounds in range(1, count + 1):
            end, outputs = self.run(start, fault)
            carried = np.concatenate([start[:, :1], end[:, :-1]], axis=1)
            consistent = np.all(carried == start, axis=0)
            exact = int(np.argmin(consistent)) if not consistent.all() else count
            if good is not None:
                seen = np.flatnonzero(np.any(outputs != good, axis=1) & self.window)
                if seen.size and np.searchsorted(first, seen[0], side='right') - 1 < exact:
                    return True, rounds, outputs
            if exact == count:
                return False, rounds, (outputs, end)
            start = carried
        raise RuntimeError(f'no fixed point for fault {fault}')


@numba.njit(inline="always")
def gate(op, a, b, c, d):
    if op == BUF1:
        return a
    if op == INV1:
        return ~a
    if op == AND2:
        return a & b
    if op == AND3:
        return a & b & c
    if op == AND4:
        return a & b & c & d
    if op == NAND2:
        return ~(a & b)
    if op == NAND3:
        return ~(a & b & c)
    if op == NAND4:
        return ~(a & b & c & d)
    if op == OR2:
        return a | b
    if op == OR3:
        return a | b | c
    if op == OR4:
        return a | b | c | d
    if op == NOR2:
        return ~(a | b)
    if op == NOR3:
        return ~(a | b | c)
    if op == NOR4:
        return ~(a | b | c | d)
    if op == XOR2:
        return a ^ b
    if op == XOR3:
        return a ^ b ^ c
    if op == XOR4:
        return a ^ b ^ c ^ d
    if op == XNOR2:
        return ~(a ^ b)
    if op == XNOR3:
        return ~(a ^ b ^ c)
    if op == XNOR4:
        return ~(a ^ b ^ c ^ d)
    if op == AO21:
        return (a & b) | c
    if op == OA21:
        return (a | b) & c
    if op == AO22:
        return (a & b) | (c & d)
    if op == OA22:
        return (a | b) & (c | d)
    if op == AOI21:
        return ~((a & b) | c)
    if op == OAI21:
        return ~((a | b) & c)
    if op == AOI22:
        return ~((a & b) | (c & d))
    if op == OAI22:
        return ~((a | b) & (c | d))
    if op == AO211:
        return (a & b) | c | d
    if op == OA211:
        return (a | b) & c & d
    if op == AOI211:
        return ~((a & b) | c | d)
    if op == OAI211:
        return ~((a | b) & c & d)
    if op == MUX21:
        return (a & ~c) | (b & c)
    raise ValueError('unknown op')


@numba.njit
def propagate(ops, locs, values, fault_row, clear, force):
    """One clock of kyupy's two-valued propagation on 64-bit words, with a stuck-at fault
    per slot: a line with a row in fault_row is cleared and forced by that row's masks."""
    for k in range(ops.shape[0]):
        op = ops[k, 0]
        line = ops[k, 1]
        out = locs[line]
        a, b, c, d = locs[ops[k, 2]], locs[ops[k, 3]], locs[ops[k, 4]], locs[ops[k, 5]]
        for w in range(values.shape[1]):
            values[out, w] = gate(op, values[a, w], values[b, w], values[c, w], values[d, w])
        row = fault_row[line]
        if row >= 0:
            for w in range(values.shape[1]):
                values[out, w] = (values[out, w] & clear[row, w]) | force[row, w]


class FaultBatch:
    """Up to width faults side by side, one per simulation slot, each run through the clocks
    of the job in sequence from a given start state."""

    def __init__(self, netlist, unit, width=1024):
        self.netlist = netlist
        self.width = width
        self.sim = LogicSim(netlist.circuit, sims=width, m=2)
        self.nbytes = self.sim.c.shape[-1]
        self.values = self.sim.c.reshape(self.sim.c.shape[0], self.nbytes).view(np.uint64)
        assert np.shares_memory(self.values, self.sim.c)
        self.ops = np.ascontiguousarray(self.sim.ops[:, :6])
        self.locs = self.sim.c_locs
        self.lines = len(netlist.circuit.lines) + 3
        self.ports = netlist.ports
        self.data_locs = np.array([loc for name in COMPARED[unit]
                                   for _, loc in sorted(netlist.ports[name].items())])
        self.flops = np.array(netlist.flops)

    def clock_inputs(self, clocks):
        """Input planes of each clock, every slot driven alike."""
        planes = []
        names = sorted({name for values in clocks for name in values})
        for values in clocks:
            locs, bytes_ = [], []
            for name in names:
                for bit, loc in self.ports[name].items():
                    locs.append(loc)
                    bytes_.append(255 if (values.get(name, 0) >> bit) & 1 else 0)
            planes.append((np.array(locs),
                           np.repeat(np.array(bytes_, dtype=np.uint8)[:, None], self.nbytes, 1)))
        return planes

    def masks(self, faults):
        fault_row = np.full(self.lines, -1, dtype=np.int64)
        rows = {}
        for slot, (line, _) in enumerate(faults):
            if line not in rows:
                rows[line] = len(rows)
                fault_row[line] = rows[line]
        words = self.values.shape[1]
        clear = np.full((max(len(rows), 1), words), np.uint64(0xFFFF_FFFF_FFFF_FFFF),
                        dtype=np.uint64)
        force = np.zeros((max(len(rows), 1), words), dtype=np.uint64)
        for slot, (line, model) in enumerate(faults):
            bit = np.uint64(1 << (slot % 64))
            if model == 0:
                clear[rows[line], slot // 64] &= ~bit
            else:
                force[rows[line], slot // 64] |= bit
        return fault_row, clear, force

    def run(self, faults, planes, good=None, window=None, by_clock=False, capture=()):
        """Slots (as a bool array) whose compared outputs differ from good on a window
        clock, or with by_clock such an array for every clock; without good, the compared
        outputs of slot 0 on every clock, and its flop states after each clock in capture.
        Every run starts from zero, which the job's reset clock overwrites."""
        sim = self.sim
        fault_row, clear, force = self.masks(faults)
        sim.s[0, self.flops, 0] = 0
        seen = np.zeros(self.nbytes, dtype=np.uint8)
        everyone = np.packbits(np.arange(self.width) < len(faults), bitorder='little')
        outputs = []
        clocks = []
        states = {}
        for clock, (locs, values) in enumerate(planes):
            if len(locs):
                sim.s[0, locs, 0] = values
            sim.s_to_c()
            propagate(self.ops, self.locs, self.values, fault_row, clear, force)
            sim.c_to_s()
            data = sim.s[1, self.data_locs, 0]
            if good is None:
                outputs.append((data[:, 0] & 1).astype(bool))
            elif by_clock:
                clocks.append(np.bitwise_or.reduce(data ^ good[clock], axis=0) if window[clock]
                              else np.zeros(self.nbytes, dtype=np.uint8))
            elif window[clock]:
                seen |= np.bitwise_or.reduce(data ^ good[clock], axis=0)
                if clock % 16 == 15 and np.array_equal(seen & everyone, everyone):
                    break
            sim.s_ppo_to_ppi()
            if clock in capture:
                states[clock] = (sim.s[0, self.flops, 0, 0] & 1).astype(bool)
        if good is None:
            return (outputs, states) if capture else outputs
        if by_clock:
            return np.unpackbits(np.array(clocks), axis=1, bitorder='little')[:, :len(faults)]
        return np.unpackbits(seen, bitorder='little')[:len(faults)].astype(bool)

    def good_planes(self, outputs):
        return [np.repeat(np.where(o, 255, 0).astype(np.uint8)[:, None], self.nbytes, 1)
                for o in outputs]


BATCH = {}


def batch_share(share):
    """Detected flags of every jobs-th batch of faults from share on."""
    batch = BATCH['batch']
    found = []
    for first in range(share * batch.width, len(BATCH['faults']), BATCH['jobs'] * batch.width):
        faults = BATCH['faults'][first:first + batch.width]
        hits = batch.run([(line, model) for line, model, _ in faults], BATCH['planes'],
                         BATCH['good'], BATCH['window'])
        found += [bool(hit) for hit in hits]
    return found


def map_shares(function, jobs):
    """function(share) for share 0 to jobs-1, in forked workers that inherit the prepared
    simulation when there are several."""
    if jobs > 1:
        with multiprocessing.get_context('fork').Pool(jobs) as pool:
            return pool.map(function, range(jobs))
    return [function(0)]


def fault_free(netlist, unit, job, width=64):
    """Compared outputs of the fault-free netlist on every clock of the job."""
    batch = FaultBatch(netlist, unit, width)
    return batch.run([], batch.clock_inputs(job.clocks))


def simulate_job(netlist, unit, job, faults, jobs, width=1024):
    """Detected flag of every fault over the whole job, in sequence, and the fault-free
    outputs."""
    batch = FaultBatch(netlist, unit, width)
    planes = batch.clock_inputs(job.clocks)
    outputs = batch.run([], planes)
    BATCH.update(batch=batch, faults=faults, planes=planes, good=batch.good_planes(outputs),
                 window=np.array(job.window), jobs=jobs)
    # the shares interleave batches of width faults
    hits = [None] * len(faults)
    for share, found in enumerate(map_shares(batch_share, jobs)):
        index = 0
        for first in range(share * width, len(faults), jobs * width):
            for k in range(first, min(first + width, len(faults))):
                hits[k] = found[index]
                index += 1
    assert all(hit is not None for hit in hits)
    return hits, outputs


WORK = {}


def simulate_share(share):
    """Detected flags of every jobs-th fault from share on."""
    segments = WORK['segments']
    return [segments.settle((line, model), WORK['good'])[0]
            for line, model, _ in WORK['faults'][share::WORK['jobs']]]


def settle_job(netlist, unit, job, faults, jobs):
    """Detected flag of every fault, simulated fault by fault with the segments side by side."""
    segments = SegmentSim(netlist, unit, job)
    detected, _, (good, _) = segments.settle()
    assert not detected
    WORK.update(segments=segments, faults=faults, good=good, jobs=jobs)
    hits = [None] * len(faults)
    for share, found in enumerate(map_shares(simulate_share, jobs)):
        hits[share::jobs] = found
    return hits, good


def sequence_share(share):
    """Detection per clock of every jobs-th batch of faults, a row per fault."""
    batch = BATCH['batch']
    found = []
    for first in range(share * batch.width, len(BATCH['faults']), BATCH['jobs'] * batch.width):
        faults = BATCH['faults'][first:first + batch.width]
        seen = batch.run(faults, BATCH['planes'], BATCH['good'], BATCH['window'], by_clock=True)
        owner = BATCH['owner']
        steps = np.zeros((len(faults), BATCH['rows']), dtype=bool)
        for row in range(BATCH['rows']):
            steps[:, row] = seen[owner == row].any(axis=0)
        found.append((first, steps))
    return found


def sequence_detection(unit, netlist, rows, faults, jobs):
    """Bool matrix, a row per fault and a column per candidate row: the candidates run as one
    job in their order from reset, and a column is set where that row's clocks show the
    fault."""
    job = stimulus(unit, rows, drain=False)
    batch = FaultBatch(netlist, unit)
    planes = batch.clock_inputs(job.clocks)
    good = batch.good_planes(batch.run([], planes))
    BATCH.update(batch=batch, faults=faults, planes=planes, good=good,
                 window=np.array(job.window), jobs=jobs, owner=np.array(job.owner),
                 rows=len(rows))
    matrix = np.zeros((len(faults), len(rows)), dtype=bool)
    for share in map_shares(sequence_share, jobs):
        for first, steps in share:
            matrix[first:first + len(steps)] = steps
    return matrix


def bank_values(netlist, rows):
    """Fault-free bank contents (stored form) on the held clock of a pair after each row, every
    row taken as an exchange row, as a bool matrix of rows by bank bits."""
    bank = {}
    for position, index in enumerate(netlist.flops):
        match = re.search(r'bank_q\[(\d+)\]', netlist.s_nodes[index].name)
        if match:
            bank[int(match[1])] = position
    assert bank, 'no bank registers found in the netlist'
    rows = [row[:4] + (1,) for row in rows]
    job = stimulus('health', rows, drain=False)
    # the first exchange of each pair follows a step clock, and the held clock sees its state
    first = [k for k in range(1, len(job.clocks))
             if job.owner[k] >= 0 and job.clocks[k].get('test_xchg_i')
             and 'test_in_i' in job.clocks[k - 1]]
    assert len(first) == len(rows)
    batch = FaultBatch(netlist, 'health', 64)
    _, states = batch.run([], batch.clock_inputs(job.clocks), capture=set(first))
    order = [bank[bit] for bit in sorted(bank)]
    return np.array([states[k][order] for k in first])


def pair_check(unit, netlist_a, netlist_b, liberty, rows, width, table):
    """Per start state, the clocks after reset on which copy A differs from the complement of
    copy B, fault-free, and the number of those clocks."""
    copies = (Netlist(netlist_a, liberty), Netlist(netlist_b, liberty))
    results = {}
    for start in START_STATES[unit]:
        job = stimulus(unit, rows, width, start, table)
        good_a, good_b = (fault_free(copy, unit, job) for copy in copies)
        # the comparator is reset with the copies, so the reset clock is left out
        differ = [clock for clock in range(1, len(job.clocks))
                  if np.any(good_a[clock] == good_b[clock])]
        results[start] = (differ, len(job.clocks) - 1)
    return results


def describe(netlist, unit, job, outputs, copy):
    """The fault-free live state that the job starts from, as its outputs show it."""
    if unit == 'voter':
        return ''
    first = job.window.index(True)
    flip = copy == 'b'
    values = {}
    position = 0
    for name in COMPARED[unit]:
        width = len(netlist.ports[name])
        values[name] = sum(int(outputs[first][position + bit] ^ flip) << bit
                           for bit in range(width))
        position += width
    health = values['health_o']
    states = [(health >> (11 + 3 * c)) & 7 for c in range(4)]
    names = ['0', 'ACTIVE', 'SUSPECT', 'ISOLATED', 'RESYNC', 'PROBATION', '6', '7']
    mode = ['NONE', '1oo1', '1oo2', '2oo3', '2oo4', '5', '6', '7'][(health >> 4) & 7]
    persist = [(values['persist_count_o'] >> (8 * c)) & 0xFF for c in range(4)]
    return (f"channels {' '.join(names[s] for s in states)}, {mode}, degraded timer "
            f"{values['degraded_remaining_o']}, persistence counts {persist}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--unit', choices=['voter', 'health'], required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--liberty', required=True)
    parser.add_argument('--table', default='rtl/ery_selftest_table.sv')
    parser.add_argument('--first', type=int, default=0)
    parser.add_argument('--count', type=int, default=0)
    parser.add_argument('--copy', choices=['a', 'b'], default='a',
                        help='copy of the netlist, b holding its registers complemented')
    parser.add_argument('--pair', metavar='NETLIST_B',
                        help='check the fault-free copies against each other, copy B given here')
    parser.add_argument('--start', choices=['reset', 'degraded', 'voting'], action='append',
                        help='start state of the job, repeated for several (default: all of '
                             'the unit)')
    parser.add_argument('--jobs', type=int, default=1, help='worker processes')
    parser.add_argument('--settle', action='store_true',
                        help='simulate fault by fault with the segments side by side (slow), '
                             'to cross-check the default of faults side by side')
    parser.add_argument('--json', help='file for the result')
    parser.add_argument('--undetected', help='file for the list of undetected faults')
    args = parser.parse_args()

    started = time.time()
    table, width = read_table(args.table)
    rows = job_rows(table, args.first, args.count)
    exchanges = sum(row[4] for row in rows) if args.unit == 'health' else 0
    if args.pair:
        failed = False
        for start, (differ, clocks) in pair_check(args.unit, args.netlist, args.pair,
                                                  args.liberty, rows, width, table).items():
            print(f'{args.unit}: copy A against copy B, fault-free, {len(rows)} patterns from '
                  f'the {start} state: {len(differ)} of {clocks} clocks differ' +
                  (f' (first {differ[:8]})' if differ else ''))
            failed |= bool(differ)
        sys.exit(1 if failed else 0)

    netlist = Netlist(args.netlist, args.liberty)
    faults = [(line, model, name) for line, name in netlist.sites for model in (0, 1)]
    netlist.observe(COMPARED[args.unit])
    classes = netlist.classify(args.unit)
    starts = args.start or list(START_STATES[args.unit])

    # a fault counts only where every start state detects it
    every = {}
    per_start = {}
    for start in starts:
        job = stimulus(args.unit, rows, width, start, table)
        if args.settle:
            hits, good = settle_job(netlist, args.unit, job, faults, args.jobs)
        else:
            hits, good = simulate_job(netlist, args.unit, job, faults, args.jobs)
        found = {(name, model): hit for (_, model, name), hit in zip(faults, hits)}
        outcomes = [(name, model, hit) for (_, model, name), hit in zip(faults, hits)]
        clock = netlist.clock_outcomes(found)
        outcomes += [(name, model, hit) for name, model, hit, _ in clock]
        for name, _, _, _ in clock:
            classes[name] = 'clock'
        detected = sum(1 for _, _, hit in outcomes if hit)
        per_start[start] = {'detected': detected, 'faults': len(outcomes),
                            'coverage': detected / len(outcomes),
                            'job_clocks': len(job.clocks) - job.window.index(True) - 1,
                            'start_state': describe(netlist, args.unit, job, good, args.copy)}
        for name, model, hit in outcomes:
            every[(name, model)] = every.get((name, model), True) and hit
        print(f"{args.unit} copy {args.copy.upper()} from the {start} state: {detected} of "
              f"{len(outcomes)} detected, {100 * detected / len(outcomes):.2f} %" +
              (f" ({per_start[start]['start_state']})" if per_start[start]['start_state'] else ''))

    total = len(every)
    detected = sum(every.values())
    undetected = sorted(f'{name} stuck-at-{model}' for (name, model), hit in every.items()
                        if not hit)
    missed = {}
    for (name, _), hit in every.items():
        if not hit:
            missed[classes[name]] = missed.get(classes[name], 0) + 1
    unreachable = sum(v for k, v in missed.items() if k not in ('logic', 'not compared'))

    result = {
        'unit': args.unit,
        'copy': args.copy,
        'netlist': os.path.basename(args.netlist),
        'patterns': len(rows),
        'exchange_rows': exchanges,
        'job_clocks': per_start[starts[0]]['job_clocks'],
        'start_states': per_start,
        'faults': total,
        'detected': detected,
        'coverage': detected / total,
        'undetected_by_class': missed,
        'coverage_of_reachable': detected / (total - unreachable),
        'method': 'settle' if args.settle else 'sequence',
        'seconds': round(time.time() - started, 1),
    }
    pairs = f'{exchanges} exchange rows, ' if args.unit == 'health' else ''
    print(f"{args.unit} copy {args.copy.upper()}: {detected} of {total} stuck-at faults "
          f"detected from every start state, {100 * result['coverage']:.2f} % ({len(rows)} "
          f"patterns, {pairs}{result['job_clocks']} clocks a job, {result['seconds']} s)")
    print(f"{args.unit} copy {args.copy.upper()}: undetected by class " +
          ', '.join(f'{k} {v}' for k, v in sorted(missed.items())))
    print(f"{args.unit} copy {args.copy.upper()}: {100 * result['coverage_of_reachable']:.2f} % "
          f"of the faults outside the live legs, test enable, reset, ties and clock "
          f"({total - unreachable})")
    if args.json:
        with open(args.json, 'w') as handle:
            json.dump(result, handle, indent=2)
    if args.undetected:
        with open(args.undetected, 'w') as handle:
            handle.write('\n'.join(undetected) + '\n')


if __name__ == '__main__':
    main()
