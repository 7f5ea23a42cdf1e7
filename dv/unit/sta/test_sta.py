import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from sta_model import (
    ACTION_FIELDS,
    CELL_IDX_W,
    CHAN_CAN,
    ENQ_FIELDS,
    HIT_DEFAULT,
    HIT_EXACT,
    HIT_NONE,
    HIT_TERN,
    KEY_W,
    LEN_W,
    NUM_CAN,
    NUM_CHAN,
    NUM_STATE,
    REASON_W,
    ROQ_DEPTH,
    ROQ_IDX_W,
    RSN_BUF_FULL,
    RSN_LENGTH,
    RSN_MAC,
    RSN_NO_ROUTE,
    RSN_NONE,
    RSN_REPLACED,
    RSN_ROQ_FULL,
    RSN_RX_ERROR,
    RSN_TUN_FORMAT,
    ST_OP_INIT,
    ST_OP_READ,
    STAMP_W,
    TYPE_CAN,
    TYPE_ETH,
    TYPE_UDP,
    Entry,
    StateModel,
    channel_of_source,
    commit,
    make_key,
    pack,
    unpack,
)

LOOKUP_LATENCY = 8
# from the last message or result of an entry to its outcome: the registered
# ready check, the commit select and six pipeline stages
MIN_COMMIT_LATENCY = 8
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
        self.traffic = Traffic()


class Command:
    def __init__(self, op, index, fresh, rate_time):
        self.op = op
        self.index = index
        self.fresh = fresh
        self.rate_time = rate_time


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

    @staticmethod
    def random_pdu():
        roll = random.random()
        handle = random.getrandbits(CELL_IDX_W)
        length = random.randrange(1 << LEN_W)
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
        end_reason = end_stamp = key_stamp = 0
        for ch in self.chans:
            chan = ch.chan
            traffic = ch.traffic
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
                ch.allocated += 1
                ch.pending.append(entry)
                ch.to_lookup.append(entry)
                ch.no_pdu.append(entry)
                ch.open.append(entry)
                key_valid |= 1 << chan
                keys |= key << (chan * KEY_W)
                key_stamp |= random.getrandbits(STAMP_W) << (chan * STAMP_W)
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
        ready = 0 if random.random() < self.lk_stall else 1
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
            entry.hit = self.random_hit()
            entry.action = self.random_action()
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
            op = random.choice([ST_OP_INIT, ST_OP_READ])
            self.st_current = Command(op, index, random.getrandbits(64), random.getrandbits(64))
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
        expected = commit(entry, self.state)
        self.commits += 1
        self.accepts += expected.accept
        self.reasons[expected.reason] = self.reasons.get(expected.reason, 0) + 1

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
        state_idx = unpack(entry.action, ACTION_FIELDS)["state_idx"]
        if hit and self.last_ev == (self.cycle - 1, state_idx):
            self.same_state_back_to_back += 1
        self.last_ev = (self.cycle, state_idx) if hit else None
        if hit:
            for distance, slot in enumerate(reversed(self.recent_slots)):
                if slot == ("init", state_idx):
                    self.init_then_commit[distance] += 1
        self.recent_slots.append(("commit", state_idx) if hit else None)

    def check_state_done(self):
        dut = self.dut
        if not self.st_issued:
            self.error("state command done without a command")
            return
        cmd = self.st_issued.popleft()
        if cmd.op == ST_OP_INIT:
            self.state.init(cmd.index, cmd.fresh, cmd.rate_time)
            self.st_inits += 1
            self.recent_slots.append(("init", cmd.index))
        else:
            seen = (
                int(dut.sta_st_rd_fresh.value),
                int(dut.sta_st_rd_rate_time.value),
                int(dut.sta_st_rd_gen.value),
            )
            want = self.state.get(cmd.index)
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

    def set_traffic(self, chans, **rates):
        for chan in chans:
            traffic = self.chans[chan].traffic
            for name, value in rates.items():
                setattr(traffic, name, value)

    def idle(self):
        return (
            all(not ch.pending for ch in self.chans)
            and not self.responses
            and not self.st_issued
            and self.st_current is None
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
            "back-to-back same state %d, init then commit at distance 1..3 %s",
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
        )
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, seed_offset=0):
    random.seed(cocotb.RANDOM_SEED + seed_offset)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in (
        "ing_key_valid",
        "ing_key",
        "ing_key_stamp",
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
    ):
        getattr(dut, name).value = 0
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

    for rounds in range(2):
        per_chan = 32
        target = [ch.allocated + per_chan for ch in bench.chans]
        bench.set_traffic(range(4), key=1.0, pdu=1.0, end=0.0, hold_end=True)
        for chan in range(4):
            bench.chans[chan].traffic.key_limit = target[chan]
        for _ in range(400):
            await RisingEdge(dut.clk)
            filled = all(bench.chans[chan].allocated >= target[chan] for chan in range(4))
            if filled and not bench.responses and all(not ch.to_lookup for ch in bench.chans):
                break
        await ClockCycles(dut.clk, 5)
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
