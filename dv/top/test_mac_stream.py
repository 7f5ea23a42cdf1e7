import cocotb

from cvy_env import CLOCK_PS
from cvy_model import RSN_FRESHNESS, RSN_MAC, RSN_NONE
from cvy_tables import PORT_ETH0, can_key
from test_mac import Bench, random_key

STREAM = 30
STREAM_GAP = 6


def fresh_bits(data, sender):
    profile = sender.profile
    end = len(data) - profile.overhead
    return int.from_bytes(data[end:end + profile.fresh_len], "big") & ((1 << profile.fresh_bits) - 1)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_tunnel_line_rate(dut):
    """Tunnel frames of 20 PDUs of one secured route, back to back at the
    port's full rate: every PDU is accepted and leaves in freshness order."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(13, 8, 2, 16, 30)
    key = random_key(rng)
    await env.load_key(7, key)
    senders = []
    for port in range(2):
        out_bus = 12 + port
        sender = await bench.route(can_key(PORT_ETH0 + port, 3, 0, 0x700), 13, 7, key, rng.getrandbits(64),
                                   dest=1 << out_bus)
        senders.append((port, out_bus, sender))
    sent = {}
    outcomes = []
    for port, out_bus, sender in senders:
        sent[out_bus] = []
        for _ in range(2):
            # 20 PDUs of up to 48 bytes keep the frame below 1,536 bytes in both encapsulations
            items = [(3, 0x700, sender, "good", None, rng.choice((12, 16, 20, 24, 32, 48)))
                     for _ in range(20)]
            frame_outcomes = bench.send_tunnel(port, items, udp=port == 1, pad=0)
            sent[out_bus] += [outcome.pdu.data for outcome in frame_outcomes]
            outcomes += frame_outcomes
    await env.wait_sources()
    bench.expect("PDU of a 20-PDU frame", outcomes, [RSN_NONE] * len(outcomes))
    await env.drain()
    for port, out_bus, sender in senders:
        seen = [frame.data for frame in env.can_tx.frames[out_bus]]
        if seen != sent[out_bus]:
            bench.errors.append("bus %d: %d PDUs out, not the %d sent in freshness order"
                                % (out_bus, len(seen), len(sent[out_bus])))
        values = [fresh_bits(data, sender) for data in seen]
        if any((later - earlier) % (1 << 16) == 0 or (later - earlier) % (1 << 16) > 30
               for earlier, later in zip(values, values[1:])):
            bench.errors.append("bus %d: freshness out of order: %s" % (out_bus, values))
    await bench.check(states=[sender.state_idx for _, _, sender in senders])
    bench.finish()


async def stream(bench, sender, bus, out_bus, insert=None):
    """STREAM good PDUs of one route, with a replayed or bad-MAC PDU after
    the middle one. Returns the latency in ns of each good PDU from its
    arrival to its first beat on the output bus."""
    env, rng = bench.env, bench.rng
    frames = []
    inserted = []
    for number in range(STREAM):
        frame = sender.can_frame(0x7A0, 0, bench.stamp(), "good", 8)
        frames.append(frame)
        env.send_can(bus, frame, gap=STREAM_GAP)
        if number == STREAM // 2 and insert is not None:
            if insert == "replay":
                extra = sender.can_frame(0x7A0, 0, bench.stamp(), "good", 8, value=sender.fresh)
            else:
                extra = sender.can_frame(0x7A0, 0, bench.stamp(), "bad MAC", 8)
            inserted.append(env.send_can(bus, extra, gap=STREAM_GAP))
    await env.wait_sources()
    if insert is not None:
        bench.expect("inserted " + insert, inserted, [RSN_FRESHNESS if insert == "replay" else RSN_MAC])
    await env.drain()
    starts = {frame.data: start for frame, start in zip(env.can_tx.frames[out_bus], env.can_tx.starts[out_bus])}
    latencies = []
    for frame in frames:
        if frame.data not in starts:
            bench.errors.append("%s stream: PDU %s never sent" % (insert or "plain", frame.data.hex()))
            latencies.append(None)
        else:
            latencies.append(starts[frame.data] - frame.start_ns)
    await bench.check(states=[sender.state_idx])
    return latencies


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_duplicate_in_stream(dut):
    """A replayed PDU, and then a PDU with a wrong MAC, in a stream of good
    PDUs of one route: exactly that PDU is dropped, and the PDUs behind it
    are not held back by more than twice the latency of a PDU that finds
    the block idle."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(14, 4, 1, 8, 10)
    key = random_key(rng)
    await env.load_key(50, key)
    bus, out_bus = 10, 11
    sender = await bench.route(can_key(bus, 0, 0, 0x7A0), 14, 50, key, rng.getrandbits(64), dest=1 << out_bus)
    plain = await stream(bench, sender, bus, out_bus)
    known = [latency for latency in plain if latency is not None]
    if not known:
        bench.finish()
        return
    idle = min(known)
    env.log.info("plain stream: latency %.1f to %.1f ns", idle, max(known))
    for insert in ("replay", "bad MAC"):
        latencies = await stream(bench, sender, bus, out_bus, insert)
        behind = [(seen - base) for seen, base in zip(latencies[STREAM // 2 + 1:], plain[STREAM // 2 + 1:])
                  if seen is not None and base is not None]
        if not behind:
            continue
        extra = max(behind)
        env.log.info("%s stream: PDUs behind it up to %.1f ns (%d cycles) later than in the plain stream",
                     insert, extra, round(extra * 1000 / CLOCK_PS))
        env.cover("%s: extra delay in cycles" % insert, max(0, round(extra * 1000 / CLOCK_PS)))
        if extra > 2 * idle:
            bench.errors.append("%s in a stream: the PDUs behind it up to %.1f ns later than without it, "
                                "latency on an idle block %.1f ns" % (insert, extra, idle))
    bench.finish()
