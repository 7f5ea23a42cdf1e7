import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from sta_model import CHAN_CAN, FRESH_MASK, ROQ_DEPTH, ROQ_IDX_W, RSN_MAC, RSN_NONE, SecProfile
from test_sta import finish, init_route, secured_spec, settle, start, stored_fresh

PTR_MASK = (1 << (ROQ_IDX_W + 1)) - 1
BLIND_PROF = 5
COUNTED_PROF = 6


class PickWatch:
    """Distance in cycles between the re-prediction pick of an entry and its
    commit grant, and between its marks and its grant, over each stay of the
    entry in the reorder queue. A pick in the commit pipeline is at distance
    zero and is failed by the predictor's checker."""

    def __init__(self, dut, chans):
        self.dut = dut
        self.cycle = 0
        self.units = {chan: dut.g_roq[chan].u_pred for chan in chans}
        self.granted = {chan: {} for chan in chans}
        self.picked = {chan: {} for chan in chans}
        self.marked = {chan: {} for chan in chans}
        self.retire = {chan: 0 for chan in chans}
        self.head = {chan: 0 for chan in chans}
        self.offers = {chan: 0 for chan in chans}
        self.claims = {chan: 0 for chan in chans}
        self.with_grant = {chan: 0 for chan in chans}
        self.rewinds = {chan: 0 for chan in chans}
        self.closest = {"grant to mark": None, "mark to grant": None, "grant to pick": None,
                        "pick to grant": None}

    def note(self, name, gap):
        best = self.closest[name]
        self.closest[name] = gap if best is None else min(best, gap)

    def sample(self, chan, pred):
        depth = ROQ_DEPTH[chan]
        head = int(pred.head_ptr.value)
        retire = int(pred.retire_ptr.value)
        stale = int(pred.stale.value)
        granted = self.granted[chan]
        picked = self.picked[chan]
        marked = self.marked[chan]

        step = (head - self.head[chan]) & PTR_MASK
        if step > depth:
            self.rewinds[chan] += 1
        self.head[chan] = head

        # a retired entry starts afresh when its slot is taken again
        while self.retire[chan] != retire:
            index = self.retire[chan] % depth
            for table in (granted, picked, marked):
                table.pop(index, None)
            self.retire[chan] = (self.retire[chan] + 1) & PTR_MASK

        for offset in range((head - retire) & PTR_MASK):
            index = (retire + offset) % depth
            granted[index] = self.cycle
            if index in picked:
                self.note("pick to grant", self.cycle - picked[index])
            if index in marked:
                self.note("mark to grant", self.cycle - marked[index])

        for index in range(depth):
            if (stale >> index) & 1:
                marked[index] = self.cycle
                if index in granted:
                    self.note("grant to mark", self.cycle - granted[index])

        if int(pred.stale_ready.value):
            index = int(pred.stale_idx.value) % depth
            self.offers[chan] += 1
            self.claims[chan] += int(pred.pick_s0.value)
            self.with_grant[chan] += 0 < step <= depth
            picked[index] = self.cycle
            if index in granted:
                self.note("grant to pick", self.cycle - granted[index])

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            for chan, pred in self.units.items():
                self.sample(chan, pred)

    def report(self, log):
        log.info("re-prediction picks offered %s, claimed %s, in a cycle after a grant %s",
                 self.offers, self.claims, self.with_grant)
        log.info("head moved back by a replay %s", self.rewinds)
        log.info("closest approach in cycles %s", self.closest)


class Sender:
    """Secured PDUs of one route. A damaged or repeated PDU is followed by
    the value the receiver still expects, so failures come in runs that the
    following good PDUs recover from."""

    def __init__(self, base, skip=0):
        self.value = base
        self.fail_share = 0.0
        self.skip = skip

    def next(self):
        roll = random.random()
        if roll < self.fail_share * 0.7:
            return (self.value + 1) & FRESH_MASK, True
        if roll < self.fail_share:
            return (self.value - random.randint(0, 2)) & FRESH_MASK, False
        self.value = (self.value + 1 + random.randint(0, self.skip)) & FRESH_MASK
        return self.value, False


