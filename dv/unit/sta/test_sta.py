import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from sta_model import (
    ACTION_FIELDS,
    CELL_IDX_W,
    CHAN_CAN,
    ENQ_FIELDS,
    FRAC_W,
    FRESH_BITS_W,
    FRESH_LEN_W,
    FRESH_MASK,
    HIT_DEFAULT,
    HIT_EXACT,
    HIT_NONE,
    HIT_TERN,
    KEY_W,
    LEN_W,
    MAC_LEN_W,
    NUM_CAN,
    NUM_CHAN,
    NUM_PROF,
    NUM_STATE,
    RATE_BUCKET_BYTES,
    RATE_BUCKET_PDUS,
    RATE_BURST_W,
    RATE_COST_W,
    RATE_INTERVAL,
    RATE_MODE_W,
    RATE_OFF,
    REASON_W,
    ROQ_DEPTH,
    ROQ_IDX_W,
    RSN_BUF_FULL,
    RSN_FRESHNESS,
    RSN_INVALID_KEY,
    RSN_LENGTH,
    RSN_MAC,
    RSN_NO_ROUTE,
    RSN_NONE,
    RSN_RATE,
    RSN_REPLACED,
    RSN_ROQ_FULL,
    RSN_RX_ERROR,
    RSN_SHORT_SECURED,
    RSN_TUN_FORMAT,
    ST_OP_INIT,
    ST_OP_READ,
    STAMP_W,
    TYPE_CAN,
    TYPE_ETH,
    TYPE_UDP,
    WINDOW_W,
    Entry,
    Profile,
    SecPdu,
    SecProfile,
    StateModel,
    candidate,
    channel_of_source,
    commit,
    is_secured,
    make_key,
    pack,
    rate_cost,
    rate_time,
    received_bits,
    unpack,
)

LOOKUP_LATENCY = 8
# from the last message or result of an entry to its outcome: the registered
# ready check, the commit select and eight pipeline stages
MIN_COMMIT_LATENCY = 10
INIT_TIMEOUT = 6000
HOT_STATE = [3, 4, NUM_STATE - 1]


class Traffic:
    """Message rates of one channel."""

    def __init__(self, key=0.0, pdu=0.0, end=0.0):
        self.key = key
        self.pdu = pdu
        self.end = end
        self.hold_end = False
        self.force_end = False
        self.empty_end = 0.01
        self.atomic = 0.0
        self.key_limit = None


class Channel:
    def __init__(self, chan):
        self.chan = chan
        self.depth = ROQ_DEPTH[chan]
        self.allocated = 0
        self.pending = deque()  # allocated, not yet committed
        self.to_lookup = deque()
        self.no_pdu = deque()
        self.open = []
        self.script = deque()
        self.traffic = Traffic()


@dataclass
class Scripted:
    """An entry sent whole in one cycle, with a chosen lookup result.

    An entry with close False leaves its frame open for the next one, and a
    spec without a key only sends the end message of the open frame.
    """

    key: int
    start: int
    pdu: tuple
    end: tuple
    hit: int
    action: int
    sec: SecPdu = None
    close: bool = True
    frac: int = 0


class MacUnit:
    """Port behaviour of the MAC unit.

    Each channel has a number of lanes, taken by a request and freed by its
    result, so room falls only through requests. The candidate comes a few
    cycles after the request and never after the result, and results come
    after a random latency, in any order, at most one of each per cycle.
    A chained request takes as its reference the value for the next PDU of
    the open request it names, so its candidate comes only after that one.
    The source must still be open and must not have sent its candidate
    before the cycle in which the chained request was picked, because the
    MAC unit gives up the source's lane a few cycles after that candidate.
    """

    def __init__(self, bench):
        self.bench = bench
        self.lanes = [4] * NUM_CHAN
        self.busy = [0] * NUM_CHAN
        self.latency = (12, 150)
        self.cand_delay = (3, 16)
        self.open = {}
        self.cands = []
        self.results = []
        self.room = 0
        self.seq = 0
        self.last_seq = -1
        self.requests = 0
        self.replays = 0
        self.early_replays = 0
        self.out_of_order = 0
        self.room_waits = 0
        self.unusable = 0
        self.chained = 0
        self.request_cycles = {}

    def drive_room(self):
        room = 0
        for chan in range(NUM_CHAN):
            if self.busy[chan] < self.lanes[chan]:
                room |= 1 << chan
        self.room = room
        self.bench.dut.mac_req_room.value = room

    def accept(self):
        bench = self.bench
        dut = bench.dut
        chan = int(dut.sta_mac_req_chan.value)
        tag = int(dut.sta_mac_req_tag.value)
        replay = int(dut.sta_mac_req_replay.value)
        if chan >= NUM_CHAN or tag >> ROQ_IDX_W != chan:
            bench.error(f"MAC request on channel {chan} with tag {tag:#x}")
            return
        if not (self.room >> chan) & 1:
            bench.error(f"MAC request on channel {chan} without room")
        if tag in self.open:
            bench.error(f"second MAC request for tag {tag:#x} while one is open")
            return
        index = tag & ((1 << ROQ_IDX_W) - 1)
        entry = next((e for e in bench.chans[chan].pending if e.index == index), None)
        if entry is None or entry.hit is None or entry.pdu is None or not is_secured(entry):
            bench.error(f"MAC request for channel {chan} entry {index}, not a secured PDU")
            return
        action = unpack(entry.action, ACTION_FIELDS)
        sec = bench.sec_profiles[action["sec_prof"]]
        seen = {
            "handle": int(dut.sta_mac_req_handle.value),
            "len": int(dut.sta_mac_req_len.value),
            "mac_len": int(dut.sta_mac_req_mac_len.value),
            "fresh_len": int(dut.sta_mac_req_fresh_len.value),
            "fresh_bits": int(dut.sta_mac_req_fresh_bits.value),
            "window": int(dut.sta_mac_req_window.value),
            "key_idx": int(dut.sta_mac_req_key_idx.value),
            "data_id": int(dut.sta_mac_req_data_id.value),
        }
        want = {
            "handle": entry.pdu[1],
            "len": entry.pdu[2],
            "mac_len": sec.mac_len,
            "fresh_len": sec.fresh_len,
            "fresh_bits": sec.fresh_bits,
            "window": sec.window,
            "key_idx": action["key_idx"],
            "data_id": action["data_id"],
        }
        if seen != want:
            bench.error(f"channel {chan} entry {index}: MAC request {seen}, expected {want}")
        if replay != (entry.mac_requests > 0):
            bench.error(f"channel {chan} entry {index}: replay bit {replay} on request "
                        f"{entry.mac_requests + 1}")
        entry.mac_requests += 1
        if entry.first_request is None:
            entry.first_request = bench.cycle
        self.requests += 1
        self.replays += replay
        # a replay for an entry behind the oldest one of its channel is a re-prediction
        self.early_replays += replay and entry is not bench.chans[chan].pending[0]
        self.busy[chan] += 1
        self.request_cycles.setdefault((chan, index), []).append(bench.cycle)

        latency = random.randint(*self.latency)
        record = {
            "tag": tag,
            "chan": chan,
            "entry": entry,
            "sec": sec,
            "action": action,
            "replay": replay,
            "ref": None,
            "next": None,
            "source": None,
            "seq": self.seq,
            "cand_sent": False,
            "cand_cycle": None,
            "due": bench.cycle + latency,
        }
        self.seq += 1
        cand_due = bench.cycle + min(latency, random.randint(*self.cand_delay))
        if int(dut.sta_mac_req_chain.value):
            prev = int(dut.sta_mac_req_prev.value)
            source = self.open.get((chan << ROQ_IDX_W) | prev)
            self.chained += 1
            if source is None:
                bench.error(f"channel {chan} entry {index}: chained to entry {prev} without an "
                            "open request")
                self.resolve(record, int(dut.sta_mac_req_ref.value))
            else:
                if source["cand_sent"] and source["cand_cycle"] < bench.cycle - 1:
                    bench.error(f"channel {chan} entry {index}: chained to entry {prev}, whose "
                                f"candidate went out in cycle {source['cand_cycle']}, before the "
                                f"request of cycle {bench.cycle - 1}")
                record["source"] = source
        else:
            self.resolve(record, int(dut.sta_mac_req_ref.value))
        self.open[tag] = record
        self.cands.append((cand_due, record))
        self.results.append(record)

    def resolve(self, record, ref):
        bench = self.bench
        entry = record["entry"]
        sec = record["sec"]
        action = record["action"]
        bits = sec.fresh_bits
        fresh = candidate(ref, received_bits(entry.sec.value, bits), bits)
        short = entry.pdu[2] < sec.fresh_len + sec.mac_len
        invalid = action["key_idx"] not in bench.keys_loaded
        in_window = (fresh - ref) & FRESH_MASK <= sec.window
        passed = not short and not invalid and fresh == entry.sec.value and not entry.sec.damaged
        if short:
            reason = RSN_SHORT_SECURED
        elif invalid:
            reason = RSN_INVALID_KEY
        elif not in_window:
            reason = RSN_FRESHNESS
        elif not passed:
            reason = RSN_MAC
        else:
            reason = RSN_NONE
        use = not short and not invalid and in_window
        self.unusable += not use
        record.update(ref=ref, fresh=fresh, use=use, next=fresh if use else ref, reason=reason)
        record["pass"] = passed

    def step(self):
        bench = self.bench
        dut = bench.dut
        # room for the coming edge, where the visible request is taken
        self.drive_room()
        if int(dut.sta_mac_req_valid.value):
            self.accept()
        if self.room != (1 << NUM_CHAN) - 1:
            self.room_waits += 1

        dut.mac_cand_valid.value = 0
        for _, record in self.cands:
            source = record["source"]
            if record["ref"] is None and source["cand_sent"]:
                self.resolve(record, source["next"])
        due = [item for item in self.cands if item[0] <= bench.cycle and item[1]["ref"] is not None]
        if due:
            item = min(due, key=lambda pair: pair[0])
            self.cands.remove(item)
            record = item[1]
            record["cand_sent"] = True
            record["cand_cycle"] = bench.cycle
            dut.mac_cand_valid.value = 1
            dut.mac_cand_chan.value = record["chan"]
            dut.mac_cand_tag.value = record["tag"]
            dut.mac_cand_fresh.value = record["fresh"]
            dut.mac_cand_use.value = int(record["use"])
            dut.mac_cand_next.value = record["next"]

        dut.mac_res_valid.value = 0
        ready = [r for r in self.results if r["due"] <= bench.cycle and r["cand_sent"]]
        if ready:
            record = random.choice(ready)
            self.results.remove(record)
            del self.open[record["tag"]]
            if record["seq"] < self.last_seq:
                self.out_of_order += 1
            self.last_seq = max(self.last_seq, record["seq"])
            entry = record["entry"]
            entry.mac_results += 1
            entry.last_input = max(entry.last_input, bench.cycle)
            self.busy[record["chan"]] -= 1
            dut.mac_res_valid.value = 1
            dut.mac_res_chan.value = record["chan"]
            dut.mac_res_tag.value = record["tag"]
            dut.mac_res_replay.value = record["replay"]
            dut.mac_res_pass.value = int(record["pass"])
            dut.mac_res_reason.value = record["reason"]
            dut.mac_res_fresh.value = record["fresh"]
            dut.mac_res_ref.value = record["ref"]


class Command:
    def __init__(self, op, index, fresh, rate_time):
        self.op = op
        self.index = index
        self.fresh = fresh
        self.rate_time = rate_time


