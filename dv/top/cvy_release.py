import bisect
import itertools
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cvy_env import CLOCK_PS, as_int, bits_of, cycles_until, sim_cycle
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


# release limits, in cycles of 600 MHz: the decision lead of 150 ns, a step
# flush of 16 cycles, 48 ns of new-epoch frames ahead of a held frame, and
# the source group windows of 100 ns and 128 ns
LEAD_CYCLES = 90
STEP_CYCLES = 16
NEW_EPOCH_CYCLES = 29
GROUP_WINDOW = 60
GROUP_LIMIT = 60
EGRESS_WINDOW = 77
EGRESS_LIMIT = 56

ENQ_W = 78
ENQ_HANDLE_MASK = (1 << 12) - 1
ENQ_SRC_LSB = 73
STAMP_TIME_MASK = (1 << 64) - 1


def mac_unit_present(dut):
    try:
        dut.dut.u_mac
    except AttributeError:
        return False
    return True


class UnitWatch:
    """Ties the commits on sta_ev, the accepted outcomes on sta_out and the
    per-egress enqueues on rel_enq back to the model's outcomes. A source's
    outcomes commit in arrival order, so each commit takes the oldest
    outcome of its source still waiting."""

    def __init__(self, env):
        self.env = env
        self.top = env.dut.dut
        self.errors = []
        self.waiting = {}
        self.unreleased = {}
        self.by_handle = {}
        self.outcomes = []
        self.commits = 0
        self.enqueues = 0
        eth_hook, can_hook = env.eth_rx.on_frame, env.can_rx.on_frame

        def eth_taken(port, item):
            eth_hook(port, item)
            for outcome in item.outcomes or ():
                self._add(outcome)

        def can_taken(bus, frame, outcome):
            can_hook(bus, frame, outcome)
            if outcome is not None:
                self._add(outcome)

        env.eth_rx.on_frame = eth_taken
        env.can_rx.on_frame = can_taken
        self.task = cocotb.start_soon(self._run())

    def _add(self, outcome):
        outcome.commit_cycle = None
        outcome.out_cycle = None
        outcome.enq = {}
        self.outcomes.append(outcome)
        self.waiting.setdefault(outcome.source, deque()).append(outcome)
        if outcome.accepted:
            self.unreleased.setdefault(outcome.source, deque()).append(outcome)

    def _commit(self, cycle):
        top = self.top
        source = as_int(top.sta_ev_source)
        accepted = as_int(top.sta_ev_accept)
        reason = as_int(top.sta_ev_reason)
        self.commits += 1
        queue = self.waiting.get(source)
        if not queue:
            self.errors.append("cycle %d: commit of source %d with no frame of that source waiting"
                               % (cycle, source))
            return
        outcome = queue.popleft()
        outcome.commit_cycle = cycle
        if accepted != outcome.accepted or (not accepted and reason != outcome.reason):
            self.errors.append("cycle %d: commit of source %d %s, model %s"
                               % (cycle, source, "accepted" if accepted else "dropped with reason %d" % reason,
                                  "accepted" if outcome.accepted else "dropped with reason %d" % outcome.reason))

    def _out(self, cycle):
        top = self.top
        entry = as_int(top.sta_out_entry)
        stamp = as_int(top.sta_out_stamp)
        source = entry >> ENQ_SRC_LSB & 31
        queue = self.unreleased.get(source)
        if not queue:
            self.errors.append("cycle %d: accepted outcome of source %d with no accepted frame of that source "
                               "waiting" % (cycle, source))
            return
        # the oldest frame with this end stamp, or else the oldest, whose stamp is then wrong
        outcome = next((candidate for candidate in queue if candidate.end == stamp & STAMP_TIME_MASK), queue[0])
        while queue[0] is not outcome:
            skipped = queue.popleft()
            self.errors.append("source %d: frame ending at %s accepted by the model never left the commit"
                               % (source, skipped.end))
        queue.popleft()
        if outcome.end != stamp & STAMP_TIME_MASK:
            self.errors.append("cycle %d: source %d left commit with end stamp %d, its last beat was taken at "
                               "time %d" % (cycle, source, stamp & STAMP_TIME_MASK, outcome.end))
        outcome.out_cycle = cycle
        outcome.handle = entry & ENQ_HANDLE_MASK
        dest = as_int(top.sta_out_dest)
        if dest != sum(1 << egress for egress in outcome.deliveries):
            self.errors.append("cycle %d: source %d left commit for egresses 0x%05x, model 0x%05x"
                               % (cycle, source, dest, sum(1 << egress for egress in outcome.deliveries)))
        if as_int(top.sta_out_delayed) != int(outcome.delayed):
            self.errors.append("cycle %d: source %d left commit with delayed %d, model %d"
                               % (cycle, source, as_int(top.sta_out_delayed), int(outcome.delayed)))
        if stamp >> 64 != outcome.epoch:
            self.errors.append("cycle %d: source %d left commit with epoch %d, model %d"
                               % (cycle, source, stamp >> 64, outcome.epoch))
        self.by_handle.setdefault(outcome.handle, []).append(outcome)

    def _enqueue(self, cycle, valid):
        entries = as_int(self.top.rel_enq_entry)
        for egress in bits_of(valid):
            self.enqueues += 1
            handle = entries >> ENQ_W * egress & ENQ_HANDLE_MASK
            owners = self.by_handle.get(handle, [])
            for outcome in owners:
                if egress in outcome.deliveries and egress not in outcome.enq:
                    outcome.enq[egress] = cycle
                    if len(outcome.enq) == len(outcome.deliveries):
                        owners.remove(outcome)
                    break
            else:
                self.errors.append("cycle %d: enqueue of handle %d at egress %d that no outcome expects"
                                   % (cycle, handle, egress))

    async def _run(self):
        top = self.top
        clock = RisingEdge(self.env.dut.clk)
        while True:
            await clock
            cycle = sim_cycle()
            if as_int(top.sta_ev_valid):
                self._commit(cycle)
            if as_int(top.sta_out_valid):
                self._out(cycle)
            valid = as_int(top.rel_enq_valid)
            if valid:
                self._enqueue(cycle, valid)

    def forget(self):
        self.outcomes = [outcome for outcome in self.outcomes
                         if outcome.commit_cycle is None or len(outcome.enq) < len(outcome.deliveries)]

    def decision_latency(self, outcomes):
        """Cycles from the last beat to the commit of each outcome."""
        latencies = []
        for outcome in outcomes:
            if getattr(outcome, "commit_cycle", None) is None:
                self.errors.append("source %d: frame ending at %s never committed" % (outcome.source, outcome.end))
            else:
                latencies.append(outcome.commit_cycle - outcome.end_cycle)
        return latencies

    def immediate_latency(self):
        """Fixed cycles from commit to enqueue of a frame released at once."""
        return min((cycle - outcome.out_cycle for outcome in self.outcomes if not outcome.delayed
                    and outcome.out_cycle is not None for cycle in outcome.enq.values()), default=0)

    @staticmethod
    def _reference(outcome, steps, arrival_latency):
        """The cycle a delayed outcome is due and why: its own due time, the
        time step that overtook it while held, or its arrival after the end
        of its epoch."""
        marked = getattr(outcome, "release_at", None)
        if marked is not None:
            return marked
        arrival = (outcome.out_cycle + arrival_latency, "older epoch")
        if outcome.due is None:
            return arrival
        due = due_cycle(outcome)
        step = next((cycle for cycle in steps if cycle > outcome.end_cycle), None)
        if step is None or step > due:
            return due, "due"
        if step > outcome.out_cycle:
            return step, "held at a step"
        return arrival

    def mark_steps(self, steps, arrival_latency=0):
        """Fixes the release cycle of every delayed outcome before the due
        times of frames stamped before a step lose their meaning, and takes
        those due times away, so that the scoreboard does not order frames
        across a step by them."""
        steps = sorted(steps)
        for outcome in self.outcomes:
            if outcome.accepted and outcome.delayed and outcome.out_cycle is not None:
                outcome.release_at = self._reference(outcome, steps, arrival_latency)
                if steps and outcome.end_cycle < steps[-1]:
                    outcome.due = None

    def delayed_copies(self, steps=(), arrival_latency=0):
        """Every delayed copy with the cycle it is due and its error at the
        enqueue, and an error for each copy that never got there."""
        steps = sorted(steps)
        copies = []
        errors = []
        for outcome in self.outcomes:
            if not outcome.accepted or not outcome.delayed:
                continue
            if outcome.out_cycle is None:
                errors.append("source %d: delayed frame ending at %s never left the commit"
                              % (outcome.source, outcome.end))
                continue
            due, cause = self._reference(outcome, steps, arrival_latency)
            for egress in outcome.deliveries:
                if egress not in outcome.enq:
                    errors.append("source %d: delayed frame ending at %s never entered egress %d"
                                  % (outcome.source, outcome.end, egress))
                    continue
                copies.append(Copy(egress, due, outcome.enq[egress] - due, cause, outcome))
        return copies, errors

    def release_check(self, steps=(), arrival_latency=0):
        """Release error of every delayed copy at its enqueue, from the cycle
        it is due to the cycle it entered its egress queue. Returns the
        copies and the errors. A copy is a Copy; allowed is the bound of the
        specification, strict the bound without the lead, the step and the
        source group terms, and beyond tells that a load limit was passed
        around it, where no bound applies."""
        copies, errors = self.delayed_copies(steps, arrival_latency)
        self._allowances(copies)
        for copy in copies:
            outcome = copy.outcome
            if copy.error < 0:
                errors.append("egress %d: frame of source %d (%s, cycle %d) enqueued %d cycles early"
                              % (copy.egress, outcome.source, copy.cause, copy.due, -copy.error))
            elif copy.error > copy.allowed and not copy.beyond:
                errors.append("egress %d: frame of source %d (%s, cycle %d, delay %d ns) enqueued %d cycles "
                              "late, %d allowed with %d others due together"
                              % (copy.egress, outcome.source, copy.cause, copy.due, outcome.delay, copy.error,
                                 copy.allowed, copy.others))
        return copies, errors

    @staticmethod
    def _allowances(copies):
        together = {}
        held = {}
        frames = {}
        for copy in copies:
            together[(copy.egress, copy.due)] = together.get((copy.egress, copy.due), 0) + 1
            if copy.cause == "held at a step":
                held.setdefault((copy.due, copy.group), set()).add(id(copy.outcome))
            frames.setdefault(copy.group, {})[id(copy.outcome)] = copy.due
        current = {}
        for copy in copies:
            if copy.cause == "due":
                current.setdefault(copy.egress, []).append(copy.due)
        for dues in current.values():
            dues.sort()

        # source group limits: frames due within 100 ns, and frames due within 128 ns at one egress
        crowded = {}
        for group, by_frame in frames.items():
            dues = sorted(by_frame.values())
            crowded[group] = [due for index, due in enumerate(dues)
                              if index - bisect.bisect_left(dues, due - GROUP_WINDOW + 1) >= GROUP_LIMIT]
        busy = {}
        for copy in copies:
            busy.setdefault((copy.group, copy.egress), []).append(copy.due)
        windows = {}
        for (group, _), dues in busy.items():
            dues.sort()
            for index, due in enumerate(dues):
                if bisect.bisect_left(dues, due + EGRESS_WINDOW) - index > EGRESS_LIMIT:
                    windows.setdefault(group, []).append(due)

        for copy in copies:
            copy.others = together[(copy.egress, copy.due)] - 1
            copy.strict = 1 + copy.others
            copy.allowed = copy.strict
            if copy.cause == "due":
                copy.allowed += max(0, copy.outcome.out_cycle + LEAD_CYCLES - copy.due)
            elif copy.cause == "held at a step":
                copy.allowed = STEP_CYCLES + len(held[(copy.due, copy.group)]) - 1
                dues = current.get(copy.egress, [])
                if bisect.bisect_right(dues, copy.due + copy.error) > bisect.bisect_left(dues, copy.due):
                    copy.allowed += NEW_EPOCH_CYCLES
            copy.beyond = (any(due <= copy.due < due + GROUP_WINDOW for due in crowded.get(copy.group, ()))
                           or any(due <= copy.due < due + EGRESS_WINDOW for due in windows.get(copy.group, ())))


class Copy:
    """One delayed copy at one egress."""

    def __init__(self, egress, due, error, cause, outcome):
        self.egress = egress
        self.due = due
        self.error = error
        self.cause = cause
        self.outcome = outcome
        self.group = outcome.source % 4
        self.others = 0
        self.strict = self.allowed = 1
        self.beyond = False