async def feed(bench, chan, routes, count, gaps):
    """count entries on the channel at random gaps, in frames of one to
    three, from routes given as (state index, profile, sender, weight); an
    entry without a sender is plain."""
    dut = bench.dut
    script = bench.chans[chan].script
    weights = [route[3] for route in routes]
    in_frame = 0
    for position in range(count):
        index, prof, sender, _ = random.choices(routes, weights)[0]
        close = position == count - 1 or in_frame >= 2 or random.random() < 0.55
        in_frame = 0 if close else in_frame + 1
        if sender is None:
            spec = secured_spec(bench, chan, index, 0, 0, close=close)
        else:
            value, damaged = sender.next()
            length = 3 if random.random() < 0.03 else 40
            spec = secured_spec(bench, chan, index, prof, value, damaged=damaged, close=close,
                                length=length)
        script.append(spec)
        while len(script) > 1:
            await ClockCycles(dut.clk, 1)
        await ClockCycles(dut.clk, random.choice(gaps))


async def run_picks(dut, seed_offset, counted_weight):
    """Secured PDUs of a route without received bits, runs of them failing
    their MAC, with plain entries and optionally a route with received bits
    in the same channels. Every outcome is checked against the model, and
    the committed freshness at the end."""
    bench = await start(dut, seed_offset)
    bench.lk_stall = 0.02
    bench.mac.lanes = [4] * len(bench.mac.lanes)
    bench.set_sec_profile(BLIND_PROF, SecProfile(mac_len=6, fresh_len=0, fresh_bits=0, window=40))
    bench.set_sec_profile(COUNTED_PROF, SecProfile(mac_len=6, fresh_len=1, fresh_bits=4,
                                                   window=12))

    chans = (CHAN_CAN, 1)
    routes = {}
    for chan, (blind, counted, plain) in zip(chans, ((40, 41, 42), (44, 45, 46))):
        blind_base = random.getrandbits(64)
        counted_base = random.getrandbits(64)
        await init_route(bench, blind, blind_base)
        await init_route(bench, counted, counted_base)
        routes[chan] = [(blind, BLIND_PROF, Sender(blind_base), 4),
                        (counted, COUNTED_PROF, Sender(counted_base, skip=1), counted_weight),
                        (plain, 0, None, 2)]

    watch = PickWatch(dut, chans)
    cocotb.start_soon(watch.run())

    phases = [
        # (entries per channel, failure share, MAC latency, gaps between entries)
        (250, 0.45, (12, 40), [0, 0, 1, 2]),
        (250, 0.6, (8, 24), [0, 1, 1, 3, 6]),
        (250, 0.35, (20, 90), [0, 0, 0, 1]),
    ]
    first = len(bench.outcomes)
    for count, fail_share, latency, gaps in phases:
        bench.mac.latency = latency
        feeders = []
        for chan in chans:
            routes[chan][0][2].fail_share = fail_share
            routes[chan][1][2].fail_share = fail_share / 2
            chosen = [route for route in routes[chan] if route[3] > 0]
            feeders.append(cocotb.start_soon(feed(bench, chan, chosen, count, gaps)))
        for feeder in feeders:
            await feeder
        await settle(bench, 4)

    for chan in chans:
        for index, _, sender, weight in routes[chan]:
            if sender is not None and weight > 0:
                await stored_fresh(bench, index)

    watch.report(dut._log)
    finish(bench)
    reasons = [seen for _, seen, _ in bench.outcomes[first:]]
    assert reasons.count(RSN_MAC) > 100, "too few failed MAC results"
    assert reasons.count(RSN_NONE) > 100, "too few accepted PDUs"
    for chan in chans:
        assert watch.claims[chan] > 50, f"channel {chan}: {watch.claims[chan]} re-prediction picks"
        assert watch.with_grant[chan] > 0, f"channel {chan}: no pick in a cycle after a grant"
    return watch


@cocotb.test()
async def test_pick_failed_run(dut):
    """Runs of failed MAC results without received bits, whose younger PDUs
    are marked and picked again while older entries commit at the head."""
    await run_picks(dut, 41, 0)


@cocotb.test()
async def test_pick_replay(dut):
    """As above, with a route with received bits in the same channels whose
    PDUs replay at the head now and then. The replay moves the head back over
    marked PDUs of the route without bits, which are picked again soon after
    they left the commit pipeline."""
    watch = await run_picks(dut, 43, 4)
    assert sum(watch.rewinds.values()) > 0, "the head never moved back"
    assert watch.closest["grant to pick"] is not None, "no pick of an entry granted before"
