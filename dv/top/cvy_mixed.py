import bisect
from collections import defaultdict
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import CLOCK_PS, NUM_ETH, REASON_NAMES, CvyEnv, sim_cycle, sim_ns, time_after
from cvy_frames import TPID_CTAG, Pdu, build_tunnel_payload, can_beats
from cvy_model import (RATE_BYTES, RATE_INTERVAL, RATE_OFF, RATE_PDUS, REG_PORT_SPEED, REG_ST_CMD,
                       REG_LOG_COUNT, REG_LOG_ENTRY0, REG_LOG_POP, REG_ST_FRESH0, REG_ST_FRESH1,
                       REG_ST_TIME0, REG_ST_TIME1, RSN_BUF_FULL, RSN_NONE, RSN_ROQ_FULL, ST_OP_READ,
                       TBL_TGT_DEFAULT, TBL_TGT_EXACT, TBL_TGT_TERN, TUN_CTRL_ETYPE_EN, TUN_CTRL_UDP_EN,
                       delay_reg, drop_cnt_reg, port_reg, st_cmd)
from cvy_routes import Routes, Sender, configure_tunnels, default_kind, key_kind, random_sec_profiles, \
    random_template
from cvy_release import LEAD_CYCLES, NEW_EPOCH_CYCLES, STEP_CYCLES, UnitWatch, due_cycle
from cvy_scenarios import bursty_ready, random_ready, seeded
from cvy_secure import FRESH_MASK, candidate, distance, split
from cvy_tables import (HIT_NONE, KEY_FORCED_MASK, NUM_CAN, NUM_DEFAULT, NUM_KEY, PORT_ETH0, Action,
                        candidate_slots, can_key, default_index)
from cvy_traffic import Traffic
from test_counters import Expected, Reader
from test_rate import random_profile, set_profile
from test_tunnel import FORMAT_FAULTS, faulty_tunnel_frame

DECAP = TUN_CTRL_ETYPE_EN | TUN_CTRL_UDP_EN
SEC_KINDS = ("good",) * 14 + ("bad MAC", "bad MAC", "replay", "old", "ahead", "short")
RATE_MODES = (RATE_OFF, RATE_BYTES, RATE_PDUS, RATE_INTERVAL)
ETH_RATE_PROFILES = range(1, 8)
PDU_RATE_PROFILES = range(8, 16)
# a frozen route waits for the block's own commits, up to a limit past the
# 192 cycles of the decision bound, because a key dropped for a full
# reorder queue never commits
SETTLE_LIMIT_CYCLES = 8000
SETTLE_CYCLES = 100
FEED_CYCLES = 6
# the CAN decision bound holds for at most four secured CAN PDUs ending
# within 100 cycles, so secured CAN frames are queued at least this far apart
SECURED_CAN_SPACING = 30
DECISION_CYCLES = 192
CAN_DECISION_CYCLES = 160
CAN_DECISION_LENGTH = 64
CAN_CROWD_WINDOW = 100
CAN_CROWD_LIMIT = 4
# a further group of secured CAN PDUs adds one MAC round
MAC_ROUND_CYCLES = 100
# a channel's MAC issue slot takes one block every five cycles
ISSUE_CYCLES = 5
BLOCK_BYTES = 16
LOAD_WINDOW = 100
REDUCED_CASES = 8
ROUTE_HISTORY = 6
LANES_CASE = "PDU of a frame needing more MAC blocks than its issue slot serves"
REQUEST_CASE = "PDU at or behind a re-request after a rejection of its route"
BEHIND_CASE = "entry waiting behind such a PDU in its channel"
NO_CASE = "none of these"
# release limits of a source group, over windows of 128 ns (77 cycles)
GROUP_WINDOW = 77
GROUP_LIMIT = 60
GROUP_DUE_TIMES = 12
EGRESS_LIMIT = 56
HELD_LIMIT = 1024


@dataclass
class Mix:
    duration_ns: int = 12000
    pack_mask: int = 0xF
    secure: float = 0.4
    delayed: float = 0.3
    rate: float = 0.5
    eth_ready: tuple = (0.5, 0.9, 1.0)
    can_ready: tuple = (0.3, 0.7, 1.0)
    random_speed: bool = False
    eth_gap: tuple = (0, 30)
    can_gap: tuple = (40, 400)
    tunnel_share: float = 0.45
    time_step: bool = False
    long_delay: bool = False
    updates: dict = field(default_factory=lambda: {"rewrite": 5, "keep": 2, "key": 2, "move": 2,
                                                   "snapshot": 1})


@dataclass
class Flow:
    kind: str
    source: int
    key: int
    bus: int = 0
    ide: int = 0
    ident: int = 0
    vid: int = 0
    ethertype: int = None
    dport: int = None


def channel_of(source):
    return source - PORT_ETH0 if source >= PORT_ETH0 else NUM_ETH


