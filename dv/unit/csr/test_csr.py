import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster
from log_model import (CMD_DONE, DROP_LOGGED, IRQ_BITS, KEY_DONE, LOG_COUNT, LOG_DEPTH, LOG_ENTRY0,
                       LOG_ENTRY1, LOG_ENTRY2, LOG_LOST, LOG_OVERFLOW, LOG_POP, TIME_STEP, Cycle, LogModel)

# register map as the interface specification lists it
ID_VALUE = 0x43565947
VERSION_VALUE = 0x00010000
STATUS = 0x0008
FREE_CELLS = 0x000C
IRQ_STATUS = 0x0010
IRQ_ENABLE = 0x0014
TBL_CMD = 0x0200
TBL_KEY0, TBL_KEY1 = 0x0210, 0x0214
TBL_MASK0, TBL_MASK1 = 0x0218, 0x021C
TBL_ACT = [0x0220, 0x0224, 0x0228, 0x022C]
TBL_HASH = 0x0230
ST_CMD = 0x0240
ST_FRESH0, ST_FRESH1 = 0x0250, 0x0254
ST_TIME0, ST_TIME1 = 0x0258, 0x025C
ST_GEN = 0x0260
DROP_BASE = 0x0400
TXDROP_BASE = 0x0480
ACCEPT_CNT = 0x04F0
SEC_BASE = 0x0500
KEY_VALUE = [0x0600, 0x0604, 0x0608, 0x060C]
KEY_CMD = 0x0610

INIT_DONE, CMD_BUSY, CMD_VALID, ST_BUSY, KEY_BUSY = 1, 2, 4, 8, 16
NUM_STATE = 4184
NUM_PROF = 16

NUM_ETH = 4
NUM_PORT = 20


def port_reg(port, offset):
    return 0x0100 + 0x40 * port + offset


# read-write registers: offset -> (implemented bits, reset value)
RW_REGS = {
    IRQ_ENABLE: (IRQ_BITS, 0),
    0x0020: (0xFFFFFFFF, 0xC00088B5),
    0x0024: (0xFFFFFFFF, 10000),
    0x0028: (0x0000030F, 0),
    TBL_KEY0: (0xFFFFFFFF, 0),
    TBL_KEY1: (0x1FF, 0),
    TBL_MASK0: (0xFFFFFFFF, 0),
    TBL_MASK1: (0x1FF, 0),
    TBL_ACT[0]: (0xFFFFFFFF, 0),
    TBL_ACT[1]: (0xFFFFFFFF, 0),
    TBL_ACT[2]: (0xFFFFFFFF, 0),
    TBL_ACT[3]: (0x1FFFFFF, 0),
    ST_FRESH0: (0xFFFFFFFF, 0),
    ST_FRESH1: (0xFFFFFFFF, 0),
    ST_TIME0: (0xFFFFFFFF, 0),
    ST_TIME1: (0xFFFFFFFF, 0),
}
PORT_REGS = {
    0x00: (0xF, 10),
    0x04: (0xF, 0),
    0x08: (0xFFFFFFFF, 0),
    0x0C: (0xFFFF, 0),
    0x10: (0xFFFFFFFF, 0),
    0x14: (0xFFFF, 0),
    0x18: (0x7FFF, 0),
    0x1C: (0xFFFFFFFF, 0),
    0x20: (0xFFFFFFFF, 0),
    0x24: (0xFFFF, 0),
    0x28: (0xFFFF, 0x40),
}
for _port in range(NUM_ETH):
    for _offset, _info in PORT_REGS.items():
        RW_REGS[port_reg(_port, _offset)] = _info

DELAY_BASE = 0x0270
for _class in range(8):
    RW_REGS[DELAY_BASE + 4 * _class] = (0xFFFFFFFF, min(500 << _class, 20000))

RATE_BASE = 0x0300
for _profile in range(16):
    RW_REGS[RATE_BASE + 0x10 * _profile] = (0x3, 0)
    RW_REGS[RATE_BASE + 0x10 * _profile + 4] = (0xFFFFFFFF, 0)
    RW_REGS[RATE_BASE + 0x10 * _profile + 8] = (0xFFFFFFFF, 0)

for _profile in range(NUM_PROF):
    RW_REGS[SEC_BASE + 0x10 * _profile] = (0x003F071F, 0)
    RW_REGS[SEC_BASE + 0x10 * _profile + 4] = (0xFFFFFFFF, 0)

# command registers are read-write too, but a write may start a command
CMD_REGS = {TBL_CMD: 0x1FFF0033, ST_CMD: 0x1FFF0003}

RO_REGS = (
    [0x0000, 0x0004, STATUS, FREE_CELLS, TBL_HASH, ST_GEN]
    + [DROP_BASE + 4 * reason for reason in range(1, 14)]
    + [TXDROP_BASE + 4 * egress for egress in range(NUM_PORT)]
    + [ACCEPT_CNT]
    + [LOG_COUNT, LOG_LOST, LOG_ENTRY0, LOG_ENTRY1, LOG_ENTRY2]
)
WO_REGS = KEY_VALUE + [KEY_CMD, LOG_POP]
MAPPED = set(RW_REGS) | set(CMD_REGS) | set(RO_REGS) | set(WO_REGS) | {IRQ_STATUS}


def crc_hash(key, poly, init):
    crc = init
    for bit in range(40, -1, -1):
        feedback = ((crc >> 15) & 1) ^ ((key >> bit) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= poly
    return crc & 0x7FF


def hash_word(key):
    return crc_hash(key, 0x1021, 0xFFFF) | (crc_hash(key, 0x8005, 0) << 16)


def strobe_merge(old, data, strobe):
    mask = 0
    for lane in range(4):
        if strobe >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return (data & mask) | (old & ~mask)


class CommandStandIn:
    """One command port: a command is taken while ready, finishes after a
    random delay, and ready stays low until then."""

    def __init__(self, dut, ready, done, valid, fields):
        self.dut = dut
        self.commands = []
        self.delay = (1, 6)
        self.ready_low = 0.0
        self.ready = getattr(dut, ready)
        self.done = getattr(dut, done)
        self.valid = getattr(dut, valid)
        self.fields = [getattr(dut, name) for name in fields]
        self.ready.value = 0
        self.done.value = 0

    async def run(self):
        busy = 0
        pending = None
        while True:
            await RisingEdge(self.dut.clk)
            self.done.value = 0
            if int(self.ready.value) and int(self.valid.value):
                pending = tuple(int(field.value) for field in self.fields)
                self.commands.append(pending)
                busy = random.randint(*self.delay)
            elif pending is not None:
                busy -= 1
                if busy == 0:
                    self.done.value = 1
                    self.finish(pending)
                    pending = None
            self.ready.value = int(pending is None and random.random() >= self.ready_low)


class TableStandIn(CommandStandIn):
    """Lookup side of the table command port: a dictionary of entries."""

    def __init__(self, dut):
        fields = ("csr_tbl_op", "csr_tbl_target", "csr_tbl_index", "csr_tbl_key", "csr_tbl_mask", "csr_tbl_action")
        super().__init__(dut, "lkp_tbl_ready", "lkp_tbl_done", "csr_tbl_valid", fields)
        self.entries = {}
        dut.lkp_tbl_rd_valid.value = 0
        dut.lkp_tbl_rd_key.value = 0
        dut.lkp_tbl_rd_mask.value = 0
        dut.lkp_tbl_rd_action.value = 0

    def finish(self, cmd):
        dut = self.dut
        op, target, index, key, mask, action = cmd
        if op == 1:
            self.entries[(target, index)] = (1, key, mask, action)
        elif op == 3:
            self.entries[(target, index)] = (0, 0, 0, 0)
        valid, key, mask, action = self.entries.get((target, index), (0, 0, 0, 0))
        dut.lkp_tbl_rd_valid.value = valid if op == 2 else random.getrandbits(1)
        dut.lkp_tbl_rd_key.value = key if op == 2 else random.getrandbits(41)
        dut.lkp_tbl_rd_mask.value = mask if op == 2 else random.getrandbits(41)
        dut.lkp_tbl_rd_action.value = action if op == 2 else random.getrandbits(121)


class StateStandIn(CommandStandIn):
    """Route state side of the state command port."""

    def __init__(self, dut):
        fields = ("csr_st_op", "csr_st_index", "csr_st_fresh", "csr_st_rate_time")
        super().__init__(dut, "sta_st_ready", "sta_st_done", "csr_st_valid", fields)
        self.ready_low = 0.3
        self.state = {}
        dut.sta_st_rd_fresh.value = 0
        dut.sta_st_rd_rate_time.value = 0
        dut.sta_st_rd_gen.value = 0

    def finish(self, cmd):
        dut = self.dut
        op, index, fresh, rate_time = cmd
        gen = self.state.get(index, (0, 0, 0))[2]
        if op == 1:
            self.state[index] = (fresh, rate_time, (gen + 1) % 16)
        fresh, rate_time, gen = self.state.get(index, (0, 0, 0))
        dut.sta_st_rd_fresh.value = fresh if op == 2 else random.getrandbits(64)
        dut.sta_st_rd_rate_time.value = rate_time if op == 2 else random.getrandbits(64)
        dut.sta_st_rd_gen.value = gen if op == 2 else random.getrandbits(4)


class KeyStandIn:
    """MAC side of the key load port: one load at a time, ready low while a
    load is pending or being stored, done one cycle when it is stored."""

    def __init__(self, dut):
        self.dut = dut
        self.keys = {}
        self.loads = []
        self.delay = (1, 8)
        self.stall = 0.0
        self.errors = []
        dut.mac_key_ready.value = 0
        dut.mac_key_done.value = 0

    async def run(self):
        dut = self.dut
        pending = None
        busy = 0
        waiting = None
        while True:
            await RisingEdge(dut.clk)
            dut.mac_key_done.value = 0
            valid = int(dut.csr_key_valid.value)
            request = (int(dut.csr_key_index.value), int(dut.csr_key_value.value)) if valid else None
            if waiting is not None and request != waiting:
                self.errors.append(f"key request changed while waiting: {waiting} to {request}")
            if valid and int(dut.mac_key_ready.value):
                pending = request
                self.loads.append(request)
                busy = random.randint(*self.delay)
                waiting = None
            else:
                waiting = request
                if pending is not None:
                    busy -= 1
                    if busy == 0:
                        index, value = pending
                        self.keys[index] = value
                        dut.mac_key_done.value = 1
                        pending = None
            dut.mac_key_ready.value = int(pending is None and random.random() >= self.stall)

    def finish(self):
        assert not self.errors, self.errors[:3]


class CsrBench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.table = TableStandIn(dut)
        self.state = StateStandIn(dut)
        self.key = KeyStandIn(dut)
        self.apb = None

    async def start(self, init=True):
        dut = self.dut
        dut.rst_n.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0
        dut.time_ns.value = 0
        dut.time_step.value = 0
        dut.buf_free_count.value = 4096
        for name in ("buf", "lkp", "sta", "rel", "egr"):
            getattr(dut, f"{name}_init_done").value = 0
        dut.sta_ev_valid.value = 0
        dut.sta_ev_accept.value = 0
        dut.sta_ev_reason.value = 0
        dut.sta_ev_source.value = 0
        dut.sta_ev_state_idx.value = 0
        dut.ing_drop_valid.value = 0
        dut.ing_drop_reason.value = 0
        dut.ing_drop_source.value = 0
        dut.egr_drop_valid.value = 0
        dut.egr_sent_valid.value = 0
        for name in COUNTER_INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        cocotb.start_soon(self.table.run())
        cocotb.start_soon(self.state.run())
        cocotb.start_soon(self.key.run())
        await ClockCycles(dut.clk, 2)
        if init:
            await self.set_init(True)

    async def set_init(self, value):
        for name in ("buf", "lkp", "sta", "rel", "egr"):
            getattr(self.dut, f"{name}_init_done").value = int(value)
        await ClockCycles(self.dut.clk, 3)

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strobe=0xF, error=False):
        await self.apb.write(addr, data, strb=strobe, error_expected=error)

    async def expect(self, addr, value, what=""):
        got = await self.read(addr)
        assert got == value, f"{what or hex(addr)}: read {got:#x}, expected {value:#x}"

    async def wait_status_clear(self, bits, limit=200):
        for _ in range(limit):
            status = await self.read(STATUS)
            if not status & bits:
                return status
        raise AssertionError(f"status bits {bits:#x} stuck")


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value; commands are refused before init."""
    bench = CsrBench(dut)
    await bench.start(init=False)
    await bench.expect(0x0000, ID_VALUE, "ID")
    await bench.expect(0x0004, VERSION_VALUE, "VERSION")
    await bench.expect(STATUS, CMD_BUSY | ST_BUSY, "STATUS before init")
    await bench.expect(FREE_CELLS, 4096, "FREE_CELLS")
    await bench.expect(IRQ_STATUS, 0, "IRQ_STATUS")
    for addr, (_, reset) in sorted(RW_REGS.items()):
        await bench.expect(addr, reset)
    for addr in CMD_REGS:
        await bench.expect(addr, 0)
    await bench.expect(TBL_HASH, hash_word(0), "TBL_HASH of key 0")
    await bench.expect(ST_GEN, 0, "ST_GEN")
    for addr in RO_REGS[6:]:
        await bench.expect(addr, 0, f"counter {addr:#x}")
    for addr in WO_REGS:
        await bench.expect(addr, 0, f"write-only {addr:#x}")
    assert int(dut.init_done.value) == 0
    assert int(dut.irq.value) == 0

    # outputs at reset
    assert int(dut.cfg_tun_etype.value) == 0x88B5
    assert int(dut.cfg_tun_udp_port.value) == 0xC000
    assert int(dut.cfg_flush_ns.value) == 10000
    assert int(dut.cfg_port_speed.value) == 0xAAAA
    assert int(dut.cfg_tpl_ttl.value) == 0x40404040
    assert int(dut.cfg_sec_mac_len.value) == sum(3 << (5 * profile) for profile in range(NUM_PROF))
    assert int(dut.cfg_sec_fresh_len.value) == 0 and int(dut.cfg_sec_fresh_bits.value) == 0
    assert int(dut.cfg_sec_window.value) == 0
    assert int(dut.csr_key_valid.value) == 0

    # commands before init
    await bench.write(TBL_CMD, 0x00000001, error=True)
    await bench.write(ST_CMD, 0x00000001, error=True)
    await bench.write(KEY_CMD, 0x00000005, error=True)
    await ClockCycles(dut.clk, 10)
    assert not bench.table.commands and not bench.state.commands and not bench.key.loads
    await bench.expect(IRQ_STATUS, 0, "IRQ_STATUS after refused commands")
    await bench.expect(TBL_CMD, 0, "TBL_CMD after a refused write")
    await bench.expect(ST_CMD, 0, "ST_CMD after a refused write")


@cocotb.test()
async def test_init_done(dut):
    """init_done is the registered AND of every unit's init_done."""
    bench = CsrBench(dut)
    await bench.start(init=False)
    names = ("buf", "lkp", "sta", "rel", "egr")
    for _ in range(60):
        values = {name: random.getrandbits(1) for name in names}
        if random.random() < 0.3:
            values = {name: 1 for name in names}
        for name, value in values.items():
            getattr(dut, f"{name}_init_done").value = value
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        expected = int(all(values.values()))
        assert int(dut.init_done.value) == expected
        status = await bench.read(STATUS)
        assert status & INIT_DONE == expected * INIT_DONE
        assert bool(status & CMD_BUSY) == (not expected)
    await bench.set_init(True)
    await bench.expect(STATUS, INIT_DONE, "STATUS after init")


