from dataclasses import dataclass, field

from cvy_frames import (MAX_FRAME, MIN_FRAME, CanFrame, CanOut, Pdu, Template, apply_vlan,
                        parse_eth, parse_tunnel)
from cvy_tables import (HIT_NONE, NUM_CAN, NUM_PORT, NUM_STATE, PORT_ETH0, Action, Tables,
                        can_key, eth_key, hash0, hash1, udp_key)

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

ID_VALUE = 0x43565947
VERSION_VALUE = 0x00010000

STATUS_INIT_DONE = 1 << 0
STATUS_CMD_BUSY = 1 << 1
STATUS_CMD_VALID = 1 << 2
STATUS_ST_BUSY = 1 << 3
IRQ_CMD_DONE = 1 << 2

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


# read-write registers: offset -> (reset value, implemented bits)
RW_REGISTERS = {
    REG_IRQ_ENABLE: (0, IRQ_CMD_DONE),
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

RO_REGISTERS = ({REG_ID, REG_VERSION, REG_STATUS, REG_FREE_CELLS, REG_TBL_HASH, REG_ST_GEN,
                 REG_ACCEPT_CNT}
                | {drop_cnt_reg(reason) for reason in range(1, NUM_REASON)}
                | {txdrop_cnt_reg(egress) for egress in range(NUM_PORT)})
W1C_REGISTERS = {REG_IRQ_STATUS}
COMMAND_REGISTERS = {REG_TBL_CMD, REG_ST_CMD}
# after a table read, which data registers the target defines
READ_BACK_REGISTERS = {
    TBL_TGT_EXACT: (REG_TBL_KEY0, REG_TBL_KEY1, REG_TBL_ACT0, REG_TBL_ACT1, REG_TBL_ACT2,
                    REG_TBL_ACT3),
    TBL_TGT_TERN: (REG_TBL_KEY0, REG_TBL_KEY1, REG_TBL_MASK0, REG_TBL_MASK1, REG_TBL_ACT0,
                   REG_TBL_ACT1, REG_TBL_ACT2, REG_TBL_ACT3),
    TBL_TGT_DEFAULT: (REG_TBL_ACT0, REG_TBL_ACT1, REG_TBL_ACT2, REG_TBL_ACT3),
}


def mapped(address):
    return address in RW_REGISTERS or address in RO_REGISTERS or address in W1C_REGISTERS


def strobe_mask(strobe):
    return sum(0xFF << 8 * lane for lane in range(4) if strobe >> lane & 1)


@dataclass
class RouteState:
    fresh: int = 0
    time: int = 0
    gen: int = 0


@dataclass
class Outcome:
    """The outcome of one frame or PDU and what it sends on each egress."""
    source: int
    kind: str
    reason: int
    key: int = None
    deliveries: dict = field(default_factory=dict)
    eth_class: int = 0
    note: str = ""

    @property
    def accepted(self):
        return self.reason == RSN_NONE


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

    def status(self):
        return (STATUS_INIT_DONE if self.init_done else 0) | (STATUS_CMD_VALID if self.cmd_valid else 0)

    def irq(self):
        return bool(self.irq_status & self.regs[REG_IRQ_ENABLE])

    def tbl_key(self):
        return (self.regs[REG_TBL_KEY1] & 0x1FF) << 32 | self.regs[REG_TBL_KEY0]

    def read(self, address):
        """Returns (data, pslverr). Busy bits are not modelled: the model
        finishes a command at once."""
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
        return 0, True

    def write(self, address, data, strobe=0xF, busy=False):
        """Returns pslverr. busy tells whether the block had a command running."""
        if address in COMMAND_REGISTERS and (busy or not self.init_done):
            return True
        if address in RW_REGISTERS:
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
            self.read_defined = set(READ_BACK_REGISTERS[target])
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

    # forwarding

    def eth_ingress(self, port, frame, error=False):
        """One Ethernet frame received on port; returns its outcomes (one
        for a plain frame, one per PDU for a tunnel frame)."""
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
            outcome = Outcome(source, "eth", ingress_reason, key)
            self._commit(outcome, frame=frame)
            return [outcome]

        parse = parse_tunnel(payload, ip_ok)
        if ingress_reason == RSN_NONE and not parse.ok:
            outcomes = [Outcome(source, "pdu", RSN_TUN_FORMAT, note=parse.kind)
                        for _ in range(parse.drops)]
            for outcome in outcomes:
                self._count(outcome)
            return outcomes
        outcomes = []
        for pdu in parse.pdus:
            key = can_key(source, pdu.bus, pdu.ide, pdu.ident)
            outcome = Outcome(source, "pdu", ingress_reason, key)
            self._commit(outcome, pdu=pdu)
            outcomes.append(outcome)
        return outcomes

    def can_ingress(self, bus, frame: CanFrame):
        if frame.beat_count() != max(1, (frame.length + 7) // 8):
            reason = RSN_RX_ERROR
        else:
            reason = RSN_NONE
        ident = frame.ident & ((1 << 29) - 1 if frame.ide else 0x7FF)
        key = can_key(bus, 0, frame.ide, ident)
        pdu = Pdu(bus, frame.ide, ident, frame.fdf, frame.brs, frame.esi,
                  frame.stamp & 0xFFFFFFFF, bytes(frame.data[:frame.length]))
        outcome = Outcome(bus, "pdu", reason, key)
        self._commit(outcome, pdu=pdu)
        return outcome

    def _count(self, outcome):
        if outcome.accepted:
            self.accept_cnt += 1
        else:
            self.drop_cnt[outcome.reason] += 1

    def _commit(self, outcome, frame=None, pdu=None):
        """The commit checks, in the order ingress reason, route, route
        generation, MAC, rate."""
        if outcome.reason == RSN_NONE:
            hit, action_bits = self.tables.lookup(outcome.key)
            action = Action.unpack(action_bits)
            dest = action.dest
            if frame is not None:
                dest &= ~0xFFFF
            if hit == HIT_NONE or dest == 0:
                outcome.reason = RSN_NO_ROUTE
            elif action.gen != self.state[action.state_idx].gen:
                outcome.reason = RSN_REPLACED
            elif pdu is not None and action.sec_prof != 0:
                outcome.reason = self.mac_check(action, outcome, pdu)
            elif not self.rate_check(action, outcome):
                outcome.reason = RSN_RATE
            if outcome.accepted:
                outcome.eth_class = action.eth_class
                for egress in range(NUM_PORT):
                    if dest >> egress & 1:
                        outcome.deliveries[egress] = self._deliver(egress, action, frame, pdu)
        self._count(outcome)

    def rate_check(self, action, outcome):
        mode = self.regs[REG_RATE_BASE + REG_RATE_STRIDE * action.rate_prof + REG_RATE_MODE]
        if mode != 0:
            raise NotImplementedError("rate profile %d is on: rate enforcement is not modelled"
                                      % action.rate_prof)
        return True

    def mac_check(self, action, outcome, pdu):
        # MAC verification is not modelled: every secured PDU fails
        return RSN_MAC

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
