import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.cmac import CMAC

LATENCY = 20
BLOCK_BYTES = 16
MASK_128 = (1 << 128) - 1
CMAC_RB = 0x87

# FIPS-197 appendix B and C.1: key, plaintext, ciphertext
FIPS_VECTORS = [
    (
        0x2B7E151628AED2A6ABF7158809CF4F3C,
        0x3243F6A8885A308D313198A2E0370734,
        0x3925841D02DC09FBDC118597196A0B32,
    ),
    (
        0x000102030405060708090A0B0C0D0E0F,
        0x00112233445566778899AABBCCDDEEFF,
        0x69C4E0D86A7B0430D8CDB78070B4C55A,
    ),
]


def aes_reference(key, block):
    encryptor = Cipher(algorithms.AES(key.to_bytes(BLOCK_BYTES, "big")), modes.ECB()).encryptor()
    result = encryptor.update(block.to_bytes(BLOCK_BYTES, "big")) + encryptor.finalize()
    return int.from_bytes(result, "big")


def cmac_reference(key, message):
    mac = CMAC(algorithms.AES(key.to_bytes(BLOCK_BYTES, "big")))
    mac.update(message)
    return int.from_bytes(mac.finalize(), "big")


def double(value):
    shifted = (value << 1) & MASK_128
    return shifted ^ CMAC_RB if value >> 127 else shifted


