#!/usr/bin/env python3
"""Writes the self-test pattern table, rtl/ery_selftest_table.sv.

Each row holds one voter input word and one health manager decision: its inputs,
its static inputs and its whole starting state, laid out as the packed structs
of ery_pkg (first field highest). Candidate rows are drawn from a fixed seed
after directed rows for the counters, the degraded timer, the quorum edges, the
peer trip word against energized and tripped local votes, and the persistence
and probation compares of each channel. A health row whose
channel state codes are all 0 starts its decision from the live state and
static inputs, which the decision before it has committed, and some drawn
decisions are followed by one to three such rows. Some decisions also load a result
into the live registers, which ery_selftest applies with the decide strobe, so that a
row from the live state starts from the loaded result. The loads are drawn from a seed
of their own and lead health_in_t, so the other fields of every row stay as they were.

With --select, all candidates are fault-simulated as one job on the synthesized
netlist of copy A of each unit (dv/selftest/stuck_at.py, in its own venv), with
the comparator as the only point of observation, and the rows whose step shows
each fault are noted. Rows are then kept greedily until every fault shown is
shown by COVER kept rows or the table is full, and the table is filled to its
256 rows with the other candidates. A row from the live state is kept with the
rows before it back to the decision that leaves its state. The rows stay in
candidate order.

A row can end its step with an exchange pair, which carries its result through the
health manager's saved bank and back. The bank holds that result over the held
clock between the two exchanges of the pair, where the bank's hold path carries
it. The bank contents of every table row on that clock are taken from a
fault-free run of the table on the same netlist, and exchange rows are chosen
greedily until every bank bit holds both values in some pair. Candidate rows are
kept ahead of the fill for bank values that the kept rows lack.
"""

import argparse
import os
import random
import sys

NUM_CHAN = 4
NUM_EVENTS = 2 * NUM_CHAN + 1
SEED = 0x5E1F
CANDIDATES = 768
MAX_ROWS = 256
COVER = 3
# exchange rows of a table made without the netlists
XCHG_EVERY = 8

ACTIVE, SUSPECT, ISOLATED, RESYNC, PROBATION = 1, 2, 3, 4, 5
STATES = (ACTIVE, SUSPECT, ISOLATED, RESYNC, PROBATION)
PROBATION_DONE = 16


def pack(fields):
    """Packs (value, width) pairs, first pair highest, as a packed struct does."""
    word = 0
    width = 0
    for value, size in fields:
        assert 0 <= value < (1 << size), (value, size)
        word = (word << size) | value
        width += size
    return word, width


def bits(rng, count, probability):
    return sum(1 << b for b in range(count) if rng.random() < probability)


def pick(rng, choices):
    values, weights = zip(*choices)
    return rng.choices(values, weights)[0]


# voter

def vote_word(rng, demand, voting, mode, group_1oo2=0, group_trip=0, valid=1, peer_trip=0):
    fields = [(peer_trip, 32), (valid, 1), (rng.getrandbits(5), 5)]
    fields += [(demand[c], 32) for c in reversed(range(NUM_CHAN))]
    fields += [(rng.getrandbits(1), 1), (voting, 4), (mode, 3), (group_1oo2, 1), (group_trip, 1)]
    return pack(fields)


def lane_demand(nibbles, shift):
    """Demand words where output b takes nibble (b + shift) of the list, bit c for channel c."""
    demand = [0] * NUM_CHAN
    for lane in range(32):
        nibble = nibbles[(lane + shift) % len(nibbles)]
        for chan in range(NUM_CHAN):
            if (nibble >> chan) & 1:
                demand[chan] |= 1 << lane
    return demand


