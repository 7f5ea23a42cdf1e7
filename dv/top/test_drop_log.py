import itertools
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, CvyEnv, as_int
from cvy_frames import Pdu, build_tunnel_payload
from cvy_model import (IRQ_ALL, IRQ_DROP_LOGGED, IRQ_LOG_OVERFLOW, LOG_DEPTH, RATE_INTERVAL,
                       REG_IRQ_STATUS, REG_LOG_COUNT, REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2,
                       REG_LOG_LOST, REG_LOG_POP, REG_RATE_COST, REG_RATE_MODE,
                       RSN_EGR_FULL, RSN_INVALID_KEY, RSN_LENGTH, RSN_NO_ROUTE, RSN_RATE, RSN_RX_ERROR,
                       RSN_TUN_FORMAT, TUN_CTRL_ETYPE_EN, rate_reg)
from cvy_routes import Routes, configure_tunnels, random_template
from cvy_tables import NUM_CAN, NUM_PORT, PORT_ETH0, Action, eth_key
from cvy_traffic import Traffic

ETYPE = 0x88B5
NS = 1 << 16
# time for a drop to reach the log when nothing else is dropped
SETTLE_CYCLES = 600


def fields(entry):
    return entry & 1, entry >> 4 & 0xF, entry >> 8 & 0x1F, entry >> 16 & 0x1FFF


class DropLog:
    def __init__(self, env):
        self.env = env
        self.errors = []
        self.popped = 0

    async def pop(self):
        """Pops one entry; returns (valid, reason, source, state, time)."""
        env = self.env
        await env.write(REG_LOG_POP, env.rng.getrandbits(32))
        entry = await env.read(REG_LOG_ENTRY0, check=False)
        low = await env.read(REG_LOG_ENTRY1, check=False)
        high = await env.read(REG_LOG_ENTRY2, check=False)
        again = await env.read(REG_LOG_ENTRY0, check=False)
        if again != entry:
            self.errors.append("LOG_ENTRY0 changed from 0x%08x to 0x%08x without a pop" % (entry, again))
        valid, reason, source, state = fields(entry)
        if valid:
            self.popped += 1
        elif entry or low or high:
            self.errors.append("pop of an empty log left 0x%08x 0x%08x 0x%08x" % (entry, low, high))
        return valid, reason, source, state, high << 32 | low

    async def count(self):
        return await self.env.read(REG_LOG_COUNT, check=False)

    async def lost(self):
        return await self.env.read(REG_LOG_LOST, check=False)

    def match(self, entry, drop, latest, what):
        valid, reason, source, state, time = entry
        expected = "reason %d, source %d, state %s" % (drop.reason, drop.source, drop.state_idx)
        seen = "reason %d, source %d, state %d at %d ns" % (reason, source, state, time)
        if not valid:
            self.errors.append("%s: no entry, expected %s" % (what, expected))
        elif reason != drop.reason or source != drop.source or state not in drop.state_idx:
            self.errors.append("%s: entry %s, expected %s" % (what, seen, expected))
        elif not drop.earliest <= time <= latest:
            self.errors.append("%s: entry %s outside the drop's window %d to %d ns"
                               % (what, seen, drop.earliest, latest))
        elif len(drop.state_idx) > 1:
            self.env.cover("reason %d logged with %s state index" % (reason, "the found" if state else "zero"))


