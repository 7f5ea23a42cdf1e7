import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cvy_env import FRAC_STEP, NUM_ETH, CvyEnv, time_after
from cvy_frames import CanFrame, Pdu, build_tunnel_payload
from cvy_model import (RATE_BYTES, RATE_INTERVAL, RATE_OFF, RATE_PDUS, REG_RATE_BURST, REG_RATE_COST,
                       REG_RATE_MODE, RSN_NONE, RSN_RATE, TBL_TGT_DEFAULT, TUN_CTRL_ETYPE_EN, TUN_CTRL_UDP_EN,
                       rate_reg)
from cvy_routes import Routes, configure_tunnels, random_template
from cvy_tables import HIT_DEFAULT, NUM_CAN, NUM_DEFAULT, PORT_ETH0, Action, can_key
from cvy_traffic import ETHERTYPES, Traffic

NS = 1 << 16
CYCLE_TIME = NS + FRAC_STEP
DECAP = TUN_CTRL_ETYPE_EN | TUN_CTRL_UDP_EN
ETH_PROFILES = range(0, 8)
PDU_PROFILES = range(8, 16)
MODES = (RATE_OFF, RATE_BYTES, RATE_PDUS, RATE_INTERVAL)
MODE_NAMES = ("off", "bytes", "PDUs", "interval")
# a decision comes at most 192 cycles after the last beat
DECISION_CYCLES = 192


def random_profile(rng, mode, kind):
    """A profile scaled so that a route of kind both passes and drops at
    the offered load; now and then the cost exceeds the burst."""
    fraction = rng.getrandbits(16)
    if mode == RATE_BYTES:
        per_byte = rng.uniform(0.5, 3) if kind == "eth" else rng.uniform(10, 50)
        return mode, int(per_byte * NS), rng.randrange(200, 4000)
    if mode == RATE_PDUS:
        cost = rng.randrange(150, 2500) * NS + fraction
        burst = cost * rng.choice((0.7, 1, 1.5, 2, 3, 5)) // NS + rng.randrange(0, 100)
        return mode, cost, int(burst)
    if mode == RATE_INTERVAL:
        return mode, rng.randrange(100, 2000) * NS + fraction, rng.getrandbits(32)
    return mode, rng.getrandbits(32), rng.getrandbits(32)


def charge(profile, length):
    mode, cost, burst = profile
    if mode == RATE_BYTES:
        return length * cost, burst * NS
    if mode == RATE_PDUS:
        return cost, burst * NS
    return cost, cost


async def set_profile(env, number, profile):
    mode, cost, burst = profile
    await env.write(rate_reg(number, REG_RATE_MODE), mode)
    await env.write(rate_reg(number, REG_RATE_COST), cost)
    await env.write(rate_reg(number, REG_RATE_BURST), burst)


async def quiet(env, cycles=400):
    """Waits until every frame was taken and has passed commit."""
    await env.wait_sources()
    await ClockCycles(env.dut.clk, cycles)


def default_action(env, index):
    return Action.unpack(env.model.tables.default[index].action)


class Stamps:
    """Start-of-frame stamps per CAN bus: mostly spaced, now and then a
    burst, and never behind the previous frame of the bus."""

    def __init__(self, rng, base):
        self.rng = rng
        self.last = [base + rng.getrandbits(20) for _ in range(NUM_CAN)]

    def next(self, bus):
        rng = self.rng
        gap = rng.randrange(0, 150) if rng.random() < 0.3 else rng.randrange(150, 4000)
        self.last[bus] += gap
        return self.last[bus]


