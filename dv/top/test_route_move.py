import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import CvyEnv
from cvy_routes import Routes, configure_tunnels, random_template
from cvy_tables import PORT_ETH0, candidate_slots, can_key, eth_key, udp_key
from cvy_traffic import Traffic


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_route_moves_under_traffic(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng) for _ in range(4)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1000)
    routes = Routes(env, traffic)

    # exact routes and, for the same sources, defaults that go elsewhere
    flows = []
    for port in (0, 1):
        vid, ethertype, dport = rng.choice((0, 7)), rng.choice((0x88F7, 0x1234)), rng.choice((53, 319))
        flows.append(("eth", port, eth_key(PORT_ETH0 + port, vid, ethertype), dict(vid=vid, ethertype=ethertype, udp=False)))
        flows.append(("eth", port, udp_key(PORT_ETH0 + port, vid, dport), dict(vid=vid, udp=True, dport=dport)))
        await routes.default(PORT_ETH0 + port, traffic.action("eth", dest=1 << (PORT_ETH0 + 3)))
    for bus in range(4):
        ident = rng.choice((0x123, 0x3A5))
        flows.append(("can", bus, can_key(bus, 0, 0, ident), dict(ide=0, ident=ident)))
        await routes.default(bus, traffic.action("pdu", dest=1 << 15))
    for kind, _, key, _ in flows:
        dest = (1 << (PORT_ETH0 + 2)) if kind == "eth" else (1 << (8 + rng.randrange(4)))
        await routes.exact(key, traffic.action("eth" if kind == "eth" else "pdu", dest=dest))

    # frames of every flow, spread over the time the moves take
    for _ in range(40):
        for kind, source, key, fields in flows:
            if kind == "eth":
                frame = traffic.eth_frame(size=rng.randrange(60, 160), tags=1 if fields["vid"] else 0,
                                          vid=fields["vid"] or None, ethertype=fields.get("ethertype"),
                                          udp=fields["udp"], dport=fields.get("dport"))
                env.send_eth(source, frame, gap=rng.randrange(20, 120))
            else:
                env.send_can(source, traffic.can_frame(ide=0, ident=fields["ident"]), gap=rng.randrange(100, 400))

    moves = 0
    while not env.eth_rx.idle() or not env.can_rx.idle():
        kind, _, key, _ = rng.choice(flows)
        current = routes.placer.slot_of(key)
        targets = [slot for slot in candidate_slots(key) if slot != current and slot not in routes.placer.owner]
        if targets:
            target = rng.choice(targets)
            await routes.move(key, current, target)
            del routes.placer.owner[current]
            routes.placer.owner[target] = key
            moves += 1
        await ClockCycles(dut.clk, rng.randrange(0, 30))
    env.cover("moves under traffic", moves)
    errors = []
    if moves < 10:
        errors.append("only %d moves while traffic flowed" % moves)
    await env.drain()
    errors += await env.check_traffic()
    env.finish(errors)
