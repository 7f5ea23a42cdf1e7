import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, time_after
from cvy_scenarios import LoadBench, measure, release_figures, summary
from cvy_tables import NUM_CAN, PORT_ETH0
from cvy_traffic import ETHERTYPES, LineRate

WINDOW_BUS = 3
# most PDUs in one tunnel frame
FULL = 32


def release_report(bench, name, steps=(), arrival_latency=0):
    copies, errors = bench.watch.release_check(steps, arrival_latency)
    measure(bench.env, name, release_figures(copies), limit="1+others")
    causes = {}
    for copy in copies:
        causes[copy.cause] = causes.get(copy.cause, 0) + 1
    bench.env.log.info("%s: copies by cause %s", name, sorted(causes.items()))
    bench.watch.outcomes = []
    return copies, errors + bench.watch.errors


def cycle_time(env, cycles):
    """time_ns of the edge that many cycles from now."""
    ns, frac, _ = env.time_now()
    return time_after(ns, frac, cycles)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_window_against_decision(dut):
    """A class-1 PDU decided at once and a class-0 PDU ending 50 ns later
    but decided last in its frame, both due at one bus."""
    bench = LoadBench(dut, pack_mask=0)
    env, rng = bench.env, bench.rng
    await bench.start()
    secured = bench.mac
    if secured:
        await bench.secure()
    await bench.set_delays([500, 600, 1000, 2000, 4000, 8000, 16000, 20000])
    late_port, quick_port = 0, 1
    late_actions = {}
    for bus in range(NUM_CAN):
        late_actions[bus] = bench.action(1 << bus, 0 if bus == WINDOW_BUS else None, secured=secured)
        await bench.bus_route(late_port, bus, late_actions[bus], bus)
    await bench.bus_route(quick_port, WINDOW_BUS, bench.action(1 << WINDOW_BUS, 1), NUM_CAN)
    errors = []
    decided = []
    for offset_ns in (50, 50, 0, 17, 33, 67, 83, 100, 50):
        others = [bus for bus in range(NUM_CAN) if bus != WINDOW_BUS]
        length = 24 if secured else 8
        pdus = [bench.pdu(rng.choice(others), length, late_actions) for _ in range(FULL - 1)]
        pdus.append(bench.pdu(WINDOW_BUS, length, late_actions))
        late = bench.tunnel(pdus)
        quick = bench.tunnel([bench.pdu(WINDOW_BUS, 8)])
        await ClockCycles(dut.clk, 5)
        late_beats = (len(late) + 7) // 8
        quick_beats = (len(quick) + 7) // 8
        quick_end = 400 + 3 * late_beats
        late_end = quick_end + round(offset_ns * 0.6)
        quick_first = quick_end - 3 * (quick_beats - 1)
        late_first = late_end - 3 * (late_beats - 1)
        late_outcomes = env.send_eth(late_port, late, at=cycle_time(env, late_first))
        quick_outcome = env.send_eth(quick_port, quick, at=cycle_time(env, quick_first))[0]
        await env.drain(limit_ns=20000)
        errors += await env.check_traffic()
        target = late_outcomes[-1]
        if quick_outcome.end_cycle is None or target.end_cycle is None:
            errors.append("test construction: the frames of the window case were not taken")
            continue
        latency = bench.watch.decision_latency([target, quick_outcome])
        if len(latency) == 2:
            decided.append(latency[0])
            env.log.info("window case %d ns: PDU of class 0 ends %d ns after the class-1 PDU, decided %d "
                         "cycles after its end (the class-1 PDU after %d)", offset_ns,
                         target.end - quick_outcome.end, latency[0], latency[1])
        env.cover("window case")
    copies, release_errors = release_report(bench, "release_error_window")
    errors += release_errors
    window = [copy for copy in copies if copy.egress == WINDOW_BUS]
    if len(window) != 18:
        errors.append("%d delayed copies at bus %d checked, 18 expected" % (len(window), WINDOW_BUS))
    measure(env, "decision_latency_window_case", summary(decided))
    env.finish(errors)


