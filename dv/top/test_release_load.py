import re

import cocotb
from cvy_env import NUM_ETH
from cvy_scenarios import LoadBench, measure, release_figures
from cvy_tables import NUM_CAN, PORT_ETH0
from cvy_traffic import ETHERTYPES, can_bus_ns, wire_ns

LOAD_NS = 16000
# share of each port's wire time taken by 64-byte frames, the rest by tunnel frames
PLAIN_SHARE = 0.4
# the wording of the release check for a copy enqueued after its allowance
OVER_BOUND = re.compile(r"enqueued \d+ cycles late, ")


async def install_routes(bench, secured):
    """Every route delayed, with its class drawn from all eight."""
    rng = bench.rng
    pdu_actions = {}
    for port in range(NUM_ETH):
        for ethertype in ETHERTYPES:
            await bench.eth_route(port, ethertype, bench.action(1 << PORT_ETH0 + (port + 1) % NUM_ETH,
                                                                rng.randrange(8)))
        actions = {}
        for bus in range(NUM_CAN):
            dest = 1 << bus
            if bus % 4 == port:
                dest |= 1 << PORT_ETH0 + (port + 2) % NUM_ETH
            actions[bus] = bench.action(dest, rng.randrange(8), secured=secured and bus % 2 == 0)
            await bench.bus_route(port, bus, actions[bus], port * NUM_CAN + bus)
        pdu_actions[port] = actions
    for bus in range(NUM_CAN):
        dest = 1 << (bus + 7) % NUM_CAN
        if bus % 3 == 0:
            dest |= 1 << PORT_ETH0 + bus % NUM_ETH
        await bench.routes.default(bus, bench.action(dest, rng.randrange(8)))
    return pdu_actions


def port_frames(bench, port, actions, load_ns):
    """64-byte frames and tunnel frames of up to 32 PDUs, mixed at random."""
    rng = bench.rng
    frames = []
    plain_ns = tunnel_ns = 0.0
    while plain_ns + tunnel_ns < load_ns:
        if plain_ns < PLAIN_SHARE * (plain_ns + tunnel_ns + 1):
            frame = bench.plain_frame(rng.choice(ETHERTYPES))
            plain_ns += wire_ns(len(frame))
        else:
            count = rng.randrange(8, 33)
            pdus = [bench.pdu(rng.randrange(NUM_CAN), rng.choice((0, 4, 8)) if not bench.security
                              else 24, actions) for _ in range(count)]
            frame = bench.tunnel(pdus)
            tunnel_ns += wire_ns(len(frame))
        frames.append(frame)
    return frames


def can_frames(bench, budget_ns):
    """Frames that keep a bus busy for about budget_ns at 8 Mb/s."""
    frames = []
    busy_ns = 0
    while busy_ns < budget_ns:
        frame = bench.traffic.can_frame(ide=0, ident=bench.rng.choice((0x123, 0x3A5)), fdf=1,
                                        dlc=bench.rng.choice((8, 9, 10, 11)))
        frames.append(frame)
        busy_ns += can_bus_ns(frame.length)
    return frames


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_release_load(dut):
    bench = LoadBench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    secured = bench.mac
    if secured:
        await bench.secure()
    else:
        env.log.info("no MAC unit in the top: plain routes only")
    delays = [500] + sorted(rng.randrange(500, 8001) for _ in range(7))
    await bench.set_delays(delays)
    pdu_actions = await install_routes(bench, secured)

    sent = [bench.line_rate(port, port_frames(bench, port, pdu_actions[port], LOAD_NS)) for port in range(NUM_ETH)]
    buses = []
    for bus in range(NUM_CAN):
        offset = rng.uniform(0, 4000)
        buses.append(cocotb.start_soon(bench.can_bus(bus, can_frames(bench, LOAD_NS - offset), offset)))
    for task in buses:
        await task
    await env.wait_sources(limit_ns=LOAD_NS * 3)
    await env.drain(limit_ns=60000)
    errors = await env.check_traffic()
    env.log.info("offered per port: %s Gb/s", ", ".join("%.3f" % bench.offered_gbps(port_sent)
                                                       for port_sent in sent))

    copies, release_errors = bench.watch.release_check()
    over_bound = [error for error in release_errors if OVER_BOUND.search(error)]
    errors += bench.watch.errors + [error for error in release_errors if not OVER_BOUND.search(error)]
    if len(over_bound) != sum(1 for copy in copies if not copy.beyond and copy.error > copy.allowed):
        errors.append("test construction: the release errors over the bound do not match the late copies")
    egresses = len({copy.egress for copy in copies})
    measure(env, "release_error_load", "%s egresses=%d" % (release_figures(copies), egresses), limit="1+others")
    checked = [copy for copy in copies if not copy.beyond]
    worst = max(checked, key=lambda copy: copy.error - copy.allowed, default=None)
    if worst is not None:
        env.log.info("worst release against its bound: egress %d, source %d, delay %d ns, due in cycle %d, "
                     "enqueued %d cycles after it, %d allowed with %d others due together", worst.egress,
                     worst.outcome.source, worst.outcome.delay, worst.due, worst.error, worst.allowed,
                     worst.others)
    dues = sorted({copy.due for copy in copies})
    crowded = max((sum(1 for later in dues[index:index + 400] if later < due + 400)
                   for index, due in enumerate(dues)), default=0)
    env.log.info("distinct due cycles: %d, at most %d within 400 cycles", len(dues), crowded)
    classes = {}
    for outcome in bench.watch.outcomes:
        if outcome.delayed:
            classes[outcome.delay] = classes.get(outcome.delay, 0) + 1
    env.log.info("delayed outcomes per delay: %s", sorted(classes.items()))
    env.log.info("delayed copies checked: %d, commits seen: %d, enqueues seen: %d", len(copies),
                 bench.watch.commits, bench.watch.enqueues)
    if len(classes) < len(set(delays)):
        errors.append("only %d of %d delays were exercised" % (len(classes), len(set(delays))))

    # the release bound fails apart from every other check, and only when
    # they pass, so that its message tells it from them
    for error in over_bound:
        env.log.error(error)
    env.finish(errors)
    if over_bound:
        raise AssertionError("release bound: %d errors, first: %s" % (len(over_bound), over_bound[0]))