class RouteCounts:
    """Route counters in two banks, as the interface specification defines
    them: an outcome with a lookup hit counts in the live bank, a swap makes
    the other bank live without clearing it, and a read returns and clears a
    route's counts in the shadow bank."""

    def __init__(self):
        self.banks = [{}, {}]
        self.live = 0
        self.totals = {}
        self.read_sums = {}
        self.swaps = 0
        self.reads = 0
        self.nonzero_reads = 0
        self.swap_wanted = False
        self.swap_open = False
        self.read_queue = deque()
        self.read_open = None

    def count(self, index, accept):
        half = 0 if accept else 1
        for table in (self.banks[self.live], self.totals):
            pair = table.setdefault(index, [0, 0])
            pair[half] = (pair[half] + 1) & 0xFFFFFFFF

    def swap(self):
        self.live ^= 1
        self.swaps += 1

    def take(self, index):
        pair = self.banks[self.live ^ 1].pop(index, [0, 0])
        total = self.read_sums.setdefault(index, [0, 0])
        total[0] += pair[0]
        total[1] += pair[1]
        return tuple(pair)

    def unread(self):
        return {index for bank in self.banks for index, pair in bank.items() if any(pair)}


class StaBench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.chans = [Channel(chan) for chan in range(NUM_CHAN)]
        self.state = StateModel()
        self.errors = []
        self.responses = deque()
        self.lk_stall = 0.05
        self.st_rate = 0.0
        self.st_ops = [ST_OP_INIT, ST_OP_READ]
        self.st_current = None
        self.st_issued = deque()
        self.state_pool = HOT_STATE
        self.hot_share = 0.7
        self.wrong_gen = 0.08
        self.sec_share = 0.08
        self.no_hit_share = 0.08
        self.commits = 0
        self.accepts = 0
        self.reasons = {}
        self.st_reads = 0
        self.st_inits = 0
        self.ev_run = 0
        self.max_ev_run = 0
        self.slot_run = 0
        self.max_slot_run = 0
        self.same_state_back_to_back = 0
        self.init_then_commit = [0, 0, 0]
        self.recent_slots = deque(maxlen=3)
        self.last_ev = None
        self.lk_sent = 0
        self.stall_cycles = 0
        self.lk_hold = False
        self.profiles = [Profile() for _ in range(NUM_PROF)]
        self.stamp_fn = lambda chan: random.getrandbits(STAMP_W)
        self.init_time_fn = lambda: random.getrandbits(64)
        self.prof_of_state = None
        self.rate_kinds = {}
        self.outcomes = []
        self.last_read = None
        self.mac = MacUnit(self)
        self.sec_profiles = [SecProfile() for _ in range(NUM_PROF)]
        self.keys_loaded = set(range(64))
        self.sender = {}
        self.sender_kinds = (0.6, 0.12, 0.05, 0.1)
        self.fresh_checked = 0
        self.pdu_len_fn = lambda: random.randrange(1 << LEN_W)
        self.counts = RouteCounts()
        self.snap_rate = 0.0
        self.count_read_rate = 0.0

    def set_sec_profile(self, index, profile):
        self.sec_profiles[index] = profile
        fields = [
            ("cfg_sec_mac_len", "mac_len", MAC_LEN_W),
            ("cfg_sec_fresh_len", "fresh_len", FRESH_LEN_W),
            ("cfg_sec_fresh_bits", "fresh_bits", FRESH_BITS_W),
            ("cfg_sec_window", "window", WINDOW_W),
        ]
        for port, name, width in fields:
            word = 0
            for prof, value in enumerate(self.sec_profiles):
                word |= getattr(value, name) << (prof * width)
            getattr(self.dut, port).value = word

    def random_sec_profiles(self):
        for prof in range(1, NUM_PROF):
            fresh_len = random.randrange(5)
            window = random.choice([1, 2, 3, 16, 200, (1 << 32) - 1, random.getrandbits(32)])
            self.set_sec_profile(
                prof,
                SecProfile(
                    mac_len=random.randint(3, 16),
                    fresh_len=fresh_len,
                    fresh_bits=random.randint(0, 8 * fresh_len),
                    window=window,
                ),
            )

    def sender_pdu(self, state_idx, prof):
        """Next PDU of a route's sender: the next value mostly, sometimes a
        skip, a value beyond the window, a damaged MAC or an old value."""
        sec = self.sec_profiles[prof]
        base = self.sender.get(state_idx, self.state.fresh(state_idx))
        nxt, skip, far, damaged = self.sender_kinds
        roll = random.random()
        if roll < nxt:
            value = (base + 1) & FRESH_MASK
            self.sender[state_idx] = value
            return SecPdu(value)
        roll -= nxt
        if roll < skip:
            value = (base + random.randint(2, max(2, min(sec.window, 1 << 20)))) & FRESH_MASK
            self.sender[state_idx] = value
            return SecPdu(value)
        roll -= skip
        if roll < far:
            return SecPdu((base + sec.window + random.randint(1, 50)) & FRESH_MASK)
        roll -= far
        if roll < damaged:
            return SecPdu((base + 1) & FRESH_MASK, damaged=True)
        return SecPdu((base - random.randint(0, 3)) & FRESH_MASK)

    def set_profile(self, index, profile):
        self.profiles[index] = profile
        mode = cost = burst = 0
        for prof, value in enumerate(self.profiles):
            mode |= value.mode << (prof * RATE_MODE_W)
            cost |= value.cost << (prof * RATE_COST_W)
            burst |= value.burst << (prof * RATE_BURST_W)
        self.dut.cfg_rate_mode.value = mode
        self.dut.cfg_rate_cost.value = cost
        self.dut.cfg_rate_burst.value = burst

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # stimulus

    def random_key(self, chan):
        if chan == CHAN_CAN:
            ide = random.getrandbits(1)
            ident = random.getrandbits(29) if ide else random.getrandbits(11)
            return make_key(TYPE_CAN, random.randrange(NUM_CAN), (ide << 29) | ident)
        kind = random.choice([TYPE_ETH, TYPE_ETH, TYPE_UDP, TYPE_CAN])
        source = NUM_CAN + chan
        if kind == TYPE_CAN:
            return make_key(TYPE_CAN, source, random.getrandbits(34))
        return make_key(kind, source, (random.getrandbits(12) << 16) | random.getrandbits(16))

    def random_pdu(self):
        roll = random.random()
        handle = random.getrandbits(CELL_IDX_W)
        length = self.pdu_len_fn()
        if roll < 0.85:
            return (1, handle, length, RSN_NONE)
        if roll < 0.90:
            return (0, handle, length, RSN_NONE)
        reason = random.choice([RSN_BUF_FULL, RSN_LENGTH, RSN_RX_ERROR, RSN_TUN_FORMAT])
        return (random.getrandbits(1), handle, length, reason)

    @staticmethod
    def random_end():
        stamp = random.getrandbits(STAMP_W)
        if random.random() < 0.85:
            return (RSN_NONE, stamp)
        return (random.choice([RSN_RX_ERROR, RSN_TUN_FORMAT, RSN_LENGTH, RSN_ROQ_FULL]), stamp)

    def random_action(self):
        if random.random() < self.hot_share:
            state_idx = random.choice(self.state_pool)
        else:
            state_idx = random.randrange(NUM_STATE)
        gen = self.state.gen(state_idx)
        if random.random() < self.wrong_gen:
            gen = (gen + random.randrange(1, 16)) % 16
        roll = random.random()
        if roll < 0.05:
            dest = 0
        elif roll < 0.15:
            dest = random.getrandbits(NUM_CAN) | 1
        else:
            dest = random.getrandbits(20) | (1 << random.randrange(20))
        fields = {name: random.getrandbits(width) for name, (_, width) in ACTION_FIELDS.items()}
        fields.update(dest=dest, state_idx=state_idx, gen=gen)
        if self.prof_of_state is not None:
            fields["rate_prof"] = self.prof_of_state(state_idx)
        if random.random() >= self.sec_share:
            fields["sec_prof"] = 0
        return pack(fields, ACTION_FIELDS)

    def random_hit(self):
        if random.random() < self.no_hit_share:
            return HIT_NONE
        return random.choice([HIT_EXACT, HIT_TERN, HIT_DEFAULT])

    def drive_ingress(self, room):
        key_valid = pdu_valid = end_valid = 0
        keys = pdu_hv = pdu_handle = pdu_len = pdu_reason = 0
        end_reason = end_stamp = key_stamp = key_frac = 0
        for ch in self.chans:
            chan = ch.chan
            traffic = ch.traffic
            if ch.script:
                spec = ch.script[0]
                if spec.key is None and not ch.no_pdu:
                    ch.script.popleft()
                    for entry in ch.open:
                        entry.end = spec.end
                        entry.last_input = max(entry.last_input, self.cycle)
                    ch.open = []
                    end_valid |= 1 << chan
                    end_reason |= spec.end[0] << (chan * REASON_W)
                    end_stamp |= spec.end[1] << (chan * STAMP_W)
                elif spec.key is not None and (room >> chan) & 1 and not ch.no_pdu:
                    ch.script.popleft()
                    entry = Entry(chan=chan, index=ch.allocated % ch.depth, key=spec.key)
                    entry.start = spec.start
                    entry.frac = spec.frac
                    entry.pdu = spec.pdu
                    entry.sec = spec.sec
                    entry.preset = (spec.hit, spec.action)
                    entry.last_input = self.cycle
                    entry.arrived = self.cycle
                    ch.allocated += 1
                    ch.pending.append(entry)
                    ch.to_lookup.append(entry)
                    handle_valid, handle, length, reason = spec.pdu
                    key_valid |= 1 << chan
                    keys |= spec.key << (chan * KEY_W)
                    key_stamp |= spec.start << (chan * STAMP_W)
                    key_frac |= spec.frac << (chan * FRAC_W)
                    pdu_valid |= 1 << chan
                    pdu_hv |= handle_valid << chan
                    pdu_handle |= handle << (chan * CELL_IDX_W)
                    pdu_len |= length << (chan * LEN_W)
                    pdu_reason |= reason << (chan * REASON_W)
                    if spec.close:
                        for other in ch.open + [entry]:
                            other.end = spec.end
                            other.last_input = max(other.last_input, self.cycle)
                        ch.open = []
                        end_valid |= 1 << chan
                        end_reason |= spec.end[0] << (chan * REASON_W)
                        end_stamp |= spec.end[1] << (chan * STAMP_W)
                    else:
                        ch.open.append(entry)
                continue
            atomic = (
                not ch.no_pdu
                and not ch.open
                and not traffic.hold_end
                and random.random() < traffic.atomic
            )
            want_key = atomic or random.random() < traffic.key
            if traffic.key_limit is not None and ch.allocated >= traffic.key_limit:
                want_key = False
            if (room >> chan) & 1 and want_key:
                key = self.random_key(chan)
                entry = Entry(chan=chan, index=ch.allocated % ch.depth, key=key)
                entry.start = self.stamp_fn(chan)
                entry.frac = random.getrandbits(FRAC_W)
                ch.allocated += 1
                ch.pending.append(entry)
                ch.to_lookup.append(entry)
                ch.no_pdu.append(entry)
                ch.open.append(entry)
                key_valid |= 1 << chan
                keys |= key << (chan * KEY_W)
                key_stamp |= entry.start << (chan * STAMP_W)
                key_frac |= entry.frac << (chan * FRAC_W)
            else:
                atomic = False

            if ch.no_pdu and (atomic or random.random() < traffic.pdu):
                entry = ch.no_pdu.popleft()
                entry.pdu = self.random_pdu()
                entry.last_input = max(entry.last_input, self.cycle)
                handle_valid, handle, length, reason = entry.pdu
                pdu_valid |= 1 << chan
                pdu_hv |= handle_valid << chan
                pdu_handle |= handle << (chan * CELL_IDX_W)
                pdu_len |= length << (chan * LEN_W)
                pdu_reason |= reason << (chan * REASON_W)

            end = None
            if ch.open and not ch.no_pdu and not traffic.hold_end:
                if atomic or traffic.force_end or random.random() < traffic.end:
                    end = self.random_end()
                    for entry in ch.open:
                        entry.end = end
                        entry.last_input = max(entry.last_input, self.cycle)
                    ch.open = []
            elif not ch.open and random.random() < traffic.empty_end:
                end = self.random_end()
            traffic.force_end = False
            if end is not None:
                end_valid |= 1 << chan
                end_reason |= end[0] << (chan * REASON_W)
                end_stamp |= end[1] << (chan * STAMP_W)

        dut = self.dut
        dut.ing_key_valid.value = key_valid
        dut.ing_key.value = keys
        dut.ing_key_stamp.value = key_stamp
        dut.ing_key_frac.value = key_frac
        dut.ing_pdu_valid.value = pdu_valid
        dut.ing_pdu_handle_valid.value = pdu_hv
        dut.ing_pdu_handle.value = pdu_handle
        dut.ing_pdu_len.value = pdu_len
        dut.ing_pdu_reason.value = pdu_reason
        dut.ing_end_valid.value = end_valid
        dut.ing_end_reason.value = end_reason
        dut.ing_end_stamp.value = end_stamp

    def drive_lookup(self):
        dut = self.dut
        ready = 0 if self.lk_hold or random.random() < self.lk_stall else 1
        dut.lkp_lk_ready.value = ready
        if not ready:
            self.stall_cycles += 1
        if int(dut.sta_lk_valid.value) and ready:
            tag = int(dut.sta_lk_tag.value)
            key = int(dut.sta_lk_key.value)
            chan = tag >> ROQ_IDX_W
            index = tag & ((1 << ROQ_IDX_W) - 1)
            if chan >= NUM_CHAN or not self.chans[chan].to_lookup:
                self.error(f"unexpected lookup tag {tag:#x}")
            else:
                entry = self.chans[chan].to_lookup.popleft()
                if index != entry.index or key != entry.key:
                    self.error(
                        f"channel {chan} lookup entry {index} key {key:#x}, "
                        f"expected entry {entry.index} key {entry.key:#x}"
                    )
                self.responses.append((self.cycle + LOOKUP_LATENCY, tag, entry))
                self.lk_sent += 1

        if self.responses and self.responses[0][0] <= self.cycle:
            _, tag, entry = self.responses.popleft()
            preset = getattr(entry, "preset", None)
            if preset is None:
                entry.hit = self.random_hit()
                entry.action = self.random_action()
                if is_secured(entry):
                    action = unpack(entry.action, ACTION_FIELDS)
                    entry.sec = self.sender_pdu(action["state_idx"], action["sec_prof"])
            else:
                entry.hit, entry.action = preset
            entry.last_input = max(entry.last_input, self.cycle)
            dut.lkp_rsp_valid.value = 1
            dut.lkp_rsp_tag.value = tag
            dut.lkp_rsp_hit.value = entry.hit
            dut.lkp_rsp_action.value = entry.action
        else:
            dut.lkp_rsp_valid.value = 0

    def drive_state(self):
        dut = self.dut
        if self.st_current is None and random.random() < self.st_rate:
            if random.random() < self.hot_share:
                index = random.choice(self.state_pool)
            else:
                index = random.randrange(NUM_STATE)
            op = random.choice(self.st_ops)
            self.st_current = Command(op, index, random.getrandbits(64), self.init_time_fn())
        if self.st_current is None:
            dut.csr_st_valid.value = 0
            return
        cmd = self.st_current
        dut.csr_st_valid.value = 1
        dut.csr_st_op.value = cmd.op
        dut.csr_st_index.value = cmd.index
        dut.csr_st_fresh.value = cmd.fresh
        dut.csr_st_rate_time.value = cmd.rate_time
        if int(dut.sta_st_ready.value):
            self.st_issued.append(cmd)
            self.st_current = None

    # checking

    def check_outputs(self):
        dut = self.dut
        ev_valid = int(dut.sta_ev_valid.value)
        out_valid = int(dut.sta_out_valid.value)
        ref_valid = int(dut.sta_ref_valid.value)
        st_done = int(dut.sta_st_done.value)

        if st_done and ev_valid:
            self.error("a commit and a state command in one slot")

        busy = ev_valid or st_done
        self.slot_run = self.slot_run + 1 if busy else 0
        self.max_slot_run = max(self.max_slot_run, self.slot_run)
        self.ev_run = self.ev_run + 1 if ev_valid else 0
        self.max_ev_run = max(self.max_ev_run, self.ev_run)

        if st_done:
            self.check_state_done()

        self.check_counts()

        if not ev_valid:
            if not st_done:
                self.recent_slots.append(None)
            if out_valid or ref_valid:
                self.error("outcome ports valid without a commit event")
            return

        source = int(dut.sta_ev_source.value)
        chan = channel_of_source(source)
        ch = self.chans[chan]
        if not ch.pending:
            self.error(f"commit on channel {chan} with nothing allocated")
            return
        entry = ch.pending.popleft()
        if not entry.complete():
            self.error(f"channel {chan} entry {entry.index} committed before it was complete")
            return
        if self.cycle - entry.last_input < MIN_COMMIT_LATENCY:
            self.error(
                f"channel {chan} entry {entry.index} committed {self.cycle - entry.last_input} "
                "cycles after its last input"
            )
        if entry.mac_requests != entry.mac_results:
            self.error(f"channel {chan} entry {entry.index} committed with a MAC request open")
        expected = commit(entry, self.state, self.profiles, self.sec_profiles, self.keys_loaded)
        self.commits += 1
        self.accepts += expected.accept
        self.reasons[expected.reason] = self.reasons.get(expected.reason, 0) + 1
        if expected.rate is not None:
            mode = self.profiles[unpack(entry.action, ACTION_FIELDS)["rate_prof"]].mode
            kind = (mode, expected.rate.kind)
            self.rate_kinds[kind] = self.rate_kinds.get(kind, 0) + 1
        self.outcomes.append((entry, int(dut.sta_ev_reason.value), expected))

        seen = (
            int(dut.sta_ev_accept.value),
            int(dut.sta_ev_reason.value),
            source,
            int(dut.sta_ev_state_idx.value),
        )
        want = (int(expected.accept), expected.reason, expected.source, expected.state_idx)
        if seen != want:
            self.error(f"channel {chan} entry {entry.index}: event {seen}, expected {want}")

        if out_valid != int(expected.accept):
            self.error(f"channel {chan} entry {entry.index}: out valid {out_valid}")
        elif out_valid:
            seen = (
                int(dut.sta_out_dest.value),
                int(dut.sta_out_entry.value),
                int(dut.sta_out_delayed.value),
                int(dut.sta_out_delay_class.value),
                int(dut.sta_out_stamp.value),
            )
            want = (
                expected.dest,
                expected.entry,
                expected.delayed,
                expected.delay_class,
                expected.stamp,
            )
            if seen != want:
                detail = ""
                if seen[1] != want[1]:
                    detail = f" entry {unpack(seen[1], ENQ_FIELDS)} vs {unpack(want[1], ENQ_FIELDS)}"
                self.error(f"channel {chan} entry {entry.index}: out {seen}, expected {want}{detail}")

        if ref_valid != (expected.ref is not None):
            self.error(f"channel {chan} entry {entry.index}: ref valid {ref_valid}")
        elif ref_valid:
            seen = (int(dut.sta_ref_handle.value), int(dut.sta_ref_count.value))
            if seen != expected.ref:
                self.error(f"channel {chan} entry {entry.index}: ref {seen}, expected {expected.ref}")

        # coverage of same-index operations close together in the pipeline
        hit = entry.hit != HIT_NONE
        if hit:
            self.counts.count(unpack(entry.action, ACTION_FIELDS)["state_idx"], expected.accept)
        state_idx = unpack(entry.action, ACTION_FIELDS)["state_idx"]
        if hit and self.last_ev == (self.cycle - 1, state_idx):
            self.same_state_back_to_back += 1
        self.last_ev = (self.cycle, state_idx) if hit else None
        if hit:
            for distance, slot in enumerate(reversed(self.recent_slots)):
                if slot == ("init", state_idx):
                    self.init_then_commit[distance] += 1
        self.recent_slots.append(("commit", state_idx) if hit else None)

    def check_counts(self):
        """Swaps and counter reads. A swap pulse comes with the first commit
        event that counts in the new bank, so it is taken before the event."""
        dut = self.dut
        counts = self.counts
        if int(dut.sta_cnt_swap.value):
            if not counts.swap_open:
                self.error("bank swap without a snapshot request")
            counts.swap_open = False
            counts.swap()
        if int(dut.sta_cnt_rd_done.value):
            if counts.read_open is None:
                self.error("route counter read done without a request")
                return
            index = counts.read_open
            counts.read_open = None
            seen = (int(dut.sta_cnt_rd_accept.value), int(dut.sta_cnt_rd_drop.value))
            want = counts.take(index)
            counts.reads += 1
            counts.nonzero_reads += any(want)
            if seen != want:
                self.error(f"route counters of {index}: read {seen}, expected {want}")

    def drive_counts(self):
        """A snapshot and a counter read never overlap, as the register unit
        ensures through its busy bits."""
        dut = self.dut
        counts = self.counts
        dut.csr_cnt_snap.value = 0
        dut.csr_cnt_rd_valid.value = 0
        if counts.swap_open or counts.read_open is not None:
            return
        if counts.swap_wanted or random.random() < self.snap_rate:
            counts.swap_wanted = False
            counts.swap_open = True
            dut.csr_cnt_snap.value = 1
            return
        if not counts.read_queue and random.random() < self.count_read_rate:
            pool = self.state_pool if random.random() < self.hot_share else range(NUM_STATE)
            counts.read_queue.append(random.choice(pool))
        if counts.read_queue:
            counts.read_open = counts.read_queue.popleft()
            dut.csr_cnt_rd_valid.value = 1
            dut.csr_cnt_rd_index.value = counts.read_open

    async def collect_counts(self):
        """Two snapshots, each followed by a read of every counted route,
        bring every count out of both banks."""
        counts = self.counts
        self.snap_rate = 0.0
        self.count_read_rate = 0.0
        for _ in range(2):
            while counts.swap_open or counts.read_open is not None or counts.read_queue:
                await RisingEdge(self.dut.clk)
            counts.swap_wanted = True
            await RisingEdge(self.dut.clk)
            # index 0 too, where an outcome without a hit would wrongly count
            spare = {0, 1, NUM_STATE - 1}
            counts.read_queue.extend(sorted(counts.unread() | set(counts.totals) | spare))
            for _ in range(40 * len(counts.read_queue) + 100):
                await RisingEdge(self.dut.clk)
                if not counts.read_queue and counts.read_open is None and not counts.swap_open:
                    break
        await ClockCycles(self.dut.clk, 4)
        if counts.unread():
            self.error(f"counts left in the banks of routes {sorted(counts.unread())[:8]}")
        for index, total in counts.totals.items():
            got = counts.read_sums.get(index, [0, 0])
            if got != total:
                self.error(f"route {index}: reads sum to {got}, commits counted {total}")

    def check_state_done(self):
        dut = self.dut
        if not self.st_issued:
            self.error("state command done without a command")
            return
        cmd = self.st_issued.popleft()
        if cmd.op == ST_OP_INIT:
            self.state.init(cmd.index, cmd.fresh, cmd.rate_time)
            self.sender[cmd.index] = cmd.fresh
            self.st_inits += 1
            self.recent_slots.append(("init", cmd.index))
        else:
            seen = (
                int(dut.sta_st_rd_fresh.value),
                int(dut.sta_st_rd_rate_time.value),
                int(dut.sta_st_rd_gen.value),
            )
            want = self.state.get(cmd.index)
            self.last_read = seen
            self.fresh_checked += 1
            if seen != want:
                self.error(f"state read of {cmd.index}: {seen}, expected {want}")
            self.st_reads += 1
            self.recent_slots.append(None)

    # cycle loop

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.check_outputs()
            room = int(dut.sta_room.value)
            self.drive_ingress(room)
            self.drive_lookup()
            self.drive_state()
            self.drive_counts()
            self.mac.step()

    def set_traffic(self, chans, **rates):
        for chan in chans:
            traffic = self.chans[chan].traffic
            for name, value in rates.items():
                setattr(traffic, name, value)

    def idle(self):
        return (
            all(not ch.pending and not ch.script for ch in self.chans)
            and not self.responses
            and not self.mac.open
            and not self.st_issued
            and self.st_current is None
            and self.counts.read_open is None
            and not self.counts.swap_open
        )

    async def drain(self, limit=20000):
        self.st_rate = 0.0
        self.set_traffic(range(NUM_CHAN), key=0.0, pdu=1.0, end=1.0, hold_end=False, atomic=0.0)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.idle():
                break
        await ClockCycles(self.dut.clk, 10)
        for ch in self.chans:
            if ch.pending:
                self.error(f"channel {ch.chan}: {len(ch.pending)} entries never committed")
            if ch.to_lookup:
                self.error(f"channel {ch.chan}: {len(ch.to_lookup)} keys never looked up")
        if self.st_issued:
            self.error(f"{len(self.st_issued)} state commands never finished")

    def report(self):
        self.log.info(
            "cycles %d, commits %d, accepted %d, reasons %s, state reads %d, inits %d, "
            "lookup stalls %d, longest commit run %d, longest slot run %d, "
            "back-to-back same state %d, init then commit at distance 1..3 %s, "
            "rate checks by mode and kind %s, MAC requests %d, replays %d, "
            "re-predictions behind the oldest entry %d, results out of order %d, "
            "cycles with a channel out of room %d, unusable candidates %d",
            self.cycle,
            self.commits,
            self.accepts,
            dict(sorted(self.reasons.items())),
            self.st_reads,
            self.st_inits,
            self.stall_cycles,
            self.max_ev_run,
            self.max_slot_run,
            self.same_state_back_to_back,
            self.init_then_commit,
            dict(sorted(self.rate_kinds.items())),
            self.mac.requests,
            self.mac.replays,
            self.mac.early_replays,
            self.mac.out_of_order,
            self.mac.room_waits,
            self.mac.unusable,
        )
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, seed_offset=0):
    random.seed(cocotb.RANDOM_SEED + seed_offset)
    dut.rst_n.value = 0
    for name in (
        "ing_key_valid",
        "ing_key",
        "ing_key_stamp",
        "ing_key_frac",
        "ing_pdu_valid",
        "ing_pdu_handle_valid",
        "ing_pdu_handle",
        "ing_pdu_len",
        "ing_pdu_reason",
        "ing_end_valid",
        "ing_end_reason",
        "ing_end_stamp",
        "lkp_lk_ready",
        "lkp_rsp_valid",
        "lkp_rsp_tag",
        "lkp_rsp_hit",
        "lkp_rsp_action",
        "csr_st_valid",
        "csr_st_op",
        "csr_st_index",
        "csr_st_fresh",
        "csr_st_rate_time",
        "cfg_rate_mode",
        "cfg_rate_cost",
        "cfg_rate_burst",
        "cfg_sec_mac_len",
        "cfg_sec_fresh_len",
        "cfg_sec_fresh_bits",
        "cfg_sec_window",
        "mac_req_room",
        "mac_res_valid",
        "mac_res_chan",
        "mac_res_tag",
        "mac_res_replay",
        "mac_res_pass",
        "mac_res_reason",
        "mac_res_fresh",
        "mac_res_ref",
        "mac_cand_valid",
        "mac_cand_chan",
        "mac_cand_tag",
        "mac_cand_fresh",
        "mac_cand_use",
        "mac_cand_next",
        "csr_cnt_snap",
        "csr_cnt_rd_valid",
        "csr_cnt_rd_index",
    ):
        getattr(dut, name).value = 0
    # inputs settle before the first edge, the RAM checkers run from time 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    for cycle in range(INIT_TIMEOUT):
        await RisingEdge(dut.clk)
        if int(dut.sta_room.value) or int(dut.sta_st_ready.value):
            raise AssertionError("room or command ready before initialization")
        if int(dut.sta_init_done.value):
            break
    else:
        raise AssertionError("sta_init_done never rose")
    assert cycle >= NUM_STATE - 1, f"initialization took only {cycle} cycles"
    bench = StaBench(dut)
    bench.random_sec_profiles()
    bench.keys_loaded = set(random.sample(range(64), 56))
    cocotb.start_soon(bench.run())
    await ClockCycles(dut.clk, 3)
    return bench


