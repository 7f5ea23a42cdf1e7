from collections import defaultdict
from dataclasses import dataclass

from cvy_frames import (TUN_MAX_PAYLOAD, TUN_MAX_PDUS, build_tunnel_frame, can_priority,
                        tunnel_payload_size)
from cvy_scapy import decode_tunnel_frame
from cvy_tables import NUM_CAN, NUM_PORT, PORT_ETH0

NUM_ETH = 4


# two frames of one group whose due times are this close may leave in
# either order: each may reach its queue up to a cycle late
DUE_SLACK_NS = 4


@dataclass
class Expected:
    source: int
    seq: int
    value: object
    eth_class: int = 0
    taken: bool = False
    outcome: object = None
    tx_start: float = None
    tx_index: int = None

    @property
    def due(self):
        return None if self.outcome is None else self.outcome.due

    @property
    def delayed(self):
        return self.outcome is not None and self.outcome.delayed


class _Pool:
    """Expected items of one egress, found by value, oldest first."""

    def __init__(self):
        self.items = []
        self.by_value = defaultdict(list)

    def add(self, item):
        self.items.append(item)
        self.by_value[item.value].append(item)

    def take(self, value):
        for item in self.by_value.get(value, ()):
            if not item.taken:
                item.taken = True
                return item
        return None

    def missing(self):
        return [item for item in self.items if not item.taken]


def _check_order(items, group_of, what, errors, pool):
    """Items whose value is expected more than once are left out: which of
    them was sent cannot be told. Immediate items keep commit order, and
    delayed items the order of their due times; the two kinds interleave
    freely, and so do delayed items released on arrival after a step."""
    last = {}
    last_due = {}
    for item in items:
        if len(pool.by_value[item.value]) > 1:
            continue
        group = group_of(item)
        if not item.delayed:
            if group in last and item.seq < last[group]:
                errors.append("%s out of order: source %d sequence %d after %d"
                              % (what, item.source, item.seq, last[group]))
            last[group] = max(item.seq, last.get(group, -1))
        elif item.due is not None:
            if group in last_due and item.due < last_due[group] - DUE_SLACK_NS:
                errors.append("%s out of order: source %d due at %d ns after one due at %d ns"
                              % (what, item.source, item.due, last_due[group]))
            last_due[group] = max(item.due, last_due.get(group, item.due))