def vote_directed(rng):
    """Every output sees each channel combination near each quorum."""
    every = list(range(16))
    one_trip = [0xF, 0xE, 0xD, 0xB, 0x7]
    words = []
    for shift in range(16):
        words.append(vote_word(rng, lane_demand(every, shift), 0xF, (4, 3)[shift % 2]))
    for shift in range(5):
        words.append(vote_word(rng, lane_demand(one_trip, shift), 0xF, (2, 1)[shift % 2]))
    for mode in (0, 5, 6, 7):
        words.append(vote_word(rng, lane_demand([0xF], 0), 0xF, mode))
    for chan in range(NUM_CHAN):
        # the channel left out of the vote demands a trip everywhere
        alone = 0xF ^ (1 << chan)
        words.append(vote_word(rng, lane_demand([alone], 0), alone, 2))
        pairs = [alone ^ (1 << other) for other in range(NUM_CHAN) if other != chan]
        for shift in range(3):
            words.append(vote_word(rng, lane_demand(pairs, shift), alone, 3))
        words.append(vote_word(rng, lane_demand([0xF, alone], chan), 1 << chan, 1))
    words.append(vote_word(rng, lane_demand([0xF], 0), 0x0, 4))
    for shift in range(5):
        words.append(vote_word(rng, lane_demand(one_trip, shift), 0xF, 4, group_1oo2=1))
    words.append(vote_word(rng, lane_demand([0xF], 0), 0xF, 4, group_trip=1))
    for shift in range(2):
        words.append(vote_word(rng, lane_demand(every, 3 * shift), 0xF, 4, valid=0))
    return words


PEER_PATTERNS = [0x5555_5555, 0xAAAA_AAAA, 0xFFFF_FFFF, 0x0000_FFFF, 0xFFFF_0000, 0x3333_3333,
                 0xCCCC_CCCC, 0x0F0F_0F0F, 0xF0F0_F0F0, 0x00FF_00FF, 0xFF00_FF00]


def vote_peer(rng):
    """Peer trip words over groups that the local vote energizes, partly energizes and trips."""
    words = []
    everywhere = lane_demand([0xF], 0)
    for mode in (4, 3):
        for peer_trip in PEER_PATTERNS:
            words.append(vote_word(rng, everywhere, 0xF, mode, peer_trip=peer_trip))
    for bit in range(0, 32, 3):
        words.append(vote_word(rng, everywhere, 0xF, 4, peer_trip=1 << bit))
        words.append(vote_word(rng, everywhere, 0xF, 4, peer_trip=0xFFFF_FFFF ^ (1 << bit)))
    every = list(range(16))
    for shift in range(8):
        peer_trip = PEER_PATTERNS[shift % 2] if shift < 4 else rng.getrandbits(32)
        words.append(vote_word(rng, lane_demand(every, shift), 0xF, (4, 3)[shift % 2],
                               peer_trip=peer_trip))
    for peer_trip in (0xFFFF_FFFF, 0x5555_5555):
        words.append(vote_word(rng, everywhere, 0xF, 4, group_trip=1, peer_trip=peer_trip))
        words.append(vote_word(rng, lane_demand([0x0], 0), 0xF, 4, peer_trip=peer_trip))
    words.append(vote_word(rng, everywhere, 0xF, 4, valid=0, peer_trip=0xAAAA_AAAA))
    return words


def peer_random(rng):
    return pick(rng, [(0, 4), (rng.getrandbits(32), 4), (bits(rng, 32, 0.1), 1),
                      (bits(rng, 32, 0.9), 1), (0xFFFF_FFFF, 1)])


def vote_random(rng, peer_rng):
    demand = [rng.getrandbits(32) for _ in range(NUM_CHAN)]
    if rng.random() < 0.25:
        keep = rng.getrandbits(32)
        demand = [d | keep if rng.random() < 0.5 else d & keep for d in demand]
    voting = pick(rng, [(0xF, 3), (rng.getrandbits(4), 5)])
    mode = pick(rng, [(4, 3), (3, 3), (2, 3), (1, 3), (0, 1), (rng.randrange(5, 8), 1)])
    return vote_word(rng, demand, voting, mode, int(rng.random() < 0.2), int(rng.random() < 0.1),
                     int(rng.random() < 0.9), peer_random(peer_rng))


# health manager

CARRIES = [0, 1, 2, 3, 7, 15, 31, 63, 127, 254, 255]


