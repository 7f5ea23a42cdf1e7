import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH
from cvy_model import (REG_FREE_CELLS, RSN_BUF_FULL, RSN_EGR_FULL, RSN_ROQ_FULL, drop_cnt_reg,
                       txdrop_cnt_reg)
from cvy_scenarios import LoadBench, measure, summary
from cvy_tables import NUM_CAN, NUM_PORT, PORT_ETH0
from cvy_traffic import ETHERTYPES, can_bus_ns, wire_ns

CAN_LIMIT = 160
TUNNEL_LIMIT = 192
NUM_CELLS = 4096
LONGEST = 7
# CAN FD data lengths with room for 4 freshness bytes and a 16-byte MAC
SECURED_LENGTHS = (24, 32, 48, 64)


async def capacity_drops(env):
    """Drop and transmit-drop counters that only a lack of capacity moves."""
    errors = []
    for reason in (RSN_BUF_FULL, RSN_ROQ_FULL, RSN_EGR_FULL):
        value = await env.read(drop_cnt_reg(reason))
        if value:
            errors.append("DROP_CNT[%d] = %d under load" % (reason, value))
    for egress in range(NUM_PORT):
        value = await env.read(txdrop_cnt_reg(egress))
        if value:
            errors.append("TXDROP_CNT[%d] = %d under load" % (egress, value))
    return errors


def egress_gbps(monitor):
    """Rate of a transmit port from its first frame start to its last."""
    if len(monitor.starts) < 2:
        return 0.0
    wire = sum(wire_ns(len(frame)) for frame in monitor.frames[:-1])
    return 10 * wire / (monitor.starts[-1] - monitor.starts[0])


async def plain_routes(bench, delay_class=None):
    for port in range(NUM_ETH):
        await bench.routes.default(PORT_ETH0 + port, bench.action(1 << PORT_ETH0 + (port + 1) % NUM_ETH,
                                                                  delay_class))
    for bus in range(NUM_CAN):
        await bench.routes.default(bus, bench.action(1 << (bus + 1) % NUM_CAN, delay_class))


def can_load(bench, load_ns):
    """Every bus busy at 8 Mb/s from a random phase."""
    rng = bench.rng
    tasks = []
    for bus in range(NUM_CAN):
        frames = []
        busy_ns = rng.uniform(0, 8000)
        offset = busy_ns
        while busy_ns < load_ns:
            frame = bench.traffic.can_frame(fdf=1, dlc=rng.choice((8, 11, 13, 15)))
            frames.append(frame)
            busy_ns += can_bus_ns(frame.length)
        tasks.append(cocotb.start_soon(bench.can_bus(bus, frames, offset)))
    return tasks


async def plain_load(bench, load_ns, before_drain=None):
    env = bench.env
    sent = [bench.line_rate(port, [bench.plain_frame(bench.rng.choice(ETHERTYPES)) for _ in
                                   range(int(load_ns / wire_ns(64)))]) for port in range(NUM_ETH)]
    for task in can_load(bench, load_ns):
        await task
    await env.wait_sources(limit_ns=load_ns * 2)
    if before_drain is not None:
        await before_drain
    await env.drain(limit_ns=60000)
    return sent


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_throughput_plain(dut):
    """64-byte frames at 10 Gb/s on the four ports and 16 busy buses."""
    bench = LoadBench(dut, pack_mask=0)
    env = bench.env
    await bench.start()
    await plain_routes(bench)
    sent = await plain_load(bench, 15000)
    sent_rates = [egress_gbps(monitor) for monitor in env.monitors]
    errors = await env.check_traffic()
    errors += await capacity_drops(env)
    rates = [bench.offered_gbps(port_sent) for port_sent in sent]
    frames = sum(len(port_sent) for port_sent in sent)
    measure(env, "throughput_64", "offered_min=%.3f sent_min=%.3f frames=%d buses=%d capacity_drops=%d"
            % (min(rates), min(sent_rates), frames, NUM_CAN, len(errors)), limit="10 per port, no drop",
            unit="Gb/s")
    if min(rates) < 9.9:
        errors.append("test construction: a port offered only %.3f Gb/s" % min(rates))
    env.finish(errors)


async def secured_tunnel_routes(bench):
    actions = {}
    for port in range(NUM_ETH):
        actions[port] = {}
        for bus in range(NUM_CAN):
            actions[port][bus] = bench.action(1 << bus, secured=True)
            await bench.bus_route(port, bus, actions[port][bus], port * NUM_CAN + bus)
    return actions