def message_blocks(message):
    """Message blocks as integers and whether the last one is complete."""
    count = max(1, (len(message) + BLOCK_BYTES - 1) // BLOCK_BYTES)
    blocks = []
    for index in range(count):
        chunk = message[index * BLOCK_BYTES : (index + 1) * BLOCK_BYTES]
        blocks.append(chunk)
    complete = len(message) > 0 and len(message) % BLOCK_BYTES == 0
    last = blocks[-1]
    if not complete:
        last = last + b"\x80" + bytes(BLOCK_BYTES - 1 - len(last))
    blocks[-1] = last
    return [int.from_bytes(chunk, "big") for chunk in blocks], complete


def seed():
    return cocotb.RANDOM_SEED


class AesBench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.tag_w = len(dut.in_tag)

    async def start(self):
        dut = self.dut
        # reset is driven before the clock starts, so the checker never sees it unknown
        dut.rst_n.value = 0
        self.drive_idle()
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def drive_idle(self):
        self.dut.in_valid.value = 0
        self.dut.in_state.value = 0
        self.dut.in_key.value = 0
        self.dut.in_tag.value = 0

    def drive(self, block, key, tag):
        self.dut.in_valid.value = 1
        # the caller adds the first round key
        self.dut.in_state.value = block ^ key
        self.dut.in_key.value = key
        self.dut.in_tag.value = tag

    async def step(self):
        """Advance one cycle and return the output (block, tag) or None."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        valid = self.dut.out_valid.value
        assert valid.is_resolvable, f"cycle {self.cycle}: out_valid is {valid}"
        if not int(valid):
            return None
        block = self.dut.out_block.value
        tag = self.dut.out_tag.value
        assert block.is_resolvable, f"cycle {self.cycle}: out_block is {block}"
        assert tag.is_resolvable, f"cycle {self.cycle}: out_tag is {tag}"
        return int(block), int(tag)


class Scoreboard:
    """In-order results, each due exactly LATENCY cycles after its issue."""

    def __init__(self, bench):
        self.bench = bench
        self.pending = deque()
        self.checked = 0

    def issue(self, block, key, tag):
        self.pending.append((self.bench.cycle, aes_reference(key, block), tag, key, block))

    def check(self, output):
        cycle = self.bench.cycle
        due = bool(self.pending) and self.pending[0][0] + LATENCY == cycle
        if output is None:
            assert not due, f"cycle {cycle}: no result for the block issued at {self.pending[0][0]}"
            return
        assert due, f"cycle {cycle}: result with tag {output[1]:#x} that no issue explains"
        _, expected, tag, key, block = self.pending.popleft()
        assert output[0] == expected, (
            f"cycle {cycle}: block {block:032x} under key {key:032x} gave {output[0]:032x},"
            f" expected {expected:032x}"
        )
        assert output[1] == tag, f"cycle {cycle}: tag {output[1]:#x}, issued with {tag:#x}"
        self.checked += 1

    async def drain(self):
        bench = self.bench
        bench.drive_idle()
        for _ in range(LATENCY + 5):
            self.check(await bench.step())
        assert not self.pending, f"{len(self.pending)} results never came out"


@cocotb.test()
async def test_fips197_vectors(dut):
    bench = AesBench(dut)
    await bench.start()

    for key, plaintext, ciphertext in FIPS_VECTORS:
        assert aes_reference(key, plaintext) == ciphertext, "reference disagrees with FIPS-197"

    # one block alone, watched cycle by cycle
    for tag, (key, plaintext, ciphertext) in enumerate(FIPS_VECTORS):
        bench.drive(plaintext, key, tag + 1)
        issued = bench.cycle
        output = await bench.step()
        bench.drive_idle()
        while output is None:
            assert bench.cycle - issued <= LATENCY, f"no result {LATENCY} cycles after the issue"
            output = await bench.step()
        assert bench.cycle - issued == LATENCY, f"result after {bench.cycle - issued} cycles"
        assert output[0] == ciphertext, f"ciphertext {output[0]:032x}, expected {ciphertext:032x}"
        assert output[1] == tag + 1, f"tag {output[1]:#x}, expected {tag + 1:#x}"
        for _ in range(5):
            assert await bench.step() is None, "a second result for one block"

    # both vectors back to back
    scoreboard = Scoreboard(bench)
    for tag, (key, plaintext, _) in enumerate(FIPS_VECTORS):
        bench.drive(plaintext, key, tag)
        scoreboard.issue(plaintext, key, tag)
        scoreboard.check(await bench.step())
    await scoreboard.drain()
    assert scoreboard.checked == len(FIPS_VECTORS)


@cocotb.test()
async def test_random_blocks(dut):
    bench = AesBench(dut)
    await bench.start()
    rng = random.Random(f"{seed()}-random")
    scoreboard = Scoreboard(bench)

    def random_block():
        kind = rng.random()
        if kind < 0.05:
            return 0
        if kind < 0.1:
            return MASK_128
        return rng.getrandbits(128)

    # a new key and block every cycle, then random gaps
    for count, busy in ((1500, 1.0), (1000, 0.6), (500, 0.1)):
        for _ in range(count):
            if rng.random() < busy:
                block = random_block()
                key = random_block()
                tag = rng.getrandbits(bench.tag_w)
                bench.drive(block, key, tag)
                scoreboard.issue(block, key, tag)
            else:
                bench.drive_idle()
                # the bus content of an idle cycle must not matter
                dut.in_state.value = rng.getrandbits(128)
                dut.in_key.value = rng.getrandbits(128)
                dut.in_tag.value = rng.getrandbits(bench.tag_w)
            scoreboard.check(await bench.step())
    await scoreboard.drain()
    bench.log.info("checked %d blocks", scoreboard.checked)
    assert scoreboard.checked > 1500


class CmacLane:
    """One message at a time, chained through the pipeline in its own slot."""

    def __init__(self, index, rng, lengths):
        self.index = index
        self.rng = rng
        self.lengths = lengths
        self.done = 0
        self.in_flight = None

    def start_message(self):
        if not self.lengths:
            self.key = None
            return None
        length = self.lengths.popleft()
        self.key = self.rng.getrandbits(128)
        self.message = self.rng.randbytes(length)
        self.blocks, self.complete = message_blocks(self.message)
        self.next_block = 0
        self.chain = 0
        self.subkey = None
        # first pass: the subkey source, the zero block under the key
        return 0

    def on_result(self, result):
        """Take the result of this lane's last block and return the next block or None."""
        if self.subkey is None:
            first = double(result)
            self.subkey = first if self.complete else double(first)
        else:
            self.chain = result
            if self.next_block == len(self.blocks):
                expected = cmac_reference(self.key, self.message)
                assert self.chain == expected, (
                    f"lane {self.index}: CMAC of {len(self.message)} bytes"
                    f" under key {self.key:032x}"
                    f" is {self.chain:032x}, expected {expected:032x}"
                )
                self.done += 1
                return self.start_message()
        block = self.blocks[self.next_block] ^ self.chain
        if self.next_block == len(self.blocks) - 1:
            block ^= self.subkey
        self.next_block += 1
        return block


@cocotb.test()
async def test_cmac_lanes(dut):
    bench = AesBench(dut)
    await bench.start()
    rng = random.Random(f"{seed()}-cmac")

    edge_lengths = [0, 1, 15, 16, 17, 31, 32, 33, 47, 48, 49, 64, 80, 89, 90]
    lengths = edge_lengths * 2 + [rng.randint(0, 90) for _ in range(370)]
    rng.shuffle(lengths)
    total = len(lengths)
    lanes = [CmacLane(index, rng, deque(lengths[index::LATENCY])) for index in range(LATENCY)]

    # lane n owns the cycles equal to n modulo 20: its next block issues in
    # the cycle its previous result comes out
    phase = bench.cycle % LATENCY
    busy_cycles = 0
    while True:
        output = await bench.step()
        lane = lanes[(bench.cycle - phase) % LATENCY]
        block = None
        if lane.in_flight is not None:
            assert bench.cycle - lane.in_flight == LATENCY, (
                f"cycle {bench.cycle}: lane {lane.index} slot comes back after"
                f" {bench.cycle - lane.in_flight} cycles"
            )
            assert output is not None, (
                f"cycle {bench.cycle}: lane {lane.index} issued at {lane.in_flight} got no result"
            )
            assert output[1] == lane.index, (
                f"cycle {bench.cycle}: result of lane {output[1]} in the slot of lane {lane.index}"
            )
            block = lane.on_result(output[0])
        else:
            assert output is None, (
                f"cycle {bench.cycle}: result in the slot of idle lane {lane.index}"
            )
            if lane.done == 0 and lane.lengths:
                block = lane.start_message()
        if block is None:
            lane.in_flight = None
            bench.drive_idle()
        else:
            lane.in_flight = bench.cycle
            bench.drive(block, lane.key, lane.index)
            busy_cycles += 1
        if all(each.in_flight is None and not each.lengths for each in lanes):
            break

    done = sum(lane.done for lane in lanes)
    bench.log.info("%d CMACs over %d busy cycles in %d cycles", done, busy_cycles, bench.cycle)
    assert done == total, f"{done} of {total} CMACs finished"
    for _ in range(LATENCY + 5):
        assert await bench.step() is None, "result after every lane finished"


@cocotb.test()
async def test_reset_in_flight(dut):
    bench = AesBench(dut)
    await bench.start()
    rng = random.Random(f"{seed()}-reset")

    for _ in range(LATENCY // 2):
        bench.drive(rng.getrandbits(128), rng.getrandbits(128), rng.getrandbits(bench.tag_w))
        await bench.step()
    bench.drive_idle()
    dut.rst_n.value = 0
    for _ in range(2):
        assert await bench.step() is None, "result while reset is asserted"
    dut.rst_n.value = 1
    for _ in range(LATENCY + 5):
        assert await bench.step() is None, "a block issued before reset came out"

    scoreboard = Scoreboard(bench)
    for _ in range(100):
        block = rng.getrandbits(128)
        key = rng.getrandbits(128)
        tag = rng.getrandbits(bench.tag_w)
        bench.drive(block, key, tag)
        scoreboard.issue(block, key, tag)
        scoreboard.check(await bench.step())
    await scoreboard.drain()
    assert scoreboard.checked == 100