class Decision:
    """One health decision; every field has a defined value."""

    def __init__(self, rng):
        self.state = [PROBATION] * NUM_CHAN
        self.persist = [0] * NUM_CHAN
        self.probation = [0] * NUM_CHAN
        self.remaining = 0
        self.pending = 0
        self.drops = 0
        self.persist_limit = 3
        self.degraded_cycles = 1000
        self.auto_resync = 0
        self.rx = [(1 << 11) | (1 << 10)] * NUM_CHAN
        self.compared = 0xF
        self.hash_attr = 0
        self.hash_major = 0xF
        self.hash_split = 0
        self.demand_attr = 0
        self.demand_major = 0xF
        self.input_attr = 0
        self.analog_attr = 0
        self.committed = 0
        self.aborted = 0
        self.resync_chan = 0
        self.running = 0
        self.donor = 0
        self.isolate = 0
        self.resync = 0
        self.restart = 0
        self.tripped = rng.getrandbits(1)
        # every state code 0 starts the decision from the live state and static inputs
        self.live = False
        # a loaded result as fields of health_result_t, or None for no load
        self.load = None

    def rows(self):
        inputs = [(int(self.load is not None), 1), load_fields(self.load or {})]
        inputs += [(0, 1)]  # decide comes from the executor
        inputs += [(v, 12) for v in reversed(self.rx)]
        inputs += [(self.compared, 4), (self.hash_attr, 4), (self.hash_major, 4),
                   (self.hash_split, 1), (self.demand_attr, 4), (self.demand_major, 4),
                   (self.input_attr, 4), (self.analog_attr, 4)]
        inputs += [(self.committed, 1), (self.aborted, 1), (self.resync_chan, 2),
                   (self.running, 1), (self.donor, 2)]
        inputs += [(self.isolate, 4), (self.resync, 4), (self.restart, 1), (self.tripped, 1)]
        cfg = [(self.persist_limit, 8), (self.degraded_cycles, 32), (self.auto_resync, 4)]
        state = [(0 if self.live else v, 3) for v in reversed(self.state)]
        state += [(v, 8) for v in reversed(self.persist)]
        state += [(v, 5) for v in reversed(self.probation)]
        state += [(self.remaining, 32), (self.pending, NUM_EVENTS), (self.drops, 8)]
        return pack(inputs), pack(cfg), pack(state)


RESULT_FIELDS = (('state', 3), ('voting', 1), ('mode', 3), ('startup', 1), ('no_voter', 1),
                 ('degraded', 1), ('hash_split', 1), ('probation', 5), ('persist', 8),
                 ('remaining', 32))
PER_CHANNEL = ('state', 'voting', 'probation', 'persist')


def load_fields(result):
    """health_result_t of a loaded result, every field 0 that result leaves out."""
    fields = []
    for name, size in RESULT_FIELDS:
        if name in PER_CHANNEL:
            values = result.get(name, [0] * NUM_CHAN)
            fields += [(v, size) for v in reversed(values)]
        else:
            fields.append((result.get(name, 0), size))
    return pack(fields)


def loaded_result(rng):
    """A result as a primary could send it, or now and then any bits, since a test load
    need not be a state that a decision leaves."""
    if rng.random() < 0.2:
        result = {name: [rng.getrandbits(size) for _ in range(NUM_CHAN)]
                  if name in PER_CHANNEL else rng.getrandbits(size)
                  for name, size in RESULT_FIELDS}
        return result
    state = [pick(rng, [(ACTIVE, 4), (SUSPECT, 2), (ISOLATED, 2), (RESYNC, 1),
                        (PROBATION, 2)]) for _ in range(NUM_CHAN)]
    voting = [int(s in (ACTIVE, SUSPECT)) for s in state]
    voters = sum(voting)
    remaining = 0
    if voters == 1:
        remaining = pick(rng, [(rng.getrandbits(32), 3), (rng.randrange(0, 3), 1),
                               (1 << rng.randrange(32), 1)])
    return {
        'state': state,
        'voting': voting,
        'mode': voters,
        'startup': int(voters == 0),
        'no_voter': int(voters == 0),
        'degraded': int(voters == 1 and remaining == 0),
        'hash_split': int(rng.random() < 0.2),
        'probation': [rng.randrange(17) if s == PROBATION else 0 for s in state],
        'persist': [rng.choice(CARRIES[1:]) if s == SUSPECT else 0 for s in state],
        'remaining': remaining,
    }


def add_loads(rng, decisions):
    """Loads on some decisions, more often on those from the live state, which start from
    the loaded result."""
    for d in decisions:
        if rng.random() < (0.5 if d.live else 0.2):
            d.load = loaded_result(rng)


def rx_status(rng, good):
    return (int(good) << 11) | bits(rng, 11, 0.3)


