import math

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cvy_env import CLOCK_PS, FRAC_STEP, NUM_ETH, CvyEnv
from cvy_model import REG_PORT_SPEED, port_reg
from cvy_routes import Routes, configure_tunnels, random_routes, random_template, source_keys
from cvy_tables import NUM_CAN, PORT_ETH0
from cvy_scenarios import bursty_ready, random_ready, routed_traffic, seeded
from cvy_traffic import ETHERTYPES, Traffic

NS_PER_CYCLE = 1 + FRAC_STEP / 65536
SPEED_ROUNDS = 48


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_backpressure(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=rng.getrandbits(4), flush_ns=1200)
    for port in range(NUM_ETH):
        await env.write(port_reg(port, REG_PORT_SPEED), rng.choice((0, 5, 8, 10, 12, 15)))
    routes = Routes(env, traffic)
    await random_routes(routes, rng, source_keys(traffic), exact_count=40, tern_count=8, default_share=0.9)

    for port in range(NUM_ETH):
        pattern = random_ready(seeded(rng), rng.choice((0.2, 0.5, 0.9)))
        if rng.random() < 0.5:
            pattern = bursty_ready(seeded(rng))
        env.set_eth_ready(port, pattern)
    for bus in range(NUM_CAN):
        env.can_tx.set_ready(bus, random_ready(seeded(rng), rng.choice((0.1, 0.4, 0.8))))

    await routed_traffic(env, traffic, eth_frames=35, can_frames=10, eth_gap=(1, 5), can_gap=(20, 200))
    await env.wait_sources()
    await env.drain(limit_ns=400000)
    errors = await env.check_traffic(allow_tx_drops=True)
    env.cover("transmit drops", sum(env.tx_missing))
    env.cover("transmit drops on CAN buses", sum(env.tx_missing[:NUM_CAN]))
    env.cover("transmit drops on Ethernet ports", sum(env.tx_missing[PORT_ETH0:]))
    env.finish(errors)


async def start_unpacked(dut):
    """Starts the block with random tunnel templates and no packing."""
    env = CvyEnv(dut)
    traffic = Traffic(env.rng)
    await env.start()
    templates = [random_template(env.rng) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1000)
    return env, env.rng, traffic


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_slow_port(dut):
    """A port at 1 Gb/s spaces its frames by their time on the wire."""
    env, rng, traffic = await start_unpacked(dut)
    slow = rng.randrange(NUM_ETH)
    await env.write(port_reg(slow, REG_PORT_SPEED), 1)
    routes = Routes(env, traffic)
    for port in range(NUM_ETH):
        await routes.default(PORT_ETH0 + port, traffic.action("eth", dest=1 << (PORT_ETH0 + slow)))
    for port in range(NUM_ETH):
        for _ in range(6):
            env.send_eth(port, traffic.eth_frame(size=rng.randrange(60, 120), tags=0), gap=2)
    await env.drain(limit_ns=100000, quiet_ns=4000)
    env.finish(await env.check_traffic())


async def wait_frames(env, monitor, count, limit=6000):
    for _ in range(limit):
        if len(monitor.frames) >= count:
            return True
        await RisingEdge(env.dut.clk)
    return False


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_speed_lowered(dut):
    """A port lowered from 10 Gb/s while idle spaces the next frames at
    the new speed."""
    env, rng, traffic = await start_unpacked(dut)
    port = rng.randrange(NUM_ETH)
    source = rng.choice([other for other in range(NUM_ETH) if other != port])
    action = traffic.action("eth", dest=1 << (PORT_ETH0 + port))
    action.vlan_op = 0
    routes = Routes(env, traffic)
    await routes.default(PORT_ETH0 + source, action)

    errors = []

    def frame(size):
        return traffic.eth_frame(size=size, tags=0, udp=False, ethertype=rng.choice(ETHERTYPES))

    rounds = [(rng.randrange(60, 121), 600, 1, 293, 60)]
    for _ in range(SPEED_ROUNDS):
        rounds.append((rng.randrange(60, 121), rng.randrange(60, 1200), rng.choice((1, 2)),
                       rng.randrange(60, 400), rng.randrange(60, 160)))

    monitor = env.monitors[port]
    speed_reg = port_reg(port, REG_PORT_SPEED)
    for number, (warm, idle, speed, first, second) in enumerate(rounds):
        name = "round %d (eth%d, %d-byte frame at 10 Gb/s, %d cycles idle, then %d Gb/s)" % (
            number, port, warm, idle, speed)

        # one frame at 10 Gb/s, then the idle time
        await env.write(speed_reg, 10)
        env.send_eth(source, frame(warm))
        if not await wait_frames(env, monitor, len(monitor.frames) + 1):
            errors.append("%s: the 10 Gb/s frame never came out" % name)
            break
        await ClockCycles(dut.clk, idle)

        # lower the speed, then two frames back to back
        await env.write(speed_reg, speed)
        await ClockCycles(dut.clk, 100)
        index = len(monitor.frames)
        env.send_eth(source, frame(first))
        env.send_eth(source, frame(second))
        if not await wait_frames(env, monitor, index + 2):
            errors.append("%s: %d of 2 frames came out" % (name, len(monitor.frames) - index))
            break

        length = max(len(monitor.frames[index]), 60)
        wire_ns = (length + 24) * 8 / speed
        wire_cycles = wire_ns / NS_PER_CYCLE
        start = round(monitor.starts[index] * 1000) // CLOCK_PS
        spacing = round(monitor.starts[index + 1] * 1000) // CLOCK_PS - start
        spacing_ns = monitor.starts[index + 1] - monitor.starts[index]
        if env.speed_at(port, start - 2) != speed:
            errors.append("%s: %d Gb/s not yet in effect at the first frame" % (name, speed))

        # The second frame waits from long before the first frame's time
        # ends, so it starts by the first edge at or after that end, plus
        # one cycle for the decision.
        earliest = math.ceil(wire_cycles - 1 - 1e-9)
        latest = math.ceil(wire_cycles - 1e-9) + 1
        if not earliest <= spacing <= latest:
            errors.append("%s: a %d-byte then a %d-byte frame started %.1f ns (%d cycles) apart, %.1f ns "
                          "are needed, %d to %d cycles" % (name, len(monitor.frames[index]),
                                                            len(monitor.frames[index + 1]), spacing_ns, spacing,
                                                            wire_ns, earliest, latest))
        env.cover("speed lowered rounds")

        # let the second frame's time run out before the next round
        second_cycles = (max(len(monitor.frames[index + 1]), 60) + 24) * 8 / speed / NS_PER_CYCLE
        await ClockCycles(dut.clk, math.ceil(second_cycles) + 20)

    await env.wait_sources()
    await env.drain(limit_ns=100000, quiet_ns=4000)
    errors += await env.check_traffic()
    env.finish(errors)
