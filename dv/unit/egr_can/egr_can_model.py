"""Reference model of one CAN transmit queue, its frames and the frame buffer."""

import re
from pathlib import Path

DEFS_PATH = Path(__file__).resolve().parents[3] / "rtl" / "include" / "cvy_defs.vh"


def parse_defs(path):
    values = {}
    pattern = re.compile(r"localparam\s+(\w+)\s*=\s*([^;]+);")
    for match in pattern.finditer(path.read_text()):
        name, text = match.group(1), match.group(2).strip()
        literal = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
        if literal:
            base = {"b": 2, "d": 10, "h": 16}[literal.group(2)]
            values[name] = int(literal.group(3).replace("_", ""), base)
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)
    return values


D = parse_defs(DEFS_PATH)

CELL_BYTES = D["CELL_BYTES"]
NUM_CELL = D["NUM_CELL"]
CELL_IDX_W = D["CELL_IDX_W"]
CAN_ID_W = D["CAN_ID_W"]
BEAT_BYTES = D["BEAT_W"] // 8
QUEUE_DEPTH = D["CANQ_DEPTH"]
KIND_PDU = D["KIND_PDU"]

CLASSIC_LENGTHS = list(range(9))
FD_LENGTHS = list(range(9)) + [12, 16, 20, 24, 32, 48, 64]
DLC_LENGTHS = list(range(9)) + [12, 16, 20, 24, 32, 48, 64]


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def can_prio(can_id, ide):
    """Bus arbitration value: lower is sent first."""
    if ide:
        return ((can_id >> 18) & 0x7FF) << 19 | 1 << 18 | (can_id & 0x3FFFF)
    return (can_id & 0x7FF) << 19


def tx_id(can_id, ide):
    return can_id & ((1 << CAN_ID_W) - 1) if ide else can_id & 0x7FF


def dlc_for_length(length):
    """Smallest data length code whose length equals the PDU's length."""
    for code, code_length in enumerate(DLC_LENGTHS):
        if code_length == length:
            return code
    raise ValueError(f"{length} is not a CAN length")