def health_random(rng, scenario):
    """A decision drawn around one situation, with defined state codes only."""
    d = Decision(rng)
    voting_states = [ACTIVE, SUSPECT]
    if scenario == 'startup':
        d.state = [pick(rng, [(PROBATION, 6), (ISOLATED, 1), (RESYNC, 1)]) for _ in range(NUM_CHAN)]
    elif scenario == 'degraded':
        alone = rng.randrange(NUM_CHAN)
        d.state = [rng.choice(voting_states) if c == alone else
                   pick(rng, [(ISOLATED, 2), (RESYNC, 1), (PROBATION, 2)]) for c in range(NUM_CHAN)]
    else:
        d.state = [pick(rng, [(ACTIVE, 5), (SUSPECT, 4), (ISOLATED, 1), (RESYNC, 1),
                              (PROBATION, 2)]) for _ in range(NUM_CHAN)]
    d.persist = [rng.choice(CARRIES) if rng.random() < 0.8 else rng.getrandbits(8)
                 for _ in range(NUM_CHAN)]
    d.probation = [pick(rng, [(rng.randrange(12, 17), 6), (rng.randrange(0, 17), 4)])
                   for _ in range(NUM_CHAN)]
    d.remaining = pick(rng, [(rng.randrange(0, 3), 2), (rng.getrandbits(32), 4),
                             (1 << rng.randrange(32), 3), (0xFFFF_FFFF, 1)])
    d.pending = bits(rng, NUM_EVENTS, 0.3)
    d.drops = pick(rng, [(rng.getrandbits(8), 3), (rng.randrange(0xF0, 0x100), 1),
                         (rng.choice(CARRIES), 2)])
    d.persist_limit = pick(rng, [(rng.randrange(0, 6), 3), (rng.getrandbits(8), 3),
                                 (rng.choice(CARRIES), 2)])
    d.degraded_cycles = rng.getrandbits(32)
    d.auto_resync = rng.getrandbits(4)

    quiet = scenario in ('startup', 'degraded', 'operating')
    good = 0.9 if quiet else 0.75
    d.rx = [rx_status(rng, rng.random() < good) for _ in range(NUM_CHAN)]
    d.compared = bits(rng, 4, 0.5)
    d.hash_attr = bits(rng, 4, 0.05 if quiet else 0.15)
    d.hash_major = bits(rng, 4, 0.8 if scenario == 'startup' else 0.6)
    d.hash_split = int(rng.random() < 0.2)
    d.demand_attr = bits(rng, 4, 0.2)
    d.demand_major = bits(rng, 4, 0.85 if scenario == 'startup' else 0.6)
    d.input_attr = bits(rng, 4, 0.15)
    d.analog_attr = bits(rng, 4, 0.15)
    d.committed = int(rng.random() < 0.4)
    d.aborted = int(rng.random() < 0.3)
    d.resync_chan = rng.getrandbits(2)
    d.running = int(rng.random() < 0.4)
    d.donor = rng.getrandbits(2)
    d.isolate = bits(rng, 4, 0.03 if quiet else 0.15)
    d.resync = bits(rng, 4, 0.05 if quiet else 0.25)
    d.restart = int(rng.random() < (0.03 if quiet else 0.3))
    return d


def health_live(rng):
    """A decision from the live state, with the loaded fields that it ignores drawn at random."""
    d = health_random(rng, 'startup')
    d.live = True
    d.rx = [rx_status(rng, rng.random() < 0.8) for _ in range(NUM_CHAN)]
    d.hash_major = bits(rng, 4, 0.7)
    d.demand_major = bits(rng, 4, 0.7)
    d.restart = int(rng.random() < 0.2)
    return d


