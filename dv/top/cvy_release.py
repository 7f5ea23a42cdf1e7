import itertools

from cocotb.triggers import ClockCycles

from cvy_env import CLOCK_PS, cycles_until
from cvy_frames import build_tunnel_payload
from cvy_routes import Routes
from cvy_tables import NUM_CAN, PORT_ETH0, Action


def cycle_of(ns):
    return int(round(ns * 1000)) // CLOCK_PS


def due_cycle(outcome):
    """First cycle whose time_ns reaches the due time."""
    return outcome.end_cycle + cycles_until(outcome.end, outcome.end_frac, outcome.due)


def egress_kind(egress):
    return "CAN" if egress < NUM_CAN else "Ethernet"


class Release:
    """Routes, frames and the release-time checks of a set of paths, each
    (source kind, ingress, default route, egress)."""

    def __init__(self, env, traffic, paths, etype):
        self.env = env
        self.paths = paths
        self.etype = etype
        self.traffic = traffic
        self.rng = env.rng
        self.routes = Routes(env, traffic)
        self.errors = []
        self.latency = {}
        self.sent = []
        self.measured = []
        self.by_path = {}

    async def route(self, path, delayed, delay_class=0, dest=None):
        _, _, index, egress = self.paths[path]
        action = Action(dest=1 << egress if dest is None else dest, delayed=int(delayed),
                        delay_class=delay_class, eth_class=self.rng.randrange(4),
                        state_idx=100 + index)
        await self.routes.default(index, action)

    def send(self, path, long_frame=False, short=False):
        """One frame on the path, tagged so that it is found again."""
        kind, ingress, _, _ = self.paths[path]
        env, rng, traffic = self.env, self.rng, self.traffic
        if kind == "eth":
            size = rng.randrange(1000, 1500) if long_frame else rng.randrange(60, 400)
            outcomes = env.send_eth(ingress, traffic.eth_frame(size=size, udp=False, tags=0))
        elif kind == "tunnel":
            length = rng.choice((0, 4, 8)) if short else rng.choice((0, 8, 12, 64))
            pdu = traffic.pdu(bus=rng.randrange(NUM_CAN), length=length, fdf=1)
            frame = traffic.tunnel_frame(build_tunnel_payload([pdu]), False, self.etype, 0)
            outcomes = env.send_eth(ingress, frame)
        else:
            outcomes = [env.send_can(ingress, traffic.can_frame(fdf=1, dlc=rng.choice((1, 8, 13, 15))))]
        for outcome in outcomes:
            self.sent.append((path, outcome))
        return outcomes

    async def calibrate(self, rounds=3):
        """Fixed latency from the last beat to the transmit port, measured
        on immediate routes one frame at a time."""
        for path in self.paths:
            await self.route(path, False)
        for _ in range(rounds):
            for path in self.paths:
                self.send(path)
            await ClockCycles(self.env.dut.clk, 2500)
        await self.env.drain()
        self.errors += await self.env.check_traffic()
        for path, outcome in self.sent:
            item = outcome.expected.get(self.paths[path][3])
            if item is None or item.tx_start is None:
                continue
            latency = cycle_of(item.tx_start) - outcome.end_cycle
            low, high = self.latency.get(path, (latency, latency))
            self.latency[path] = (min(low, latency), max(high, latency))
        self.sent = []
        for path in self.paths:
            if path not in self.latency:
                self.errors.append("%s: no immediate frame seen, latency unknown" % path)
                self.latency[path] = (0, 0)
            self.env.log.info("immediate latency %s: %d to %d cycles", path, *self.latency[path])

    async def back_to_back_gap(self, egress, frames):
        """Cycles between transmit starts when frames wait in the queue of a
        held egress."""
        env = self.env
        if egress < NUM_CAN:
            env.can_tx.set_ready(egress, itertools.repeat(False))
        else:
            env.set_eth_ready(egress - PORT_ETH0, itertools.repeat(False))
        outcomes = [outcome for make in frames for outcome in make()]
        await env.wait_sources()
        await ClockCycles(env.dut.clk, 1500)
        if egress < NUM_CAN:
            env.can_tx.set_ready(egress, None)
        else:
            env.set_eth_ready(egress - PORT_ETH0, None)
        await env.drain()
        self.errors += await env.check_traffic()
        starts = sorted(cycle_of(outcome.expected[egress].tx_start) for outcome in outcomes
                        if egress in outcome.expected and outcome.expected[egress].tx_start is not None)
        gaps = [later - earlier for earlier, later in zip(starts, starts[1:])]
        if len(starts) != len(outcomes) or not gaps:
            self.errors.append("egress %d: %d of %d queued frames seen" % (egress, len(starts), len(outcomes)))
            return 0
        env.log.info("egress %d back to back: gaps %s", egress, gaps)
        return max(gaps)

    def judge(self, path, outcome, egress, others=0, rank=0, gap=0, idle=True, due=None, what="due time",
              latency=None, group=None):
        """A delayed frame leaves no earlier than its due time, and on an
        idle egress within one cycle, plus one per other frame due with it,
        of the fixed latency. due overrides the cycle of release."""
        item = outcome.expected.get(egress)
        if item is None or item.tx_start is None:
            self.errors.append("%s: delayed frame never sent on egress %d" % (path, egress))
            return
        if due is None:
            due = due_cycle(outcome)
        error = cycle_of(item.tx_start) - due
        where = "%s, delay %d ns, egress %d" % (path, outcome.delay, egress)
        if error < 0:
            self.errors.append("%s: sent %d cycles before its %s" % (where, -error, what))
        if not idle:
            return
        if latency is None:
            latency = self.latency_of(path, egress)
        bound = latency + 1 + others + rank * gap
        if error > bound:
            self.errors.append("%s: sent %d cycles after its %s, at most %d allowed (fixed latency %d, "
                               "%d others due with it, rank %d)" % (where, error, what, bound, latency, others,
                                                                     rank))
        if group is None:
            group = "alone" if not others else "due together at one egress"
        self.measured.append((egress_kind(egress), group, error - rank * gap))
        if group == "alone":
            low, high = self.by_path.get((path, egress), (error, error))
            self.by_path[(path, egress)] = (min(low, error), max(high, error))
        return error

    def summary(self):
        """Logs the release error, the time from due to transmit over the
        least such time of frames alone at that egress kind; frames due
        together at one egress have the transmit spacing ahead of them
        taken off. Returns the worst error per egress kind and group."""
        for (path, egress), (low, high) in sorted(self.by_path.items()):
            self.env.log.info("release %s at egress %d, frames alone: %d to %d cycles after the due time",
                              path, egress, low, high)
        worst = {}
        for kind in ("CAN", "Ethernet"):
            alone = [error for measured_kind, group, error in self.measured
                     if measured_kind == kind and group == "alone"]
            if not alone:
                continue
            best = min(alone)
            self.env.log.info("release at %s egresses: %d cycles from the due time to the transmit port at best",
                              kind, best)
            groups = sorted({group for measured_kind, group, _ in self.measured if measured_kind == kind})
            for group in groups:
                errors = [error - best for measured_kind, measured_group, error in self.measured
                          if measured_kind == kind and measured_group == group]
                self.env.log.info("release error at %s egresses, frames %s: %d to %d cycles over %d frames",
                                  kind, group, min(errors), max(errors), len(errors))
                worst[(kind, group)] = max(errors)
        return worst

    def latency_of(self, path, egress):
        """Immediate latency of a calibrated path with the same source kind
        and egress kind."""
        source = self.paths[path][0]
        return max(high for other, (_, high) in self.latency.items()
                   if self.paths[other][0] == source and egress_kind(self.paths[other][3]) == egress_kind(egress))
