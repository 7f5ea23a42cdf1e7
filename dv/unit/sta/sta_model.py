"""Reference model of the order-and-state unit, written from the commit rules."""

from dataclasses import dataclass, field

NUM_CHAN = 5
CHAN_CAN = 4
NUM_CAN = 16
NUM_PORT = 20
ROQ_DEPTH = [64, 64, 64, 64, 32]
ROQ_IDX_W = 6

KEY_W = 41
KEY_SRC_LSB = 34
KEY_TYPE_LSB = 39
TYPE_CAN = 0
TYPE_ETH = 1
TYPE_UDP = 2

STAMP_W = 66
CELL_IDX_W = 12
LEN_W = 11
REASON_W = 4
PORT_W = 5
ACT_W = 121
TAG_W = 9

HIT_NONE = 0
HIT_EXACT = 1
HIT_TERN = 2
HIT_DEFAULT = 3

RSN_NONE = 0
RSN_NO_ROUTE = 1
RSN_RATE = 2
RSN_MAC = 3
RSN_FRESHNESS = 4
RSN_REPLACED = 5
RSN_RX_ERROR = 6
RSN_TUN_FORMAT = 7
RSN_LENGTH = 8
RSN_SHORT_SECURED = 9
RSN_INVALID_KEY = 10
RSN_BUF_FULL = 11
RSN_ROQ_FULL = 12

NUM_STATE = 4184
STATE_IDX_W = 13
GEN_W = 4
FRESH_W = 64
FRESH_MASK = (1 << FRESH_W) - 1
MAC_LEN_W = 5
FRESH_LEN_W = 3
FRESH_BITS_W = 6
WINDOW_W = 32
TIME_W = 64

ST_OP_INIT = 1
ST_OP_READ = 2

NUM_PROF = 16
RATE_OFF = 0
RATE_BUCKET_BYTES = 1
RATE_BUCKET_PDUS = 2
RATE_INTERVAL = 3
RATE_MODE_W = 2
RATE_COST_W = 32
RATE_BURST_W = 32
FRAC_W = 16
START_NS_BITS = 48
TIME_MASK = (1 << TIME_W) - 1

KIND_ETH = 0
KIND_PDU = 1

# action fields: name -> (lsb, width)
ACTION_FIELDS = {
    "dest": (0, 20),
    "can_id_en": (20, 1),
    "can_id": (21, 29),
    "can_ide": (50, 1),
    "vlan_op": (51, 2),
    "vid": (53, 12),
    "pcp": (65, 3),
    "rate_prof": (68, 4),
    "sec_prof": (72, 4),
    "key_idx": (76, 6),
    "data_id": (82, 16),
    "delayed": (98, 1),
    "delay_class": (99, 3),
    "eth_class": (102, 2),
    "state_idx": (104, 13),
    "gen": (117, 4),
}

# enqueue entry fields: name -> (lsb, width)
ENQ_FIELDS = {
    "handle": (0, 12),
    "kind": (12, 1),
    "len": (13, 11),
    "ide": (24, 1),
    "id": (25, 29),
    "vlan_op": (54, 2),
    "vid": (56, 12),
    "pcp": (68, 3),
    "eth_class": (71, 2),
    "source": (73, 5),
}

CAN_PORT_MASK = (1 << NUM_CAN) - 1
PORT_MASK = (1 << NUM_PORT) - 1


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack(fields, layout):
    word = 0
    for name, value in fields.items():
        lsb, width = layout[name]
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word |= value << lsb
    return word


def unpack(word, layout):
    return {name: bits(word, lsb, width) for name, (lsb, width) in layout.items()}


def make_key(key_type, source, low_bits):
    assert 0 <= low_bits < (1 << 34)
    return (key_type << KEY_TYPE_LSB) | (source << KEY_SRC_LSB) | low_bits


def key_type(key):
    return bits(key, KEY_TYPE_LSB, 2)


def key_source(key):
    return bits(key, KEY_SRC_LSB, PORT_W)


def channel_of_source(source):
    return CHAN_CAN if source < NUM_CAN else source - NUM_CAN


