from dataclasses import dataclass, field

from cvy_frames import (MAX_FRAME, MIN_FRAME, CanFrame, CanOut, Pdu, Template, apply_vlan,
                        parse_eth, parse_tunnel)
from cvy_secure import SEC_CFG_BITS, SEC_PASS, SecProfile, key_bytes, verify
from cvy_tables import (HIT_NONE, NUM_CAN, NUM_KEY, NUM_PORT, NUM_SEC_PROF, NUM_STATE, PORT_ETH0,
                        Action, Tables, can_key, eth_key, hash0, hash1, udp_key)

NUM_ETH = 4
NUM_CELL = 4096

# drop reasons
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
RSN_EGR_FULL = 13
NUM_REASON = 14

# registers
REG_ID = 0x0000
REG_VERSION = 0x0004
REG_STATUS = 0x0008
REG_FREE_CELLS = 0x000C
REG_IRQ_STATUS = 0x0010
REG_IRQ_ENABLE = 0x0014
REG_TUN_CFG = 0x0020
REG_TUN_FLUSH = 0x0024
REG_TUN_CTRL = 0x0028
REG_DELAY_BASE = 0x0270
REG_RATE_BASE = 0x0300
REG_RATE_STRIDE = 0x0010
REG_RATE_MODE = 0x00
REG_RATE_COST = 0x04
REG_RATE_BURST = 0x08
REG_SEC_BASE = 0x0500
REG_SEC_STRIDE = 0x0010
REG_SEC_CFG = 0x00
REG_SEC_WINDOW = 0x04
REG_KEY_VALUE0 = 0x0600
REG_KEY_VALUE1 = 0x0604
REG_KEY_VALUE2 = 0x0608
REG_KEY_VALUE3 = 0x060C
REG_KEY_CMD = 0x0610
REG_PORT_BASE = 0x0100
REG_PORT_STRIDE = 0x0040
REG_PORT_SPEED = 0x00
REG_TPL_CTRL = 0x04
REG_TPL_DMAC_LO = 0x08
REG_TPL_DMAC_HI = 0x0C
REG_TPL_SMAC_LO = 0x10
REG_TPL_SMAC_HI = 0x14
REG_TPL_VLAN = 0x18
REG_TPL_IP_SRC = 0x1C
REG_TPL_IP_DST = 0x20
REG_TPL_UDP = 0x24
REG_TPL_IP = 0x28
REG_TBL_CMD = 0x0200
REG_TBL_KEY0 = 0x0210
REG_TBL_KEY1 = 0x0214
REG_TBL_MASK0 = 0x0218
REG_TBL_MASK1 = 0x021C
REG_TBL_ACT0 = 0x0220
REG_TBL_ACT1 = 0x0224
REG_TBL_ACT2 = 0x0228
REG_TBL_ACT3 = 0x022C
REG_TBL_HASH = 0x0230
REG_ST_CMD = 0x0240
REG_ST_FRESH0 = 0x0250
REG_ST_FRESH1 = 0x0254
REG_ST_TIME0 = 0x0258
REG_ST_TIME1 = 0x025C
REG_ST_GEN = 0x0260
REG_DROP_CNT_BASE = 0x0400
REG_TXDROP_CNT_BASE = 0x0480
REG_ACCEPT_CNT = 0x04F0
REG_LOG_COUNT = 0x0800
REG_LOG_LOST = 0x0804
REG_LOG_POP = 0x0808
REG_LOG_ENTRY0 = 0x0810
REG_LOG_ENTRY1 = 0x0814
REG_LOG_ENTRY2 = 0x0818

ID_VALUE = 0x43565947
VERSION_VALUE = 0x00010000