@cocotb.test()
async def test_read_write(dut):
    """Random writes with random byte strobes to every read-write register."""
    bench = CsrBench(dut)
    await bench.start()
    shadow = {addr: reset for addr, (_, reset) in RW_REGS.items()}
    shadow.update({addr: 0 for addr in CMD_REGS})
    addresses = sorted(RW_REGS) + sorted(CMD_REGS)
    for _ in range(600):
        addr = random.choice(addresses)
        data = random.getrandbits(32)
        strobe = random.choice([0xF, 0xF, random.getrandbits(4)])
        if addr in CMD_REGS:
            data &= ~0x3  # operation 0: stored, no command
            mask = CMD_REGS[addr]
        else:
            mask = RW_REGS[addr][0]
        word = strobe_merge(shadow[addr], data, strobe) & mask
        refused = addr == ST_CMD and word >> 16 >= NUM_STATE
        await bench.write(addr, data, strobe, error=refused)
        if not refused:
            shadow[addr] = word
        if random.random() < 0.5:
            await bench.expect(addr, shadow[addr])
    for addr in addresses:
        await bench.expect(addr, shadow[addr])
    assert not bench.table.commands and not bench.state.commands and not bench.key.loads

    # configuration outputs
    tun_cfg, tun_flush, tun_ctrl = shadow[0x20], shadow[0x24], shadow[0x28]
    assert int(dut.cfg_tun_etype.value) == tun_cfg & 0xFFFF
    assert int(dut.cfg_tun_udp_port.value) == tun_cfg >> 16
    assert int(dut.cfg_flush_ns.value) == tun_flush
    assert int(dut.cfg_pack_en.value) == tun_ctrl & 0xF
    assert int(dut.cfg_tun_etype_en.value) == (tun_ctrl >> 8) & 1
    assert int(dut.cfg_tun_udp_en.value) == (tun_ctrl >> 9) & 1
    for port in range(NUM_ETH):
        word = {offset: shadow[port_reg(port, offset)] for offset in PORT_REGS}

        def field(name, width):
            return (int(getattr(dut, name).value) >> (port * width)) & ((1 << width) - 1)

        speed = word[0x00]
        assert field("cfg_port_speed", 4) == (10 if speed == 0 or speed > 10 else speed)
        assert field("cfg_tpl_udp", 1) == word[0x04] & 1
        assert field("cfg_tpl_vlan_en", 1) == (word[0x04] >> 1) & 1
        assert field("cfg_tpl_class", 2) == (word[0x04] >> 2) & 3
        assert field("cfg_tpl_dmac", 48) == (word[0x0C] << 32) | word[0x08]
        assert field("cfg_tpl_smac", 48) == (word[0x14] << 32) | word[0x10]
        assert field("cfg_tpl_vid", 12) == word[0x18] & 0xFFF
        assert field("cfg_tpl_pcp", 3) == (word[0x18] >> 12) & 7
        assert field("cfg_tpl_ip_src", 32) == word[0x1C]
        assert field("cfg_tpl_ip_dst", 32) == word[0x20]
        assert field("cfg_tpl_udp_src", 16) == word[0x24]
        assert field("cfg_tpl_ttl", 8) == word[0x28] & 0xFF
        assert field("cfg_tpl_tos", 8) == word[0x28] >> 8

    # every port speed code
    for speed in range(16):
        await bench.write(port_reg(2, 0x00), speed)
        await bench.expect(port_reg(2, 0x00), speed)
        value = (int(dut.cfg_port_speed.value) >> 8) & 0xF
        assert value == (10 if speed == 0 or speed > 10 else speed), f"speed code {speed}"


@cocotb.test()
async def test_errors(dut):
    """Unmapped addresses give pslverr and zero; read-only writes are ignored."""
    bench = CsrBench(dut)
    await bench.start()
    holes = [0x0018, 0x001C, 0x002C, 0x0030, 0x00FC, 0x012C, 0x013C, 0x0200 - 4, 0x0204, 0x0234]
    holes += [0x0244, 0x0264, 0x0400, 0x0438, 0x047C, 0x04D0, 0x04EC, 0x04F4, 0xFFFC, 0x0001, 0x0102]
    holes += [0x07FC, 0x080C, 0x0811, 0x081C, 0x0820, 0x08FC, 0x0900]
    # counter region: reason 0, reasons past the last, past SNAP_STEP, ports past 19
    holes += [0x0A00, 0x0A38, 0x0A3C, 0x0A48, 0x0A7C, 0x0AD0, 0x0AFC, 0x0B50, 0x0BD0, 0x0C50, 0x0CD0, 0x0CFC]
    holes += [random.randrange(0x10000) for _ in range(150)]
    checked = 0
    for addr in holes:
        if addr in MAPPED:
            continue
        checked += 1
        value = await bench.read(addr, error=True)
        assert value == 0, f"unmapped {addr:#x} read {value:#x}"
        await bench.write(addr, random.getrandbits(32), error=True)
    assert checked > 100

    # read-only registers keep their value
    before = {addr: await bench.read(addr) for addr in RO_REGS}
    for addr in RO_REGS:
        await bench.write(addr, random.getrandbits(32))
    for addr in RO_REGS:
        await bench.expect(addr, before[addr], f"read-only {addr:#x} after a write")

    # unmapped writes do not alias onto real registers
    for addr, (_, reset) in sorted(RW_REGS.items()):
        await bench.expect(addr, reset)


