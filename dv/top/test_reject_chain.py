from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH
from cvy_frames import MAX_FRAME, build_tunnel_payload
from cvy_model import RSN_FRESHNESS, RSN_MAC, RSN_NONE, RSN_ROQ_FULL, drop_cnt_reg
from cvy_release import UnitWatch, mac_unit_present
from cvy_scenarios import measure, summary
from cvy_secure import candidate, split
from cvy_tables import NUM_CAN, NUM_PORT, PORT_ETH0, can_key
from cvy_traffic import ETHERTYPES, STD_IDS, LineRate
from test_load import SECURED_LENGTHS, TUNNEL_LIMIT
from test_mac import ETYPE, UDP_PORT, Bench, random_key

PDUS = 20
LONGEST = 64
KEY_INDEX = 7
# added to the decision latency bound of an entry for each delaying rejection
# ahead of it in its channel; the interface specification grants none
REJECTION_CYCLES = 0
GROUP_NAMES = {
    "ahead": "PDUs up to the first rejected one",
    "behind": "PDUs behind a rejected PDU of their route",
    "plain": "plain Ethernet frames behind the tunnel frame",
    "unsecured": "unsecured tunnel PDUs behind the tunnel frame",
}

# profile, MAC bytes, freshness bytes, freshness bits, window, reason of a replayed value
# a replayed value is reconstructed 2^F above the committed one (one above for F = 0),
# inside the window of 300 and outside that of 1000
PROFILES = (
    (1, 8, 0, 0, 1, RSN_MAC),
    (2, 6, 1, 8, 300, RSN_MAC),
    (3, 12, 2, 16, 1000, RSN_FRESHNESS),
)