@cocotb.test()
async def test_random_traffic(dut):
    """Random messages on all channels, lookups with stalls and state commands."""
    bench = await start(dut, 1)

    # state after the sweep reads as zero
    for index in (0, 1, NUM_STATE // 2, NUM_STATE - 1):
        bench.st_current = Command(ST_OP_READ, index, 0, 0)
        await ClockCycles(dut.clk, 2)
    await ClockCycles(dut.clk, 20)

    phases = [
        # (cycles, key, pdu, end, atomic on CAN, state command rate, lookup stall)
        (3000, 0.3, 0.4, 0.3, 0.5, 0.02, 0.05),
        (3000, 0.6, 0.7, 0.2, 0.8, 0.05, 0.02),
        (2000, 0.9, 0.9, 0.05, 0.9, 0.10, 0.20),
        (2000, 0.15, 0.2, 0.6, 0.2, 0.20, 0.05),
    ]
    for cycles, key, pdu, end, atomic, st_rate, stall in phases:
        bench.set_traffic(range(NUM_CHAN), key=key, pdu=pdu, end=end)
        bench.set_traffic([CHAN_CAN], atomic=atomic)
        bench.st_rate = st_rate
        bench.lk_stall = stall
        await ClockCycles(dut.clk, cycles)
    await bench.drain()
    bench.report()
    assert bench.commits > 3000, "too few commits"
    assert bench.st_inits > 50 and bench.st_reads > 50, "too few state commands"
    assert sum(bench.init_then_commit) > 0, "no commit followed an init of its state closely"
    assert bench.same_state_back_to_back > 0, "no back-to-back commits to one state index"
    for reason in (RSN_NONE, RSN_NO_ROUTE, RSN_MAC, RSN_REPLACED, RSN_RX_ERROR, RSN_BUF_FULL):
        assert bench.reasons.get(reason, 0) > 0, f"reason {reason} never seen"


@cocotb.test()
async def test_commit_burst(dut):
    """Four Ethernet queues close together and commit one per cycle on one state index."""
    bench = await start(dut, 2)
    bench.state_pool = [7]
    bench.hot_share = 1.0
    bench.no_hit_share = 0.0
    bench.lk_stall = 0.0
    # a secured PDU waits for its MAC result, which would break the run
    bench.sec_share = 0.0

    for rounds in range(2):
        per_chan = 32
        await fill_channels(bench, per_chan, limit=400)
        bench.max_ev_run = 0
        bench.max_slot_run = 0
        if rounds == 1:
            # init commands on the same index go between the commits
            bench.st_rate = 0.2
        bench.set_traffic(range(4), hold_end=False, force_end=True)
        await ClockCycles(dut.clk, 1)
        bench.set_traffic(range(4), end=0.0)
        await ClockCycles(dut.clk, 4 * per_chan + 40)
        bench.st_rate = 0.0
        await ClockCycles(dut.clk, 40)
        if rounds == 0:
            assert bench.max_ev_run >= 4 * per_chan, f"commit run {bench.max_ev_run}"
        else:
            assert bench.max_slot_run >= 4 * per_chan, f"slot run {bench.max_slot_run}"
        for chan in range(4):
            bench.chans[chan].traffic.key_limit = None
        bench.set_traffic(range(4), key=0.0)

    await bench.drain()
    bench.report()
    assert bench.same_state_back_to_back >= 4 * 32 - 1, "commits were not back to back"


@cocotb.test()
async def test_generation_wrap(dut):
    """Init commands wrap the generation, and commits check the stored value."""
    bench = await start(dut, 3)
    bench.state_pool = [9]
    bench.hot_share = 1.0
    bench.wrong_gen = 0.3
    bench.set_traffic(range(NUM_CHAN), key=0.2, pdu=0.3, end=0.4)
    for _ in range(20):
        bench.st_current = Command(ST_OP_INIT, 9, random.getrandbits(64), random.getrandbits(64))
        await ClockCycles(dut.clk, random.randrange(1, 6))
        bench.st_current = Command(ST_OP_READ, 9, 0, 0)
        await ClockCycles(dut.clk, random.randrange(1, 6))
    await bench.drain()
    bench.report()
    assert bench.st_inits == 20 and bench.st_reads == 20
    assert bench.state.gen(9) == 20 % 16


# rate enforcement

NS = 1 << 16  # one ns in the rate time unit
START_NS_MASK = (1 << 48) - 1
TIME_MASK = (1 << 64) - 1


class TimeBase:
    """Start stamps that follow the cycle count, with steps back and jumps ahead.

    The epoch and ns bits 63:48 are random, the rate check must ignore them.
    """

    def __init__(self, bench, base_ns, ns_per_cycle=2):
        self.bench = bench
        self.base = base_ns
        self.ns_per_cycle = ns_per_cycle
        self.steps_back = 0

    def now(self):
        return (self.base + self.bench.cycle * self.ns_per_cycle) & START_NS_MASK

    def stamp(self, _chan):
        ns = (self.now() + random.randrange(4)) & START_NS_MASK
        return (random.getrandbits(2) << 64) | (random.getrandbits(16) << 48) | ns

    def step(self, ns):
        self.base += ns
        if ns < 0:
            self.steps_back += 1

    def near_time(self):
        roll = random.random()
        if roll < 0.3:
            return random.getrandbits(64)
        if roll < 0.4:
            return 0
        return (rate_time(self.now()) + random.randrange(-(1 << 26), 1 << 26)) & TIME_MASK


def log_uniform(low, high):
    return int(round(low * (high / low) ** random.random()))


# cost and burst ranges by band: light, mixed, heavy, cost above the burst
BYTE_BANDS = [((100, 500), (50, 800)), ((1000, 3000), (100, 300)), ((3000, 6000), (200, 400)),
              ((3000, 8000), (10, 60))]
PDU_BANDS = [((2, 10), (20, 400)), ((20, 60), (60, 200)), ((60, 150), (150, 400)),
             ((50, 100), (5, 40))]
INTERVAL_BANDS = [(2, 10), (20, 60), (60, 150), (150, 400)]


def random_profile(mode, band):
    """Profile of one mode, with a per-route interval of about 40 ns in mind."""
    if mode == RATE_BUCKET_BYTES:
        cost, burst = BYTE_BANDS[band]
        return Profile(mode, log_uniform(*cost), log_uniform(*burst))
    if mode == RATE_BUCKET_PDUS:
        cost, burst = PDU_BANDS[band]
        return Profile(mode, log_uniform(cost[0] * NS, cost[1] * NS), log_uniform(*burst))
    if mode == RATE_INTERVAL:
        low, high = INTERVAL_BANDS[band]
        return Profile(mode, log_uniform(low * NS, high * NS), random.getrandbits(32))
    return Profile(RATE_OFF, random.getrandbits(32), random.getrandbits(32))


def route_action(bench, state_idx, prof, dest=1 << 16):
    fields = {name: 0 for name in ACTION_FIELDS}
    fields.update(dest=dest, state_idx=state_idx, gen=bench.state.gen(state_idx), rate_prof=prof)
    return pack(fields, ACTION_FIELDS)


def stamp_at(ns):
    """A start stamp with the given low 48 bits of ns and random upper bits."""
    return (random.getrandbits(2) << 64) | (random.getrandbits(16) << 48) | (ns & START_NS_MASK)


async def settle(bench, cycles=12):
    for _ in range(4000):
        await RisingEdge(bench.dut.clk)
        if bench.idle():
            break
    else:
        raise AssertionError("bench did not go idle")
    await ClockCycles(bench.dut.clk, cycles)


async def state_command(bench, op, index, rate_time_value=0):
    while bench.st_current is not None:
        await RisingEdge(bench.dut.clk)
    bench.st_current = Command(op, index, random.getrandbits(64), rate_time_value)
    await settle(bench, 2)


async def stored_time(bench, index):
    """Rate time of a route, read back from the unit and checked against the model."""
    await state_command(bench, ST_OP_READ, index)
    return bench.last_read[1]


async def send(bench, chan, state_idx, prof, start, length, reason=RSN_NONE, frac=0):
    """One entry with a hit on the route; returns the observed and expected reasons."""
    if chan == CHAN_CAN:
        key = make_key(TYPE_CAN, random.randrange(NUM_CAN), random.getrandbits(11))
    else:
        key = make_key(TYPE_ETH, NUM_CAN + chan, random.getrandbits(28))
    done = len(bench.outcomes)
    bench.chans[chan].script.append(
        Scripted(
            key=key,
            start=start,
            pdu=(1, random.getrandbits(CELL_IDX_W), length, reason),
            end=(RSN_NONE, random.getrandbits(STAMP_W)),
            hit=HIT_EXACT,
            action=route_action(bench, state_idx, prof),
            frac=frac,
        )
    )
    await settle(bench, 2)
    assert len(bench.outcomes) == done + 1, "scripted entry got no outcome"
    _, seen, expected = bench.outcomes[-1]
    return seen, expected


def finish(bench):
    bench.report()
    assert not bench.errors


@cocotb.test()
async def test_rate_random(dut):
    """Random stamps, lengths and profiles of every mode on all five channels."""
    bench = await start(dut, 4)
    clock = TimeBase(bench, (1 << 48) - 9000)  # ns bits 47:0 wrap during the run
    bench.stamp_fn = clock.stamp
    bench.init_time_fn = clock.near_time
    bench.state_pool = [256 + prof for prof in range(NUM_PROF)]
    bench.hot_share = 0.85
    bench.prof_of_state = lambda index: index % NUM_PROF
    bench.wrong_gen = 0.03
    bench.sec_share = 0.03
    bench.no_hit_share = 0.03
    modes = [RATE_OFF, RATE_BUCKET_BYTES, RATE_BUCKET_PDUS, RATE_INTERVAL]
    settings = [(mode, band) for mode in modes for band in range(4)]
    random.shuffle(settings)
    for prof, (mode, band) in enumerate(settings):
        bench.set_profile(prof, random_profile(mode, band))

    phases = [
        # (cycles, key, pdu, end, state command rate)
        (2500, 0.3, 0.5, 0.4, 0.01),
        (2500, 0.8, 0.9, 0.3, 0.02),
        (2500, 0.15, 0.3, 0.5, 0.02),
        (2500, 0.6, 0.7, 0.2, 0.01),
    ]
    for cycles, key, pdu, end, st_rate in phases:
        bench.set_traffic(range(NUM_CHAN), key=key, pdu=pdu, end=end)
        bench.set_traffic([CHAN_CAN], atomic=0.5)
        bench.st_rate = st_rate
        for _ in range(cycles // 250):
            await ClockCycles(dut.clk, 250)
            roll = random.random()
            if roll < 0.25:
                clock.step(-random.randrange(10, 4000))
            elif roll < 0.4:
                clock.step(random.randrange(100, 20000))
    await bench.drain()
    bench.report()
    assert bench.commits > 5000, "too few commits"
    assert clock.steps_back > 0
    assert bench.reasons.get(RSN_RATE, 0) > 0, "no rate drop"
    # an interval route passes only when its time is not ahead of the stamp
    for mode in (RATE_BUCKET_BYTES, RATE_BUCKET_PDUS, RATE_INTERVAL):
        kinds = ("full", "late", "idle") + (("ahead",) if mode != RATE_INTERVAL else ())
        for kind in kinds:
            assert bench.rate_kinds.get((mode, kind), 0) > 0, f"mode {mode} never saw {kind}"
    assert bench.rate_kinds.get((RATE_OFF, "off"), 0) > 0
    for mode in (RATE_BUCKET_BYTES, RATE_BUCKET_PDUS):
        assert bench.rate_kinds.get((mode, "over"), 0) > 0, f"mode {mode}: no PDU above its burst"


@cocotb.test()
async def test_rate_boundary(dut):
    """Stored time exactly at the limit and one unit beyond, in every mode."""
    bench = await start(dut, 5)
    profiles = {
        RATE_BUCKET_BYTES: Profile(RATE_BUCKET_BYTES, 3001, 500),
        RATE_BUCKET_PDUS: Profile(RATE_BUCKET_PDUS, 5_000_017, 300),
        RATE_INTERVAL: Profile(RATE_INTERVAL, 1_234_567, 7),
    }
    index = 1000
    checked = 0
    for mode, profile in profiles.items():
        prof = 8 + mode
        bench.set_profile(prof, profile)
        # mid range, and a time whose t + tau wraps past 2^64
        for start_ns in (0x1234_5678_9ABC, START_NS_MASK - 20):
            length = 777
            t = rate_time(start_ns)
            cost, tau = rate_cost(profile, length)
            limit = (t + tau - cost) & TIME_MASK
            ceiling = (t + tau) & TIME_MASK
            cases = [
                (limit, RSN_NONE, (limit + cost) & TIME_MASK if mode != RATE_INTERVAL else None),
                ((limit + 1) & TIME_MASK, RSN_RATE, None),
                (ceiling, RSN_RATE, None),
                ((ceiling + 1) & TIME_MASK, RSN_NONE, (t + cost) & TIME_MASK),
                ((t - 1) & TIME_MASK, RSN_NONE, (t + cost) & TIME_MASK),
                ((t + 1) & TIME_MASK, RSN_NONE if mode != RATE_INTERVAL else RSN_RATE, None),
            ]
            for stored, want_reason, want_time in cases:
                await state_command(bench, ST_OP_INIT, index, stored)
                chan = random.randrange(NUM_CHAN)
                seen, expected = await send(bench, chan, index, prof, stamp_at(start_ns), length)
                assert expected.reason == want_reason, (mode, stored - t, expected.reason)
                assert seen == want_reason, f"mode {mode} stored t{stored - t:+d}: reason {seen}"
                after = await stored_time(bench, index)
                if want_reason != RSN_NONE:
                    assert after == stored, "a rate drop changed the stored time"
                elif want_time is not None:
                    assert after == want_time, f"stored time {after:#x}, expected {want_time:#x}"
                checked += 1
    assert checked == 36
    finish(bench)


@cocotb.test()
async def test_rate_fraction(dut):
    """Start fractions on both sides of a stored time that lies inside a nanosecond."""
    bench = await start(dut, 11)
    index = 1100
    start_ns = 0x0456_789A_BCDE
    cases = 0
    for interval in (10 * NS + NS // 2, 37 * NS + NS // 4):
        profile = Profile(RATE_INTERVAL, interval, 0)
        bench.set_profile(9, profile)
        for frac in (0x0001, 0x8000, 0xC000, 0xFFFF):
            stored = rate_time(start_ns, frac)
            for offset, want_reason in ((-1, RSN_RATE), (0, RSN_NONE)):
                await state_command(bench, ST_OP_INIT, index, stored)
                seen, expected = await send(bench, random.randrange(NUM_CHAN), index, 9, stamp_at(start_ns), 64,
                                            frac=frac + offset)
                assert expected.reason == want_reason, (interval, frac, offset, expected.reason)
                assert seen == want_reason, f"interval {interval:#x} fraction {frac + offset:#x}: reason {seen}"
                after = await stored_time(bench, index)
                want_time = stored if want_reason != RSN_NONE else (stored + interval) & TIME_MASK
                assert after == want_time, f"stored time {after:#x}, expected {want_time:#x}"
                cases += 1

    # a stored time between the stamp's whole nanosecond and its fraction is late
    profile = Profile(RATE_BUCKET_PDUS, 3 * NS, 10)
    bench.set_profile(10, profile)
    for frac in (0x3000, 0xFFFF):
        stored = rate_time(start_ns, 0x1000)
        await state_command(bench, ST_OP_INIT, index, stored)
        seen, expected = await send(bench, random.randrange(NUM_CHAN), index, 10, stamp_at(start_ns), 8, frac=frac)
        assert expected.rate.kind == "late", expected.rate.kind
        assert seen == RSN_NONE, f"fraction {frac:#x}: reason {seen}"
        after = await stored_time(bench, index)
        assert after == rate_time(start_ns, frac) + 3 * NS, f"stored time {after:#x}"
        cases += 1
    assert cases == 18
    finish(bench)


@cocotb.test()
async def test_rate_over_burst(dut):
    """A 1,500-byte frame against a 1,400-byte burst, then a 64-byte frame."""
    bench = await start(dut, 6)
    prof = 3
    index = 2000
    bench.set_profile(prof, Profile(RATE_BUCKET_BYTES, NS, 1400))  # 1 ns per byte
    t_big = 5_000_000
    t_small = t_big + 8
    for margin, want in ((0, RSN_NONE), (1, RSN_RATE)):
        # the small frame sits exactly at its limit, or one unit past it
        stored = rate_time(t_small) + 1400 * NS - 64 * NS + margin
        await state_command(bench, ST_OP_INIT, index, stored)
        for chan in (0, CHAN_CAN):
            seen, expected = await send(bench, chan, index, prof, stamp_at(t_big), 1500)
            assert seen == RSN_RATE and expected.rate.kind == "over"
            assert await stored_time(bench, index) == stored, "the dropped frame moved the bucket"
        seen, expected = await send(bench, 1, index, prof, stamp_at(t_small), 64)
        assert seen == want and expected.reason == want
        after = await stored_time(bench, index)
        assert after == (stored + 64 * NS if want == RSN_NONE else stored)

    # an idle route still refuses the oversized frame
    await state_command(bench, ST_OP_INIT, index, 0)
    seen, _ = await send(bench, 2, index, prof, stamp_at(t_big + 100_000), 1500)
    assert seen == RSN_RATE
    seen, _ = await send(bench, 2, index, prof, stamp_at(t_big + 100_000), 1400)
    assert seen == RSN_NONE
    finish(bench)


@cocotb.test()
async def test_rate_idle_after_step_back(dut):
    """Stamps that go back: a stored time beyond t + tau counts as idle."""
    bench = await start(dut, 7)
    prof = 4
    index = 3000
    bench.set_profile(prof, Profile(RATE_BUCKET_PDUS, 10 * NS, 30))
    await state_command(bench, ST_OP_INIT, index, 0)
    now = 7_000_000
    reasons = []
    for step in range(6):
        seen, _ = await send(bench, step % NUM_CHAN, index, prof, stamp_at(now + step), 100)
        reasons.append(seen)
    # a burst of 30 ns at 10 ns a PDU, one ns apart: three pass, then drops
    assert reasons == [RSN_NONE] * 3 + [RSN_RATE] * 3, reasons
    assert await stored_time(bench, index) == rate_time(now) + 30 * NS

    # a small step back keeps the bucket: the stored time is not beyond t + tau
    seen, expected = await send(bench, 0, index, prof, stamp_at(now + 1), 100)
    assert seen == RSN_RATE and expected.rate.kind == "full"

    # a large step back makes the route idle
    back = now - 1_000_000
    seen, expected = await send(bench, 1, index, prof, stamp_at(back), 100)
    assert seen == RSN_NONE and expected.rate.kind == "idle"
    assert await stored_time(bench, index) == rate_time(back) + 10 * NS
    reasons = []
    for step in range(1, 4):
        seen, _ = await send(bench, CHAN_CAN, index, prof, stamp_at(back + step), 100)
        reasons.append(seen)
    assert reasons == [RSN_NONE, RSN_NONE, RSN_RATE], reasons
    assert await stored_time(bench, index) == rate_time(back) + 30 * NS

    # a step back across the 48-bit wrap of the ns stamp
    await state_command(bench, ST_OP_INIT, index, rate_time(5))
    seen, expected = await send(bench, 2, index, prof, stamp_at(START_NS_MASK - 1_000), 100)
    assert seen == RSN_NONE and expected.rate.kind == "idle"
    finish(bench)


@cocotb.test()
async def test_rate_back_to_back(dut):
    """Commits one per cycle on one route with rate profiles on."""
    bench = await start(dut, 8)
    clock = TimeBase(bench, 40_000_000, ns_per_cycle=1)
    bench.stamp_fn = clock.stamp
    bench.init_time_fn = clock.near_time
    bench.state_pool = [7]
    bench.hot_share = 1.0
    bench.no_hit_share = 0.0
    bench.wrong_gen = 0.02
    bench.sec_share = 0.0
    bench.lk_stall = 0.0
    bench.prof_of_state = lambda index: 7
    settings = [
        Profile(RATE_BUCKET_PDUS, 2 * NS, 20),
        Profile(RATE_BUCKET_BYTES, 600, 30),
        Profile(RATE_INTERVAL, NS // 2, 0),
    ]
    await state_command(bench, ST_OP_INIT, 7, rate_time(clock.now()))
    for rounds, profile in enumerate(settings):
        bench.set_profile(7, profile)
        per_chan = 32
        await fill_channels(bench, per_chan, limit=400)
        bench.max_ev_run = 0
        bench.max_slot_run = 0
        first = len(bench.outcomes)
        if rounds == 2:
            # reads between the commits, an init would replace the route
            bench.st_ops = [ST_OP_READ]
            bench.st_rate = 0.2
        bench.set_traffic(range(4), hold_end=False, force_end=True)
        await ClockCycles(dut.clk, 1)
        bench.set_traffic(range(4), end=0.0)
        await ClockCycles(dut.clk, 4 * per_chan + 40)
        bench.st_rate = 0.0
        await ClockCycles(dut.clk, 40)
        if rounds < 2:
            assert bench.max_ev_run >= 4 * per_chan, f"commit run {bench.max_ev_run}"
        else:
            assert bench.max_slot_run >= 4 * per_chan, f"slot run {bench.max_slot_run}"
        reasons = [seen for _, seen, _ in bench.outcomes[first:]]
        assert RSN_NONE in reasons and RSN_RATE in reasons, f"round {rounds}: {reasons}"
        for chan in range(4):
            bench.chans[chan].traffic.key_limit = None
        bench.set_traffic(range(4), key=0.0)
        await state_command(bench, ST_OP_READ, 7)
    await bench.drain()
    bench.report()
    assert bench.same_state_back_to_back >= 2 * (4 * 32 - 1), "commits were not back to back"


@cocotb.test()
async def test_rate_profile_change(dut):
    """A profile written between commits applies to every later commit."""
    bench = await start(dut, 9)
    prof = 5
    index = 4000
    now = 9_000_000
    bench.set_profile(prof, Profile(RATE_BUCKET_PDUS, 100 * NS, 100))
    await state_command(bench, ST_OP_INIT, index, rate_time(now))
    seen, _ = await send(bench, 0, index, prof, stamp_at(now), 200)
    assert seen == RSN_NONE
    seen, _ = await send(bench, 1, index, prof, stamp_at(now + 10), 200)
    assert seen == RSN_RATE
    assert await stored_time(bench, index) == rate_time(now + 100)

    # bytes at 1/65536 ns each with a 1 us burst: the same route now passes
    bench.set_profile(prof, Profile(RATE_BUCKET_BYTES, 1, 1000))
    seen, _ = await send(bench, 2, index, prof, stamp_at(now + 20), 200)
    assert seen == RSN_NONE
    assert await stored_time(bench, index) == rate_time(now + 100) + 200

    # off: passes and leaves the time alone
    bench.set_profile(prof, Profile(RATE_OFF, 100 * NS, 0))
    for step in range(3):
        seen, expected = await send(bench, CHAN_CAN, index, prof, stamp_at(now + 30 + step), 200)
        assert seen == RSN_NONE and expected.rate.kind == "off"
    assert await stored_time(bench, index) == rate_time(now + 100) + 200

    # entries that wait in the queue across the write take the new profile
    bench.set_profile(prof, Profile(RATE_INTERVAL, 50 * NS, 0))
    first = len(bench.outcomes)
    bench.lk_hold = True
    waiting = []
    for chan in range(4):
        entry_start = stamp_at(now + 200 + chan)
        bench.chans[chan].script.append(
            Scripted(
                key=make_key(TYPE_ETH, NUM_CAN + chan, chan),
                start=entry_start,
                pdu=(1, chan, 64, RSN_NONE),
                end=(RSN_NONE, 0),
                hit=HIT_EXACT,
                action=route_action(bench, index, prof),
            )
        )
        waiting.append(entry_start)
    await ClockCycles(dut.clk, 30)
    assert all(not ch.script for ch in bench.chans) and len(bench.outcomes) == first
    # under the interval profile only one of the four would pass
    bench.set_profile(prof, Profile(RATE_BUCKET_PDUS, 50 * NS, 1000))
    await ClockCycles(dut.clk, 5)
    bench.lk_hold = False
    await settle(bench)
    reasons = [seen for _, seen, _ in bench.outcomes[first:]]
    assert reasons == [RSN_NONE] * 4, reasons
    await stored_time(bench, index)
    finish(bench)


# freshness and MAC


def secured_action(bench, state_idx, prof, key_idx=None, dest=1 << 3):
    if key_idx is None:
        key_idx = min(bench.keys_loaded)
    fields = {name: 0 for name in ACTION_FIELDS}
    fields.update(
        dest=dest,
        state_idx=state_idx,
        gen=bench.state.gen(state_idx),
        sec_prof=prof,
        key_idx=key_idx,
        data_id=0x1234 + state_idx,
    )
    return pack(fields, ACTION_FIELDS)


def secured_spec(bench, chan, state_idx, prof, value, damaged=False, close=True, length=40,
                 end_reason=RSN_NONE):
    if chan == CHAN_CAN:
        key = make_key(TYPE_CAN, random.randrange(NUM_CAN), random.getrandbits(11))
    else:
        key = make_key(TYPE_CAN, NUM_CAN + chan, random.getrandbits(34))
    return Scripted(
        key=key,
        start=random.getrandbits(STAMP_W),
        pdu=(1, random.getrandbits(CELL_IDX_W), length, RSN_NONE),
        end=(end_reason, random.getrandbits(STAMP_W)),
        hit=HIT_EXACT,
        action=secured_action(bench, state_idx, prof),
        sec=SecPdu(value & FRESH_MASK, damaged),
        close=close,
    )


def end_spec(reason=RSN_NONE):
    return Scripted(key=None, start=0, pdu=None, end=(reason, random.getrandbits(STAMP_W)),
                    hit=HIT_NONE, action=0)


async def init_route(bench, index, fresh):
    while bench.st_current is not None:
        await RisingEdge(bench.dut.clk)
    bench.st_current = Command(ST_OP_INIT, index, fresh, 0)
    await settle(bench, 2)


async def stored_fresh(bench, index):
    """Freshness of a route, read back from the unit and checked against the model."""
    await state_command(bench, ST_OP_READ, index)
    return bench.last_read[0]


def reasons_since(bench, first):
    return [seen for _, seen, _ in bench.outcomes[first:]]


async def fill_channels(bench, per_chan, limit):
    """Key and PDU traffic on four channels until each has taken per_chan
    more entries and every lookup is answered, or limit cycles pass."""
    target = [ch.allocated + per_chan for ch in bench.chans]
    bench.set_traffic(range(4), key=1.0, pdu=1.0, end=0.0, hold_end=True)
    for chan in range(4):
        bench.chans[chan].traffic.key_limit = target[chan]
    for _ in range(limit):
        await RisingEdge(bench.dut.clk)
        filled = all(bench.chans[chan].allocated >= target[chan] for chan in range(4))
        if filled and not bench.responses and all(not ch.to_lookup for ch in bench.chans):
            break
    await ClockCycles(bench.dut.clk, 5)


async def wait_verified(bench, chan, count, limit=3000):
    """Wait until the channel holds count scripted entries, each with its MAC result in."""
    channel = bench.chans[chan]
    for _ in range(limit):
        await RisingEdge(bench.dut.clk)
        entries = channel.pending
        if (not channel.script and len(entries) == count
                and all(entry.mac_results > 0 for entry in entries) and not bench.mac.open):
            return
    raise AssertionError(f"channel {chan}: {count} PDUs not verified within {limit} cycles")


@cocotb.test()
async def test_mac_random(dut):
    """Secured and plain PDUs on all five channels, results out of order, few lanes."""
    bench = await start(dut, 10)
    bench.sec_share = 0.5
    bench.no_hit_share = 0.03
    bench.wrong_gen = 0.02
    bench.state_pool = [11, 12, 13, 14, 15, 16]
    bench.hot_share = 0.9
    bench.keys_loaded = set(range(64)) - {0, 1, 2, 3}
    for prof in range(1, NUM_PROF):
        fresh_len = random.randint(1, 4)
        bench.set_sec_profile(
            prof,
            SecProfile(
                mac_len=random.randint(3, 16),
                fresh_len=fresh_len,
                fresh_bits=random.choice([0, 1, 2, 3, 4, 8 * fresh_len]),
                window=random.choice([1, 2, 5, 16, 100]),
            ),
        )
    bench.mac.lanes = [1, 2, 4, 4, 1]
    bench.pdu_len_fn = lambda: random.randint(0, 64)
    phases = [
        # (cycles, key, pdu, end, atomic on CAN, MAC latency)
        (3000, 0.15, 0.3, 0.3, 0.6, (12, 60)),
        (3000, 0.3, 0.5, 0.2, 0.8, (12, 200)),
        (3000, 0.08, 0.2, 0.5, 0.3, (1, 30)),
    ]
    for cycles, key, pdu, end, atomic, latency in phases:
        bench.set_traffic(range(NUM_CHAN), key=key, pdu=pdu, end=end)
        bench.set_traffic([CHAN_CAN], atomic=atomic)
        bench.mac.latency = latency
        bench.st_rate = 0.003
        await ClockCycles(dut.clk, cycles)
    await bench.drain()
    for index in bench.state_pool:
        await stored_fresh(bench, index)
    bench.report()
    assert bench.commits > 2000, "too few commits"
    for reason in (RSN_NONE, RSN_MAC, RSN_FRESHNESS, RSN_SHORT_SECURED, RSN_INVALID_KEY,
                   RSN_REPLACED):
        assert bench.reasons.get(reason, 0) > 0, f"reason {reason} never seen"
    assert bench.mac.replays > 0, "no replay"
    assert bench.mac.out_of_order > 0, "results never came out of order"
    assert bench.mac.room_waits > 0, "no channel ran out of room"
    assert bench.mac.unusable > 0, "no unusable candidate"
    assert bench.fresh_checked >= len(bench.state_pool)


@cocotb.test()
async def test_mac_fresh_wrap(dut):
    """Low freshness bits wrap many times, and the full value wraps past 2^64."""
    bench = await start(dut, 11)
    index = 21
    bench.set_sec_profile(1, SecProfile(mac_len=4, fresh_len=1, fresh_bits=3, window=6))
    start_value = (1 << 64) - 45
    await init_route(bench, index, start_value)
    value = start_value
    first = len(bench.outcomes)
    sent = 0
    for frame in range(12):
        size = random.randint(1, 6)
        for position in range(size):
            value += random.choice([1, 1, 1, 2, 3])
            spec = secured_spec(bench, CHAN_CAN, index, 1, value, close=position == size - 1)
            bench.chans[CHAN_CAN].script.append(spec)
            sent += 1
        await settle(bench, 2)
    reasons = reasons_since(bench, first)
    assert reasons == [RSN_NONE] * sent, reasons
    assert await stored_fresh(bench, index) == value & FRESH_MASK
    assert value > (1 << 64), "the value did not wrap"
    finish(bench)


@cocotb.test()
async def test_mac_window_edges(dut):
    """V - L exactly at the window and one past it, with 8 and 32 received bits."""
    bench = await start(dut, 12)
    index = 22
    cases = [
        (SecProfile(mac_len=8, fresh_len=1, fresh_bits=8, window=10), 10, RSN_NONE),
        (SecProfile(mac_len=8, fresh_len=1, fresh_bits=8, window=10), 11, RSN_FRESHNESS),
        (SecProfile(mac_len=8, fresh_len=1, fresh_bits=8, window=0), 1, RSN_FRESHNESS),
        (SecProfile(mac_len=8, fresh_len=1, fresh_bits=8, window=255), 255, RSN_NONE),
        (SecProfile(mac_len=8, fresh_len=1, fresh_bits=8, window=255), 256, RSN_FRESHNESS),
        (SecProfile(mac_len=4, fresh_len=4, fresh_bits=32, window=(1 << 32) - 1),
         (1 << 32) - 1, RSN_NONE),
        (SecProfile(mac_len=4, fresh_len=4, fresh_bits=32, window=(1 << 32) - 1), 1 << 32,
         RSN_FRESHNESS),
        (SecProfile(mac_len=4, fresh_len=4, fresh_bits=32, window=5), 5, RSN_NONE),
        (SecProfile(mac_len=4, fresh_len=0, fresh_bits=0, window=1), 1, RSN_NONE),
        (SecProfile(mac_len=4, fresh_len=0, fresh_bits=0, window=0), 1, RSN_FRESHNESS),
    ]
    for profile, step, want in cases:
        bench.set_sec_profile(2, profile)
        base = random.getrandbits(64)
        await init_route(bench, index, base)
        chan = random.randrange(NUM_CHAN)
        first = len(bench.outcomes)
        bench.chans[chan].script.append(secured_spec(bench, chan, index, 2, base + step))
        await settle(bench, 2)
        seen = reasons_since(bench, first)
        _, _, expected = bench.outcomes[-1]
        assert expected.reason == want, (profile, step, expected.reason)
        assert seen == [want], (profile, step, seen)
        after = await stored_fresh(bench, index)
        assert after == ((base + step) & FRESH_MASK if want == RSN_NONE else base)
    finish(bench)


@cocotb.test()
async def test_mac_fail_then_next(dut):
    """Two PDUs of one route back to back in one frame, the first with a bad MAC."""
    bench = await start(dut, 13)
    index = 23
    cases = [
        # (received bits, offset of the second PDU's value)
        (0, 1),
        (8, 1),
        (8, 2),
    ]
    for fresh_bits, second in cases:
        bench.set_sec_profile(3, SecProfile(mac_len=6, fresh_len=1, fresh_bits=fresh_bits,
                                            window=50))
        for chan in (CHAN_CAN, 1):
            base = random.getrandbits(64)
            await init_route(bench, index, base)
            first = len(bench.outcomes)
            replays = bench.mac.replays
            script = bench.chans[chan].script
            script.append(secured_spec(bench, chan, index, 3, base + 1, damaged=True, close=False))
            script.append(secured_spec(bench, chan, index, 3, base + second))
            await settle(bench, 2)
            seen = reasons_since(bench, first)
            assert seen == [RSN_MAC, RSN_NONE], (fresh_bits, second, seen)
            assert await stored_fresh(bench, index) == (base + second) & FRESH_MASK
            # predicted through the first, the second is computed again unless
            # its received bits give the same value from either reference
            if not (fresh_bits == 8 and second == 2):
                assert bench.mac.replays > replays, (fresh_bits, second)
    finish(bench)


@cocotb.test()
async def test_mac_same_route_frame(dut):
    """Twenty PDUs of one route in one frame commit back to back once verified."""
    bench = await start(dut, 14)
    index = 24
    bench.lk_stall = 0.0
    bench.set_sec_profile(4, SecProfile(mac_len=8, fresh_len=1, fresh_bits=4, window=3))
    bench.mac.latency = (30, 120)
    for chan in (CHAN_CAN, 0):
        base = random.getrandbits(64)
        await init_route(bench, index, base)
        first = len(bench.outcomes)
        for position in range(20):
            bench.chans[chan].script.append(
                secured_spec(bench, chan, index, 4, base + 1 + position, close=False))
        await wait_verified(bench, chan, 20)
        assert len(bench.outcomes) == first, "a PDU committed before its frame ended"
        bench.max_ev_run = 0
        bench.chans[chan].script.append(end_spec())
        await settle(bench, 2)
        assert reasons_since(bench, first) == [RSN_NONE] * 20
        assert bench.max_ev_run >= 20, f"commit run {bench.max_ev_run}"
        assert await stored_fresh(bench, index) == (base + 20) & FRESH_MASK
    finish(bench)


@cocotb.test()
async def test_mac_frame_error(dut):
    """A frame whose PDUs were verified ends with an error: all dropped, no state change."""
    bench = await start(dut, 15)
    index = 25
    bench.set_sec_profile(5, SecProfile(mac_len=8, fresh_len=2, fresh_bits=16, window=100))
    for chan in (CHAN_CAN, 3):
        base = random.getrandbits(64)
        await init_route(bench, index, base)
        first = len(bench.outcomes)
        for position in range(5):
            bench.chans[chan].script.append(
                secured_spec(bench, chan, index, 5, base + 1 + position, close=False))
        await wait_verified(bench, chan, 5)
        bench.chans[chan].script.append(end_spec(RSN_RX_ERROR))
        await settle(bench, 2)
        assert reasons_since(bench, first) == [RSN_RX_ERROR] * 5
        assert await stored_fresh(bench, index) == base
        # the next frame continues from the unchanged value
        first = len(bench.outcomes)
        bench.chans[chan].script.append(secured_spec(bench, chan, index, 5, base + 1))
        await settle(bench, 2)
        assert reasons_since(bench, first) == [RSN_NONE]
        assert await stored_fresh(bench, index) == (base + 1) & FRESH_MASK
    finish(bench)


@cocotb.test()
async def test_mac_route_replaced(dut):
    """A route is replaced while a secured PDU of it waits for its MAC result."""
    bench = await start(dut, 16)
    index = 26
    bench.set_sec_profile(6, SecProfile(mac_len=8, fresh_len=1, fresh_bits=8, window=20))
    bench.mac.latency = (300, 400)
    base = random.getrandbits(64)
    await init_route(bench, index, base)
    first = len(bench.outcomes)
    bench.chans[CHAN_CAN].script.append(secured_spec(bench, CHAN_CAN, index, 6, base + 1))
    for _ in range(200):
        await RisingEdge(dut.clk)
        if bench.mac.open:
            break
    else:
        raise AssertionError("no MAC request")
    new_base = random.getrandbits(64)
    bench.st_current = Command(ST_OP_INIT, index, new_base, 0)
    await settle(bench, 2)
    assert reasons_since(bench, first) == [RSN_REPLACED]
    assert await stored_fresh(bench, index) == new_base
    bench.mac.latency = (12, 40)
    first = len(bench.outcomes)
    bench.chans[CHAN_CAN].script.append(secured_spec(bench, CHAN_CAN, index, 6, new_base + 2))
    await settle(bench, 2)
    assert reasons_since(bench, first) == [RSN_NONE]
    assert await stored_fresh(bench, index) == (new_base + 2) & FRESH_MASK
    finish(bench)


@cocotb.test()
async def test_mac_bad_first_of_twenty(dut):
    """The first of twenty same-route PDUs fails its MAC: the rest are computed
    again at once, not one MAC latency after another."""
    bench = await start(dut, 17)
    index = 27
    bench.lk_stall = 0.0
    bench.set_sec_profile(7, SecProfile(mac_len=8, fresh_len=1, fresh_bits=4, window=3))
    latency = 100
    bench.mac.latency = (latency, latency)
    for chan in (CHAN_CAN, 2):
        base = random.getrandbits(64)
        await init_route(bench, index, base)
        first = len(bench.outcomes)
        early = bench.mac.early_replays
        script = bench.chans[chan].script
        # a damaged copy of the next value, then the sender's own sequence
        script.append(secured_spec(bench, chan, index, 7, base + 1, damaged=True, close=False))
        for position in range(19):
            script.append(secured_spec(bench, chan, index, 7, base + 1 + position,
                                       close=position == 18))
        start_cycle = bench.cycle
        await settle(bench, 2)
        span = bench.cycle - start_cycle
        assert reasons_since(bench, first) == [RSN_MAC] + [RSN_NONE] * 19
        assert await stored_fresh(bench, index) == (base + 19) & FRESH_MASK
        assert bench.mac.early_replays > early, "no PDU was predicted again"
        # four lanes per channel: five rounds of requests, plus the one
        # round the failure costs
        assert span < 8 * latency, f"twenty PDUs took {span} cycles"
    finish(bench)


@cocotb.test()
async def test_mac_route_line_rate(dut):
    """Frames of 32 PDUs of one route, one PDU every 15 cycles on an Ethernet
    channel, with a candidate 16 to 20 cycles after its request. Each PDU is
    requested soon after it arrives instead of a candidate round trip after
    the previous one, so the queue does not back up."""
    bench = await start(dut, 22)
    index = 30
    bench.lk_stall = 0.0
    bench.set_sec_profile(10, SecProfile(mac_len=16, fresh_len=1, fresh_bits=8, window=1000))
    bench.mac.latency = (30, 45)
    bench.mac.cand_delay = (16, 20)
    chan = 0
    frames, per_frame, spacing = 4, 32, 15
    base = random.getrandbits(64)
    await init_route(bench, index, base)
    first = len(bench.outcomes)
    chained = bench.mac.chained
    value = base
    for _ in range(frames):
        for position in range(per_frame):
            value += 1
            bench.chans[chan].script.append(
                secured_spec(bench, chan, index, 10, value, close=position == per_frame - 1,
                             length=20))
            await ClockCycles(dut.clk, spacing)
    await settle(bench, 2)
    outcomes = bench.outcomes[first:]
    assert [seen for _, seen, _ in outcomes] == [RSN_NONE] * (frames * per_frame)
    assert await stored_fresh(bench, index) == value & FRESH_MASK
    lags = [entry.first_request - entry.arrived for entry, _, _ in outcomes]
    arrivals = [entry.arrived for entry, _, _ in outcomes]
    dut._log.info("request lag %d to %d cycles, arrivals %d to %d cycles apart, %d chained",
                  min(lags), max(lags), min(b - a for a, b in zip(arrivals, arrivals[1:])),
                  max(b - a for a, b in zip(arrivals, arrivals[1:])),
                  bench.mac.chained - chained)
    assert max(b - a for a, b in zip(arrivals, arrivals[1:])) <= spacing + 1, "ingress held back"
    assert max(lags) <= 40, f"requests fell {max(lags)} cycles behind their PDUs"
    assert bench.mac.chained > chained, "no request was chained"
    finish(bench)


def route_candidates(base, pdus, sec):
    """Candidates of one route's PDUs in arrival order: as first requested,
    each predicted from the youngest older usable candidate or from the
    committed value, and by the sequential definition."""
    bits = sec.fresh_bits
    predicted = []
    usable = None
    for pdu in pdus:
        ref = base if usable is None else usable
        value = candidate(ref, received_bits(pdu.value, bits), bits)
        if (value - ref) & FRESH_MASK <= sec.window:
            usable = value
        predicted.append(value)
    sequential = []
    committed = base
    for pdu in pdus:
        value = candidate(committed, received_bits(pdu.value, bits), bits)
        sequential.append(value)
        if (value - committed) & FRESH_MASK <= sec.window and value == pdu.value and not pdu.damaged:
            committed = value
    return predicted, sequential


@cocotb.test()
async def test_mac_rejection_chain(dut):
    """Rejected PDUs followed by more of the same route. A PDU whose result
    still stands after an older one is dropped is not requested again. A PDU
    whose result does not stand replays, and each younger one is requested
    once more after that replay."""
    bench = await start(dut, 19)
    index = 29
    bench.lk_stall = 0.0
    latency = 200
    bench.mac.latency = (latency, latency)
    narrow = SecProfile(mac_len=6, fresh_len=1, fresh_bits=8, window=50)
    wide = SecProfile(mac_len=6, fresh_len=1, fresh_bits=8, window=300)
    none = SecProfile(mac_len=6, fresh_len=0, fresh_bits=0, window=50)
    cases = [
        # (profile, [(offset from the committed value, damaged)], requests per PDU)
        (narrow, [(1, True), (2, False), (3, False)], [1, 1, 1]),
        (narrow, [(1, True), (2, True), (3, True), (4, False)], [1, 1, 1, 1]),
        (narrow, [(1, False), (2, True), (3, False), (4, True)], [1, 1, 1, 1]),
        (wide, [(0, False), (1, False)], [1, 2]),
        (none, [(1, True), (1, False), (2, False)], [1, 2, 2]),
        (none, [(1, True), (1, True), (1, False)], [1, 2, 3]),
    ]
    for profile, offsets, want_requests in cases:
        bench.set_sec_profile(9, profile)
        for chan in (CHAN_CAN, 1):
            base = random.getrandbits(64)
            await init_route(bench, index, base)
            pdus = [SecPdu((base + offset) & FRESH_MASK, damaged) for offset, damaged in offsets]
            predicted, sequential = route_candidates(base, pdus, profile)
            # one round of MAC latency, and at most one more for each PDU whose
            # first candidate is not its sequential one
            rounds = 1 + sum(first != value for first, value in zip(predicted, sequential))
            first = len(bench.outcomes)
            requests = bench.mac.requests
            script = bench.chans[chan].script
            for position, pdu in enumerate(pdus):
                spec = secured_spec(bench, chan, index, 9, pdu.value, damaged=pdu.damaged,
                                    close=position == len(pdus) - 1)
                script.append(spec)
            start_cycle = bench.cycle
            await settle(bench, 2)
            span = bench.cycle - start_cycle
            label = (profile.fresh_bits, profile.window, offsets, chan)
            outcomes = bench.outcomes[first:]
            assert [seen for _, seen, _ in outcomes] == [want.reason for _, _, want in outcomes], label
            seen_requests = [entry.mac_requests for entry, _, _ in outcomes]
            assert seen_requests == want_requests, (label, seen_requests)
            assert bench.mac.requests - requests == sum(want_requests), label
            assert span < rounds * latency + 150, (label, span)
            accepted = [value for value, (_, seen, _) in zip(sequential, outcomes) if seen == RSN_NONE]
            assert await stored_fresh(bench, index) == (accepted[-1] if accepted else base), label
    finish(bench)


@cocotb.test()
async def test_mac_failed_run(dut):
    """A run of failed and too-short PDUs of a route without received bits,
    then good ones, all in one frame that stays open until every result is
    in. The followers of each failed MAC are predicted again while the frame
    arrives, so none of them is requested again at the head after the frame
    ends, and the frame is decided within one MAC round of its end."""
    bench = await start(dut, 23)
    index = 31
    bench.lk_stall = 0.0
    profile = SecProfile(mac_len=6, fresh_len=0, fresh_bits=0, window=50)
    bench.set_sec_profile(11, profile)
    latency = 80
    bench.mac.latency = (latency - 20, latency)
    # (offset from the committed value, damaged, length)
    run = [(1, True, 40), (1, True, 24), (1, False, 4), (1, True, 40), (1, False, 40),
           (2, True, 32), (2, True, 40), (2, False, 3), (2, False, 40), (3, False, 24),
           (4, True, 40), (4, False, 40), (5, False, 40)]
    for chan in (CHAN_CAN, 2):
        base = random.getrandbits(64)
        await init_route(bench, index, base)
        first = len(bench.outcomes)
        for offset, damaged, length in run:
            bench.chans[chan].script.append(
                secured_spec(bench, chan, index, 11, base + offset, damaged=damaged, close=False,
                             length=length))
        # a result can still send younger PDUs back for a new MAC, so the
        # frame stays open until no request has been taken for a while
        for _ in range(len(run)):
            await wait_verified(bench, chan, len(run), limit=len(run) * 2 * latency)
            requests = bench.mac.requests
            await ClockCycles(dut.clk, 40)
            if bench.mac.requests == requests and not bench.mac.open:
                break
        assert len(bench.outcomes) == first, "a PDU committed before its frame ended"
        requests = bench.mac.requests
        end_cycle = bench.cycle
        bench.chans[chan].script.append(end_spec())
        await settle(bench, 0)
        span = bench.cycle - end_cycle
        outcomes = bench.outcomes[first:]
        assert [seen for _, seen, _ in outcomes] == [want.reason for _, _, want in outcomes]
        assert RSN_MAC in [want.reason for _, _, want in outcomes], "no PDU failed its MAC"
        head_replays = bench.mac.requests - requests
        dut._log.info("channel %d: %d requests again at the head, decided %d cycles after the end",
                      chan, head_replays, span)
        assert head_replays == 0, f"{head_replays} PDUs requested again after the frame ended"
        assert span < latency, f"frame decided {span} cycles after its end"
        assert await stored_fresh(bench, index) == (base + 5) & FRESH_MASK
    finish(bench)


# route counters


@cocotb.test()
async def test_route_counters(dut):
    """Random traffic with snapshots and counter reads; every read equals the
    shadow counts, and the reads add up to the outcomes of every route."""
    bench = await start(dut, 20)
    bench.state_pool = [3, 4, 5, NUM_STATE - 1]
    bench.snap_rate = 0.02
    bench.count_read_rate = 0.2
    bench.st_rate = 0.02
    phases = [(3000, 0.4, 0.5, 0.3), (3000, 0.9, 0.9, 0.1), (2000, 0.2, 0.3, 0.6)]
    for cycles, key, pdu, end in phases:
        bench.set_traffic(range(NUM_CHAN), key=key, pdu=pdu, end=end)
        await ClockCycles(dut.clk, cycles)
    await bench.drain()
    await bench.collect_counts()
    bench.report()
    counts = bench.counts
    dut._log.info(
        "route counters: %d swaps, %d reads (%d non-zero), %d routes counted",
        counts.swaps,
        counts.reads,
        counts.nonzero_reads,
        len(counts.totals),
    )
    assert counts.swaps > 20 and counts.nonzero_reads > 50, "too few snapshots or reads"
    assert sum(pair[1] for pair in counts.totals.values()) > 0, "no drop with a hit"


@cocotb.test()
async def test_snapshot_commit_burst(dut):
    """Snapshots every few cycles while four queues commit one per cycle to
    one route; no count is lost or taken twice across the swaps."""
    bench = await start(dut, 21)
    bench.state_pool = [11]
    bench.hot_share = 1.0
    bench.no_hit_share = 0.0
    bench.lk_stall = 0.0
    bench.sec_share = 0.0
    bench.wrong_gen = 0.3
    per_chan = 48
    swaps = []
    for rounds in range(3):
        await fill_channels(bench, per_chan, limit=500)
        bench.max_ev_run = 0
        first = bench.counts.swaps
        bench.snap_rate = 0.3
        bench.count_read_rate = 0.5 if rounds else 0.0
        bench.set_traffic(range(4), hold_end=False, force_end=True)
        await ClockCycles(dut.clk, 1)
        bench.set_traffic(range(4), end=0.0)
        await ClockCycles(dut.clk, 4 * per_chan + 20)
        bench.snap_rate = 0.0
        bench.count_read_rate = 0.0
        await ClockCycles(dut.clk, 20)
        swaps.append(bench.counts.swaps - first)
        if rounds == 0:
            assert bench.max_ev_run >= 4 * per_chan, f"commit run {bench.max_ev_run}"
        for chan in range(4):
            bench.chans[chan].traffic.key_limit = None
        bench.set_traffic(range(4), key=0.0)
    await bench.drain()
    await bench.collect_counts()
    bench.report()
    dut._log.info("swaps per burst %s, route totals %s", swaps, bench.counts.totals)
    assert min(swaps) >= 10, f"too few swaps during a burst: {swaps}"
    assert bench.same_state_back_to_back >= 4 * per_chan - 1, "commits were not back to back"
