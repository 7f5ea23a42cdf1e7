import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge

from lkp_model import (
    EXACT_ROWS,
    FORCED_MASK,
    HIT_DEFAULT,
    HIT_EXACT,
    HIT_NONE,
    HIT_TERN,
    KEY_MASK,
    NUM_DEFAULT,
    OP_INVALIDATE,
    OP_NONE,
    OP_READ,
    OP_WRITE,
    TERN_ENTRIES,
    TGT_DEFAULT,
    TGT_EXACT,
    TGT_TERN,
    TYPE_CAN,
    TYPE_ETH,
    TYPE_UDP,
    CuckooPlacer,
    LookupModel,
    candidates,
    default_index,
    make_key,
    random_action,
    random_key,
)

LATENCY = 6
TAG_W = 9


class Command:
    def __init__(self, op, target, index, key=0, mask=0, action=0):
        self.op = op
        self.target = target
        self.index = index
        self.key = key
        self.mask = mask
        self.action = action
        self.accept_cycle = None
        self.done_cycle = None
        self.read = None
        self.done = Event()


class InFlight:
    def __init__(self, key, tag, cycle, allowed):
        self.key = key
        self.tag = tag
        self.cycle = cycle
        self.allowed = allowed


class LkpBench:
    """Drives keys and table commands, and checks every result against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.model = LookupModel()
        self.cycle = 0
        self.key_queue = deque()
        self.key_current = None
        self.key_gap = 0.0
        self.in_flight = deque()
        self.results = 0
        self.hits = {HIT_NONE: 0, HIT_EXACT: 0, HIT_TERN: 0, HIT_DEFAULT: 0}
        self.errors = []
        self.cmd_queue = deque()
        self.cmd_current = None
        self.cmd_pending = None
        self.next_tag = 0
        self.commands = 0
        self.ambiguous = 0
        self.reads = 0
        self.idle_event = Event()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.sta_lk_valid.value = 0
        dut.sta_lk_key.value = 0
        dut.sta_lk_tag.value = 0
        dut.csr_tbl_valid.value = 0
        dut.csr_tbl_op.value = 0
        dut.csr_tbl_target.value = 0
        dut.csr_tbl_index.value = 0
        dut.csr_tbl_key.value = 0
        dut.csr_tbl_mask.value = 0
        dut.csr_tbl_action.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    # expected results of a key: every table version it may have seen
    def _pending_override(self):
        cmd = self.cmd_pending
        if cmd is None:
            return None
        entry = self.model.effect(cmd.op, cmd.target, cmd.index, cmd.key, cmd.mask, cmd.action)
        if entry is None:
            return None
        return (cmd.target, cmd.index, entry)

    def _widen(self, override=None):
        for item in self.in_flight:
            item.allowed.add(self.model.lookup(item.key, override))

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            lk_ready = int(dut.lkp_lk_ready.value)
            tbl_ready = int(dut.lkp_tbl_ready.value)

            # command accepted
            if self.cmd_current is not None and tbl_ready:
                cmd = self.cmd_current
                cmd.accept_cycle = self.cycle
                self.cmd_current = None
                if self.cmd_pending is not None:
                    self.error("command accepted while another runs")
                self.cmd_pending = cmd
                override = self._pending_override()
                if override is not None:
                    self._widen(override)

            # command done
            if int(dut.lkp_tbl_done.value):
                cmd = self.cmd_pending
                if cmd is None:
                    self.error(f"cycle {self.cycle}: done without a command")
                else:
                    cmd.done_cycle = self.cycle
                    if cmd.op == OP_READ:
                        cmd.read = (
                            int(dut.lkp_tbl_rd_valid.value),
                            int(dut.lkp_tbl_rd_key.value),
                            int(dut.lkp_tbl_rd_mask.value),
                            int(dut.lkp_tbl_rd_action.value),
                        )
                        self._check_read(cmd)
                    self.model.apply(cmd.op, cmd.target, cmd.index, cmd.key, cmd.mask, cmd.action)
                    self.cmd_pending = None
                    self._widen()
                    self.commands += 1
                    cmd.done.set()

            # key accepted
            if self.key_current is not None and lk_ready:
                key, tag = self.key_current
                allowed = {self.model.lookup(key)}
                override = self._pending_override()
                if override is not None:
                    allowed.add(self.model.lookup(key, override))
                self.in_flight.append(InFlight(key, tag, self.cycle, allowed))
                self.key_current = None

            # result
            if int(dut.lkp_rsp_valid.value):
                self._check_result()

            # drive the next key
            if self.key_current is None and self.key_queue and random.random() >= self.key_gap:
                key = self.key_queue.popleft()
                tag = self.next_tag
                self.next_tag = (self.next_tag + 1) % (1 << TAG_W)
                self.key_current = (key, tag)
            if self.key_current is not None:
                dut.sta_lk_valid.value = 1
                dut.sta_lk_key.value = self.key_current[0]
                dut.sta_lk_tag.value = self.key_current[1]
            else:
                dut.sta_lk_valid.value = 0

            # drive the next command
            if self.cmd_current is None and self.cmd_pending is None and self.cmd_queue:
                self.cmd_current = self.cmd_queue.popleft()
            if self.cmd_current is not None:
                cmd = self.cmd_current
                dut.csr_tbl_valid.value = 1
                dut.csr_tbl_op.value = cmd.op
                dut.csr_tbl_target.value = cmd.target
                dut.csr_tbl_index.value = cmd.index
                dut.csr_tbl_key.value = cmd.key
                dut.csr_tbl_mask.value = cmd.mask
                dut.csr_tbl_action.value = cmd.action
            else:
                dut.csr_tbl_valid.value = 0

            if self.idle():
                self.idle_event.set()

    def _check_result(self):
        dut = self.dut
        tag = int(dut.lkp_rsp_tag.value)
        hit = int(dut.lkp_rsp_hit.value)
        action = int(dut.lkp_rsp_action.value)
        if not self.in_flight:
            self.error(f"cycle {self.cycle}: result without a request")
            return
        item = self.in_flight.popleft()
        self.results += 1
        self.hits[hit] = self.hits.get(hit, 0) + 1
        if tag != item.tag:
            self.error(f"cycle {self.cycle}: tag {tag} where {item.tag} was due")
        if self.cycle - item.cycle != LATENCY:
            self.error(f"key {item.key:#x}: latency {self.cycle - item.cycle}, expected {LATENCY}")
        if len(item.allowed) > 1:
            self.ambiguous += 1
        if (hit, action) not in item.allowed:
            expected = ", ".join(f"hit {h} act {a:#x}" for h, a in item.allowed)
            self.error(f"key {item.key:#x}: got hit {hit} act {action:#x}, expected {expected}")

    def idle(self):
        return (
            not self.key_queue
            and self.key_current is None
            and not self.in_flight
            and not self.cmd_queue
            and self.cmd_current is None
            and self.cmd_pending is None
        )

    async def wait_idle(self):
        self.idle_event.clear()
        if not self.idle():
            await self.idle_event.wait()
        await RisingEdge(self.dut.clk)

    async def wait_init(self, limit=EXACT_ROWS + 100):
        dut = self.dut
        cycles = 0
        while not int(dut.lkp_init_done.value):
            if int(dut.lkp_lk_ready.value) or int(dut.lkp_tbl_ready.value):
                self.error("ready before init done")
            await RisingEdge(dut.clk)
            cycles += 1
            assert cycles < limit, "init did not finish"
        return cycles

    def send_keys(self, keys):
        self.key_queue.extend(keys)

    def command(self, op, target, index, key=0, mask=0, action=0):
        cmd = Command(op, target, index, key, mask, action)
        self.cmd_queue.append(cmd)
        return cmd

    async def run_command(self, *args, **kwargs):
        cmd = self.command(*args, **kwargs)
        await cmd.done.wait()
        return cmd

    def _check_read(self, cmd):
        expected = self.model.read(cmd.target, cmd.index)
        self.reads += 1
        if cmd.read != expected:
            self.error(f"read target {cmd.target} index {cmd.index}: got {cmd.read}, expected {expected}")

    def finish(self):
        self.log.info(
            f"{self.results} results, hits by kind {self.hits}, {self.commands} commands, "
            f"{self.reads} reads checked, {self.ambiguous} results during a change"
        )
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def setup(dut):
    bench = LkpBench(dut)
    await bench.start()
    cycles = await bench.wait_init()
    bench.log.info(f"init done after {cycles} cycles")
    return bench


@cocotb.test()
async def test_init(dut):
    """After reset: sweep length, empty tables, no route for any key."""
    bench = LkpBench(dut)
    await bench.start()
    cycles = await bench.wait_init()
    assert EXACT_ROWS <= cycles <= EXACT_ROWS + 8, f"init took {cycles} cycles"

    keys = [random_key() for _ in range(200)]
    bench.send_keys(keys)
    reads = [bench.command(OP_READ, TGT_EXACT, random.randrange(8192)) for _ in range(40)]
    reads += [bench.command(OP_READ, TGT_TERN, index) for index in range(TERN_ENTRIES)]
    reads += [bench.command(OP_READ, TGT_DEFAULT, index) for index in range(NUM_DEFAULT)]
    await bench.wait_idle()
    for cmd in reads:
        if cmd.read != (0, 0, 0, 0):
            bench.error(f"read after init of target {cmd.target} index {cmd.index}: {cmd.read}")
    assert bench.hits[HIT_NONE] == len(keys)
    bench.finish()


@cocotb.test()
async def test_exact_random(dut):
    """Random exact writes, invalidates and reads under a key stream with gaps."""
    bench = await setup(dut)
    bench.key_gap = 0.3
    pool = [random_key() for _ in range(300)]
    installed = {}
    for _ in range(600):
        choice = random.random()
        if choice < 0.5:
            key = random.choice(pool)
            index = random.choice(candidates(key)) if random.random() < 0.9 else random.randrange(8192)
            bench.command(OP_WRITE, TGT_EXACT, index, key, random.getrandbits(41), random_action())
            installed[index] = key
        elif choice < 0.7 and installed:
            index = random.choice(list(installed))
            bench.command(OP_INVALIDATE, TGT_EXACT, index, random.getrandbits(41))
            del installed[index]
        else:
            index = random.choice(list(installed)) if installed and random.random() < 0.7 else random.randrange(8192)
            bench.command(OP_READ, TGT_EXACT, index)
        bench.send_keys(random.sample(pool, 4))
    await bench.wait_idle()
    bench.send_keys(pool)
    await bench.wait_idle()
    assert bench.hits[HIT_EXACT] > 100, "too few exact hits to mean anything"
    bench.finish()


@cocotb.test()
async def test_exact_reads(dut):
    """Read-back of exact slots, including slot and way selection."""
    bench = await setup(dut)
    written = []
    for _ in range(200):
        key = random_key()
        index = random.randrange(8192)
        written.append(bench.command(OP_WRITE, TGT_EXACT, index, key, 0, random_action()))
    await bench.wait_idle()
    reads = []
    for cmd in written:
        reads.append(bench.command(OP_READ, TGT_EXACT, cmd.index))
    for _ in range(50):
        reads.append(bench.command(OP_READ, TGT_EXACT, random.randrange(8192)))
    reads.append(bench.command(OP_NONE, TGT_EXACT, 5))
    # target 3 names no table: a write changes nothing and a read returns zeros
    reads.append(bench.command(OP_WRITE, 3, written[0].index, random_key(), 0, random_action()))
    reads.append(bench.command(OP_READ, 3, written[0].index))
    reads.append(bench.command(OP_READ, TGT_EXACT, written[0].index))
    await bench.wait_idle()
    assert all(cmd.done_cycle is not None for cmd in reads)
    assert bench.reads == 252
    bench.finish()


@cocotb.test()
async def test_exact_priority(dut):
    """One key in several slots: the lowest (way, slot) wins."""
    bench = await setup(dut)
    keys = [random_key() for _ in range(20)]
    for key in keys:
        for index in candidates(key):
            if random.random() < 0.7:
                bench.command(OP_WRITE, TGT_EXACT, index, key, 0, random_action())
    await bench.wait_idle()
    bench.send_keys(keys * 3)
    await bench.wait_idle()
    # take slots away one by one, lowest first
    for slot in range(4):
        for key in keys:
            bench.command(OP_INVALIDATE, TGT_EXACT, candidates(key)[slot])
        await bench.wait_idle()
        bench.send_keys(keys)
        await bench.wait_idle()
    assert bench.hits[HIT_EXACT] > 0
    bench.finish()


def ternary_entry_for(key, mask=None, rng=random):
    """A value and mask that the key matches; bits outside the mask are random."""
    if mask is None:
        mask = rng.getrandbits(41)
    care = mask | FORCED_MASK
    value = (key & care) | (rng.getrandbits(41) & ~care & KEY_MASK)
    return value, mask


@cocotb.test()
async def test_ternary_priority(dut):
    """Ternary matches, lowest index first; source and type bits always compared."""
    bench = await setup(dut)
    bench.key_gap = 0.2
    base = [random_key() for _ in range(40)]
    for index in range(TERN_ENTRIES):
        key = random.choice(base)
        # narrow masks so that several entries match one key
        mask = random.getrandbits(41) & random.choice([0, 0xFF, 0xFFFF, KEY_MASK, random.getrandbits(41)])
        value, mask = ternary_entry_for(key, mask)
        if random.random() < 0.3:
            # care bits clear in the source or type field still compare
            value ^= 1 << random.randrange(34, 41)
        bench.command(OP_WRITE, TGT_TERN, index, value, mask, random_action())
    await bench.wait_idle()
    probes = []
    for key in base:
        probes.append(key)
        probes.append(key ^ (1 << random.randrange(0, 34)))
        probes.append(key ^ (1 << random.randrange(34, 41)))
    bench.send_keys(probes)
    await bench.wait_idle()

    # invalidate the lowest entries to expose the next match
    for index in range(0, TERN_ENTRIES, 3):
        bench.command(OP_INVALIDATE, TGT_TERN, index, random.getrandbits(41), random.getrandbits(41))
    await bench.wait_idle()
    bench.send_keys(probes)
    await bench.wait_idle()

    reads = [bench.command(OP_READ, TGT_TERN, index) for index in range(TERN_ENTRIES)]
    reads.append(bench.command(OP_READ, TGT_TERN, TERN_ENTRIES + 5))
    await bench.wait_idle()
    assert bench.reads == len(reads)
    assert bench.hits[HIT_TERN] > 50, "too few ternary hits"
    bench.finish()


@cocotb.test()
async def test_defaults_and_priority(dut):
    """Default per source, tunnel pdu defaults, and exact > ternary > default > none."""
    bench = await setup(dut)
    bench.key_gap = 0.1
    for index in range(NUM_DEFAULT):
        if random.random() < 0.8:
            bench.command(OP_WRITE, TGT_DEFAULT, index, random.getrandbits(41), 0, random_action())
    bench.command(OP_WRITE, TGT_DEFAULT, NUM_DEFAULT + 3, 0, 0, random_action())
    await bench.wait_idle()

    keys = []
    for source in range(32):
        for key_type in (TYPE_CAN, TYPE_ETH, TYPE_UDP, 3):
            keys.append(make_key(key_type, source, random.getrandbits(34)))
    bench.send_keys(keys)
    await bench.wait_idle()

    # layered: some keys get ternary and exact entries on top of their default
    layered = random.sample(keys, 40)
    for index, key in enumerate(layered[:20]):
        value, mask = ternary_entry_for(key)
        bench.command(OP_WRITE, TGT_TERN, index, value, mask, random_action())
    for key in layered[10:30]:
        bench.command(OP_WRITE, TGT_EXACT, random.choice(candidates(key)), key, 0, random_action())
    await bench.wait_idle()
    bench.send_keys(keys)
    await bench.wait_idle()

    for index in range(32):
        bench.command(OP_READ, TGT_DEFAULT, index)
    await bench.wait_idle()
    assert bench.reads == 32
    for kind in (HIT_EXACT, HIT_TERN, HIT_DEFAULT, HIT_NONE):
        assert bench.hits[kind] > 0, f"no result of kind {kind}"
    bench.finish()


@cocotb.test()
async def test_hitless_updates(dut):
    """A full-rate key stream while entries it hits are rewritten: whole old or whole new."""
    bench = await setup(dut)
    bench.key_gap = 0.0
    keys = [random_key(sources=range(0, 20)) for _ in range(12)]

    # background: defaults for every source
    for index in range(NUM_DEFAULT):
        bench.command(OP_WRITE, TGT_DEFAULT, index, 0, 0, random_action())
    await bench.wait_idle()

    bench.send_keys(random.choice(keys) for _ in range(6000))
    for _ in range(400):
        await ClockCycles(dut.clk, random.randrange(12))
        key = random.choice(keys)
        choice = random.random()
        if choice < 0.4:
            index = random.randrange(8)
            if random.random() < 0.7:
                value, mask = ternary_entry_for(key)
            else:
                value, mask = ternary_entry_for(random.choice(keys))
            await bench.run_command(OP_WRITE, TGT_TERN, index, value, mask, random_action())
        elif choice < 0.55:
            await bench.run_command(OP_INVALIDATE, TGT_TERN, random.randrange(8))
        elif choice < 0.85:
            index = default_index(key)
            op = OP_WRITE if random.random() < 0.7 else OP_INVALIDATE
            await bench.run_command(op, TGT_DEFAULT, index, 0, 0, random_action())
        else:
            index = random.choice(candidates(key))
            op = OP_WRITE if random.random() < 0.4 else OP_INVALIDATE
            await bench.run_command(op, TGT_EXACT, index, key, 0, random_action())
    await bench.wait_idle()
    assert bench.ambiguous > 100, "too few keys were in flight during a change"
    for kind in (HIT_EXACT, HIT_TERN, HIT_DEFAULT):
        assert bench.hits[kind] > 100, f"stream saw too few results of kind {kind}"
    bench.finish()


@cocotb.test()
async def test_full_table(dut):
    """4,096 routes placed over four candidates with relocation; every one is found."""
    bench = await setup(dut)
    placer = CuckooPlacer()
    actions = {}
    keys = set()
    while len(keys) < 4096:
        keys.add(random_key())
    keys = list(keys)
    failed = 0
    for count, key in enumerate(keys):
        moves = placer.plan(key)
        if moves is None:
            failed += 1
            continue
        actions.setdefault(key, random_action())
        for moved_key, index in moves:
            bench.command(OP_WRITE, TGT_EXACT, index, moved_key, 0, actions[moved_key])
        placer.commit(moves)
        if count % 256 == 255:
            await bench.wait_idle()
    await bench.wait_idle()
    bench.log.info(f"placed {len(keys) - failed} keys with {placer.relocations} relocations")
    assert failed == 0, f"{failed} keys could not be placed"
    assert len(placer.slot_key) == 4096

    hits_before = bench.hits[HIT_EXACT]
    random.shuffle(keys)
    bench.send_keys(keys)
    await bench.wait_idle()
    found = bench.hits[HIT_EXACT] - hits_before
    assert found == 4096, f"{found} of 4096 routes found"

    sample = random.sample(sorted(placer.slot_key), 64)
    reads = [bench.command(OP_READ, TGT_EXACT, index) for index in sample]
    await bench.wait_idle()
    for cmd in reads:
        if cmd.read[1] != placer.slot_key[cmd.index]:
            bench.error(f"slot {cmd.index} holds {cmd.read[1]:#x}")
    bench.finish()