@dataclass
class Profile:
    mode: int = RATE_OFF
    cost: int = 0
    burst: int = 0


@dataclass
class SecProfile:
    """Security profile as the unit receives it, already limited to range."""

    mac_len: int = 3
    fresh_len: int = 0
    fresh_bits: int = 0
    window: int = 0


@dataclass
class SecPdu:
    """What the sender put into a secured PDU: its full freshness value and
    whether the MAC bytes were damaged on the way."""

    value: int
    damaged: bool = False


def candidate(reference, received, fresh_bits):
    """Smallest value above the reference whose low bits are the received bits."""
    span = 1 << fresh_bits
    step = (received - (reference + 1)) % span
    return (reference + 1 + step) & FRESH_MASK


def received_bits(value, fresh_bits):
    return value & ((1 << fresh_bits) - 1)


@dataclass
class RateResult:
    passed: bool
    stored: int
    kind: str  # off, over, idle, late, ahead, full


def signed_diff(a, b):
    """a - b modulo 2^64, as a signed number."""
    diff = (a - b) & TIME_MASK
    return diff - (1 << TIME_W) if diff >> (TIME_W - 1) else diff


def rate_time(start_stamp, start_frac=0):
    """Time of a start stamp in the rate unit: 48 bits of ns and 16 bits of fraction."""
    return ((start_stamp & ((1 << START_NS_BITS) - 1)) << FRAC_W) | start_frac


def rate_cost(profile, length):
    """Cost c and burst tau of one PDU, both in 2^-16 ns."""
    if profile.mode == RATE_BUCKET_BYTES:
        return length * profile.cost, profile.burst << FRAC_W
    if profile.mode == RATE_BUCKET_PDUS:
        return profile.cost, profile.burst << FRAC_W
    return profile.cost, profile.cost


def rate_check(profile, length, start_stamp, stored, start_frac=0):
    """Virtual-time bucket: decision and the stored time after it."""
    if profile.mode == RATE_OFF:
        return RateResult(True, stored, "off")
    t = rate_time(start_stamp, start_frac)
    cost, tau = rate_cost(profile, length)
    if cost > tau:
        return RateResult(False, stored, "over")
    current = stored
    idle = signed_diff(current, t + tau) > 0
    if idle:
        current = t
    if signed_diff(current, t + tau - cost) > 0:
        return RateResult(False, stored, "full")
    if idle:
        kind = "idle"
    elif signed_diff(current, t) > 0:
        kind = "ahead"
    else:
        kind = "late"
    base = current if signed_diff(current, t) > 0 else t
    return RateResult(True, (base + cost) & TIME_MASK, kind)


@dataclass
class Entry:
    """One reorder entry as the ingress built it, plus its lookup result."""

    chan: int
    index: int
    key: int
    start: int = 0  # start stamp sent with the key
    frac: int = 0  # fraction of the start stamp
    pdu: tuple = None  # (handle_valid, handle, length, reason)
    end: tuple = None  # (reason, stamp)
    hit: int = None
    action: int = None
    last_input: int = 0  # cycle of the latest of its messages and result
    sec: SecPdu = None  # sender's freshness and MAC state of a secured PDU
    mac_requests: int = 0
    mac_results: int = 0
    arrived: int = 0  # cycle of its key message
    first_request: int = None  # cycle its first MAC request was seen

    def complete(self):
        return self.pdu is not None and self.end is not None and self.hit is not None


@dataclass
class Outcome:
    accept: bool
    reason: int
    source: int
    state_idx: int
    dest: int = 0
    entry: int = 0
    delayed: int = 0
    delay_class: int = 0
    stamp: int = 0
    ref: tuple = None  # (handle, count) when a handle was stored
    rate: RateResult = None  # when the rate check ran
    fresh: int = None  # candidate of a secured PDU that reached the freshness check


