import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, CvyEnv
from cvy_model import REG_FREE_CELLS, REG_TUN_CFG, REG_TUN_CTRL
from cvy_routes import routes_to_every_port
from cvy_tables import NUM_CAN, PORT_ETH0
from cvy_scenarios import random_ready, seeded
from cvy_traffic import Traffic


def load(env, traffic, frames):
    rng = env.rng
    for port in range(NUM_ETH):
        for _ in range(frames):
            size = rng.choice((rng.randrange(60, 200), rng.randrange(400, 1500)))
            env.send_eth(port, traffic.eth_frame(size=size), gap=rng.randrange(0, 100))
    for bus in range(NUM_CAN):
        for _ in range(frames):
            env.send_can(bus, traffic.can_frame(fdf=1, dlc=rng.randrange(9, 16)), gap=rng.randrange(0, 50))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_in_traffic(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    errors = []
    for round_number in range(2):
        await routes_to_every_port(env, traffic, exact_count=20, tern_count=4)
        for port in range(NUM_ETH):
            env.set_eth_ready(port, random_ready(seeded(rng), 0.3))
        for bus in range(NUM_CAN):
            env.can_tx.set_ready(bus, random_ready(seeded(rng), 0.5))
        load(env, traffic, 12)
        await ClockCycles(dut.clk, rng.randrange(1500, 4000))
        busy = sum(len(monitor.frames) for monitor in env.monitors) + sum(map(len, env.can_tx.frames))
        env.cover("frames out before reset", busy)

        await env.reset(cycles=12)
        env.cover("transmit frames cut by reset",
                  sum(bool(monitor.cut) for monitor in env.monitors) + sum(env.can_tx.cut))
        for port in range(NUM_ETH):
            env.set_eth_ready(port, None)
        for bus in range(NUM_CAN):
            env.can_tx.set_ready(bus, None)

        await env.wait_init()
        for address in (REG_TUN_CFG, REG_TUN_CTRL):
            await env.expect_read(address, what="reset value after a reset in traffic")
        await env.expect_read(REG_FREE_CELLS, 4096, "FREE_CELLS after a reset in traffic")
        await env.sacrifice()
        await routes_to_every_port(env, traffic, exact_count=20, tern_count=4)
        load(env, traffic, 4)
        env.send_can(0, traffic.can_frame())
        await env.drain()
        errors += await env.check_traffic()
        missing_closing = [PORT_ETH0 + port for port, monitor in enumerate(env.monitors) if not monitor.closed]
        missing_closing += [bus for bus in range(NUM_CAN) if not env.can_tx.closed[bus]]
        if missing_closing:
            errors.append("round %d: no closing beat on egress %s" % (round_number, missing_closing))
    env.finish(errors)
