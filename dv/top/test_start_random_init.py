import cocotb

from cvy_env import CvyEnv
from cvy_model import COMMAND_REGISTERS
from cvy_routes import random_setup
from cvy_scenarios import check_reset_values, routed_traffic
from cvy_traffic import Traffic


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_from_any_initial_state(dut):
    """Reset alone brings the block to a defined state: reset values,
    initialization and forwarding. Meant to run with the simulator's random
    initial state as well."""
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.reset()
    env.model.init_done = False
    await check_reset_values(env, skip=COMMAND_REGISTERS)
    await env.wait_init()
    env.model.init_done = True
    await env.sacrifice()
    await random_setup(env, traffic, flush_ns=1000, exact_count=16, tern_count=4)
    await routed_traffic(env, traffic, eth_frames=10, can_frames=3, eth_gap=(3, 12), can_gap=(100, 400))
    await env.drain()
    env.finish(await env.check_traffic())