async def provoke(env, routes, traffic, rng):
    """One drop after another, each in its own window; returns the latest
    time of each drop's entry, by drop."""
    windows = []
    dut = env.dut

    async def settle():
        await env.wait_sources()
        await ClockCycles(dut.clk, SETTLE_CYCLES)
        now = as_int(dut.time_ns)
        windows.extend([now] * (len(env.model.drops) - len(windows)))

    quiet_port = 0
    no_route_bus = 1
    rated_bus, secured_bus = 2, 3
    await routes.default(rated_bus, Action(dest=1 << 9, rate_prof=1, state_idx=501))
    await routes.default(secured_bus, Action(dest=1 << 10, sec_prof=2, state_idx=502))
    await routes.default(PORT_ETH0 + 1, Action(dest=1 << (PORT_ETH0 + 2), state_idx=503))
    await routes.default(20 + 1, Action(dest=1 << 11, state_idx=504))
    empty_key = eth_key(PORT_ETH0 + 2, 0, 0x1234)
    await routes.exact(empty_key, Action(dest=0x0FFFF, state_idx=505))
    await env.write(rate_reg(1, REG_RATE_MODE), RATE_INTERVAL)
    await env.write(rate_reg(1, REG_RATE_COST), 100000 * NS)

    steps = [
        ("no route, CAN", lambda: env.send_can(no_route_bus, traffic.can_frame())),
        ("no route, Ethernet", lambda: env.send_eth(quiet_port, traffic.eth_frame(size=80))),
        ("no route, only CAN bits set", lambda: env.send_eth(
            2, traffic.eth_frame(size=90, tags=0, udp=False, ethertype=0x1234))),
        ("passes", lambda: env.send_can(rated_bus, traffic.can_frame())),
        ("rate", lambda: env.send_can(rated_bus, traffic.can_frame())),
        ("invalid key", lambda: env.send_can(secured_bus, traffic.can_frame(dlc=8))),
        ("RX error, Ethernet", lambda: env.send_eth(1, traffic.eth_frame(size=100), error=True)),
        ("RX error, CAN", lambda: env.send_can(rated_bus, traffic.can_frame(bad_beats=True))),
        ("length, short", lambda: env.send_eth(1, traffic.short_frame())),
        ("length, long", lambda: env.send_eth(1, traffic.long_frame())),
        ("tunnel format", lambda: env.send_eth(1, traffic.tunnel_frame(
            build_tunnel_payload([Pdu(16 + rng.randrange(200), 0, 5, 0, 0, 0, 0, b"")]), False, ETYPE, 0))),
        ("passes, tunnel", lambda: env.send_eth(1, traffic.tunnel_frame(
            build_tunnel_payload([traffic.pdu(bus=4, length=8, fdf=0)]), False, ETYPE, 0))),
    ]
    for what, send in steps:
        send()
        await settle()
        env.cover("provoked " + what)

    # a held bus takes 32 frames, the rest are egress-full drops of that bus
    held = 9
    env.can_tx.set_ready(held, itertools.repeat(False))
    await env.write(rate_reg(1, REG_RATE_MODE), 0)
    for _ in range(34):
        env.send_can(rated_bus, traffic.can_frame(), gap=20)
    await env.wait_sources()
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    latest = as_int(dut.time_ns)
    env.can_tx.set_ready(held, None)
    await env.drain()
    errors = await env.check_traffic(allow_tx_drops=True)
    windows.extend([latest] * (len(env.model.drops) - len(windows)))
    env.cover("egress-full drops of a held bus", env.model.txdrop_cnt[held])
    return windows, errors


async def fill_past_depth(env, routes, traffic, log):
    """More drops than the log holds, from one port in order: the newest
    256 stay, the oldest are replaced."""
    port = 3
    keys = [(0x2200 + number, 600 + number) for number in range(6)]
    for ethertype, state in keys:
        await routes.exact(eth_key(PORT_ETH0 + port, 0, ethertype), Action(dest=0, state_idx=state))
    first = len(env.model.drops)
    for number in range(LOG_DEPTH + 40):
        ethertype = keys[number % len(keys)][0]
        env.send_eth(port, traffic.eth_frame(size=60, tags=0, udp=False, ethertype=ethertype), gap=12)
    await env.wait_sources()
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    drops = env.model.drops[first:]
    count = await log.count()
    lost = await log.lost()
    status = await env.read(REG_IRQ_STATUS, check=False)
    if count != LOG_DEPTH or lost != 0:
        log.errors.append("after %d drops: LOG_COUNT %d, LOG_LOST %d, expected %d and 0"
                          % (len(drops), count, lost, LOG_DEPTH))
    if status & (IRQ_DROP_LOGGED | IRQ_LOG_OVERFLOW) != IRQ_DROP_LOGGED | IRQ_LOG_OVERFLOW:
        log.errors.append("IRQ_STATUS 0x%x after the log overflowed" % status)
    now = as_int(env.dut.time_ns)
    kept = drops[-LOG_DEPTH:]
    for index, drop in enumerate(kept):
        log.match(await log.pop(), drop, now, "entry %d of a full log" % index)
    await env.drain()
    return await env.check_traffic()


