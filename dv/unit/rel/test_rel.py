import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

NUM_PORT = 20
ENQ_W = 78
STAMP_W = 66
RELEASE_LATENCY = 1


class ReleaseModel:
    """Immediate release: each outcome reaches each of its destinations after a fixed latency."""

    def __init__(self):
        self.due = deque()

    def outcome(self, cycle, dest, entry):
        self.due.append((cycle + RELEASE_LATENCY, dest, entry))

    def expected(self, cycle):
        valid = 0
        entries = {}
        while self.due and self.due[0][0] == cycle:
            _, dest, entry = self.due.popleft()
            valid |= dest
            for port in range(NUM_PORT):
                if (dest >> port) & 1:
                    entries[port] = entry
        return valid, entries


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.sta_out_valid.value = 0
    dut.sta_out_dest.value = 0
    dut.sta_out_entry.value = 0
    dut.sta_out_delayed.value = 0
    dut.sta_out_delay_class.value = 0
    dut.sta_out_stamp.value = 0
    dut.time_ns.value = 0
    dut.epoch.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.rel_init_done.value) == 0, "init done during reset"
    assert int(dut.rel_enq_valid.value) == 0, "enqueue during reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.rel_init_done.value) == 1, "init done not raised one cycle after reset"


@cocotb.test()
async def test_fan_out(dut):
    """Random outcomes, immediate and delayed, reach every destination one cycle later."""
    random.seed(cocotb.RANDOM_SEED)
    await reset(dut)
    model = ReleaseModel()
    errors = []
    enqueues = 0
    multi = 0
    time_ns = 0

    for cycle in range(5000):
        # check what the outcome driven last cycle produced
        want_valid, want_entries = model.expected(cycle)
        valid = int(dut.rel_enq_valid.value)
        if valid != want_valid:
            errors.append(f"cycle {cycle}: enqueue valid {valid:05x}, expected {want_valid:05x}")
        if valid:
            entries = int(dut.rel_enq_entry.value)
            for port, entry in want_entries.items():
                seen = (entries >> (port * ENQ_W)) & ((1 << ENQ_W) - 1)
                if seen != entry:
                    errors.append(f"cycle {cycle}: egress {port} entry {seen:x}, expected {entry:x}")
            enqueues += bin(valid).count("1")
            multi += bin(valid).count("1") > 1

        # next outcome, with changing payload also while idle
        time_ns += random.randrange(1, 4)
        dut.time_ns.value = time_ns
        dut.epoch.value = (time_ns >> 12) & 3
        dut.sta_out_entry.value = random.getrandbits(ENQ_W)
        dut.sta_out_dest.value = random.getrandbits(NUM_PORT)
        dut.sta_out_delayed.value = random.getrandbits(1)
        dut.sta_out_delay_class.value = random.getrandbits(3)
        dut.sta_out_stamp.value = random.getrandbits(STAMP_W)
        if random.random() < 0.6:
            roll = random.random()
            if roll < 0.3:
                dest = 1 << random.randrange(NUM_PORT)
            elif roll < 0.4:
                dest = (1 << NUM_PORT) - 1
            else:
                dest = random.getrandbits(NUM_PORT) | (1 << random.randrange(NUM_PORT))
            entry = random.getrandbits(ENQ_W)
            dut.sta_out_valid.value = 1
            dut.sta_out_dest.value = dest
            dut.sta_out_entry.value = entry
            model.outcome(cycle, dest, entry)
        else:
            dut.sta_out_valid.value = 0
        await FallingEdge(dut.clk)

    for text in errors[:10]:
        dut._log.error(text)
    dut._log.info("enqueues %d, outcomes with several destinations %d", enqueues, multi)
    assert not errors, f"{len(errors)} errors"
    assert enqueues > 10000 and multi > 1000