@dataclass
class StateModel:
    """Route state as a plain array, updated in commit order."""

    rows: dict = field(default_factory=dict)

    def get(self, index):
        return self.rows.get(index, (0, 0, 0))

    def init(self, index, fresh, rate_time):
        _, _, gen = self.get(index)
        self.rows[index] = (fresh, rate_time, (gen + 1) % (1 << GEN_W))

    def gen(self, index):
        return self.get(index)[2]

    def fresh(self, index):
        return self.get(index)[0]

    def set_fresh(self, index, value):
        _, rate_time_value, gen = self.get(index)
        self.rows[index] = (value, rate_time_value, gen)

    def time(self, index):
        return self.get(index)[1]

    def set_time(self, index, rate_time_value):
        fresh, _, gen = self.get(index)
        self.rows[index] = (fresh, rate_time_value, gen)


def ingress_reason(entry):
    pdu_reason = entry.pdu[3]
    return pdu_reason if pdu_reason != RSN_NONE else entry.end[0]


def is_secured(entry):
    action = unpack(entry.action, ACTION_FIELDS)
    return key_type(entry.key) == TYPE_CAN and action["sec_prof"] != 0


def commit(entry, state, profiles, sec_profiles=None, keys_loaded=None):
    """Outcome of one entry at its commit, against the route state as it is then.

    The checks run in the order of the specification. An accepted entry
    writes its rate time and, when secured, its freshness.
    """
    handle_valid, handle, length, _ = entry.pdu
    action = unpack(entry.action, ACTION_FIELDS)
    ktype = key_type(entry.key)
    source = key_source(entry.key)
    hit = entry.hit != HIT_NONE
    state_idx = action["state_idx"] if hit else 0

    dest = action["dest"]
    if ktype in (TYPE_ETH, TYPE_UDP):
        dest &= PORT_MASK & ~CAN_PORT_MASK

    reason = ingress_reason(entry)
    if reason == RSN_NONE and not hit:
        reason = RSN_NO_ROUTE
    if reason == RSN_NONE and dest == 0:
        reason = RSN_NO_ROUTE
    if reason == RSN_NONE and action["gen"] != state.gen(action["state_idx"]):
        reason = RSN_REPLACED
    index = action["state_idx"]
    fresh = None
    if reason == RSN_NONE and is_secured(entry):
        # a PDU whose data was not stored cannot be verified and fails closed
        sec = sec_profiles[action["sec_prof"]]
        if not handle_valid:
            reason = RSN_MAC
        elif length < sec.fresh_len + sec.mac_len:
            reason = RSN_SHORT_SECURED
        elif action["key_idx"] not in keys_loaded:
            reason = RSN_INVALID_KEY
        else:
            committed = state.fresh(index)
            fresh = candidate(committed, received_bits(entry.sec.value, sec.fresh_bits),
                              sec.fresh_bits)
            if (fresh - committed) & FRESH_MASK > sec.window:
                reason = RSN_FRESHNESS
            elif fresh != entry.sec.value or entry.sec.damaged:
                reason = RSN_MAC
    rate = None
    if reason == RSN_NONE:
        rate = rate_check(profiles[action["rate_prof"]], length, entry.start, state.time(index), entry.frac)
        if rate.passed:
            state.set_time(index, rate.stored)
        else:
            reason = RSN_RATE
    accept = reason == RSN_NONE
    if accept and fresh is not None:
        state.set_fresh(index, fresh)

    if action["can_id_en"]:
        ide, ident = action["can_ide"], action["can_id"]
    else:
        ide, ident = bits(entry.key, 29, 1), bits(entry.key, 0, 29)
    enq = pack(
        {
            "handle": handle,
            "kind": KIND_PDU if ktype == TYPE_CAN else KIND_ETH,
            "len": length,
            "ide": ide,
            "id": ident,
            "vlan_op": action["vlan_op"],
            "vid": action["vid"],
            "pcp": action["pcp"],
            "eth_class": action["eth_class"],
            "source": source,
        },
        ENQ_FIELDS,
    )
    ref = None
    if handle_valid:
        ref = (handle, bin(dest).count("1") if accept else 0)
    return Outcome(
        accept=accept,
        reason=reason,
        source=source,
        state_idx=state_idx,
        dest=dest,
        entry=enq,
        delayed=action["delayed"],
        delay_class=action["delay_class"],
        stamp=entry.end[1],
        ref=ref,
        rate=rate,
        fresh=fresh,
    )