def health_directed(rng):
    """Decisions that walk the carry chains of the counters, the timer and the drop count."""
    rows = []
    # probation counts: a clean cycle in normal probation beside two voters
    for count in list(range(PROBATION_DONE + 1)) + [0, 1, 3, 7, 15]:
        d = Decision(rng)
        d.state = [ACTIVE, ACTIVE, PROBATION, PROBATION]
        d.probation = [0, 0, count, (count + 5) % (PROBATION_DONE + 1)]
        rows.append(d)
    # start-up probation, the count runs while no channel votes
    for count in (0, 1, 3, 7, 14, 15, 16):
        d = Decision(rng)
        d.probation = [count, count, (count * 3) % 17, 16 - count % 17]
        d.hash_major = rng.choice([0xF, 0x7, 0x3, 0xE])
        rows.append(d)
    # persistence counts against several limits
    for count in CARRIES:
        for limit in (count + 2 if count < 254 else 255, 255, count + 1 if count < 255 else 255):
            d = Decision(rng)
            d.state = [SUSPECT, ACTIVE, SUSPECT, ACTIVE]
            d.persist = [count, 0, count ^ 0x55, 0]
            d.persist_limit = limit
            d.demand_attr = 0x5
            d.demand_major = 0xA
            rows.append(d)
    for limit in (0, 1, 2):
        d = Decision(rng)
        d.state = [ACTIVE] * NUM_CHAN
        d.persist_limit = limit
        d.demand_attr = 1 << rng.randrange(NUM_CHAN)
        rows.append(d)
    # degraded timer: counting down in 1oo1, and loaded on entry to 1oo1
    for shift in range(32):
        for value in (1 << shift, (1 << shift) + 1):
            d = Decision(rng)
            alone = shift % NUM_CHAN
            d.state = [ACTIVE if c == alone else ISOLATED for c in range(NUM_CHAN)]
            d.remaining = value & 0xFFFF_FFFF
            d.hash_major = 0
            d.demand_major = 0
            rows.append(d)
    for value in (0, 0xFFFF_FFFF, 0x5555_5555, 0xAAAA_AAAA):
        d = Decision(rng)
        d.state = [ACTIVE, ISOLATED, ISOLATED, ISOLATED]
        d.remaining = value
        rows.append(d)
    for value in (0, 1, 0xFFFF_FFFF, 0x5555_5555, 0xAAAA_AAAA, 0x0F0F_0F0F, 0xF0F0_F0F0):
        d = Decision(rng)
        d.state = [ACTIVE, ACTIVE, ISOLATED, ISOLATED]
        d.degraded_cycles = value
        d.rx = [(1 << 11) | (1 << 10), (1 << 10), (1 << 11) | (1 << 10), (1 << 11) | (1 << 10)]
        rows.append(d)
    # dropped records: pending slots replaced by the next decision
    for drops in CARRIES + [0xF8, 0xFB, 0xFC, 0xFE]:
        d = Decision(rng)
        d.state = [ACTIVE] * NUM_CHAN
        d.pending = bits(rng, NUM_EVENTS, 0.6) | 1
        d.drops = drops
        rows.append(d)
    for slot in range(NUM_EVENTS):
        d = Decision(rng)
        d.state = [ACTIVE, SUSPECT, ISOLATED, PROBATION]
        d.pending = ((1 << NUM_EVENTS) - 1) & ~((1 << slot) - 1)
        d.drops = rng.getrandbits(8)
        rows.append(d)
    # decisions from the live state
    rows += [health_live(rng) for _ in range(32)]
    rows += persist_edges(rng) + probation_edges(rng) + live_runs(rng) + live_counts(rng)
    return rows


def live_counts(rng):
    """A decision that leaves one channel's persistence or probation count at a chosen value,
    then a decision from the live state that uses that count."""
    rows = []
    for chan in range(NUM_CHAN):
        others = [ACTIVE] * NUM_CHAN
        # the live persistence limit is the reset value of 3
        for count in (0, 1, 2, 4, 8, 16, 32, 64, 128):
            d = Decision(rng)
            d.state = list(others)
            d.persist_limit = 255
            if count == 0:
                # a suspect channel that agrees keeps no count
                d.state[chan] = SUSPECT
                d.persist[chan] = rng.randrange(1, 256)
            else:
                d.demand_attr = 1 << chan
                d.demand_major = 0xF ^ (1 << chan)
            if count > 1:
                d.state[chan] = SUSPECT
                d.persist[chan] = count - 1
            live = health_live(rng)
            live.rx = [(1 << 11) | (1 << 10)] * NUM_CHAN
            live.hash_attr = 0
            live.isolate = live.resync = live.restart = 0
            live.demand_attr = 1 << chan
            live.demand_major = 0xF ^ (1 << chan)
            live.input_attr = live.analog_attr = 0
            rows += [d, live]
        # without a majority a probation count is kept as it is
        for count in (0, 1, 2, 4, 5, 8, 10, 15):
            d = Decision(rng)
            d.state = list(others)
            if count:
                d.state[chan] = PROBATION
                d.probation[chan] = count - 1
            else:
                d.state[chan] = RESYNC
                d.committed = 1
                d.resync_chan = chan
            live = health_live(rng)
            live.rx = [(1 << 11) | (1 << 10)] * NUM_CHAN
            live.hash_attr = live.demand_attr = live.input_attr = live.analog_attr = 0
            live.isolate = live.resync = live.restart = 0
            live.demand_major = 0xF
            live.hash_major = 0xF if count in (1, 2, 4, 8) else 1 << chan
            rows += [d, live]
    return rows