async def burst(bench, actions, spread):
    """A tunnel frame of 32 PDUs from every port, all four ending in the
    same cycle. Without spread each port sends two PDUs to every bus."""
    env, rng = bench.env, bench.rng
    frames = []
    for port in range(NUM_ETH):
        buses = [bus for bus in range(NUM_CAN) for _ in range(2)]
        if spread:
            rng.shuffle(buses)
        frames.append(bench.tunnel([bench.pdu(bus, 8, actions[port]) for bus in buses]))
    await ClockCycles(env.dut.clk, 5)
    start = cycle_time(env, 300)
    outcomes = [env.send_eth(port, frame, at=start) for port, frame in enumerate(frames)]
    await env.drain(limit_ns=40000)
    errors = await env.check_traffic()
    ends = {port_outcomes[0].end_cycle for port_outcomes in outcomes}
    if len(ends) != 1:
        errors.append("test construction: the four frames ended in cycles %s" % sorted(ends))
    return errors


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_burst_release(dut):
    bench = LoadBench(dut, pack_mask=0xF)
    env, rng = bench.env, bench.rng
    await bench.start()
    errors = []

    # 8 PDUs due together at each bus
    actions = {}
    for port in range(NUM_ETH):
        actions[port] = {}
        for bus in range(NUM_CAN):
            actions[port][bus] = bench.action(1 << bus, 0)
            await bench.bus_route(port, bus, actions[port][bus], port * NUM_CAN + bus)
    for _ in range(2):
        errors += await burst(bench, actions, spread=False)
    copies, release_errors = release_report(bench, "release_error_burst_8_per_bus")
    errors += release_errors
    if len(copies) != 2 * NUM_ETH * FULL:
        errors.append("%d copies checked in the bursts, %d expected" % (len(copies), 2 * NUM_ETH * FULL))
    if any(copy.others != 7 for copy in copies):
        errors.append("test construction: PDUs due together per bus %s, 7 others expected"
                      % sorted({copy.others for copy in copies}))

    # the same burst over all 20 egresses and every class
    await bench.set_delays([500] + sorted(rng.randrange(500, 3000) for _ in range(7)))
    egresses = list(range(PORT_ETH0 + NUM_ETH))
    for port in range(NUM_ETH):
        for bus in range(NUM_CAN):
            egress = egresses[(port * NUM_CAN + bus) % len(egresses)]
            actions[port][bus] = bench.action(1 << egress, rng.randrange(8))
            await bench.bus_route(port, bus, actions[port][bus], port * NUM_CAN + bus)
    for _ in range(3):
        errors += await burst(bench, actions, spread=True)
    copies, release_errors = release_report(bench, "release_error_burst_spread")
    errors += release_errors
    reached = {copy.egress for copy in copies}
    if len(reached) != len(egresses):
        errors.append("the spread bursts reached %d of %d egresses" % (len(reached), len(egresses)))
    env.finish(errors)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_steps_under_traffic(dut):
    """A forward and a backward step while every port sends frames on long
    delays, so that many are held at each step."""
    bench = LoadBench(dut, pack_mask=0xF)
    env, rng = bench.env, bench.rng
    await bench.start()
    await bench.set_delays([500, 1000, 2000, 3000, 4000, 5000, 6000, 8000])
    # frames of the first EtherType go at once and give the latency of a release on arrival
    for port in range(NUM_ETH):
        for ethertype in ETHERTYPES:
            await bench.eth_route(port, ethertype, bench.action(1 << PORT_ETH0 + (port + 1) % NUM_ETH,
                                                                None if ethertype == ETHERTYPES[0]
                                                                else rng.randrange(3, 8)))
        await bench.routes.default(20 + port, bench.action(3 << 4 * port, rng.randrange(3, 8)))
    for bus in range(NUM_CAN):
        await bench.routes.default(bus, bench.action(1 << (bus + 5) % NUM_CAN | 1 << PORT_ETH0 + bus % NUM_ETH,
                                                     rng.randrange(3, 8)))

    load_ns = 26000
    for port in range(NUM_ETH):
        pacer = LineRate(3)
        sent_ns = 0
        while sent_ns < load_ns:
            if rng.random() < 0.8:
                frame = bench.plain_frame(rng.choice(ETHERTYPES), size=rng.randrange(64, 300))
            else:
                frame = bench.tunnel([bench.pdu(rng.randrange(NUM_CAN), 8) for _ in range(rng.randrange(1, 6))])
            env.send_eth(port, frame, gap=pacer.gap(frame))
            sent_ns = pacer.sent_ns
    for bus in range(NUM_CAN):
        for _ in range(12):
            env.send_can(bus, bench.traffic.can_frame(fdf=0, dlc=8), gap=rng.randrange(600, 1400))

    await ClockCycles(dut.clk, 6000)
    ns, _, _ = env.time_now()
    await env.pulse_time_step(ns + 1000000)
    env.cover("forward step under traffic")
    await ClockCycles(dut.clk, 6000)
    ns, _, _ = env.time_now()
    await env.pulse_time_step(ns - 150000)
    env.cover("backward step under traffic")
    await env.wait_sources(limit_ns=100000)
    await env.drain(limit_ns=40000)
    arrival = bench.watch.immediate_latency()
    env.log.info("commit to enqueue of a frame released at once: %d cycles", arrival)
    bench.watch.mark_steps(env.step_cycles, arrival)
    errors = await env.check_traffic()
    copies, release_errors = release_report(bench, "release_error_steps", env.step_cycles, arrival)
    errors += release_errors
    for cause in ("held at a step", "due"):
        chosen = [copy for copy in copies if copy.cause == cause]
        measure(env, "release_error_steps_%s" % cause.replace(" ", "_"), release_figures(chosen))
        if not chosen:
            errors.append("test construction: no delayed copy %s" % cause)
    held = {}
    for copy in copies:
        if copy.cause == "held at a step":
            held[(copy.due, copy.group)] = held.get((copy.due, copy.group), 0) + 1
    env.log.info("copies held at the steps per step cycle and source group: %s", sorted(held.items()))
    env.finish(errors)
