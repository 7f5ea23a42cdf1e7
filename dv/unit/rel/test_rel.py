import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

NUM_PORT = 20
NUM_CLASS = 8
ENQ_W = 78
ENQ_SRC_LSB = 73
STAMP_W = 66
ID_W = 40
IMMEDIATE_LATENCY = 3
NUM_GROUP = 4
# lead, decision bound and flush allowance
LEAD_NS = 150
DECISION_NS = 320
FLUSH_BASE = 16
# entries of one source group that can fall due within the move window
GROUP_DUE_LIMIT = 60
# 48 ns, how early a new frame goes ahead of a flush
URGENT_CYCLES = 29
# the mover takes a head with a new due time at most once per tree pass
RATE_GAP = int(os.environ.get("REL_RATE_GAP", "8"))


def pack_delays(delays):
    return sum(delay << (32 * index) for index, delay in enumerate(delays))


async def reset(dut, delays=None):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.sta_out_valid.value = 0
    dut.sta_out_dest.value = 0
    dut.sta_out_entry.value = 0
    dut.sta_out_delayed.value = 0
    dut.sta_out_delay_class.value = 0
    dut.sta_out_stamp.value = 0
    dut.time_ns.value = 0
    dut.epoch.value = 0
    dut.cfg_delay_ns.value = pack_delays(delays or [500] * NUM_CLASS)
    await ClockCycles(dut.clk, 3)
    assert int(dut.rel_init_done.value) == 0, "init done during reset"
    assert int(dut.rel_enq_valid.value) == 0, "enqueue during reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.rel_init_done.value) == 1, "init done not raised one cycle after reset"


class ImmediateModel:
    """Immediate release: each outcome reaches each of its destinations after a fixed latency."""

    def __init__(self):
        self.due = deque()

    def outcome(self, cycle, dest, entry):
        self.due.append((cycle + IMMEDIATE_LATENCY, dest, entry))

    def expected(self, cycle):
        valid = 0
        entries = {}
        while self.due and self.due[0][0] == cycle:
            _, dest, entry = self.due.popleft()
            valid |= dest
            for port in range(NUM_PORT):
                if (dest >> port) & 1:
                    entries[port] = entry
        return valid, entries


@cocotb.test()
async def test_fan_out(dut):
    """Immediate outcomes reach every destination a fixed number of cycles later."""
    random.seed(cocotb.RANDOM_SEED)
    await reset(dut)
    model = ImmediateModel()
    errors = []
    enqueues = 0
    multi = 0
    time_ns = 0

    for cycle in range(5000):
        want_valid, want_entries = model.expected(cycle)
        valid = int(dut.rel_enq_valid.value)
        if valid != want_valid:
            errors.append(f"cycle {cycle}: enqueue valid {valid:05x}, expected {want_valid:05x}")
        if valid:
            entries = int(dut.rel_enq_entry.value)
            for port, entry in want_entries.items():
                seen = (entries >> (port * ENQ_W)) & ((1 << ENQ_W) - 1)
                if seen != entry:
                    errors.append(f"cycle {cycle}: egress {port} entry {seen:x}, expected {entry:x}")
            enqueues += bin(valid).count("1")
            multi += bin(valid).count("1") > 1

        # next outcome, with changing payload also while idle
        time_ns += random.randrange(1, 4)
        dut.time_ns.value = time_ns
        dut.epoch.value = 0
        dut.sta_out_entry.value = random.getrandbits(ENQ_W)
        dut.sta_out_dest.value = random.getrandbits(NUM_PORT)
        dut.sta_out_delayed.value = random.getrandbits(1)
        dut.sta_out_delay_class.value = random.getrandbits(3)
        dut.sta_out_stamp.value = random.getrandbits(STAMP_W)
        if random.random() < 0.6:
            roll = random.random()
            if roll < 0.3:
                dest = 1 << random.randrange(NUM_PORT)
            elif roll < 0.4:
                dest = (1 << NUM_PORT) - 1
            else:
                dest = random.getrandbits(NUM_PORT) | (1 << random.randrange(NUM_PORT))
            entry = random.getrandbits(ENQ_W)
            dut.sta_out_valid.value = 1
            dut.sta_out_dest.value = dest
            dut.sta_out_entry.value = entry
            dut.sta_out_delayed.value = 0
            model.outcome(cycle, dest, entry)
        else:
            dut.sta_out_valid.value = 0
        await FallingEdge(dut.clk)

    for text in errors[:10]:
        dut._log.error(text)
    dut._log.info("enqueues %d, outcomes with several destinations %d", enqueues, multi)
    assert not errors, f"{len(errors)} errors"
    assert enqueues > 10000 and multi > 1000


class Outcome:
    def __init__(self, ident, edge, source, klass, dest, delayed, stamp, stamp_epoch):
        self.ident = ident
        self.edge = edge
        self.source = source
        self.klass = klass
        self.dest = dest
        self.delayed = delayed
        self.stamp = stamp
        self.stamp_epoch = stamp_epoch
        self.immediate = False
        self.entry = (source << ENQ_SRC_LSB) | (random.getrandbits(ENQ_SRC_LSB - ID_W) << ID_W) | ident

    def ports(self):
        return [port for port in range(NUM_PORT) if (self.dest >> port) & 1]