STATUS_INIT_DONE = 1 << 0
STATUS_CMD_BUSY = 1 << 1
STATUS_CMD_VALID = 1 << 2
STATUS_ST_BUSY = 1 << 3
STATUS_KEY_BUSY = 1 << 4
IRQ_DROP_LOGGED = 1 << 0
IRQ_LOG_OVERFLOW = 1 << 1
IRQ_CMD_DONE = 1 << 2
IRQ_TIME_STEP = 1 << 3
IRQ_KEY_DONE = 1 << 4
IRQ_ALL = 0x1F

LOG_DEPTH = 256

RATE_OFF = 0
RATE_BYTES = 1
RATE_PDUS = 2
RATE_INTERVAL = 3
TIME_MASK = (1 << 64) - 1
DELAY_MIN = 500
DELAY_MAX = 20000

TUN_CTRL_ETYPE_EN = 1 << 8
TUN_CTRL_UDP_EN = 1 << 9

TBL_OP_WRITE = 1
TBL_OP_READ = 2
TBL_OP_INVALIDATE = 3
TBL_TGT_EXACT = 0
TBL_TGT_TERN = 1
TBL_TGT_DEFAULT = 2
ST_OP_INIT = 1
ST_OP_READ = 2


def port_reg(port, offset):
    return REG_PORT_BASE + REG_PORT_STRIDE * port + offset


def drop_cnt_reg(reason):
    return REG_DROP_CNT_BASE + 4 * reason


def txdrop_cnt_reg(egress):
    return REG_TXDROP_CNT_BASE + 4 * egress


def tbl_cmd(op, target, index):
    return op | target << 4 | index << 16


def st_cmd(op, index):
    return op | index << 16


def delay_reg(delay_class):
    return REG_DELAY_BASE + 4 * delay_class


def rate_reg(profile, offset):
    return REG_RATE_BASE + REG_RATE_STRIDE * profile + offset


def sec_reg(profile, offset):
    return REG_SEC_BASE + REG_SEC_STRIDE * profile + offset


def key_value_reg(word):
    return REG_KEY_VALUE0 + 4 * word


def rate_time(ns, frac=0):
    """A time stamp in the route state's form: 48 bits of ns, 16 of fraction."""
    return ((ns << 16) | frac) & TIME_MASK


def signed64(value):
    value &= TIME_MASK
    return value - (1 << 64) if value >> 63 else value


# read-write registers: offset -> (reset value, implemented bits)
RW_REGISTERS = {
    REG_IRQ_ENABLE: (0, IRQ_ALL),
    REG_TUN_CFG: (0xC00088B5, 0xFFFFFFFF),
    REG_TUN_FLUSH: (10000, 0xFFFFFFFF),
    REG_TUN_CTRL: (0, 0x30F),
    REG_TBL_CMD: (0, 0x1FFF0033),
    REG_TBL_KEY0: (0, 0xFFFFFFFF),
    REG_TBL_KEY1: (0, 0x1FF),
    REG_TBL_MASK0: (0, 0xFFFFFFFF),
    REG_TBL_MASK1: (0, 0x1FF),
    REG_TBL_ACT0: (0, 0xFFFFFFFF),
    REG_TBL_ACT1: (0, 0xFFFFFFFF),
    REG_TBL_ACT2: (0, 0xFFFFFFFF),
    REG_TBL_ACT3: (0, 0x1FFFFFF),
    REG_ST_CMD: (0, 0x1FFF0003),
    REG_ST_FRESH0: (0, 0xFFFFFFFF),
    REG_ST_FRESH1: (0, 0xFFFFFFFF),
    REG_ST_TIME0: (0, 0xFFFFFFFF),
    REG_ST_TIME1: (0, 0xFFFFFFFF),
}
PORT_RW_REGISTERS = {
    REG_PORT_SPEED: (10, 0xF),
    REG_TPL_CTRL: (0, 0xF),
    REG_TPL_DMAC_LO: (0, 0xFFFFFFFF),
    REG_TPL_DMAC_HI: (0, 0xFFFF),
    REG_TPL_SMAC_LO: (0, 0xFFFFFFFF),
    REG_TPL_SMAC_HI: (0, 0xFFFF),
    REG_TPL_VLAN: (0, 0x7FFF),
    REG_TPL_IP_SRC: (0, 0xFFFFFFFF),
    REG_TPL_IP_DST: (0, 0xFFFFFFFF),
    REG_TPL_UDP: (0, 0xFFFF),
    REG_TPL_IP: (0x40, 0xFFFF),
}
for _port in range(NUM_ETH):
    for _offset, _spec in PORT_RW_REGISTERS.items():
        RW_REGISTERS[port_reg(_port, _offset)] = _spec