def persist_edges(rng):
    """Each channel against the persistence limit, with the compare decided at each bit."""
    rows = []
    for chan in range(NUM_CHAN):
        # suspect: persist + 1 and the limit differ first at one bit, in both orders
        for bit in range(8):
            base = rng.randrange(2, 256)
            for limit, count in ((base, base ^ (1 << bit)), (base ^ (1 << bit), base)):
                if count == 0 or limit == 0:
                    continue
                d = Decision(rng)
                d.state = [ACTIVE] * NUM_CHAN
                d.state[chan] = SUSPECT
                d.persist = [rng.getrandbits(8) for _ in range(NUM_CHAN)]
                d.persist[chan] = count - 1
                d.persist_limit = limit
                d.demand_attr = 1 << chan
                d.demand_major = 0xF ^ (1 << chan)
                rows.append(d)
        # saturation and equality
        for count, limit in ((256, 255), (255, 255), (5, 5)):
            d = Decision(rng)
            d.state = [ACTIVE] * NUM_CHAN
            d.state[chan] = SUSPECT
            d.persist[chan] = count - 1
            d.persist_limit = limit
            d.input_attr = 1 << chan
            rows.append(d)
        # active with a disagreement, limits about one
        for limit in [0, 1, 2, 3] + [1 << b for b in range(2, 8)] + [0xFF, 0x81]:
            d = Decision(rng)
            d.state = [ACTIVE] * NUM_CHAN
            d.persist_limit = limit
            d.analog_attr = 1 << chan
            rows.append(d)
    return rows


def probation_edges(rng):
    """Each channel's probation count about the end of probation, beside voters and alone."""
    rows = []
    for chan in range(NUM_CHAN):
        for count in (0, 1, 2, 3, 4, 7, 8, 14, 15, 16, 17, 19, 23, 24, 31):
            d = Decision(rng)
            d.state = [ACTIVE] * NUM_CHAN
            d.state[chan] = PROBATION
            d.state[(chan + 1) % NUM_CHAN] = rng.choice([ACTIVE, SUSPECT, PROBATION])
            d.probation = [rng.randrange(32) for _ in range(NUM_CHAN)]
            d.probation[chan] = count
            rows.append(d)
        for count in (0, 7, 15, 16, 31):
            d = Decision(rng)
            d.probation = [rng.randrange(32) for _ in range(NUM_CHAN)]
            d.probation[chan] = count
            rows.append(d)
    return rows


def live_runs(rng):
    """A drawn decision that commits a live state, then one to three decisions from it."""
    rows = []
    for _ in range(24):
        rows.append(health_random(rng, rng.choice(SCENARIOS)))
        rows += [health_live(rng) for _ in range(rng.randrange(1, 4))]
    return rows


SCENARIOS = ['startup', 'degraded', 'operating', 'operating', 'mixed']


def candidates(count, seed):
    """Candidate rows as (vote, health_in, health_cfg, health_state) packed pairs."""
    rng = random.Random(seed)
    # The peer trip words come from a stream of their own, and the peer rows take the place
    # of the last drawn words, so that the health candidates stay those of the older table.
    peer_rng = random.Random(seed + 1)
    directed = vote_directed(rng)
    drawn = [vote_random(rng, peer_rng) for _ in range(count - len(directed))]
    peer = vote_peer(peer_rng)
    votes = directed + peer + drawn[:count - len(directed) - len(peer)]
    decisions = health_directed(rng)
    for i in range(count - len(decisions)):
        if i % 8 == 7:
            decisions.append(health_live(rng))
        else:
            decisions.append(health_random(rng, SCENARIOS[i % len(SCENARIOS)]))
    # The loads come from a stream of their own, so that every other field of the health
    # candidates stays that of the table before the load.
    add_loads(random.Random(seed + 2), decisions[:count])
    return votes[:count], [d.rows() for d in decisions[:count]]