class Scoreboard:
    """Collects what the model expects on every egress and compares it with
    what the block sent. Tunnel packing is free within the rules: every PDU
    once, the PDU and payload limits, and per-source order."""

    def __init__(self):
        self.eth = [_Pool() for _ in range(NUM_ETH)]
        self.pdu = [_Pool() for _ in range(NUM_ETH)]
        self.can = [_Pool() for _ in range(NUM_CAN)]
        self.next_seq = defaultdict(int)
        self.outcomes = []
        self.tunnel_frames = [[] for _ in range(NUM_ETH)]

    def add(self, outcome):
        self.outcomes.append(outcome)
        seq = self.next_seq[outcome.source]
        self.next_seq[outcome.source] += 1
        for egress, value in outcome.deliveries.items():
            item = Expected(outcome.source, seq, value, outcome.eth_class, outcome=outcome)
            outcome.expected[egress] = item
            if egress < NUM_CAN:
                self.can[egress].add(item)
            elif outcome.kind == "eth":
                self.eth[egress - PORT_ETH0].add(item)
            else:
                self.pdu[egress - PORT_ETH0].add(item)

    def expected_count(self, egress):
        if egress < NUM_CAN:
            return len(self.can[egress].items)
        port = egress - PORT_ETH0
        return len(self.eth[port].items) + len(self.pdu[port].items)

    def check_eth_port(self, port, frames, template, pack, eager=False, starts=None):
        """frames: received frames of one port in order, starts: their first
        beat times. Returns (errors, missing items, number of tunnel
        frames)."""
        errors = []
        eth_taken = []
        pdu_taken = []
        tunnel_frames = []
        for index, frame in enumerate(frames):
            frame = bytes(frame)
            start = starts[index] if starts else None
            item = self.eth[port].take(frame)
            if item is not None:
                item.tx_start, item.tx_index = start, index
                eth_taken.append(item)
                continue
            pdus, encapsulation, problems = decode_tunnel_frame(frame, template.etype,
                                                                template.udp_port)
            where = "eth%d frame %d" % (port, index)
            if not pdus:
                errors.append("%s: unexpected frame of %d bytes (%s): %s"
                              % (where, len(frame), "; ".join(problems), frame[:64].hex()))
                continue
            errors.extend("%s: %s" % (where, problem) for problem in problems)
            if (encapsulation == "udp") != template.udp:
                errors.append("%s: %s encapsulation against the template" % (where, encapsulation))
            rebuilt = build_tunnel_frame(template, pdus)
            if rebuilt != frame:
                offset = next((i for i, (a, b) in enumerate(zip(rebuilt, frame)) if a != b),
                              min(len(rebuilt), len(frame)))
                errors.append("%s: tunnel frame differs from the template at byte %d "
                              "(expected %s, seen %s)" % (where, offset, rebuilt[offset:offset + 8].hex(),
                                                           frame[offset:offset + 8].hex()))
            if len(pdus) > TUN_MAX_PDUS:
                errors.append("%s: %d PDUs" % (where, len(pdus)))
            size = tunnel_payload_size(pdus) + template.overhead()
            if size > TUN_MAX_PAYLOAD:
                errors.append("%s: payload of %d bytes" % (where, size))
            if not pack and len(pdus) != 1:
                errors.append("%s: %d PDUs with packing off" % (where, len(pdus)))
            tunnel_frames.append(pdus)
            self.tunnel_frames[port].append(frame)
            for pdu in pdus:
                item = self.pdu[port].take(pdu)
                if item is None:
                    errors.append("%s: unexpected or repeated PDU %s" % (where, pdu))
                else:
                    item.tx_start, item.tx_index = start, index
                    pdu_taken.append(item)

        _check_order(eth_taken, lambda item: (item.eth_class, item.source), "eth%d frame" % port,
                     errors, self.eth[port])
        _check_order(pdu_taken, lambda item: item.source, "eth%d PDU" % port, errors, self.pdu[port])
        if eager:
            overhead = template.overhead()
            for current, following in zip(tunnel_frames, tunnel_frames[1:]):
                fits = (len(current) < TUN_MAX_PDUS and tunnel_payload_size(current) + overhead
                        + following[0].size <= TUN_MAX_PAYLOAD)
                if fits:
                    errors.append("eth%d: tunnel frame of %d PDUs closed early, the next PDU fitted"
                                  % (port, len(current)))
        missing = self.eth[port].missing() + self.pdu[port].missing()
        return errors, missing, len(tunnel_frames)

    def check_can_bus(self, bus, frames, starts=None):
        errors = []
        taken = []
        for index, frame in enumerate(frames):
            item = self.can[bus].take(frame)
            if item is None:
                errors.append("can%d frame %d: unexpected %s" % (bus, index, frame))
            else:
                item.tx_start, item.tx_index = (starts[index] if starts else None), index
                taken.append(item)
        _check_order(taken, lambda item: (item.source, can_priority(item.value.ident, item.value.ide)),
                     "can%d frame of equal priority" % bus, errors, self.can[bus])
        return errors, self.can[bus].missing()

    def check_all(self, eth_frames, can_frames, templates, pack, eager=False, eth_starts=None,
                  can_starts=None):
        """Returns (errors, missing items per egress)."""
        errors = []
        missing = [[] for _ in range(NUM_PORT)]
        for bus in range(NUM_CAN):
            bus_errors, missing[bus] = self.check_can_bus(bus, can_frames[bus],
                                                          can_starts[bus] if can_starts else None)
            errors += bus_errors
        for port in range(NUM_ETH):
            port_errors, port_missing, _ = self.check_eth_port(
                port, eth_frames[port], templates[port], pack[port], eager,
                eth_starts[port] if eth_starts else None)
            errors += port_errors
            missing[PORT_ETH0 + port] = port_missing
        return errors, missing