class Bench:
    """Drives outcomes and the time base one edge at a time and records every enqueue.

    Edge e samples the inputs driven before it, and an enqueue registered at
    edge e is seen after it. A release is on time when it is registered at
    the first edge whose time has reached the due time.
    """

    def __init__(self, dut, delays):
        self.dut = dut
        self.delays = delays
        self.edge = 0
        self.time_ns = 100_000
        self.phase = 0
        self.epoch = 0
        self.step_pending = None
        self.epoch_pending = False
        self.times = {0: self.time_ns}
        self.epochs = {0: 0}
        self.outcomes = []
        self.seen = defaultdict(list)
        self.strays = []
        self.next_ident = 1
        self.last_stamp = defaultdict(int)
        self.step_edges = set()

    def outcome(self, source, klass, dest, delayed=True, stamp=None, stamp_epoch=None):
        # end stamps of one source never decrease
        if stamp is None:
            stamp = max(self.time_ns - random.randrange(0, 60), self.last_stamp[source])
        self.last_stamp[source] = stamp
        if stamp_epoch is None:
            stamp_epoch = self.epoch
        item = Outcome(self.next_ident, None, source, klass, dest, delayed, stamp, stamp_epoch)
        self.next_ident += 1
        return item

    def step_time(self, delta):
        self.step_pending = delta

    async def cycle(self, item=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        valid = int(dut.rel_enq_valid.value)
        if valid:
            entries = int(dut.rel_enq_entry.value)
            for port in range(NUM_PORT):
                if (valid >> port) & 1:
                    entry = (entries >> (port * ENQ_W)) & ((1 << ENQ_W) - 1)
                    self.seen[(entry & ((1 << ID_W) - 1), port)].append((self.edge, entry))

        # time runs at 5/3 ns a cycle; a step jumps it and the epoch follows
        # one cycle later
        self.edge += 1
        self.phase = (self.phase + 1) % 3
        self.time_ns += 1 if self.phase == 0 else 2
        if self.epoch_pending:
            self.epoch = (self.epoch + 1) % 4
            self.epoch_pending = False
        if self.step_pending is not None:
            self.time_ns += self.step_pending
            self.step_pending = None
            self.last_stamp.clear()
            self.step_edges.add(self.edge)
            self.epoch_pending = True
        self.times[self.edge] = self.time_ns
        self.epochs[self.edge] = self.epoch
        dut.time_ns.value = self.time_ns
        dut.epoch.value = self.epoch

        if item is None:
            dut.sta_out_valid.value = 0
            dut.sta_out_entry.value = random.getrandbits(ENQ_W)
            dut.sta_out_stamp.value = random.getrandbits(STAMP_W)
        else:
            item.edge = self.edge
            self.outcomes.append(item)
            dut.sta_out_valid.value = 1
            dut.sta_out_dest.value = item.dest
            dut.sta_out_entry.value = item.entry
            dut.sta_out_delayed.value = int(item.delayed)
            dut.sta_out_delay_class.value = item.klass
            dut.sta_out_stamp.value = (item.stamp_epoch << 64) | (item.stamp & ((1 << 64) - 1))

    def due_edge(self, item):
        """First edge at or after arrival at which the entry is due, and whether a step made it due."""
        due = item.stamp + self.delays[item.klass]
        edge = item.edge
        while edge <= self.edge:
            if self.epochs[edge] != item.stamp_epoch:
                return edge, True
            if self.times[edge] >= due:
                return edge, edge in self.step_edges
            edge += 1
        return None, False

    def check(self, log, strict_flush=False):
        errors = []
        timed = defaultdict(list)
        flushed = []
        flushed_items = []
        immediate = []
        for item in self.outcomes:
            held = item.delayed and item.stamp_epoch == self.epochs[item.edge + 1] and not item.immediate
            if held:
                edge, by_step = self.due_edge(item)
            for port in item.ports():
                got = self.seen.pop((item.ident, port), [])
                if len(got) != 1:
                    errors.append(
                        f"outcome {item.ident} (edge {item.edge}, source {item.source}, class {item.klass}, "
                        f"held {held}) at egress {port} enqueued {len(got)} times"
                    )
                    continue
                at, entry = got[0]
                if entry != item.entry:
                    errors.append(f"outcome {item.ident} at egress {port} changed to {entry:x}")
                if not held:
                    immediate.append(at - item.edge)
                    if at < item.edge + 2:
                        errors.append(f"immediate outcome {item.ident} at egress {port} early")
                elif edge is None:
                    errors.append(f"outcome {item.ident} at egress {port} released at {at}, never due")
                elif at < edge:
                    errors.append(f"outcome {item.ident} at egress {port} released at {at}, due {edge}")
                elif by_step:
                    flushed.append((at, edge))
                    flushed_items.append((item, port, at, edge))
                else:
                    timed[port].append((edge, at, item.ident))
        for key, got in self.seen.items():
            errors.append(f"unexpected enqueue of {key[0]} at egress {key[1]}, {len(got)} times")

        # a flush after a time step goes through the same mover, and entries
        # that fall due before it has finished are reported apart
        flush_end = max((at for at, _ in flushed), default=-1)
        steps = sorted(self.step_edges)

        def in_flush(edge):
            return any(step <= edge <= flush_end for step in steps)

        # allowed lateness: registered at the due edge, so that the egress
        # sees it one cycle later, plus one for every other frame due at the
        # same egress and edge or ahead of it in a work-conserving queue
        worst_raw = 0
        worst_rule = -1
        worst_flush = -1
        released = 0
        for port, items in timed.items():
            items.sort()
            ready = -1
            same = defaultdict(int)
            for edge, _, _ in items:
                same[edge] += 1
            for edge, at, ident in items:
                ready = max(edge, ready + 1)
                allowed = max(edge + same[edge] - 1, ready)
                released += 1
                if in_flush(edge) and not strict_flush:
                    worst_flush = max(worst_flush, at - allowed)
                    continue
                worst_raw = max(worst_raw, at - edge)
                worst_rule = max(worst_rule, at - allowed)
                if at > allowed:
                    errors.append(
                        f"outcome {ident} at egress {port} released at {at}, due {edge}, allowed {allowed}"
                    )
        log.info(
            "held releases %d: latest %d cycles after due, %d cycles against the allowed lateness",
            released,
            worst_raw,
            worst_rule,
        )
        if worst_flush >= 0:
            log.warning("due during a flush: up to %d cycles beyond the allowed lateness", worst_flush)
        if flushed:
            log.info("releases at a time step %d: latest %d cycles after the step", len(flushed), max(at - edge for at, edge in flushed))
            if max(at - edge for at, edge in flushed) > len(flushed):
                errors.append("flush slower than one entry per cycle")
        if strict_flush:
            newer = [item for item in self.outcomes if item.delayed and item.edge in self.epochs
                     and any(step < item.edge for step in steps)]
            errors.extend(flush_errors(flushed_items, newer, steps))
        if immediate:
            log.info("immediate releases %d: latency %d to %d cycles", len(immediate), min(immediate), max(immediate))
        return errors, released, worst_rule


def flush_errors(flushed_items, newer, steps):
    """Frames released by a step reach their egresses within FLUSH_BASE
    cycles of the step, plus one per other held frame of their source group
    and per frame of the new epoch of that group decided meanwhile, and 48 ns
    more once there is such a frame. An egress takes one enqueue per cycle."""
    errors = []

    def step_of(edge):
        return max(step for step in steps if step <= edge)

    held = defaultdict(set)
    for item, _, _, edge in flushed_items:
        held[(step_of(edge), item.source % NUM_GROUP)].add(item.ident)
    busy = defaultdict(set)
    for item, port, at, edge in flushed_items:
        group = item.source % NUM_GROUP
        others = len(held[(step_of(edge), group)]) - 1
        passing = sum(1 for other in newer if other.source % NUM_GROUP == group and edge <= other.edge <= at)
        if passing:
            others += passing + URGENT_CYCLES
        if at > edge + FLUSH_BASE + others:
            errors.append(
                f"held outcome {item.ident} (source {item.source}) at egress {port} released {at - edge} cycles "
                f"after the step, allowed {FLUSH_BASE + others}"
            )
        if at in busy[port]:
            errors.append(f"egress {port} takes two enqueues at {at}")
        busy[port].add(at)
    return errors


async def finish(bench, dut, cycles, strict_flush=False):
    for _ in range(cycles):
        await bench.cycle()
    errors, released, worst = bench.check(dut._log, strict_flush)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors"
    return released, worst


def random_dest():
    roll = random.random()
    if roll < 0.6:
        return 1 << random.randrange(NUM_PORT)
    if roll < 0.65:
        return (1 << NUM_PORT) - 1
    return random.getrandbits(NUM_PORT) | (1 << random.randrange(NUM_PORT))


class Traffic:
    """Frames of four Ethernet ports, some of them tunnel frames of up to 32 PDUs, CAN frames, and immediate outcomes."""

    def __init__(self, bench, frame_gap):
        self.bench = bench
        self.frame_gap = frame_gap
        self.queue = deque()
        self.next_frame = {port: random.randrange(frame_gap[0]) for port in range(16, 20)}

    def tick(self, cycle):
        bench = self.bench
        for port in range(16, 20):
            if cycle >= self.next_frame[port]:
                self.next_frame[port] = cycle + random.randrange(*self.frame_gap)
                klass = random.randrange(NUM_CLASS)
                if random.random() < 0.1:
                    stamp = bench.time_ns
                    for _ in range(random.randrange(1, 33)):
                        self.queue.append(bench.outcome(port, klass, 1 << random.randrange(16), stamp=stamp))
                else:
                    self.queue.append(bench.outcome(port, klass, random_dest(), delayed=random.random() < 0.8))
        for bus in range(16):
            if random.random() < 0.002:
                self.queue.append(bench.outcome(bus, random.randrange(NUM_CLASS), random_dest(), delayed=random.random() < 0.7))
        if random.random() < 0.05:
            self.queue.append(bench.outcome(random.randrange(NUM_PORT), 0, random_dest(), delayed=False))
        return self.queue.popleft() if self.queue else None


@cocotb.test()
async def test_random_delays(dut):
    """Random held and immediate outcomes on every source and class, with time steps forward and back."""
    random.seed(cocotb.RANDOM_SEED + 1)
    delays = [random.randrange(500, 4000) for _ in range(NUM_CLASS)]
    delays[random.randrange(NUM_CLASS)] = 500
    dut._log.info("delays %s", delays)
    await reset(dut, delays)
    bench = Bench(dut, delays)
    traffic = Traffic(bench, (40, 120))

    for cycle in range(15000):
        if cycle in (5000, 10000):
            bench.step_time(random.choice([5000, -3000, 40000, -40000]))
        item = traffic.tick(cycle)
        # an outcome committed just after a step may carry the old epoch
        if item is not None and random.random() < 0.02:
            item.stamp_epoch = (bench.epoch + 3) % 4
        await bench.cycle(item)

    released, worst = await finish(bench, dut, 3000)
    assert released > 2000


@cocotb.test()
async def test_bursts(dut):
    """Four tunnel frames of 32 PDUs fall due together on CAN buses, with a multicast to a busy and an idle egress."""
    random.seed(cocotb.RANDOM_SEED + 2)
    delays = [500, 600, 1000, 2000, 5000, 8000, 12000, 20000]
    await reset(dut, delays)
    bench = Bench(dut, delays)

    for round_index in range(6):
        klass = random.choice([2, 3, 4]) if round_index else 7
        stamp = bench.time_ns
        frames = []
        for source in (16, 17, 18, 19):
            buses = random.sample(range(16), 4)
            frames.append(deque(bench.outcome(source, klass, 1 << random.choice(buses), stamp=stamp) for _ in range(32)))

        # commits of the four frames interleave round robin
        while any(frames):
            for frame in frames:
                if frame:
                    await bench.cycle(frame.popleft())

        # the same due time from another class and source, to a busy bus and an
        # idle Ethernet port
        busy = next(port for port in range(16) if any((o.dest >> port) & 1 for o in bench.outcomes[-128:]))
        await bench.cycle(bench.outcome(3, klass, (1 << busy) | (1 << 18), stamp=stamp))
        for _ in range(random.randrange(50, 400)):
            item = None
            if random.random() < 0.3:
                item = bench.outcome(random.randrange(16), 0, 1 << random.randrange(16), delayed=False)
            await bench.cycle(item)

    released, worst = await finish(bench, dut, 13000)
    assert released >= 6 * 130


@cocotb.test()
async def test_full(dut):
    """More held entries than the calendar holds: the excess is released at once, nothing is lost."""
    random.seed(cocotb.RANDOM_SEED + 3)
    delays = [20000] * NUM_CLASS
    await reset(dut, delays)
    bench = Bench(dut, delays)
    capacity = 4096
    stored = 0
    group = 0

    while stored < capacity + 100:
        source = group % NUM_PORT
        klass = (group // NUM_PORT) % NUM_CLASS
        stamp = bench.time_ns
        for _ in range(32):
            item = bench.outcome(source, klass, random_dest(), stamp=stamp)
            item.immediate = stored >= capacity
            stored += 1
            await bench.cycle(item)
        for _ in range(8):
            await bench.cycle()
        group += 1

    await finish(bench, dut, 13000)


@cocotb.test()
async def test_distinct_rate(dut):
    """Held outcomes with a new due time every RATE_GAP cycles, spread over every source and class."""
    random.seed(cocotb.RANDOM_SEED + 4)
    delays = [500 + 700 * klass for klass in range(NUM_CLASS)]
    await reset(dut, delays)
    bench = Bench(dut, delays)

    for cycle in range(8000):
        item = None
        if cycle % RATE_GAP == 0:
            item = bench.outcome(random.randrange(NUM_PORT), random.randrange(NUM_CLASS), random_dest())
        await bench.cycle(item)

    released, worst = await finish(bench, dut, 3500)
    assert released > 8000 // RATE_GAP


@cocotb.test()
async def test_append_at_take(dut):
    """A second entry joins a fifo in every cycle around the take of its only entry."""
    random.seed(cocotb.RANDOM_SEED + 5)
    delays = [500] * NUM_CLASS
    await reset(dut, delays)
    bench = Bench(dut, delays)

    for gap in range(24):
        source = gap % NUM_PORT
        klass = gap % NUM_CLASS
        # the first entry arrives already inside the look-ahead, so it is
        # taken a few cycles later
        stamp = bench.time_ns - 300
        await bench.cycle(bench.outcome(source, klass, 1 << (gap % NUM_PORT), stamp=stamp))
        for _ in range(gap):
            await bench.cycle()
        await bench.cycle(bench.outcome(source, klass, 1 << ((gap + 7) % NUM_PORT), stamp=stamp + gap % 2))
        for _ in range(300):
            await bench.cycle()

    released, worst = await finish(bench, dut, 100)
    assert released == 48


async def run_until(bench, time_ns):
    while bench.time_ns < time_ns:
        await bench.cycle()


@cocotb.test()
async def test_late_decision(dut):
    """A PDU decided 250 to 320 ns after its end, due before a frame of a longer class already decided, is not held behind it."""
    random.seed(cocotb.RANDOM_SEED + 6)
    delays = [500, 600, 500, 600, 1000, 2000, 500, 600]
    await reset(dut, delays)
    bench = Bench(dut, delays)

    for round_index in range(24):
        egress = random.randrange(NUM_PORT)
        # frame and PDU sources in one source group, or in two
        early_source = random.choice([0, 4, 16, 17, 18, 19])
        late_source = random.choice([s for s in (16, 17, 18, 19, 0, 5) if s != early_source])
        start = bench.time_ns
        frames = random.randrange(1, 5)
        for _ in range(frames):
            await bench.cycle(bench.outcome(early_source, 1, 1 << egress, stamp=start))
        offset = random.randrange(20, 90)
        latency = random.randrange(250, DECISION_NS + 1)
        await run_until(bench, start + offset + latency)
        for _ in range(random.randrange(1, 4)):
            await bench.cycle(bench.outcome(late_source, random.choice([0, 2, 6]), 1 << egress, stamp=start + offset))
        for _ in range(random.randrange(200, 500)):
            await bench.cycle()

    released, worst = await finish(bench, dut, 600)
    assert released >= 24 * 2


def spread(count, ports):
    dests = []
    while len(dests) < count:
        dests.extend(ports)
    random.shuffle(dests)
    return [1 << port for port in dests[:count]]


async def burst(bench, dests, classes, stamp, start_ns):
    """Four Ethernet ports end a tunnel frame of 32 PDUs together; the PDUs
    are decided round robin, one per cycle, from start_ns on."""
    frames = []
    for index, source in enumerate((16, 17, 18, 19)):
        frames.append(deque(bench.outcome(source, random.choice(classes), dest, stamp=stamp)
                            for dest in dests[index * 32:(index + 1) * 32]))
    await run_until(bench, start_ns)
    while any(frames):
        for frame in frames:
            if frame:
                await bench.cycle(frame.popleft())


@cocotb.test()
async def test_burst_due_together(dut):
    """128 tunnel PDUs of four ports fall due in one cycle: on the 16 CAN buses, on all 20 egresses, and over several classes of the same delay."""
    random.seed(cocotb.RANDOM_SEED + 7)
    delays = [500, 500, 500, 500, 2000, 5000, 8000, 20000]
    await reset(dut, delays)
    bench = Bench(dut, delays)
    variants = [
        ("CAN buses, class 0", spread(128, range(16)), [0]),
        ("all egresses, class 0", spread(128, range(NUM_PORT)), [0]),
        ("CAN buses, classes 0 to 3", spread(128, range(16)), [0, 1, 2, 3]),
        ("all egresses, classes 0 to 3", spread(128, range(NUM_PORT)), [0, 1, 2, 3]),
    ]
    for label, dests, classes in variants:
        for late in (False, True):
            stamp = bench.time_ns
            # the last decision comes at the decision bound, or all come early
            start = stamp + DECISION_NS - 128 * 5 // 3 if late else stamp + 5
            await burst(bench, dests, classes, stamp, start)
            for _ in range(500):
                await bench.cycle()
        dut._log.info("%s: sent", label)

    released, worst = await finish(bench, dut, 200)
    assert released == 8 * 128


@cocotb.test()
async def test_step_flush(dut):
    """Frames held at a step leave at once, one per egress per cycle; frames of the new epoch due during a long flush keep their allowance."""
    random.seed(cocotb.RANDOM_SEED + 8)
    delays = [500, 600, 700, 800, 1000, 2000, 8000, 20000]
    await reset(dut, delays)
    bench = Bench(dut, delays)

    # a few held frames per group, some in release fifos already, then a step
    for _ in range(40):
        await bench.cycle(bench.outcome(random.randrange(NUM_PORT), 7, random_dest()))
    start = bench.time_ns
    for _ in range(12):
        await bench.cycle(bench.outcome(random.randrange(NUM_PORT), 0, random_dest(), stamp=start))
    await run_until(bench, start + 420)
    bench.step_time(-7000)
    for _ in range(400):
        await bench.cycle()

    # a long flush in group 0 to egresses 0 to 9, and new frames of group 0
    # to egresses 10 to 19 that fall due while it runs
    for _ in range(600):
        await bench.cycle(bench.outcome(random.choice([0, 4, 8, 12, 16]), random.choice([6, 7]),
                                        1 << random.randrange(10)))
    bench.step_time(9000)
    await bench.cycle()
    await bench.cycle()
    # a frame every 25 cycles, at most one new due time per 6 cycles of the
    # group's mover, as from one Ethernet port and its CAN buses
    pending = deque()
    for index in range(700):
        if index % 25 == 0:
            source = random.choice([0, 4, 16])
            klass = random.randrange(4)
            stamp = bench.time_ns
            for _ in range(random.randrange(1, 5)):
                pending.append(bench.outcome(source, klass, 1 << random.randrange(10, 20), stamp=stamp))
        await bench.cycle(pending.popleft() if pending else None)

    released, worst = await finish(bench, dut, 3000, strict_flush=True)
    assert released >= 30


class Channels:
    """Frames of the four Ethernet ports (some of them tunnel frames) and the
    CAN buses, each decided 0 to 320 ns after its end, committed one per
    cycle round robin over the five ingress channels in arrival order."""

    def __init__(self, bench, load):
        self.bench = bench
        self.load = load
        self.waiting = [deque() for _ in range(5)]
        self.turn = 0
        self.late = 0

    def tick(self):
        bench = self.bench
        now = bench.time_ns
        for port in range(4):
            if random.random() < self.load:
                latency = random.randrange(0, DECISION_NS + 1)
                pdus = random.randrange(1, 33) if random.random() < 0.2 else 1
                ready = max([now + latency] + [o[0] for o in self.waiting[port]][-1:])
                for _ in range(pdus):
                    item = bench.outcome(16 + port, random.randrange(NUM_CLASS), random_dest(),
                                         delayed=random.random() < 0.85, stamp=now)
                    self.waiting[port].append((ready, item))
        if random.random() < self.load / 4:
            bus = random.randrange(16)
            ready = max([now + random.randrange(0, DECISION_NS + 1)] + [o[0] for o in self.waiting[4]][-1:])
            self.waiting[4].append((ready, bench.outcome(bus, random.randrange(NUM_CLASS), random_dest(),
                                                         delayed=random.random() < 0.85, stamp=now)))
        for step in range(5):
            channel = (self.turn + step) % 5
            if self.waiting[channel] and self.waiting[channel][0][0] <= now:
                self.turn = channel + 1
                _, item = self.waiting[channel].popleft()
                # a decision held up behind a long tunnel frame would come
                # after the lead, so it is sent as an immediate outcome
                due = item.stamp + bench.delays[item.klass]
                if item.delayed and due - now < LEAD_NS + 2:
                    item.delayed = False
                    self.late += 1
                return item
        return None


@cocotb.test()
async def test_random_reference(dut):
    """Random frames and tunnel frames decided up to the decision bound, checked against due = end stamp + class delay."""
    random.seed(cocotb.RANDOM_SEED + 9)
    delays = [500] + [random.randrange(500, 6000) for _ in range(NUM_CLASS - 1)]
    dut._log.info("delays %s", delays)
    await reset(dut, delays)
    bench = Bench(dut, delays)
    channels = Channels(bench, 0.012)

    for _ in range(20000):
        await bench.cycle(channels.tick())
    for _ in range(4000):
        await bench.cycle(channels.tick() if any(channels.waiting) else None)

    dut._log.info("decisions too late to hold, sent as immediate: %d", channels.late)
    released, worst = await finish(bench, dut, 4000)
    assert released > 2000


async def watch_stores(dut, group, stored):
    """Calendar address of every held entry that a group stores, by outcome number."""
    unit = dut.g_group[group].u_group
    while True:
        await FallingEdge(dut.clk)
        if int(unit.store.value):
            stored[int(unit.store_entry.value) & ((1 << ID_W) - 1)] = int(unit.store_addr.value)


def released_once(bench):
    """Every outcome at every destination exactly once and unchanged, and no held one early; returns the errors and how late held ones left."""
    errors = []
    late = []
    for item in bench.outcomes:
        held = item.delayed and item.stamp_epoch == bench.epochs[item.edge + 1]
        edge = bench.due_edge(item)[0] if held else None
        for port in item.ports():
            got = bench.seen.pop((item.ident, port), [])
            if len(got) != 1:
                errors.append(f"outcome {item.ident} (held {held}) at egress {port} enqueued {len(got)} times")
                continue
            at, entry = got[0]
            if entry != item.entry:
                errors.append(f"outcome {item.ident} at egress {port} changed to {entry:x}")
            if held:
                if edge is None or at < edge:
                    errors.append(f"outcome {item.ident} at egress {port} released at {at}, due {edge}")
                else:
                    late.append((port, edge, at, item))
    for key, got in bench.seen.items():
        errors.append(f"unexpected enqueue of {key[0]} at egress {key[1]}, {len(got)} times")
    return errors, late


@cocotb.test()
async def test_take_recycled(dut):
    """A fifo's only entry sits at a reused address whose old link carries its own due tag, and a second entry arrives around its take."""
    random.seed(cocotb.RANDOM_SEED + 10)
    delays = [500, 2000] + [500] * (NUM_CLASS - 2)
    await reset(dut, delays)
    bench = Bench(dut, delays)
    frames = NUM_GROUP * 8
    spacing = 100

    # Every entry of group 0 is used once, by 32-PDU frames of ETH0 class 0
    # in address order, so entry 32k+30 keeps a link to 32k+31 with the due
    # tag of frame k.
    start = bench.time_ns
    stamps = []
    for frame in range(frames):
        await run_until(bench, start + frame * spacing * 5 // 3)
        stamps.append(bench.time_ns)
        for _ in range(32):
            await bench.cycle(bench.outcome(16, 0, 1 << random.randrange(16), stamp=stamps[-1]))
    for _ in range(600):
        await bench.cycle()

    # four steps bring the epoch back to the same value and the time back
    # to before the first frame
    back = bench.time_ns - start + 1000
    for _ in range(4):
        bench.step_time(-back // 4)
        for _ in range(8):
            await bench.cycle()
    assert bench.epoch == 0 and bench.time_ns < start - 300, "time not brought back"

    # Again 32 stores per frame time: 30 fillers of another fifo of the group,
    # then a lone entry with the tag of frame k (address 32k+30), then one
    # more entry of its fifo, 0 to 31 cycles later, due 100 ns after it.
    lones = {}
    stored = {}
    cocotb.start_soon(watch_stores(dut, 0, stored))
    taken = 0
    for frame in range(frames):
        stamp = stamps[frame]
        await run_until(bench, stamp + 290)
        filler_stamp = bench.time_ns
        for _ in range(30):
            await bench.cycle(bench.outcome(0, 1, 1 << random.randrange(16), stamp=filler_stamp))
        assert bench.time_ns + 1 < stamp + delays[0] - LEAD_NS, "lone entry without its lead"
        lone = bench.outcome(16, 0, 1 << random.randrange(NUM_PORT), stamp=stamp)
        lones[lone.ident] = frame * 32 + 30
        await bench.cycle(lone)
        for _ in range(frame):
            await bench.cycle()
        await bench.cycle(bench.outcome(16, 0, 1 << random.randrange(NUM_PORT), stamp=stamp + 100))
        taken += 1

    for _ in range(2500):
        await bench.cycle()
    errors, late = released_once(bench)
    for ident, addr in lones.items():
        if stored.get(ident) != addr:
            errors.append(f"lone entry {ident} stored at {stored.get(ident)}, not at reused entry {addr}")
    for text in errors[:20]:
        dut._log.error(text)
    dut._log.info("held releases %d, latest %d cycles after due", len(late), max(at - edge for _, edge, at, _ in late))
    assert not errors, f"{len(errors)} errors"
    assert taken == frames and len(late) == frames * 64


@cocotb.test()
async def test_hold_full(dut):
    """Immediate outcomes keep coming to an egress while 320 held entries fall due there: none is lost, and the held entries wait."""
    random.seed(cocotb.RANDOM_SEED + 11)
    delays = [2000] * NUM_CLASS
    await reset(dut, delays)
    bench = Bench(dut, delays)
    egress = 1

    stamp = bench.time_ns
    frames = [deque(bench.outcome(source, random.randrange(NUM_CLASS), 1 << egress, stamp=stamp) for _ in range(80))
              for source in (16, 17, 18, 19)]
    while any(frames):
        for frame in frames:
            if frame:
                await bench.cycle(frame.popleft())

    # one immediate outcome per cycle from just before the due time, some of
    # them also to an idle egress
    await run_until(bench, stamp + delays[0] - 5)
    for _ in range(500):
        dest = 1 << egress
        if random.random() < 0.2:
            dest |= 1 << 18
        await bench.cycle(bench.outcome(random.randrange(16), 0, dest, delayed=False))
    for _ in range(1200):
        await bench.cycle()

    errors, late = released_once(bench)
    for text in errors[:20]:
        dut._log.error(text)
    dut._log.info("held releases %d, latest %d cycles after due", len(late), max(at - edge for _, edge, at, _ in late))
    assert not errors, f"{len(errors)} errors"
    assert len(late) == 320


@cocotb.test()
async def test_one_source_due_together(dut):
    """Three tunnel frames of ETH0 in classes of 5 us, 2 us and 500 ns end 3 us and 1.5 us apart and fall due together."""
    random.seed(cocotb.RANDOM_SEED + 12)
    delays = [5000, 2000, 500] + [500] * (NUM_CLASS - 3)
    await reset(dut, delays)
    bench = Bench(dut, delays)

    start = bench.time_ns
    for klass, end in ((0, 0), (1, 3000), (2, 4500)):
        await run_until(bench, start + end)
        stamp = bench.time_ns
        for _ in range(32):
            await bench.cycle(bench.outcome(16, klass, 1 << random.randrange(16), stamp=stamp))
    for _ in range(1000):
        await bench.cycle()

    errors, late = released_once(bench)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors"
    assert len(late) == 96

    # lateness beyond one cycle per frame due before it at the same egress,
    # which the mover of one source group cannot avoid here
    beyond = defaultdict(int)
    for port in range(NUM_PORT):
        releases = sorted((edge, at, item.klass) for p, edge, at, item in late if p == port)
        ready = -1
        for edge, at, klass in releases:
            ready = max(edge, ready + 1)
            beyond[klass] = max(beyond[klass], at - ready)
    dut._log.info("released late beyond the egress order, by class: %s cycles", dict(sorted(beyond.items())))
    assert max(beyond.values()) <= len(late) - GROUP_DUE_LIMIT, "later than one cycle per entry beyond the limit"


@cocotb.test()
async def test_short_steps(dut):
    """Time steps that move the time base forward by 8 to 31 ns, with held
    frames, frames falling due and frames arriving around each step."""
    random.seed(cocotb.RANDOM_SEED + 13)
    delays = [500, 520, 540, 600, 700, 1000, 2000, 4000]
    await reset(dut, delays)
    bench = Bench(dut, delays)

    for _ in range(32):
        for _ in range(random.randrange(100, 700)):
            item = None
            if random.random() < 0.3:
                item = bench.outcome(random.randrange(NUM_PORT), random.randrange(NUM_CLASS), random_dest(),
                                     delayed=random.random() < 0.9)
            await bench.cycle(item)
        bench.step_time(random.randrange(8, 32))

    released, worst = await finish(bench, dut, 3000)
    assert len(bench.step_edges) == 32
    assert released > 300


def edge_reaching(bench, start, time_ns):
    """First edge from start on whose time has reached time_ns."""
    edge = start
    while edge <= bench.edge:
        if bench.times[edge] >= time_ns:
            return edge
        edge += 1
    return None


def late_errors(bench):
    """Every outcome reaches each destination exactly once and unchanged, and
    no held one before its due time. A held outcome decided with the lead is
    released within one cycle of its due edge, plus one for each other
    outcome at its egress due in the same cycle, plus one for each due
    earlier that is still waiting then. An outcome decided with less than
    the lead may be kept until an outcome due 150 ns after its decision
    would leave by the same rule."""
    errors, released = released_once(bench)
    rows = defaultdict(list)
    for port, due_edge, at, item in released:
        due = item.stamp + bench.delays[item.klass]
        decided = bench.times[item.edge]
        short = due - decided < LEAD_NS
        bound_edge = edge_reaching(bench, item.edge, decided + LEAD_NS) if short else None
        rows[port].append((item, due - decided, due_edge, bound_edge, at))

    late = []
    behind = 0
    for port, entries in rows.items():
        for item, lead, due_edge, bound_edge, at in entries:
            if lead < LEAD_NS:
                late.append((lead, at - due_edge, at - item.edge))
                # released after an outcome due later that arrived before it
                if any(other[2] > due_edge and other[0].edge < item.edge and other[4] < at for other in entries):
                    behind += 1
                if bound_edge is None:
                    # left before the run reached its bound
                    continue
            own = due_edge if bound_edge is None else bound_edge
            same = sum(1 for other in entries if other[0] is not item and other[2] == own)
            waiting = sum(1 for other in entries if other[0] is not item and other[2] < own and other[4] >= own)
            allowed = own + same + waiting
            if at > allowed:
                errors.append(f"outcome {item.ident} (lead {lead} ns) at egress {port} released at {at}, "
                              f"due {due_edge}, allowed {allowed}")
    return errors, late, behind


@cocotb.test()
async def test_late_entries(dut):
    """Held outcomes decided less than 150 ns before their due time, at it or
    after it: alone, and behind held outcomes of the same source group and
    egress that are due after them."""
    random.seed(cocotb.RANDOM_SEED + 14)
    delays = [500, 600, 700, 800, 1000, 1500, 2000, 3000]
    await reset(dut, delays)
    bench = Bench(dut, delays)
    leads = [149, 120, 80, 40, 10, 1, 0, -1, -30, -200, -450]
    ahead_class = 2

    def next_time():
        return bench.time_ns + (1 if (bench.phase + 1) % 3 == 0 else 2)

    def late_outcome(sources, classes, dest, lead):
        """An outcome due lead ns after the time the unit samples with it,
        from a source and class whose end stamps then do not decrease."""
        choices = [(source, klass) for source in sources for klass in classes
                   if next_time() + lead - delays[klass] >= bench.last_stamp[source]]
        assert choices, "no source can end a frame that early"
        source, klass = random.choice(choices)
        return bench.outcome(source, klass, dest, stamp=next_time() + lead - delays[klass])

    rounds = 36
    for round_index in range(rounds):
        group = round_index % NUM_GROUP
        sources = [group, group + 4, group + 8, group + 12, 16 + group]
        egress = random.randrange(NUM_PORT)
        other_egress = random.choice([port for port in range(NUM_PORT) if port != egress])
        lead = leads[(round_index * 5) % len(leads)]
        kind = round_index % 3

        if kind == 0:
            dest = 1 << egress
            if random.random() < 0.5:
                dest |= 1 << other_egress
            await bench.cycle(late_outcome(sources, range(4), dest, lead))
            for _ in range(300):
                await bench.cycle()
            continue

        # Entries of the group due at a common time go first, with their
        # lead. The late entry comes when they have been moved (or, in a
        # few rounds, just before), due up to 450 ns before them.
        ahead_source = 16 + group
        stamp = next_time()
        due = stamp + delays[ahead_class]
        before = random.randrange(60, 110) if random.random() < 0.8 else random.randrange(128, 145)
        lead = min(lead, before - 10)
        late_due = due - before + lead
        ahead = [bench.outcome(ahead_source, ahead_class, 1 << egress, stamp=stamp)
                 for _ in range(random.choice([1, 2, 5, 32]))]
        if kind == 2:
            # another group's entry at the same egress due between the two
            middle_source = 16 + (group + 1) % NUM_GROUP
            middle_stamp = (late_due + due) // 2 - delays[ahead_class]
            if middle_stamp >= bench.last_stamp[middle_source]:
                ahead.append(bench.outcome(middle_source, ahead_class, 1 << egress, stamp=middle_stamp))
        for item in ahead:
            await bench.cycle(item)

        await run_until(bench, due - before - 2)
        while next_time() < due - before:
            await bench.cycle()
        dest = 1 << egress
        if random.random() < 0.3:
            dest |= 1 << other_egress
        await bench.cycle(late_outcome(sources, range(4), dest, late_due - next_time()))
        if kind == 2:
            # a second late entry, and one with its lead behind them
            await bench.cycle(late_outcome(sources, range(4), 1 << egress, random.choice(leads)))
            await bench.cycle(late_outcome(sources, range(4), 1 << egress, 260))
        for _ in range(350):
            await bench.cycle()

    for _ in range(600):
        await bench.cycle()

    errors, late, behind = late_errors(bench)
    for text in errors[:20]:
        dut._log.error(text)
    on_time = sum(1 for _, after_due, _ in late if after_due == 0)
    past = [after_decision for lead, _, after_decision in late if lead <= 0]
    dut._log.info("late entries %d: %d on time, %d behind entries due later, latest %d cycles after due",
                  len(late), on_time, behind, max(after_due for _, after_due, _ in late))
    dut._log.info("due by their decision: %d, released %d to %d cycles after it", len(past), min(past), max(past))
    assert not errors, f"{len(errors)} errors"
    assert len(late) >= rounds + rounds // 3
    assert behind >= rounds // 4, "too few late entries waited behind entries due after them"


@cocotb.test()
async def test_long_gaps(dut):
    """Frames and tunnel PDUs of the four Ethernet ports, each alone at its
    egress, in rounds so far apart that due times compared modulo 2^18 ns
    wrap between two moves into one release fifo."""
    random.seed(cocotb.RANDOM_SEED + 15)
    delays = [500] + [random.randrange(500, 8001) for _ in range(NUM_CLASS - 1)]
    dut._log.info("delays %s", delays)
    await reset(dut, delays)
    bench = Bench(dut, delays)
    frame_class = {port: random.randrange(NUM_CLASS) for port in range(16, 20)}
    wrap = 1 << 17

    def frames(group, egress, pdus):
        """An Ethernet frame of the group's port in its fixed class, and a
        tunnel frame of up to four PDUs of random classes, one per CAN bus of
        the group."""
        port = 16 + group
        items = [bench.outcome(port, frame_class[port], 1 << egress)]
        if pdus:
            stamp = bench.time_ns
            for bus in random.sample(range(4 * group, 4 * group + 4), random.randrange(1, 5)):
                items.append(bench.outcome(port, random.randrange(NUM_CLASS), 1 << bus, stamp=stamp))
        return items

    # Frames and PDUs, then Ethernet frames alone to other egresses, then
    # frames and PDUs into the first round's release fifos more than 2^17 ns
    # after their entries were due. The middle round keeps each mover's own
    # order within 2^17 ns.
    start = bench.time_ns
    rounds = []
    for offset, shift, pdus in ((0, 1, True), (random.randrange(60000, 80000), 2, False),
                                (wrap + max(delays) + random.randrange(2000, 30000), 1, True)):
        await run_until(bench, start + offset)
        items = [item for group in range(NUM_GROUP) for item in frames(group, 16 + (group + shift) % 4, pdus)]
        for item in items:
            await bench.cycle(item)
        rounds.append(items)

    # the case is built: a last-round entry that shares a release fifo with a
    # first-round one is decided more than 2^17 ns after that one was due,
    # and modulo 2^18 ns it looks due before it
    pairs = 0
    for first in rounds[0]:
        for last in rounds[2]:
            if first.source == last.source and first.dest == last.dest:
                first_due = first.stamp + delays[first.klass]
                last_due = last.stamp + delays[last.klass]
                assert bench.times[last.edge] - first_due > wrap, "second entry within 2^17 ns"
                assert (last_due - first_due) % (1 << 18) >= wrap, "second entry not behind modulo 2^18"
                pairs += 1
    assert pairs >= NUM_GROUP, "too few release fifos with two entries"

    released, worst = await finish(bench, dut, max(delays) * 3 // 5 + 1000)
    copies = sum(len(item.ports()) for items in rounds for item in items)
    dut._log.info("release fifos with a wrapped due time: %d, held releases %d, run %d ns", pairs, released,
                  bench.time_ns - start)
    assert released == copies