async def lose_drops(env, routes, traffic, log):
    """Every egress held with full queues, then a frame on every bus at once
    to every egress: the egress-full drops come faster than the log takes
    them, so some get no entry."""
    dut = env.dut
    for bus in range(NUM_CAN):
        await routes.default(bus, Action(dest=(1 << NUM_PORT) - 1, eth_class=1, state_idx=700 + bus))
    for bus in range(NUM_CAN):
        env.can_tx.set_ready(bus, itertools.repeat(False))
    for port in range(NUM_ETH):
        env.set_eth_ready(port, itertools.repeat(False))
    for number in range(32):
        env.send_can(number % NUM_CAN, traffic.can_frame(fdf=0, dlc=1), gap=200)
    await env.wait_sources()
    await ClockCycles(dut.clk, 2000)
    first = len(env.model.drops)
    before_lost = await log.lost()
    before_count = await log.count()
    for bus in range(NUM_CAN):
        env.send_can(bus, traffic.can_frame(fdf=0, dlc=1))
    await env.wait_sources()
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    for bus in range(NUM_CAN):
        env.can_tx.set_ready(bus, None)
    for port in range(NUM_ETH):
        env.set_eth_ready(port, None)
    await env.drain()
    errors = await env.check_traffic(allow_tx_drops=True)
    drops = env.model.drops[first:]
    lost = await log.lost() - before_lost
    count = await log.count()
    written = count - before_count
    env.cover("egress-full drops in the burst", len(drops))
    env.cover("drops without an entry", lost)
    if written + lost != len(drops):
        log.errors.append("burst of %d drops: %d entries and %d lost" % (len(drops), written, lost))
    # the log takes one drop a cycle and its queues hold 68, so a burst of
    # 320 drops within a few dozen cycles cannot all find room
    if lost == 0:
        log.errors.append("burst of %d egress-full drops within a few cycles lost none" % len(drops))
    status = await env.read(REG_IRQ_STATUS, check=False)
    if lost and not status & IRQ_LOG_OVERFLOW:
        log.errors.append("LOG_OVERFLOW clear after %d drops got no entry" % lost)
    remaining = Counter((drop.reason, drop.source) for drop in drops)
    now = as_int(dut.time_ns)
    for _ in range(count):
        entry = await log.pop()
        key = (entry[1], entry[2])
        if not entry[0] or remaining[key] == 0:
            log.errors.append("entry %s matches no drop of the burst" % (entry,))
            continue
        remaining[key] -= 1
        drop = next(drop for drop in drops if (drop.reason, drop.source) == key)
        log.match(entry, drop, now, "entry of the burst")
    return errors


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_drop_log(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    log = DropLog(env)
    for address in (REG_LOG_COUNT, REG_LOG_LOST):
        await env.expect_read(address, 0, "drop log after the discarded frames")
    await env.write(REG_IRQ_STATUS, IRQ_ALL)
    templates = [random_template(rng, udp=False) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1500, decap=TUN_CTRL_ETYPE_EN, etype=ETYPE)
    routes = Routes(env, traffic)
    env.model.drops.clear()

    windows, errors = await provoke(env, routes, traffic, rng)
    drops = list(env.model.drops)
    count = await log.count()
    if count != len(drops) or await log.lost():
        log.errors.append("LOG_COUNT %d for %d drops, LOG_LOST %d" % (count, len(drops), await log.lost()))
    status = await env.read(REG_IRQ_STATUS, check=False)
    if status & (IRQ_DROP_LOGGED | IRQ_LOG_OVERFLOW) != IRQ_DROP_LOGGED:
        log.errors.append("IRQ_STATUS 0x%x after %d logged drops" % (status, len(drops)))
    for index, drop in enumerate(drops):
        what = "drop %d (%s)" % (index, "reason %d" % drop.reason)
        log.match(await log.pop(), drop, windows[index], what)
        env.cover("log entry with reason %d" % drop.reason)
    empty = await log.pop()
    if empty[0]:
        log.errors.append("pop after %d entries found another: %s" % (len(drops), empty))
    await env.expect_read(REG_LOG_COUNT, 0, "LOG_COUNT after every entry was taken")
    await env.write(REG_IRQ_STATUS, IRQ_ALL)

    errors += await fill_past_depth(env, routes, traffic, log)
    errors += await lose_drops(env, routes, traffic, log)
    reasons = {RSN_NO_ROUTE, RSN_RATE, RSN_INVALID_KEY, RSN_RX_ERROR, RSN_TUN_FORMAT, RSN_LENGTH, RSN_EGR_FULL}
    missing = reasons - {drop.reason for drop in drops}
    if missing:
        log.errors.append("test construction: no drop with reason %s" % sorted(missing))
    env.finish(errors + log.errors)
