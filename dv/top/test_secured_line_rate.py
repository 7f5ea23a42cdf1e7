import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, REASON_NAMES
from cvy_frames import build_tunnel_payload
from cvy_model import RSN_BUF_FULL, RSN_MAC, RSN_NONE, RSN_ROQ_FULL, drop_cnt_reg
from cvy_scenarios import measure, summary
from cvy_traffic import LineRate
from test_load import TUNNEL_LIMIT
from test_mac import ETYPE, UDP_PORT
from test_reject_chain import Chain, ChainBench

# profile, MAC bytes, freshness bytes, freshness bits, window, reason of a replayed value
PROFILE_WIDE = (4, 16, 4, 32, 1 << 20, RSN_MAC)
PROFILE_NARROW = (5, 16, 1, 8, 1000, RSN_MAC)
WIDE_PDUS = 4
WIDE_LENGTH = 24
WIDE_FRAME = 155
WIDE_FRAMES = 100
BAD_EVERY = 10
NARROW_PDUS = 32
NARROW_LENGTH = 20
NARROW_FRAMES = 6
# the PDU that repeats the committed freshness value: frame, position
REPEAT_AT = (1, 10)


class RouteStream:
    """Tunnel frames on one port whose PDUs all belong to one secured route,
    with consecutive freshness values. A PDU with a wrong MAC uses up its
    value, so that the next PDU's candidate is the same whether it is
    reconstructed against that PDU or against the committed value."""

    def __init__(self, bench, profile, port, name):
        self.bench = bench
        self.profile = profile
        self.port = port
        self.name = name
        self.chain = Chain(name, profile, port, bench.env.model.sec_profile(profile[0]))
        self.route = None
        self.value = None
        self.frames = []
        self.outcomes = []

    async def install(self):
        self.route = await self.bench.secured_route(self.profile, self.port)
        sender = self.route[0]
        self.chain.starts[sender.state_idx] = sender.fresh
        self.value = sender.fresh

    def frame(self, kinds, length):
        sender, bus, ident = self.route
        stamp = self.bench.stamp()
        pdus = []
        for kind in kinds:
            if kind == "repeat":
                value = sender.fresh
                pdu = sender.pdu(bus, ident, 0, stamp, "replay", length, value)
            else:
                self.value += 1
                pdu = sender.pdu(bus, ident, 0, stamp, kind, length, self.value)
            pdus.append(pdu)
            self.chain.pdus.append(pdu)
            self.chain.senders.append(sender)
            self.chain.meant.append(RSN_NONE if kind == "good" else RSN_MAC)
        frame = self.bench.traffic.tunnel_frame(build_tunnel_payload(pdus), False, ETYPE, UDP_PORT, tags=0)
        self.frames.append(frame)
        return frame

    def send(self, pacer):
        env = self.bench.env
        for frame in self.frames:
            outcomes = env.send_eth(self.port, frame, gap=pacer.gap(frame))
            self.outcomes += outcomes
            self.chain.outcomes += outcomes

    def excused(self):
        """Per PDU, whether the interface specification lets it miss the
        tunnel bound: it comes after a rejected PDU of its route whose
        successor was predicted through it and does not stand."""
        flags = []
        behind = False
        for delaying in self.chain.delaying():
            flags.append(behind)
            behind = behind or delaying
        return flags


async def all_committed(bench, outcomes, limit=20000):
    for _ in range(0, limit, 50):
        if all(getattr(outcome, "commit_cycle", None) is not None for outcome in outcomes):
            return True
        await ClockCycles(bench.env.dut.clk, 50)
    return False


async def capacity_drops(bench, what):
    """Drops for a lack of buffer cells or reorder entries, which the model
    never gives."""
    for reason in (RSN_BUF_FULL, RSN_ROQ_FULL):
        total = await bench.env.read(drop_cnt_reg(reason)) - bench.env.model.drop_cnt[reason]
        count = total - bench.capacity_seen.get(reason, 0)
        bench.capacity_seen[reason] = total
        if count:
            bench.errors.append("%s: %d PDUs dropped as %s (reason %d)" % (what, count, REASON_NAMES[reason],
                                                                          reason))


