import cocotb

from cvy_env import NUM_ETH, CvyEnv
from cvy_model import REG_TUN_CTRL, TUN_CTRL_ETYPE_EN
from cvy_routes import Routes, configure_tunnels, random_setup, random_template
from cvy_scenarios import routed_traffic
from cvy_traffic import Traffic


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_random_routing(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()

    await random_setup(env, traffic, flush_ns=1500, exact_count=60, tern_count=12, crowded=4)

    await routed_traffic(env, traffic, eth_frames=40, can_frames=10, eth_gap=(3, 12), can_gap=(100, 600))
    await env.drain()
    env.finish(await env.check_traffic())


@cocotb.test(timeout_time=60, timeout_unit="us")
async def test_ethertype_not_tunnel(dut):
    """Frames with the tunnel EtherType are plain Ethernet frames while the
    EtherType encapsulation is off, and tunnel frames once it is on."""
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng, udp=False) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1500)
    routes = Routes(env, traffic)
    for port in range(NUM_ETH):
        await routes.default(16 + port, traffic.action("eth", dest=1 << (16 + (port + 1) % NUM_ETH)))
        await routes.default(20 + port, traffic.action("pdu", dest=1 << port))
    for enable in (0, TUN_CTRL_ETYPE_EN):
        await env.write(REG_TUN_CTRL, enable)
        for port in range(NUM_ETH):
            pdus, payload = traffic.tunnel_payload(count=3)
            env.send_eth(port, traffic.tunnel_frame(payload, False, 0x88B5, 49152), gap=20)
        await env.drain()
        env.finish(await env.check_traffic())
