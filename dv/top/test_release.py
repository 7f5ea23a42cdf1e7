import itertools

import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, CvyEnv, time_after
from cvy_frames import Pdu, build_tunnel_payload
from cvy_model import TUN_CTRL_ETYPE_EN, delay_reg
from cvy_release import Release, cycle_of, egress_kind
from cvy_routes import configure_tunnels, random_template
from cvy_tables import NUM_CAN, PORT_ETH0, Action, can_key
from cvy_traffic import Traffic

ETYPE = 0x88B5
# path: (source kind, ingress, default route, egress)
PATHS = {
    "eth to eth": ("eth", 0, PORT_ETH0 + 0, PORT_ETH0 + 1),
    "tunnel to CAN": ("tunnel", 1, 20 + 1, 2),
    "CAN to CAN": ("can", 3, 3, 4),
    "CAN to tunnel": ("can", 5, 5, PORT_ETH0 + 2),
    "tunnel to tunnel": ("tunnel", 2, 20 + 2, PORT_ETH0 + 3),
}


async def set_delays(env, rng):
    """Class 0 below the range and class 7 above it, the rest inside."""
    values = [rng.randrange(0, 500)] + sorted(rng.randrange(500, 6000) for _ in range(6)) \
        + [rng.randrange(20001, 1 << 20)]
    for delay_class, value in enumerate(values):
        await env.write(delay_reg(delay_class), value)
    for delay_class in range(8):
        await env.expect_read(delay_reg(delay_class), what="DELAY[%d]" % delay_class)
    return [env.model.delay_ns(delay_class) for delay_class in range(8)]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_fixed_delay_release(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng, udp=False) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1500, decap=TUN_CTRL_ETYPE_EN, etype=ETYPE)
    release = Release(env, traffic, PATHS, ETYPE)
    await release.calibrate()
    delays = await set_delays(env, rng)

    # every class on every path, one frame per egress at a time
    for delay_class in range(8):
        for path in PATHS:
            await release.route(path, True, delay_class)
        for _ in range(2):
            for path in PATHS:
                release.send(path, long_frame=True)
            await ClockCycles(dut.clk, 1500)
        await env.drain(limit_ns=60000)
        release.errors += await env.check_traffic()
        for path, outcome in release.sent:
            if outcome.accepted:
                release.judge(path, outcome, PATHS[path][3])
                env.cover("delayed frame on %s" % path)
        release.sent = []
        env.cover("delay class %d, %d ns" % (delay_class, delays[delay_class]))

    # PDUs of one tunnel frame due together at one CAN bus
    bus = PATHS["tunnel to CAN"][3]
    await release.route("tunnel to CAN", False)
    can_gap = await release.back_to_back_gap(bus, [lambda: release.send("tunnel to CAN", short=True)
                                                   for _ in range(6)])
    release.sent = []
    delay_class = rng.randrange(1, 7)
    await release.route("tunnel to CAN", True, delay_class)
    for count in (2, 8, 17):
        pdus = [traffic.pdu(bus=rng.randrange(NUM_CAN), length=rng.choice((0, 4, 8)), fdf=0) for _ in range(count)]
        outcomes = env.send_eth(PATHS["tunnel to CAN"][1], traffic.tunnel_frame(build_tunnel_payload(pdus), False,
                                                                                ETYPE, 0))
        await env.drain(limit_ns=60000)
        release.errors += await env.check_traffic()
        ranked = sorted(outcomes, key=lambda outcome: outcome.expected[bus].tx_start or 0)
        for rank, outcome in enumerate(ranked):
            release.judge("tunnel to CAN", outcome, bus, others=count - 1, rank=rank, gap=can_gap)
        env.cover("burst of %d PDUs due together at one bus" % count)

    # one frame to every egress: twenty copies due in the same cycle. The
    # buses take copies of one frame one cycle apart in a rotating order,
    # immediate or delayed, so the fixed latency allowed for a delayed copy
    # is the longest of the immediate copies at that egress kind.
    immediate = {}
    for delayed in (False, True):
        await release.route("CAN to CAN", delayed, rng.randrange(1, 7), dest=(1 << 20) - 1)
        for _ in range(2):
            outcome = release.send("CAN to CAN")[0]
            await env.drain(limit_ns=60000)
            release.errors += await env.check_traffic()
            spread = {"CAN": [], "Ethernet": []}
            for egress in range(20):
                item = outcome.expected.get(egress)
                kind = egress_kind(egress)
                if item is None or item.tx_start is None:
                    release.errors.append("copy for egress %d never sent" % egress)
                elif delayed:
                    spread[kind].append(release.judge("CAN to CAN", outcome, egress, latency=immediate[kind],
                                                      group="due together at every egress"))
                else:
                    latency = cycle_of(item.tx_start) - outcome.end_cycle
                    spread[kind].append(latency)
                    immediate[kind] = max(immediate.get(kind, latency), latency)
            env.log.info("frame at every egress, %s: %s", "delayed, from the due time" if delayed
                         else "immediate, from the last beat", spread)
    release.sent = []
    env.cover("frame due at every egress at once", 2)

    # PDUs of one tunnel frame due together at eight buses: none waits for another
    port = PATHS["tunnel to CAN"][1]
    pdus = []
    for bus in range(8, 16):
        pdu = Pdu(bus, 0, 0x700 + bus, 0, 0, 0, rng.getrandbits(32), traffic.tag())
        key = can_key(PORT_ETH0 + port, bus, 0, pdu.ident)
        action = Action(dest=1 << bus, delayed=1, delay_class=delay_class, state_idx=200 + bus)
        await release.routes.exact(key, action)
        pdus.append(pdu)
    outcomes = env.send_eth(port, traffic.tunnel_frame(build_tunnel_payload(pdus), False, ETYPE, 0))
    await env.drain(limit_ns=60000)
    release.errors += await env.check_traffic()
    for outcome, pdu in zip(outcomes, pdus):
        release.judge("tunnel to CAN", outcome, pdu.bus, group="due together at eight buses")
    env.cover("PDUs due together at eight buses", len(outcomes))

    # Ethernet frames of four ports due together at one port
    egress = PORT_ETH0 + 1
    await release.route("eth to eth", False)
    eth_gap = await release.back_to_back_gap(
        egress, [lambda: env.send_eth(0, traffic.eth_frame(size=64, udp=False, tags=0)) for _ in range(4)])
    delay_class = rng.randrange(1, 7)
    for source in range(NUM_ETH):
        await release.routes.default(PORT_ETH0 + source, Action(dest=1 << egress, delayed=1, delay_class=delay_class,
                                                                eth_class=2, state_idx=300 + source))
    await ClockCycles(dut.clk, 10)
    ns, frac, _ = env.time_now()
    start = time_after(ns, frac, 1800)
    outcomes = [env.send_eth(source, traffic.eth_frame(size=64, udp=False, tags=0), at=start)[0]
                for source in range(NUM_ETH)]
    await env.drain(limit_ns=60000)
    release.errors += await env.check_traffic()
    ends = {outcome.end for outcome in outcomes}
    if len(ends) != 1:
        release.errors.append("test construction: four frames planned to end together ended at %s" % sorted(ends))
    ranked = sorted(outcomes, key=lambda outcome: outcome.expected[egress].tx_start or 0)
    for rank, outcome in enumerate(ranked):
        release.judge("eth to eth", outcome, egress, others=len(outcomes) - 1, rank=rank, gap=eth_gap)
    env.cover("Ethernet frames due together at one port", len(outcomes))

    # multicast to a held and a free egress of each kind
    held_bus, free_bus = 6, 7
    held_port, free_port = PORT_ETH0 + 2, PORT_ETH0 + 3
    delay_class = rng.randrange(1, 7)
    await release.route("CAN to CAN", True, delay_class,
                        dest=1 << held_bus | 1 << free_bus | 1 << held_port | 1 << free_port)
    env.can_tx.set_ready(held_bus, itertools.repeat(False))
    env.set_eth_ready(held_port - PORT_ETH0, itertools.repeat(False))
    outcomes = []
    for _ in range(4):
        outcomes += release.send("CAN to CAN")
        await ClockCycles(dut.clk, 1200)
    await env.wait_sources()
    await ClockCycles(dut.clk, delays[delay_class] * 3 // 5 + 1500)
    env.can_tx.set_ready(held_bus, None)
    env.set_eth_ready(held_port - PORT_ETH0, None)
    await env.drain(limit_ns=60000)
    release.errors += await env.check_traffic()
    for outcome in outcomes:
        for egress in (free_bus, free_port):
            release.judge("CAN to CAN", outcome, egress, group="multicast beside a held egress")
        for egress in (held_bus, held_port):
            release.judge("CAN to CAN", outcome, egress, idle=False)
    env.cover("multicast to a held and a free egress", len(outcomes))

    release.summary()
    env.finish(release.errors)
