import itertools

import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, CvyEnv
from cvy_routes import Routes, configure_tunnels, random_template
from cvy_tables import PORT_ETH0
from cvy_traffic import Traffic

QUEUE_DEPTH = 32


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_multicast_into_full_queue(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()

    ports = rng.sample(range(NUM_ETH), 3)
    held, free, source = ports
    held_bus, free_bus = rng.sample(range(4, 16), 2)
    templates = [random_template(rng) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=rng.getrandbits(4), flush_ns=1000)
    routes = Routes(env, traffic)
    eth_class = rng.randrange(4)
    action = traffic.action("eth", dest=1 << (PORT_ETH0 + held) | 1 << (PORT_ETH0 + free))
    action.eth_class = eth_class
    await routes.default(PORT_ETH0 + source, action)
    for bus in range(4):
        dest = 1 << held_bus | 1 << free_bus
        if bus == 3:
            dest |= 1 << (PORT_ETH0 + held)
        await routes.default(bus, traffic.action("pdu", dest=dest))

    # hold the port and the bus until their queues fill
    env.set_eth_ready(held, itertools.repeat(False))
    env.can_tx.set_ready(held_bus, itertools.repeat(False))
    frames = 3 * QUEUE_DEPTH // 2
    for _ in range(frames):
        env.send_eth(source, traffic.eth_frame(size=rng.randrange(60, 200)), gap=rng.randrange(0, 40))
    for bus in range(4):
        for _ in range(frames // 3):
            env.send_can(bus, traffic.can_frame(), gap=rng.randrange(0, 60))
    await env.wait_sources()
    expected_free = env.board.expected_count(PORT_ETH0 + free)
    for _ in range(200):
        if len(env.monitors[free].frames) >= expected_free:
            break
        await ClockCycles(dut.clk, 100)
    await ClockCycles(dut.clk, 2000)
    errors = []
    if env.monitors[held].frames or env.can_tx.frames[held_bus]:
        errors.append("held egresses sent frames while not ready: eth%d %d, can%d %d"
                      % (held, len(env.monitors[held].frames), held_bus, len(env.can_tx.frames[held_bus])))
    expected_held = env.board.expected_count(PORT_ETH0 + held)
    expected_held_bus = env.board.expected_count(held_bus)

    env.set_eth_ready(held, None)
    env.can_tx.set_ready(held_bus, None)
    await env.drain()
    received_held = len(env.monitors[held].frames)
    received_bus = len(env.can_tx.frames[held_bus])
    errors += await env.check_traffic(allow_tx_drops=True)
    for egress in (PORT_ETH0 + free, free_bus):
        if env.tx_missing[egress]:
            errors.append("free egress %d lost %d frames" % (egress, env.tx_missing[egress]))
    if not env.tx_missing[PORT_ETH0 + held] or not env.tx_missing[held_bus]:
        errors.append("held egresses dropped nothing: eth%d %d, can%d %d"
                      % (held, env.tx_missing[PORT_ETH0 + held], held_bus, env.tx_missing[held_bus]))
    if received_bus < QUEUE_DEPTH:
        errors.append("held bus sent %d of %d frames, fewer than its queue holds"
                      % (received_bus, expected_held_bus))
    if expected_held - env.tx_missing[PORT_ETH0 + held] < QUEUE_DEPTH:
        errors.append("held port delivered %d of %d frames and PDUs, fewer than its queue holds"
                      % (expected_held - env.tx_missing[PORT_ETH0 + held], expected_held))
    env.cover("frames sent by the held port", received_held)
    env.cover("held egress drops", env.tx_missing[PORT_ETH0 + held] + env.tx_missing[held_bus])
    env.finish(errors)
