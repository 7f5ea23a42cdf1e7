import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

NUM_CELLS_USED = 96
TAG_LIMIT = 64


def seed():
    return cocotb.RANDOM_SEED


class Requester:
    """One side of the mux: reads of stored cells, held until taken."""

    def __init__(self, dut, prefix, rsp_prefix, rng, cells, rate):
        self.dut = dut
        self.prefix = prefix
        self.rsp_prefix = rsp_prefix
        self.rng = rng
        self.cells = cells
        self.rate = rate
        self.offer = None
        self.next_tag = 0
        self.sent = deque()
        self.taken = 0
        self.answered = 0
        self.budget = 0

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def response(self, name):
        return getattr(self.dut, f"{self.rsp_prefix}_{name}")

    def drive(self):
        if self.offer is None and self.budget and self.rng.random() < self.rate:
            cell = self.rng.choice(list(self.cells))
            self.offer = (cell, self.next_tag)
            self.next_tag = (self.next_tag + 1) % TAG_LIMIT
            self.budget -= 1
        self.signal("valid").value = int(self.offer is not None)
        if self.offer is not None:
            self.signal("cell").value = self.offer[0]
            self.signal("tag").value = self.offer[1]

    def sample(self, cycle):
        took = self.offer is not None and int(self.signal("ready").value)
        if took:
            self.sent.append(self.offer)
            self.taken += 1
            self.offer = None
        if int(self.response("valid").value):
            assert self.sent, f"cycle {cycle}: {self.prefix} response without a request"
            cell, tag = self.sent.popleft()
            data, link = self.cells[cell]
            got_tag = int(self.response("tag").value)
            assert got_tag == tag, f"cycle {cycle}: {self.prefix} response tag {got_tag}, expected {tag}"
            assert int(self.response("data").value) == data, f"cycle {cycle}: {self.prefix} data of cell {cell}"
            assert int(self.response("next").value) == link, f"cycle {cycle}: {self.prefix} link of cell {cell}"
            self.answered += 1
        return took


async def setup(dut, rng):
    dut.rst_n.value = 0
    for name in ("ing_free_pop", "ing_cell_wr_valid", "egr_rd_req_valid", "mac_rd_req_valid"):
        getattr(dut, name).value = 0
    for name in ("ing_cell_wr_cell", "ing_cell_wr_data", "ing_cell_wr_next"):
        getattr(dut, name).value = 0
    for name in ("egr_rd_req_cell", "egr_rd_req_tag", "mac_rd_req_cell", "mac_rd_req_tag"):
        getattr(dut, name).value = 0
    Clock(dut.clk, 10, unit="ns").start()
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(20000):
        await FallingEdge(dut.clk)
        if int(dut.buf_init_done.value):
            break
    assert int(dut.buf_init_done.value), "buffer never finished its sweep"

    # cells with random contents and links
    cells = {}
    while len(cells) < NUM_CELLS_USED:
        await FallingEdge(dut.clk)
        dut.ing_free_pop.value = 0
        if int(dut.buf_free_valid.value):
            cells[int(dut.buf_free_cell.value)] = None
            dut.ing_free_pop.value = 1
    await FallingEdge(dut.clk)
    dut.ing_free_pop.value = 0
    for cell in cells:
        data = rng.getrandbits(256)
        link = rng.randrange(4096)
        cells[cell] = (data, link)
        dut.ing_cell_wr_valid.value = 1
        dut.ing_cell_wr_cell.value = cell
        dut.ing_cell_wr_data.value = data
        dut.ing_cell_wr_next.value = link
        while True:
            await ReadOnly()
            ready = int(dut.ing_cell_wr_ready.value)
            await FallingEdge(dut.clk)
            if ready:
                break
    dut.ing_cell_wr_valid.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    return cells