# selection

def select(unit, netlist, liberty, rows, jobs):
    """Indices of the rows kept, in the order they were chosen, for one unit."""
    import numpy as np
    import stuck_at  # noqa: E402

    net = stuck_at.Netlist(netlist, liberty)
    faults = [(line, model) for line, _ in net.sites for model in (0, 1)]
    table = [stuck_at.split_row(unit, row) for row in rows]
    found = stuck_at.sequence_detection(unit, net, table, faults, jobs)
    # Each fault is wanted in COVER kept rows, since a kept row starts from another state
    # in the table than in the candidate run.
    wanted = np.where(found.any(axis=1), COVER, 0)
    kept = []
    while len(kept) < len(rows):
        gains = found[wanted > 0].sum(axis=0)
        gains[kept] = 0
        best = int(np.argmax(gains))
        if gains[best] == 0:
            break
        kept.append(best)
        wanted -= found[:, best] & (wanted > 0)
    if unit == 'health':
        kept = with_predecessors(kept, [row[3] >> 101 == 0 for row in table])
        extra = bank_rows(net, table, kept[:MAX_ROWS])
        kept = [i for i in kept if i not in extra][:MAX_ROWS - len(extra)] + extra
    kept = kept[:MAX_ROWS]
    print(f'{unit}: {len(rows)} candidates show {int(found.any(axis=1).sum())} of '
          f'{len(faults)} faults, {len(kept)} rows kept', file=sys.stderr)
    return kept


def with_predecessors(kept, live):
    """kept with the rows before each row from the live state, back to the decision that
    left that state, each ahead of the row that needs it."""
    closed = []
    for index in kept:
        chain = [index]
        while chain[-1] > 0 and live[chain[-1]]:
            chain.append(chain[-1] - 1)
        closed += [i for i in reversed(chain) if i not in closed]
    return closed


def bank_pairs(values):
    """Rows by (bank bit, value) pairs, the pair set where the row's bank holds that value."""
    import numpy as np
    return np.concatenate([~values, values], axis=1)


def bank_rows(net, table, kept):
    """Candidates that give the bank values that the kept rows lack."""
    import stuck_at  # noqa: E402

    pairs = bank_pairs(stuck_at.bank_values(net, table))
    lacking = ~pairs[kept].any(axis=0) & pairs.any(axis=0)
    extra = []
    while lacking.any():
        gains = pairs[:, lacking].sum(axis=1)
        best = int(gains.argmax())
        extra.append(best)
        lacking &= ~pairs[best]
    print(f'health: {len(extra)} more rows kept for bank values, '
          f'{int(pairs.any(axis=0).sum())} of {pairs.shape[1]} bank values occur in the '
          f'candidates', file=sys.stderr)
    return extra


def exchange_rows(netlist, liberty, table):
    """Table rows that end with an exchange pair, so that every bank bit holds both values
    on the held clock of some pair."""
    import numpy as np
    import stuck_at  # noqa: E402

    net = stuck_at.Netlist(netlist, liberty)
    rows = [(0, health_in, cfg, state, 0) for _, (health_in, _), (cfg, _), (state, _) in table]
    pairs = bank_pairs(stuck_at.bank_values(net, rows))
    lacking = pairs.any(axis=0)
    chosen = []
    while lacking.any():
        gains = pairs[:, lacking].sum(axis=1)
        best = int(gains.argmax())
        chosen.append(best)
        lacking &= ~pairs[best]
    bits = pairs.shape[1] // 2
    both = pairs[:, :bits].any(axis=0) & pairs[:, bits:].any(axis=0)
    print(f'health: {len(chosen)} exchange rows, {int(both.sum())} of {bits} bank bits take '
          f'both values in the table', file=sys.stderr)
    if not both.all():
        sys.exit(f'bank bits {list(np.flatnonzero(~both))} hold one value in every table row')
    return sorted(chosen)


def power_of_two(count):
    size = 1
    while size < count:
        size *= 2
    return size


