import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from egr_can_model import (
    CLASSIC_LENGTHS,
    FD_LENGTHS,
    QUEUE_DEPTH,
    FrameBuffer,
    beat_count,
    check_queue_rules,
    random_frame,
    sorted_drain,
)

# cycles allowed between an enqueue and its place in the queue, and between
# a pop and the descriptor request that shows it
LAG = 6


class Responder:
    """One buffer read port: random ready, in-order responses after a delay."""

    def __init__(self, rng, ready, latency):
        self.rng = rng
        self.ready = ready
        self.latency = latency
        self.pending = deque()
        self.last_due = 0

    def offer(self, cycle):
        return self.rng.random() < self.ready

    def schedule(self, cycle, response):
        due = max(cycle + self.rng.randint(*self.latency), self.last_due + 1)
        self.last_due = due
        self.pending.append((due, response))

    def due(self, cycle):
        if self.pending and self.pending[0][0] <= cycle:
            return self.pending.popleft()[1]
        return None


class EgrCanBench:
    """Buffer model, CAN controller sink and scoreboard around one bus."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.cycle = 0
        self.buffer = FrameBuffer(self.rng)
        self.frames = []
        self.live = {}
        self.to_send = deque()
        self.enq_gap = 0
        self.errors = []
        self.pops = []
        self.bus_frames = []
        self.beats = []
        self.reset_beat_seen = False
        self.drop_pulses = 0
        self.sent_pulses = 0
        self.decrements = 0
        self.can_ready = 0.5
        self.desc_port = Responder(self.rng, 0.5, (1, 20))
        self.rd_port = Responder(self.rng, 0.5, (1, 20))
        self.desc_open = False
        self.rd_open = False
        self.generation = 0

    # set-up

    def drive_idle(self):
        dut = self.dut
        dut.enq_valid.value = 0
        dut.enq_entry.value = 0
        dut.desc_req_ready.value = 0
        dut.desc_rsp_valid.value = 0
        dut.desc_rsp_data.value = 0
        dut.rd_req_ready.value = 0
        dut.rd_rsp_valid.value = 0
        dut.rd_rsp_data.value = 0
        dut.rd_rsp_next.value = 0
        dut.can_tx_ready.value = 0

    async def start(self):
        self.dut.rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run(self.generation))

    async def reset_again(self):
        """Reset in the middle of traffic; the buffer is reset with the block."""
        await FallingEdge(self.dut.clk)
        self.generation += 1
        self.dut.rst_n.value = 0
        self.drive_idle()
        await ClockCycles(self.dut.clk, 3)
        await FallingEdge(self.dut.clk)
        for frame in self.frames:
            if frame.outcome is None:
                frame.outcome = "reset"
        self.buffer = FrameBuffer(self.rng)
        self.live.clear()
        self.to_send.clear()
        self.desc_port.pending.clear()
        self.rd_port.pending.clear()
        self.desc_open = False
        self.rd_open = False
        self.beats = []
        self.reset_beat_seen = False
        self.pops = [frame for frame in self.pops if frame.outcome == "sent"]
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run(self.generation))

    # traffic

    def new_frame(self, id_pool=None, length=None, fdf=None):
        frame = random_frame(self.rng, len(self.frames), id_pool, length, fdf)
        self.frames.append(frame)
        self.to_send.append(frame)
        return frame

    def get(self, name):
        return int(getattr(self.dut, name).value)

    async def run(self, generation):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if generation != self.generation:
                break
            self.cycle += 1
            try:
                self.step()
            except AssertionError as error:
                self.errors.append(f"cycle {self.cycle}: {error}")
                self.log.error("cycle %d: %s", self.cycle, error)

    def step(self):
        dut = self.dut
        cycle = self.cycle

        if self.get("drop_valid"):
            self.drop_pulses += 1
        if self.get("sent_valid"):
            self.sent_pulses += 1

        # descriptor port, a new request marks a pop
        desc_ready = 0
        if self.get("desc_req_valid"):
            handle = self.get("desc_req_handle")
            if not self.desc_open:
                self.desc_open = True
                self.note_pop(handle, cycle)
            desc_ready = int(self.desc_port.offer(cycle))
            if desc_ready:
                self.desc_open = False
                self.desc_port.schedule(cycle, self.buffer.read_desc(handle))
        dut.desc_req_ready.value = desc_ready
        response = self.desc_port.due(cycle)
        dut.desc_rsp_valid.value = int(response is not None)
        dut.desc_rsp_data.value = response if response is not None else 0

        # cell port
        rd_ready = 0
        if self.get("rd_req_valid"):
            rd_ready = int(self.rd_port.offer(cycle))
            if rd_ready:
                self.rd_port.schedule(cycle, self.buffer.read_cell(self.get("rd_req_cell")))
        dut.rd_req_ready.value = rd_ready
        response = self.rd_port.due(cycle)
        dut.rd_rsp_valid.value = int(response is not None)
        dut.rd_rsp_data.value = response[0] if response is not None else 0
        dut.rd_rsp_next.value = response[1] if response is not None else 0

        # reference decrements, a drop and a sent frame can come together
        if self.get("drop_dec_valid"):
            self.note_decrement(self.get("drop_dec_handle"), "dropped")
        if self.get("done_dec_valid"):
            self.note_decrement(self.get("done_dec_handle"), "sent")

        # CAN controller
        can_ready = int(self.rng.random() < self.can_ready)
        if can_ready and self.get("can_tx_valid"):
            self.note_beat()
        dut.can_tx_ready.value = can_ready

        # enqueue, never refused
        if self.to_send and self.enq_gap <= 0:
            frame = self.to_send.popleft()
            self.buffer.store(frame)
            assert frame.handle not in self.live
            self.live[frame.handle] = frame
            frame.enq_cycle = cycle
            dut.enq_valid.value = 1
            dut.enq_entry.value = frame.enq_entry(self.rng)
        else:
            self.enq_gap -= 1
            dut.enq_valid.value = 0

    def note_pop(self, handle, cycle):
        frame = self.live.get(handle)
        assert frame is not None, f"descriptor request for handle {handle}, not enqueued"
        assert frame.pop_cycle is None, f"frame {frame.seq} taken from the queue twice"
        frame.pop_cycle = cycle
        self.pops.append(frame)

    def note_decrement(self, handle, port):
        frame = self.live.get(handle)
        assert frame is not None, f"decrement of handle {handle}, not enqueued"
        frame.decrements += 1
        self.decrements += 1
        if port == "dropped":
            assert frame.pop_cycle is None, f"frame {frame.seq} taken from the queue and dropped"
            frame.outcome = "dropped"
        else:
            assert frame.outcome == "sent", f"frame {frame.seq} decremented before it was sent"
        del self.live[handle]
        self.buffer.decrement(handle)

    def note_beat(self):
        beat = {
            "data": self.get("can_tx_data").to_bytes(8, "little"),
            "last": self.get("can_tx_last"),
            "error": self.get("can_tx_error"),
            "id": self.get("can_tx_id"),
            "ide": self.get("can_tx_ide"),
            "fdf": self.get("can_tx_fdf"),
            "brs": self.get("can_tx_brs"),
            "esi": self.get("can_tx_esi"),
            "dlc": self.get("can_tx_dlc"),
        }
        if not self.reset_beat_seen:
            self.reset_beat_seen = True
            clean = all(beat[name] == 0 for name in ("id", "ide", "fdf", "brs", "esi", "dlc"))
            assert beat["error"] and beat["last"], "first beat after reset is not an error beat"
            assert clean and beat["data"] == bytes(8), "error beat carries a header or data"
            return
        assert not beat["error"], "error beat after the first one"
        self.beats.append(beat)
        if beat["last"]:
            beats, self.beats = self.beats, []
            self.check_bus_frame(beats)

    def check_bus_frame(self, beats):
        index = len(self.bus_frames)
        assert index < len(self.pops), "frame on the bus that was never taken from the queue"
        frame = self.pops[index]
        self.bus_frames.append(frame)
        expected = frame.expected_beats()
        header = frame.expected_header()
        assert len(beats) == len(expected), (
            f"frame {frame.seq}: {len(beats)} beats for length {frame.length}, "
            f"expected {len(expected)}"
        )
        for number, (beat, data) in enumerate(zip(beats, expected)):
            for name, value in header.items():
                assert beat[name] == value, (
                    f"frame {frame.seq} beat {number}: {name} {beat[name]:#x}, expected {value:#x}"
                )
            assert beat["data"] == data, (
                f"frame {frame.seq} beat {number}: data {beat['data'].hex()}, expected {data.hex()}"
            )
            assert beat["last"] == (number == len(expected) - 1)
        frame.outcome = "sent"

    # waiting and judging

    def quiet(self):
        return (
            not self.to_send
            and not self.live
            and not self.desc_port.pending
            and not self.rd_port.pending
            and not self.get("can_tx_valid")
            and not self.get("drop_dec_valid")
            and not self.get("done_dec_valid")
        )

    async def wait_quiet(self, limit=200000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.quiet():
                await ClockCycles(self.dut.clk, 4)
                return
        raise AssertionError(f"not idle after {limit} cycles, {len(self.live)} frames held")

    async def wait_for(self, condition, limit=20000, what="condition"):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if condition():
                return
        raise AssertionError(f"timed out waiting for {what}")

    def judge(self, frames=None):
        frames = [f for f in (frames or self.frames) if f.outcome != "reset"]
        problems = list(self.errors)
        if not self.reset_beat_seen:
            problems.append("no error beat after reset")
        for frame in frames:
            if frame.decrements != 1:
                problems.append(f"frame {frame.seq} decremented {frame.decrements} times")
        dropped = sum(1 for f in frames if f.outcome == "dropped")
        sent = sum(1 for f in frames if f.outcome == "sent")
        if self.drop_pulses != dropped:
            problems.append(f"{self.drop_pulses} drop pulses for {dropped} dropped frames")
        if self.sent_pulses != sent:
            problems.append(f"{self.sent_pulses} sent pulses for {sent} frames sent")
        if len(self.bus_frames) != sent:
            problems.append(f"{len(self.bus_frames)} frames on the bus, {sent} expected")
        if not self.buffer.idle():
            problems.append("buffer still holds frames")
        problems += check_queue_rules(frames, LAG)
        for problem in problems[:20]:
            self.log.error(problem)
        assert not problems, f"{len(problems)} problems, first: {problems[0]}"
        self.log.info("%d frames: %d sent, %d dropped", len(frames), sent, dropped)
        return sent, dropped


async def setup(dut, seed_offset):
    bench = EgrCanBench(dut, cocotb.RANDOM_SEED + seed_offset)
    await bench.start()
    return bench


@cocotb.test()
async def test_reset_beat(dut):
    """One error beat leaves after reset, before the first frame."""
    bench = await setup(dut, 1)
    bench.can_ready = 0.0
    await ClockCycles(dut.clk, 20)
    assert not bench.reset_beat_seen
    assert bench.get("can_tx_valid") == 1
    assert bench.get("can_tx_error") == 1 and bench.get("can_tx_last") == 1
    first = bench.new_frame()
    await ClockCycles(dut.clk, 40)
    assert bench.get("can_tx_error") == 1, "error beat replaced before it was taken"
    bench.can_ready = 0.5
    await bench.wait_quiet()
    assert bench.bus_frames == [first]
    bench.judge()


@cocotb.test()
async def test_full_queue(dut):
    """A burst into a stalled bus fills the queue, drops the rest, then drains sorted."""
    bench = await setup(dut, 2)
    bench.can_ready = 0.0
    pool = [(0x123, 0), (0x123, 1), (0x7FF, 0), (0x04000000, 1), (0x5, 0)]
    first = bench.new_frame()
    await bench.wait_for(lambda: bench.pops, what="first pop")
    await ClockCycles(dut.clk, 5)
    burst = [bench.new_frame(id_pool=pool) for _ in range(QUEUE_DEPTH + 9)]
    await bench.wait_for(lambda: not bench.to_send, what="burst")
    await ClockCycles(dut.clk, 50)
    bench.can_ready = 0.6
    await bench.wait_quiet()
    sent, dropped = bench.judge()
    expected = [first] + sorted_drain(burst[:QUEUE_DEPTH])
    assert [f.seq for f in bench.bus_frames] == [f.seq for f in expected], "drain order"
    assert [f.outcome for f in burst[QUEUE_DEPTH:]] == ["dropped"] * 9
    assert (sent, dropped) == (QUEUE_DEPTH + 1, 9)


@cocotb.test()
async def test_equal_values(dut):
    """Frames with equal priority values leave in arrival order."""
    bench = await setup(dut, 3)
    bench.can_ready = 0.0
    first = bench.new_frame()
    await bench.wait_for(lambda: bench.pops, what="first pop")
    pool = [(0x2A5, 0), (0x155 << 18 | 0x3, 1), (0x2A5 << 18, 1)]
    burst = []
    for _ in range(QUEUE_DEPTH):
        burst.append(bench.new_frame(id_pool=pool))
        bench.enq_gap = bench.rng.choice([0, 0, 1, 3])
        await bench.wait_for(lambda: not bench.to_send, what="enqueue")
    await ClockCycles(dut.clk, 10)
    bench.can_ready = 1.0
    await bench.wait_quiet()
    bench.judge()
    expected = [first] + sorted_drain(burst)
    assert [f.seq for f in bench.bus_frames] == [f.seq for f in expected]


@cocotb.test()
async def test_lengths(dut):
    """Every CAN length, classical and FD, with its code and zero padding."""
    bench = await setup(dut, 4)
    for fdf, lengths in ((0, CLASSIC_LENGTHS), (1, FD_LENGTHS)):
        for length in lengths:
            bench.new_frame(length=length, fdf=fdf)
            bench.enq_gap = bench.rng.randint(0, 80)
            await bench.wait_for(lambda: not bench.to_send, what="enqueue")
    await bench.wait_quiet()
    sent, dropped = bench.judge()
    assert sent == len(CLASSIC_LENGTHS) + len(FD_LENGTHS) and dropped == 0
    assert {beat_count(f.length) for f in bench.bus_frames} == {1, 2, 3, 4, 6, 8}


@cocotb.test()
async def test_random_traffic(dut):
    """Random identifiers, lengths, gaps and bursts against random port timing."""
    bench = await setup(dut, 5)
    rng = bench.rng
    pool = [(rng.getrandbits(11), 0) for _ in range(3)] + [(rng.getrandbits(29), 1)]
    for phase in range(24):
        bench.can_ready = rng.choice([0.05, 0.3, 0.7, 1.0])
        bench.desc_port.ready = rng.choice([0.2, 0.6, 1.0])
        bench.rd_port.ready = rng.choice([0.2, 0.6, 1.0])
        bench.desc_port.latency = (1, rng.choice([2, 10, 40]))
        bench.rd_port.latency = (1, rng.choice([2, 10, 40]))
        burst = rng.random() < 0.4
        for _ in range(rng.randint(10, 50) if burst else rng.randint(5, 25)):
            bench.new_frame(id_pool=pool)
            bench.enq_gap = 0 if burst else rng.randint(0, 60)
            await bench.wait_for(lambda: not bench.to_send, what="enqueue")
        await ClockCycles(dut.clk, rng.randint(0, 400))
    bench.can_ready = 0.8
    await bench.wait_quiet()
    sent, dropped = bench.judge()
    assert dropped > 0, "no burst filled the queue"
    assert sent > 200


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset cuts a frame; the bus sees a new error beat and traffic resumes."""
    bench = await setup(dut, 6)
    bench.can_ready = 0.3
    for _ in range(40):
        bench.new_frame()
    await bench.wait_for(lambda: len(bench.bus_frames) >= 3 and bench.beats, what="frame in progress")
    await bench.reset_again()
    assert bench.get("can_tx_valid") == 0 or bench.get("can_tx_error") == 1
    bench.drop_pulses = 0
    bench.sent_pulses = 0
    before = len(bench.frames)
    sent_before = len(bench.bus_frames)
    for _ in range(30):
        bench.new_frame()
        bench.enq_gap = bench.rng.randint(0, 10)
        await bench.wait_for(lambda: not bench.to_send, what="enqueue")
    await bench.wait_quiet()
    bench.bus_frames = bench.bus_frames[sent_before:]
    bench.judge(bench.frames[before:])