async def rewrite(dut, rng, cells, rate, stalls):
    """Writes cells back with their own contents, so that reads meet bank conflicts."""
    offer = None
    while True:
        if offer is None and rng.random() < rate:
            offer = rng.choice(list(cells))
            data, link = cells[offer]
            dut.ing_cell_wr_cell.value = offer
            dut.ing_cell_wr_data.value = data
            dut.ing_cell_wr_next.value = link
        dut.ing_cell_wr_valid.value = int(offer is not None)
        await ReadOnly()
        if int(dut.ing_cell_wr_ready.value):
            offer = None
        if int(dut.mux_rd_req_valid.value) and not int(dut.buf_rd_req_ready.value):
            stalls[0] += 1
        await FallingEdge(dut.clk)


async def run(dut, egress, mac, limit=20000):
    """Drives both sides until each has had its reads answered; returns the transfer order."""
    order = []
    both_waiting = []
    for cycle in range(limit):
        egress.drive()
        mac.drive()
        await ReadOnly()
        waiting = egress.offer is not None and mac.offer is not None
        took_egress = egress.sample(cycle)
        took_mac = mac.sample(cycle)
        assert not (took_egress and took_mac), f"cycle {cycle}: both requests taken at once"
        if took_egress or took_mac:
            order.append("egr" if took_egress else "mac")
            both_waiting.append(waiting)
        await FallingEdge(dut.clk)
        done = all(side.budget == 0 and side.offer is None and not side.sent for side in (egress, mac))
        if done:
            break
    for side in (egress, mac):
        assert side.budget == 0 and side.offer is None, f"{side.prefix}: requests never taken"
        assert not side.sent, f"{side.prefix}: {len(side.sent)} reads never answered"
        assert side.answered == side.taken
    return order, both_waiting


@cocotb.test()
async def test_alternate_under_load(dut):
    rng = random.Random(f"{seed()}-alternate")
    cells = await setup(dut, rng)
    # cells of two banks only, so that reads often wait for the writes
    crowded = {cell: value for cell, value in cells.items() if cell % 16 < 2}
    assert len(crowded) >= 4
    egress = Requester(dut, "egr_rd_req", "buf_rd_rsp", rng, crowded, rate=1.0)
    mac = Requester(dut, "mac_rd_req", "buf_mac_rsp", rng, crowded, rate=1.0)
    egress.budget = mac.budget = 300
    stalls = [0]
    cocotb.start_soon(rewrite(dut, rng, crowded, 1.0, stalls))
    order, both_waiting = await run(dut, egress, mac)

    # while both wait, the transfers take turns
    turns = [side for side, waiting in zip(order, both_waiting) if waiting]
    repeats = sum(1 for first, second in zip(turns, turns[1:]) if first == second)
    dut._log.info(
        f"{len(order)} reads, {len(turns)} with both waiting, {repeats} repeats, {stalls[0]} cycles refused by the buffer"
    )
    assert len(turns) > 500 and stalls[0] > 100
    assert repeats == 0, f"{repeats} times one side went twice while the other waited"


@cocotb.test()
async def test_random_traffic(dut):
    rng = random.Random(f"{seed()}-random")
    cells = await setup(dut, rng)
    crowded = {cell: value for cell, value in cells.items() if cell % 16 < 2}
    egress = Requester(dut, "egr_rd_req", "buf_rd_rsp", rng, cells, rate=0.6)
    mac = Requester(dut, "mac_rd_req", "buf_mac_rsp", rng, cells, rate=0.3)
    stalls = [0]
    cocotb.start_soon(rewrite(dut, rng, crowded, 1.0, stalls))
    for burst in range(12):
        # half of the bursts read where the writes go
        egress.cells = mac.cells = crowded if burst % 2 else cells
        egress.budget = rng.randint(20, 200)
        mac.budget = rng.randint(0, 100)
        egress.rate = rng.choice([0.1, 0.5, 1.0])
        mac.rate = rng.choice([0.1, 0.5, 1.0])
        await run(dut, egress, mac)
    dut._log.info(
        f"egress {egress.answered} reads, MAC {mac.answered} reads, every one answered in order,"
        f" {stalls[0]} cycles refused by the buffer"
    )
    assert egress.answered > 100 and mac.answered > 50 and stalls[0] > 100
