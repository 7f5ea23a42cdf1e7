import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamSink

import egr_eth_model as model

NUM_CAN = 16
NUM_ETH = 4
NUM_PORT = 20
NUM_CELL = 4096
CELL_BYTES = 32
ENQ_W = model.ENQ_W
CLOCK_NS = 10
CAN_LENGTHS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64]


def to_cycle(time_ps):
    return int(time_ps) // (CLOCK_NS * 1000)


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class Env:
    """Buffer model, enqueue driver and per-port scoreboards around cvy_egr."""

    def __init__(self, dut, name):
        self.dut = dut
        self.rng = random.Random(f"{seed()}-{name}")
        self.cycle = 0
        self.errors = []

        # buffer model
        self.free = deque(self.rng.sample(range(NUM_CELL), NUM_CELL))
        self.cells = {}
        self.links = {}
        self.chain = {}
        self.desc = {}
        self.ref = {}
        self.rd_q = deque()
        self.rd_due = 0
        self.desc_q = deque()
        self.desc_due = 0
        self.rd_ready = 0
        self.desc_ready = 0
        self.dec_ready = 0
        self.latency = (2, 8)
        self.p_rd_ready = 0.8
        self.p_dec_ready = 0.7
        self.decs = 0
        self.dec_total = 0
        self.dec_counts = [0] * (NUM_PORT + 1)

        # enqueue driver: per port, entries with the earliest cycle to send
        self.enq = [deque() for _ in range(NUM_PORT)]
        self.enq_time = {}
        self.drop_count = [0] * NUM_PORT
        self.sent_count = [0] * NUM_PORT

        # expectations per Ethernet port
        self.exp_eth = [[[] for _ in range(4)] for _ in range(NUM_ETH)]
        self.exp_pdu = [[] for _ in range(NUM_ETH)]
        self.next_id = 1

        self.time_base = 0
        self.step_at = None

        # CAN buses share the read ports
        self.exp_can = [[] for _ in range(NUM_CAN)]
        self.can_frames = [[] for _ in range(NUM_CAN)]
        self.can_beats = [[] for _ in range(NUM_CAN)]
        self.p_can_ready = 1.0

        self.cfg = {}
        self.tpl = []
        self.sinks = []
        self.frames = [[] for _ in range(NUM_ETH)]
        self.beat_problems = []

    # configuration

    def default_config(self):
        rng = self.rng
        self.cfg = {
            "pack_en": 0xF,
            "flush_ns": 10000,
            "speed": [10] * NUM_ETH,
            "etype": 0x88B5,
            "udp_port": 49152,
        }
        self.tpl = []
        for p in range(NUM_ETH):
            self.tpl.append({
                "udp": 0,
                "vlan": 0,
                "class": 0,
                "dmac": 0x02CC00000000 | (p << 24) | rng.getrandbits(24),
                "smac": 0x02DD00000000 | (p << 24) | rng.getrandbits(24),
                "vid": rng.getrandbits(12),
                "pcp": rng.getrandbits(3),
                "ip_src": rng.getrandbits(32),
                "ip_dst": rng.getrandbits(32),
                "udp_src": rng.getrandbits(16),
                "ttl": rng.randint(1, 255),
                "tos": rng.getrandbits(8),
            })

    def apply_config(self):
        dut = self.dut
        cfg = self.cfg
        dut.cfg_pack_en.value = cfg["pack_en"]
        dut.cfg_flush_ns.value = cfg["flush_ns"]
        dut.cfg_port_speed.value = sum(s << (4 * p) for p, s in enumerate(cfg["speed"]))
        dut.cfg_tun_etype.value = cfg["etype"]
        dut.cfg_tun_udp_port.value = cfg["udp_port"]

        def pack(field, width):
            return sum(t[field] << (width * p) for p, t in enumerate(self.tpl))

        dut.cfg_tpl_udp.value = pack("udp", 1)
        dut.cfg_tpl_vlan_en.value = pack("vlan", 1)
        dut.cfg_tpl_class.value = pack("class", 2)
        dut.cfg_tpl_dmac.value = pack("dmac", 48)
        dut.cfg_tpl_smac.value = pack("smac", 48)
        dut.cfg_tpl_vid.value = pack("vid", 12)
        dut.cfg_tpl_pcp.value = pack("pcp", 3)
        dut.cfg_tpl_ip_src.value = pack("ip_src", 32)
        dut.cfg_tpl_ip_dst.value = pack("ip_dst", 32)
        dut.cfg_tpl_udp_src.value = pack("udp_src", 16)
        dut.cfg_tpl_ttl.value = pack("ttl", 8)
        dut.cfg_tpl_tos.value = pack("tos", 8)
        model.bind_tunnel(cfg["etype"], cfg["udp_port"])

    # start

    async def start(self, pause=None):
        dut = self.dut
        if not self.cfg:
            self.default_config()
        dut.rst_n.value = 0
        dut.time_ns.value = 0
        dut.time_step.value = 0
        dut.rel_enq_valid.value = 0
        dut.rel_enq_entry.value = 0
        dut.egr_rd_req_ready.value = 0
        dut.buf_rd_rsp_valid.value = 0
        dut.buf_rd_rsp_tag.value = 0
        dut.buf_rd_rsp_data.value = 0
        dut.buf_rd_rsp_next.value = 0
        dut.egr_desc_rd_ready.value = 0
        dut.buf_desc_rsp_valid.value = 0
        dut.buf_desc_rsp_tag.value = 0
        dut.buf_desc_rsp_data.value = 0
        dut.egr_ref_dec_ready.value = 0
        dut.can_tx_ready.value = 0xFFFF
        for p in range(NUM_ETH):
            getattr(dut, f"eth{p}_tx_tready").value = 0
        self.apply_config()
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for p in range(NUM_ETH):
            sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"eth{p}_tx"), dut.clk, dut.rst_n,
                                 reset_active_level=False)
            sink.log.setLevel(logging.WARNING)
            if pause is not None:
                sink.set_pause_generator(pause(p))
            self.sinks.append(sink)
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        self.origin = get_sim_time(unit="ps")
        cocotb.start_soon(self.run())
        cocotb.start_soon(self.watch_beats())
        await ClockCycles(dut.clk, 2)
        if int(dut.egr_init_done.value) != 1:
            self.errors.append("egr_init_done low after reset")

    # buffer model

    def store(self, data, desc):
        ncell = max(1, (len(data) + CELL_BYTES - 1) // CELL_BYTES)
        if len(self.free) < ncell:
            raise RuntimeError("buffer model out of cells")
        chain = [self.free.popleft() for _ in range(ncell)]
        for i, cell in enumerate(chain):
            chunk = data[i * CELL_BYTES:(i + 1) * CELL_BYTES]
            # bytes past the end of the frame hold garbage in a real buffer
            chunk = chunk + bytes(self.rng.getrandbits(8) for _ in range(CELL_BYTES - len(chunk)))
            self.cells[cell] = chunk
            self.links[cell] = chain[i + 1] if i + 1 < ncell else self.rng.randrange(NUM_CELL)
        handle = chain[0]
        self.chain[handle] = chain
        self.desc[handle] = desc
        self.ref[handle] = 0
        return handle

    def release(self, handle):
        for cell in self.chain.pop(handle):
            del self.cells[cell]
            del self.links[cell]
            self.free.append(cell)
        del self.desc[handle]
        del self.ref[handle]

    # driving

    def enqueue(self, port, entry, not_before=0):
        self.enq[port].append((not_before, entry))

    def add_eth(self, port, data, vlan_op=0, vid=0, pcp=0, eth_class=0, not_before=0, handle=None):
        if handle is None:
            desc = model.desc_word(len(data), model.KIND_ETH, 0, 0, 0, 0, 0, 0, self.rng.getrandbits(32))
            handle = self.store(data, desc)
        self.ref[handle] += 1
        entry = model.enq_word(handle, model.KIND_ETH, len(data), vlan_op=vlan_op, vid=vid, pcp=pcp,
                               eth_class=eth_class, src=self.rng.randrange(20))
        expected = model.expected_eth(data, vlan_op, vid, pcp)
        self.exp_eth[port][eth_class].append({"handle": handle, "bytes": expected})
        self.enqueue(16 + port, entry, not_before)
        return handle

    def random_eth(self, length=None, tag=None):
        rng = self.rng
        if length is None:
            length = rng.choice([60, 61, 63, 64, 65, 100, rng.randint(60, 1536), rng.randint(60, 300), 1536])
        dst = bytes([0x00, 0x11]) + rng.getrandbits(32).to_bytes(4, "big")
        src = bytes([0x00, 0x22]) + rng.getrandbits(32).to_bytes(4, "big")
        if tag is None:
            tag = rng.choice(["none", "none", "c", "s", "cc"])
        head = dst + src
        if tag in ("c", "cc"):
            head += b"\x81\x00" + rng.getrandbits(16).to_bytes(2, "big")
        if tag == "s":
            head += b"\x88\xa8" + rng.getrandbits(16).to_bytes(2, "big")
        if tag == "cc":
            head += b"\x81\x00" + rng.getrandbits(16).to_bytes(2, "big")
        head += rng.choice([b"\x08\x00", b"\x86\xdd", b"\x12\x34"])
        serial = self.next_id.to_bytes(4, "big")
        self.next_id += 1
        body = serial + bytes(rng.getrandbits(8) for _ in range(max(0, length - len(head) - 4)))
        return (head + body)[:length]

    def add_can(self, bus, record, not_before=0):
        """Send an already stored PDU to a CAN bus as well."""
        self.ref[record["handle"]] += 1
        entry = model.enq_word(record["handle"], model.KIND_PDU, len(record["data"]), ide=record["ide"],
                               ident=record["id"], src=self.rng.randrange(20))
        self.exp_can[bus].append(record)
        self.enqueue(bus, entry, not_before)

    def make_pdu(self, length=None):
        rng = self.rng
        fdf = rng.getrandbits(1)
        if length is None:
            length = rng.choice(CAN_LENGTHS if fdf else CAN_LENGTHS[:9])
        pdu = {
            "data": bytes(rng.getrandbits(8) for _ in range(length)),
            "bus": rng.randrange(16),
            "fdf": fdf,
            "brs": rng.getrandbits(1) & fdf,
            "esi": rng.getrandbits(1),
            "stamp": rng.getrandbits(32),
            "native_ide": rng.getrandbits(1),
            "native_id": rng.getrandbits(29),
            "ide": rng.getrandbits(1),
        }
        pdu["id"] = rng.getrandbits(29) if pdu["ide"] else rng.getrandbits(11)
        return pdu

    def add_pdu(self, port, length=None, not_before=0, handle=None, pdu=None):
        rng = self.rng
        if pdu is None:
            pdu = self.make_pdu(length)
        if handle is None:
            desc = model.desc_word(len(pdu["data"]), model.KIND_PDU, pdu["bus"], pdu["native_ide"],
                                   pdu["native_id"], pdu["fdf"], pdu["brs"], pdu["esi"], pdu["stamp"])
            handle = self.store(pdu["data"], desc)
        self.ref[handle] += 1
        entry = model.enq_word(handle, model.KIND_PDU, len(pdu["data"]), ide=pdu["ide"], ident=pdu["id"],
                               vlan_op=rng.randrange(4), vid=rng.getrandbits(12), pcp=rng.getrandbits(3),
                               eth_class=rng.randrange(4), src=rng.randrange(20))
        record = dict(pdu)
        record["handle"] = handle
        if port is not None:
            self.exp_pdu[port].append(record)
            self.enqueue(16 + port, entry, not_before)
        else:
            self.ref[handle] -= 1
        return record

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.sample()
            self.drive()

    def sample(self):
        dut = self.dut
        if self.rd_ready and int(dut.egr_rd_req_valid.value):
            cell = int(dut.egr_rd_req_cell.value)
            tag = int(dut.egr_rd_req_tag.value)
            self.rd_due = max(self.rd_due + 1, self.cycle + self.rng.randint(*self.latency))
            self.rd_q.append((self.rd_due, tag, cell))
            if cell not in self.cells:
                self.errors.append(f"cycle {self.cycle}: read of free cell {cell}")
        if self.desc_ready and int(dut.egr_desc_rd_valid.value):
            handle = int(dut.egr_desc_rd_handle.value)
            tag = int(dut.egr_desc_rd_tag.value)
            self.desc_due = max(self.desc_due + 1, self.cycle + self.rng.randint(*self.latency))
            self.desc_q.append((self.desc_due, tag, handle))
            if handle not in self.desc:
                self.errors.append(f"cycle {self.cycle}: descriptor read of free handle {handle}")
        if self.dec_ready and int(dut.egr_ref_dec_valid.value):
            handle = int(dut.egr_ref_dec_handle.value)
            count = int(dut.egr_ref_dec_count.value)
            self.decs += 1
            if not 1 <= count <= NUM_PORT:
                self.errors.append(f"cycle {self.cycle}: decrement of handle {handle} by {count}")
            elif self.ref.get(handle, 0) < count:
                self.errors.append(f"cycle {self.cycle}: decrement of handle {handle} by {count}, "
                                   f"{self.ref.get(handle, 0)} references left")
            else:
                self.dec_total += count
                self.dec_counts[count] += 1
                self.ref[handle] -= count
                if self.ref[handle] == 0:
                    self.release(handle)
        can_valid = int(dut.can_tx_valid.value)
        if can_valid:
            can_ready = int(dut.can_tx_ready.value)
            for b in range(NUM_CAN):
                if (can_valid >> b) & 1 and (can_ready >> b) & 1:
                    self.take_can_beat(b)
        drops = int(dut.egr_drop_valid.value)
        sents = int(dut.egr_sent_valid.value)
        for e in range(NUM_PORT):
            self.drop_count[e] += (drops >> e) & 1
            self.sent_count[e] += (sents >> e) & 1

    def drive(self):
        dut = self.dut
        rng = self.rng

        # time base at 600 MHz
        if self.step_at is not None and self.cycle == self.step_at:
            dut.time_step.value = 1
        else:
            dut.time_step.value = 0
        dut.time_ns.value = self.time_base + (self.cycle * 5) // 3

        if self.rd_q and self.rd_q[0][0] <= self.cycle:
            _, tag, cell = self.rd_q.popleft()
            dut.buf_rd_rsp_valid.value = 1
            dut.buf_rd_rsp_tag.value = tag
            dut.buf_rd_rsp_data.value = int.from_bytes(self.cells.get(cell, bytes(32)), "little")
            dut.buf_rd_rsp_next.value = self.links.get(cell, 0)
        else:
            dut.buf_rd_rsp_valid.value = 0
        if self.desc_q and self.desc_q[0][0] <= self.cycle:
            _, tag, handle = self.desc_q.popleft()
            dut.buf_desc_rsp_valid.value = 1
            dut.buf_desc_rsp_tag.value = tag
            dut.buf_desc_rsp_data.value = self.desc.get(handle, 0)
        else:
            dut.buf_desc_rsp_valid.value = 0

        self.rd_ready = int(rng.random() < self.p_rd_ready)
        self.desc_ready = int(rng.random() < self.p_rd_ready)
        self.dec_ready = int(rng.random() < self.p_dec_ready)
        dut.egr_rd_req_ready.value = self.rd_ready
        dut.egr_desc_rd_ready.value = self.desc_ready
        dut.egr_ref_dec_ready.value = self.dec_ready
        if self.p_can_ready < 1.0:
            dut.can_tx_ready.value = sum(int(rng.random() < self.p_can_ready) << b for b in range(NUM_CAN))

        valid = 0
        entries = 0
        for e in range(NUM_PORT):
            if self.enq[e] and self.enq[e][0][0] <= self.cycle:
                _, entry = self.enq[e].popleft()
                valid |= 1 << e
                entries |= entry << (e * ENQ_W)
                # the port samples it at the next edge
                self.enq_time[(e, entry & 0xFFF)] = get_sim_time(unit="ns") + CLOCK_NS
        dut.rel_enq_valid.value = valid
        dut.rel_enq_entry.value = entries

    def take_can_beat(self, bus):
        dut = self.dut

        def field(signal, width):
            return (int(signal.value) >> (bus * width)) & ((1 << width) - 1)

        beat = {
            "data": field(dut.can_tx_data, 64).to_bytes(8, "little"),
            "last": field(dut.can_tx_last, 1),
            "error": field(dut.can_tx_error, 1),
            "id": field(dut.can_tx_id, 29),
            "ide": field(dut.can_tx_ide, 1),
            "fdf": field(dut.can_tx_fdf, 1),
            "brs": field(dut.can_tx_brs, 1),
            "esi": field(dut.can_tx_esi, 1),
            "dlc": field(dut.can_tx_dlc, 4),
        }
        self.can_beats[bus].append(beat)
        if beat["last"]:
            self.can_frames[bus].append(self.can_beats[bus])
            self.can_beats[bus] = []

    async def watch_beats(self):
        """Beat rules the sink does not check: tkeep shape and tuser."""
        dut = self.dut
        first = [True] * NUM_ETH
        while True:
            await RisingEdge(dut.clk)
            for p in range(NUM_ETH):
                valid = int(getattr(dut, f"eth{p}_tx_tvalid").value)
                ready = int(getattr(dut, f"eth{p}_tx_tready").value)
                if not (valid and ready):
                    continue
                keep = int(getattr(dut, f"eth{p}_tx_tkeep").value)
                last = int(getattr(dut, f"eth{p}_tx_tlast").value)
                user = int(getattr(dut, f"eth{p}_tx_tuser").value)
                if first[p]:
                    first[p] = False
                    if not (keep == 0x01 and last and user):
                        self.beat_problems.append(f"port {p}: first beat keep {keep:#x} last {last} user {user}")
                    continue
                if user:
                    self.beat_problems.append(f"port {p}: tuser set after the reset beat")
                if not last and keep != 0xFF:
                    self.beat_problems.append(f"port {p}: keep {keep:#x} before the last beat")
                if last and (keep == 0 or (keep & (keep + 1)) != 0):
                    self.beat_problems.append(f"port {p}: last keep {keep:#x} not contiguous")

    def enq_cycle_of(self, port, record):
        return int(self.enq_time[(16 + port, record["handle"])]) // CLOCK_NS

    # completion and checks

    def pending(self):
        return sum(len(q) for q in self.enq)

    def outstanding(self):
        return sum(1 for count in self.ref.values() if count > 0)

    async def settle(self, limit=200000):
        """Run until every enqueued frame is sent or dropped and every reference is returned."""
        waited = 0
        while waited < limit:
            await ClockCycles(self.dut.clk, 200)
            waited += 200
            self.collect()
            if self.pending() == 0 and self.outstanding() == 0 and not self.rd_q and not self.desc_q:
                await ClockCycles(self.dut.clk, 50)
                self.collect()
                return
        self.errors.append(f"not idle after {limit} cycles: {self.outstanding()} handles referenced, "
                           f"{self.pending()} enqueues pending")

    def collect(self):
        for p, sink in enumerate(self.sinks):
            while not sink.empty():
                frame = sink.recv_nowait()
                self.frames[p].append(frame)

    def check(self, expect_drops=False, expect_pack_off=None, frame_log=None, can_drops=False):
        """Compare every port's output with the expectations; returns per-port tunnel frames."""
        errors = list(self.errors) + self.beat_problems
        tunnels = [[] for _ in range(NUM_ETH)]
        for p in range(NUM_ETH):
            frames = self.frames[p]
            if not frames:
                errors.append(f"port {p}: no reset beat")
                continue
            reset = frames[0]
            if bytes(reset.tdata) != b"\x00" or not reset.tuser:
                errors.append(f"port {p}: reset beat {reset}")
            frames = frames[1:]
            tpl = self.tpl[p]
            cursor = [0] * 4
            skipped_eth = 0
            pdu_cursor = 0
            skipped_pdu = 0
            for frame in frames:
                data = bytes(frame.tdata)
                if frame.tuser:
                    errors.append(f"port {p}: tuser on a frame")
                if len(data) < model.MIN_FRAME:
                    errors.append(f"port {p}: frame of {len(data)} bytes")
                is_tunnel = (int.from_bytes(data[0:6], "big") == tpl["dmac"]
                             and int.from_bytes(data[6:12], "big") == tpl["smac"])
                if not is_tunnel:
                    found = None
                    for c in range(4):
                        queue = self.exp_eth[p][c]
                        for k in range(cursor[c], len(queue)):
                            if queue[k]["bytes"] == data:
                                found = (c, k)
                                break
                        if found:
                            break
                    if found is None:
                        errors.append(f"port {p}: unexpected frame {data[:24].hex()} ({len(data)} bytes)"
                                      + describe_miss(data, self.exp_eth[p]))
                        continue
                    c, k = found
                    skipped_eth += k - cursor[c]
                    cursor[c] = k + 1
                    continue
                pdus, problems = model.parse_tunnel(data, tpl, self.cfg["etype"], self.cfg["udp_port"])
                for problem in problems:
                    errors.append(f"port {p}: tunnel frame: {problem}")
                if not pdus:
                    continue
                tunnels[p].append({"pdus": pdus, "time": frame.sim_time_start, "len": len(data)})
                payload = 1 + sum(model.pdu_bytes(x) for x in pdus)
                if len(pdus) > model.MAX_PDUS or payload > model.payload_limit(tpl["udp"]):
                    errors.append(f"port {p}: tunnel frame over the limits ({len(pdus)} PDUs, {payload} bytes)")
                if expect_pack_off is not None and expect_pack_off[p] and len(pdus) != 1:
                    errors.append(f"port {p}: {len(pdus)} PDUs with packing off")
                start = pdu_cursor
                matched = []
                for got in pdus:
                    while pdu_cursor < len(self.exp_pdu[p]) and not same_pdu(self.exp_pdu[p][pdu_cursor], got):
                        pdu_cursor += 1
                    if pdu_cursor == len(self.exp_pdu[p]):
                        errors.append(f"port {p}: PDU out of order or corrupt: {got}")
                        break
                    matched.append(self.exp_pdu[p][pdu_cursor])
                    pdu_cursor += 1
                skipped_pdu += pdu_cursor - start - len(matched)
                tunnels[p][-1]["records"] = matched
                expected = model.expected_tunnel(tpl, self.cfg["etype"], self.cfg["udp_port"], matched)
                if len(matched) == len(pdus) and expected != data:
                    errors.append(f"port {p}: tunnel bytes differ\n got {data.hex()}\n exp {expected.hex()}")
            for c in range(4):
                skipped_eth += len(self.exp_eth[p][c]) - cursor[c]
            skipped_pdu += len(self.exp_pdu[p]) - pdu_cursor
            missing = skipped_eth + skipped_pdu
            if missing != self.drop_count[16 + p]:
                errors.append(f"port {p}: {missing} frames or PDUs missing, {self.drop_count[16 + p]} drops reported")
            if missing and not expect_drops:
                errors.append(f"port {p}: {skipped_eth} frames and {skipped_pdu} PDUs dropped unexpectedly")
            if self.sent_count[16 + p] != len(frames):
                errors.append(f"port {p}: {self.sent_count[16 + p]} sent pulses for {len(frames)} frames")
        if self.outstanding():
            errors.append(f"{self.outstanding()} handles still referenced")
        for b in range(NUM_CAN):
            errors += self.check_can(b, can_drops)
        return errors, tunnels

    def check_can(self, bus, expect_drops=False):
        errors = []
        frames = self.can_frames[bus]
        if not frames or len(frames[0]) != 1 or not frames[0][0]["error"]:
            return [f"bus {bus}: no error beat after reset"]
        want = {}
        for record in self.exp_can[bus]:
            want.setdefault(record["handle"], []).append(record)
        got = 0
        for beats in frames[1:]:
            head = beats[0]
            match = None
            for handle, records in want.items():
                record = records[0]
                if len(record["data"]) and beats[0]["data"][:1] != record["data"][:1]:
                    continue
                if head["id"] == record["id"] and head["ide"] == record["ide"]:
                    match = handle
                    break
            if match is None:
                errors.append(f"bus {bus}: unexpected CAN frame id {head['id']:#x}")
                continue
            record = want[match].pop(0)
            if not want[match]:
                del want[match]
            got += 1
            data = b"".join(beat["data"] for beat in beats)
            length = len(record["data"])
            expected = record["data"] + bytes(max(8, -(-length // 8) * 8) - length)
            if data != expected or len(beats) != max(1, -(-length // 8)):
                errors.append(f"bus {bus}: data {data.hex()} expected {expected.hex()}")
            for beat in beats:
                if (beat["error"] or beat["id"] != record["id"] or beat["ide"] != record["ide"]
                        or beat["fdf"] != record["fdf"] or beat["brs"] != record["brs"]
                        or beat["esi"] != record["esi"] or beat["dlc"] != CAN_LENGTHS.index(length)):
                    errors.append(f"bus {bus}: header {beat} for {record['id']:#x} length {length}")
                    break
        missing = sum(len(r) for r in want.values())
        if missing != (self.drop_count[bus] if expect_drops else 0):
            errors.append(f"bus {bus}: {missing} frames not sent, {self.drop_count[bus]} drops reported")
        if self.sent_count[bus] != got or (self.drop_count[bus] and not expect_drops):
            errors.append(f"bus {bus}: {self.sent_count[bus]} sent and {self.drop_count[bus]} drop pulses, "
                          f"{got} frames seen")
        return errors


def describe_miss(data, queues):
    for queue in queues:
        for item in queue:
            want = item["bytes"]
            if want[:12] == data[:12]:
                diff = [i for i in range(min(len(want), len(data))) if want[i] != data[i]]
                return f"; expected {len(want)} bytes, first differences at {diff[:8]}"
    return "; no frame with these addresses"


def same_pdu(exp, got):
    return (exp["bus"] == got["bus"] and exp["ide"] == got["ide"] and exp["id"] == got["id"]
            and got["reserved"] == 0 and got["flag_rest"] == 0 and exp["fdf"] == got["fdf"]
            and exp["brs"] == got["brs"] and exp["esi"] == got["esi"]
            and exp["stamp"] == got["stamp"] and exp["data"] == got["data"])


def random_pause(rng, busy):
    def generator(_port):
        while True:
            yield rng.random() < busy
    return generator


def report(errors):
    if errors:
        for line in errors[:40]:
            cocotb.log.error(line)
    assert not errors, f"{len(errors)} problems, first: {errors[0]}"


@cocotb.test()
async def test_reset_beat(dut):
    """Each port closes a cut frame with one error beat after reset, and nothing else."""
    env = Env(dut, "reset")
    await env.start()
    await ClockCycles(dut.clk, 50)
    env.collect()
    errors, _ = env.check()
    for p in range(NUM_ETH):
        if len(env.frames[p]) != 1:
            errors.append(f"port {p}: {len(env.frames[p])} frames after reset")
    report(errors)


@cocotb.test()
async def test_eth_random(dut):
    """Random Ethernet frames, VLAN operations and classes with random backpressure."""
    env = Env(dut, "eth")
    await env.start(pause=random_pause(random.Random(seed()), 0.3))
    rng = env.rng
    for when in sorted(rng.randrange(3000) for _ in range(160)):
        p = rng.randrange(NUM_ETH)
        data = env.random_eth()
        env.add_eth(p, data, vlan_op=rng.randrange(4), vid=rng.getrandbits(12), pcp=rng.getrandbits(3),
                    eth_class=rng.randrange(4), not_before=when)
    await env.settle()
    errors, _ = env.check()
    report(errors)


@cocotb.test()
async def test_short_frames(dut):
    """Frames of 40 to 59 bytes leave padded to 60 after every VLAN operation, an inserted tag included."""
    env = Env(dut, "short")
    await env.start()
    rng = env.rng
    for k in range(64):
        data = env.random_eth(length=rng.randint(40, 59), tag=rng.choice(["none", "c"]))
        env.add_eth(rng.randrange(NUM_ETH), data, vlan_op=rng.randrange(4), vid=rng.getrandbits(12),
                    pcp=rng.getrandbits(3), eth_class=rng.randrange(4), not_before=k * 20)
    await env.settle()
    errors, _ = env.check()
    report(errors)


@cocotb.test()
async def test_vlan_set_dei(dut):
    """Set inserts a tag with DEI 0 into an untagged frame whatever its first payload byte,
    and keeps the DEI of a tag that it rewrites."""
    env = Env(dut, "dei")
    await env.start()
    rng = env.rng
    inserted = []
    cycle = 20
    for k in range(48):
        port = k % NUM_ETH
        tagged = k % 3 == 2
        dst = bytes([0x00, 0x11]) + rng.getrandbits(32).to_bytes(4, "big")
        src = bytes([0x00, 0x22]) + rng.getrandbits(32).to_bytes(4, "big")
        head = dst + src
        if tagged:
            tci = rng.getrandbits(16) | (0x1000 if k % 2 else 0)
            head += b"\x81\x00" + tci.to_bytes(2, "big")
        head += rng.choice([b"\x08\x00", b"\x86\xdd", b"\x12\x34"])
        # first payload byte, with the bit at the DEI position set in most frames
        first = (rng.getrandbits(8) | 0x10) if k % 4 else 0x10
        if k % 8 == 7:
            first &= 0xEF
        serial = env.next_id.to_bytes(4, "big")
        env.next_id += 1
        length = 60 if k % 4 == 0 else rng.choice([60, 64, 100, rng.randint(60, 300)])
        body = bytes([first]) + serial
        data = head + body + bytes(rng.getrandbits(8) for _ in range(max(0, length - len(head) - len(body))))
        vid, pcp = (0x123, 5) if k % 4 == 0 else (rng.getrandbits(12), rng.getrandbits(3))
        env.add_eth(port, data, vlan_op=model.VLAN_SET, vid=vid, pcp=pcp, eth_class=rng.randrange(4),
                    not_before=cycle)
        if not tagged:
            inserted.append((port, dst + src, vid, pcp))
        cycle += rng.choice([1, 5, 40])
    await env.settle()
    errors, _ = env.check()
    for port, addresses, vid, pcp in inserted:
        want = (0x8100).to_bytes(2, "big") + ((pcp << 13) | vid).to_bytes(2, "big")
        for frame in env.frames[port][1:]:
            data = bytes(frame.tdata)
            if data[:12] == addresses and data[12:16] != want:
                errors.append(f"port {port}: inserted tag {data[12:16].hex(' ')}, expected {want.hex(' ')}")
    report(errors)


@cocotb.test()
async def test_multi_dest(dut):
    """One stored frame sent to every Ethernet port is decremented once per port."""
    env = Env(dut, "multi")
    await env.start(pause=random_pause(random.Random(seed() + 1), 0.2))
    rng = env.rng
    for k in range(40):
        data = env.random_eth()
        op = rng.randrange(4)
        vid = rng.getrandbits(12)
        pcp = rng.getrandbits(3)
        handle = None
        for p in rng.sample(range(NUM_ETH), rng.randint(1, NUM_ETH)):
            handle = env.add_eth(p, data, vlan_op=op, vid=vid, pcp=pcp, eth_class=rng.randrange(4),
                                 not_before=k * 40, handle=handle)
    await env.settle()
    errors, _ = env.check()
    report(errors)


async def tunnel_run(dut, name, udp, vlan, pack, count=240, mixed=True):
    env = Env(dut, name)
    env.default_config()
    rng = env.rng
    env.cfg["pack_en"] = pack
    env.cfg["flush_ns"] = rng.choice([300, 1000, 5000])
    for p in range(NUM_ETH):
        env.tpl[p]["udp"] = udp if udp is not None else rng.getrandbits(1)
        env.tpl[p]["vlan"] = vlan if vlan is not None else rng.getrandbits(1)
        env.tpl[p]["class"] = rng.randrange(4)
    await env.start(pause=random_pause(random.Random(seed() + 2), 0.25))
    cycle = 0
    for _ in range(count):
        p = rng.randrange(NUM_ETH)
        if mixed and rng.random() < 0.15:
            env.add_eth(p, env.random_eth(length=rng.randint(60, 200)), vlan_op=rng.randrange(4),
                        eth_class=rng.randrange(4), not_before=cycle)
        else:
            env.add_pdu(p, not_before=cycle)
        cycle += rng.choice([0, 0, 1, 2, 5, 20, 200])
    await env.settle()
    pack_off = [not ((pack >> p) & 1) for p in range(NUM_ETH)]
    errors, tunnels = env.check(expect_pack_off=pack_off)
    if sum(len(t) for t in tunnels) == 0:
        errors.append("no tunnel frame seen")
    report(errors)
    return env, tunnels


@cocotb.test()
async def test_tunnel_etype(dut):
    """PDUs packed into EtherType tunnel frames, with and without the template tag."""
    await tunnel_run(dut, "etype", udp=0, vlan=None, pack=0xF)


@cocotb.test()
async def test_tunnel_udp(dut):
    """PDUs packed into IPv4 UDP tunnel frames, checksum and lengths checked by scapy."""
    await tunnel_run(dut, "udp", udp=1, vlan=None, pack=0xF)


@cocotb.test()
async def test_pack_off(dut):
    """With packing off every PDU leaves in a frame of its own."""
    await tunnel_run(dut, "off", udp=None, vlan=None, pack=0x0, count=120)


def needs_second_fold(tpl, total):
    words = [0x4500 | tpl["tos"], total, (tpl["ttl"] << 8) | 17, tpl["ip_src"] >> 16,
             tpl["ip_src"] & 0xFFFF, tpl["ip_dst"] >> 16, tpl["ip_dst"] & 0xFFFF]
    first = sum(words)
    return ((first & 0xFFFF) + (first >> 16)) >> 16


@cocotb.test()
async def test_checksum_carry(dut):
    """IPv4 checksums whose end-around carry itself carries."""
    env = Env(dut, "carry")
    env.default_config()
    env.cfg["pack_en"] = 0
    rng = env.rng
    lengths = [0, 8, 12, 64]
    for p in range(NUM_ETH):
        tpl = env.tpl[p]
        tpl.update(udp=1, ip_src=0xFFFFFFFF, tos=0xFF, ttl=0xFF)
        total = 28 + 1 + model.PDU_HDR_BYTES + lengths[p]
        for low in range(0x10000):
            tpl["ip_dst"] = 0xFFFF0000 | low
            if needs_second_fold(tpl, total):
                break
        assert needs_second_fold(tpl, total)
    await env.start()
    for p in range(NUM_ETH):
        for k in range(4):
            env.add_pdu(p, length=lengths[p], not_before=10 + 20 * k + rng.randrange(5))
    await env.settle()
    errors, tunnels = env.check(expect_pack_off=[True] * NUM_ETH)
    if sum(len(t) for t in tunnels) != 4 * NUM_ETH:
        errors.append("tunnel frames missing")
    report(errors)


@cocotb.test()
async def test_pack_limits(dut):
    """Back-to-back bursts split exactly at 32 PDUs and at the 1,500-byte payload."""
    env = Env(dut, "limits")
    env.default_config()
    rng = env.rng
    env.cfg["flush_ns"] = 5000
    for p in range(NUM_ETH):
        env.tpl[p]["udp"] = p & 1
        env.tpl[p]["vlan"] = (p >> 1) & 1
    await env.start()
    bursts = [[] for _ in range(NUM_ETH)]
    for p in range(NUM_ETH):
        small = p < 2
        for _ in range(70 if small else 60):
            length = rng.choice([0, 1, 8]) if small else rng.choice([48, 64, 64, 32])
            bursts[p].append(env.add_pdu(p, length=length, not_before=10))
    await env.settle()
    errors, tunnels = env.check()
    for p in range(NUM_ETH):
        expected = model.greedy_pack(bursts[p], env.tpl[p]["udp"])
        got = [[r["handle"] for r in t.get("records", [])] for t in tunnels[p]]
        want = [[r["handle"] for r in frame] for frame in expected]
        if got != want:
            errors.append(f"port {p}: packing {[len(g) for g in got]} expected {[len(w) for w in want]}")
    report(errors)


@cocotb.test()
async def test_flush_timeout(dut):
    """A partly filled frame closes when the flush time has passed since its first PDU."""
    env = Env(dut, "flush")
    env.default_config()
    rng = env.rng
    flush = 600
    env.cfg["flush_ns"] = flush
    for p in range(NUM_ETH):
        env.tpl[p]["udp"] = rng.getrandbits(1)
    await env.start()
    gap = 1200
    groups = [[] for _ in range(NUM_ETH)]
    for g in range(5):
        for p in range(NUM_ETH):
            base = 20 + g * gap + p * 7
            group = []
            for k in range(rng.randint(1, 6)):
                group.append(env.add_pdu(p, not_before=base + k * 30))
            groups[p].append(group)
    await env.settle()
    errors, tunnels = env.check()
    for p in range(NUM_ETH):
        want = [[r["handle"] for r in group] for group in groups[p]]
        got = [[r["handle"] for r in t.get("records", [])] for t in tunnels[p]]
        if got != want:
            errors.append(f"port {p}: groups {[len(g) for g in got]} expected {[len(w) for w in want]}")
            continue
        for group, tunnel in zip(groups[p], tunnels[p]):
            first_cycle = env.enq_cycle_of(p, group[0])
            start_cycle = to_cycle(tunnel["time"])
            waited_ns = (start_cycle - first_cycle) * 5 / 3
            if waited_ns < flush or waited_ns > flush + 120:
                errors.append(f"port {p}: frame left {waited_ns:.0f} ns after its first PDU, flush {flush}")
    report(errors)


@cocotb.test()
async def test_time_step(dut):
    """A time step closes the open frame at once."""
    env = Env(dut, "step")
    env.default_config()
    env.cfg["flush_ns"] = 100000
    await env.start()
    for p in range(NUM_ETH):
        for k in range(3):
            env.add_pdu(p, not_before=20 + k)
    env.step_at = 200
    for p in range(NUM_ETH):
        for k in range(2):
            env.add_pdu(p, not_before=400 + k)
    await ClockCycles(dut.clk, 600)
    env.step_at = 700
    await env.settle()
    errors, tunnels = env.check()
    for p in range(NUM_ETH):
        counts = [len(t["pdus"]) for t in tunnels[p]]
        if counts != [3, 2]:
            errors.append(f"port {p}: frames of {counts} PDUs, expected [3, 2]")
        elif not 200 <= to_cycle(tunnels[p][0]["time"] - env.origin) <= 260:
            errors.append(f"port {p}: first frame left at cycle {to_cycle(tunnels[p][0]['time'] - env.origin)}")
        elif not 700 <= to_cycle(tunnels[p][1]["time"] - env.origin) <= 760:
            errors.append(f"port {p}: second frame left at cycle {to_cycle(tunnels[p][1]['time'] - env.origin)}")
    report(errors)


@cocotb.test()
async def test_queue_full(dut):
    """A stalled port drops frames that find their class queue full, newest first."""
    env = Env(dut, "full")
    await env.start()
    rng = env.rng
    for p in range(NUM_ETH):
        getattr(dut, f"eth{p}_tx_tready").value = 0
        env.sinks[p].pause = True
    await ClockCycles(dut.clk, 30)
    env.collect()
    for k in range(70):
        env.add_eth(0, env.random_eth(length=rng.randint(60, 120)), eth_class=2, not_before=40 + k)
    for k in range(100):
        env.add_eth(1, env.random_eth(length=64), eth_class=k % 2, not_before=40 + k)
    await ClockCycles(dut.clk, 400)
    for p in range(NUM_ETH):
        env.sinks[p].pause = False
    await env.settle()
    errors, _ = env.check(expect_drops=True)
    for p, total, classes in ((0, 70, 1), (1, 100, 2)):
        got = len(env.frames[p]) - 1
        drops = env.drop_count[16 + p]
        if drops == 0 or got < 32 * classes or got + drops != total:
            errors.append(f"port {p}: {got} sent, {drops} dropped of {total}")
    report(errors)


@cocotb.test()
async def test_priority_wait(dut):
    """Three sources overload one port with class 0 and now and then send a class-3 frame,
    which waits for at most the frame being sent and one frame fetched ahead of it."""
    env = Env(dut, "wait")
    await env.start()
    port = 1
    for k in range(144):
        for source, offset in ((0, 0), (2, 8), (3, 16)):
            eth_class = 3 if source == 0 and k % 12 == 11 else 0
            env.add_eth(port, env.random_eth(length=60, tag="none"), eth_class=eth_class,
                        not_before=20 + 24 * k + offset)
    await env.settle()
    errors, _ = env.check(expect_drops=True)
    if env.drop_count[16 + port] == 0:
        errors.append("test construction: the class-0 queue never filled")
    frames = env.frames[port][1:]
    starts = [to_cycle(f.sim_time_start) for f in frames]
    position = {bytes(f.tdata): i for i, f in enumerate(frames)}
    urgent = env.exp_eth[port][3]
    worst = 0
    for n, record in enumerate(urgent):
        i = position.get(record["bytes"])
        if i is None:
            errors.append(f"class-3 frame {n} not sent")
            continue
        # the port registers the entry twice before its class queue holds it
        arrival = env.enq_cycle_of(port, record) + 2
        ahead = sum(1 for j in range(i) if starts[j] > arrival)
        worst = max(worst, ahead)
        if ahead > 1:
            errors.append(f"class-3 frame {n}: {ahead} frames started between its arrival and its start")
    cocotb.log.info(f"{len(urgent)} class-3 frames, at most {worst} frames started ahead of one")
    report(errors)


@cocotb.test()
async def test_stall_priority(dut):
    """A stalled port keeps its frames in the class queues. Once it resumes, every frame after the
    one it was sending and the one fetched ahead leaves by strict priority, and a port fed a single
    class holds the queue's 32 frames beside those two."""
    env = Env(dut, "stall")
    await env.start()
    rng = env.rng
    mixed_port = 1
    single_port = 2
    for p in (mixed_port, single_port):
        env.sinks[p].pause = True
    await ClockCycles(dut.clk, 20)
    # spaced so that a port that chose classes early would take them in arrival order
    spacing = 20
    classes = [c for c in range(4) for _ in range(15)]
    rng.shuffle(classes)
    arrivals = []
    for k, eth_class in enumerate(classes):
        data = env.random_eth(length=64, tag="none")
        env.add_eth(mixed_port, data, eth_class=eth_class, not_before=40 + spacing * k)
        arrivals.append((eth_class, k, model.pad(data)))
    single_class = rng.randrange(4)
    total = 40
    for k in range(total):
        env.add_eth(single_port, env.random_eth(length=64, tag="none"), eth_class=single_class,
                    not_before=40 + 3 * k)
    await ClockCycles(dut.clk, spacing * len(classes) + 400)
    for p in (mixed_port, single_port):
        env.sinks[p].pause = False
    await env.settle()
    errors, _ = env.check(expect_drops=True)

    sent = [bytes(f.tdata) for f in env.frames[mixed_port][1:]]
    class_of = {data: eth_class for eth_class, _, data in arrivals}
    cocotb.log.info(f"classes in arrival order {[a[0] for a in arrivals[:10]]}, "
                    f"as sent {[class_of.get(data) for data in sent[:10]]}")
    if env.drop_count[16 + mixed_port]:
        errors.append(f"port {mixed_port}: {env.drop_count[16 + mixed_port]} drops")
    elif len(sent) != len(arrivals) or sent[0] != arrivals[0][2]:
        errors.append(f"port {mixed_port}: {len(sent)} frames, first sent is not the first to arrive")
    else:
        rest = [a for a in arrivals[1:] if a[2] != sent[1]]
        want = [data for _, _, data in sorted(rest, key=lambda a: (-a[0], a[1]))]
        if sent[2:] != want:
            got_classes = [class_of.get(data) for data in sent[:10]]
            errors.append(f"port {mixed_port}: classes sent after the stall {got_classes}, "
                          f"strict priority after the second frame")

    got = len(env.frames[single_port]) - 1
    drops = env.drop_count[16 + single_port]
    if not 32 + 1 <= got <= 32 + 2 or got + drops != total:
        errors.append(f"port {single_port}: {got} sent and {drops} dropped of {total}, "
                      f"expected the queue's 32, the frame being sent and at most one more")
    report(errors)


@cocotb.test()
async def test_tunnel_queue_full(dut):
    """Closed tunnel frames that find the class queue full drop all their PDUs."""
    env = Env(dut, "tfull")
    env.default_config()
    env.cfg["pack_en"] = 0x4
    env.cfg["flush_ns"] = 100
    await env.start()
    rng = env.rng
    for p in range(NUM_ETH):
        env.sinks[p].pause = True
    await ClockCycles(dut.clk, 30)
    # port 1: one PDU per frame until the closed-frame queue is full
    for k in range(60):
        env.add_pdu(1, length=8, not_before=40 + 2 * k)
    # port 2: Ethernet frames keep the tunnel class full
    events = [(40 + k, "eth") for k in range(40)] + [(100 + 20 * k, "eth") for k in range(90)]
    sizes = [rng.randint(1, 5) for _ in range(12)]
    for k, group in enumerate(sizes):
        events += [(205 + 150 * k + j, "pdu") for j in range(group)]
    for when, kind in sorted(events):
        if kind == "eth":
            env.add_eth(2, env.random_eth(length=64), eth_class=0, not_before=when)
        else:
            env.add_pdu(2, length=rng.choice([0, 8, 64]), not_before=when)
    await ClockCycles(dut.clk, 2200)
    for p in range(NUM_ETH):
        env.sinks[p].pause = False
    await env.settle()
    errors, tunnels = env.check(expect_drops=True)
    got = sum(len(t["pdus"]) for t in tunnels[1])
    drops = env.drop_count[17]
    if drops == 0 or got < 32 or got + drops != 60:
        errors.append(f"port 1: {got} PDUs sent, {drops} dropped of 60")
    got_eth = len(env.frames[2]) - 1 - len(tunnels[2])
    got_pdu = sum(len(t["pdus"]) for t in tunnels[2])
    if got_pdu == sum(sizes) or got_eth + got_pdu + env.drop_count[18] != 130 + sum(sizes):
        errors.append(f"port 2: {got_eth} frames and {got_pdu} PDUs sent, {env.drop_count[18]} dropped")
    report(errors)


@cocotb.test()
async def test_can_share(dut):
    """CAN buses and Ethernet ports share the read and decrement ports; PDUs go to both kinds."""
    env = Env(dut, "share")
    env.default_config()
    env.cfg["flush_ns"] = 400
    env.p_can_ready = 0.5
    await env.start(pause=random_pause(random.Random(seed() + 3), 0.2))
    rng = env.rng
    cycle = 20
    for _ in range(200):
        kind = rng.random()
        if kind < 0.2:
            env.add_eth(rng.randrange(NUM_ETH), env.random_eth(length=rng.randint(60, 400)),
                        eth_class=rng.randrange(4), not_before=cycle)
        else:
            record = env.add_pdu(None)
            for bus in rng.sample(range(NUM_CAN), rng.randint(0, 3)):
                env.add_can(bus, record, not_before=cycle)
            for p in rng.sample(range(NUM_ETH), rng.randint(0 if env.ref[record["handle"]] else 1, 2)):
                env.ref[record["handle"]] += 1
                entry = model.enq_word(record["handle"], model.KIND_PDU, len(record["data"]),
                                       ide=record["ide"], ident=record["id"])
                env.exp_pdu[p].append(record)
                env.enqueue(16 + p, entry, cycle)
        cycle += rng.choice([1, 2, 4, 10])
    await env.settle()
    errors, tunnels = env.check()
    if not any(env.can_frames[b][1:] for b in range(NUM_CAN)):
        errors.append("no CAN frame sent")
    report(errors)


@cocotb.test()
async def test_ring_full(dut):
    """A stalled port holds 512 tunnel PDUs and drops the PDUs beyond that."""
    env = Env(dut, "ring")
    env.default_config()
    env.cfg["flush_ns"] = 5000
    await env.start()
    env.sinks[3].pause = True
    total = 640
    for k in range(total):
        env.add_pdu(3, length=0, not_before=20 + 2 * k)
    await ClockCycles(dut.clk, 2 * total + 200)
    env.sinks[3].pause = False
    await env.settle()
    errors, tunnels = env.check(expect_drops=True)
    got = sum(len(t["pdus"]) for t in tunnels[3])
    drops = env.drop_count[19]
    if got + drops != total or got < 512 or drops == 0:
        errors.append(f"port 3: {got} PDUs sent, {drops} dropped of {total}")
    report(errors)


async def pacing_run(dut, name, speeds, lengths, count, spacing):
    env = Env(dut, name)
    env.default_config()
    env.cfg["speed"] = speeds
    env.latency = (2, 4)
    env.p_rd_ready = 1.0
    env.p_dec_ready = 1.0
    await env.start()
    rng = env.rng
    for p in range(NUM_ETH):
        for k in range(count):
            env.add_eth(p, env.random_eth(length=rng.choice(lengths), tag="none"), not_before=10 + k * spacing)
    await env.settle()
    errors, _ = env.check()
    rates = []
    for p in range(NUM_ETH):
        gain = model.speed_gain(speeds[p])
        frames = env.frames[p][1:]
        starts = [to_cycle(f.sim_time_start) for f in frames]
        costs = [model.frame_cost(len(f.tdata)) for f in frames]
        for i in range(len(frames) - 1):
            gap = starts[i + 1] - starts[i]
            if gap * gain < costs[i] - gain:
                errors.append(f"port {p}: frame {i + 1} started after {gap} cycles, needs {costs[i] / gain:.2f}")
        span = starts[-1] - starts[0]
        ideal = sum(costs[:-1]) / gain
        rates.append(ideal / span if span else 0)
        if span * gain < sum(costs[:-1]) - gain:
            errors.append(f"port {p}: {len(frames)} frames in {span} cycles, ideal {ideal:.1f}")
        if span > ideal * 1.01 + 2:
            errors.append(f"port {p}: {len(frames)} frames took {span} cycles, ideal {ideal:.1f}")
    cocotb.log.info(f"achieved fraction of the line rate per port: {[round(r, 4) for r in rates]}")
    report(errors)


@cocotb.test()
async def test_line_rate(dut):
    """Every port sustains 10 Gb/s of 64-byte frames."""
    await pacing_run(dut, "line", [10, 10, 10, 10], [64], 60, 30)


@cocotb.test()
async def test_pacing(dut):
    """Frames are spaced by their wire time at the port speed, 0 and above 10 meaning 10."""
    await pacing_run(dut, "pace", [1, 3, 0, 15], [60, 64, 200, 100], 12, 1)


@cocotb.test()
async def test_pacing_vlan(dut):
    """Pacing counts the frame as sent, after a tag is inserted or removed and after padding."""
    env = Env(dut, "pace_vlan")
    env.default_config()
    env.cfg["speed"] = [7, 7, 7, 7]
    env.p_rd_ready = 1.0
    await env.start()
    rng = env.rng
    for p in range(NUM_ETH):
        for _ in range(16):
            env.add_eth(p, env.random_eth(length=rng.choice([60, 62, 64, 70]), tag=rng.choice(["none", "c"])),
                        vlan_op=rng.choice([1, 2]), vid=5, pcp=1, not_before=10)
    await env.settle()
    errors, _ = env.check()
    gain = model.speed_gain(7)
    for p in range(NUM_ETH):
        frames = env.frames[p][1:]
        starts = [to_cycle(f.sim_time_start) for f in frames]
        for i in range(len(frames) - 1):
            cost = model.frame_cost(len(frames[i].tdata))
            gap = starts[i + 1] - starts[i]
            if gap * gain < cost - gain or gap * gain > cost + 2 * gain:
                errors.append(f"port {p}: gap {gap} cycles after a {len(frames[i].tdata)}-byte frame")
    report(errors)


def set_speed(env, port, speed):
    env.cfg["speed"][port] = speed
    env.dut.cfg_port_speed.value = sum(s << (4 * p) for p, s in enumerate(env.cfg["speed"]))


async def frame_start(env, port, data, limit=20000):
    """Cycle of the first beat of the frame that carries these bytes on the port, None if it never came."""
    want = model.expected_eth(data, 0, 0, 0)
    for _ in range(0, limit, 10):
        env.collect()
        for frame in env.frames[port]:
            if bytes(frame.tdata) == want:
                return to_cycle(frame.sim_time_start)
        await ClockCycles(env.dut.clk, 10)
    return None


async def lowered_speed_rounds(env, port, rounds, errors):
    """One 10 Gb/s frame, an idle port, a lower speed, then two frames back to back;
    the second starts when the first one's time at the new speed has passed."""
    dut = env.dut
    for fast_len, speed, first_len, second_len in rounds:
        set_speed(env, port, 10)
        await ClockCycles(dut.clk, 20)
        fast = env.random_eth(length=fast_len, tag="none")
        env.add_eth(port, fast, not_before=env.cycle + 1)
        if await frame_start(env, port, fast) is None:
            errors.append(f"port {port}: a {fast_len}-byte frame at 10 Gb/s never left")
            return
        await ClockCycles(dut.clk, 600)
        set_speed(env, port, speed)
        await ClockCycles(dut.clk, 100)
        first = env.random_eth(length=first_len, tag="none")
        second = env.random_eth(length=second_len, tag="none")
        env.add_eth(port, first, not_before=env.cycle + 1)
        env.add_eth(port, second, not_before=env.cycle + 2)
        starts = [await frame_start(env, port, second), await frame_start(env, port, first)]
        if None in starts:
            errors.append(f"port {port}: the {first_len}- and {second_len}-byte frames at {speed} Gb/s "
                          "did not both leave")
            return
        gap = starts[0] - starts[1]
        need = model.paced_cycles(len(model.expected_eth(first, 0, 0, 0)), speed)
        cocotb.log.info(f"port {port}: {fast_len} bytes at 10 Gb/s, then {first_len} bytes at {speed} Gb/s "
                        f"followed after {gap} cycles, time {float(need):.1f}")
        if gap < need - 1 or gap > need + 2:
            errors.append(f"port {port}: after a {fast_len}-byte frame at 10 Gb/s and a change to {speed} Gb/s, "
                          f"a {first_len}-byte frame was followed after {gap} cycles, its time is "
                          f"{float(need):.1f}")
        # let the second frame's time pass before the next round speeds the port up
        await ClockCycles(dut.clk, int(model.paced_cycles(second_len, speed)) + 20)


@cocotb.test()
async def test_pacing_speed_lowered(dut):
    """A remainder earned at 10 Gb/s does not pull forward the next frame after a lower speed."""
    env = Env(dut, "lowered")
    env.default_config()
    env.p_rd_ready = 1.0
    env.p_dec_ready = 1.0
    await env.start()
    rng = env.rng
    plans = []
    for p in range(NUM_ETH):
        rounds = [(rng.randint(60, 120), rng.choice([1, 2]), rng.randint(60, 1000), rng.randint(60, 300))
                  for _ in range(3)]
        plans.append(rounds)
    plans[0][0] = (60, 1, 293, 60)
    errors = []
    tasks = [cocotb.start_soon(lowered_speed_rounds(env, p, plans[p], errors)) for p in range(NUM_ETH)]
    for task in tasks:
        await task
    await env.settle()
    more, _ = env.check()
    report(more + errors)


async def overload_run(dut, name, delay, total=6000, min_ratio=4):
    """Feed a PDU a cycle to every bus and port while all are stalled; egress e
    sees each PDU delay(e) cycles after the first."""
    env = Env(dut, name)
    env.default_config()
    env.cfg["flush_ns"] = 100000
    env.p_rd_ready = 1.0
    env.p_dec_ready = 1.0
    await env.start()
    rng = env.rng
    env.p_can_ready = 0.0
    for p in range(NUM_ETH):
        env.sinks[p].pause = True
    await ClockCycles(dut.clk, 20)

    async def feed():
        for k in range(total):
            await RisingEdge(dut.clk)
            pdu = env.make_pdu(length=rng.choice([0, 1, 8]))
            # unique identifiers, so that every CAN frame names its PDU
            pdu["ide"] = 1
            pdu["id"] = 0x1000000 + k
            record = env.add_pdu(None, pdu=pdu)
            for bus in range(NUM_CAN):
                env.add_can(bus, record, not_before=env.cycle + 1 + delay(bus))
            for p in range(NUM_ETH):
                env.ref[record["handle"]] += 1
                entry = model.enq_word(record["handle"], model.KIND_PDU, len(record["data"]),
                                       ide=record["ide"], ident=record["id"])
                env.exp_pdu[p].append(record)
                env.enqueue(16 + p, entry, env.cycle + 1 + delay(16 + p))

    await feed()
    while env.pending():
        await ClockCycles(dut.clk, 10)
    # the decrements behind the last drops still leave at one handle a cycle
    last = -1
    while env.decs != last:
        last = env.decs
        await ClockCycles(dut.clk, 200)
    errors = list(env.errors)
    stream_decs = env.decs
    stream_total = env.dec_total
    held = env.outstanding()
    for e in range(NUM_PORT):
        if env.drop_count[e] < total // 2:
            errors.append(f"egress {e}: only {env.drop_count[e]} drops during the overload")
    # the queues and tunnel rings hold far fewer; the rest are dropped everywhere and freed
    if held > NUM_CELL // 4:
        errors.append(f"{held} frames still referenced while the egresses are stalled")

    env.p_can_ready = 1.0
    dut.can_tx_ready.value = (1 << NUM_CAN) - 1
    for p in range(NUM_ETH):
        env.sinks[p].pause = False
    await env.settle()
    more, _ = env.check(expect_drops=True, can_drops=True)
    errors += more
    if len(env.free) != NUM_CELL:
        errors.append(f"{NUM_CELL - len(env.free)} cells not returned")
    if env.dec_total != NUM_PORT * total:
        errors.append(f"{env.dec_total} references returned, {NUM_PORT * total} taken")
    if stream_decs * min_ratio > stream_total:
        errors.append(f"{stream_decs} decrements returned {stream_total} references: drops were not merged")
    histogram = {c: n for c, n in enumerate(env.dec_counts) if n}
    cocotb.log.info(f"decrements during the overload {stream_decs} for {stream_total} references, "
                    f"counts over the test {histogram}")
    report(errors)


@cocotb.test()
async def test_overload_multicast(dut):
    """A PDU a cycle to every bus and port, all stalled: drops merge and no decrement is lost."""
    await overload_run(dut, "overload", lambda egress: 0)


@cocotb.test()
async def test_overload_skewed(dut):
    """As above, with the Ethernet copies three cycles behind: the late ports catch up and merge."""
    await overload_run(dut, "skewed", lambda egress: 3 if egress >= 16 else 0)


@cocotb.test()
async def test_overload_staggered(dut):
    """Every egress at its own random lag of up to 600 cycles, so no two see the same PDU
    in one cycle and every cycle brings 20 drops of 20 different handles."""
    lags = random.Random(seed() + 77).sample(range(0, 601, 3), NUM_PORT)
    cocotb.log.info(f"lags per egress {lags}")
    await overload_run(dut, "staggered", lambda egress: lags[egress], total=8000, min_ratio=2)