for _class in range(8):
    RW_REGISTERS[REG_DELAY_BASE + 4 * _class] = (min(500 << _class, 20000), 0xFFFFFFFF)
for _profile in range(16):
    _base = REG_RATE_BASE + REG_RATE_STRIDE * _profile
    RW_REGISTERS[_base + REG_RATE_MODE] = (0, 0x3)
    RW_REGISTERS[_base + REG_RATE_COST] = (0, 0xFFFFFFFF)
    RW_REGISTERS[_base + REG_RATE_BURST] = (0, 0xFFFFFFFF)
for _profile in range(NUM_SEC_PROF):
    RW_REGISTERS[sec_reg(_profile, REG_SEC_CFG)] = (0, SEC_CFG_BITS)
    RW_REGISTERS[sec_reg(_profile, REG_SEC_WINDOW)] = (0, 0xFFFFFFFF)

RO_REGISTERS = ({REG_ID, REG_VERSION, REG_STATUS, REG_FREE_CELLS, REG_TBL_HASH, REG_ST_GEN,
                 REG_ACCEPT_CNT, REG_LOG_COUNT, REG_LOG_LOST, REG_LOG_ENTRY0, REG_LOG_ENTRY1,
                 REG_LOG_ENTRY2}
                | {drop_cnt_reg(reason) for reason in range(1, NUM_REASON)}
                | {txdrop_cnt_reg(egress) for egress in range(NUM_PORT)})
W1C_REGISTERS = {REG_IRQ_STATUS}
KEY_REGISTERS = {REG_KEY_VALUE0, REG_KEY_VALUE1, REG_KEY_VALUE2, REG_KEY_VALUE3, REG_KEY_CMD}
WO_REGISTERS = {REG_LOG_POP} | KEY_REGISTERS
# drop log registers: their values depend on drop timing, which the model
# does not follow cycle by cycle, so tests compare them with a DropLog
LOG_REGISTERS = {REG_LOG_COUNT, REG_LOG_LOST, REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2}
COMMAND_REGISTERS = {REG_TBL_CMD, REG_ST_CMD}
# after a table read, which data registers the target defines
READ_BACK_REGISTERS = {
    TBL_TGT_EXACT: (REG_TBL_KEY0, REG_TBL_KEY1, REG_TBL_ACT0, REG_TBL_ACT1, REG_TBL_ACT2,
                    REG_TBL_ACT3),
    TBL_TGT_TERN: (REG_TBL_KEY0, REG_TBL_KEY1, REG_TBL_MASK0, REG_TBL_MASK1, REG_TBL_ACT0,
                   REG_TBL_ACT1, REG_TBL_ACT2, REG_TBL_ACT3),
    TBL_TGT_DEFAULT: (REG_TBL_ACT0, REG_TBL_ACT1, REG_TBL_ACT2, REG_TBL_ACT3),
}


TABLE_DATA_REGISTERS = READ_BACK_REGISTERS[TBL_TGT_TERN]


def mapped(address):
    return (address in RW_REGISTERS or address in RO_REGISTERS or address in W1C_REGISTERS
            or address in WO_REGISTERS)


def strobe_mask(strobe):
    return sum(0xFF << 8 * lane for lane in range(4) if strobe >> lane & 1)


@dataclass
class RouteState:
    """fresh is the committed freshness L."""
    fresh: int = 0
    time: int = 0
    gen: int = 0