async def random_phase(env, traffic, routes, etype, udp_port):
    """Random routes and profiles, traffic on every channel at once."""
    rng = env.rng
    profiles = {}
    for number in range(16):
        kind = "eth" if number in ETH_PROFILES else "pdu"
        profiles[number] = random_profile(rng, MODES[number % 4], kind)
        await set_profile(env, number, profiles[number])

    def action(kind, secure=None):
        result = traffic.action(kind, secure=secure)
        result.rate_prof = rng.choice(ETH_PROFILES if kind == "eth" else PDU_PROFILES)
        return result

    for index in range(NUM_DEFAULT):
        kind = "eth" if PORT_ETH0 <= index < PORT_ETH0 + NUM_ETH else "pdu"
        await routes.default(index, action(kind))
    keys = []
    for port in range(NUM_ETH):
        keys += [(key, "eth") for key in rng.sample(traffic.eth_keys(port), 6)]
        keys += [(key, "pdu") for key in rng.sample(traffic.tunnel_keys(port), 6)]
    for bus in range(NUM_CAN):
        keys += [(key, "pdu") for key in rng.sample(traffic.can_keys(bus), 2)]
    for key, kind in rng.sample(keys, 40):
        await routes.exact(key, action(kind))
    for index, (key, kind) in enumerate(rng.sample(keys, 4)):
        value, mask = traffic.ternary(key, 0x3FF)
        await routes.ternary(index, value, mask, action(kind))

    stamps = Stamps(rng, rng.getrandbits(50))
    for port in range(NUM_ETH):
        for _ in range(22):
            roll = rng.random()
            if roll < 0.35:
                count = rng.choice((1, 2, 3, 5, 8))
                pdus = []
                for _ in range(count):
                    length = rng.choice((0, 4, 8, 12, 32))
                    pdus.append(traffic.pdu(bus=rng.randrange(NUM_CAN), length=length,
                                            fdf=1 if length > 8 else None))
                frame = traffic.tunnel_frame(build_tunnel_payload(pdus), rng.random() < 0.5, etype, udp_port,
                                             tags=rng.choice((0, 1)))
            else:
                frame = traffic.eth_frame(size=rng.choice((rng.randrange(60, 200), rng.randrange(200, 1000))))
            gap = 0 if rng.random() < 0.3 else rng.randrange(3, 12) * (len(frame) // 8 + 1)
            env.send_eth(port, frame, gap=gap)
    for bus in range(NUM_CAN):
        for _ in range(12):
            frame = traffic.can_frame()
            frame.stamp = stamps.next(bus)
            env.send_can(bus, frame, gap=rng.randrange(20, 500))
    await env.drain()
    errors = await env.check_traffic()
    return errors, profiles


def default_ident(env, source, bus=0):
    """A standard identifier whose key only the default route of source
    matches."""
    for _ in range(1000):
        ident = env.rng.getrandbits(11)
        if env.model.tables.lookup(can_key(source, bus, 0, ident))[0] == HIT_DEFAULT:
            return ident
    raise AssertionError("no identifier of source %d reaches its default route" % source)


def default_frame(env, traffic, port, size):
    """An Ethernet frame of port, exactly size bytes long, whose key only
    the default route matches."""
    for _ in range(1000):
        # an IPv4 EtherType would add a 20-byte header to the size asked for
        frame = traffic.eth_frame(size=size, udp=False, tags=0, ethertype=env.rng.choice(ETHERTYPES))
        key = env.model.eth_parse(port, frame)[0].key
        if env.model.tables.lookup(key)[0] == HIT_DEFAULT:
            return frame
    raise AssertionError("no frame of eth%d reaches its default route" % port)


def boundary_profile(rng, mode, kind, length):
    """A profile whose cost for length bytes is above zero and within the
    burst, with room for a few PDUs in the bucket."""
    for _ in range(1000):
        profile = random_profile(rng, mode, kind)
        cost, tau = charge(profile, length)
        if 0 < cost and (mode == RATE_INTERVAL or 3 * cost <= tau):
            return profile
    raise AssertionError("no %s profile fits %d bytes" % (MODE_NAMES[mode], length))


async def can_boundaries(env, routes, rng, errors):
    """Start stamps of CAN frames placed on the boundary S = t + tau - c and
    one step beyond it, in every mode, and on both sides of the idle rule."""
    bus = rng.randrange(NUM_CAN)
    ident = default_ident(env, bus)
    stamp = rng.getrandbits(40)
    lengths = {1: 1, 8: 8, 9: 12, 15: 64}
    for mode in (RATE_BYTES, RATE_PDUS, RATE_INTERVAL):
        profile = boundary_profile(rng, mode, "pdu", 64)
        await set_profile(env, 15, profile)
        action = default_action(env, bus)
        action.rate_prof = 15
        for beyond in (0, 1):
            dlc = rng.choice(list(lengths))
            cost, tau = charge(profile, lengths[dlc])
            stamp += 100000
            await routes.restart_default(bus, action, rate_time=stamp * NS + tau - cost + beyond)
            frame = CanFrame(ident, 0, 1, 0, 0, dlc, bytes(lengths[dlc]), stamp=stamp)
            outcome = env.send_can(bus, frame)
            await quiet(env)
            expect_model(errors, outcome, RSN_RATE if beyond else RSN_NONE,
                         "CAN frame %s the boundary in mode %s" % ("beyond" if beyond else "on",
                                                                   MODE_NAMES[mode]))
            env.cover("CAN frame at a rate boundary")
            # the next frame one nanosecond early and then just in time
            state = env.model.state[action.state_idx]
            earliest = -(-(state.time - tau + cost) // NS)
            for offset, reason in ((-1, RSN_RATE), (0, RSN_NONE)):
                frame = CanFrame(ident, 0, 1, 0, 0, dlc, bytes(lengths[dlc]), stamp=earliest + offset)
                outcome = env.send_can(bus, frame)
                await quiet(env, 100)
                expect_model(errors, outcome, reason, "CAN frame %d ns from the earliest time in mode %s"
                             % (offset, MODE_NAMES[mode]))
            stamp = earliest

    # S = t + tau is a full bucket, one unit later it can only follow a
    # backward step and the route counts as idle
    profile = boundary_profile(rng, RATE_PDUS, "pdu", 8)
    await set_profile(env, 15, profile)
    cost, tau = charge(profile, 8)
    for beyond, reason in ((0, RSN_RATE), (1, RSN_NONE)):
        stamp += 100000
        await routes.restart_default(bus, action, rate_time=stamp * NS + tau + beyond)
        outcome = env.send_can(bus, CanFrame(ident, 0, 0, 0, 0, 8, bytes(8), stamp=stamp))
        await quiet(env)
        expect_model(errors, outcome, reason, "CAN frame with S %d above t + tau" % beyond)
        env.cover("CAN frame at the idle edge")


def expect_model(errors, outcome, reason, what):
    """The stimulus must put the model where the test meant it to be."""
    if outcome.reason != reason:
        errors.append("test construction: %s, the model gave reason %d, %d was meant"
                      % (what, outcome.reason, reason))


async def planned_time(env, cycles=2500):
    """A value that time_ns will show some cycles from now, and the full
    time of that cycle in 2^-16 ns."""
    await RisingEdge(env.dut.clk)
    ns, frac, _ = env.time_now()
    return time_after(ns, frac, cycles), (ns << 16) + frac + cycles * CYCLE_TIME


async def planned_inside_ns(env):
    """A planned time whose fraction is at least a quarter of a nanosecond."""
    for cycles in range(2500, 2503):
        start, full = await planned_time(env, cycles)
        if full & 0xFFFF >= NS // 4:
            return start, full
    raise AssertionError("three cycles in a row with a fraction below a quarter")


async def ethernet_boundaries(env, routes, traffic, rng, errors):
    """Ethernet frames and tunnel PDUs whose first beat is taken in the
    cycle that puts them on the boundary, or one unit beyond it."""
    port = rng.randrange(NUM_ETH)
    index = PORT_ETH0 + port
    for mode in (RATE_BYTES, RATE_PDUS, RATE_INTERVAL):
        profile = boundary_profile(rng, mode, "eth", 600)
        await set_profile(env, 14, profile)
        action = default_action(env, index)
        action.rate_prof = 14
        action.dest &= ~0xFFFF
        for beyond in (0, 1):
            frame = default_frame(env, traffic, port, rng.randrange(60, 600))
            cost, tau = charge(profile, len(frame))
            start, full = await planned_time(env)
            await routes.restart_default(index, action, rate_time=full + tau - cost + beyond)
            outcome = env.send_eth(port, frame, at=start)[0]
            await quiet(env)
            expect_model(errors, outcome, RSN_RATE if beyond else RSN_NONE,
                         "Ethernet frame %s the boundary in mode %s" % ("beyond" if beyond else "on",
                                                                        MODE_NAMES[mode]))
            env.cover("Ethernet frame at a rate boundary")

    # three PDUs of one tunnel frame share the start stamp: two fit exactly
    tunnel_index = 20 + port
    profile = (RATE_PDUS, rng.randrange(100, 1000) * NS + rng.getrandbits(16), 0)
    profile = (RATE_PDUS, profile[1], 3 * profile[1] // NS)
    await set_profile(env, 13, profile)
    action = default_action(env, tunnel_index)
    action.rate_prof = 13
    cost, tau = charge(profile, 0)
    ident = default_ident(env, index, 3)
    for beyond in (0, 1):
        pdus = [Pdu(3, 0, ident, 0, 0, 0, rng.getrandbits(32), traffic.tag() + bytes(4)) for _ in range(3)]
        frame = traffic.tunnel_frame(build_tunnel_payload(pdus), False, env.model.template(0).etype, 0)
        start, full = await planned_time(env)
        await routes.restart_default(tunnel_index, action, rate_time=full + tau - 2 * cost + beyond)
        outcomes = env.send_eth(port, frame, at=start)
        await quiet(env)
        meant = [RSN_NONE, RSN_RATE, RSN_RATE] if beyond else [RSN_NONE, RSN_NONE, RSN_RATE]
        if [outcome.reason for outcome in outcomes] != meant:
            errors.append("test construction: tunnel PDUs at the boundary gave %s, %s was meant"
                          % ([outcome.reason for outcome in outcomes], meant))
        env.cover("tunnel frame at a rate boundary")
    return port


async def fractional_intervals(env, routes, traffic, rng, port, errors):
    """Minimum intervals of 10.5 and 37.25 ns on a route shared by two
    ports. The first frame meets a stored time equal to its full start time
    or one unit above it, and the second starts a whole number of cycles
    later, just short of the interval or just past it."""
    other = (port + 1 + rng.randrange(NUM_ETH - 1)) % NUM_ETH
    first_index, second_index = PORT_ETH0 + port, PORT_ETH0 + other
    action = default_action(env, first_index)
    action.rate_prof = 11
    action.dest &= ~0xFFFF
    action.vlan_op = 0
    for interval in (10 * NS + NS // 2, 37 * NS + NS // 4):
        await set_profile(env, 11, (RATE_INTERVAL, interval, 0))
        enough = -(-interval // CYCLE_TIME)
        for beyond, gap in ((0, enough - 1), (0, enough), (1, enough - 1)):
            # Commits of two ports interleave in any order, so the second
            # frame is made long enough to end after the first is decided.
            size = rng.randrange(60, 120)
            first = default_frame(env, traffic, port, size)
            second = default_frame(env, traffic, other, size + 8 * (DECISION_CYCLES // 3 + 1))
            start, full = await planned_inside_ns(env)
            await routes.restart_default(first_index, action, rate_time=full + beyond)
            await env.install(TBL_TGT_DEFAULT, second_index, 0, action, new_state=False)
            later = time_after(start, full & 0xFFFF, gap)
            first_outcome = env.send_eth(port, first, at=start)[0]
            second_outcome = env.send_eth(other, second, at=later)[0]
            await quiet(env)
            what = "interval %.2f ns, stored time %d above the start" % (interval / NS, beyond)
            expect_model(errors, first_outcome, RSN_RATE if beyond else RSN_NONE, "first frame, " + what)
            second_reason = RSN_RATE if not beyond and gap < enough else RSN_NONE
            expect_model(errors, second_outcome, second_reason, "second frame %d cycles later, %s" % (gap, what))
            env.cover("fractional interval, first frame %s" % ("dropped" if beyond else "passed"))
            env.cover("fractional interval, second frame %s" % ("dropped" if second_reason else "passed"))


async def burst_and_changes(env, routes, traffic, rng, port, errors):
    """A 1,500-byte frame against a 1,400-byte burst, back-to-back frames
    of one route, and a profile change between frames."""
    index = PORT_ETH0 + port
    action = default_action(env, index)
    action.rate_prof = 12
    action.dest &= ~0xFFFF
    action.vlan_op = 0
    await set_profile(env, 12, (RATE_BYTES, NS, 1400))
    await routes.restart_default(index, action, rate_time=0)
    for size, reason in ((1500, RSN_RATE), (1401, RSN_RATE), (1400, RSN_NONE)):
        outcome = env.send_eth(port, default_frame(env, traffic, port, size), gap=1000)[0]
        await quiet(env)
        expect_model(errors, outcome, reason, "%d-byte frame against a 1,400-byte burst" % size)

    profile = (RATE_PDUS, rng.randrange(60, 120) * NS + rng.getrandbits(16), rng.randrange(150, 300))
    await set_profile(env, 12, profile)
    for _ in range(10):
        env.send_eth(port, default_frame(env, traffic, port, 60))
    await quiet(env)
    for mode in (RATE_INTERVAL, RATE_OFF, RATE_BYTES):
        await set_profile(env, 12, random_profile(rng, mode, "eth"))
        for _ in range(6):
            env.send_eth(port, default_frame(env, traffic, port, rng.randrange(60, 300)),
                         gap=rng.randrange(0, 60))
        await quiet(env)
        env.cover("profile changed between frames")


async def check_state_times(env, errors):
    """Reads S back from every route state the model has used."""
    indexes = sorted({Action.unpack(entry.action).state_idx
                      for table in (env.model.tables.default, env.model.tables.tern, env.model.tables.exact)
                      for entry in table if entry.valid})
    for index in indexes:
        value = await env.read_state_time(index)
        expected = env.model.state[index].time
        if value != expected:
            errors.append("state %d: rate time 0x%016x, expected 0x%016x" % (index, value, expected))
    env.cover("rate times read back", len(indexes))


def cover_rate(env, outcomes):
    for outcome in outcomes:
        if outcome.rate_mode is not None and outcome.reason in (RSN_NONE, RSN_RATE):
            env.cover("%s %s in mode %s" % (outcome.kind, "passed" if outcome.accepted else "dropped",
                                            MODE_NAMES[outcome.rate_mode]))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_rate_enforcement(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    etype = 0x88B5
    udp_port = 49152
    templates = [random_template(rng) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=rng.getrandbits(4), flush_ns=1500, decap=DECAP,
                            etype=etype, udp_port=udp_port)
    routes = Routes(env, traffic)

    errors, _ = await random_phase(env, traffic, routes, etype, udp_port)
    cover_rate(env, env.last_board.outcomes)
    await check_state_times(env, errors)

    await can_boundaries(env, routes, rng, errors)
    port = await ethernet_boundaries(env, routes, traffic, rng, errors)
    await fractional_intervals(env, routes, traffic, rng, port, errors)
    await burst_and_changes(env, routes, traffic, rng, port, errors)
    await env.drain()
    errors += await env.check_traffic()
    cover_rate(env, env.last_board.outcomes)
    await check_state_times(env, errors)
    env.finish(errors)