def assemble(votes, healths, vote_kept, health_kept, size):
    assert size <= MAX_ROWS and size == power_of_two(size), 'the table index is eight bits wide'
    assert max(len(vote_kept), len(health_kept)) <= size

    # the rows keep their candidate order, in which a row from the live state follows the
    # decision that left that state
    def fill(kept, total):
        rest = [i for i in range(total) if i not in set(kept)]
        return sorted((kept + rest)[:size])

    vote_rows = [votes[i] for i in fill(vote_kept, len(votes))]
    health_rows = [healths[i] for i in fill(health_kept, len(healths))]
    return [(v,) + h for v, h in zip(vote_rows, health_rows)]


def render(table, exchanges, selected):
    last = len(table) - 1
    how = ('rows and exchange pairs chosen by fault simulation of the synthesized copies A '
           '(make selftest-table)' if selected else
           f'rows in candidate order, without fault simulation, an exchange pair every '
           f'{XCHG_EVERY} rows')
    lines = [
        '// generated by rtl/gen/selftest_table.py, do not edit',
        f'// {how}',
        '`include "ery_assert.svh"',
        '',
        'module ery_selftest_table',
        '  import ery_pkg::*;',
        '(',
        '    input  logic          [7:0] index_i,',
        '    output logic          [7:0] last_o,',
        '    output vote_in_t            vote_o,',
        '    output health_in_t          health_in_o,',
        '    output health_cfg_t         health_cfg_o,',
        '    output health_state_t       health_state_o,',
        '    output logic                health_xchg_o',
        ');',
        '',
        f"  assign last_o = 8'd{last};",
        '',
        '  always_comb begin',
        "    vote_o         = '0;",
        "    health_in_o    = '0;",
        "    health_cfg_o   = '0;",
        "    health_state_o = '0;",
        "    health_xchg_o  = 1'b0;",
        '    case (index_i)',
    ]
    for index, row in enumerate(table):
        values = [f"{size}'h{value:0{(size + 3) // 4}x}" for value, size in row]
        lines += [
            f"      8'd{index}: begin",
            f"        vote_o         = vote_in_t'({values[0]});",
            f"        health_in_o    = health_in_t'({values[1]});",
            f"        health_cfg_o   = health_cfg_t'({values[2]});",
            f"        health_state_o = health_state_t'({values[3]});",
        ]
        if index in exchanges:
            lines.append("        health_xchg_o  = 1'b1;")
        lines += [
            '      end',
        ]
    lines += [
        '      default: ;',
        '    endcase',
        '  end',
        '',
        '  // the rows follow the struct layouts that the script was written for',
    ]
    names = ('vote_in_t', 'health_in_t', 'health_cfg_t', 'health_state_t')
    labels = ('VoteIn', 'HealthIn', 'HealthCfg', 'HealthState')
    for name, label, (_, size) in zip(names, labels, table[0]):
        lines.append(f'  `ERY_ASSERT_INIT({label}Width_A, $bits({name}) == {size})')
    lines += ['', 'endmodule']
    return '\n'.join(lines) + '\n'


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--candidates', type=int, default=CANDIDATES)
    parser.add_argument('--seed', type=int, default=SEED)
    parser.add_argument('--select', nargs=2, metavar=('VOTER_NETLIST', 'HEALTH_NETLIST'),
                        help='synthesized copy A of each unit, for fault-directed selection')
    parser.add_argument('--liberty', help='cell library of the netlists')
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('--rows', type=int, default=MAX_ROWS, help='table rows, a power of two')
    parser.add_argument('-o', '--output', default='rtl/ery_selftest_table.sv')
    args = parser.parse_args()

    votes, healths = candidates(args.candidates, args.seed)
    if args.select:
        here = os.path.dirname(os.path.abspath(__file__))
        sys.path.insert(0, os.path.join(here, '..', '..', 'dv', 'selftest'))
        vote_kept = select('voter', args.select[0], args.liberty, votes, args.jobs)
        health_kept = select('health', args.select[1], args.liberty, healths, args.jobs)
    else:
        vote_kept = list(range(64))
        health_kept = list(range(64))
    table = assemble(votes, healths, vote_kept, health_kept, args.rows)
    if args.select:
        exchanges = exchange_rows(args.select[1], args.liberty, table)
    else:
        exchanges = list(range(XCHG_EVERY - 1, len(table), XCHG_EVERY))
    with open(args.output, 'w') as handle:
        handle.write(render(table, set(exchanges), bool(args.select)))


if __name__ == '__main__':
    main()
