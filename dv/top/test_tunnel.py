import cocotb
from cocotb.triggers import ClockCycles, Timer

from cvy_env import NUM_ETH, CvyEnv, sim_ns
from cvy_frames import DLC_LENGTHS, TUN_MAX_PDUS, build_tunnel_payload
from cvy_model import (REG_TUN_CTRL, REG_TUN_FLUSH, RSN_NONE, TBL_TGT_EXACT, TBL_TGT_TERN,
                       TUN_CTRL_ETYPE_EN, TUN_CTRL_UDP_EN)
from cvy_routes import Routes, configure_tunnels, random_template
from cvy_tables import NUM_CAN, PORT_ETH0
from cvy_traffic import Traffic

DECAP = TUN_CTRL_ETYPE_EN | TUN_CTRL_UDP_EN
FORMAT_FAULTS = ("count 0", "count above 32", "length", "bus", "truncated header", "truncated data",
                 "checksum")
CAN_QUEUE_DEPTH = 32
BURST_SEED = 1


def loop_bus(port):
    return port * 4 + 1


async def wait_bus_sent(env, bus, count, limit_ns=20000):
    """Waits until bus has sent count frames since the last check; False
    after limit_ns, and a frame never sent is then reported by the check."""
    start = sim_ns()
    while len(env.can_tx.frames[bus]) < count:
        if sim_ns() - start >= limit_ns:
            return False
        await ClockCycles(env.dut.clk, 20)
    return True


async def send_paced(env, port, frames, gap=40):
    """Sends each frame of port once every PDU before it has left the
    port's loop-back bus, and returns the outcomes. One frame can fill a bus
    queue, because its PDUs are committed together at the frame's end."""
    bus = loop_bus(port)
    expected = len(env.can_tx.frames[bus])
    outcomes = []
    paced = True
    for frame in frames:
        if paced:
            paced = await wait_bus_sent(env, bus, expected)
        frame_outcomes = env.send_eth(port, frame, gap=gap)
        expected += sum(1 for outcome in frame_outcomes if outcome.reason == RSN_NONE)
        outcomes.append(frame_outcomes)
    return outcomes


def faulty_tunnel_frame(traffic, udp, etype, udp_port, fault):
    """A tunnel frame with one format fault; the model decides the outcome
    from the bytes alone."""
    rng = traffic.rng
    while True:
        pdus, payload = traffic.tunnel_payload(count=rng.randrange(4, 12), max_bytes=700)
        offsets = []
        position = 1
        for pdu in pdus:
            offsets.append(position)
            position += pdu.size
        # a truncated frame must reach 60 bytes without pad
        if offsets[-1] >= 50 and (pdus[-1].data or fault != "truncated data"):
            break
    payload = bytearray(payload)
    victim = rng.randrange(len(pdus))
    tags = rng.choice((0, 1, 2))
    if fault == "count 0":
        payload[0] = 0
    elif fault == "count above 32":
        payload[0] = rng.randrange(33, 256)
    elif fault == "length":
        fdf = payload[offsets[victim] + 5] & 1
        invalid = [n for n in range(9, 70) if n not in DLC_LENGTHS] if fdf else list(range(9, 16))
        payload[offsets[victim] + 6] = rng.choice(invalid)
    elif fault == "bus":
        payload[offsets[victim]] = rng.randrange(16, 256)
    elif fault.startswith("truncated"):
        # cut inside the last PDU, with no pad behind it
        if fault == "truncated header":
            cut = offsets[-1] + rng.randrange(1, 11)
        else:
            cut = offsets[-1] + 11 + rng.randrange(len(pdus[-1].data))
        return traffic.tunnel_frame(bytes(payload[:cut]), udp, etype, udp_port, tags=tags, pad=-1)
    return traffic.tunnel_frame(bytes(payload), udp, etype, udp_port, tags=tags,
                                bad_checksum=fault == "checksum", options=rng.choice((0, 1)))