def secured_tunnel_frames(bench, port, actions, load_ns):
    rng = bench.rng
    frames = []
    sent_ns = 0
    while sent_ns < load_ns:
        pdus = []
        size = 15
        while len(pdus) < 32:
            length = rng.choice(SECURED_LENGTHS)
            if size + 11 + length > 1500:
                break
            pdus.append(bench.pdu(rng.randrange(NUM_CAN), length, actions))
            size += 11 + length
        frames.append(bench.tunnel(pdus))
        sent_ns += wire_ns(len(frames[-1]))
    return frames


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_throughput_secured(dut):
    """Tunnel frames at 10 Gb/s on the four ports, every PDU with a 128-bit MAC."""
    bench = LoadBench(dut, pack_mask=0)
    env = bench.env
    await bench.start()
    if not bench.mac:
        env.finish(["MAC unit not in the top: secured throughput cannot be measured"])
    await bench.secure()
    actions = await secured_tunnel_routes(bench)
    sent = [bench.line_rate(port, secured_tunnel_frames(bench, port, actions[port], 10000))
            for port in range(NUM_ETH)]
    await env.wait_sources(limit_ns=40000)
    await env.drain(limit_ns=60000)
    errors = await env.check_traffic()
    errors += await capacity_drops(env)
    rates = [bench.offered_gbps(port_sent) for port_sent in sent]
    pdus = sum(len(outcomes) for port_sent in sent for _, outcomes in port_sent)
    accepted = sum(outcome.accepted for port_sent in sent for _, outcomes in port_sent for outcome in outcomes)
    measure(env, "throughput_secured_tunnel", "offered_min=%.3f pdus=%d accepted=%d capacity_drops=%d"
            % (min(rates), pdus, accepted, len(errors)), limit="10 per port, no drop", unit="Gb/s")
    if accepted != pdus:
        errors.append("%d of %d secured PDUs accepted by the model" % (accepted, pdus))
    env.finish(errors)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_decision_latency_can(dut):
    """64-byte secured CAN PDUs on all 16 buses at independent phases, then
    one on every bus at once."""
    bench = LoadBench(dut, pack_mask=0)
    env, rng = bench.env, bench.rng
    await bench.start()
    secured = bench.mac
    if secured:
        await bench.secure()
    actions = {}
    for bus in range(NUM_CAN):
        actions[bus] = bench.action(1 << (bus + 1) % NUM_CAN, secured=secured)
        await bench.routes.default(bus, actions[bus])

    def frame(bus):
        can = bench.traffic.can_frame(fdf=1, dlc=15)
        if secured:
            can.data = bench.security.data(actions[bus], can.data[:44])
        return can

    tasks = [cocotb.start_soon(bench.can_bus(bus, [frame(bus) for _ in range(2)], rng.uniform(0, 30000)))
             for bus in range(NUM_CAN)]
    outcomes = []
    for task in tasks:
        outcomes += await task
    await env.wait_sources(limit_ns=200000)
    await env.drain(limit_ns=20000)
    errors = await env.check_traffic()
    latencies = bench.watch.decision_latency(outcomes)
    name = "decision_latency_can64" if secured else "decision_latency_can64_unsecured"
    measure(env, name, summary(latencies), limit=CAN_LIMIT)
    if max(latencies, default=CAN_LIMIT + 1) > CAN_LIMIT:
        errors.append("a 64-byte CAN PDU was decided %s cycles after its last beat, at most %d allowed"
                      % (max(latencies, default="never"), CAN_LIMIT))

    # the driver would still wait out the bus time after the last frame of each bus
    env.can_rx.hold_until = [0] * NUM_CAN
    aligned = [env.send_can(bus, frame(bus)) for bus in range(NUM_CAN)]
    await env.wait_sources()
    await env.drain(limit_ns=20000)
    errors += await env.check_traffic()
    ends = [outcome.end_cycle for outcome in aligned]
    latencies = bench.watch.decision_latency(aligned)
    measure(env, name + "_aligned", "%s last_beats_within=%d" % (summary(latencies), max(ends) - min(ends)),
            limit="none (16 buses aligned)")
    errors += bench.watch.errors
    if not secured:
        errors.append("MAC unit not in the top: the latency of secured CAN PDUs was not measured")
    env.finish(errors)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_decision_latency_tunnel(dut):
    """Tunnel frames of secured PDUs at 10 Gb/s on the four ports; the
    last PDU of each frame decided after its last beat."""
    bench = LoadBench(dut, pack_mask=0)
    env = bench.env
    await bench.start()
    secured = bench.mac
    if secured:
        await bench.secure()
        actions = await secured_tunnel_routes(bench)
    else:
        actions = {}
        for port in range(NUM_ETH):
            actions[port] = {}
            for bus in range(NUM_CAN):
                actions[port][bus] = bench.action(1 << bus)
                await bench.bus_route(port, bus, actions[port][bus], port * NUM_CAN + bus)
    sent = [bench.line_rate(port, secured_tunnel_frames(bench, port, actions[port], 8000))
            for port in range(NUM_ETH)]
    await env.wait_sources(limit_ns=40000)
    await env.drain(limit_ns=60000)
    errors = await env.check_traffic()
    latencies = []
    for port_sent in sent:
        for _, outcomes in port_sent:
            frame_latency = bench.watch.decision_latency(outcomes)
            if len(frame_latency) == len(outcomes):
                latencies.append(max(frame_latency))
    name = "decision_latency_tunnel" if secured else "decision_latency_tunnel_unsecured"
    measure(env, name, summary(latencies), limit=TUNNEL_LIMIT)
    if max(latencies, default=TUNNEL_LIMIT + 1) > TUNNEL_LIMIT:
        errors.append("a tunnel frame's last PDU was decided %s cycles after its last beat, at most %d allowed"
                      % (max(latencies, default="never"), TUNNEL_LIMIT))
    errors += bench.watch.errors
    if not secured:
        errors.append("MAC unit not in the top: the latency of secured tunnel PDUs was not measured")
    env.finish(errors)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_buffer_occupancy(dut):
    """The throughput load, then tunnel frames of 27-byte PDUs at 10 Gb/s,
    each with every route on the longest delay class for longer than the
    delay."""
    bench = LoadBench(dut, pack_mask=0)
    env, rng = bench.env, bench.rng
    await bench.start()
    await bench.set_delays([500, 1000, 2000, 4000, 8000, 16000, 20000, 20000])
    await plain_routes(bench, delay_class=LONGEST)
    actions = {}
    for port in range(NUM_ETH):
        actions[port] = {}
        for bus in range(NUM_CAN):
            actions[port][bus] = bench.action(1 << bus, LONGEST)
            await bench.bus_route(port, bus, actions[port][bus], port * NUM_CAN + bus)
    load_ns = 24000
    errors = []

    async def lowest_free(until_ns, lowest):
        while env.time_now()[0] < until_ns:
            lowest[0] = min(lowest[0], await env.read(REG_FREE_CELLS))
            await ClockCycles(dut.clk, 20)

    for name in ("free_cells_min_64", "free_cells_min_pdu27"):
        lowest = [NUM_CELLS]
        watcher = cocotb.start_soon(lowest_free(env.time_now()[0] + load_ns + 21000, lowest))
        if name.endswith("64"):
            sent = await plain_load(bench, load_ns, watcher)
        else:
            sent = []
            for port in range(NUM_ETH):
                frames = []
                while sum(wire_ns(len(frame)) for frame in frames) < load_ns:
                    frames.append(bench.tunnel([bench.pdu(rng.randrange(NUM_CAN), 16, actions[port])
                                                for _ in range(32)]))
                sent.append(bench.line_rate(port, frames))
            await env.wait_sources(limit_ns=load_ns * 2)
            await watcher
            await env.drain(limit_ns=60000)
        errors += await env.check_traffic()
        errors += await capacity_drops(env)
        stored = sum(len(outcomes) for port_sent in sent for _, outcomes in port_sent)
        rate = min(bench.offered_gbps(port_sent) for port_sent in sent)
        measure(env, name, "%d of %d at %.2f Gb/s per port, %d frames or PDUs held 20000 ns"
                % (lowest[0], NUM_CELLS, rate, stored), limit="above 0, no drop", unit="cells")
        if lowest[0] == NUM_CELLS:
            errors.append("%s: FREE_CELLS never fell below %d, the frames were not held" % (name, NUM_CELLS))
    env.finish(errors)