@cocotb.test()
async def test_hash(dut):
    """TBL_HASH gives both row hashes of TBL_KEY."""
    bench = CsrBench(dut)
    await bench.start()
    for _ in range(100):
        key = random.getrandbits(41)
        await bench.write(TBL_KEY0, key & 0xFFFFFFFF)
        await bench.write(TBL_KEY1, key >> 32)
        await bench.expect(TBL_HASH, hash_word(key), f"hash of {key:#x}")


async def write_entry(bench, key, mask, action):
    await bench.write(TBL_KEY0, key & 0xFFFFFFFF)
    await bench.write(TBL_KEY1, key >> 32)
    await bench.write(TBL_MASK0, mask & 0xFFFFFFFF)
    await bench.write(TBL_MASK1, mask >> 32)
    for word, addr in enumerate(TBL_ACT):
        await bench.write(addr, (action >> (32 * word)) & 0xFFFFFFFF)


async def read_entry(bench):
    key = await bench.read(TBL_KEY0) | (await bench.read(TBL_KEY1) << 32)
    mask = await bench.read(TBL_MASK0) | (await bench.read(TBL_MASK1) << 32)
    action = 0
    for word, addr in enumerate(TBL_ACT):
        action |= await bench.read(addr) << (32 * word)
    return key, mask, action


@cocotb.test()
async def test_table_commands(dut):
    """Table commands against a stand-in lookup: fields, busy, refusal, read-back, interrupt."""
    bench = CsrBench(dut)
    await bench.start()
    table = bench.table
    table.ready_low = 0.4
    await bench.write(IRQ_ENABLE, CMD_DONE)
    model = {}
    for round_index in range(60):
        op = random.choice([1, 1, 2, 2, 3])
        target = random.choice([0, 1, 2])
        index = random.randrange({0: 8192, 1: 64, 2: 24}[target])
        key, mask, action = random.getrandbits(41), random.getrandbits(41), random.getrandbits(121)
        await write_entry(bench, key, mask, action)
        table.delay = (20, 30) if round_index % 5 == 0 else (1, 6)
        count = len(table.commands)
        await bench.write(TBL_CMD, (index << 16) | (target << 4) | op)

        if round_index % 5 == 0:
            # a long command: busy is seen, and both command registers are refused
            status = await bench.read(STATUS)
            assert status & CMD_BUSY, "CMD_BUSY not set while the command runs"
            await bench.write(TBL_CMD, 0x2, error=True)
            await bench.write(ST_CMD, 0x1, error=True)
        await bench.wait_status_clear(CMD_BUSY)
        assert len(table.commands) == count + 1, "one command per TBL_CMD write"
        assert table.commands[-1][:3] == (op, target, index)
        assert table.commands[-1][3:] == (key, mask, action)

        irq_status = await bench.read(IRQ_STATUS)
        assert irq_status == CMD_DONE
        assert int(dut.irq.value) == 1
        await bench.write(IRQ_STATUS, CMD_DONE)
        await bench.expect(IRQ_STATUS, 0)
        await RisingEdge(dut.clk)
        assert int(dut.irq.value) == 0

        if op == 1:
            model[(target, index)] = (1, key, mask, action)
        elif op == 3:
            model[(target, index)] = (0, 0, 0, 0)
        else:
            valid, key_e, mask_e, action_e = model.get((target, index), (0, 0, 0, 0))
            assert await read_entry(bench) == (key_e, mask_e, action_e), "read did not load the entry"
            status = await bench.read(STATUS)
            assert bool(status & CMD_VALID) == bool(valid), "CMD_VALID"
        await bench.expect(TBL_CMD, (index << 16) | (target << 4) | op, "TBL_CMD read-back")

    # operation 0 starts nothing
    count = len(table.commands)
    await bench.write(TBL_CMD, 0x10 | (5 << 16))
    await ClockCycles(dut.clk, 20)
    assert len(table.commands) == count
    await bench.expect(IRQ_STATUS, 0)

    # interrupt masked
    await bench.write(IRQ_ENABLE, 0)
    await bench.write(TBL_CMD, 0x2)
    await bench.wait_status_clear(CMD_BUSY)
    await bench.expect(IRQ_STATUS, CMD_DONE)
    assert int(dut.irq.value) == 0
    await bench.write(IRQ_STATUS, 0, strobe=0xF)
    await bench.expect(IRQ_STATUS, CMD_DONE, "writing zero does not clear")
    await bench.write(IRQ_STATUS, CMD_DONE, strobe=0x2)
    await bench.expect(IRQ_STATUS, CMD_DONE, "a strobe without the byte does not clear")
    # the write lands at the end of the access phase, irq one cycle later
    await bench.write(IRQ_ENABLE, CMD_DONE)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    await bench.write(IRQ_STATUS, 0xFFFFFFFF)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_state_commands(dut):
    """State commands against a stand-in state memory."""
    bench = CsrBench(dut)
    await bench.start()
    state = bench.state
    model = {}
    for round_index in range(40):
        op = random.choice([1, 2, 2])
        index = random.randrange(4184)
        fresh, rate_time = random.getrandbits(64), random.getrandbits(64)
        await bench.write(ST_FRESH0, fresh & 0xFFFFFFFF)
        await bench.write(ST_FRESH1, fresh >> 32)
        await bench.write(ST_TIME0, rate_time & 0xFFFFFFFF)
        await bench.write(ST_TIME1, rate_time >> 32)
        state.delay = (20, 30) if round_index % 4 == 0 else (1, 6)
        count = len(state.commands)
        await bench.write(ST_CMD, (index << 16) | op)
        if round_index % 4 == 0:
            status = await bench.read(STATUS)
            assert status & ST_BUSY, "ST_BUSY not set while the command runs"
            await bench.write(TBL_CMD, 0x2, error=True)
            await bench.write(ST_CMD, 0x2, error=True)
        await bench.wait_status_clear(ST_BUSY)
        assert len(state.commands) == count + 1
        assert state.commands[-1] == (op, index, fresh, rate_time)
        await bench.expect(IRQ_STATUS, CMD_DONE)
        await bench.write(IRQ_STATUS, CMD_DONE)

        gen = model.get(index, (0, 0, 0))[2]
        if op == 1:
            model[index] = (fresh, rate_time, (gen + 1) % 16)
        else:
            fresh_e, time_e, gen_e = model.get(index, (0, 0, 0))
            fresh_r = await bench.read(ST_FRESH0) | (await bench.read(ST_FRESH1) << 32)
            time_r = await bench.read(ST_TIME0) | (await bench.read(ST_TIME1) << 32)
            assert (fresh_r, time_r) == (fresh_e, time_e)
            await bench.expect(ST_GEN, gen_e, "ST_GEN")
        await bench.expect(ST_CMD, (index << 16) | op, "ST_CMD read-back")

    # operations 0 and 3 start nothing
    for op in (0, 3):
        count = len(state.commands)
        await bench.write(ST_CMD, op | (7 << 16))
        await ClockCycles(dut.clk, 20)
        assert len(state.commands) == count


@cocotb.test()
async def test_counters(dut):
    """Drop, transmit drop and accept counters against a tally of the event inputs."""
    bench = CsrBench(dut)
    await bench.start()
    drops = [0] * 16
    txdrops = [0] * NUM_PORT
    accepts = 0
    for _ in range(3000):
        sta = random.random() < 0.6
        accept = random.getrandbits(1)
        sta_reason = random.randrange(16)
        ing = random.random() < 0.3
        ing_reason = random.randrange(16)
        egr = random.getrandbits(NUM_PORT) if random.random() < 0.3 else 0
        if random.random() < 0.05:
            egr = (1 << NUM_PORT) - 1
        dut.sta_ev_valid.value = int(sta)
        dut.sta_ev_accept.value = accept
        dut.sta_ev_reason.value = sta_reason
        dut.sta_ev_source.value = random.randrange(20)
        dut.ing_drop_valid.value = int(ing)
        dut.ing_drop_reason.value = ing_reason
        dut.egr_drop_valid.value = egr
        dut.egr_sent_valid.value = random.getrandbits(NUM_PORT)
        if sta and accept:
            accepts += 1
        elif sta:
            drops[sta_reason] += 1
        if ing:
            drops[ing_reason] += 1
        for egress in range(NUM_PORT):
            if egr >> egress & 1:
                txdrops[egress] += 1
                drops[13] += 1
        await RisingEdge(dut.clk)
    dut.sta_ev_valid.value = 0
    dut.ing_drop_valid.value = 0
    dut.egr_drop_valid.value = 0
    await ClockCycles(dut.clk, 5)
    for reason in range(1, 14):
        await bench.expect(DROP_BASE + 4 * reason, drops[reason], f"DROP_CNT {reason}")
    for egress in range(NUM_PORT):
        await bench.expect(TXDROP_BASE + 4 * egress, txdrops[egress], f"TXDROP_CNT {egress}")
    await bench.expect(ACCEPT_CNT, accepts, "ACCEPT_CNT")
    assert drops[13] > 1000

    # free cells follows its input
    for value in (0, 1, 4095, 4096, random.randrange(4097)):
        dut.buf_free_count.value = value
        await bench.expect(FREE_CELLS, value, "FREE_CELLS")

    # wrap at 2^32: start the accept counter just below
    dut.u_cnt.u_accept.high_q.value = 0xFFFF
    dut.u_cnt.u_accept.low_q.value = 0xFFFE
    await RisingEdge(dut.clk)
    for _ in range(5):
        dut.sta_ev_valid.value = 1
        dut.sta_ev_accept.value = 1
        await RisingEdge(dut.clk)
    dut.sta_ev_valid.value = 0
    await ClockCycles(dut.clk, 5)
    await bench.expect(ACCEPT_CNT, 3, "ACCEPT_CNT after wrapping")


@cocotb.test()
async def test_delay_and_rate_outputs(dut):
    """Delay classes are clamped to 500 ns and 20 us; rate profiles reach their outputs."""
    bench = CsrBench(dut)
    await bench.start()
    values = [0, 499, 500, 12345, 20000, 20001, 0xFFFFFFFF, 7000]
    for klass, value in enumerate(values):
        await bench.write(DELAY_BASE + 4 * klass, value)
    await ClockCycles(dut.clk, 2)
    delays = int(dut.cfg_delay_ns.value)
    for klass, value in enumerate(values):
        expected = min(max(value, 500), 20000)
        seen = (delays >> (32 * klass)) & 0xFFFFFFFF
        assert seen == expected, f"class {klass}: wrote {value}, output {seen}, expected {expected}"
        await bench.expect(DELAY_BASE + 4 * klass, value, f"delay {klass} reads back as written")
    modes, costs, bursts = [], [], []
    for profile in range(16):
        mode, cost, burst = random.randrange(4), random.getrandbits(32), random.getrandbits(32)
        modes.append(mode)
        costs.append(cost)
        bursts.append(burst)
        await bench.write(RATE_BASE + 0x10 * profile, mode)
        await bench.write(RATE_BASE + 0x10 * profile + 4, cost)
        await bench.write(RATE_BASE + 0x10 * profile + 8, burst)
    await ClockCycles(dut.clk, 2)
    for profile in range(16):
        assert (int(dut.cfg_rate_mode.value) >> (2 * profile)) & 3 == modes[profile]
        assert (int(dut.cfg_rate_cost.value) >> (32 * profile)) & 0xFFFFFFFF == costs[profile]
        assert (int(dut.cfg_rate_burst.value) >> (32 * profile)) & 0xFFFFFFFF == bursts[profile]