def beat_count(length):
    return max(1, -(-length // BEAT_BYTES))


class Frame:
    """One PDU enqueued to the bus, with what the bus must see for it."""

    def __init__(self, seq, can_id, ide, fdf, brs, esi, payload, desc_id, desc_ide, bus, stamp):
        self.seq = seq
        self.can_id = can_id
        self.ide = ide
        self.fdf = fdf
        self.brs = brs
        self.esi = esi
        self.payload = bytes(payload)
        self.desc_id = desc_id
        self.desc_ide = desc_ide
        self.bus = bus
        self.stamp = stamp
        self.handle = None
        self.enq_cycle = None
        self.pop_cycle = None
        self.outcome = None
        self.decrements = 0

    @property
    def length(self):
        return len(self.payload)

    @property
    def prio(self):
        return can_prio(self.can_id, self.ide)

    @property
    def key(self):
        return (self.prio, self.seq)

    def expected_beats(self):
        padded = self.payload + bytes(beat_count(self.length) * BEAT_BYTES - self.length)
        return [padded[i : i + BEAT_BYTES] for i in range(0, len(padded), BEAT_BYTES)]

    def expected_header(self):
        return {
            "id": tx_id(self.can_id, self.ide),
            "ide": self.ide,
            "fdf": self.fdf,
            "brs": self.brs,
            "esi": self.esi,
            "dlc": dlc_for_length(self.length),
        }

    def enq_entry(self, rng):
        entry = field(self.handle, D["ENQ_HANDLE_LSB"], CELL_IDX_W)
        entry |= field(KIND_PDU, D["ENQ_KIND_BIT"], 1)
        entry |= field(self.length, D["ENQ_LEN_LSB"], D["LEN_W"])
        entry |= field(self.ide, D["ENQ_IDE_BIT"], 1)
        entry |= field(self.can_id, D["ENQ_ID_LSB"], CAN_ID_W)
        entry |= field(rng.getrandbits(D["VLAN_OP_W"]), D["ENQ_VLAN_OP_LSB"], D["VLAN_OP_W"])
        entry |= field(rng.getrandbits(D["VID_W"]), D["ENQ_VID_LSB"], D["VID_W"])
        entry |= field(rng.getrandbits(D["PCP_W"]), D["ENQ_PCP_LSB"], D["PCP_W"])
        entry |= field(rng.getrandbits(D["ETH_CLASS_W"]), D["ENQ_CLASS_LSB"], D["ETH_CLASS_W"])
        entry |= field(rng.getrandbits(D["PORT_W"]), D["ENQ_SRC_LSB"], D["PORT_W"])
        return entry

    def descriptor(self):
        desc = field(self.length, D["DESC_LEN_LSB"], D["LEN_W"])
        desc |= field(KIND_PDU, D["DESC_KIND_BIT"], 1)
        desc |= field(self.bus, D["DESC_BUS_LSB"], D["BUS_W"])
        desc |= field(self.desc_ide, D["DESC_IDE_BIT"], 1)
        desc |= field(self.desc_id, D["DESC_ID_LSB"], CAN_ID_W)
        desc |= field(self.fdf, D["DESC_FDF_BIT"], 1)
        desc |= field(self.brs, D["DESC_BRS_BIT"], 1)
        desc |= field(self.esi, D["DESC_ESI_BIT"], 1)
        desc |= field(self.stamp, D["DESC_STAMP_LSB"], 32)
        return desc


def random_id(rng, id_pool=None):
    """An identifier and IDE, sometimes from a small pool to make equal values."""
    if id_pool and rng.random() < 0.5:
        return rng.choice(id_pool)
    ide = rng.random() < 0.5
    can_id = rng.getrandbits(CAN_ID_W)
    if not ide and rng.random() < 0.7:
        can_id &= 0x7FF
    return can_id, int(ide)


def random_frame(rng, seq, id_pool=None, length=None, fdf=None):
    can_id, ide = random_id(rng, id_pool)
    if fdf is None:
        fdf = int(rng.random() < 0.6)
    if length is None:
        length = rng.choice(FD_LENGTHS if fdf else CLASSIC_LENGTHS)
    brs = rng.getrandbits(1) if fdf else 0
    esi = rng.getrandbits(1) if fdf else 0
    if rng.random() < 0.3:
        desc_id, desc_ide = random_id(rng)
    else:
        desc_id, desc_ide = can_id, ide
    payload = bytes(rng.getrandbits(8) for _ in range(length))
    return Frame(
        seq,
        can_id,
        ide,
        fdf,
        brs,
        esi,
        payload,
        desc_id,
        desc_ide,
        rng.randrange(16),
        rng.getrandbits(32),
    )


class FrameBuffer:
    """Cells, links, descriptors and reference counts of the shared buffer."""

    def __init__(self, rng):
        self.rng = rng
        self.free = list(range(NUM_CELL))
        rng.shuffle(self.free)
        self.cell_data = {}
        self.cell_next = {}
        self.cell_owner = {}
        self.desc = {}
        self.refs = {}
        self.chains = {}

    def store(self, frame):
        cells = [self.free.pop(0) for _ in range(max(1, -(-frame.length // CELL_BYTES)))]
        for index, cell in enumerate(cells):
            chunk = frame.payload[index * CELL_BYTES : (index + 1) * CELL_BYTES]
            # bytes past the frame's end hold stale data, which must never show
            stale = bytes(self.rng.getrandbits(8) for _ in range(CELL_BYTES - len(chunk)))
            self.cell_data[cell] = int.from_bytes(chunk + stale, "little")
            if index + 1 < len(cells):
                self.cell_next[cell] = cells[index + 1]
            else:
                self.cell_next[cell] = self.rng.randrange(NUM_CELL)
            self.cell_owner[cell] = cells[0]
        frame.handle = cells[0]
        self.desc[cells[0]] = frame.descriptor()
        self.refs[cells[0]] = 1
        self.chains[cells[0]] = cells

    def read_desc(self, handle):
        if handle not in self.desc:
            raise AssertionError(f"descriptor read of handle {handle}, which holds no frame")
        return self.desc[handle]

    def read_cell(self, cell):
        if cell not in self.cell_owner:
            raise AssertionError(f"read of cell {cell}, which belongs to no frame")
        return self.cell_data[cell], self.cell_next[cell]

    def decrement(self, handle):
        if self.refs.get(handle, 0) <= 0:
            raise AssertionError(f"decrement of handle {handle} with no reference left")
        self.refs[handle] -= 1
        if self.refs[handle] == 0:
            del self.refs[handle]
            del self.desc[handle]
            for cell in self.chains.pop(handle):
                del self.cell_owner[cell]
                del self.cell_data[cell]
                del self.cell_next[cell]
                self.free.insert(self.rng.randrange(len(self.free) + 1), cell)

    def idle(self):
        return not self.refs and len(self.free) == NUM_CELL


def sorted_drain(frames):
    """Order in which frames that wait together leave the queue."""
    return sorted(frames, key=lambda frame: frame.key)


def check_queue_rules(frames, lag):
    """Check drops and send order against the queue rules, allowing for `lag`.

    A frame enqueued in cycle t takes part in the queue from some cycle in
    [t, t + lag], and a pop is seen at most `lag` cycles after it happened.
    Frames are dropped when 32 accepted frames wait, and the head is the
    lowest (priority value, arrival) among the waiting frames.
    """
    problems = []
    ordered = sorted(frames, key=lambda frame: frame.seq)
    accepted = [frame for frame in ordered if frame.outcome == "sent"]

    def waiting_after(frame, cycle):
        return sum(
            1
            for other in accepted
            if other.seq < frame.seq and other.pop_cycle is not None and other.pop_cycle > cycle
        )

    for frame in ordered:
        if frame.outcome == "dropped":
            if waiting_after(frame, frame.enq_cycle) < QUEUE_DEPTH:
                problems.append(
                    f"frame {frame.seq} was dropped with fewer than {QUEUE_DEPTH} frames waiting"
                )
        elif frame.outcome == "sent":
            if waiting_after(frame, frame.enq_cycle + lag) >= QUEUE_DEPTH:
                problems.append(f"frame {frame.seq} was sent although the queue was full")
        else:
            problems.append(f"frame {frame.seq} has no outcome")

    for frame in accepted:
        for other in accepted:
            if (
                other.enq_cycle + lag <= frame.pop_cycle
                and other.pop_cycle > frame.pop_cycle
                and other.key < frame.key
            ):
                problems.append(
                    f"frame {frame.seq} (value {frame.prio:#x}) left before frame {other.seq} "
                    f"(value {other.prio:#x}), which was waiting"
                )
                break
    return problems