def mac_blocks(payload_length):
    """AES blocks of the CMAC message: data ID, payload and the full
    freshness value."""
    return max(1, -(-(2 + payload_length + 8) // BLOCK_BYTES))


def arrival_cycle(outcome):
    """The cycle in which a PDU's last byte was taken; a tunnel PDU's
    beat is placed between its frame's first and last beat."""
    last_byte = getattr(outcome, "last_byte", None)
    start = getattr(outcome, "start_cycle", None)
    if last_byte is None or start is None:
        return outcome.end_cycle
    beats = -(-outcome.frame_bytes // 8)
    if beats < 2:
        return outcome.end_cycle
    return start + (outcome.end_cycle - start) * ((last_byte - 1) // 8) // (beats - 1)


def entry_of(tables, key):
    """The table entry that a key hits, as (target, index), with an exact
    entry named by its key because moves change its slot."""
    for index in candidate_slots(key):
        slot = tables.exact[index]
        if slot.valid and slot.key == key:
            return TBL_TGT_EXACT, key
    for index, entry in enumerate(tables.tern):
        if entry.valid and (key ^ entry.value) & (entry.mask | KEY_FORCED_MASK) == 0:
            return TBL_TGT_TERN, index
    index = default_index(key)
    if tables.default[index].valid:
        return TBL_TGT_DEFAULT, index
    return None


class MixedBench:
    """Every feature at once: random traffic on every receive port, random
    routes of every kind and register commands while the traffic runs.
    Routes are frozen for their commands, so the model knows which entry
    each key sees; every other route keeps its traffic."""

    def __init__(self, dut, mix):
        self.dut = dut
        self.mix = mix
        self.env = CvyEnv(dut)
        self.rng = self.env.rng
        self.traffic = Traffic(self.rng)
        self.routes = Routes(self.env, self.traffic)
        self.counts = Expected(self.env)
        self.reader = Reader(self.env, [])
        self.errors = []
        self.flows = defaultdict(list)
        self.frozen = set()
        self.pending = defaultdict(list)
        self.sent_fresh = {}
        self.fresh_pending = defaultdict(list)
        self.states = set()
        self.fresh_seen = {}
        self.feeding = False
        self.step_times = []
        self.last_secured_can = -SECURED_CAN_SPACING
        self.time_origin = None
        self.etype = 0x88B5
        self.udp_port = 49152
        self._watch_commits()
        self._stamp_starts()

    def _watch_commits(self):
        """Checks on every commit that accepted freshness steps forward
        within the window of the route's state, from one init to the next."""
        model = self.env.model
        commit = model._commit

        def checked(outcome):
            outcome.secured = False
            outcome.verified = False
            outcome.candidate = None
            outcome.blocks = 0
            if outcome.kind == "pdu" and outcome.key is not None:
                hit, bits = model.tables.lookup(outcome.key)
                action = Action.unpack(bits)
                outcome.secured = hit != HIT_NONE and action.sec_prof != 0
                profile = model.sec_profile(action.sec_prof)
                # the PDUs that reach the security checks at commit
                outcome.verified = (outcome.secured and outcome.reason == RSN_NONE and outcome.pdu is not None
                                    and action.dest != 0 and action.gen == model.state[action.state_idx].gen)
                outcome.committed_fresh = model.state[action.state_idx].fresh
                outcome.profile = profile
                outcome.key_loaded = model.keys[action.key_idx] is not None
                parts = split(outcome.pdu.data, profile) if outcome.secured and outcome.pdu is not None else None
                if parts is not None:
                    outcome.received = parts[1]
                    outcome.fresh_bits = profile.fresh_bits
                    outcome.candidate = candidate(outcome.committed_fresh, profile.fresh_bits, parts[1])
                    outcome.window = profile.window
                    if outcome.key_loaded:
                        outcome.blocks = mac_blocks(len(parts[0]))
            commit(outcome)
            if outcome.accepted and outcome.fresh is not None:
                state = model.state[outcome.state_idx]
                action = Action.unpack(model.tables.lookup(outcome.key)[1])
                window = model.sec_profile(action.sec_prof).window
                last = self.fresh_seen.get((outcome.state_idx, state.gen))
                if last is not None and not 0 < (outcome.fresh - last) & FRESH_MASK <= window:
                    self.errors.append("state %d: accepted freshness 0x%x after 0x%x, window %d"
                                       % (outcome.state_idx, outcome.fresh, last, window))
                self.fresh_seen[outcome.state_idx, state.gen] = outcome.fresh
                self.env.cover("accepted secured PDU")

        model._commit = checked

    def _stamp_starts(self):
        env = self.env
        eth_commit = env._eth_commit

        def stamped(item):
            eth_commit(item)
            for outcome in item.outcomes:
                outcome.start_cycle = item.start_cycle
                outcome.frame_bytes = len(item.frame)

        env._eth_commit = stamped

    # setup

    async def start(self):
        env, rng, mix = self.env, self.rng, self.mix
        await env.start()
        self.watch = UnitWatch(env)
        # frames that form no key get no reorder entry and never commit
        add = self.watch._add
        self.watch._add = lambda outcome: add(outcome) if outcome.key is not None else None
        self.etype = rng.choice((0x88B5, 0x9000 + rng.getrandbits(8)))
        self.udp_port = rng.choice((49152, rng.randrange(1024, 65536)))
        templates = [random_template(rng) for _ in range(NUM_ETH)]
        await configure_tunnels(env, templates, pack_mask=mix.pack_mask, flush_ns=rng.randrange(800, 3000),
                                decap=DECAP, etype=self.etype, udp_port=self.udp_port)
        if mix.random_speed:
            for port in range(NUM_ETH):
                await env.write(port_reg(port, REG_PORT_SPEED), rng.choice((0, 5, 8, 10, 10, 12)))

        # delays, one class below and one above the range
        values = [rng.randrange(0, 500)] + sorted(rng.randrange(500, 5000) for _ in range(7))
        if mix.long_delay:
            values[7] = rng.randrange(20001, 1 << 20)
        for delay_class, value in enumerate(values):
            await env.write(delay_reg(delay_class), value)

        # rate profiles, each scaled for Ethernet frames or for PDUs
        for number in range(1, 16):
            kind = "eth" if number in ETH_RATE_PROFILES else "pdu"
            await set_profile(env, number, random_profile(rng, RATE_MODES[number % 4], kind))

        # security profiles and keys, a few never loaded
        await random_sec_profiles(env, rng)
        for index in rng.sample(range(NUM_KEY), 16):
            await env.load_key(index, bytes(rng.getrandbits(8) for _ in range(16)))

        self._make_flows()
        await self._make_routes()
        env.log.info("routes installed at %.0f ns", sim_ns())

        for port in range(NUM_ETH):
            share = rng.choice(mix.eth_ready)
            if share < 1:
                env.set_eth_ready(port, random_ready(seeded(rng), share) if rng.random() < 0.6
                                  else bursty_ready(seeded(rng)))
        for bus in range(NUM_CAN):
            share = rng.choice(mix.can_ready)
            if share < 1:
                env.can_tx.set_ready(bus, random_ready(seeded(rng), share))
        await ClockCycles(self.dut.clk, 1)
        self.time_origin = env.time_now()

    def _make_flows(self):
        rng, traffic = self.rng, self.traffic
        for port in range(NUM_ETH):
            for key in rng.sample(traffic.eth_keys(port), 10):
                vid = key >> 16 & 0xFFF
                if key >> 39 == 2:
                    self.flows["eth", port].append(Flow("eth", port, key, vid=vid, dport=key & 0xFFFF))
                else:
                    self.flows["eth", port].append(Flow("eth", port, key, vid=vid, ethertype=key & 0xFFFF))
            for key in rng.sample(traffic.tunnel_keys(port), 12):
                self.flows["tunnel", port].append(Flow("tunnel", port, key, bus=key >> 30 & 0xF,
                                                       ide=key >> 29 & 1, ident=key & 0x1FFFFFFF))
        for bus in range(NUM_CAN):
            for key in traffic.can_keys(bus):
                self.flows["can", bus].append(Flow("can", bus, key, ide=key >> 29 & 1, ident=key & 0x1FFFFFFF))

    def action(self, kind):
        rng, mix = self.rng, self.mix
        action = self.traffic.action(kind, secure=False)
        if kind == "pdu" and action.dest and rng.random() < mix.secure:
            action.sec_prof = rng.randrange(1, 16)
            loaded = [index for index in range(NUM_KEY) if self.env.model.keys[index] is not None]
            action.key_idx = rng.choice(loaded) if rng.random() < 0.9 else rng.randrange(NUM_KEY)
        else:
            action.sec_prof = 0 if kind == "pdu" else rng.randrange(16)
        if rng.random() < mix.rate:
            action.rate_prof = rng.choice(ETH_RATE_PROFILES if kind == "eth" else PDU_RATE_PROFILES)
        else:
            action.rate_prof = 0
        action.delayed = int(rng.random() < mix.delayed)
        self.states.add(action.state_idx)
        return action

    def start_fresh(self, action):
        if not action.sec_prof:
            return None
        rng = self.rng
        fresh = rng.getrandbits(64)
        bits = self.env.model.sec_profile(action.sec_prof).fresh_bits
        if bits and rng.random() < 0.4:
            fresh = (fresh >> bits << bits) - rng.randrange(1, 4)
        return fresh & FRESH_MASK

    async def install(self, entry, action, new_state=True):
        env, rng = self.env, self.rng
        target, index = entry
        fresh = self.start_fresh(action) if new_state else None
        rate_time = rng.choice((0, None)) if new_state else None
        if target == TBL_TGT_EXACT:
            slot = self.routes.placer.slot_of(index)
            if slot is None:
                steps = self.routes.placer.place(index)
                if steps is None:
                    return False
                for step in steps:
                    if step[0] == "move":
                        await self.routes.move(step[1], step[2], step[3])
                    else:
                        slot = step[2]
            await env.install(TBL_TGT_EXACT, slot, index, action, new_state=new_state, fresh=fresh,
                              rate_time=rate_time)
        elif target == TBL_TGT_TERN:
            value, mask = self._tern.get(index)
            await env.install(TBL_TGT_TERN, index, value, action, mask=mask, new_state=new_state, fresh=fresh,
                              rate_time=rate_time)
        else:
            await env.install(TBL_TGT_DEFAULT, index, 0, action, new_state=new_state, fresh=fresh,
                              rate_time=rate_time)
        return True

    async def _make_routes(self):
        rng = self.rng
        self._tern = {}
        for index in range(NUM_DEFAULT):
            if rng.random() < 0.9:
                await self.install((TBL_TGT_DEFAULT, index), self.action(default_kind(index)))
        keys = [flow.key for flows in self.flows.values() for flow in flows]
        for index in sorted(rng.sample(range(64), 8)):
            value, mask = self.traffic.ternary(rng.choice(keys))
            self._tern[index] = (value, mask)
            await self.install((TBL_TGT_TERN, index), self.action(key_kind(value)))
        for key in rng.sample(keys, 24):
            await self.install((TBL_TGT_EXACT, key), self.action(key_kind(key)))

    # traffic

    def _usable(self, key):
        entry = entry_of(self.env.model.tables, key)
        return entry not in self.frozen, entry

    def _route_action(self, entry):
        if entry is None:
            return None
        target, index = entry
        tables = self.env.model.tables
        if target == TBL_TGT_EXACT:
            bits = next(tables.exact[slot].action for slot in candidate_slots(index)
                        if tables.exact[slot].valid and tables.exact[slot].key == index)
        elif target == TBL_TGT_TERN:
            bits = tables.tern[index].action
        else:
            bits = tables.default[index].action
        return Action.unpack(bits)

    def _sender(self, action, senders):
        """The sending side of a secured route, caught up with the model
        whenever none of its PDUs is still on the way."""
        index = action.state_idx
        if index in senders:
            return senders[index]
        pending = [outcome for outcome in self.fresh_pending[index] if not outcome.committed]
        self.fresh_pending[index] = pending
        fresh = self.env.model.state[index].fresh
        if pending:
            fresh = self.sent_fresh.get(index, fresh)
        key = self.env.model.keys[action.key_idx]
        if key is None:
            key = bytes(self.rng.getrandbits(8) for _ in range(16))
        sender = Sender(self.rng, key, action, self.env.model.sec_profile(action.sec_prof), fresh)
        senders[index] = sender
        return sender

    def _track(self, outcomes, senders):
        tables = self.env.model.tables
        for outcome in outcomes:
            if outcome.key is None:
                continue
            entry = entry_of(tables, outcome.key)
            self.pending[entry].append(outcome)
            action = self._route_action(entry)
            if action is not None and action.sec_prof:
                self.fresh_pending[action.state_idx].append(outcome)
        for index, sender in senders.items():
            self.sent_fresh[index] = sender.fresh

    def _stamp(self):
        return self.traffic.new_stamp()

    def can_item(self, bus):
        rng, traffic, env = self.rng, self.traffic, self.env
        senders = {}
        if rng.random() < 0.8:
            flow = rng.choice(self.flows["can", bus])
            usable, entry = self._usable(flow.key)
            if not usable:
                return False
            action = self._route_action(entry)
            if action is not None and action.sec_prof:
                kind = rng.choice(SEC_KINDS)
                frame = self._sender(action, senders).can_frame(flow.ident, flow.ide, self._stamp(), kind)
                env.cover("native secured " + kind)
            else:
                frame = traffic.can_frame(ide=flow.ide, ident=flow.ident)
        else:
            frame = traffic.can_frame()
        usable, entry = self._usable(env.model.can_parse(bus, frame).key)
        if not usable:
            return False
        action = self._route_action(entry)
        if action is not None and action.sec_prof:
            if sim_cycle() - self.last_secured_can < SECURED_CAN_SPACING:
                return False
            self.last_secured_can = sim_cycle()
        if rng.random() < 0.03:
            beats = can_beats(frame.length)
            frame.beats = beats + 1 if beats == 1 or rng.random() < 0.5 else beats - 1
            env.cover("CAN frame with a wrong beat count")
        outcome = env.send_can(bus, frame, gap=rng.randrange(*self.mix.can_gap))
        self._track([outcome], senders)
        return True

    def _tunnel_pdus(self, port, senders):
        rng, traffic = self.rng, self.traffic
        pdus = []
        size = 1
        stamp = self._stamp()
        for _ in range(rng.choice((1, 1, 2, 3, 4, 6, 8, 12))):
            if rng.random() < 0.8:
                flow = rng.choice(self.flows["tunnel", port])
                usable, entry = self._usable(flow.key)
                if not usable:
                    continue
                action = self._route_action(entry)
                if action is not None and action.sec_prof:
                    kind = rng.choice(SEC_KINDS)
                    pdu = self._sender(action, senders).pdu(flow.bus, flow.ident, flow.ide, stamp, kind)
                    self.env.cover("tunnel secured " + kind)
                else:
                    pdu = traffic.pdu(bus=flow.bus)
                    pdu = Pdu(flow.bus, flow.ide, flow.ident, pdu.fdf, pdu.brs, pdu.esi, stamp & 0xFFFFFFFF,
                                    pdu.data)
            else:
                pdu = traffic.pdu()
                if not self._usable(can_key(PORT_ETH0 + port, pdu.bus, pdu.ide, pdu.ident))[0]:
                    continue
            if size + pdu.size > 1300:
                break
            pdus.append(pdu)
            size += pdu.size
        return pdus

    def eth_item(self, port):
        rng, traffic, env = self.rng, self.traffic, self.env
        senders = {}
        error = False
        pdus = None
        roll = rng.random()
        if roll < self.mix.tunnel_share:
            pdus = self._tunnel_pdus(port, senders)
            if not pdus:
                return False
            udp = rng.random() < 0.5
            payload = build_tunnel_payload(pdus)
            frame = traffic.tunnel_frame(payload, udp, self.etype, self.udp_port,
                                         tags=rng.choice((0, 0, 1, 2)), options=rng.choice((0, 0, 1)) if udp else 0,
                                         pad=rng.choice((0, 0, 5, 20)))
            error = rng.random() < 0.03
            env.cover("tunnel frame, %s%s" % ("UDP" if udp else "EtherType", ", RX error" if error else ""))
        elif roll < self.mix.tunnel_share + 0.04:
            fault = rng.choice(FORMAT_FAULTS)
            frame = faulty_tunnel_frame(traffic, fault == "checksum" or rng.random() < 0.5, self.etype,
                                        self.udp_port, fault)
            env.cover("tunnel fault " + fault)
        elif roll < self.mix.tunnel_share + 0.06:
            frame = traffic.short_frame() if rng.random() < 0.5 else traffic.long_frame()
        elif roll < self.mix.tunnel_share + 0.2:
            frame = traffic.eth_frame()
            error = rng.random() < 0.05
        else:
            flow = rng.choice(self.flows["eth", port])
            tags = rng.choice((1, 2)) if flow.vid or rng.random() < 0.3 else 0
            frame = traffic.eth_frame(tags=tags, vid=flow.vid, ethertype=flow.ethertype,
                                      udp=flow.dport is not None, dport=flow.dport)
            if tags and frame[12:14] != TPID_CTAG.to_bytes(2, "big"):
                env.cover("S-tagged flow frame")
            error = rng.random() < 0.03
        outcomes = env.model.eth_parse(port, frame, error)
        if any(outcome.key is not None and not self._usable(outcome.key)[0] for outcome in outcomes):
            return False
        outcomes = env.send_eth(port, frame, error=error, gap=rng.randrange(*self.mix.eth_gap))
        if pdus is not None and len(outcomes) == len(pdus):
            end = frame.find(payload) + 1
            for outcome, pdu in zip(outcomes, pdus):
                end += pdu.size
                outcome.last_byte = end
        self._track(outcomes, senders)
        return True

    async def feed(self):
        """Keeps one frame waiting on every receive port until the time is up."""
        env = self.env
        self.feeding = True
        end = sim_ns() + self.mix.duration_ns
        while sim_ns() < end:
            for port in range(NUM_ETH):
                if not env.eth_rx.queues[port]:
                    self.eth_item(port)
            for bus in range(NUM_CAN):
                if not env.can_rx.queues[bus]:
                    self.can_item(bus)
            await ClockCycles(self.dut.clk, FEED_CYCLES)
        self.feeding = False

    # commands while the traffic runs

    async def settle(self, entries):
        """Freezes entries and waits until the block has decided every frame
        sent under them."""
        self.frozen |= set(entries)
        start = sim_cycle()
        while sim_cycle() - start < SETTLE_LIMIT_CYCLES:
            for entry in entries:
                self.pending[entry] = [outcome for outcome in self.pending[entry]
                                       if getattr(outcome, "commit_cycle", None) is None]
            if not any(self.pending[entry] for entry in entries):
                break
            await ClockCycles(self.dut.clk, 40)
        else:
            self.env.cover("routes frozen without every commit seen")
        await ClockCycles(self.dut.clk, SETTLE_CYCLES)

    def thaw(self, entries):
        self.frozen -= set(entries)

    def live_entries(self):
        tables = self.env.model.tables
        entries = [(TBL_TGT_DEFAULT, index) for index in range(NUM_DEFAULT) if tables.default[index].valid]
        entries += [(TBL_TGT_TERN, index) for index in self._tern]
        entries += [(TBL_TGT_EXACT, key) for key in self.routes.placer.owner.values()
                    if self._route_action((TBL_TGT_EXACT, key)) is not None]
        return entries

    def entry_kind(self, entry):
        target, index = entry
        if target == TBL_TGT_EXACT:
            return key_kind(index)
        if target == TBL_TGT_TERN:
            return key_kind(self._tern[index][0])
        return default_kind(index)

    async def rewrite(self, keep_state):
        """A new action for a live entry. With keep_state the entry keeps
        its state and generation, else its state is initialized first."""
        env = self.env
        entry = self.rng.choice(self.live_entries())
        await self.settle([entry])
        old = self._route_action(entry)
        self.errors += await self.check_state(old.state_idx)
        action = self.action(self.entry_kind(entry))
        if keep_state or self.rng.random() < 0.5:
            self.states.discard(action.state_idx)
            action.state_idx = old.state_idx
        if keep_state:
            action.gen = old.gen
        await self.install(entry, action, new_state=not keep_state)
        env.cover("route rewritten under traffic, %s" % ("state kept" if keep_state else "state initialized"))
        self.thaw([entry])

    async def key_load(self):
        """A new key for an index, loaded while every route under it is
        frozen; the index may never have been loaded before."""
        env, rng = self.env, self.rng
        used = sorted({self._route_action(entry).key_idx for entry in self.live_entries()
                       if self.entry_kind(entry) == "pdu" and self._route_action(entry).sec_prof})
        index = rng.choice(used) if used and rng.random() < 0.7 else rng.randrange(NUM_KEY)
        entries = [entry for entry in self.live_entries()
                   if self.entry_kind(entry) == "pdu" and self._route_action(entry).sec_prof
                   and self._route_action(entry).key_idx == index]
        first = env.model.keys[index] is None
        await self.settle(entries)
        await env.load_key(index, bytes(rng.getrandbits(8) for _ in range(16)))
        env.cover("key loaded under traffic%s, %d routes" % (" for the first time" if first else "",
                                                             min(len(entries), 2)))
        self.thaw(entries)

    async def move(self):
        """Moves an exact entry to a free candidate slot; frames keep flowing
        under it, because both slots hold the same action meanwhile."""
        placer = self.routes.placer
        movable = []
        for slot, key in placer.owner.items():
            targets = [other for other in candidate_slots(key) if other not in placer.owner]
            if targets:
                movable.append((key, slot, targets))
        if not movable:
            return
        key, slot, targets = self.rng.choice(movable)
        target = self.rng.choice(targets)
        await self.routes.move(key, slot, target)
        del placer.owner[slot]
        placer.owner[target] = key

    async def snapshot(self):
        self.reader.indices = sorted(self.states)
        await self.reader.snapshot()
        await self.reader.read_all()
        self.env.cover("snapshots under traffic")

    async def commands(self):
        rng = self.rng
        plan = [name for name, count in self.mix.updates.items() for _ in range(count)]
        rng.shuffle(plan)
        stepped = False
        while self.feeding:
            await ClockCycles(self.dut.clk, rng.randrange(200, 900))
            if not self.feeding:
                break
            name = plan.pop() if plan else rng.choice(("rewrite", "move", "key"))
            self.env.log.info("%s from cycle %d", name, sim_cycle())
            if name == "rewrite":
                await self.rewrite(False)
            elif name == "keep":
                await self.rewrite(True)
            elif name == "key":
                await self.key_load()
            elif name == "move":
                await self.move()
            elif name == "snapshot":
                await self.snapshot()
            if self.mix.time_step and not stepped and not plan:
                await self.env.pulse_time_step()
                self.step_times.append(self.env.time_now()[0])
                self.counts.steps += 1
                stepped = True

    # checks

    async def check_state(self, index):
        """Reads a route state back and compares it with the model's."""
        env = self.env
        errors = []
        await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, index))
        fresh = await env.read(REG_ST_FRESH1) << 32 | await env.read(REG_ST_FRESH0)
        time = await env.read(REG_ST_TIME1) << 32 | await env.read(REG_ST_TIME0)
        state = env.model.state[index]
        if fresh != state.fresh:
            errors.append("state %d: freshness 0x%016x, expected 0x%016x" % (index, fresh, state.fresh))
        if time != state.time:
            errors.append("state %d: rate time 0x%016x, expected 0x%016x" % (index, time, state.time))
        env.cover("route states read back")
        return errors

    def time_of(self, sim_time):
        ns, frac, cycle = self.time_origin
        return time_after(ns, frac, int(round(sim_time * 1000)) // CLOCK_PS - cycle)

    def check_release(self, outcomes, board):
        """No delayed frame or PDU starts on its egress before it is due,
        except one that a time step released. A value expected more than
        once at an egress is left out, because the copies cannot be told
        apart."""
        errors = []
        for outcome in outcomes:
            if outcome.due is None:
                continue
            if any(outcome.end <= step + 2 and outcome.due > step - 2 for step in self.step_times):
                continue
            for egress, item in outcome.expected.items():
                if item.tx_start is None or len(self._pool(board, egress, outcome).by_value[item.value]) > 1:
                    continue
                start = self.time_of(item.tx_start)
                self.env.cover("delayed copies timed")
                if start < outcome.due - 2:
                    errors.append("egress %d: %s from source %d due at %d ns started at %d ns"
                                  % (egress, outcome.kind, outcome.source, outcome.due, start))
        return errors

    def release_copies(self):
        """Every delayed copy with the cycle it is due, from the commit,
        release and enqueue watch."""
        watch = self.watch
        return watch.delayed_copies(self.env.step_cycles, watch.immediate_latency())

    @staticmethod
    def release_limits(copies):
        """Marks the copies due where their source group was past one of
        its release limits, so that no bound applies to them."""
        frames = defaultdict(dict)
        at_egress = defaultdict(list)
        for copy in copies:
            if copy.cause == "due":
                frames[copy.group][id(copy.outcome)] = copy.outcome
                at_egress[copy.group, copy.egress].append(copy.due)
        spans = defaultdict(list)
        for group, by_frame in frames.items():
            outcomes = list(by_frame.values())
            dues = sorted(due_cycle(outcome) for outcome in outcomes)
            spans[group] += [due for index, due in enumerate(dues)
                             if bisect.bisect_left(dues, due + GROUP_WINDOW) - index > GROUP_LIMIT]
            times = sorted({outcome.due for outcome in outcomes})
            cycles = {outcome.due: due_cycle(outcome) for outcome in outcomes}
            spans[group] += [cycles[time] for index, time in enumerate(times)
                             if bisect.bisect_left(times, time + 128) - index > GROUP_DUE_TIMES]
            held = sorted((outcome.out_cycle, max(outcome.enq.values())) for outcome in outcomes)
            spans[group] += [due_cycle(outcome) for outcome in outcomes
                             if sum(1 for arrival, release in held
                                    if arrival <= outcome.out_cycle < release) > HELD_LIMIT]
        for (group, _), dues in at_egress.items():
            dues.sort()
            spans[group] += [due for index, due in enumerate(dues)
                             if bisect.bisect_left(dues, due + GROUP_WINDOW) - index > EGRESS_LIMIT]
        for copy in copies:
            copy.beyond = any(start <= copy.due < start + GROUP_WINDOW for start in spans.get(copy.group, ()))

    def check_release_timing(self):
        """Cycles from due to enqueue of every delayed copy. A copy may take
        one cycle, one more for each other copy due with it at its egress and
        one for each copy due earlier still waiting there. A copy decided
        less than the lead before it is due gets the allowance of a copy due
        a lead after its decision."""
        copies, errors = self.release_copies()
        together = defaultdict(int)
        held = defaultdict(set)
        by_egress = defaultdict(list)
        current = defaultdict(list)
        for copy in copies:
            together[copy.egress, copy.due] += 1
            by_egress[copy.egress].append(copy)
            if copy.cause == "held at a step":
                held[copy.due, copy.group].add(id(copy.outcome))
            elif copy.cause == "due":
                current[copy.egress].append(copy.due)
        for dues in current.values():
            dues.sort()
        self.release_limits(copies)
        late_decided = 0
        for copy in copies:
            outcome = copy.outcome
            if outcome.commit_cycle is None:
                errors.append("egress %d: delayed frame of source %d left the commit without a commit event"
                              % (copy.egress, outcome.source))
                continue
            if copy.cause == "due":
                due = max(copy.due, outcome.commit_cycle + LEAD_CYCLES)
                late_decided += due > copy.due
                copy.others = together[copy.egress, due] - (due == copy.due)
                waiting = sum(1 for other in by_egress[copy.egress]
                              if other is not copy and other.due < due <= other.due + other.error)
                copy.allowed = due - copy.due + 1 + copy.others + waiting
            elif copy.cause == "held at a step":
                copy.others = together[copy.egress, copy.due] - 1
                copy.allowed = STEP_CYCLES + len(held[copy.due, copy.group]) - 1
                dues = current[copy.egress]
                if bisect.bisect_right(dues, copy.due + copy.error) > bisect.bisect_left(dues, copy.due):
                    copy.allowed += NEW_EPOCH_CYCLES
            else:
                copy.others = together[copy.egress, copy.due] - 1
                copy.allowed = 1 + copy.others
            if copy.error < 0:
                errors.append("egress %d: delayed frame of source %d (%s, cycle %d) enqueued %d cycles early"
                              % (copy.egress, outcome.source, copy.cause, copy.due, -copy.error))
            elif copy.error > copy.allowed and not copy.beyond:
                errors.append("egress %d: delayed frame of source %d (%s, cycle %d, decided in cycle %d, delay "
                              "%d ns) enqueued %d cycles late, %d allowed"
                              % (copy.egress, outcome.source, copy.cause, copy.due, outcome.commit_cycle,
                                 outcome.delay, copy.error, copy.allowed))
        gaps = [outcome.out_cycle - outcome.commit_cycle for outcome in self.watch.outcomes
                if outcome.out_cycle is not None and outcome.commit_cycle is not None]
        self.env.cover("delayed copies enqueued", len(copies))
        self.env.cover("delayed copies decided with less than the lead", late_decided)
        self.env.log.info("delayed copies: %d, %d decided with less than the lead, %d past a source group limit; "
                          "commit to release unit %d to %d cycles", len(copies), late_decided,
                          sum(copy.beyond for copy in copies), min(gaps, default=0), max(gaps, default=0))
        timed = [copy for copy in copies if copy.outcome.commit_cycle is not None and not copy.beyond]
        groups = {cause: [copy for copy in timed if copy.cause == cause] for cause in {copy.cause for copy in timed}}
        groups["decided late"] = [copy for copy in groups.get("due", [])
                                  if copy.outcome.commit_cycle + LEAD_CYCLES > copy.due]
        for name, chosen in sorted(groups.items()):
            if chosen:
                worst = max(chosen, key=lambda copy: copy.error - copy.allowed)
                self.env.log.info("delayed copies %s: closest to the bound enqueued %d cycles after due, %d allowed",
                                  name, worst.error, worst.allowed)
        if len(errors) > 20:
            errors = errors[:20] + ["%d more release errors" % (len(errors) - 20)]
        return errors

    @staticmethod
    def _pool(board, egress, outcome):
        if egress < NUM_CAN:
            return board.can[egress]
        if outcome.kind == "eth":
            return board.eth[egress - PORT_ETH0]
        return board.pdu[egress - PORT_ETH0]

    async def run(self):
        feeder = cocotb.start_soon(self.feed())
        self.feeding = True
        await self.commands()
        await feeder

    def _route_story(self, index, outcomes):
        """Drops by reason under a state, and those without a key from the
        sources whose default action uses it."""
        reasons = defaultdict(int)
        keyless = defaultdict(int)
        sources = set()
        tables = self.env.model.tables
        for number, entry in enumerate(tables.default):
            if entry.valid and Action.unpack(entry.action).state_idx == index:
                sources.add(number)
        for outcome in outcomes:
            if outcome.state_idx == index and not outcome.accepted:
                reasons[REASON_NAMES[outcome.reason]] += 1
            if outcome.key is None:
                default = outcome.source if outcome.kind == "eth" else outcome.source + 4
                if default in sources:
                    keyless["%s, %s" % (REASON_NAMES[outcome.reason], outcome.note)] += 1
        return "drops %s, keyless drops of its sources %s" % (dict(reasons), dict(keyless))

    @staticmethod
    def crowded_can(outcomes):
        """Windows of CAN_CROWD_WINDOW cycles in which more than four
        secured CAN PDUs ended, as sorted (start cycle, further groups)."""
        ends = sorted(outcome.end_cycle for outcome in outcomes
                      if getattr(outcome, "secured", False) and outcome.source < PORT_ETH0
                      and outcome.end_cycle is not None)
        crowds = []
        for index, end in enumerate(ends):
            count = bisect.bisect_left(ends, end + CAN_CROWD_WINDOW) - index
            if count > CAN_CROWD_LIMIT:
                crowds.append((end, -(-(count - CAN_CROWD_LIMIT) // CAN_CROWD_LIMIT)))
        return crowds

    @staticmethod
    def channels(outcomes):
        """Decided entries of every ingress channel, in arrival order."""
        channels = defaultdict(list)
        for outcome in outcomes:
            if outcome.key is not None and getattr(outcome, "commit_cycle", None) is not None:
                channels[channel_of(outcome.source)].append(outcome)
        return channels

    @staticmethod
    def frame_blocks(outcomes):
        """For every PDU of a tunnel frame, the MAC blocks of the frame's
        verified PDUs and the blocks that its port's issue slot serves from
        the frame's first beat to its last."""
        frames = defaultdict(list)
        for outcome in outcomes:
            if outcome.kind == "pdu" and outcome.source >= PORT_ETH0 and outcome.end_cycle is not None \
                    and getattr(outcome, "start_cycle", None) is not None:
                frames[outcome.source, outcome.end_cycle].append(outcome)
        for pdus in frames.values():
            blocks = sum(pdu.blocks for pdu in pdus if getattr(pdu, "verified", False))
            served = -(-(pdus[0].end_cycle - pdus[0].start_cycle + 1) // ISSUE_CYCLES)
            for pdu in pdus:
                pdu.frame_blocks = (blocks, served)

    @staticmethod
    def re_requests(entries):
        """The PDUs of a channel whose MAC is requested again because an
        older PDU of their route was rejected. Each verified PDU is
        predicted from the value that the youngest older undecided PDU of
        its route passes on, and is requested again when its received bits
        give another candidate against the committed freshness. The cycle of
        a prediction is not seen at the ports, so the PDU's last byte stands
        for it, and an older PDU that failed is taken as not yet passed
        over."""
        requested = []
        passed = {}
        for outcome in entries:
            if not getattr(outcome, "verified", False):
                continue
            older = passed.get(outcome.state_idx)
            reference = outcome.committed_fresh
            if older is not None and older[0].commit_cycle > arrival_cycle(outcome):
                reference = older[1]
            value = reference
            if outcome.candidate is not None and outcome.key_loaded:
                predicted = candidate(reference, outcome.fresh_bits, outcome.received)
                if predicted != outcome.candidate:
                    requested.append(outcome)
                if distance(predicted, reference) <= outcome.window:
                    value = predicted
            passed[outcome.state_idx] = (outcome, value)
        return requested

    def classify(self, channels):
        """Names the case of every decided entry, the first that holds of:
        a PDU of a tunnel frame beyond its issue slot, a PDU at or behind a
        re-request of its route, an entry that ended before such a PDU
        ahead of it in the channel was decided."""
        for entries in channels.values():
            requested = {id(outcome) for outcome in self.re_requests(entries)}
            route_request = {}
            excused_until = None
            for outcome in entries:
                blocks = getattr(outcome, "frame_blocks", None)
                again = False
                if getattr(outcome, "verified", False):
                    again = route_request.get(outcome.state_idx, 0) > arrival_cycle(outcome)
                    if id(outcome) in requested:
                        again = True
                        route_request[outcome.state_idx] = max(route_request.get(outcome.state_idx, 0),
                                                               outcome.commit_cycle)
                if blocks is not None and blocks[0] > blocks[1]:
                    case = LANES_CASE
                elif again:
                    case = REQUEST_CASE
                elif excused_until is not None and excused_until > outcome.end_cycle:
                    case = BEHIND_CASE
                else:
                    case = NO_CASE
                if case in (LANES_CASE, REQUEST_CASE):
                    excused_until = max(excused_until or 0, outcome.commit_cycle)
                outcome.case = case

    def reduce(self, outcome, entries, every_channel):
        """A late decision as a short case: stimulus and load, the bound and
        the model's decision, and the cycle seen."""
        end = outcome.end_cycle
        position = next(index for index, entry in enumerate(entries) if entry is outcome)
        native = outcome.source < PORT_ETH0
        source = "CAN bus %d" % outcome.source if native else "Ethernet port %d" % (outcome.source - PORT_ETH0)
        kind = {"pdu": "CAN frame" if native else "tunnel PDU", "eth": "Ethernet frame"}.get(outcome.kind,
                                                                                           outcome.kind)
        stimulus = "%s, %s of %d bytes, %s" % (source, kind, outcome.length,
                                             "route state %d" % outcome.state_idx
                                             if outcome.state_idx is not None else "no route")
        if getattr(outcome, "secured", False):
            profile = outcome.profile
            stimulus += ", secured (F = %d, MAC %d bytes, window %d, %d MAC blocks%s)" % (
                profile.fresh_bits, profile.mac_len, profile.window, outcome.blocks,
                "" if outcome.key_loaded else ", key not loaded")
        blocks = getattr(outcome, "frame_blocks", None)
        if blocks is not None:
            stimulus += ", frame of %d beat cycles with %d MAC blocks, %d served" % (
                end - outcome.start_cycle + 1, blocks[0], blocks[1])

        waiting = [other for other in entries[:position] if other.commit_cycle > end]
        recent = [other for other in entries[:position + 1] if getattr(other, "verified", False)
                  and end - LOAD_WINDOW < arrival_cycle(other) <= end]
        elsewhere = sum(1 for others in every_channel.values() if others is not entries
                        for other in others if getattr(other, "verified", False)
                        and end - LOAD_WINDOW < arrival_cycle(other) <= end)
        load = ("%d entries of the channel undecided at its last beat (%d verified PDUs, %d MAC blocks), "
                "%d verified PDUs of %d MAC blocks in the channel and %d in other channels in the %d cycles up "
                "to it" % (len(waiting), sum(getattr(other, "verified", False) for other in waiting),
                           sum(other.blocks for other in waiting if getattr(other, "verified", False)),
                           len(recent), sum(other.blocks for other in recent), elsewhere, LOAD_WINDOW))
        if position:
            ahead = entries[position - 1]
            load += ", entry ahead (%s from source %d, %s) decided in cycle %d" % (
                ahead.kind, ahead.source, REASON_NAMES[ahead.reason], ahead.commit_cycle)
        if getattr(outcome, "verified", False):
            route = [other for other in entries[:position] if getattr(other, "verified", False)
                     and other.state_idx == outcome.state_idx][-ROUTE_HISTORY:]
            load += ", its route's last PDUs ahead (last byte, decided, bytes, outcome): %s" % (
                ", ".join("%d %d %dB %s" % (arrival_cycle(other), other.commit_cycle, other.length,
                                             REASON_NAMES[other.reason]) for other in route) or "none")
            load += ", its own last byte in cycle %d" % arrival_cycle(outcome)
        return ("stimulus: %s; load: %s; expected: decided within %d cycles, %s; seen: last beat in cycle %d, "
                "decided in cycle %d, %d cycles" % (stimulus, load, outcome.bound, REASON_NAMES[outcome.reason],
                                                    end, outcome.commit_cycle, outcome.commit_cycle - end))

    def check_latency(self, outcomes):
        """Cycles from the last beat to the commit. Every decision must come
        within 192 cycles, a secured 64-byte CAN PDU's within 160 plus one
        MAC round for each further group of four secured CAN PDUs ending
        with it. Every late decision fails and is counted under its case.
        Returns the errors and a summary by case."""
        errors = []
        latest = {}
        late = defaultdict(list)
        crowds = self.crowded_can(outcomes)
        starts = [start for start, _ in crowds]
        channels = self.channels(outcomes)
        self.frame_blocks(outcomes)
        self.classify(channels)
        stretched = 0
        for outcome in outcomes:
            cycle = getattr(outcome, "commit_cycle", None)
            if outcome.key is None or cycle is None:
                continue
            latency = cycle - outcome.end_cycle
            secured = getattr(outcome, "secured", False)
            native = outcome.source < PORT_ETH0
            kind = "%s from %s%s" % (outcome.kind, "CAN" if native else "eth", ", secured" if secured else "")
            latest[kind] = max(latest.get(kind, 0), latency)
            rounds = 0
            if native and secured:
                # crowded windows that overlap the bound before this PDU's last beat
                first = bisect.bisect_left(starts, outcome.end_cycle - CAN_DECISION_CYCLES - CAN_CROWD_WINDOW + 1)
                rounds = max((groups for start, groups in crowds[first:] if start <= outcome.end_cycle), default=0)
            outcome.rounds = rounds
            stretched += rounds > 0
            if native and secured and outcome.length == CAN_DECISION_LENGTH:
                group = "secured 64-byte CAN PDUs"
                outcome.bound = CAN_DECISION_CYCLES + MAC_ROUND_CYCLES * rounds
                self.env.cover("secured 64-byte CAN PDU under the decision bound")
            else:
                group = "tunnel PDUs" if outcome.kind == "pdu" and not native else "other entries"
                outcome.bound = DECISION_CYCLES + MAC_ROUND_CYCLES * rounds
            outcome.group = group
            if latency > outcome.bound:
                late[group].append((latency, outcome))
        self.env.log.info("%d decisions behind crowded CAN PDUs", stretched)
        for kind, latency in sorted(latest.items()):
            self.env.log.info("decision latency, %s: at most %d cycles", kind, latency)
        decided = [outcome for entries in channels.values() for outcome in entries]
        shared = defaultdict(set)
        for outcome in decided:
            if getattr(outcome, "verified", False):
                shared[outcome.state_idx].add(channel_of(outcome.source))
        shared = {index: users for index, users in shared.items() if len(users) > 1}
        if shared:
            self.env.log.info("secured states verified in several channels: %s", ", ".join(
                "%d in %s" % (index, sorted(users)) for index, users in sorted(shared.items())))
        for case in (LANES_CASE, REQUEST_CASE, BEHIND_CASE):
            self.env.log.info("decisions in case %s: %d", case, sum(outcome.case == case for outcome in decided))

        frames = defaultdict(list)
        for outcome in outcomes:
            if outcome.kind == "pdu" and outcome.source >= PORT_ETH0:
                frames[outcome.source, outcome.end_cycle].append(outcome)
        shown = []
        for latency, outcome in sorted(late["tunnel PDUs"], key=lambda pair: pair[1].end_cycle):
            frame = (outcome.source, outcome.end_cycle)
            if frame in shown or len(shown) == 4:
                continue
            shown.append(frame)
            pdus = ["%s%s %dB %s %d/%s" % ("state %d" % pdu.state_idx if pdu.state_idx is not None else "no route",
                                           " secured" if getattr(pdu, "secured", False) else "", pdu.length,
                                           REASON_NAMES[pdu.reason], getattr(pdu, "commit_cycle", 0) - pdu.end_cycle,
                                           getattr(pdu, "bound", "-"))
                    for pdu in frames[frame]]
            self.env.log.info("late tunnel frame: source %d, last beat in cycle %d, %s MAC blocks against %s "
                              "served, PDUs (state, length, outcome, cycles to commit/bound): %s", outcome.source,
                              outcome.end_cycle, *getattr(outcome, "frame_blocks", ("-", "-")), "; ".join(pdus))

        every = sorted((pair for pairs in late.values() for pair in pairs), key=lambda pair: pair[1].end_cycle)
        unexplained = [outcome for _, outcome in every if outcome.case == NO_CASE]
        for outcome in unexplained[:REDUCED_CASES]:
            self.env.log.info("late decision in no case: %s",
                              self.reduce(outcome, channels[channel_of(outcome.source)], channels))
        for group in ("tunnel PDUs", "secured 64-byte CAN PDUs", "other entries"):
            if not late[group]:
                continue
            latency, outcome = max(late[group], key=lambda pair: pair[0] - pair[1].bound)
            errors.append("%d %s decided after their bound, the worst %d cycles after the last beat against %d "
                          "(source %d, last beat in cycle %d, %s, case: %s)"
                          % (len(late[group]), group, latency, outcome.bound, outcome.source, outcome.end_cycle,
                             REASON_NAMES[outcome.reason], outcome.case))

        cases = []
        for case in (LANES_CASE, REQUEST_CASE, BEHIND_CASE, NO_CASE):
            chosen = [(latency, outcome) for latency, outcome in every if outcome.case == case]
            if chosen:
                latency, outcome = max(chosen, key=lambda pair: pair[0] - pair[1].bound)
                groups = defaultdict(int)
                for _, other in chosen:
                    groups[other.group] += 1
                cases.append("%s: %d (%s), worst %d cycles against %d" % (
                    case, len(chosen), ", ".join("%d %s" % (number, group) for group, number in groups.items()),
                    latency, outcome.bound))
        summary = "%d decisions after their bound, by case: %s" % (len(every), "; ".join(cases))
        return errors, summary

    async def unexpected_drops(self):
        """Sources of the drops for buffer full and reorder queue full that
        the drop log still holds; the model never predicts these."""
        env = self.env
        seen = defaultdict(int)
        count = await env.read(REG_LOG_COUNT, check=False)
        for _ in range(count):
            await env.write(REG_LOG_POP, 0)
            entry = await env.read(REG_LOG_ENTRY0, check=False)
            reason = entry >> 4 & 0xF
            if reason in (RSN_BUF_FULL, RSN_ROQ_FULL):
                seen[REASON_NAMES[reason], entry >> 8 & 0x1F] += 1
        env.model.log.clear()
        if not seen:
            return []
        return ["drop log: %s" % ", ".join("%d %s from source %d" % (number, reason, source)
                                           for (reason, source), number in sorted(seen.items()))]

    async def finish(self):
        env, reader = self.env, self.reader
        env.log.info("traffic ended at %.0f ns", sim_ns())
        await env.drain(limit_ns=400000)
        await ClockCycles(self.dut.clk, 400)
        reader.indices = sorted(self.states | {0})
        await reader.snapshot()
        await reader.read_all()
        await reader.snapshot()
        await reader.read_all()

        env.log.info("drained at %.0f ns", sim_ns())
        sent = {name: value for name, value in self.counts.totals().items()
                if name[0] in ("tx_frames", "tx_bytes")}
        errors = await env.check_traffic(allow_tx_drops=True)
        outcomes = env.last_board.outcomes
        errors += self.check_release(outcomes, env.last_board)
        errors += self.check_release_timing()
        late, summary = self.check_latency(outcomes)
        # A key dropped for a full reorder queue never commits, which puts
        # every later commit of its source out of step with the model. No
        # queue depth is given to judge such a drop by, so each one fails.
        full_drops = await env.read(drop_cnt_reg(RSN_ROQ_FULL), check=False)
        if full_drops:
            errors.append("%d keys dropped for a full reorder queue, for which no queue depth is given"
                          % full_drops)
        else:
            errors += self.watch.errors[:20]
        totals = self.counts.totals()
        totals.update(sent)
        errors += reader.compare(totals, self.counts.route, self.counts.route_either,
                                 lambda index: self._route_story(index, outcomes))
        for index in sorted(self.states):
            errors += await self.check_state(index)
        if errors or late:
            errors += await self.unexpected_drops()

        for outcome in outcomes:
            env.cover("%s %s" % (outcome.kind, REASON_NAMES[outcome.reason]))
        env.cover("transmit drops", sum(env.tx_missing))
        accepted = sum(outcome.reason == RSN_NONE for outcome in outcomes)
        if accepted < len(outcomes) // 4:
            errors.append("test construction: %d of %d outcomes accepted" % (accepted, len(outcomes)))
        env.log.info("%d outcomes, %d accepted, %d routes, %d snapshots", len(outcomes), accepted,
                     len(self.states), reader.snapshots)

        # the decision bound fails apart from every other check, and only
        # when they pass, so that its message tells it from them
        for error in late:
            env.log.error(error)
        env.finish(self.errors + errors)
        if late:
            raise AssertionError("decision bound: " + summary)