async def tunnel_routes(env, routes, traffic, dest_mask):
    rng = env.rng
    for port in range(NUM_ETH):
        await routes.default(20 + port, traffic.action("pdu", dest=rng.getrandbits(20) & dest_mask or 1))
        await routes.default(PORT_ETH0 + port, traffic.action("eth"))
    keys = []
    for port in range(NUM_ETH):
        keys += traffic.tunnel_keys(port)
    for index in range(6):
        value, mask = traffic.ternary(rng.choice(keys), rng.choice((0x3C0000000, 0x3C00007F0, 0x1FFFFFFFF)))
        await routes.ternary(index, value, mask, traffic.action("pdu", dest=rng.getrandbits(20) & dest_mask))
    for key in rng.sample(keys, 20):
        await routes.exact(key, traffic.action("pdu", dest=rng.getrandbits(20) & dest_mask,
                                               secure=rng.random() < 0.1))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_tunnels(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    etype = rng.choice((0x88B5, 0x9000 + rng.getrandbits(8)))
    udp_port = rng.choice((49152, rng.randrange(1024, 65536)))
    templates = [random_template(rng, udp=port % 2 == 1) for port in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0xF, flush_ns=1500, decap=DECAP, etype=etype,
                            udp_port=udp_port)
    routes = Routes(env, traffic)
    await tunnel_routes(env, routes, traffic, dest_mask=(1 << 20) - 1)

    # tunnel frames in both encapsulations, some with a format fault
    loop_frames = []
    faults = 0
    for port in range(NUM_ETH):
        for index in range(16):
            udp = rng.random() < 0.5
            if index % 3 == 0:
                fault = FORMAT_FAULTS[faults % len(FORMAT_FAULTS)]
                faults += 1
                udp = udp or fault == "checksum"
                frame = faulty_tunnel_frame(traffic, udp, etype, udp_port, fault)
                env.cover("tunnel fault " + fault)
            elif rng.random() < 0.15:
                frame = traffic.eth_frame()
            else:
                _, payload = traffic.tunnel_payload(max_bytes=rng.choice((200, 700, 1400)))
                frame = traffic.tunnel_frame(payload, udp, etype, udp_port, tags=rng.choice((0, 1, 2)),
                                             options=rng.choice((0, 0, 1)) if udp else 0,
                                             pad=rng.choice((0, 0, 7, 30)))
                env.cover("tunnel frame %s" % ("UDP" if udp else "EtherType"))
            for outcome in env.send_eth(port, frame, gap=rng.randrange(20, 200)):
                if outcome.note:
                    env.cover("format failure " + outcome.note)
    await env.drain()
    # a tunnel frame can hold 32 PDUs for one egress, so queues may overflow
    errors = await env.check_traffic(allow_tx_drops=True)
    env.cover("transmit drops of tunnel PDUs", sum(env.tx_missing))
    loop_frames += [frame for port_frames in env.last_tunnel_frames for frame in port_frames]

    # packing: a burst within the flush window closes frames only at the limits
    await env.write(REG_TUN_FLUSH, 1000000)
    await env.write(REG_TUN_CTRL, 0xF | DECAP)
    for bus in range(NUM_CAN):
        await routes.default(bus, traffic.action("pdu", dest=1 << (PORT_ETH0 + bus % NUM_ETH)))
    for bus in range(NUM_CAN):
        for _ in range(10):
            if bus % NUM_ETH == 2:
                frame = traffic.can_frame(fdf=0, dlc=rng.randrange(4))
            else:
                frame = traffic.can_frame(fdf=1, dlc=rng.choice((8, 12, 13, 14, 15, 15)))
            env.send_can(bus, frame, gap=rng.randrange(0, 20))
    await env.wait_sources()
    await ClockCycles(dut.clk, 1500)
    await env.pulse_time_step()
    await env.drain()
    errors += await env.check_traffic(eager=True)
    loop_frames += [frame for port_frames in env.last_tunnel_frames for frame in port_frames]
    env.cover("packed frames in the burst", len(env.last_tunnel_frames[0]))

    # flush timeout: the first PDU opens the frame, later ones join it
    flush = 3000
    await env.write(REG_TUN_FLUSH, flush)
    for port in range(NUM_ETH):
        await routes.default(port, traffic.action("pdu", dest=1 << (PORT_ETH0 + port)))
    first = [traffic.can_frame(dlc=4) for _ in range(NUM_ETH)]
    second = [traffic.can_frame(dlc=5) for _ in range(NUM_ETH)]
    for port in range(NUM_ETH):
        env.send_can(port, first[port])
    await Timer(1000, "ns")
    for port in range(NUM_ETH):
        env.send_can(port, second[port])
    await Timer(flush + 3000, "ns")
    for port in range(NUM_ETH):
        times = env.monitors[port].times
        start = first[port].start_ns
        if len(times) != 1:
            errors.append("eth%d: %d tunnel frames for two PDUs 1 us apart with a %d ns flush"
                          % (port, len(times), flush))
        elif not flush <= times[0] - start <= flush + 2500:
            errors.append("eth%d: tunnel frame sent %.0f ns after its first PDU, flush %d ns"
                          % (port, times[0] - start, flush))
    await env.drain()
    errors += await env.check_traffic()
    loop_frames += [frame for port_frames in env.last_tunnel_frames for frame in port_frames]

    # a time step closes the open frames at once
    await env.write(REG_TUN_FLUSH, 1000000)
    for port in range(NUM_ETH):
        for _ in range(3):
            env.send_can(port, traffic.can_frame(dlc=rng.randrange(9)))
    await env.wait_sources()
    await Timer(3000, "ns")
    held = [len(monitor.frames) for monitor in env.monitors]
    if any(held):
        errors.append("tunnel frames sent before the flush time or a time step: %s" % held)
    await env.pulse_time_step()
    step_time = sim_ns()
    await env.drain()
    for port, monitor in enumerate(env.monitors):
        if len(monitor.frames) != 1 or monitor.times[0] - step_time > 2500:
            errors.append("eth%d: %d frames after a time step (3 PDUs)" % (port, len(monitor.frames)))
    errors += await env.check_traffic()
    loop_frames += [frame for port_frames in env.last_tunnel_frames for frame in port_frames]

    # loop-back: every frame the block packed is accepted by its own ingress
    for index in routes.tern_indexes:
        await env.invalidate(TBL_TGT_TERN, index)
    for key in list(routes.exact_keys):
        await env.invalidate(TBL_TGT_EXACT, routes.placer.remove(key))
    for port in range(NUM_ETH):
        await routes.default(20 + port, traffic.action("pdu", dest=1 << loop_bus(port)))
    accepted_before = env.model.accept_cnt
    pdu_count = 0
    senders = [cocotb.start_soon(send_paced(env, port, loop_frames[port::NUM_ETH]))
               for port in range(NUM_ETH)]
    for port, sender in enumerate(senders):
        frames = loop_frames[port::NUM_ETH]
        for frame, outcomes in zip(frames, await sender):
            pdu_count += len(outcomes)
            bad = [outcome for outcome in outcomes if outcome.reason != RSN_NONE]
            if bad or not outcomes:
                errors.append("packed frame not accepted by the model's ingress: %s (%s)"
                              % (frame[:48].hex(), bad[0].note if bad else "no PDU"))
    env.cover("loop-back frames", len(loop_frames))
    env.cover("loop-back PDUs", pdu_count)
    await env.drain()
    errors += await env.check_traffic()
    if env.model.accept_cnt - accepted_before != pdu_count:
        errors.append("loop-back: %d of %d PDUs accepted by the model"
                      % (env.model.accept_cnt - accepted_before, pdu_count))
    env.finish(errors)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_packing_off(dut):
    """Every PDU leaves in a frame of its own when packing is off, in both
    encapsulations, with and without the template tag."""
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng, udp=port % 2 == 1, vlan=port // 2 == 1) for port in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=rng.randrange(500, 5000))
    routes = Routes(env, traffic)
    for bus in range(NUM_CAN):
        await routes.default(bus, traffic.action("pdu", dest=rng.getrandbits(4) << PORT_ETH0 | 1 << bus))
    for bus in range(NUM_CAN):
        for _ in range(6):
            env.send_can(bus, traffic.can_frame(), gap=rng.randrange(600, 1400))
    await env.drain()
    env.finish(await env.check_traffic())


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_frames_to_one_bus(dut):
    """Tunnel frames of 32 PDUs on every port, each port's PDUs routed to one
    CAN bus as in the loop-back of test_tunnels. Back to back, a PDU that
    finds its bus queue full is a counted transmit drop. Paced to one queue's
    worth per bus, every PDU is sent."""
    env = CvyEnv(dut, seed=BURST_SEED)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    etype = 0x88B5
    templates = [random_template(rng, udp=False) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0xF, flush_ns=1500, decap=TUN_CTRL_ETYPE_EN,
                            etype=etype)
    routes = Routes(env, traffic)
    for port in range(NUM_ETH):
        await routes.default(20 + port, traffic.action("pdu", dest=1 << loop_bus(port)))

    def full_frame():
        pdus = [traffic.pdu(fdf=0) for _ in range(TUN_MAX_PDUS)]
        return traffic.tunnel_frame(build_tunnel_payload(pdus), False, etype, 0,
                                    tags=rng.choice((0, 1, 2)))

    # back to back
    frames_per_port = 6
    errors = []
    for _ in range(frames_per_port):
        for port in range(NUM_ETH):
            outcomes = env.send_eth(port, full_frame(), gap=40)
            if len(outcomes) != TUN_MAX_PDUS or any(outcome.reason != RSN_NONE for outcome in outcomes):
                errors.append("eth%d: full tunnel frame not accepted by the model" % port)
    await env.drain()
    errors += await env.check_traffic(allow_tx_drops=True)
    total = frames_per_port * TUN_MAX_PDUS
    for port in range(NUM_ETH):
        bus = loop_bus(port)
        drops = env.model.txdrop_cnt[bus]
        env.cover("transmit drops at a full bus queue", drops)
        if drops > total - CAN_QUEUE_DEPTH:
            errors.append("can%d: %d of %d PDUs dropped, but the first %d found room in the queue"
                          % (bus, drops, total, CAN_QUEUE_DEPTH))

    # paced
    frames = [[full_frame() for _ in range(frames_per_port)] for _ in range(NUM_ETH)]
    senders = [cocotb.start_soon(send_paced(env, port, frames[port])) for port in range(NUM_ETH)]
    for sender in senders:
        await sender
    await env.drain()
    errors += await env.check_traffic()
    env.finish(errors)
