import random
from dataclasses import dataclass, field

KEY_W = 41
ACT_W = 121
ENTRY_W = 163

KEY_TYPE_CAN = 0
KEY_TYPE_ETH = 1
KEY_TYPE_UDP = 2

EXACT_ROWS = 2048
EXACT_SLOTS = 4 * EXACT_ROWS
TERN_ENTRIES = 64
NUM_DEFAULT = 24
NUM_STATE = 4184
NUM_SEC_PROF = 16
NUM_KEY = 64
NUM_PORT = 20
NUM_CAN = 16
PORT_ETH0 = 16

# key fields that a ternary mask cannot hide: type and source port
KEY_FORCED_MASK = ((1 << 7) - 1) << 34

HIT_NONE = 0
HIT_EXACT = 1
HIT_TERN = 2
HIT_DEFAULT = 3


# row hashes

def crc16_bits(value, width, poly, init):
    crc = init
    for bit_index in range(width - 1, -1, -1):
        feedback = ((crc >> 15) & 1) ^ ((value >> bit_index) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= poly
    return crc


def hash0(key):
    return crc16_bits(key, KEY_W, 0x1021, 0xFFFF) & (EXACT_ROWS - 1)


def hash1(key):
    return crc16_bits(key, KEY_W, 0x8005, 0x0000) & (EXACT_ROWS - 1)


def exact_index(way, slot, row):
    return way * 4096 + slot * 2048 + row


def exact_index_fields(index):
    return index >> 12, (index >> 11) & 1, index & (EXACT_ROWS - 1)


def candidate_slots(key):
    return [exact_index(0, 0, hash0(key)), exact_index(0, 1, hash0(key)),
            exact_index(1, 0, hash1(key)), exact_index(1, 1, hash1(key))]


# keys

def can_key(source, bus, ide, ident):
    assert 0 <= source < NUM_PORT and 0 <= bus < 16
    return ((KEY_TYPE_CAN << 39) | (source << 34) | (bus << 30) | (int(ide) << 29)
            | (ident & ((1 << 29) - 1)))


def eth_key(source, vid, ethertype):
    return (KEY_TYPE_ETH << 39) | (source << 34) | ((vid & 0xFFF) << 16) | (ethertype & 0xFFFF)


def udp_key(source, vid, dport):
    return (KEY_TYPE_UDP << 39) | (source << 34) | ((vid & 0xFFF) << 16) | (dport & 0xFFFF)


def key_type(key):
    return (key >> 39) & 3


def key_source(key):
    return (key >> 34) & 0x1F


def default_index(key):
    source = key_source(key)
    if key_type(key) == KEY_TYPE_CAN and source >= PORT_ETH0:
        return 20 + source - PORT_ETH0
    return source


# actions

ACTION_FIELDS = (
    ("dest", 0, 20),
    ("can_id_en", 20, 1),
    ("can_id", 21, 29),
    ("can_ide", 50, 1),
    ("vlan_op", 51, 2),
    ("vid", 53, 12),
    ("pcp", 65, 3),
    ("rate_prof", 68, 4),
    ("sec_prof", 72, 4),
    ("key_idx", 76, 6),
    ("data_id", 82, 16),
    ("delayed", 98, 1),
    ("delay_class", 99, 3),
    ("eth_class", 102, 2),
    ("state_idx", 104, 13),
    ("gen", 117, 4),
)

VLAN_KEEP = 0
VLAN_SET = 1
VLAN_REMOVE = 2


@dataclass
class Action:
    dest: int = 0
    can_id_en: int = 0
    can_id: int = 0
    can_ide: int = 0
    vlan_op: int = 0
    vid: int = 0
    pcp: int = 0
    rate_prof: int = 0
    sec_prof: int = 0
    key_idx: int = 0
    data_id: int = 0
    delayed: int = 0
    delay_class: int = 0
    eth_class: int = 0
    state_idx: int = 0
    gen: int = 0

    def pack(self):
        value = 0
        for name, lsb, width in ACTION_FIELDS:
            field_value = getattr(self, name)
            assert 0 <= field_value < (1 << width), (name, field_value)
            value |= field_value << lsb
        return value

    @classmethod
    def unpack(cls, value):
        return cls(**{name: (value >> lsb) & ((1 << width) - 1)
                      for name, lsb, width in ACTION_FIELDS})


def pack_entry(valid, key, action_bits):
    return int(valid) | (key << 1) | (action_bits << 42)


def unpack_entry(value):
    return value & 1, (value >> 1) & ((1 << KEY_W) - 1), value >> 42


# lookup tables

@dataclass
class ExactSlot:
    valid: bool = False
    key: int = 0
    action: int = 0


@dataclass
class TernEntry:
    valid: bool = False
    value: int = 0
    mask: int = 0
    action: int = 0


@dataclass
class DefaultEntry:
    valid: bool = False
    action: int = 0


@dataclass
class Tables:
    exact: list = field(default_factory=lambda: [ExactSlot() for _ in range(EXACT_SLOTS)])
    tern: list = field(default_factory=lambda: [TernEntry() for _ in range(TERN_ENTRIES)])
    default: list = field(default_factory=lambda: [DefaultEntry() for _ in range(NUM_DEFAULT)])

    def lookup(self, key):
        for index in candidate_slots(key):
            slot = self.exact[index]
            if slot.valid and slot.key == key:
                return HIT_EXACT, slot.action
        for entry in self.tern:
            if not entry.valid:
                continue
            mask = entry.mask | KEY_FORCED_MASK
            if (key ^ entry.value) & mask == 0:
                return HIT_TERN, entry.action
        entry = self.default[default_index(key)]
        if entry.valid:
            return HIT_DEFAULT, entry.action
        return HIT_NONE, 0


# software placement of exact entries over the four candidate slots

class CuckooPlacer:
    """Keeps the software's view of the exact table and emits the table
    commands that place a key, moving residents along a path when every
    candidate slot is taken."""

    def __init__(self, rng=None, max_depth=4):
        self.owner = {}
        self.rng = rng or random.Random(0)
        self.max_depth = max_depth

    def slot_of(self, key):
        for index, owner in self.owner.items():
            if owner == key:
                return index
        return None

    def place(self, key):
        """Returns a list of ("move", key, from, to) and ("write", key, to)
        steps, or None when no path was found."""
        free = [index for index in candidate_slots(key) if index not in self.owner]
        if free:
            target = self.rng.choice(free)
            self.owner[target] = key
            return [("write", key, target)]
        path = self._find_path(key)
        if path is None:
            return None
        steps = []
        for resident, source, target in reversed(path):
            steps.append(("move", resident, source, target))
            del self.owner[source]
            self.owner[target] = resident
        target = path[0][1]
        self.owner[target] = key
        steps.append(("write", key, target))
        return steps

    def _find_path(self, key):
        # breadth-first over slot moves: each path element frees its source
        frontier = [(index, []) for index in candidate_slots(key)]
        seen = set(index for index, _ in frontier)
        for _ in range(self.max_depth):
            next_frontier = []
            for index, path in frontier:
                resident = self.owner[index]
                for alternative in candidate_slots(resident):
                    if alternative == index or alternative in seen:
                        continue
                    step = path + [(resident, index, alternative)]
                    if alternative not in self.owner:
                        return step
                    seen.add(alternative)
                    next_frontier.append((alternative, step))
            frontier = next_frontier
        return None

    def remove(self, key):
        index = self.slot_of(key)
        if index is not None:
            del self.owner[index]
        return index