# drop log and interrupt

MODELED = (LOG_COUNT, LOG_POP, LOG_ENTRY0, LOG_ENTRY1, LOG_ENTRY2, IRQ_STATUS, IRQ_ENABLE)
UNMODELLED = CMD_DONE | KEY_DONE


class LogMonitor:
    """Feeds the log model with what the unit sees in every cycle, and checks
    every read of a modelled register and the irq output against it."""

    def __init__(self, dut):
        self.dut = dut
        self.model = LogModel()
        self.errors = []
        self.checked_reads = 0
        self.checked_irq = 0
        self.pending_read = None
        self.setup_seen = False

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def run(self):
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_sync_n.value):
                model.reset()
                self.pending_read = None
                self.setup_seen = False
                continue

            # a read samples the register in the first access cycle and
            # answers in the cycle with pready
            psel = int(dut.apb_psel.value)
            penable = int(dut.apb_penable.value)
            pwrite = int(dut.apb_pwrite.value)
            paddr = int(dut.apb_paddr.value)
            first_access = bool(psel and penable and self.setup_seen)
            self.setup_seen = bool(psel and not penable)
            if self.pending_read is not None and psel and penable and int(dut.apb_pready.value):
                address, expected = self.pending_read
                got = int(dut.apb_prdata.value)
                mask = 0xFFFFFFFF & ~UNMODELLED if address == IRQ_STATUS else 0xFFFFFFFF
                if (got ^ expected) & mask or int(dut.apb_pslverr.value):
                    self.error(f"read {address:#06x}: {got:#x}, model {expected:#x}")
                self.checked_reads += 1
                self.pending_read = None

            # irq follows status and enable by one cycle; command and key
            # completions are not modelled
            if not model.irq_enable_used & UNMODELLED:
                if int(dut.irq.value) != int(model.irq):
                    self.error(f"irq {int(dut.irq.value)}, model {int(model.irq)}")
                self.checked_irq += 1

            cycle = Cycle()
            if psel and not penable:
                cycle.pop = bool(pwrite) and paddr == LOG_POP
            if first_access and not pwrite and paddr in MODELED:
                self.pending_read = (paddr, model.read(paddr))
            if first_access and pwrite:
                cycle.write = (paddr, int(dut.apb_pwdata.value), int(dut.apb_pstrb.value))
            if int(dut.sta_ev_valid.value) and not int(dut.sta_ev_accept.value):
                cycle.commit = (int(dut.sta_ev_reason.value), int(dut.sta_ev_source.value),
                                int(dut.sta_ev_state_idx.value))
            if int(dut.ing_drop_valid.value):
                cycle.ingress = (int(dut.ing_drop_reason.value), int(dut.ing_drop_source.value))
            cycle.egress = int(dut.egr_drop_valid.value)
            cycle.time_ns = int(dut.time_ns.value)
            cycle.time_step = bool(int(dut.time_step.value))
            model.step(cycle)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[:5]}"


