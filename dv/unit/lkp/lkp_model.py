"""Reference model of the lookup tables, written from the interface specification."""

import random

KEY_W = 41
ACT_W = 121
KEY_MASK = (1 << KEY_W) - 1
ACT_MASK = (1 << ACT_W) - 1

KEY_SRC_LSB = 34
KEY_TYPE_LSB = 39
TYPE_CAN, TYPE_ETH, TYPE_UDP = 0, 1, 2

EXACT_ROWS = 2048
TERN_ENTRIES = 64
NUM_DEFAULT = 24
NUM_PORT = 20
PORT_ETH0 = 16

HIT_NONE, HIT_EXACT, HIT_TERN, HIT_DEFAULT = 0, 1, 2, 3

OP_NONE, OP_WRITE, OP_READ, OP_INVALIDATE = 0, 1, 2, 3
TGT_EXACT, TGT_TERN, TGT_DEFAULT = 0, 1, 2

# type and source bits are compared whatever the mask says
FORCED_MASK = ((1 << 7) - 1) << KEY_SRC_LSB


def crc_hash(key, poly, init):
    crc = init
    for bit in range(KEY_W - 1, -1, -1):
        feedback = ((crc >> 15) & 1) ^ ((key >> bit) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= poly
    return crc & (EXACT_ROWS - 1)


def hash0(key):
    return crc_hash(key, 0x1021, 0xFFFF)


def hash1(key):
    return crc_hash(key, 0x8005, 0x0000)


def exact_index(way, slot, row):
    return way * 4096 + slot * 2048 + row


def candidates(key):
    """The four slots a key can sit in, in priority order."""
    rows = (hash0(key), hash1(key))
    return [exact_index(way, slot, rows[way]) for way in (0, 1) for slot in (0, 1)]


def make_key(key_type, source, field):
    return (key_type << KEY_TYPE_LSB) | (source << KEY_SRC_LSB) | (field & ((1 << 34) - 1))


def key_source(key):
    return (key >> KEY_SRC_LSB) & 0x1F


def key_type(key):
    return (key >> KEY_TYPE_LSB) & 0x3


def default_index(key):
    source = key_source(key)
    if source >= NUM_PORT:
        return None
    if key_type(key) == TYPE_CAN and source >= PORT_ETH0:
        return NUM_PORT + source - PORT_ETH0
    return source


def random_key(rng=random, sources=range(NUM_PORT), types=(TYPE_CAN, TYPE_ETH, TYPE_UDP)):
    return make_key(rng.choice(types), rng.choice(list(sources)), rng.getrandbits(34))


def random_action(rng=random):
    return rng.getrandbits(ACT_W) | 1  # never all zero, so a hit is told from no route


class Entry:
    __slots__ = ("valid", "key", "mask", "action")

    def __init__(self, valid=0, key=0, mask=0, action=0):
        self.valid = valid
        self.key = key
        self.mask = mask
        self.action = action

    def as_tuple(self):
        return (self.valid, self.key, self.mask, self.action)

    def __repr__(self):
        return f"Entry(v={self.valid}, key={self.key:#x}, mask={self.mask:#x}, act={self.action:#x})"


EMPTY = Entry()


class LookupModel:
    def __init__(self):
        self.exact = {}
        self.tern = {}
        self.default = {}

    def _table(self, target):
        return {TGT_EXACT: self.exact, TGT_TERN: self.tern, TGT_DEFAULT: self.default}.get(target)

    @staticmethod
    def in_range(target, index):
        limit = {TGT_EXACT: 2 * 4096, TGT_TERN: TERN_ENTRIES, TGT_DEFAULT: NUM_DEFAULT}.get(target, 0)
        return index < limit

    def effect(self, op, target, index, key, mask, action):
        """The entry a command leaves behind, or None when it changes nothing."""
        if not self.in_range(target, index):
            return None
        if op == OP_WRITE:
            if target == TGT_EXACT:
                return Entry(1, key, 0, action)
            if target == TGT_TERN:
                return Entry(1, key, mask, action)
            return Entry(1, 0, 0, action)
        if op == OP_INVALIDATE:
            return Entry()
        return None

    def apply(self, op, target, index, key, mask, action):
        entry = self.effect(op, target, index, key, mask, action)
        if entry is not None:
            self._table(target)[index] = entry

    def read(self, target, index):
        """Entry fields as returned by a read command (valid, key, mask, action)."""
        if not self.in_range(target, index):
            return EMPTY.as_tuple()
        return self._table(target).get(index, EMPTY).as_tuple()

    def entry(self, target, index, override=None):
        if override is not None and override[0] == target and override[1] == index:
            return override[2]
        return self._table(target).get(index, EMPTY)

    def lookup(self, key, override=None):
        """Hit kind and action for a key; override = (target, index, Entry) applied on top."""
        for index in candidates(key):
            entry = self.entry(TGT_EXACT, index, override)
            if entry.valid and entry.key == key:
                return HIT_EXACT, entry.action
        for index in range(TERN_ENTRIES):
            entry = self.entry(TGT_TERN, index, override)
            if entry.valid and ((key ^ entry.key) & (entry.mask | FORCED_MASK)) == 0:
                return HIT_TERN, entry.action
        index = default_index(key)
        if index is not None:
            entry = self.entry(TGT_DEFAULT, index, override)
            if entry.valid:
                return HIT_DEFAULT, entry.action
        return HIT_NONE, 0


class CuckooPlacer:
    """Software-style placement: a free candidate slot, else a breadth-first relocation path."""

    def __init__(self, max_depth=8):
        self.slot_key = {}
        self.key_slot = {}
        self.max_depth = max_depth
        self.relocations = 0

    def plan(self, key):
        """Moves (key, new_index) to run in order; the last one places the new key."""
        start = candidates(key)
        for index in start:
            if index not in self.slot_key:
                return [(key, index)]
        parent = {index: None for index in start}
        frontier = list(start)
        for _ in range(self.max_depth):
            next_frontier = []
            for index in frontier:
                occupant = self.slot_key[index]
                for alternative in candidates(occupant):
                    if alternative == index or alternative in parent:
                        continue
                    parent[alternative] = index
                    if alternative not in self.slot_key:
                        return self._unwind(key, alternative, parent)
                    next_frontier.append(alternative)
            frontier = next_frontier
        return None

    def _unwind(self, key, free_index, parent):
        moves = []
        target = free_index
        source = parent[target]
        while source is not None:
            moves.append((self.slot_key[source], target))
            target = source
            source = parent[target]
        moves.append((key, target))
        return moves

    def commit(self, moves):
        for key, index in moves:
            old = self.key_slot.get(key)
            if old is not None and self.slot_key.get(old) == key:
                del self.slot_key[old]
                self.relocations += 1
            self.slot_key[index] = key
            self.key_slot[key] = index
