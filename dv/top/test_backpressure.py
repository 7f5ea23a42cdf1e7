import cocotb

from cvy_env import NUM_ETH, CvyEnv
from cvy_model import REG_PORT_SPEED, port_reg
from cvy_routes import Routes, configure_tunnels, random_routes, random_template, source_keys
from cvy_tables import NUM_CAN, PORT_ETH0
from cvy_scenarios import bursty_ready, random_ready, routed_traffic, seeded
from cvy_traffic import Traffic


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


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_slow_port(dut):
    """A port at 1 Gb/s spaces its frames by their time on the wire."""
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1000)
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