class LogBench(CsrBench):
    """Register bench with the log monitor and a driver of drops and time."""

    def __init__(self, dut):
        super().__init__(dut)
        self.monitor = LogMonitor(dut)
        self.queue = deque()
        self.active = False
        self.cycle_index = 0
        self.time = random.getrandbits(40)
        self.time_at = {}

    async def start(self, init=True):
        await super().start(init)
        self.launch()

    def launch(self):
        cocotb.start_soon(self.monitor.run())
        cocotb.start_soon(self.run_inputs())

    async def run_inputs(self):
        """time_ns moves on by a few ns a cycle and now and then jumps; queued
        drops go out one cycle each."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle_index += 1
            if random.random() < 0.01:
                self.time = random.getrandbits(64)
            self.time = (self.time + random.randint(1, 3)) % (1 << 64)
            dut.time_ns.value = self.time
            self.time_at[self.cycle_index] = self.time
            if self.queue:
                drops, applied = self.queue.popleft()
                self.drive(**drops)
                self.active = True
                applied.set()
            elif self.active:
                self.idle()
                self.active = False

    def drive(self, commit=None, ingress=None, egress=0, accept=None, time_step=0):
        dut = self.dut
        dut.sta_ev_valid.value = int(commit is not None or accept is not None)
        dut.sta_ev_accept.value = int(commit is None and accept is not None)
        reason, source, state = commit if commit is not None else (accept or (0, 0, 0))
        dut.sta_ev_reason.value = reason
        dut.sta_ev_source.value = source
        dut.sta_ev_state_idx.value = state
        dut.ing_drop_valid.value = int(ingress is not None)
        reason, source = ingress if ingress is not None else (random.randrange(16), random.randrange(32))
        dut.ing_drop_reason.value = reason
        dut.ing_drop_source.value = source
        dut.egr_drop_valid.value = egress
        dut.time_step.value = time_step

    def idle(self):
        self.drive()

    async def cycle(self, **drops):
        """Drops for one cycle; returns at the clock edge that starts that
        cycle, with the cycle's index, so calls in a row fill cycles in a row."""
        applied = Event()
        self.queue.append((drops, applied))
        await applied.wait()
        return self.cycle_index

    async def raw_transfer(self, write, addr, data=0, strobe=0xF):
        """One APB transfer whose setup phase is the cycle after the coming edge."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobe if write else 0
        return await finish_transfer(dut)

    async def pop(self):
        """Pop and read the entry: (valid, reason, source, state index, time)."""
        await self.write(LOG_POP, random.getrandbits(32), random.getrandbits(4))
        word0 = await self.read(LOG_ENTRY0)
        time = await self.read(LOG_ENTRY1) | await self.read(LOG_ENTRY2) << 32
        return word0 & 1, word0 >> 4 & 0xF, word0 >> 8 & 0x1F, word0 >> 16 & 0x1FFF, time

    async def drain(self, limit=LOG_DEPTH + 1):
        entries = []
        for _ in range(limit):
            entry = await self.pop()
            if not entry[0]:
                return entries
            entries.append(entry[1:])
        raise AssertionError("the log did not run empty")


async def finish_transfer(dut, limit=4):
    """Access phase of a transfer set up in the current cycle: (prdata, pslverr).
    Checks that the answer comes in the second access cycle, exactly."""
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        cycles += 1
        if int(dut.apb_pready.value):
            break
        assert int(dut.apb_prdata.value) == 0 and int(dut.apb_pslverr.value) == 0, "answer before pready"
        assert cycles < limit, "pready did not come"
    assert cycles == 2, f"access phase of {cycles} cycles"
    value, error = int(dut.apb_prdata.value), int(dut.apb_pslverr.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    return value, error


def random_commit():
    return random.randrange(1, 14), random.randrange(20), random.randrange(1 << 13)


def random_ingress():
    return random.choice([6, 7, 8, 11, 12]), random.randrange(20)


@cocotb.test()
async def test_log_first_cycle(dut):
    """Accesses and drops in the first cycle after reset, also after a reset in mid-traffic."""
    bench = LogBench(dut)
    dut.rst_n.value = 0
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, f"apb_{name}").value = 0
    bench.idle()
    dut.buf_free_count.value = 4096
    dut.egr_sent_valid.value = 0
    for name in ("buf", "lkp", "sta", "rel", "egr"):
        getattr(dut, f"{name}_init_done").value = 1
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench.launch()
    cocotb.start_soon(bench.table.run())
    cocotb.start_soon(bench.state.run())
    await ClockCycles(dut.clk, 3)

    for round_index in range(2):
        if round_index == 1:
            # reset with entries held, drops queued and a pop in its setup phase
            for _ in range(30):
                await bench.cycle(commit=random_commit(), ingress=random_ingress(), egress=random.getrandbits(20))
            assert bench.monitor.model.ring, "no entries before the reset"
            dut.apb_psel.value = 1
            dut.apb_pwrite.value = 1
            dut.apb_paddr.value = LOG_POP
            await RisingEdge(dut.clk)
            dut.rst_n.value = 0
            dut.apb_psel.value = 0
            dut.apb_pwrite.value = 0
            await ClockCycles(dut.clk, 3)

        # release with a read of LOG_COUNT and a drop from every source in the first cycle
        dut.rst_n.value = 1
        await RisingEdge(dut.rst_sync_n)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = LOG_COUNT
        bench.drive(commit=(1, 3, 77), ingress=(8, 17), egress=1 << 19)
        transfer = cocotb.start_soon(finish_transfer(dut))
        await RisingEdge(dut.clk)
        bench.idle()
        assert await transfer == (0, 0), "LOG_COUNT in the first cycle"
        if round_index == 0:
            bench.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
            bench.apb.return_int = True
            bench.apb.log.setLevel("WARNING")

        # the three drops come out in service order
        await bench.expect(LOG_LOST, 0, "LOG_LOST after reset")
        entries = []
        for _ in range(10):
            entry = await bench.pop()
            if entry[0]:
                entries.append(entry[1:4])
            if len(entries) == 3:
                break
        assert entries == [(1, 3, 77), (8, 17, 0), (13, 19, 0)], f"entries after reset: {entries}"
        await bench.expect(IRQ_STATUS, DROP_LOGGED, "IRQ_STATUS after the first drops")
        await bench.expect(LOG_COUNT, 0)
        assert int(dut.irq.value) == 0

    # a pop in the first cycle, then an enable write
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    await RisingEdge(dut.rst_sync_n)
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = LOG_POP
    dut.apb_pwdata.value = 0xFFFFFFFF
    dut.apb_pstrb.value = 0xF
    assert (await finish_transfer(dut))[1] == 0
    value, error = await bench.raw_transfer(False, LOG_ENTRY0)
    assert (value, error) == (0, 0), "entry after a pop of the empty log"
    await bench.raw_transfer(True, IRQ_ENABLE, 0xF)
    await bench.expect(IRQ_ENABLE, 0xF)
    await ClockCycles(dut.clk, 4)
    assert bench.monitor.checked_reads > 10
    bench.monitor.finish()


@cocotb.test()
async def test_log_wrap(dut):
    """More than 256 drops without pops: the newest 256 stay, oldest first, with their write times."""
    bench = LogBench(dut)
    await bench.start()
    sent = []
    for index in range(600):
        drop = (random.randrange(1, 13), random.randrange(20), random.randrange(1 << 13))
        sent.append((drop, await bench.cycle(commit=drop)))
        if index % 7 == 0:
            await bench.cycle()
    await ClockCycles(dut.clk, 10)
    await bench.expect(LOG_COUNT, 256, "LOG_COUNT of a full log")
    await bench.expect(IRQ_STATUS, DROP_LOGGED | LOG_OVERFLOW)
    await bench.expect(LOG_LOST, 0, "nothing lost: one drop a cycle fits")
    entries = await bench.drain()
    assert len(entries) == 256
    for (reason, source, state, time), (drop, index) in zip(entries, sent[-256:]):
        assert (reason, source, state) == drop
        # a lone commit drop is written three cycles after it is reported
        assert time == bench.time_at[index + 3], f"time {time:#x}, expected {bench.time_at[index + 3]:#x}"
    assert bench.monitor.model.overwritten == 600 - 256
    bench.monitor.finish()


async def random_software(bench, stop, pops=0.5):
    """Pops, reads and interrupt register writes in random order."""
    while not stop():
        choice = random.random()
        if choice < pops:
            await bench.pop()
        elif choice < pops + 0.15:
            await bench.read(random.choice([LOG_COUNT, IRQ_STATUS, IRQ_ENABLE, LOG_POP]))
        elif choice < pops + 0.25:
            await bench.write(IRQ_STATUS, random.getrandbits(4), random.getrandbits(4))
        elif choice < pops + 0.3:
            await bench.write(IRQ_ENABLE, random.getrandbits(32), random.getrandbits(4))
        else:
            await ClockCycles(bench.dut.clk, random.randint(1, 20))


@cocotb.test()
async def test_log_bursts(dut):
    """Bursts from every source at once, 20 egress drops in one cycle, with software popping meanwhile."""
    bench = LogBench(dut)
    await bench.start()
    done = False
    software = cocotb.start_soon(random_software(bench, lambda: done))
    for phase in range(6):
        # phases alternate between heavy bursts and light traffic
        heavy = phase % 2 == 0
        for _ in range(1500):
            if heavy and random.random() < 0.15:
                drops = dict(commit=random_commit(), ingress=random_ingress(), egress=(1 << 20) - 1)
            else:
                drops = {}
                rate = 0.4 if heavy else 0.05
                if random.random() < rate:
                    drops["commit"] = random_commit()
                elif random.random() < 0.3:
                    drops["accept"] = random_commit()
                if random.random() < rate:
                    drops["ingress"] = random_ingress()
                if random.random() < rate:
                    drops["egress"] = random.getrandbits(20) & random.getrandbits(20)
            drops["time_step"] = int(random.random() < 0.005)
            await bench.cycle(**drops)
    done = True
    await software
    await ClockCycles(dut.clk, 20)

    model = bench.monitor.model
    await bench.drain()
    assert model.queued() == 0
    await bench.expect(LOG_LOST, model.lost, "LOG_LOST")
    for reason in range(1, 14):
        await bench.expect(DROP_BASE + 4 * reason, model.drop_count[reason], f"DROP_CNT {reason}")
    assert model.offered == model.written + model.lost, "every drop is written or lost"
    assert model.lost > 100 and model.overwritten > 0, (model.lost, model.overwritten)
    assert min(model.taken_from) > 500, f"entries taken per queue: {model.taken_from}"
    events = model.events
    dut._log.info(f"written {model.written}, lost {model.lost}, overwritten {model.overwritten}, {events}")
    assert events["pop with write"] > 0 and events["pop of empty log"] > 0
    assert bench.monitor.checked_reads > 1000
    bench.monitor.finish()


@cocotb.test()
async def test_log_lost(dut):
    """Full queues lose drops: LOG_LOST counts them, DROP_CNT still has them, LOG_LOST wraps."""
    bench = LogBench(dut)
    await bench.start()
    model = bench.monitor.model

    # three cycles of 20 egress drops fit, three per port, and leave port by port
    for _ in range(3):
        await bench.cycle(egress=(1 << 20) - 1)
    await ClockCycles(dut.clk, 70)
    entries = await bench.drain()
    assert [entry[1] for entry in entries] == list(range(20)) * 3, [entry[1] for entry in entries]
    assert all(entry[0] == 13 and entry[2] == 0 for entry in entries)
    await bench.expect(LOG_LOST, 0, "LOG_LOST after three egress bursts")
    await bench.expect(IRQ_STATUS, DROP_LOGGED, "IRQ_STATUS without a loss")
    await bench.write(IRQ_STATUS, 0xF)

    # a fourth burst finds ports 2 to 19 full: the log has taken only ports 0 and 1
    for _ in range(4):
        await bench.cycle(egress=(1 << 20) - 1)
    await ClockCycles(dut.clk, 80)
    await bench.expect(LOG_LOST, 18, "LOG_LOST after four egress bursts")
    await bench.expect(DROP_BASE + 4 * 13, 140, "DROP_CNT egress full counts lost drops too")
    await bench.expect(IRQ_STATUS, DROP_LOGGED | LOG_OVERFLOW)
    await bench.write(IRQ_STATUS, 0xF)
    entries = await bench.drain()
    assert len(entries) == 62

    # every source at once, every cycle: three queues share the log
    for _ in range(40):
        await bench.cycle(commit=random_commit(), ingress=random_ingress(), egress=1 << 5)
    await ClockCycles(dut.clk, 40)
    await bench.expect(LOG_LOST, model.lost, "LOG_LOST after a flood of every source")
    assert model.lost - 18 > 40
    await bench.drain()
    assert model.offered == model.written + model.lost

    # wrap at 2^32, from a quiet unit
    await ClockCycles(dut.clk, 10)
    dut.u_log.u_lost.high_q.value = 0xFFFF
    dut.u_log.u_lost.low_q.value = 0xFFF0
    await RisingEdge(dut.clk)
    lost_before = model.lost
    for _ in range(6):
        await bench.cycle(egress=(1 << 20) - 1)
    await ClockCycles(dut.clk, 150)
    lost = model.lost - lost_before
    assert lost > 16
    await bench.expect(LOG_LOST, (0xFFFFFFF0 + lost) & 0xFFFFFFFF, "LOG_LOST after wrapping")
    await bench.drain()
    bench.monitor.finish()


async def raise_event(bench, bit):
    """One event of an interrupt status bit."""
    if bit == DROP_LOGGED:
        await bench.cycle(commit=random_commit())
    elif bit == LOG_OVERFLOW:
        # four bursts of 20 egress drops overflow the egress queue
        for _ in range(4):
            await bench.cycle(egress=(1 << 20) - 1)
        await ClockCycles(bench.dut.clk, 80)
    elif bit == TIME_STEP:
        await bench.cycle(time_step=1)
    elif bit == KEY_DONE:
        await bench.write(KEY_CMD, random.randrange(64))
        await bench.wait_status_clear(KEY_BUSY)
    else:
        await bench.write(TBL_CMD, 0x2)
        await bench.wait_status_clear(CMD_BUSY)
    # a drop is written three cycles after it is reported, irq follows two cycles later
    await ClockCycles(bench.dut.clk, 6)


@cocotb.test()
async def test_irq_bits(dut):
    """Each status bit: set by its event, masked by IRQ_ENABLE, cleared by writing one."""
    bench = LogBench(dut)
    await bench.start()
    bench.table.delay = (3, 3)
    bench.table.ready_low = 0.0
    for bit in (DROP_LOGGED, LOG_OVERFLOW, CMD_DONE, TIME_STEP, KEY_DONE):
        await bench.write(IRQ_ENABLE, IRQ_BITS & ~bit)
        await bench.drain()
        await bench.write(IRQ_STATUS, IRQ_BITS)
        await bench.expect(IRQ_STATUS, 0)
        await raise_event(bench, bit)
        status = await bench.read(IRQ_STATUS)
        expected = bit | (DROP_LOGGED if bit == LOG_OVERFLOW else 0)
        assert status == expected, f"bit {bit:#x}: IRQ_STATUS {status:#x}, expected {expected:#x}"

        # only this bit set, and disabled: no interrupt; the others enabled do not matter
        await bench.write(IRQ_STATUS, DROP_LOGGED if bit == LOG_OVERFLOW else 0)
        await bench.expect(IRQ_STATUS, bit)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == 0, f"bit {bit:#x}: irq while disabled"

        # enable: irq rises the cycle after the write lands
        await bench.write(IRQ_ENABLE, bit)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == 1, f"bit {bit:#x}: no irq when enabled"

        # writing zero, or a strobe without byte 0, does not clear
        await bench.write(IRQ_STATUS, 0)
        await bench.write(IRQ_STATUS, bit, strobe=0xE)
        await bench.expect(IRQ_STATUS, bit)
        assert int(dut.irq.value) == 1

        # writing one clears, and irq falls
        await bench.write(IRQ_STATUS, bit)
        await bench.expect(IRQ_STATUS, 0)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == 0, f"bit {bit:#x}: irq after clearing"

        # a new event raises it again
        await raise_event(bench, bit)
        assert int(dut.irq.value) == 1, f"bit {bit:#x}: no irq after a new event"
        await bench.write(IRQ_ENABLE, 0)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == 0
        await bench.drain()

    # an event in the access phase of the clearing write keeps its bit
    await bench.write(IRQ_STATUS, IRQ_BITS)
    await bench.cycle(time_step=1)
    await ClockCycles(dut.clk, 3)
    await bench.expect(IRQ_STATUS, TIME_STEP)
    await FallingEdge(dut.clk)
    transfer = cocotb.start_soon(bench.raw_transfer(True, IRQ_STATUS, TIME_STEP))
    await FallingEdge(dut.clk)
    await bench.cycle(time_step=1)
    await transfer
    await bench.expect(IRQ_STATUS, TIME_STEP, "TIME_STEP set in the cycle of its clearing write")
    # in the second access cycle too
    await FallingEdge(dut.clk)
    transfer = cocotb.start_soon(bench.raw_transfer(True, IRQ_STATUS, TIME_STEP))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await bench.cycle(time_step=1)
    await transfer
    await bench.expect(IRQ_STATUS, TIME_STEP, "TIME_STEP set in the answer cycle of its clearing write")
    # in the setup phase it comes before the clear
    await FallingEdge(dut.clk)
    transfer = cocotb.start_soon(bench.raw_transfer(True, IRQ_STATUS, TIME_STEP))
    await bench.cycle(time_step=1)
    await transfer
    await bench.expect(IRQ_STATUS, 0, "TIME_STEP set in the setup phase of its clearing write")
    assert bench.monitor.model.events["event during clear"] >= 1
    assert bench.monitor.checked_irq > 100
    bench.monitor.finish()


@cocotb.test()
async def test_log_pop_race(dut):
    """A pop in the cycle an entry is written: of an empty, a one-entry and a full log."""
    bench = LogBench(dut)
    await bench.start()
    model = bench.monitor.model

    async def pop_at(offset, drop):
        """Report a drop, and pop with the setup phase offset cycles later."""
        await FallingEdge(dut.clk)
        await bench.cycle(commit=drop)
        await ClockCycles(dut.clk, offset - 1)
        _, error = await bench.raw_transfer(True, LOG_POP, random.getrandbits(32))
        assert not error
        await ClockCycles(dut.clk, 4)
        word0 = await bench.read(LOG_ENTRY0)
        return (word0 & 1, word0 >> 4 & 0xF, word0 >> 8 & 0x1F, word0 >> 16 & 0x1FFF)

    # empty log: the write three cycles after the drop lands after the pop
    for offset, valid in ((2, 0), (3, 0), (4, 1)):
        drop = random_commit()
        entry = await pop_at(offset, drop)
        assert entry[0] == valid, f"pop {offset} cycles after the drop of an empty log: {entry}"
        if valid:
            assert entry[1:] == drop
            await bench.expect(LOG_COUNT, 0)
        else:
            await bench.expect(LOG_COUNT, 1, f"pop {offset} cycles after the drop left the entry")
            assert (await bench.pop())[1:4] == drop
        await bench.write(IRQ_STATUS, 0xF)

    # one entry held: the pop takes it, the new one stays
    for offset in (2, 3, 4):
        old = random_commit()
        await bench.cycle(commit=old)
        await ClockCycles(dut.clk, 5)
        drop = random_commit()
        entry = await pop_at(offset, drop)
        assert entry == (1,) + old, f"pop with one entry held, offset {offset}: {entry}"
        await bench.expect(LOG_COUNT, 1)
        assert (await bench.pop())[1:4] == drop

    # full log: a pop up to the write cycle frees the slot, one cycle later it is too late
    for offset, overwrite in ((2, False), (3, False), (4, True)):
        await bench.write(IRQ_STATUS, 0xF)
        filled = [random_commit() for _ in range(LOG_DEPTH)]
        for drop in filled:
            await bench.cycle(commit=drop)
        await ClockCycles(dut.clk, 6)
        await bench.expect(LOG_COUNT, LOG_DEPTH)
        await bench.expect(IRQ_STATUS, DROP_LOGGED, "a log filled to 256 has not overflowed")
        drop = random_commit()
        entry = await pop_at(offset, drop)
        await bench.expect(LOG_COUNT, LOG_DEPTH - 1 if overwrite else LOG_DEPTH)
        status = await bench.read(IRQ_STATUS)
        if overwrite:
            assert status & LOG_OVERFLOW, f"offset {offset}: no overflow"
            expected, rest = filled[1], filled[2:]
        else:
            assert not status & LOG_OVERFLOW, f"offset {offset}: overflow although the pop freed a slot"
            expected, rest = filled[0], filled[1:]
        assert entry == (1,) + expected, f"full log, offset {offset}: popped {entry}"
        entries = await bench.drain()
        assert [tuple(item[:3]) for item in entries] == rest + [drop], f"full log, offset {offset}: order"
    events = model.events
    assert events["pop of full log with write"] >= 1 and events["pop of empty log with write"] >= 1, events
    bench.monitor.finish()


# access timing, security profiles and keys


@cocotb.test()
async def test_apb_timing(dut):
    """Every access has one wait state; a write is seen by the next transfer, back to back."""
    bench = LogBench(dut)
    await bench.start()
    port_tos = port_reg(1, 0x28)
    values = [random.getrandbits(32) for _ in range(20)]
    for value in values:
        # setup phases straight after the previous transfer, no idle cycle
        _, error = await bench.raw_transfer(True, SEC_BASE + 0x10 * 7 + 4, value)
        assert not error
        got, error = await bench.raw_transfer(False, SEC_BASE + 0x10 * 7 + 4)
        assert (got, error) == (value, 0), f"SEC_WINDOW 7 read {got:#x} after writing {value:#x}"
    got, error = await bench.raw_transfer(False, 0x0000)
    assert (got, error) == (ID_VALUE, 0)
    got, error = await bench.raw_transfer(False, 0x0018)
    assert (got, error) == (0, 1), "unmapped read"
    _, error = await bench.raw_transfer(True, 0x0018, 0xFFFFFFFF)
    assert error, "unmapped write"
    _, error = await bench.raw_transfer(True, port_tos, 0x1234, strobe=0x2)
    assert not error
    got, _ = await bench.raw_transfer(False, port_tos)
    assert got == 0x1240, f"TPL_IP with byte 1 written: {got:#x}"

    # the address and data may change outside the setup and access phases
    dut.apb_paddr.value = 0x0014
    dut.apb_pwdata.value = 0xFFFFFFFF
    dut.apb_pwrite.value = 1
    await ClockCycles(dut.clk, 3)
    dut.apb_pwrite.value = 0
    await bench.expect(IRQ_ENABLE, 0, "IRQ_ENABLE after bus activity without psel")
    bench.monitor.finish()


@cocotb.test()
async def test_transfers_in_reset(dut):
    """rst_n low for 20 cycles while the master keeps going: a write set up in
    the fourth cycle of reset and a read set up after it are answered in their
    second access cycle with pslverr and zero data, and the write is lost."""
    bench = CsrBench(dut)
    await bench.start()
    tpl_dmac_lo = port_reg(0, 0x08)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    cycles = 3
    for write, addr in ((True, tpl_dmac_lo), (False, 0x0000)):
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = 0x12345678 if write else 0
        dut.apb_pstrb.value = 0xF if write else 0
        got, error = await finish_transfer(dut)
        cycles += 3
        what = "write of TPL_DMAC_LO" if write else "read of ID"
        assert (got, error) == (0, 1), f"{what} in reset: prdata {got:#x}, pslverr {error}"
    await ClockCycles(dut.clk, 20 - cycles)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    await bench.set_init(True)
    await bench.expect(tpl_dmac_lo, 0, "TPL_DMAC_LO after a write in reset")
    await bench.expect(0x0000, ID_VALUE, "ID after reset")


@cocotb.test()
async def test_setup_in_reset(dut):
    """The unit leaves reset at the second clock edge after rst_n rises. A
    transfer set up in the cycle in which rst_n rises, or earlier, is answered
    on time with pslverr and zero and writes nothing. One set up in the next
    cycle is carried out."""
    bench = CsrBench(dut)
    await bench.start()
    cases = [(lead, write) for lead in (2, 1, 0, -1, -2) for write in (True, False)]
    random.shuffle(cases)
    for lead, write in cases:
        # lead: cycles from the start of the setup phase to the rise of rst_n
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        if lead < 0:
            dut.rst_n.value = 1
            await ClockCycles(dut.clk, -lead)
        value = random.getrandbits(32)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = 0x0024
        dut.apb_pwdata.value = value
        dut.apb_pstrb.value = 0xF
        transfer = cocotb.start_soon(finish_transfer(dut))
        if lead > 0:
            await ClockCycles(dut.clk, lead)
        dut.rst_n.value = 1
        got, error = await transfer
        carried = lead < 0
        what = f"{'write' if write else 'read'} of TUN_FLUSH, rst_n rising {lead} cycles after its setup phase began"
        if write:
            assert error == int(not carried), f"{what}: pslverr {error}"
            await bench.expect(0x0024, value if carried else 10000, what)
        else:
            assert (got, error) == ((10000, 0) if carried else (0, 1)), f"{what}: {got:#x}, pslverr {error}"


def sec_limits(mac_len, fresh_len, fresh_bits):
    """Profile fields as the hardware uses them (interface specification, Registers)."""
    mac_len = min(max(mac_len, 3), 16)
    fresh_len = min(fresh_len, 4)
    return mac_len, fresh_len, min(fresh_bits, 8 * fresh_len)


def sec_outputs(dut, profile):
    def field(name, width):
        return (int(getattr(dut, name).value) >> (profile * width)) & ((1 << width) - 1)

    return (field("cfg_sec_mac_len", 5), field("cfg_sec_fresh_len", 3), field("cfg_sec_fresh_bits", 6),
            field("cfg_sec_window", 32))


@cocotb.test()
async def test_security_profiles(dut):
    """SEC_CFG and SEC_WINDOW read back as written; the outputs carry the limited values
    from the first cycle after the write transfer."""
    bench = CsrBench(dut)
    await bench.start()
    shadow = {profile: [0, 0] for profile in range(NUM_PROF)}
    cases = [(mac, fresh, bits) for mac in range(32) for fresh in range(8) for bits in (0, 8 * fresh, 8 * fresh + 1)]
    cases = [case for case in cases if case[2] < 64]
    random.shuffle(cases)
    cases = cases[:300] + [(0, 0, 63), (2, 7, 63), (3, 4, 32), (16, 4, 33), (17, 5, 40), (31, 1, 9), (1, 0, 1)]
    for index, (mac, fresh, bits) in enumerate(cases):
        profile = index % NUM_PROF
        window = random.getrandbits(32)
        word = mac | fresh << 8 | bits << 16
        junk = random.getrandbits(32) & ~0x003F071F
        await bench.write(SEC_BASE + 0x10 * profile, word | junk)
        await bench.write(SEC_BASE + 0x10 * profile + 4, window)
        shadow[profile] = [word, window]
        await FallingEdge(dut.clk)
        expected = sec_limits(mac, fresh, bits) + (window,)
        seen = sec_outputs(dut, profile)
        assert seen == expected, f"profile {profile}: wrote {(mac, fresh, bits)}, outputs {seen}, expected {expected}"
        if index % 5 == 0:
            await bench.expect(SEC_BASE + 0x10 * profile, word, f"SEC_CFG {profile} reads back as written")

    # byte strobes, and every profile independent
    for _ in range(100):
        profile = random.randrange(NUM_PROF)
        offset = random.choice([0, 4])
        data, strobe = random.getrandbits(32), random.getrandbits(4)
        await bench.write(SEC_BASE + 0x10 * profile + offset, data, strobe)
        mask = 0x003F071F if offset == 0 else 0xFFFFFFFF
        shadow[profile][offset // 4] = strobe_merge(shadow[profile][offset // 4], data, strobe) & mask
    await ClockCycles(dut.clk, 2)
    for profile in range(NUM_PROF):
        word, window = shadow[profile]
        await bench.expect(SEC_BASE + 0x10 * profile, word)
        await bench.expect(SEC_BASE + 0x10 * profile + 4, window)
        expected = sec_limits(word & 0x1F, word >> 8 & 7, word >> 16 & 0x3F) + (window,)
        assert sec_outputs(dut, profile) == expected, f"profile {profile} after strobed writes"

    # the block ends at profile 15: the rest of each stride is unmapped
    for profile in range(NUM_PROF):
        for offset in (0x8, 0xC):
            assert await bench.read(SEC_BASE + 0x10 * profile + offset, error=True) == 0
    assert not bench.key.loads


@cocotb.test()
async def test_key_load(dut):
    """KEY_VALUE and KEY_CMD load keys through the handshake; both read zero; a load
    while busy is refused; KEY_BUSY and KEY_DONE follow the MAC side."""
    bench = CsrBench(dut)
    await bench.start()
    key = bench.key
    value_words = [0, 0, 0, 0]

    async def write_value(strobes=True):
        for word in random.sample(range(4), 4):
            data = random.getrandbits(32)
            strobe = random.choice([0xF, 0xF, random.getrandbits(4)]) if strobes else 0xF
            await bench.write(KEY_VALUE[word], data, strobe)
            value_words[word] = strobe_merge(value_words[word], data, strobe)

    def value():
        return sum(word << (32 * index) for index, word in enumerate(value_words))

    # plain loads, with the MAC side stalling now and then
    key.stall = 0.3
    await bench.write(IRQ_ENABLE, KEY_DONE)
    expected = []
    for _ in range(25):
        await write_value()
        index = random.randrange(64)
        for addr in WO_REGS:
            await bench.expect(addr, 0, f"write-only {addr:#x}")
        await bench.write(KEY_CMD, index | random.getrandbits(26) << 6)
        expected.append((index, value()))
        status = await bench.wait_status_clear(KEY_BUSY)
        assert status == INIT_DONE, f"STATUS {status:#x} after a key load"
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 1, "no irq after KEY_DONE"
        await bench.expect(IRQ_STATUS, KEY_DONE)
        await bench.write(IRQ_STATUS, KEY_DONE)
        await bench.expect(IRQ_STATUS, 0)
    assert key.loads == expected, "keys handed to the MAC side"

    # a slow MAC side: a second KEY_CMD is refused, KEY_VALUE writes do not touch the pending key
    key.delay = (40, 60)
    key.stall = 0.0
    for stall_first in (False, True):
        before = len(key.loads)
        await write_value(strobes=False)
        first = (random.randrange(64), value())
        if stall_first:
            # ready held low: the request waits with its index and value unchanged
            key.stall = 1.0
        await bench.write(KEY_CMD, first[0])
        status = await bench.read(STATUS)
        assert status & KEY_BUSY, "KEY_BUSY after KEY_CMD"
        await write_value()
        await bench.write(KEY_CMD, random.randrange(64), error=True)
        await bench.expect(KEY_CMD, 0)
        assert await bench.read(STATUS) & KEY_BUSY
        await bench.expect(IRQ_STATUS, 0, "no KEY_DONE before the key is stored")
        if stall_first:
            await ClockCycles(dut.clk, 30)
            assert int(dut.csr_key_valid.value) == 1, "request dropped while ready is low"
            key.stall = 0.0
        await bench.wait_status_clear(KEY_BUSY, limit=100)
        assert key.loads[before:] == [first], f"loads {key.loads[before:]}, expected {[first]}"
        await bench.expect(IRQ_STATUS, KEY_DONE)
        await bench.write(IRQ_STATUS, KEY_DONE)

        # the value written while busy is the one the next load takes
        key.delay = (1, 3)
        index = random.randrange(64)
        await bench.write(KEY_CMD, index)
        await bench.wait_status_clear(KEY_BUSY)
        assert key.loads[-1] == (index, value())
        await bench.write(IRQ_STATUS, KEY_DONE)
        key.delay = (40, 60)

    # a table command and a key load run side by side
    key.delay = (20, 20)
    await bench.write(KEY_CMD, 9)
    await bench.write(TBL_CMD, 0x2)
    status = await bench.read(STATUS)
    assert status & KEY_BUSY
    await bench.wait_status_clear(KEY_BUSY | CMD_BUSY, limit=100)
    await bench.expect(IRQ_STATUS, KEY_DONE | CMD_DONE)
    key.finish()

# banked counters

CNT_SNAP = 0x0900
CNT_STATUS = 0x0904
ROUTE_CNT_CMD = 0x0908
ROUTE_ACCEPT = 0x090C
ROUTE_DROP = 0x0910
SNAP_DROP = 0x0A00
SNAP_ACCEPT = 0x0A40
SNAP_STEP = 0x0A44
SNAP_TXDROP = 0x0A80
SNAP_RX_FRAMES = 0x0B00
SNAP_RX_BYTES = 0x0B80
SNAP_TX_FRAMES = 0x0C00
SNAP_TX_BYTES = 0x0C80
SNAP_BUSY, ROUTE_BUSY = 1, 2
NUM_CAN = 16
# a longer frame counts as this many bytes
MAX_FRAME_BYTES = 65535
DLC_LENGTHS = (0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64)
COUNTER_INPUTS = (
    "sta_cnt_swap", "sta_cnt_rd_done", "sta_cnt_rd_accept", "sta_cnt_rd_drop",
    "eth_rx_beat", "eth_rx_last", "eth_rx_keep", "eth_tx_beat", "eth_tx_last", "eth_tx_user",
    "eth_tx_keep", "can_rx_beat", "can_rx_last", "can_rx_dlc", "can_rx_fdf", "can_tx_beat",
    "can_tx_last", "can_tx_error", "can_tx_dlc", "can_tx_fdf",
)


def snap_registers():
    regs = {("drop", reason): SNAP_DROP + 4 * reason for reason in range(1, 14)}
    regs["accept"] = SNAP_ACCEPT
    regs["step"] = SNAP_STEP
    for port in range(NUM_PORT):
        regs["txdrop", port] = SNAP_TXDROP + 4 * port
        regs["rx_frames", port] = SNAP_RX_FRAMES + 4 * port
        regs["rx_bytes", port] = SNAP_RX_BYTES + 4 * port
        regs["tx_frames", port] = SNAP_TX_FRAMES + 4 * port
        regs["tx_bytes", port] = SNAP_TX_BYTES + 4 * port
    return regs


MAPPED.update(snap_registers().values())
MAPPED.update((CNT_SNAP, CNT_STATUS, ROUTE_CNT_CMD, ROUTE_ACCEPT, ROUTE_DROP))


def can_length(dlc, fdf):
    return DLC_LENGTHS[dlc] if fdf else min(dlc, 8)


class PortFrames:
    """Frames of one direction on the 20 ports: Ethernet beats with tkeep,
    CAN beats with the code held through the frame, and an error flag on
    some last beats."""

    def __init__(self, rate, errors):
        self.rate = rate
        self.errors = errors
        self.left = [0] * NUM_PORT
        self.bytes = [0] * NUM_PORT
        self.head = [(0, 0)] * NUM_PORT
        # Ethernet frames to send next, as beats and bytes of the last beat
        self.forced = {}
        self.last = {}

    def step(self):
        """One cycle: returns the beat vectors and the whole frames."""
        beat = last = error = keep = dlc = fdf = 0
        frames = []
        for port in range(NUM_PORT):
            if not self.left[port]:
                if port in self.forced:
                    self.left[port], self.last[port] = self.forced.pop(port)
                    self.bytes[port] = 0
                elif random.random() >= self.rate:
                    continue
                elif port < NUM_CAN:
                    code, flex = random.randrange(16), random.getrandbits(1)
                    self.head[port] = (code, flex)
                    self.bytes[port] = can_length(code, flex)
                    self.left[port] = max(1, (self.bytes[port] + 7) // 8)
                else:
                    self.left[port] = random.randint(1, 12)
                    self.bytes[port] = 0
            beat |= 1 << port
            self.left[port] -= 1
            code, flex = self.head[port]
            if port < NUM_CAN:
                dlc |= code << (4 * port)
                fdf |= flex << port
            else:
                count = 8
                if not self.left[port]:
                    count = self.last.pop(port) if port in self.last else random.randint(1, 8)
                keep |= ((1 << count) - 1) << (8 * (port - NUM_CAN))
                self.bytes[port] += count
            if not self.left[port]:
                last |= 1 << port
                bad = random.random() < self.errors
                error |= bad << port
                if not bad:
                    frames.append((port, self.bytes[port]))
        return beat, last, error, keep, dlc, fdf, frames


class CounterBench(CsrBench):
    """Event inputs and the order and state unit's side of snapshots and
    route reads, with the banks as the specification defines them."""

    def __init__(self, dut):
        super().__init__(dut)
        self.banks = [{}, {}]
        self.live = 0
        self.totals = {}
        self.sums = {}
        self.rx = PortFrames(0.02, 0.0)
        self.tx = PortFrames(0.02, 0.1)
        self.late = [[], []]
        self.swap_at = None
        self.route_at = None
        self.route_values = None
        self.events = True
        self.swaps = 0
        self.hold = False
        self.cycle = 0

    def count(self, name, amount):
        if amount:
            for table in (self.banks[self.live], self.totals):
                table[name] = table.get(name, 0) + amount

    def take(self, name, value):
        want = self.banks[self.live ^ 1].pop(name, 0) & 0xFFFFFFFF
        assert value == want, f"{name}: read {value}, expected {want}"
        self.sums[name] = self.sums.get(name, 0) + value

    async def run(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            self.cycle = cycle
            if int(dut.csr_cnt_snap.value):
                self.swap_at = cycle + random.randint(1, 6)
            if int(dut.csr_cnt_rd_valid.value):
                self.route_at = cycle + random.randint(2, 20)
            if self.hold:
                for name in ("swap_at", "route_at"):
                    if getattr(self, name) is not None and getattr(self, name) <= cycle:
                        setattr(self, name, cycle + 1)
            swap = self.swap_at == cycle
            dut.sta_cnt_swap.value = int(swap)
            if swap:
                self.swap_at = None
                self.live ^= 1
                self.swaps += 1
            done = self.route_at == cycle
            dut.sta_cnt_rd_done.value = int(done)
            if done:
                self.route_at = None
                self.route_values = (random.getrandbits(32), random.getrandbits(32))
                dut.sta_cnt_rd_accept.value = self.route_values[0]
                dut.sta_cnt_rd_drop.value = self.route_values[1]

            # port frames count two cycles after their last beat
            for name, amount in self.late[0]:
                self.count(name, amount)
            self.late = self.late[1:] + [[]]
            if not self.events:
                for name in ("sta_ev_valid", "ing_drop_valid", "egr_drop_valid", "time_step",
                             "eth_rx_beat", "eth_tx_beat", "can_rx_beat", "can_tx_beat"):
                    getattr(dut, name).value = 0
                continue

            sta = random.random() < 0.5
            accept = random.getrandbits(1)
            sta_reason = random.randrange(16)
            ing = random.random() < 0.2
            ing_reason = random.randrange(16)
            egr = random.getrandbits(NUM_PORT) if random.random() < 0.2 else 0
            step = random.random() < 0.01
            dut.sta_ev_valid.value = int(sta)
            dut.sta_ev_accept.value = accept
            dut.sta_ev_reason.value = sta_reason
            dut.ing_drop_valid.value = int(ing)
            dut.ing_drop_reason.value = ing_reason
            dut.egr_drop_valid.value = egr
            dut.time_step.value = int(step)
            if sta and accept:
                self.count("accept", 1)
            elif sta and 1 <= sta_reason <= 13:
                self.count(("drop", sta_reason), 1)
            if ing and 1 <= ing_reason <= 13:
                self.count(("drop", ing_reason), 1)
            for egress in range(NUM_PORT):
                if egr >> egress & 1:
                    self.count(("txdrop", egress), 1)
                    self.count(("drop", 13), 1)
            self.count("step", int(step))

            for kind, frames, prefix in (("rx", self.rx, "rx"), ("tx", self.tx, "tx")):
                beat, last, error, keep, dlc, fdf, whole = frames.step()
                getattr(dut, f"eth_{prefix}_beat").value = beat >> NUM_CAN
                getattr(dut, f"eth_{prefix}_last").value = last >> NUM_CAN
                getattr(dut, f"eth_{prefix}_keep").value = keep
                getattr(dut, f"can_{prefix}_beat").value = beat & 0xFFFF
                getattr(dut, f"can_{prefix}_last").value = last & 0xFFFF
                getattr(dut, f"can_{prefix}_dlc").value = dlc
                getattr(dut, f"can_{prefix}_fdf").value = fdf
                if kind == "tx":
                    dut.eth_tx_user.value = error >> NUM_CAN
                    dut.can_tx_error.value = error & 0xFFFF
                for port, length in whole:
                    self.late[-1].append(((f"{kind}_frames", port), 1))
                    self.late[-1].append(((f"{kind}_bytes", port), min(length, MAX_FRAME_BYTES)))

    async def wait_counters(self, limit=1000):
        for _ in range(limit):
            if not await self.read(CNT_STATUS) & (SNAP_BUSY | ROUTE_BUSY):
                return
        raise AssertionError("CNT_STATUS stuck busy")

    async def snapshot(self, refusals=False):
        # a second snapshot, a route read and a shadow read are refused
        # until it is done
        self.hold = refusals
        await self.write(CNT_SNAP, 1)
        written = self.cycle
        if refusals:
            assert await self.read(CNT_STATUS) & SNAP_BUSY
            await self.write(CNT_SNAP, 1, error=True)
            await self.write(ROUTE_CNT_CMD, 1, error=True)
            assert await self.read(SNAP_ACCEPT, error=True) == 0
            assert await self.read(SNAP_RX_BYTES + 4 * 17, error=True) == 0
            self.hold = False
        await self.wait_counters()
        # the stand-in swaps within six cycles, a poll takes three
        if not refusals:
            assert self.cycle - written <= 200 + 3, f"snapshot busy for {self.cycle - written} cycles"


    async def read_all(self, names=None):
        regs = snap_registers()
        for name in names or regs:
            self.take(name, await self.read(regs[name]))


@cocotb.test()
async def test_snapshot_counters(dut):
    """Global counters in two banks: events under random load, snapshots,
    read-and-clear, refusals, and sums over snapshots equal to the totals."""
    bench = CounterBench(dut)
    for name in COUNTER_INPUTS:
        getattr(dut, name).value = 0
    await bench.start(init=False)

    # commands before INIT_DONE are refused
    await bench.write(CNT_SNAP, 1, error=True)
    await bench.write(ROUTE_CNT_CMD, 5, error=True)
    await bench.set_init(True)
    cocotb.start_soon(bench.run())

    names = list(snap_registers())
    for round_index in range(12):
        await ClockCycles(dut.clk, random.randint(50, 400))
        await bench.snapshot(refusals=round_index % 3 == 0)
        await bench.read_all(random.sample(names, 40))

        # a route read returns what the order and state unit sent
        index = random.randrange(4184)
        bench.hold = True
        await bench.write(ROUTE_CNT_CMD, index)
        assert int(dut.csr_cnt_rd_index.value) == index
        assert await bench.read(CNT_STATUS) & ROUTE_BUSY
        await bench.write(CNT_SNAP, 1, error=True)
        await bench.write(ROUTE_CNT_CMD, index, error=True)
        bench.hold = False
        await bench.wait_counters()
        await bench.expect(ROUTE_ACCEPT, bench.route_values[0], "ROUTE_ACCEPT")
        await bench.expect(ROUTE_DROP, bench.route_values[1], "ROUTE_DROP")

    bench.events = False
    await ClockCycles(dut.clk, 20)
    for _ in range(2):
        await bench.snapshot()
        await bench.read_all()
    assert not any(bench.banks[0].values()) and not any(bench.banks[1].values())
    for name, total in bench.totals.items():
        assert bench.sums.get(name, 0) == total & 0xFFFFFFFF, f"{name}: {bench.sums.get(name)} vs {total}"
    assert bench.swaps == 14 and bench.totals[("drop", 13)] > 1000
    assert sum(bench.totals.get(("rx_bytes", port), 0) for port in range(NUM_PORT)) > 0


@cocotb.test()
async def test_long_frame_bytes(dut):
    """Frames of 65,535 bytes count as themselves and longer ones as 65,535
    bytes, on receive and on transmit."""
    bench = CounterBench(dut)
    bench.rx = PortFrames(0.0, 0.0)
    bench.tx = PortFrames(0.0, 0.0)
    await bench.start()
    cocotb.start_soon(bench.run())

    # 65,535, 65,536 and 70,001 bytes
    shapes = {NUM_CAN: (8192, 7), NUM_CAN + 1: (8192, 8), NUM_CAN + 3: (8751, 1)}
    for port, shape in shapes.items():
        bench.rx.forced[port] = shape
        bench.tx.forced[port] = shape
    await ClockCycles(dut.clk, 2)
    while any(bench.rx.left) or any(bench.tx.left):
        await ClockCycles(dut.clk, 100)
    await ClockCycles(dut.clk, 10)

    names = [(kind, port) for kind in ("rx_frames", "rx_bytes", "tx_frames", "tx_bytes") for port in shapes]
    await bench.snapshot()
    await bench.read_all(names)
    for port in shapes:
        for kind in ("rx", "tx"):
            assert bench.sums[(f"{kind}_frames", port)] == 1, f"{kind} frames of port {port}"
            assert bench.sums[(f"{kind}_bytes", port)] == MAX_FRAME_BYTES, f"{kind} bytes of port {port}"


async def answer_route_reads(dut, reads):
    while True:
        await FallingEdge(dut.clk)
        if int(dut.csr_cnt_rd_valid.value):
            reads.append(int(dut.csr_cnt_rd_index.value))
            for _ in range(random.randint(1, 6)):
                await FallingEdge(dut.clk)
            dut.sta_cnt_rd_accept.value = random.getrandbits(32)
            dut.sta_cnt_rd_drop.value = random.getrandbits(32)
            dut.sta_cnt_rd_done.value = 1
            await FallingEdge(dut.clk)
            dut.sta_cnt_rd_done.value = 0


@cocotb.test()
async def test_state_index_range(dut):
    """A state index past the last state is refused by ST_CMD and ROUTE_CNT_CMD
    and changes nothing, with byte lanes merged before the check."""
    bench = CsrBench(dut)
    await bench.start()
    state = bench.state
    reads = []
    cocotb.start_soon(answer_route_reads(dut, reads))
    edges = [0, NUM_STATE - 1, NUM_STATE, NUM_STATE + 1, 0x1FFF]

    # state commands, some with partial byte lanes
    stored = 0
    refusals = 0
    for round_index in range(120):
        if round_index < len(edges):
            index = edges[round_index]
        elif random.random() < 0.5:
            index = random.randrange(NUM_STATE, 0x2000)
        else:
            index = random.randrange(NUM_STATE)
        data = (index << 16) | random.randrange(4) | (random.getrandbits(32) & ~CMD_REGS[ST_CMD])
        strobe = 0xF if round_index < len(edges) else random.choice([0xF, 0xF, 0x4, 0x8, 0xC, 0xD])
        word = strobe_merge(stored, data, strobe) & CMD_REGS[ST_CMD]
        op, merged = word & 0x3, word >> 16
        allowed = merged < NUM_STATE
        count = len(state.commands)
        await bench.write(ST_CMD, data, strobe, error=not allowed)
        if allowed:
            stored = word
            if op in (1, 2):
                await bench.wait_status_clear(ST_BUSY)
                assert len(state.commands) == count + 1
                assert state.commands[-1][:2] == (op, merged)
                await bench.expect(IRQ_STATUS, CMD_DONE)
                await bench.write(IRQ_STATUS, CMD_DONE)
                count += 1
        else:
            refusals += 1
            await ClockCycles(dut.clk, 10)
            assert not await bench.read(STATUS) & ST_BUSY
            await bench.expect(IRQ_STATUS, 0, "IRQ_STATUS after a refused ST_CMD")
        assert len(state.commands) == count
        await bench.expect(ST_CMD, stored, "ST_CMD read-back")
    assert refusals > 20

    # route reads
    for round_index in range(60):
        if round_index < len(edges):
            index = edges[round_index]
        else:
            index = random.randrange(0x2000)
        allowed = index < NUM_STATE
        count = len(reads)
        await bench.write(ROUTE_CNT_CMD, index, error=not allowed)
        if allowed:
            for _ in range(100):
                if not await bench.read(CNT_STATUS) & ROUTE_BUSY:
                    break
            else:
                raise AssertionError("ROUTE_BUSY stuck")
            assert reads[count:] == [index]
        else:
            await ClockCycles(dut.clk, 10)
            assert not await bench.read(CNT_STATUS) & ROUTE_BUSY
            assert len(reads) == count, "a refused ROUTE_CNT_CMD started a read"
