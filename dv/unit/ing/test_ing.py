import itertools
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource
from scapy.all import IP, UDP, TCP, Dot1AD, Dot1Q, Ether, Raw

import ing_model as m

NUM_CHAN = 5
NUM_CAN = 16
NUM_CELL = 4096
KEY_W = 41
STAMP_W = 66
FRAC_W = 16
CELL_IDX_W = 12
LEN_W = 11
REASON_W = 4
DESC_W = 81
CELL_W = 256
TIME_STEP_NS = 7


def field(value, index, width):
    if not isinstance(value, int):
        text = str(value)
        part = text[len(text) - (index + 1) * width:len(text) - index * width]
        return int(part, 2)
    return (value >> (index * width)) & ((1 << width) - 1)


def set_field(value, index, width, new):
    mask = ((1 << width) - 1) << (index * width)
    return (value & ~mask) | ((new & ((1 << width) - 1)) << (index * width))


class Buffer:
    """Free list, cells, links and descriptors of the frame buffer."""

    def __init__(self, dut, cells, log):
        self.dut = dut
        self.log = log
        self.free = deque(range(cells))
        self.total = cells
        self.owned = set()
        self.data = {}
        self.link = {}
        self.desc = {}
        self.write_ready_rate = 1.0
        self.abort_ready_rate = 1.0
        self.aborted = 0
        self.errors = []

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def drive(self):
        self.dut.buf_free_valid.value = 1 if self.free else 0
        self.dut.buf_free_cell.value = self.free[0] if self.free else 0
        self.dut.ing_cell_wr_ready.value = 1 if random.random() < self.write_ready_rate else 0
        self.dut.ing_abort_ready.value = 1 if random.random() < self.abort_ready_rate else 0

    def sample(self):
        dut = self.dut
        if int(dut.ing_free_pop.value):
            if not self.free or int(dut.buf_free_valid.value) == 0:
                self.error("pop from an empty free list")
            else:
                cell = self.free.popleft()
                self.owned.add(cell)
        if int(dut.ing_cell_wr_valid.value) and int(dut.ing_cell_wr_ready.value):
            cell = int(dut.ing_cell_wr_cell.value)
            if cell not in self.owned:
                self.error("write to cell %d that the ingress does not own" % cell)
            self.data[cell] = int(dut.ing_cell_wr_data.value).to_bytes(32, "little")
            self.link[cell] = int(dut.ing_cell_wr_next.value)
        if int(dut.ing_desc_wr_valid.value):
            handle = int(dut.ing_desc_wr_handle.value)
            if handle not in self.owned:
                self.error("descriptor of cell %d that the ingress does not own" % handle)
            self.desc[handle] = int(dut.ing_desc_wr_data.value)
        if int(dut.ing_abort_valid.value) and int(dut.ing_abort_ready.value):
            self.release(int(dut.ing_abort_handle.value), int(dut.ing_abort_ncell.value), "abort")
            self.aborted += 1

    def release(self, handle, ncell, what):
        cell = handle
        for index in range(ncell):
            if cell not in self.owned:
                self.error("%s returns cell %d that is not held" % (what, cell))
                return
            self.owned.discard(cell)
            self.free.append(cell)
            if index < ncell - 1:
                if cell not in self.link:
                    self.error("%s follows an unwritten link of cell %d" % (what, cell))
                    return
                cell = self.link.pop(cell)
            else:
                self.link.pop(cell, None)

    def read(self, handle, length):
        cells = max(1, (length + 31) // 32)
        out = b""
        cell = handle
        for index in range(cells):
            out += self.data.get(cell, b"\xee" * 32)
            if index < cells - 1:
                cell = self.link.get(cell, -1)
        return out[:length], cells


class Sta:
    """Reorder entries per channel, as the order-and-state unit keeps them."""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.entries = [deque() for _ in range(NUM_CHAN)]
        self.closed = deque()
        self.room_rate = [1.0] * NUM_CHAN
        self.room_forced = [None] * NUM_CHAN
        self.errors = []
        self.keys_without_room = 0

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def drive(self):
        room = 0
        for chan in range(NUM_CHAN):
            forced = self.room_forced[chan]
            on = forced if forced is not None else random.random() < self.room_rate[chan]
            room |= (1 if on else 0) << chan
        self.dut.sta_room.value = room

    def sample(self):
        dut = self.dut
        key_valid = int(dut.ing_key_valid.value)
        pdu_valid = int(dut.ing_pdu_valid.value)
        end_valid = int(dut.ing_end_valid.value)
        if not (key_valid or pdu_valid or end_valid):
            return
        room = int(dut.sta_room.value)
        keys = dut.ing_key.value
        key_stamps = dut.ing_key_stamp.value
        key_fracs = dut.ing_key_frac.value
        for chan in range(NUM_CHAN):
            entries = self.entries[chan]
            if (key_valid >> chan) & 1:
                if not (room >> chan) & 1:
                    self.error("key on channel %d without room" % chan)
                entries.append({"chan": chan, "key": field(keys, chan, KEY_W),
                                "stamp": field(key_stamps, chan, STAMP_W), "frac": field(key_fracs, chan, FRAC_W),
                                "pdu": None, "end": None})
            if (pdu_valid >> chan) & 1:
                open_entry = next((entry for entry in entries if entry["pdu"] is None), None)
                if open_entry is None:
                    self.error("PDU message on channel %d without a key" % chan)
                else:
                    open_entry["pdu"] = (field(dut.ing_pdu_handle_valid.value, chan, 1),
                                         field(dut.ing_pdu_handle.value, chan, CELL_IDX_W),
                                         field(dut.ing_pdu_len.value, chan, LEN_W),
                                         field(dut.ing_pdu_reason.value, chan, REASON_W))
            if (end_valid >> chan) & 1:
                if not entries:
                    self.error("end message on channel %d closes nothing" % chan)
                reason = field(dut.ing_end_reason.value, chan, REASON_W)
                stamp = field(dut.ing_end_stamp.value, chan, STAMP_W)
                while entries:
                    entry = entries.popleft()
                    if entry["pdu"] is None:
                        self.error("end message on channel %d closes an entry without PDU" % chan)
                        continue
                    entry["end"] = (reason, stamp)
                    self.closed.append(entry)


class EthRx:
    """Records the cycle, time and epoch of every accepted Ethernet beat."""

    def __init__(self, dut, port):
        self.dut = dut
        self.port = port
        self.frames = []
        self.current = None

    def sample(self, time_ns, time_frac, epoch):
        dut = self.dut
        valid = int(getattr(dut, "eth%d_rx_tvalid" % self.port).value)
        ready = int(getattr(dut, "eth%d_rx_tready" % self.port).value)
        if not (valid and ready):
            return
        stamp = (epoch << 64) | time_ns
        if self.current is None:
            self.current = {"start": stamp, "frac": time_frac}
        if int(getattr(dut, "eth%d_rx_tlast" % self.port).value):
            self.current["end"] = stamp
            self.frames.append(self.current)
            self.current = None


class CanDriver:
    """One CAN controller per bus, holding each beat until it is taken."""

    def __init__(self, dut):
        self.dut = dut
        self.queues = [deque() for _ in range(NUM_CAN)]
        self.current = [None] * NUM_CAN
        self.accepted = [[] for _ in range(NUM_CAN)]
        self.start_rate = 0.7

    def send(self, bus, frame):
        self.queues[bus].append(frame)

    def idle(self):
        return all(not queue for queue in self.queues) and all(cur is None for cur in self.current)

    def sample(self, time_ns, epoch):
        ready = int(self.dut.can_rx_ready.value)
        valid = int(self.dut.can_rx_valid.value)
        for bus in range(NUM_CAN):
            cur = self.current[bus]
            if cur is None or not ((valid >> bus) & 1) or not ((ready >> bus) & 1):
                continue
            stamp = (epoch << 64) | time_ns
            if cur["beat"] == 0:
                cur["first"] = epoch
            cur["beat"] += 1
            if cur["beat"] == len(cur["beats"]):
                self.accepted[bus].append({"epoch": cur["first"], "end": stamp, "frame": cur})
                self.current[bus] = None

    def drive(self):
        dut = self.dut
        valid = data = last = ident = ide = fdf = brs = esi = dlc = stamp = 0
        for bus in range(NUM_CAN):
            cur = self.current[bus]
            if cur is None and self.queues[bus] and random.random() < self.start_rate:
                cur = self.queues[bus].popleft()
                cur["beat"] = 0
                self.current[bus] = cur
            if cur is None:
                continue
            valid |= 1 << bus
            beat = cur["beats"][cur["beat"]]
            data = set_field(data, bus, 64, int.from_bytes(beat, "little"))
            last |= (1 if cur["beat"] == len(cur["beats"]) - 1 else 0) << bus
            junk = 0 if cur["ide"] else cur["junk"] << 11
            ident = set_field(ident, bus, 29, cur["ident"] | junk)
            ide = set_field(ide, bus, 1, cur["ide"])
            fdf = set_field(fdf, bus, 1, cur["fdf"])
            brs = set_field(brs, bus, 1, cur["brs"])
            esi = set_field(esi, bus, 1, cur["esi"])
            dlc = set_field(dlc, bus, 4, cur["dlc"])
            stamp = set_field(stamp, bus, 64, cur["stamp"])
        dut.can_rx_valid.value = valid
        dut.can_rx_data.value = data
        dut.can_rx_last.value = last
        dut.can_rx_id.value = ident
        dut.can_rx_ide.value = ide
        dut.can_rx_fdf.value = fdf
        dut.can_rx_brs.value = brs
        dut.can_rx_esi.value = esi
        dut.can_rx_dlc.value = dlc
        dut.can_rx_stamp.value = stamp


class Env:
    def __init__(self, dut, cells=NUM_CELL, cfg=None, pace=None):
        self.dut = dut
        self.log = dut._log
        self.cfg = cfg or m.TunnelConfig()
        self.buf = Buffer(dut, cells, self.log)
        self.sta = Sta(dut, self.log)
        self.rx = [EthRx(dut, port) for port in range(4)]
        self.can = CanDriver(dut)
        self.sources = []
        for port in range(4):
            bus = AxiStreamBus.from_prefix(dut, "eth%d_rx" % port)
            source = AxiStreamSource(bus, dut.clk, dut.rst_n, reset_active_level=False)
            source.log.setLevel("WARNING")
            self.sources.append(source)
        self.set_pace(pace)
        self.expect_eth = [deque() for _ in range(4)]
        self.expect_can = [deque() for _ in range(NUM_CAN)]
        self.expect_drops = Counter()
        self.seen_drops = Counter()
        self.frame_count = [0] * 4
        self.can_count = [0] * NUM_CAN
        self.flexible = set()
        self.accepted = 0
        self.converted = Counter()
        self.errors = []
        self.time_ns = 100000
        self.time_frac = 0
        self.epoch = 0
        self.step_rate = 0.0
        self.cycle = 0
        self.hold_commit = False
        self.held = deque()
        self.idle_cycles = 0

    def set_pace(self, pace):
        for source in self.sources:
            if pace == "mac":
                source.set_pause_generator(itertools.cycle([False, True, True]))
            elif pace == "random":
                source.set_pause_generator(iter(lambda: random.random() < 0.5, None))
            else:
                source.clear_pause_generator()
                source.pause = False

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def drive_idle(self):
        dut = self.dut
        dut.init_done.value = 0
        dut.time_ns.value = self.time_ns
        dut.time_frac.value = self.time_frac
        dut.time_step.value = 0
        dut.cfg_tun_etype.value = self.cfg.etype
        dut.cfg_tun_udp_port.value = self.cfg.udp_port
        dut.cfg_tun_etype_en.value = int(self.cfg.etype_en)
        dut.cfg_tun_udp_en.value = int(self.cfg.udp_en)
        for name in ("valid", "data", "last", "id", "ide", "fdf", "brs", "esi", "dlc", "stamp"):
            getattr(dut, "can_rx_" + name).value = 0
        self.buf.drive()
        self.sta.drive()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.time_ns.value = self.time_ns
        dut.time_frac.value = self.time_frac
        dut.time_step.value = 0
        dut.cfg_tun_etype.value = self.cfg.etype
        dut.cfg_tun_udp_port.value = self.cfg.udp_port
        dut.cfg_tun_etype_en.value = int(self.cfg.etype_en)
        dut.cfg_tun_udp_en.value = int(self.cfg.udp_en)
        dut.can_rx_valid.value = 0
        dut.can_rx_data.value = 0
        dut.can_rx_last.value = 0
        dut.can_rx_id.value = 0
        dut.can_rx_ide.value = 0
        dut.can_rx_fdf.value = 0
        dut.can_rx_brs.value = 0
        dut.can_rx_esi.value = 0
        dut.can_rx_dlc.value = 0
        dut.can_rx_stamp.value = 0
        self.buf.drive()
        self.sta.drive()
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        # inputs again once the simulator runs, in case it started them at random
        await RisingEdge(dut.clk)
        self.drive_idle()
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        for cycle in range(5):
            await ReadOnly()
            self.check_silent()
            await RisingEdge(dut.clk)
        # every ready stays low until initialization has finished
        for cycle in range(20):
            await ReadOnly()
            self.check_silent()
            for port in range(4):
                if int(getattr(dut, "eth%d_rx_tready" % port).value):
                    self.error("Ethernet ready before init_done")
            if int(dut.can_rx_ready.value):
                self.error("CAN ready before init_done")
            await RisingEdge(dut.clk)
        cocotb.start_soon(self.run())
        dut.init_done.value = 1

    def check_silent(self):
        for name in ("ing_free_pop", "ing_cell_wr_valid", "ing_desc_wr_valid", "ing_abort_valid", "ing_key_valid",
                     "ing_pdu_valid", "ing_pdu_handle_valid", "ing_end_valid", "ing_drop_valid"):
            if int(getattr(self.dut, name).value):
                self.error("%s raised before any input" % name)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.time_ns += TIME_STEP_NS + random.randrange(3)
            self.time_frac = random.getrandbits(FRAC_W)
            dut.time_ns.value = self.time_ns
            dut.time_frac.value = self.time_frac
            step = random.random() < self.step_rate
            dut.time_step.value = 1 if step else 0
            self.buf.drive()
            self.sta.drive()
            self.can.drive()
            await ReadOnly()
            for rx in self.rx:
                rx.sample(self.time_ns, self.time_frac, self.epoch)
            self.can.sample(self.time_ns, self.epoch)
            self.buf.sample()
            self.sta.sample()
            if int(dut.ing_drop_valid.value):
                self.seen_drops[(int(dut.ing_drop_source.value), int(dut.ing_drop_reason.value))] += 1
            if int(dut.epoch.value) != self.epoch:
                self.error("epoch %d, expected %d" % (int(dut.epoch.value), self.epoch))
            if step:
                self.epoch = (self.epoch + 1) % 4
            self.check_closed()

    # stimulus

    async def send_eth(self, port, frame, error=False, error_beat=None, expect=True):
        frame = bytes(frame)
        tuser = [0] * len(frame)
        if error:
            tuser[-1] = 1
        if error_beat is not None and len(frame) > 8 * (error_beat + 1):
            tuser[8 * error_beat] = 1
        if expect:
            frame_id = self.frame_count[port]
            for item in m.expect_eth(frame, error, port, self.cfg, frame_id):
                if item.accepted:
                    self.expect_eth[port].append(item)
                else:
                    self.expect_drops[(item.source, item.reason)] += 1
        self.frame_count[port] += 1
        await self.sources[port].send(AxiStreamFrame(frame, tuser=tuser))

    def send_can(self, bus, ident, ide, fdf, brs, esi, dlc, data, beats=None, expect=True):
        length = m.dlc_length(dlc, fdf)
        if beats is None:
            beats = max(1, (length + 7) // 8)
        padded = bytes(data[:length]) + bytes(random.randrange(256) for _ in range(8 * beats))
        chunks = [padded[8 * i:8 * i + 8] for i in range(beats)]
        stamp = random.getrandbits(64)
        frame = {"ident": ident, "ide": ide, "fdf": fdf, "brs": brs, "esi": esi, "dlc": dlc,
                 "stamp": stamp, "beats": chunks, "data": bytes(data[:length]), "junk": random.getrandbits(18)}
        frame_id = self.can_count[bus]
        self.can_count[bus] += 1
        frame["id"] = frame_id
        if expect:
            item = m.expect_can(bus, ide, ident, fdf, brs, esi, dlc, beats, frame_id, stamp)
            if item.accepted:
                item.data = frame["data"]
                self.expect_can[bus].append(item)
            else:
                self.expect_drops[(item.source, item.reason)] += 1
        self.can.send(bus, frame)

    # checking

    def check_closed(self):
        while self.sta.closed:
            entry = self.sta.closed.popleft()
            handle_valid, handle, length, pdu_reason = entry["pdu"]
            end_reason, end_stamp = entry["end"]
            reason = pdu_reason if pdu_reason != m.RSN_NONE else end_reason
            source = (entry["key"] >> 34) & 0x1F
            if reason != m.RSN_NONE:
                if handle_valid:
                    if self.hold_commit:
                        self.held.append((handle, length))
                    else:
                        self.free_chain(handle, length)
                self.seen_drops[(source, reason)] += 1
                continue
            if not handle_valid:
                self.error("accepted entry without a stored handle")
                continue
            self.accepted += 1
            self.check_accepted(entry, handle, length, end_stamp)
            if self.hold_commit:
                self.held.append((handle, length))
            else:
                self.free_chain(handle, length)

    def free_chain(self, handle, length):
        desc = self.buf.desc.get(handle)
        if desc is None:
            self.error("no descriptor for handle %d" % handle)
            return
        self.buf.release(handle, max(1, ((desc & 0x7FF) + 31) // 32), "commit")
        del self.buf.desc[handle]

    def release_held(self):
        while self.held:
            self.free_chain(*self.held.popleft())

    def check_accepted(self, entry, handle, length, end_stamp):
        chan = entry["chan"]
        key = entry["key"]
        source = (key >> 34) & 0x1F
        if chan < 4:
            queue = self.expect_eth[chan]
        else:
            queue = self.expect_can[source] if source < NUM_CAN else deque()
        while True:
            if not queue:
                self.error("channel %d accepted an entry that was not expected: key %x" % (chan, key))
                return
            item = queue.popleft()
            if item.key == key and len(item.data) == length and \
                    (not self.flexible or self.buf.read(handle, length)[0] == item.data):
                break
            if self.flexible:
                # the expected PDU was refused for lack of room or cells
                self.converted[item.source] += 1
                continue
            self.error("channel %d key %x length %d, expected key %x length %d" %
                       (chan, key, length, item.key, len(item.data)))
            return
        stored, cells = self.buf.read(handle, length)
        if stored != item.data:
            self.error("channel %d stored bytes differ: %s expected %s" % (chan, stored.hex(), item.data.hex()))
        if chan < 4:
            times = self.rx[chan].frames[item.frame]
            start, end = times["start"], times["end"]
            frac = times["frac"]
            stamp32 = item.stamp32 if item.kind == m.KIND_PDU else start & 0xFFFFFFFF
        else:
            accepted = self.can.accepted[source][item.frame]
            start = (accepted["epoch"] << 64) | item.can_stamp
            end = accepted["end"]
            frac = 0
            stamp32 = item.stamp32
        if entry["stamp"] != start:
            self.error("channel %d start stamp %x, expected %x" % (chan, entry["stamp"], start))
        if entry["frac"] != frac:
            self.error("channel %d start fraction %x, expected %x" % (chan, entry["frac"], frac))
        if end_stamp != end:
            self.error("channel %d end stamp %x, expected %x" % (chan, end_stamp, end))
        want = m.desc_word(length, item.kind, item.bus, item.ide, item.ident, item.flags & 1,
                           (item.flags >> 1) & 1, (item.flags >> 2) & 1, stamp32)
        desc = self.buf.desc.get(handle)
        if desc != want:
            self.error("channel %d descriptor %x, expected %x" % (chan, desc or 0, want))
        # chain written: the last cell's bytes past the length are zero
        if length and (self.buf.data.get(handle) is None):
            self.error("handle %d never written" % handle)
        last_cell_bytes = length - 32 * (cells - 1)
        if length and item.kind == m.KIND_PDU:
            cell = handle
            for _ in range(cells - 1):
                cell = self.buf.link.get(cell, -1)
            tail = self.buf.data.get(cell, b"")[last_cell_bytes:]
            if any(tail):
                self.error("channel %d bytes past the PDU are not zero" % chan)

    async def drain(self, limit=200000):
        dut = self.dut
        quiet = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            busy = any(not source.idle() for source in self.sources) or not self.can.idle()
            pending = any(self.sta.entries) or bool(self.sta.closed)
            if not busy and not pending:
                quiet += 1
                if quiet > 300:
                    return
            else:
                quiet = 0
        self.error("traffic did not drain")

    def finish(self, leak_check=True):
        errors = self.errors + self.buf.errors + self.sta.errors
        for port in range(4):
            for item in self.expect_eth[port]:
                if self.flexible:
                    self.converted[item.source] += 1
                else:
                    errors.append("port %d: expected PDU or frame never accepted (frame %d)" % (port, item.frame))
        for bus in range(NUM_CAN):
            for item in self.expect_can[bus]:
                if self.flexible:
                    self.converted[item.source] += 1
                else:
                    errors.append("bus %d: expected frame never accepted (frame %d)" % (bus, item.frame))
        seen = Counter(self.seen_drops)
        expected = Counter(self.expect_drops)
        for source, count in self.converted.items():
            flex = sum(seen[(source, reason)] for reason in self.flexible) - \
                sum(expected[(source, reason)] for reason in self.flexible)
            if flex != count:
                errors.append("source %d: %d refused outcomes, %d expected PDUs missing" % (source, flex, count))
            for reason in self.flexible:
                seen.pop((source, reason), None)
                expected.pop((source, reason), None)
        if +seen != +expected:
            errors.append("drops seen %s, expected %s" % (dict(+seen), dict(+expected)))
        if leak_check:
            if len(self.buf.free) != self.buf.total or self.buf.owned:
                errors.append("%d of %d cells back on the free list, %d still held" %
                              (len(self.buf.free), self.buf.total, len(self.buf.owned)))
        self.log.info("accepted %d, drops %d, aborts %d", self.accepted, sum(self.seen_drops.values()),
                      self.buf.aborted)
        assert not errors, "\n".join(errors[:30])


# frame generators

def rand_mac():
    return ":".join("%02x" % random.randrange(256) for _ in range(6))


def rand_payload(n):
    return bytes(random.randrange(256) for _ in range(n))


def eth_frame(kind=None, size=None, cfg=None):
    cfg = cfg or m.TunnelConfig()
    kind = kind or random.choice(["raw", "vlan", "qinq", "ip", "udp", "udp_opt", "frag", "ver"])
    head = Ether(dst=rand_mac(), src=rand_mac())
    if kind in ("vlan",):
        head = head / Dot1Q(vlan=random.randrange(4096), prio=random.randrange(8))
    if kind in ("qinq",):
        head = head / Dot1AD(vlan=random.randrange(4096)) / Dot1Q(vlan=random.randrange(4096))
    size = size if size is not None else random.choice([60, 64, random.randrange(60, 200),
                                                        random.randrange(60, 1537)])
    if kind in ("raw", "vlan", "qinq"):
        etype = random.choice([0x0806, 0x86DD, 0x88F7, 0x1234, 0x0800])
        if etype == cfg.etype:
            etype = 0x0806
        if kind == "raw":
            frame = bytes(Ether(dst=rand_mac(), src=rand_mac(), type=etype))
        elif kind == "vlan":
            frame = bytes(Ether(dst=rand_mac(), src=rand_mac()) / Dot1Q(vlan=random.randrange(4096), type=etype))
        else:
            frame = bytes(Ether(dst=rand_mac(), src=rand_mac()) / Dot1AD(vlan=random.randrange(4096)) /
                          Dot1Q(vlan=random.randrange(4096), type=etype))
    else:
        if random.random() < 0.3:
            head = head / Dot1Q(vlan=random.randrange(4096))
        options = b""
        if kind == "udp_opt":
            options = b"\x01" * (4 * random.randrange(1, 11))
        ip = IP(src="10.0.0.1", dst="10.0.0.2", options=options) if options else IP(src="10.0.0.1", dst="10.0.0.2")
        if kind == "ip":
            frame = bytes(head / ip / TCP(sport=random.randrange(65536), dport=random.randrange(65536)))
        elif kind == "frag":
            ip.flags = "MF" if random.random() < 0.5 else 0
            ip.frag = 0 if ip.flags else random.randrange(1, 100)
            frame = bytes(head / ip / UDP(sport=1, dport=random.randrange(65536)))
        elif kind == "ver":
            frame = bytearray(bytes(head / ip / UDP(sport=1, dport=random.randrange(65536))))
            l3 = len(bytes(head))
            frame[l3] = random.choice([0x65, 0x43, 0x44])
            frame = bytes(frame)
        else:
            dport = random.randrange(65536)
            if dport == cfg.udp_port:
                dport += 1
            frame = bytes(head / ip / UDP(sport=random.randrange(65536), dport=dport))
    if len(frame) < size:
        frame += rand_payload(size - len(frame))
    return frame


def rand_pdu(zero=False, fd=None):
    fd = random.random() < 0.5 if fd is None else fd
    if zero:
        length = 0
    elif fd:
        length = random.choice([0, 1, 5, 8, 12, 16, 20, 24, 32, 48, 64])
    else:
        length = random.randrange(9)
    ide = random.randrange(2)
    ident = random.getrandbits(29) if ide else random.getrandbits(11)
    return dict(bus=random.randrange(16), ide=ide, ident=ident, fdf=int(fd), brs=random.randrange(2),
                esi=random.randrange(2), stamp=random.getrandbits(32), data=rand_payload(length))


def tunnel_payload(pdus, count=None):
    body = b"".join(m.build_pdu(**pdu) for pdu in pdus)
    return bytes([len(pdus) if count is None else count]) + body


def tunnel_frame(pdus, udp=False, cfg=None, count=None, vlan=False, bad_csum=False, options=b"", pad=True):
    cfg = cfg or m.TunnelConfig()
    payload = tunnel_payload(pdus, count)
    head = Ether(dst=rand_mac(), src=rand_mac())
    if vlan:
        head = head / Dot1Q(vlan=random.randrange(4096))
    if udp:
        ip = IP(src="192.168.1.1", dst="192.168.1.2", options=options) if options else \
            IP(src="192.168.1.1", dst="192.168.1.2")
        frame = bytearray(bytes(head / ip / UDP(sport=4000, dport=cfg.udp_port) / Raw(payload)))
        if bad_csum:
            l3 = len(bytes(head))
            frame[l3 + 10] ^= 0x5A
        frame = bytes(frame)
    else:
        if vlan:
            head = Ether(dst=rand_mac(), src=rand_mac()) / Dot1Q(vlan=random.randrange(4096), type=cfg.etype)
        else:
            head = Ether(dst=rand_mac(), src=rand_mac(), type=cfg.etype)
        frame = bytes(head) + payload
    if pad and len(frame) < 60:
        frame += bytes(60 - len(frame))
    return frame


async def sacrificial(env):
    # the first frame of every port and bus after initialization is dropped
    for port in range(4):
        await env.send_eth(port, eth_frame("raw", 64), expect=False)
    for bus in range(NUM_CAN):
        env.send_can(bus, 1, 0, 0, 0, 0, 1, b"\x00", expect=False)


async def setup(dut, seed_offset=0, **kwargs):
    env = Env(dut, **kwargs)
    await env.start()
    await sacrificial(env)
    return env


@cocotb.test()
async def test_eth_frames(dut):
    """Ethernet, VLAN and IPv4 frames of every kind at line rate and in bursts."""
    env = await setup(dut, pace="mac")
    env.step_rate = 0.002
    env.buf.write_ready_rate = 0.8
    for _ in range(160):
        port = random.randrange(4)
        await env.send_eth(port, eth_frame())
    await env.drain()
    # two ports at one beat per cycle, two at the MAC rate
    env.sources[0].clear_pause_generator()
    env.sources[0].pause = False
    env.sources[3].clear_pause_generator()
    env.sources[3].pause = False
    for _ in range(60):
        port = random.randrange(4)
        await env.send_eth(port, eth_frame())
    await env.drain()
    env.finish()


@cocotb.test()
async def test_eth_errors(dut):
    """Runts, oversize frames and receive errors, with and without a key."""
    env = await setup(dut, pace="random")
    for _ in range(80):
        port = random.randrange(4)
        choice = random.randrange(6)
        if choice == 0:
            frame = eth_frame("raw", random.randrange(60))[:random.randrange(1, 60)]
        elif choice == 1:
            frame = eth_frame(random.choice(["raw", "udp"]), random.randrange(1537, 1700))
        elif choice == 2:
            frame = eth_frame(size=random.choice([60, 59, 1536, 1537]))
        else:
            frame = eth_frame()
        error = random.random() < 0.3
        error_beat = random.randrange(3) if (not error and random.random() < 0.3) else None
        await env.send_eth(port, frame, error=error, error_beat=error_beat)
    await env.drain()
    env.finish()


@cocotb.test()
async def test_tunnels(dut):
    """Tunnel frames in both encapsulations, with every kind of format error."""
    env = await setup(dut, pace="mac")
    for index in range(120):
        port = random.randrange(4)
        udp = random.random() < 0.5
        pdus = [rand_pdu() for _ in range(random.randrange(1, 12))]
        kwargs = dict(udp=udp, vlan=random.random() < 0.3)
        if udp and random.random() < 0.3:
            kwargs["options"] = b"\x01" * (4 * random.randrange(1, 6))
        fault = random.randrange(10)
        frame = None
        if fault == 0:
            kwargs["count"] = random.choice([0, 33, 200])
        elif fault == 1:
            pdus[random.randrange(len(pdus))]["bus"] = random.randrange(16, 256)
        elif fault == 2:
            bad = pdus[random.randrange(len(pdus))]
            bad["fdf"] = 0
            bad["data"] = rand_payload(random.choice([9, 12, 64]))
        elif fault == 3:
            kwargs["count"] = len(pdus) + random.randrange(1, 4)
            kwargs["pad"] = False
        elif fault == 4 and udp:
            kwargs["bad_csum"] = True
        elif fault == 5:
            frame = tunnel_frame(pdus, **kwargs)
            frame = frame[:len(frame) - random.randrange(1, 10)]
        if frame is None:
            frame = tunnel_frame(pdus, **kwargs)
        error = random.random() < 0.05
        await env.send_eth(port, frame, error=error)
    await env.drain()
    env.finish()


@cocotb.test()
async def test_tunnel_rate(dut):
    """Streams of 0-byte and short PDUs on all ports, paced and in bursts."""
    env = await setup(dut, pace="mac")
    for _ in range(12):
        for port in range(4):
            pdus = [rand_pdu(zero=random.random() < 0.7) for _ in range(32)]
            pdus = [dict(p, data=p["data"][:random.choice([0, 0, 1, 8])]) for p in pdus]
            for pdu in pdus:
                if pdu["fdf"] == 0 and len(pdu["data"]) > 8:
                    pdu["data"] = pdu["data"][:8]
            await env.send_eth(port, tunnel_frame(pdus, udp=random.random() < 0.5))
    await env.drain()
    # one full-rate burst per port at the same time, each a frame of 32 PDUs
    env.set_pace(None)
    for _ in range(3):
        for port in range(4):
            pdus = [rand_pdu(zero=True) for _ in range(32)]
            await env.send_eth(port, tunnel_frame(pdus, udp=port % 2 == 1))
        await env.drain()
    env.finish()


@cocotb.test()
async def test_can_frames(dut):
    """CAN frames on every bus, every length code, and wrong beat counts."""
    env = await setup(dut)
    env.step_rate = 0.01
    for _ in range(200):
        bus = random.randrange(NUM_CAN)
        fdf = random.randrange(2)
        dlc = random.randrange(16)
        ide = random.randrange(2)
        ident = random.getrandbits(29) if ide else random.getrandbits(11)
        length = m.dlc_length(dlc, fdf)
        beats = None
        if random.random() < 0.15:
            beats = random.choice([1, 2, 3, 5, 9, 10])
        env.send_can(bus, ident, ide, fdf, random.randrange(2), random.randrange(2), dlc,
                     rand_payload(length), beats=beats)
    await env.drain()
    env.finish()


@cocotb.test()
async def test_mixed_room(dut):
    """All ports and buses at once while reorder room comes and goes."""
    env = await setup(dut, pace="mac")
    env.flexible = {m.RSN_ROQ_FULL}
    env.sta.room_rate = [0.7, 0.9, 0.5, 1.0, 0.6]
    for _ in range(100):
        port = random.randrange(4)
        if random.random() < 0.5:
            await env.send_eth(port, eth_frame())
        else:
            pdus = [rand_pdu() for _ in range(random.randrange(1, 8))]
            await env.send_eth(port, tunnel_frame(pdus, udp=random.random() < 0.5))
        if random.random() < 0.5:
            env.send_can(random.randrange(NUM_CAN), random.getrandbits(11), 0, 1, 0, 0,
                         random.randrange(16), rand_payload(64))
    await env.drain()
    # channel 2 without room for a whole burst: every frame is refused
    env.sta.room_forced[2] = False
    for _ in range(5):
        await env.send_eth(2, eth_frame("udp", 100))
    await env.drain()
    refused = sum(count for (source, reason), count in env.seen_drops.items()
                  if source == 18 and reason == m.RSN_ROQ_FULL)
    assert refused >= 5, "frames without room were not refused"
    env.finish()


@cocotb.test()
async def test_buffer_full(dut):
    """Few free cells: frames and PDUs that find none are dropped, no cell leaks."""
    env = await setup(dut, cells=24, pace="mac")
    env.flexible = {m.RSN_BUF_FULL}
    env.buf.abort_ready_rate = 0.5
    env.hold_commit = True
    for _ in range(40):
        port = random.randrange(4)
        if random.random() < 0.5:
            await env.send_eth(port, eth_frame(size=random.randrange(60, 400)))
        else:
            pdus = [rand_pdu() for _ in range(random.randrange(1, 10))]
            await env.send_eth(port, tunnel_frame(pdus))
        env.send_can(random.randrange(NUM_CAN), random.getrandbits(11), 0, 1, 0, 0, 15, rand_payload(64))
        if random.random() < 0.2:
            await ClockCycles(dut.clk, 200)
            env.release_held()
    await env.drain()
    env.release_held()
    await ClockCycles(dut.clk, 50)
    full = sum(count for (source, reason), count in env.seen_drops.items() if reason == m.RSN_BUF_FULL)
    assert full > 0, "no buffer-full drop although cells ran out"
    env.finish()


@cocotb.test()
async def test_queue_full(dut):
    """Cell writes held off until the record queues fill: frames are shed as
    buffer full while receive stays ready, and traffic recovers afterwards."""
    env = await setup(dut)
    env.flexible = {m.RSN_BUF_FULL}
    env.buf.write_ready_rate = 0.0
    for _ in range(12):
        for port in range(4):
            if random.random() < 0.5:
                await env.send_eth(port, eth_frame(size=random.randrange(200, 1537)))
            else:
                pdus = [rand_pdu() for _ in range(random.randrange(8, 33))]
                await env.send_eth(port, tunnel_frame(pdus))
    for _ in range(3000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for port in range(4):
            if not int(getattr(dut, "eth%d_rx_tready" % port).value):
                env.error("port %d not ready while the record queue is full" % port)
    env.buf.write_ready_rate = 1.0
    await env.drain()
    shed = sum(count for (source, reason), count in env.seen_drops.items() if reason == m.RSN_BUF_FULL)
    assert shed > 0, "no frame was shed although the queues were full"
    # after the queues drained, nothing more is lost
    before = env.accepted
    for port in range(4):
        await env.send_eth(port, eth_frame("udp", 300))
    await env.drain()
    assert env.accepted == before + 4, "traffic did not recover"
    env.finish()


@cocotb.test()
async def test_shed_without_room(dut):
    """Frames keyed while the record queues fill, then refused for lack of
    reorder room and shed: each is reported exactly once."""
    env = await setup(dut)
    env.flexible = {m.RSN_BUF_FULL, m.RSN_ROQ_FULL}
    env.buf.write_ready_rate = 0.0
    for port in range(4):
        if port < 2:
            await env.send_eth(port, eth_frame(random.choice(["raw", "udp"]), random.randrange(1200, 1537)))
        else:
            pdus = [rand_pdu(fd=True) for _ in range(18)]
            for pdu in pdus:
                pdu["data"] = rand_payload(random.choice([48, 64]))
            await env.send_eth(port, tunnel_frame(pdus, udp=port == 3))
    while not all(source.idle() for source in env.sources):
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 50)

    # the keys reach the stores only now, and find no room
    for chan in range(4):
        env.sta.room_forced[chan] = False
    env.buf.write_ready_rate = 1.0
    await env.drain()
    refused = sum(count for (source, reason), count in env.seen_drops.items() if reason in env.flexible)
    assert refused >= 4, "frames without room were not refused"

    for chan in range(4):
        env.sta.room_forced[chan] = None
    for port in range(4):
        await env.send_eth(port, eth_frame("udp", 300))
    await env.drain()
    env.finish()


@cocotb.test()
async def test_long_frames(dut):
    """Ethernet frames of more than 512 beats and CAN frames of more than 16
    beats are dropped, and the next frame of the port or bus is taken."""
    env = await setup(dut)
    for port in range(4):
        size = random.choice([4105, 4600, 6000])
        await env.send_eth(port, eth_frame(random.choice(["raw", "udp"]), size))
        await env.send_eth(port, eth_frame())
    for bus in range(NUM_CAN):
        fdf = random.randrange(2)
        dlc = random.randrange(16)
        payload = rand_payload(m.dlc_length(dlc, fdf))
        env.send_can(bus, random.getrandbits(11), 0, fdf, 0, 0, dlc, payload, beats=random.choice([17, 20, 31]))
        env.send_can(bus, random.getrandbits(11), 0, fdf, 0, 0, dlc, payload)
    await env.drain()
    env.finish()


@cocotb.test()
async def test_udp_header_past_end(dut):
    """IPv4 UDP frames with IP options, cut before the end of the UDP header,
    form an Ethernet key."""
    env = await setup(dut)
    for index in range(32):
        vlan = index % 2 == 1
        head = Ether(dst=rand_mac(), src=rand_mac())
        if vlan:
            head = head / Dot1Q(vlan=random.randrange(4096))
        words = random.randrange(4 if vlan else 5, 11)
        ip = IP(src="10.0.0.1", dst="10.0.0.2", options=b"\x01" * (4 * words))
        frame = bytes(head / ip / UDP(sport=1, dport=random.randrange(65536)))
        udp_end = len(bytes(head)) + 20 + 4 * words + 8
        await env.send_eth(index % 4, frame[:random.randrange(60, udp_end)])
    await env.drain()
    env.finish()


@cocotb.test()
async def test_pdu_alignments(dut):
    """Tunnel PDUs of every length at every byte offset within a beat, and a
    last PDU cut 33 to 39 bytes into its data, in both encapsulations."""
    env = await setup(dut, pace="mac")
    lengths = list(range(9)) + [12, 16, 20, 24, 32, 48, 64]
    for udp in (False, True):
        for lead in range(8):
            first = dict(rand_pdu(fd=False), data=rand_payload(lead))
            pdus = [first] + [dict(rand_pdu(fd=True), data=rand_payload(n)) for n in random.sample(lengths, 16)]
            await env.send_eth(random.randrange(4), tunnel_frame(pdus, udp=udp))
            for kept in range(33, 40):
                frame = tunnel_frame([first, dict(rand_pdu(fd=True), data=rand_payload(48))], udp=udp, pad=False)
                await env.send_eth(random.randrange(4), frame[:len(frame) - 48 + kept])
    await env.drain()
    env.finish()