@dataclass
class Drop:
    """A drop as the log records it. state_idx holds every value the entry
    may show."""
    reason: int
    source: int
    state_idx: tuple
    earliest: int
    outcome: object = None


@dataclass
class Outcome:
    """The outcome of one frame or PDU and what it sends on each egress.
    The stamps are filled in when the receive port took the frame."""
    source: int
    kind: str
    reason: int
    key: int = None
    deliveries: dict = field(default_factory=dict)
    eth_class: int = 0
    note: str = ""
    length: int = 0
    frame: bytes = None
    pdu: object = None
    start: int = None
    start_frac: int = 0
    end: int = None
    epoch: int = 0
    accepted_ns: int = None
    committed: bool = False
    state_idx: int = None
    rate_prof: int = None
    rate_mode: int = RATE_OFF
    fresh: int = None
    delay: int = None
    due: int = None
    expected: dict = field(default_factory=dict)

    @property
    def accepted(self):
        return self.reason == RSN_NONE

    @property
    def delayed(self):
        return self.delay is not None


class CvyModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.regs = {address: spec[0] for address, spec in RW_REGISTERS.items()}
        self.irq_status = 0
        self.cmd_valid = 0
        self.st_gen = 0
        self.init_done = True
        self.tables = Tables()
        self.state = [RouteState() for _ in range(NUM_STATE)]
        self.drop_cnt = [0] * NUM_REASON
        self.txdrop_cnt = [0] * NUM_PORT
        self.accept_cnt = 0
        self.read_defined = set()
        self.undefined = set()
        self.epoch = 0
        self.drops = []
        self.log = []
        self.log_entry = (0, 0, 0)
        self.log_lost = 0
        self.key_value = [0] * 4
        self.keys = [None] * NUM_KEY

    # register port

    def templates(self):
        return [self.template(port) for port in range(NUM_ETH)]

    def template(self, port):
        def reg(offset):
            return self.regs[port_reg(port, offset)]
        ctrl = reg(REG_TPL_CTRL)
        vlan = reg(REG_TPL_VLAN)
        tun_cfg = self.regs[REG_TUN_CFG]
        return Template(
            dmac=reg(REG_TPL_DMAC_HI) << 32 | reg(REG_TPL_DMAC_LO),
            smac=reg(REG_TPL_SMAC_HI) << 32 | reg(REG_TPL_SMAC_LO),
            vlan=bool(ctrl & 2), vid=vlan & 0xFFF, pcp=vlan >> 12 & 7,
            udp=bool(ctrl & 1), ip_src=reg(REG_TPL_IP_SRC), ip_dst=reg(REG_TPL_IP_DST),
            sport=reg(REG_TPL_UDP) & 0xFFFF, ttl=reg(REG_TPL_IP) & 0xFF,
            tos=reg(REG_TPL_IP) >> 8 & 0xFF, etype=tun_cfg & 0xFFFF, udp_port=tun_cfg >> 16,
            eth_class=ctrl >> 2 & 3)

    def pack_enabled(self, port):
        return bool(self.regs[REG_TUN_CTRL] >> port & 1)

    def delay_ns(self, delay_class):
        return min(max(self.regs[delay_reg(delay_class)], DELAY_MIN), DELAY_MAX)

    def rate_profile(self, profile):
        return (self.regs[rate_reg(profile, REG_RATE_MODE)] & 3,
                self.regs[rate_reg(profile, REG_RATE_COST)],
                self.regs[rate_reg(profile, REG_RATE_BURST)])

    def sec_profile(self, profile):
        return SecProfile.from_regs(self.regs[sec_reg(profile, REG_SEC_CFG)],
                                    self.regs[sec_reg(profile, REG_SEC_WINDOW)])

    def status(self):
        # the command paths read as busy until initialization is done
        busy = 0 if self.init_done else STATUS_CMD_BUSY | STATUS_ST_BUSY
        return (STATUS_INIT_DONE if self.init_done else 0) | (STATUS_CMD_VALID if self.cmd_valid else 0) | busy

    def irq(self):
        return bool(self.irq_status & self.regs[REG_IRQ_ENABLE])

    def tbl_key(self):
        return (self.regs[REG_TBL_KEY1] & 0x1FF) << 32 | self.regs[REG_TBL_KEY0]

    def read(self, address):
        """Returns (data, pslverr). Busy bits are not modelled: the model
        finishes a command at once. The drop log reads as if every drop
        had been written to it, in model order."""
        if address in RW_REGISTERS:
            return self.regs[address], False
        if address == REG_ID:
            return ID_VALUE, False
        if address == REG_VERSION:
            return VERSION_VALUE, False
        if address == REG_STATUS:
            return self.status(), False
        if address == REG_FREE_CELLS:
            return (NUM_CELL if self.init_done else 0), False
        if address == REG_IRQ_STATUS:
            return self.irq_status, False
        if address == REG_TBL_HASH:
            key = self.tbl_key()
            return hash0(key) | hash1(key) << 16, False
        if address == REG_ST_GEN:
            return self.st_gen, False
        if address == REG_ACCEPT_CNT:
            return self.accept_cnt & 0xFFFFFFFF, False
        if REG_DROP_CNT_BASE < address < REG_DROP_CNT_BASE + 4 * NUM_REASON and address % 4 == 0:
            return self.drop_cnt[(address - REG_DROP_CNT_BASE) // 4] & 0xFFFFFFFF, False
        if REG_TXDROP_CNT_BASE <= address < REG_TXDROP_CNT_BASE + 4 * NUM_PORT and address % 4 == 0:
            return self.txdrop_cnt[(address - REG_TXDROP_CNT_BASE) // 4] & 0xFFFFFFFF, False
        if address == REG_LOG_COUNT:
            return len(self.log), False
        if address == REG_LOG_LOST:
            return self.log_lost & 0xFFFFFFFF, False
        if address in (REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2):
            return self.log_entry[(address - REG_LOG_ENTRY0) // 4], False
        if address in WO_REGISTERS:
            return 0, False
        return 0, True

    def write(self, address, data, strobe=0xF, busy=False):
        """Returns pslverr. busy tells whether the block had a command
        running, a table or state command for TBL_CMD and ST_CMD, a key load
        for KEY_CMD."""
        if address in COMMAND_REGISTERS and (busy or not self.init_done):
            return True
        if address == REG_KEY_CMD:
            if busy or not self.init_done:
                return True
            self.key_command(data)
            return False
        if REG_KEY_VALUE0 <= address <= REG_KEY_VALUE3:
            self.key_value[(address - REG_KEY_VALUE0) // 4] = data & 0xFFFFFFFF
            return False
        if address in RW_REGISTERS:
            self.undefined.discard(address)
            implemented = RW_REGISTERS[address][1]
            lanes = strobe_mask(strobe)
            value = (self.regs[address] & ~lanes | data & lanes) & implemented
            self.regs[address] = value
            if address == REG_TBL_CMD:
                self.table_command(value)
            elif address == REG_ST_CMD:
                self.state_command(value)
            return False
        if address in W1C_REGISTERS:
            self.irq_status &= ~(data & strobe_mask(strobe))
            return False
        if address == REG_LOG_POP:
            self.log_pop()
            return False
        if address in RO_REGISTERS:
            return False
        return True

    def _set_regs(self, first, value, count):
        for word in range(count):
            address = first + 4 * word
            self.regs[address] = (value >> 32 * word) & RW_REGISTERS[address][1]

    def table_command(self, value):
        op, target, index = value & 3, value >> 4 & 3, value >> 16 & 0x1FFF
        key = self.tbl_key()
        mask = (self.regs[REG_TBL_MASK1] & 0x1FF) << 32 | self.regs[REG_TBL_MASK0]
        action = 0
        for word in range(4):
            action |= self.regs[REG_TBL_ACT0 + 4 * word] << 32 * word
        if target == TBL_TGT_EXACT:
            entry = self.tables.exact[index]
        elif target == TBL_TGT_TERN:
            entry = self.tables.tern[index]
        else:
            entry = self.tables.default[index]
        if op == TBL_OP_WRITE:
            entry.valid = True
            entry.action = action
            if target == TBL_TGT_EXACT:
                entry.key = key
            elif target == TBL_TGT_TERN:
                entry.value = key
                entry.mask = mask
        elif op == TBL_OP_INVALIDATE:
            entry.valid = False
        elif op == TBL_OP_READ:
            self.cmd_valid = int(entry.valid)
            # a read leaves the data registers of fields the target lacks,
            # and all of them for an invalid entry, unspecified
            self.read_defined = set(READ_BACK_REGISTERS[target]) if entry.valid else set()
            self.undefined = set(TABLE_DATA_REGISTERS) - self.read_defined
            if target == TBL_TGT_EXACT:
                self._set_regs(REG_TBL_KEY0, entry.key, 2)
            elif target == TBL_TGT_TERN:
                self._set_regs(REG_TBL_KEY0, entry.value, 2)
                self._set_regs(REG_TBL_MASK0, entry.mask, 2)
            self._set_regs(REG_TBL_ACT0, entry.action, 4)
        self.irq_status |= IRQ_CMD_DONE

    def state_command(self, value):
        op, index = value & 3, value >> 16 & 0x1FFF
        state = self.state[index]
        if op == ST_OP_INIT:
            state.gen = (state.gen + 1) & 0xF
            state.fresh = self.regs[REG_ST_FRESH1] << 32 | self.regs[REG_ST_FRESH0]
            state.time = self.regs[REG_ST_TIME1] << 32 | self.regs[REG_ST_TIME0]
        elif op == ST_OP_READ:
            self._set_regs(REG_ST_FRESH0, state.fresh, 2)
            self._set_regs(REG_ST_TIME0, state.time, 2)
            self.st_gen = state.gen
        self.irq_status |= IRQ_CMD_DONE

    def key_command(self, value):
        """The key applies at once: tests load a key while no PDU that uses
        it is on its way through the block."""
        self.keys[value & (NUM_KEY - 1)] = key_bytes(self.key_value)
        self.irq_status |= IRQ_KEY_DONE

    def time_step(self):
        self.epoch = (self.epoch + 1) & 3
        self.irq_status |= IRQ_TIME_STEP

    # drop log, as if every drop got an entry

    def _log_drop(self, drop):
        self.drops.append(drop)
        if len(self.log) == LOG_DEPTH:
            self.log.pop(0)
            self.irq_status |= IRQ_LOG_OVERFLOW
        self.log.append(drop)
        self.irq_status |= IRQ_DROP_LOGGED

    def log_pop(self):
        if not self.log:
            self.log_entry = (0, 0, 0)
            return None
        drop = self.log.pop(0)
        self.log_entry = (1 | drop.reason << 4 | drop.source << 8 | drop.state_idx[0] << 16, 0, 0)
        return drop

    def tx_drop(self, egress, outcome=None, earliest=0):
        """A frame or PDU that found the queue of egress full."""
        self.txdrop_cnt[egress] += 1
        self.drop_cnt[RSN_EGR_FULL] += 1
        self._log_drop(Drop(RSN_EGR_FULL, egress, (0,), earliest, outcome))

    # forwarding: parse when the frame is queued, commit when the port took it

    def eth_parse(self, port, frame, error=False):
        """One Ethernet frame for port; returns its outcomes, still to be
        committed (one for a plain frame, one per PDU for a tunnel frame)."""
        source = PORT_ETH0 + port
        frame = bytes(frame)
        info = parse_eth(frame)
        ctrl = self.regs[REG_TUN_CTRL]
        tun_cfg = self.regs[REG_TUN_CFG]
        payload = None
        ip_ok = True
        if ctrl & TUN_CTRL_ETYPE_EN and info.ethertype == tun_cfg & 0xFFFF:
            payload = frame[info.l3:]
        elif ctrl & TUN_CTRL_UDP_EN and info.udp and info.udp_dport == tun_cfg >> 16:
            payload = frame[info.udp_payload:]
            ip_ok = info.ip_header_ok

        if error:
            ingress_reason = RSN_RX_ERROR
        elif len(frame) < MIN_FRAME or len(frame) > MAX_FRAME:
            ingress_reason = RSN_LENGTH
        else:
            ingress_reason = RSN_NONE

        if payload is None:
            if info.udp:
                key = udp_key(source, info.vid, info.udp_dport)
            else:
                key = eth_key(source, info.vid, info.ethertype)
            return [Outcome(source, "eth", ingress_reason, key, length=len(frame), frame=frame)]

        parse = parse_tunnel(payload, ip_ok)
        if ingress_reason == RSN_NONE and not parse.ok:
            outcomes = [Outcome(source, "pdu", RSN_TUN_FORMAT, note=parse.kind)
                        for _ in range(parse.drops)]
            for outcome, pdu in zip(outcomes, parse.pdus):
                outcome.key = can_key(source, pdu.bus, pdu.ide, pdu.ident)
            return outcomes
        return [Outcome(source, "pdu", ingress_reason, can_key(source, pdu.bus, pdu.ide, pdu.ident),
                        length=len(pdu.data), pdu=pdu)
                for pdu in parse.pdus]

    def eth_commit(self, outcomes, start=None, end=None, epoch=None, accepted_ns=None, start_frac=0):
        for outcome in outcomes:
            self._stamp(outcome, start, end, epoch, accepted_ns)
            outcome.start_frac = start_frac
            self._commit(outcome)
        return outcomes

    def eth_ingress(self, port, frame, error=False, start=None, end=None, epoch=None, start_frac=0):
        return self.eth_commit(self.eth_parse(port, frame, error), start, end, epoch, start_frac=start_frac)

    def can_parse(self, bus, frame: CanFrame):
        if frame.beat_count() != max(1, (frame.length + 7) // 8):
            reason = RSN_RX_ERROR
        else:
            reason = RSN_NONE
        ident = frame.ident & ((1 << 29) - 1 if frame.ide else 0x7FF)
        key = can_key(bus, 0, frame.ide, ident)
        pdu = Pdu(bus, frame.ide, ident, frame.fdf, frame.brs, frame.esi,
                  frame.stamp & 0xFFFFFFFF, bytes(frame.data[:frame.length]))
        return Outcome(bus, "pdu", reason, key, length=frame.length, pdu=pdu, start=frame.stamp)

    def can_commit(self, outcome, end=None, epoch=None, accepted_ns=None):
        self._stamp(outcome, outcome.start, end, epoch, accepted_ns)
        self._commit(outcome)
        return outcome

    def can_ingress(self, bus, frame: CanFrame, end=None, epoch=None):
        return self.can_commit(self.can_parse(bus, frame), end, epoch)

    def _stamp(self, outcome, start, end, epoch, accepted_ns):
        outcome.start = start
        outcome.end = end
        outcome.epoch = self.epoch if epoch is None else epoch
        outcome.accepted_ns = start if accepted_ns is None else accepted_ns

    def _count(self, outcome):
        if outcome.accepted:
            self.accept_cnt += 1
            return
        self.drop_cnt[outcome.reason] += 1
        if outcome.state_idx is None:
            allowed = (0,)
        elif outcome.reason in (RSN_RX_ERROR, RSN_LENGTH, RSN_TUN_FORMAT):
            # an ingress reason may be decided before or after the lookup
            allowed = (0, outcome.state_idx)
        else:
            allowed = (outcome.state_idx,)
        self._log_drop(Drop(outcome.reason, outcome.source, allowed,
                            outcome.accepted_ns or 0, outcome))

    def _commit(self, outcome):
        """The commit checks, in the order ingress reason, route, route
        generation, the security checks of a secured PDU (short, key,
        freshness, MAC), rate."""
        assert not outcome.committed, "outcome committed twice"
        outcome.committed = True
        frame = outcome.frame
        pdu = outcome.pdu
        action = None
        if outcome.key is not None:
            hit, action_bits = self.tables.lookup(outcome.key)
            if hit != HIT_NONE:
                action = Action.unpack(action_bits)
                outcome.state_idx = action.state_idx
        if outcome.reason == RSN_NONE:
            dest = action.dest if action is not None else 0
            if frame is not None:
                dest &= ~0xFFFF
            if dest == 0:
                outcome.reason = RSN_NO_ROUTE
            elif action.gen != self.state[action.state_idx].gen:
                outcome.reason = RSN_REPLACED
            elif pdu is not None and action.sec_prof != 0:
                outcome.reason = self.mac_check(action, outcome, pdu)
            if outcome.accepted and not self.rate_check(action, outcome):
                outcome.reason = RSN_RATE
            if outcome.accepted and outcome.fresh is not None:
                self.state[action.state_idx].fresh = outcome.fresh
            if outcome.accepted:
                outcome.eth_class = action.eth_class
                if action.delayed:
                    outcome.delay = self.delay_ns(action.delay_class)
                    # a frame stamped before a time step leaves on arrival
                    if outcome.epoch == self.epoch and outcome.end is not None:
                        outcome.due = outcome.end + outcome.delay
                for egress in range(NUM_PORT):
                    if dest >> egress & 1:
                        outcome.deliveries[egress] = self._deliver(egress, action, frame, pdu)
        self._count(outcome)

    def rate_check(self, action, outcome):
        """Virtual-time bucket: S is the time at which the bucket would be
        empty; the PDU passes when S <= t + tau - c."""
        mode, cost, burst = self.rate_profile(action.rate_prof)
        outcome.rate_prof = action.rate_prof
        outcome.rate_mode = mode
        if mode == RATE_OFF:
            return True
        if outcome.start is None:
            raise ValueError("rate profile %d is on and the frame has no start stamp" % action.rate_prof)
        if mode == RATE_BYTES:
            charge, tau = outcome.length * cost, burst << 16
        elif mode == RATE_PDUS:
            charge, tau = cost, burst << 16
        else:
            charge, tau = cost, cost
        state = self.state[action.state_idx]
        now = rate_time(outcome.start, outcome.start_frac)
        ahead = signed64(state.time - now)
        # only a backward time step leaves S beyond t + tau: the route is idle
        if ahead > tau:
            ahead = 0
        # max(S, t) <= t + tau - c, so a cost above the burst never passes
        ahead = max(ahead, 0)
        if ahead > tau - charge:
            return False
        state.time = (now + ahead + charge) & TIME_MASK
        return True

    def mac_check(self, action, outcome, pdu):
        """Leaves the candidate in outcome.fresh; the route's freshness
        takes it only when the rate check passes too."""
        profile = self.sec_profile(action.sec_prof)
        reason, value = verify(pdu.data, profile, self.keys[action.key_idx], action.data_id,
                               self.state[action.state_idx].fresh)
        outcome.fresh = value if reason == SEC_PASS else None
        return reason

    def _deliver(self, egress, action, frame, pdu):
        if frame is not None:
            return apply_vlan(frame, action.vlan_op, action.vid, action.pcp)
        if action.can_id_en:
            ide, ident = action.can_ide, action.can_id
        else:
            ide, ident = pdu.ide, pdu.ident
        if egress < NUM_CAN:
            return CanOut(ident, ide, pdu.fdf, pdu.brs, pdu.esi, pdu.data)
        return Pdu(pdu.bus, ide, ident, pdu.fdf, pdu.brs, pdu.esi, pdu.stamp, pdu.data)
