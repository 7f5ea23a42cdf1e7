import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

CLOCK_NS = 2
OPERATIONS = 6000


class Bank:
    """Reference model of one counter bank and its random stimulus."""

    def __init__(self, dut, prefix, depth, half_w, low_add_w, high_add_w, hot, rng):
        self.dut = dut
        self.prefix = prefix
        self.depth = depth
        self.half_mask = (1 << half_w) - 1
        self.half_w = half_w
        self.low_add_w = low_add_w
        self.high_add_w = high_add_w
        self.hot = hot
        self.rng = rng
        self.words = {(bank, index): [0, 0] for bank in range(2) for index in range(depth)}
        self.issued = None
        self.history = [None, None]
        self.cases = Counter()

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def amount(self, width):
        pick = self.rng.random()
        if pick < 0.2:
            return (1 << width) - 1
        if pick < 0.3:
            return 0
        return self.rng.getrandbits(width)

    def choose(self):
        if self.rng.random() < 0.1:
            return None
        bank = self.rng.getrandbits(1)
        recent = [word for word in self.history if word is not None]
        if recent and self.rng.random() < 0.5:
            # repeat a recent word, or its twin in the other bank
            bank, index = self.rng.choice(recent)
            if self.rng.random() < 0.15:
                bank ^= 1
        elif self.rng.random() < 0.7:
            index = self.rng.choice(self.hot)
        else:
            index = self.rng.randrange(self.depth)
        read = self.rng.random() < 0.15
        clear = self.rng.choice([1, 2, 3]) if read else self.rng.getrandbits(2)
        low = self.amount(self.low_add_w)
        high = self.amount(self.high_add_w)
        return bank, index, read, clear, low, high

    def drive(self, operation):
        if operation is None:
            self.signal("valid").value = 0
            self.signal("read").value = 0
        else:
            bank, index, read, clear, low, high = operation
            self.signal("valid").value = 1
            self.signal("read").value = int(read)
            self.signal("clear").value = clear
            self.signal("bank").value = bank
            self.signal("index").value = index
            self.signal("add").value = (high << self.low_add_w) | low
        self.issued = operation

    def note_distance(self, bank, index):
        for distance, word in enumerate(reversed(self.history), start=1):
            if word == (bank, index):
                self.cases[f"same word {distance} behind"] += 1
                return
            if word == (bank ^ 1, index):
                self.cases[f"other bank {distance} behind"] += 1

    def check(self, cycle):
        """Compare the word the last operation modified, then apply it."""
        operation = self.issued
        if operation is None:
            assert int(self.signal("read_done").value) == 0, f"{self.prefix} cycle {cycle}: read without a read"
            self.history = [self.history[1], None]
            return
        bank, index, read, clear, low, high = operation
        word = self.words[(bank, index)]
        expected = (word[1] << self.half_w) | word[0]
        got = int(self.signal("current").value)
        assert got == expected, (
            f"{self.prefix} cycle {cycle}: bank {bank} word {index} read as {got:#x}, expected {expected:#x}"
        )
        assert int(self.signal("read_done").value) == int(read), f"{self.prefix} cycle {cycle}: read flag"

        self.note_distance(bank, index)
        if read:
            self.cases["read"] += 1
            if clear & 1:
                word[0] = 0
            if clear & 2:
                word[1] = 0
        else:
            self.cases["update"] += 1
            for half, amount in enumerate((low, high)):
                total = word[half] + amount
                if total > self.half_mask:
                    self.cases["wrap"] += 1
                word[half] = total & self.half_mask
        self.history = [self.history[1], (bank, index)]


@cocotb.test()
async def test_cnt_bank(dut):
    """Random updates and reads with clear against the model, back to back on a few words."""
    rng = random.Random(cocotb.RANDOM_SEED)
    banks = [
        Bank(dut, "wide", 75, 32, 13, 17, [0, 1, 37, 74], rng),
        Bank(dut, "narrow", 4, 16, 13, 15, [0, 3], rng),
    ]
    for bank in banks:
        bank.drive(None)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1

    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.wide_init_done.value) and int(dut.narrow_init_done.value):
            break
    assert int(dut.wide_init_done.value) and int(dut.narrow_init_done.value), "zero sweep never finished"

    await FallingEdge(dut.clk)
    for cycle in range(OPERATIONS + 2):
        for bank in banks:
            if cycle:
                bank.check(cycle)
            bank.drive(bank.choose() if cycle < OPERATIONS else None)
        await FallingEdge(dut.clk)

    # every forwarding case and the wrap must have been reached
    for bank in banks:
        dut._log.info("%s: %s", bank.prefix, dict(bank.cases))
        for case in ("same word 1 behind", "same word 2 behind", "other bank 1 behind", "read", "update"):
            assert bank.cases[case] >= 50, f"{bank.prefix}: only {bank.cases[case]} of '{case}'"
    assert banks[1].cases["wrap"] >= 50, f"narrow: only {banks[1].cases['wrap']} wraps"