def judge(bench, stream, check_bound):
    """Outcomes as the model gives them, no capacity drop, and the decision
    latency of every PDU the specification does not excuse."""
    bench.expect(stream.name, stream.outcomes, stream.chain.meant)
    excused = stream.excused()
    latencies = []
    late = []
    for number, (outcome, free) in enumerate(zip(stream.outcomes, excused)):
        if getattr(outcome, "commit_cycle", None) is None:
            bench.errors.append("%s: no commit seen for PDU %d" % (stream.name, number))
            continue
        latency = outcome.commit_cycle - outcome.end_cycle
        latencies.append(latency)
        if check_bound and not free and latency > TUNNEL_LIMIT:
            late.append((number, latency))
    per_frame = len(stream.outcomes) // len(stream.frames)
    if late:
        first, worst = late[0], max(late, key=lambda pair: pair[1])
        bench.errors.append("%s: %d of %d PDUs decided beyond %d cycles after their frame's last beat, the "
                            "first PDU %d of frame %d at %d cycles, the worst %d cycles"
                            % (stream.name, len(late), len(stream.outcomes), TUNNEL_LIMIT, first[0] % per_frame,
                               first[0] // per_frame, first[1], worst[1]))
    frame_worst = [max(latencies[index:index + per_frame]) for index in range(0, len(latencies), per_frame)]
    measure(bench.env, stream.name.replace(" ", "_"), "%s excused=%d latest per frame: %s"
            % (summary(latencies), sum(excused), " ".join(map(str, frame_worst[:12]))),
            limit=TUNNEL_LIMIT if check_bound else None)
    return latencies


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_four_ports_one_route_each(dut):
    """Every Ethernet port receives a 155-byte tunnel frame every 143.2 ns
    with four secured PDUs of one route, one AES block each, and every tenth
    frame has one wrong MAC. Every PDU is decided within 192 cycles of its
    frame's last beat, because no rejection here delays its successor."""
    bench = ChainBench(dut)
    bench.capacity_seen = {}
    await bench.start()
    env, rng = bench.env, bench.rng
    await env.set_sec_profile(*PROFILE_WIDE[:5])

    streams = []
    for port in range(NUM_ETH):
        stream = RouteStream(bench, PROFILE_WIDE, port, "port %d, 4 PDUs per frame" % port)
        await stream.install()
        for number in range(WIDE_FRAMES):
            kinds = ["good"] * WIDE_PDUS
            if number % BAD_EVERY == BAD_EVERY - 1:
                kinds[rng.randrange(WIDE_PDUS)] = "bad MAC"
            frame = stream.frame(kinds, WIDE_LENGTH)
            if len(frame) != WIDE_FRAME:
                bench.construction.append("test construction: %d-byte tunnel frame" % len(frame))
        if any(stream.chain.delaying()):
            bench.construction.append("test construction: %s has a rejection that delays its successor"
                                      % stream.name)
        streams.append(stream)
    for stream in streams:
        stream.send(LineRate())
    await env.wait_sources(limit_ns=400000)
    await all_committed(bench, [outcome for stream in streams for outcome in stream.outcomes])

    await capacity_drops(bench, "four ports")
    worst = []
    for stream in streams:
        worst += judge(bench, stream, check_bound=True)
    measure(env, "four_ports_one_route_each", summary(worst), limit=TUNNEL_LIMIT)
    await bench.check()
    for stream in streams:
        await env.check_fresh(stream.route[0].state_idx)
    bench.errors += bench.watch.errors
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_long_frames_one_route(dut):
    """Port 0 receives tunnel frames of 32 secured PDUs of 20 bytes of one
    route back to back at 10 Gb/s, one PDU every 15.5 cycles, with F = 8 and
    a window of 1,000. Every good PDU is accepted, in the second variant
    while one PDU repeats the committed freshness value, which fails its
    MAC."""
    bench = ChainBench(dut)
    bench.capacity_seen = {}
    await bench.start()
    env = bench.env
    await env.set_sec_profile(*PROFILE_NARROW[:5])

    for variant in ("no repeat", "repeat"):
        stream = RouteStream(bench, PROFILE_NARROW, 0, "port 0, 32 PDUs per frame, %s" % variant)
        await stream.install()
        for number in range(NARROW_FRAMES):
            kinds = ["good"] * NARROW_PDUS
            if variant == "repeat" and number == REPEAT_AT[0]:
                kinds[REPEAT_AT[1]] = "repeat"
            stream.frame(kinds, NARROW_LENGTH)
        stream.send(LineRate())
        await env.wait_sources(limit_ns=400000)
        await all_committed(bench, stream.outcomes)
        await capacity_drops(bench, stream.name)
        judge(bench, stream, check_bound=False)
        reasons = {}
        for outcome in stream.outcomes:
            reasons[REASON_NAMES[outcome.reason]] = reasons.get(REASON_NAMES[outcome.reason], 0) + 1
        env.log.info("%s: model outcomes %s", stream.name, reasons)
        await bench.check()
        await env.check_fresh(stream.route[0].state_idx)
    bench.errors += bench.watch.errors
    bench.finish()
