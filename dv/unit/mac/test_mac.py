import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from mac_model import (
    MASK_64,
    RSN_FRESHNESS,
    RSN_INVALID_KEY,
    RSN_MAC,
    RSN_NONE,
    RSN_SHORT_SECURED,
    Pdu,
    expect,
    secure,
)

NUM_CHAN = 5
CHAN_CAN = 4
NUM_CELL = 4096
CELL_BYTES = 32
NUM_KEY = 64
TAG_LIMIT = 512
CALENDAR = 20
# from the response of a PDU's last cell to its candidate
CAND_DELAY = 8
ROQ_IDX_W = 6
# from the cycle of csr_key_valid to the cycle of mac_key_done
KEY_LOAD_BOUND = 29


def seed():
    return cocotb.RANDOM_SEED


class FrameBuffer:
    """Cells with links, read after a random latency, in request order unless told otherwise."""

    def __init__(self, rng, latency=(2, 14), ready_rate=0.8, in_order=True):
        self.rng = rng
        self.in_order = in_order
        self.latency = latency
        self.ready_rate = ready_rate
        self.free = list(range(NUM_CELL))
        rng.shuffle(self.free)
        self.cells = {}
        self.pending = deque()
        self.last_due = 0
        self.reads = 0

    def store(self, data):
        count = max(1, (len(data) + CELL_BYTES - 1) // CELL_BYTES)
        chain = [self.free.pop() for _ in range(count)]
        for index, cell in enumerate(chain):
            chunk = data[index * CELL_BYTES : (index + 1) * CELL_BYTES]
            # bytes past the PDU hold noise, never zero
            chunk = chunk + bytes(self.rng.getrandbits(8) | 1 for _ in range(CELL_BYTES - len(chunk)))
            link = chain[index + 1] if index + 1 < count else self.rng.randrange(NUM_CELL)
            self.cells[cell] = (int.from_bytes(chunk, "little"), link)
        return chain[0], chain

    def release(self, chain):
        for cell in chain:
            del self.cells[cell]
            self.free.append(cell)

    def accept(self, cycle, cell, tag):
        assert cell in self.cells, f"cycle {cycle}: read of cell {cell}, which holds no PDU"
        due = cycle + self.rng.randint(*self.latency)
        if self.in_order:
            due = max(self.last_due + 1, due)
            self.last_due = due
        self.pending.append((due, cell, tag))
        self.pending = deque(sorted(self.pending, key=lambda entry: entry[0]))
        self.reads += 1


class MacBench:
    def __init__(self, dut, rng, latency=(2, 14), ready_rate=0.8, in_order=True):
        self.dut = dut
        self.rng = rng
        self.log = dut._log
        self.cycle = 0
        self.buffer = FrameBuffer(rng, latency, ready_rate, in_order)
        self.keys = {}
        self.key_queue = deque()
        self.key_sent = None
        self.requests = [deque() for _ in range(NUM_CHAN)]
        self.in_flight = {}
        self.next_tag = 0
        self.results = []
        self.checked = 0
        self.counts = {}
        self.latencies = []
        self.candidates = {}
        self.cand_uses = [0, 0]
        self.cand_leads = []
        self.rsp_cycle = {}
        self.key_valid_cycle = None
        self.key_loads = []
        self.outcomes = []
        # value for the next PDU of a route, by request, and chain figures
        self.next_values = {}
        self.no_cell = set()
        self.cand_seen = {}
        self.at_candidate = set()
        self.chain_counts = {"chained": 0, "unchained": 0, "late": 0, "same cycle": 0,
                             "after no cell": 0}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def drive_idle(self):
        dut = self.dut
        dut.sta_mac_req_valid.value = 0
        dut.sta_mac_req_chan.value = 0
        dut.sta_mac_req_tag.value = 0
        dut.sta_mac_req_replay.value = 0
        dut.sta_mac_req_handle.value = 0
        dut.sta_mac_req_len.value = 0
        dut.sta_mac_req_mac_len.value = 3
        dut.sta_mac_req_fresh_len.value = 0
        dut.sta_mac_req_fresh_bits.value = 0
        dut.sta_mac_req_window.value = 0
        dut.sta_mac_req_key_idx.value = 0
        dut.sta_mac_req_data_id.value = 0
        dut.sta_mac_req_ref.value = 0
        dut.sta_mac_req_chain.value = 0
        dut.sta_mac_req_prev.value = 0
        dut.mac_rd_req_ready.value = 0
        dut.buf_mac_rsp_valid.value = 0
        dut.buf_mac_rsp_tag.value = 0
        dut.buf_mac_rsp_data.value = 0
        dut.buf_mac_rsp_next.value = 0
        dut.csr_key_valid.value = 0
        dut.csr_key_index.value = 0
        dut.csr_key_value.value = 0

    def signal(self, name):
        value = getattr(self.dut, name).value
        assert value.is_resolvable, f"cycle {self.cycle}: {name} is {value}"
        return int(value)

    # stimulus

    def load_key(self, index, key):
        self.key_queue.append((index, key))

    def send(self, pdu, chain=None):
        """Queue a request; cells stored here are released with its result, others by the caller."""
        owned = None
        if chain is None:
            pdu.handle, owned = self.buffer.store(pdu.data)
        self.requests[pdu.chan].append((pdu, owned))

    @property
    def idle(self):
        return not self.in_flight and not any(self.requests) and not self.key_queue and self.key_sent is None

    async def step(self):
        """One cycle: outputs after the last rising edge, inputs for the next one."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut

        self.collect_candidate()
        self.collect_result()

        # key command
        if self.signal("mac_key_done"):
            assert self.key_sent is not None, f"cycle {self.cycle}: key done without a command"
            index, key = self.key_sent
            self.keys[index] = key
            self.key_sent = None
            self.key_loads.append((self.key_valid_cycle, self.cycle))
        dut.csr_key_valid.value = 0
        if self.key_queue and self.key_sent is None and self.signal("mac_key_ready"):
            index, key = self.key_queue.popleft()
            dut.csr_key_valid.value = 1
            dut.csr_key_index.value = index
            dut.csr_key_value.value = int.from_bytes(key, "big")
            self.key_sent = (index, key)
            self.key_valid_cycle = self.cycle

        # read port
        # valid never depends on ready, so the transfer at the coming edge is known now
        ready = int(self.rng.random() < self.buffer.ready_rate)
        dut.mac_rd_req_ready.value = ready
        if ready and self.signal("mac_rd_req_valid"):
            self.buffer.accept(self.cycle + 1, self.signal("mac_rd_req_cell"), self.signal("mac_rd_req_tag"))
        pending = self.buffer.pending
        if pending and pending[0][0] <= self.cycle + 1:
            _, cell, tag = pending.popleft()
            data, link = self.buffer.cells[cell]
            self.rsp_cycle[cell] = self.cycle
            dut.buf_mac_rsp_valid.value = 1
            dut.buf_mac_rsp_tag.value = tag
            dut.buf_mac_rsp_data.value = data
            dut.buf_mac_rsp_next.value = link
        else:
            dut.buf_mac_rsp_valid.value = 0
            dut.buf_mac_rsp_data.value = self.rng.getrandbits(256)

        # requests, channels in a random order, one per cycle; a request
        # marked to go with its older request's candidate waits for it and
        # then goes first
        dut.sta_mac_req_valid.value = 0
        room = self.signal("mac_req_room")
        order = list(range(NUM_CHAN))
        self.rng.shuffle(order)
        order.sort(key=lambda chan: self.candidate_wait(chan) != self.cycle)
        for chan in order:
            if self.requests[chan] and room >> chan & 1 and self.candidate_wait(chan) != 0:
                pdu, chain = self.requests[chan].popleft()
                self.drive_request(pdu, chain)
                break

    def candidate_wait(self, chan):
        """None for a head request that goes in any cycle, otherwise the cycle
        its older request's candidate came out, 0 while it has not."""
        if not self.requests[chan]:
            return None
        pdu = self.requests[chan][0][0]
        if id(pdu) not in self.at_candidate:
            return None
        return self.cand_seen.get(id(pdu.after), 0)

    def drive_request(self, pdu, chain):
        dut = self.dut
        if pdu.tag is None:
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % TAG_LIMIT
        else:
            tag = pdu.tag
        assert tag not in self.in_flight, "tag reused while in flight"
        # As the order and state unit does: chained to the older request
        # unless its candidate came out before this cycle, whose value for
        # the next PDU is then the reference.
        linked = False
        if pdu.after is not None:
            older = id(pdu.after)
            seen = self.cand_seen.get(older)
            linked = seen is None or (seen == self.cycle and self.rng.random() < 0.5)
            pdu.ref = self.next_values[older]
            self.chain_counts["chained" if linked else "unchained"] += 1
            if linked:
                pdu.notes.append("chained")
                # the source's candidate is out in this very cycle, the
                # latest a chain may still name it
                self.chain_counts["same cycle"] += seen == self.cycle
                self.chain_counts["after no cell"] += older in self.no_cell
        dut.sta_mac_req_chain.value = int(linked)
        dut.sta_mac_req_prev.value = pdu.after.tag % (1 << ROQ_IDX_W) if linked else 0
        dut.sta_mac_req_valid.value = 1
        dut.sta_mac_req_chan.value = pdu.chan
        dut.sta_mac_req_tag.value = tag
        dut.sta_mac_req_replay.value = int(pdu.replay)
        dut.sta_mac_req_handle.value = pdu.handle
        dut.sta_mac_req_len.value = len(pdu.data)
        dut.sta_mac_req_mac_len.value = pdu.mac_len
        dut.sta_mac_req_fresh_len.value = pdu.fresh_len
        dut.sta_mac_req_fresh_bits.value = pdu.fresh_bits
        dut.sta_mac_req_window.value = pdu.window
        dut.sta_mac_req_key_idx.value = pdu.key_idx
        dut.sta_mac_req_data_id.value = pdu.data_id
        dut.sta_mac_req_ref.value = self.rng.getrandbits(64) if linked else pdu.ref
        # taken at the coming rising edge, so the latency counts from cycle + 1
        expected = expect(pdu, self.keys)
        self.next_values[id(pdu)] = expected.fresh if expected.use else expected.ref
        if expected.fresh is None:
            self.no_cell.add(id(pdu))
        self.in_flight[tag] = (pdu, chain, self.cycle + 1, expected)

    def describe(self, tag, pdu):
        return (
            f"cycle {self.cycle}, tag {tag}, channel {pdu.chan}, length {len(pdu.data)},"
            f" freshness {pdu.fresh_len} bytes {pdu.fresh_bits} bits, MAC {pdu.mac_len},"
            f" key {pdu.key_idx}, reference {pdu.ref:#x}, window {pdu.window:#x} {pdu.notes}"
        )

    def collect_candidate(self):
        if not self.signal("mac_cand_valid"):
            return
        tag = self.signal("mac_cand_tag")
        assert tag in self.in_flight, f"cycle {self.cycle}: candidate for tag {tag}, which is not in flight"
        assert tag not in self.candidates, f"cycle {self.cycle}: second candidate for tag {tag}"
        pdu, chain, _, expected = self.in_flight[tag]
        where = self.describe(tag, pdu)
        assert self.signal("mac_cand_chan") == pdu.chan, f"{where}: candidate channel {self.signal('mac_cand_chan')}"
        following = self.signal("mac_cand_next")
        assert following == self.next_values[id(pdu)], (
            f"{where}: value for the next PDU {following:#x}, expected {self.next_values[id(pdu)]:#x}")
        self.cand_seen[id(pdu)] = self.cycle
        use = self.signal("mac_cand_use")
        if expected.fresh is None:
            assert use == 0, f"{where}: candidate of a PDU that is too short or has no key marked for use"
        else:
            fresh = self.signal("mac_cand_fresh")
            assert fresh == expected.fresh, f"{where}: candidate {fresh:#x}, expected {expected.fresh:#x}"
            assert use == int(expected.use), f"{where}: candidate use {use}, expected {int(expected.use)}"
            cells = [pdu.handle]
            if len(pdu.data) > CELL_BYTES:
                cells.append(self.buffer.cells[pdu.handle][1])
            delay = self.cycle - max(self.rsp_cycle[cell] for cell in cells)
            # a chained PDU whose cells beat its reference waits for it
            if "chained" in pdu.notes and delay > CAND_DELAY:
                self.chain_counts["late"] += 1
            else:
                assert delay == CAND_DELAY, f"{where}: candidate {delay} cycles after the last cell, not {CAND_DELAY}"
        self.candidates[tag] = self.cycle
        self.cand_uses[use] += 1

    def collect_result(self):
        if not self.signal("mac_res_valid"):
            return
        tag = self.signal("mac_res_tag")
        assert tag in self.in_flight, f"cycle {self.cycle}: result for tag {tag}, which is not in flight"
        assert tag in self.candidates, f"cycle {self.cycle}: result for tag {tag} before its candidate"
        self.cand_leads.append(self.cycle - self.candidates.pop(tag))
        pdu, chain, start, expected = self.in_flight.pop(tag)
        where = self.describe(tag, pdu)
        reason = self.signal("mac_res_reason")
        if expected.fresh is not None:
            fresh = self.signal("mac_res_fresh")
            assert fresh == expected.fresh, f"{where}: freshness {fresh:#x}, expected {expected.fresh:#x}"
        assert reason == expected.reason, f"{where}: reason {reason}, expected {expected.reason}"
        assert self.signal("mac_res_pass") == int(expected.passed), f"{where}: pass bit wrong"
        assert self.signal("mac_res_chan") == pdu.chan, f"{where}: channel {self.signal('mac_res_chan')}"
        assert self.signal("mac_res_replay") == int(pdu.replay), f"{where}: replay flag wrong"
        assert self.signal("mac_res_ref") == expected.ref, f"{where}: reference {self.signal('mac_res_ref'):#x}"
        self.checked += 1
        self.counts[expected.reason] = self.counts.get(expected.reason, 0) + 1
        self.latencies.append((pdu, self.cycle - start))
        self.outcomes.append((start, expected.reason, pdu))
        if chain is not None:
            self.buffer.release(chain)

    async def run_until_idle(self, limit=200000):
        for _ in range(limit):
            await self.step()
            if self.idle and not self.buffer.pending:
                break
        assert self.idle, (
            f"cycle {self.cycle}: {len(self.in_flight)} requests without a result,"
            f" {sum(len(q) for q in self.requests)} never taken, key command pending {self.key_sent}"
        )
        for _ in range(40):
            await self.step()
        assert not self.in_flight


class PduSource:
    """Random secured PDUs, mostly valid, with edges of the window and of the low bits."""

    def __init__(self, rng, bench):
        self.rng = rng
        self.bench = bench

    def reference(self):
        rng = self.rng
        kind = rng.random()
        if kind < 0.1:
            return MASK_64 - rng.randrange(4)
        if kind < 0.3:
            return (rng.getrandbits(32) << 32) | ((1 << 32) - 1 - rng.randrange(300))
        if kind < 0.4:
            return rng.randrange(1 << 16)
        return rng.getrandbits(64)

    def make(self, chan, key_idx, key, length=None, kind=None):
        rng = self.rng
        mac_len = rng.randint(3, 16)
        fresh_len = rng.randint(0, 4)
        fresh_bits = rng.choice([8 * fresh_len, rng.randint(0, 8 * fresh_len)])
        if length is None:
            payload_len = rng.randint(0, 64 - mac_len - fresh_len)
            payload_len = min(payload_len, 61)
        else:
            payload_len = length - mac_len - fresh_len
        ref = self.reference()
        period = 1 << fresh_bits
        window = rng.choice([0, 1, rng.randrange(1 << 8), rng.randrange(1 << 20), rng.getrandbits(32), (1 << 32) - 1])
        # distance of the sent value above the reference, around the window and the period
        edges = [1, window, window + 1, period, period + 1, rng.randint(1, 2 * period + 2)]
        if rng.random() < 0.4:
            distance = rng.randint(1, max(1, min(window, period)))
        else:
            distance = max(1, rng.choice(edges))
        fresh = (ref + distance) & MASK_64
        data_id = rng.getrandbits(16)
        payload = bytes(rng.getrandbits(8) for _ in range(payload_len))
        data = secure(key, data_id, payload, fresh, fresh_len, fresh_bits, mac_len)
        notes = [f"distance {distance}"]
        kind = kind if kind is not None else rng.random()
        if kind < 0.12:
            position = len(data) - 1 - rng.randrange(mac_len)
            data = data[:position] + bytes([data[position] ^ (1 << rng.randrange(8))]) + data[position + 1 :]
            notes.append("MAC byte flipped")
        elif kind < 0.18 and payload_len:
            position = rng.randrange(payload_len)
            data = data[:position] + bytes([data[position] ^ 0x01]) + data[position + 1 :]
            notes.append("payload byte flipped")
        return Pdu(chan, data, mac_len, fresh_len, fresh_bits, window, key_idx, data_id, ref, notes=notes)

    def short(self, chan, key_idx):
        rng = self.rng
        mac_len = rng.randint(3, 16)
        fresh_len = rng.randint(0, 4)
        length = rng.randrange(mac_len + fresh_len)
        data = bytes(rng.getrandbits(8) for _ in range(length))
        return Pdu(chan, data, mac_len, fresh_len, 8 * fresh_len, 100, key_idx, 0, self.reference(), notes=["short"])


def random_key(rng):
    return bytes(rng.getrandbits(8) for _ in range(16))


async def load_keys(bench, rng, indices):
    keys = {}
    for index in indices:
        keys[index] = random_key(rng)
        bench.load_key(index, keys[index])
    await bench.run_until_idle()
    assert all(bench.keys[index] == keys[index] for index in indices)
    return keys


@cocotb.test()
async def test_random_pdus(dut):
    rng = random.Random(f"{seed()}-random")
    # the unit matches responses by tag, so the model returns them out of order
    bench = MacBench(dut, rng, latency=(2, 24), in_order=False)
    await bench.start()
    source = PduSource(rng, bench)

    loaded = rng.sample(range(NUM_KEY), 12)
    keys = await load_keys(bench, rng, loaded)
    unloaded = [index for index in range(NUM_KEY) if index not in loaded]

    def random_pdu(chan):
        choice = rng.random()
        if choice < 0.05:
            index = rng.choice(unloaded)
            return source.make(chan, index, random_key(rng))
        if choice < 0.1:
            return source.short(chan, rng.choice(loaded))
        index = rng.choice(loaded)
        return source.make(chan, index, keys[index])

    # every channel at once, with key loads of fresh indices in between
    spare = unloaded[:4]
    for round_index in range(6):
        for _ in range(80):
            bench.send(random_pdu(rng.randrange(NUM_CHAN)))
        if spare:
            index = spare.pop()
            keys[index] = random_key(rng)
            bench.load_key(index, keys[index])
        await bench.run_until_idle()
        loaded = list(keys)
        unloaded = [index for index in range(NUM_KEY) if index not in keys]

    # replays of kept PDUs against a new reference
    kept = []
    for _ in range(40):
        chan = rng.randrange(NUM_CHAN)
        index = rng.choice(loaded)
        pdu = source.make(chan, index, keys[index], kind=1.0)
        pdu.handle, chain = bench.buffer.store(pdu.data)
        kept.append((pdu, chain))
        bench.send(pdu, chain)
    await bench.run_until_idle()
    for pdu, chain in kept:
        replay = Pdu(**{**pdu.__dict__, "notes": ["replay"]})
        replay.replay = True
        replay.ref = (pdu.ref + rng.choice([0, 1, rng.randrange(1 << 8)])) & MASK_64
        bench.send(replay, chain)
    await bench.run_until_idle()
    for _, chain in kept:
        bench.buffer.release(chain)

    # a reload applies to PDUs sent after its completion
    for index in rng.sample(loaded, 4):
        keys[index] = random_key(rng)
        bench.load_key(index, keys[index])
    await bench.run_until_idle()
    for _ in range(100):
        bench.send(random_pdu(rng.randrange(NUM_CHAN)))
    await bench.run_until_idle()

    counts = ", ".join(f"reason {reason}: {count}" for reason, count in sorted(bench.counts.items()))
    dut._log.info(f"{bench.checked} results checked ({counts})")
    for reason in (RSN_NONE, RSN_MAC, RSN_FRESHNESS, RSN_SHORT_SECURED, RSN_INVALID_KEY):
        assert bench.counts.get(reason, 0) > 0, f"no result with reason {reason} was produced"
    dut._log.info(
        f"candidates: {bench.cand_uses[1]} for use, {bench.cand_uses[0]} not,"
        f" {min(bench.cand_leads)} to {max(bench.cand_leads)} cycles ahead of the result"
    )
    assert all(bench.cand_uses), "candidates of one use flag only"
    assert sum(bench.cand_uses) == bench.checked


@cocotb.test()
async def test_slow_cells(dut):
    """Second cells that come long after the first, so that a lane starts on
    its first cell and meets a turn in which its next block cannot go."""
    rng = random.Random(f"{seed()}-slow")
    bench = MacBench(dut, rng, latency=(2, 80), in_order=False)
    await bench.start()
    source = PduSource(rng, bench)
    keys = await load_keys(bench, rng, [3, 4])

    count = 240
    for _ in range(count):
        index = rng.choice([3, 4])
        bench.send(source.make(rng.randrange(NUM_CHAN), index, keys[index], length=rng.choice([40, 64])))
    parked = 0
    for _ in range(100000):
        await bench.step()
        # a block result returned in a turn where its lane issued nothing
        parked += bench.dut.u_slot.park_s8.value == 1 and bench.dut.u_slot.op_s8.value == 0
        if bench.idle and not bench.buffer.pending:
            break
    await bench.run_until_idle()

    dut._log.info(f"{bench.checked} results checked, {parked} block results parked")
    assert bench.checked == count, f"{bench.checked} of {count} results"
    assert parked > 0, "no lane found its next block not ready in the middle of a PDU"


def route_pdus(rng, chan, keys, count):
    """PDUs of one route in sending order, under one profile: mostly the
    next values, with damaged MACs, jumps past the window, short PDUs and an
    unloaded key among them."""
    mac_len = rng.randint(3, 16)
    fresh_len = rng.randint(0, 4)
    fresh_bits = rng.choice([0, 8 * fresh_len, rng.randint(0, 8 * fresh_len)])
    window = rng.choice([3, 40, (1 << 32) - 1])
    length = rng.choice([None, 20, 40, 64])
    key_idx = rng.choice(sorted(keys))
    data_id = rng.getrandbits(16)
    value = rng.getrandbits(64)
    pdus = []
    first = value
    for _ in range(count):
        kind = rng.random()
        if kind < 0.06:
            data = bytes(rng.getrandbits(8) for _ in range(rng.randrange(mac_len + fresh_len)))
            pdus.append(Pdu(chan, data, mac_len, fresh_len, fresh_bits, window, key_idx, data_id, 0,
                            notes=["short"]))
            continue
        step = rng.choice([1, 1, 1, 2]) if kind > 0.15 else window + rng.randint(1, 5)
        value = (value + step) & MASK_64
        if length is None:
            payload_len = rng.randint(0, 64 - mac_len - fresh_len)
        else:
            payload_len = length - mac_len - fresh_len
        payload = bytes(rng.getrandbits(8) for _ in range(max(0, payload_len)))
        signer = keys[key_idx] if kind > 0.1 else bytes(16)
        data = secure(signer, data_id, payload, value, fresh_len, fresh_bits, mac_len)
        pdu = Pdu(chan, data, mac_len, fresh_len, fresh_bits, window, key_idx, data_id, 0,
                  notes=[f"step {step}"])
        if 0.1 < kind < 0.13:
            pdu.key_idx = 63
            pdu.notes.append("key not loaded")
        pdus.append(pdu)
    pdus[0].ref = first
    return pdus


@cocotb.test()
async def test_chained_requests(dut):
    """Routes whose requests are chained to the one before: each reference is
    the older request's value for the next PDU, taken at allocation when its
    candidate is already formed and otherwise when it comes."""
    rng = random.Random(f"{seed()}-chain")
    bench = MacBench(dut, rng, latency=(2, 20), in_order=False)
    await bench.start()
    keys = await load_keys(bench, rng, [7, 8])
    entries = [0] * NUM_CHAN
    for _ in range(8):
        for chan in range(NUM_CHAN):
            previous = None
            for position, pdu in enumerate(route_pdus(rng, chan, keys, rng.randint(3, 16))):
                pdu.tag = (chan << ROQ_IDX_W) | entries[chan]
                entries[chan] = (entries[chan] + 1) % (1 << ROQ_IDX_W)
                if position:
                    pdu.after = previous
                    if rng.random() < 0.2:
                        bench.at_candidate.add(id(pdu))
                bench.send(pdu)
                previous = pdu
        await bench.run_until_idle()
    counts = ", ".join(f"reason {reason}: {count}" for reason, count in sorted(bench.counts.items()))
    dut._log.info(f"{bench.checked} results checked ({counts}), requests {bench.chain_counts}")
    for reason in (RSN_NONE, RSN_MAC, RSN_FRESHNESS, RSN_SHORT_SECURED, RSN_INVALID_KEY):
        assert bench.counts.get(reason, 0) > 0, f"no result with reason {reason} was produced"
    assert bench.chain_counts["chained"] > 100, "too few chained requests"
    assert bench.chain_counts["unchained"] > 0, "no request found its older candidate formed"
    assert bench.chain_counts["late"] > 0, "no chained PDU waited for its reference"
    assert bench.chain_counts["same cycle"] > 0, "no chain named a source whose candidate was just out"
    assert bench.chain_counts["after no cell"] > 0, "no chain named a PDU that reads no cell"


async def wait_all_lanes_busy(bench, feed, limit=5000):
    """Steps until every lane has been busy for a whole turn and the cipher is taking a block now."""
    busy = deque(maxlen=CALENDAR)
    for _ in range(limit):
        feed()
        await bench.step()
        busy.append(bench.signal("lane_busy") == (1 << CALENDAR) - 1)
        if len(busy) == CALENDAR and all(busy) and bench.signal("aes_in_valid"):
            return
    raise AssertionError(f"cycle {bench.cycle}: the lanes were never all busy for a whole turn")


@cocotb.test()
async def test_key_load_full_load(dut):
    rng = random.Random(f"{seed()}-keyload")
    bench = MacBench(dut, rng, latency=(3, 6), ready_rate=1.0)
    await bench.start()
    source = PduSource(rng, bench)
    index = 17
    loads = 6
    chain = [random_key(rng) for _ in range(loads + 1)]
    bench.load_key(index, chain[0])
    await bench.run_until_idle()

    # PDUs signed under the key in force or the next one, so a request that
    # reads the wrong key fails where the model passes, and the reverse
    signer = {"key": 0}

    def feed():
        for chan in range(NUM_CHAN):
            while len(bench.requests[chan]) < 4:
                key = chain[min(signer["key"] + rng.randrange(2), loads)]
                bench.send(source.make(chan, index, key, length=rng.choice([40, 48, 56, 64]), kind=1.0))

    bench.outcomes.clear()
    sides = {"before": [0, 0], "after": [0, 0]}
    held = 0
    for load in range(loads):
        await wait_all_lanes_busy(bench, feed)
        assert bench.signal("mac_req_room") == 0, f"cycle {bench.cycle}: a lane is free under full load"
        begin = bench.cycle
        loaded = len(bench.key_loads)
        bench.load_key(index, chain[load + 1])
        while len(bench.key_loads) == loaded:
            feed()
            await bench.step()
            # the load's block goes in while the lane's own block comes out mid-PDU
            if bench.signal("aes_in_valid") and bench.signal("aes_in_tag") >> 6:
                out_tag = bench.signal("aes_out_tag")
                held += bench.signal("aes_out_valid") and not out_tag >> 5
            assert bench.cycle - begin < 10 * KEY_LOAD_BOUND, "key load never finished"
        sent, done = bench.key_loads[-1]
        dut._log.info(f"key load {load} with every lane busy: {done - sent} cycles")
        assert done - sent <= KEY_LOAD_BOUND, f"key load took {done - sent} cycles, bound {KEY_LOAD_BOUND}"
        signer["key"] = load + 1
        for _ in range(200):
            feed()
            await bench.step()
        # requests taken in the last 60 cycles before the done cycle and in the 60 from it
        for start, reason, _ in bench.outcomes:
            side = "before" if done - 60 <= start < done else "after" if done <= start < done + 60 else None
            if side:
                sides[side][reason == RSN_NONE] += 1
        bench.outcomes.clear()

    for chan in range(NUM_CHAN):
        bench.requests[chan].clear()
    await bench.run_until_idle()
    dut._log.info(
        f"{bench.checked} results checked, {held} of {loads} loads in the middle of a lane's PDU;"
        f" around the done cycles, failed and passed:"
        f" before {sides['before']}, after {sides['after']}"
    )
    assert all(count > 0 for side in sides.values() for count in side), f"a side of the key change is untested {sides}"
    assert held > 0, "no key load took the slot of a lane in the middle of a PDU"


@cocotb.test()
async def test_key_load_boundary(dut):
    rng = random.Random(f"{seed()}-boundary")
    bench = MacBench(dut, rng, latency=(3, 6), ready_rate=1.0)
    await bench.start()
    source = PduSource(rng, bench)
    index = 3
    current = random_key(rng)
    bench.load_key(index, current)
    await bench.run_until_idle()

    def passing_pdu(key):
        while True:
            pdu = source.make(rng.randrange(NUM_CHAN), index, key, kind=1.0)
            if expect(pdu, {index: key}).reason == RSN_NONE:
                return pdu

    # one request accepted two cycles before the done cycle up to one after,
    # signed under the key that the request must read
    for repeat in range(3):
        for offset in (-2, -1, 0, 1):
            for _ in range(rng.randrange(CALENDAR)):
                await bench.step()
            following = random_key(rng)
            bench.load_key(index, following)
            await bench.step()
            sent = bench.key_valid_cycle
            assert sent == bench.cycle
            while bench.cycle < sent + KEY_LOAD_BOUND + offset - 1:
                await bench.step()
            pdu = passing_pdu(current if offset < 0 else following)
            pdu.notes.append(f"offset {offset} from the done cycle")
            bench.send(pdu)
            await bench.step()
            await bench.run_until_idle()
            _, done = bench.key_loads[-1]
            start, reason, seen = bench.outcomes[-1]
            assert seen is pdu
            assert done - sent == KEY_LOAD_BOUND, f"key load took {done - sent} cycles"
            assert start - 1 - done == offset, f"request accepted {start - 1 - done} cycles from done, aimed at {offset}"
            assert reason == RSN_NONE, f"offset {offset}: the model expects reason {reason}"
            current = following
    dut._log.info(f"{bench.checked} results checked around key loads of {KEY_LOAD_BOUND} cycles")


@cocotb.test()
async def test_can_latency(dut):
    rng = random.Random(f"{seed()}-latency")
    bench = MacBench(dut, rng, latency=(6, 6), ready_rate=1.0)
    await bench.start()
    source = PduSource(rng, bench)
    keys = await load_keys(bench, rng, [5])

    # one 64-byte PDU at a time, starting in every phase of the calendar
    figures = []
    for phase in range(CALENDAR):
        for _ in range(phase + 1):
            await bench.step()
        pdu = source.make(CHAN_CAN, 5, keys[5], length=64, kind=1.0)
        pdu.notes.append(f"phase {phase}")
        bench.send(pdu)
        await bench.run_until_idle()
        figures.append((bench.latencies[-1][1], (len(pdu.data) - pdu.fresh_len - pdu.mac_len + 25) // 16))
    for count in sorted(set(blocks for _, blocks in figures)):
        latencies = [latency for latency, blocks in figures if blocks == count]
        dut._log.info(
            f"64-byte PDU on the CAN slot, read latency 6, {count} blocks: {min(latencies)} to"
            f" {max(latencies)} cycles from request to result ({len(latencies)} phases)"
        )
    for latency, blocks in figures:
        # fetch of both cells, one calendar turn at most to reach the lane's slot, then one turn per block
        assert latency <= 4 + 2 * 8 + CALENDAR + 7 + CALENDAR * blocks + 4, f"latency {latency}"


@cocotb.test()
async def test_channel_throughput(dut):
    rng = random.Random(f"{seed()}-throughput")
    bench = MacBench(dut, rng, latency=(4, 10), ready_rate=1.0)
    await bench.start()
    source = PduSource(rng, bench)
    keys = await load_keys(bench, rng, [9])

    # 64-byte PDUs queued on every channel, counted in message blocks per cycle
    count = 60
    for chan in range(NUM_CHAN):
        for _ in range(count):
            bench.send(source.make(chan, 9, keys[9], length=64, kind=1.0))
    start = bench.cycle
    finish = [0] * NUM_CHAN
    blocks = [0] * NUM_CHAN
    while not bench.idle:
        seen = len(bench.latencies)
        await bench.step()
        for pdu, _ in bench.latencies[seen:]:
            finish[pdu.chan] = bench.cycle
            blocks[pdu.chan] += (pdu.payload_len + 25) // 16
        assert bench.cycle - start < 100000, "throughput run did not finish"
    rates = [blocks[chan] / (finish[chan] - start) for chan in range(NUM_CHAN)]
    dut._log.info("blocks per cycle by channel: " + ", ".join(f"{rate:.3f}" for rate in rates))
    for chan in range(NUM_CHAN):
        assert rates[chan] >= 0.125, f"channel {chan} reached {rates[chan]:.3f} blocks per cycle, needs 0.125"