BAD_MAC = {
    "none": (),
    "first": (0,),
    "middle": (PDUS // 2,),
    "run": range(6, 11),
    "every other": range(1, PDUS, 2),
    "all": range(PDUS),
}
CASES = tuple(BAD_MAC) + ("replay",)
# good PDUs each on a route of its own, to compare with a chain of one route
SPREAD = "20 routes"


def case_kinds(case):
    if case == SPREAD:
        return ["good"] * PDUS
    if case == "replay":
        # PDU 10 repeats PDU 9 byte for byte, PDU 15 carries an older value
        kinds = ["good"] * PDUS
        kinds[10] = "copy"
        kinds[15] = "old"
        return kinds
    return ["bad MAC" if number in BAD_MAC[case] else "good" for number in range(PDUS)]


class Chain:
    """One tunnel frame of secured PDUs, and the frames sent right behind
    it on the same port. values holds the freshness of each good PDU by
    route state."""

    def __init__(self, case, profile, port, sec_profile):
        self.case = case
        self.fresh_bits = profile[3]
        self.sec_profile = sec_profile
        self.port = port
        self.senders = []
        self.starts = {}
        self.pdus = []
        self.meant = []
        self.values = {}
        self.outcomes = []
        self.plain = []
        self.unsecured = []

    @property
    def name(self):
        return "F=%d %s, port %d" % (self.fresh_bits, self.case, self.port)

    def groups(self):
        rejected = next((number for number, reason in enumerate(self.meant) if reason != RSN_NONE), PDUS)
        return {"ahead": self.outcomes[:rejected + 1], "behind": self.outcomes[rejected + 1:],
                "plain": self.plain, "unsecured": self.unsecured}

    def delaying(self):
        """Per PDU, whether it is rejected for its MAC with a candidate not
        below the value of the next PDU of its route."""
        profile = self.sec_profile
        committed = dict(self.starts)
        flags = []
        for number, (pdu, sender, reason) in enumerate(zip(self.pdus, self.senders, self.meant)):
            state = sender.state_idx
            value = candidate(committed[state], profile.fresh_bits, split(pdu.data, profile)[1])
            following = [other for other, owner in zip(self.pdus[number + 1:], self.senders[number + 1:])
                         if owner.state_idx == state]
            flags.append(reason == RSN_MAC and bool(following) and value >= candidate(
                committed[state], profile.fresh_bits, split(following[0].data, profile)[1]))
            if reason == RSN_NONE:
                committed[state] = value
        return flags


class ChainBench(Bench):
    """The secured-route bench of the MAC tests with the commit watch of the
    load tests, and routes for the frames that follow a chain."""

    def __init__(self, dut):
        super().__init__(dut)
        self.watch = None
        self.key = random_key(self.rng)
        self.next_ident = 0x400
        self.next_bus = 0
        self.late = []
        self.limits = {}

    async def start(self):
        await super().start()
        env = self.env
        self.watch = UnitWatch(env)
        if not mac_unit_present(env.dut):
            self.errors.append("MAC unit not in the top: secured PDUs cannot be decided")
            self.finish()
        for profile, mac_len, fresh_len, fresh_bits, window, _ in PROFILES:
            await env.set_sec_profile(profile, mac_len, fresh_len, fresh_bits, window)
        await env.load_key(KEY_INDEX, self.key)

        # plain frames to the next port, unsecured PDUs to buses 12 to 15
        for port in range(NUM_ETH):
            await self.routes.default(PORT_ETH0 + port,
                                      self.traffic.action("eth", dest=1 << PORT_ETH0 + (port + 1) % NUM_ETH))
            await self.routes.default(NUM_PORT + port, self.traffic.action("pdu", dest=1 << 12 + port))

    async def secured_route(self, profile, port):
        rng = self.rng
        ident = self.next_ident
        self.next_ident += 1
        bus = rng.randrange(NUM_CAN)
        out_bus = self.next_bus
        self.next_bus = (self.next_bus + 1) % 12
        sender = await self.route(can_key(PORT_ETH0 + port, bus, 0, ident), profile[0], KEY_INDEX, self.key,
                                  rng.getrandbits(48), dest=1 << out_bus)
        return sender, bus, ident

    async def chain(self, case, profile, port, length=None):
        rng = self.rng
        chain = Chain(case, profile, port, self.env.model.sec_profile(profile[0]))
        stamp = self.stamp()
        route = None
        for kind in case_kinds(case):
            if route is None or case == SPREAD:
                route = await self.secured_route(profile, port)
                chain.starts[route[0].state_idx] = route[0].fresh
            sender, bus, ident = route
            if kind == "copy":
                chain.pdus.append(chain.pdus[-1])
            else:
                size = rng.choice(SECURED_LENGTHS) if length is None else length
                chain.pdus.append(sender.pdu(bus, ident, 0, stamp, kind, size))
            if kind == "good":
                chain.values.setdefault(sender.state_idx, []).append(sender.fresh)
            chain.senders.append(sender)
            chain.meant.append({"good": RSN_NONE, "bad MAC": RSN_MAC}.get(kind, profile[5]))
        return chain

    def tunnel_frame(self, pdus):
        rng = self.rng
        payload = build_tunnel_payload(pdus)
        udp = rng.random() < 0.5
        tags = rng.choice((0, 1))

        # 20 PDUs of 64 bytes leave no room for the IPv4 and UDP headers
        # within the longest frame, so such a frame goes in EtherType encapsulation
        if udp and 14 + 4 * tags + 28 + len(payload) > MAX_FRAME:
            udp = False

        self.env.cover("reject chain, %s" % ("UDP" if udp else "EtherType"))
        return self.traffic.tunnel_frame(payload, udp, ETYPE, UDP_PORT, tags=tags)

    def unsecured_pdus(self):
        return [replace(self.traffic.pdu(length=self.rng.choice((8, 12, 16)), fdf=1), ide=0,
                        ident=self.rng.choice(STD_IDS)) for _ in range(2)]

    def send(self, chain, pacer=None):
        """Queues the chain's frame, then a plain frame and an unsecured
        tunnel frame right behind it, spaced at the line rate by pacer when
        given."""
        env, port = self.env, chain.port
        frames = [self.tunnel_frame(chain.pdus),
                  self.traffic.eth_frame(size=self.rng.randrange(60, 129), tags=0, udp=False,
                                         ethertype=self.rng.choice(ETHERTYPES)),
                  self.tunnel_frame(self.unsecured_pdus())]
        chain.outcomes, chain.plain, chain.unsecured = [
            env.send_eth(port, frame, gap=pacer.gap(frame) if pacer else 0) for frame in frames]

    def set_limits(self, chains):
        """Latency bound of every entry of chains sent back to back on one
        port, from the delaying rejections ahead of it."""
        ahead = 0
        for chain in chains:
            for outcome, delays in zip(chain.outcomes, chain.delaying()):
                self.limits[id(outcome)] = TUNNEL_LIMIT + REJECTION_CYCLES * ahead
                ahead += delays
            for outcome in chain.plain + chain.unsecured:
                self.limits[id(outcome)] = TUNNEL_LIMIT + REJECTION_CYCLES * ahead

    async def committed(self, chains, limit=8000):
        outcomes = [outcome for chain in chains for group in chain.groups().values() for outcome in group]
        for _ in range(0, limit, 20):
            if all(getattr(outcome, "commit_cycle", None) is not None for outcome in outcomes):
                return
            await ClockCycles(self.env.dut.clk, 20)

    def judge(self, chain, prefix):
        """Checks the outcomes the model gave the chain, the accepted
        freshness values and the decision latency of each group."""
        self.expect(chain.name, chain.outcomes, chain.meant)
        for state in chain.starts:
            accepted = [outcome.fresh for outcome, sender in zip(chain.outcomes, chain.senders)
                        if sender.state_idx == state and outcome.accepted]
            values = chain.values.get(state, [])
            if accepted != values:
                self.errors.append("%s, state %d: accepted freshness %s, the sender's values %s"
                                   % (chain.name, state, [hex(value) for value in accepted],
                                      [hex(value) for value in values]))
            if any(later <= earlier for earlier, later in zip(accepted, accepted[1:])):
                self.errors.append("%s, state %d: accepted freshness does not strictly increase: %s"
                                   % (chain.name, state, [hex(value) for value in accepted]))

        worst = {}
        for group, outcomes in chain.groups().items():
            # (latency, bound) of each committed entry, the latest over its bound first
            pairs = sorted(((outcome.commit_cycle - outcome.end_cycle, self.limits[id(outcome)])
                            for outcome in outcomes if getattr(outcome, "commit_cycle", None) is not None),
                           key=lambda pair: pair[1] - pair[0])
            if len(pairs) != len(outcomes):
                self.errors.append("%s: %d of %d %s never committed"
                                   % (chain.name, len(outcomes) - len(pairs), len(outcomes), GROUP_NAMES[group]))
            late = [pair for pair in pairs if pair[0] > pair[1]]
            if late:
                self.late.append("%s: %d of %d %s decided beyond their bound, the worst %d cycles after the "
                                 "frame's last beat for a bound of %d"
                                 % (chain.name, len(late), len(outcomes), GROUP_NAMES[group], *late[0]))
            worst[group] = (max(latency for latency, _ in pairs), pairs[0]) if pairs else None
        marks = ["%s%s" % ("-" if getattr(outcome, "commit_cycle", None) is None
                           else outcome.commit_cycle - outcome.end_cycle,
                           "d" if delays else "x" if reason != RSN_NONE else "")
                 for outcome, reason, delays in zip(chain.outcomes, chain.meant, chain.delaying())]
        self.env.log.info("%s: cycles from the last beat to each decision (x rejected, d delaying): %s",
                          chain.name, " ".join(marks))
        text = " ".join("%s=%s" % (group, "none" if values is None else "%d (%d/%d)" % (values[0], *values[1]))
                        for group, values in worst.items())
        measure(self.env, "%s_F%d_%s" % (prefix, chain.fresh_bits, chain.case.replace(" ", "_")),
                "port=%d rejected=%d delaying=%d worst, and (latency/bound) nearest its bound: %s"
                % (chain.port, sum(reason != RSN_NONE for reason in chain.meant), sum(chain.delaying()), text))
        return worst

    async def check_routes(self, chain):
        """The committed freshness read back equals the sender's last
        accepted value and the model's."""
        for state, start in chain.starts.items():
            expected = chain.values.get(state, [start])[-1]
            seen = await self.env.check_fresh(state)
            if seen != expected:
                self.errors.append("%s, state %d: committed freshness 0x%x, the last accepted value 0x%x"
                                   % (chain.name, state, seen, expected))

    async def count_roq_drops(self):
        """Reads the reorder-queue-full drop counter. The specification
        gives no depth of the reorder queues, so the model cannot predict
        these drops, and every other check after one is not judged."""
        self.roq_drops = await self.env.read(drop_cnt_reg(RSN_ROQ_FULL))

    def finish(self, bound_text=None):
        """Fails on the other checks first, then on the decision bound with a
        message of its own, so that the two can be told apart. A run with
        reorder-queue-full drops fails with a message of its own as well.
        bound_text replaces the first late entry in the bound message."""
        for error in self.late:
            self.env.log.error(error)
        if getattr(self, "roq_drops", 0):
            for error in self.construction + self.errors:
                self.env.log.error(error)
            raise AssertionError("reorder queue full: %d PDUs dropped as reorder queue full, which the model "
                                 "does not predict; %d other errors and %d beyond the decision bound follow"
                                 % (self.roq_drops, len(self.construction + self.errors), len(self.late)))
        super().finish()
        if self.late:
            raise AssertionError("decision bound: %d errors, %s"
                                 % (len(self.late), bound_text or "first: %s" % self.late[0]))

    def report(self, prefix, worst_by_chain):
        for group in GROUP_NAMES:
            values = [worst[group] for worst in worst_by_chain if worst[group] is not None]
            margin = min((bound - latency for _, (latency, bound) in values), default=0)
            measure(self.env, "%s_%s" % (prefix, group), "%s least_margin=%d"
                    % (summary([latency for latency, _ in values]), margin),
                    limit="%d plus %d per delaying rejection ahead" % (TUNNEL_LIMIT, REJECTION_CYCLES))


async def run_chains(bench, prefix, length=None):
    """Sends one chain at a time for every case and profile and judges each.
    Returns (chain, worst by group) of every chain."""
    judged = []
    number = 0
    for profile in PROFILES:
        for case in CASES + ((SPREAD,) if profile[3] == 8 else ()):
            chain = await bench.chain(case, profile, number % NUM_ETH, length)
            number += 1
            bench.send(chain)
            bench.set_limits([chain])
            await bench.env.wait_sources()
            await bench.committed([chain])
            judged.append((chain, bench.judge(chain, prefix)))
            await bench.check_routes(chain)
    bench.report(prefix, [worst for _, worst in judged])
    await bench.check()
    bench.errors += bench.watch.errors
    return judged


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reject_chain(dut):
    """Tunnel frames of 20 secured PDUs of one route with F = 0, 8 and 16,
    the chosen PDUs failing, one frame at a time. Each is followed by a
    plain frame and an unsecured tunnel frame on the same port."""
    bench = ChainBench(dut)
    await bench.start()
    await run_chains(bench, "reject_chain")
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reject_chain_every_port(dut):
    """Reject chains on every Ethernet port at once at 10 Gb/s, each port
    with its own order of cases and profiles."""
    bench = ChainBench(dut)
    await bench.start()
    cases = ("all", "every other", "run", "replay")
    chains = []
    for port in range(NUM_ETH):
        for number, case in enumerate(cases):
            chains.append(await bench.chain(case, PROFILES[(port + number) % len(PROFILES)], port))
    pacers = [LineRate() for _ in range(NUM_ETH)]
    for chain in chains:
        bench.send(chain, pacers[chain.port])
    for port in range(NUM_ETH):
        bench.set_limits([chain for chain in chains if chain.port == port])
    await bench.env.wait_sources()
    await bench.committed(chains)
    await bench.count_roq_drops()
    await bench.check()
    worst = [bench.judge(chain, "reject_chain_loaded") for chain in chains]
    bench.report("reject_chain_loaded", worst)
    for chain in chains:
        await bench.check_routes(chain)
    bench.errors += bench.watch.errors
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reject_chain_longest(dut):
    """The cases of test_reject_chain with every secured PDU 64 bytes long.
    The bound message gives the latest decision of a secured PDU of each
    chain."""
    bench = ChainBench(dut)
    await bench.start()
    judged = await run_chains(bench, "reject_chain_longest", LONGEST)
    latest = []
    for chain, worst in judged:
        pdus = [worst[group][0] for group in ("ahead", "behind") if worst[group] is not None]
        latest.append("F=%d %s %s" % (chain.fresh_bits, chain.case, max(pdus) if pdus else "none"))
    bench.finish("worst decision of a %d-byte secured PDU in cycles after its frame's last beat (bound %d): %s"
                 % (LONGEST, TUNNEL_LIMIT, ", ".join(latest)))
