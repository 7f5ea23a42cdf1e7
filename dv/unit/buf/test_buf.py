"""Frame buffer unit tests against a reference model of its contracts."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

NUM_CELL = 4096
CELL_BYTES = 32
CELL_BITS = 256
DESC_W = 81
LEN_W = 11
NCELL_MAX = 63
NUM_PORT = 20
TAG_MASK = 63
BANKS = 16

# cycles from a commit to the first read of its frame
RELEASE_DELAY = 4

# clock edges from the edge that accepts a read to the edge that raises
# its response
CELL_READ_EDGES = 3
DESC_READ_EDGES = 2

# initialization sweep, from the release of reset to init done
INIT_EDGES = 4097


class Model:
    """Cells, links, descriptors and reference counts as the contracts define them."""

    def __init__(self):
        self.free = set(range(NUM_CELL))
        self.cell = {}
        self.desc = {}
        self.refs = {}
        self.chain = {}
        self.released_cells = 0

    def pop(self, cell):
        assert cell in self.free, f"cell {cell} handed out while still in use"
        self.free.remove(cell)

    def write(self, cell, data, link):
        assert cell not in self.free, f"cell {cell} written while free"
        self.cell[cell] = (data, link)

    def release(self, handle):
        cells = self.chain.pop(handle)
        for cell in cells:
            assert cell not in self.free
            self.cell.pop(cell, None)
            self.free.add(cell)
        self.desc.pop(handle, None)
        self.refs.pop(handle, None)
        self.released_cells += len(cells)

    def set_ref(self, handle, count):
        if count == 0:
            self.release(handle)
        else:
            self.refs[handle] = count

    def dec_ref(self, handle, count=1):
        assert self.refs.get(handle, 0) >= count, f"testbench decremented handle {handle} too far"
        self.refs[handle] -= count
        if self.refs[handle] == 0:
            self.release(handle)


class Frame:
    def __init__(self, ncell, abort):
        self.ncell = ncell
        self.abort = abort
        self.cells = []
        self.writes_left = 0
        self.handle = None
        self.length = 0
        self.commit_cycle = 0

    def complete(self):
        return len(self.cells) == self.ncell


class Job:
    """One destination of a committed frame."""

    def __init__(self, handle, cells, send, start=0, urgent=False):
        self.handle = handle
        self.start = start
        self.reads = list(cells) if send else []
        self.desc_read = send
        self.outstanding = 0
        self.urgent = urgent

    def done_reading(self):
        return not self.reads and not self.desc_read and self.outstanding == 0


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model()
        self.cycle = 0

        # traffic knobs
        self.make_frames = True
        self.p_pop = 0.9
        self.p_wr = 0.9
        self.p_commit = 0.5
        self.p_abort = 0.15
        self.p_rd = 0.8
        self.p_dec = 0.7
        self.p_desc = 0.6
        self.p_drop_at_commit = 0.15
        self.p_send = 0.7
        self.p_reread = 0.2
        self.p_urgent = 0.2
        self.p_merge = 0.5
        self.commit_burst = 0
        self.max_ncell = 48

        # ingress state
        self.building = None
        self.writes = deque()
        self.frames_done = deque()
        self.desc_pending = deque()
        self.aborts = deque()
        self.commits = deque()

        # egress state
        self.jobs = []
        self.decs = deque()
        self.rd_expect = deque()
        self.desc_expect = deque()
        self.tag = 0
        self.desc_tag = 0

        # interface state carried to the next cycle
        self.wr_cur = None
        self.abort_cur = None
        self.dec_cur = None
        self.rd_cur = None
        self.desc_cur = None

        # observations
        self.stats = {
            "frames": 0,
            "aborts": 0,
            "commits": 0,
            "drops_at_commit": 0,
            "decs": 0,
            "dec_refs": 0,
            "merged_decs": 0,
            "cell_reads": 0,
            "desc_reads": 0,
            "wr_wait": 0,
            "rd_wait": 0,
            "dec_wait": 0,
            "abort_wait": 0,
            "same_bank": 0,
            "urgent_decs": 0,
        }
        self.errors = []

    # signal access

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def put(self, name, value):
        getattr(self.dut, name).value = value

    def idle_inputs(self):
        for name in (
            "ing_free_pop",
            "ing_cell_wr_valid",
            "ing_desc_wr_valid",
            "ing_abort_valid",
            "sta_ref_valid",
            "egr_ref_dec_valid",
            "egr_rd_req_valid",
            "egr_desc_rd_valid",
        ):
            self.put(name, 0)
        for name in (
            "ing_cell_wr_cell",
            "ing_cell_wr_data",
            "ing_cell_wr_next",
            "ing_desc_wr_handle",
            "ing_desc_wr_data",
            "ing_abort_handle",
            "ing_abort_ncell",
            "sta_ref_handle",
            "sta_ref_count",
            "egr_ref_dec_handle",
            "egr_ref_dec_count",
            "egr_rd_req_cell",
            "egr_rd_req_tag",
            "egr_desc_rd_handle",
            "egr_desc_rd_tag",
        ):
            self.put(name, 0)

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error("cycle %d: %s", self.cycle, message)

    # traffic

    def new_frame(self):
        roll = self.rng.random()
        if roll < 0.45:
            ncell = self.rng.randint(1, 3)
        elif roll < 0.9:
            ncell = self.rng.randint(2, self.max_ncell)
        else:
            ncell = self.rng.choice([1, self.max_ncell])
        frame = Frame(ncell, self.rng.random() < self.p_abort)
        if frame.ncell == 1 and self.rng.random() < 0.3:
            frame.length = self.rng.choice([0, 1, CELL_BYTES])
        else:
            frame.length = self.rng.randint((ncell - 1) * CELL_BYTES + 1, ncell * CELL_BYTES)
        return frame

    def frame_written(self, frame):
        if frame.abort:
            self.aborts.append((frame.handle, frame.ncell, frame))
        else:
            self.desc_pending.append(frame)

    def queue_writes(self, frame):
        frame.handle = frame.cells[0]
        self.model.chain[frame.handle] = list(frame.cells)
        writes = []
        for index, cell in enumerate(frame.cells):
            last = index == frame.ncell - 1
            link = self.rng.randrange(NUM_CELL) if last else frame.cells[index + 1]
            data = self.rng.getrandbits(CELL_BITS)
            writes.append((cell, data, link))
        # an aborted frame needs only the links before its last cell
        if frame.abort and self.rng.random() < 0.5:
            writes.pop()
        frame.writes_left = len(writes)
        if not writes:
            self.frame_written(frame)
        for write in writes:
            self.writes.append((write, frame))

    def step_ingress(self, free_valid, free_cell, wr_ready, abort_ready):
        # free list pops
        pop = 0
        if self.building is None and self.make_frames:
            self.building = self.new_frame()
        if self.building is not None and free_valid and self.rng.random() < self.p_pop:
            pop = 1
            self.model.pop(free_cell)
            self.building.cells.append(free_cell)
            if self.building.complete():
                self.queue_writes(self.building)
                self.stats["frames"] += 1
                self.building = None
        self.put("ing_free_pop", pop)

        # cell writes; ready comes from a flop, so a request shown with
        # ready high is taken at the next rising edge
        if self.wr_cur is None and self.writes and self.rng.random() < self.p_wr:
            self.wr_cur = self.writes.popleft()
        if self.wr_cur is not None:
            (cell, data, link), frame = self.wr_cur
            self.put("ing_cell_wr_valid", 1)
            self.put("ing_cell_wr_cell", cell)
            self.put("ing_cell_wr_data", data)
            self.put("ing_cell_wr_next", link)
            if wr_ready:
                self.model.write(cell, data, link)
                frame.writes_left -= 1
                if frame.writes_left == 0:
                    self.frame_written(frame)
                self.wr_cur = None
            else:
                self.stats["wr_wait"] += 1
        else:
            self.put("ing_cell_wr_valid", 0)

        # descriptors, one a cycle, never refused
        if self.desc_pending and self.rng.random() < 0.7:
            frame = self.desc_pending.popleft()
            desc = (self.rng.getrandbits(DESC_W) >> LEN_W << LEN_W) | frame.length
            self.model.desc[frame.handle] = desc
            self.put("ing_desc_wr_valid", 1)
            self.put("ing_desc_wr_handle", frame.handle)
            self.put("ing_desc_wr_data", desc)
            # the commit follows the descriptor by at least one cycle
            frame.commit_cycle = self.cycle + 1
            self.commits.append(frame)
        else:
            self.put("ing_desc_wr_valid", 0)

        # aborts
        if self.abort_cur is None:
            if self.aborts and self.rng.random() < 0.8:
                self.abort_cur = self.aborts.popleft()
            elif self.rng.random() < 0.002:
                # an abort of no cells returns nothing
                self.abort_cur = (self.rng.randrange(NUM_CELL), 0, None)
        if self.abort_cur is not None:
            handle, ncell, frame = self.abort_cur
            self.put("ing_abort_valid", 1)
            self.put("ing_abort_handle", handle)
            self.put("ing_abort_ncell", ncell)
            if abort_ready:
                if frame is not None:
                    self.model.release(handle)
                    self.stats["aborts"] += 1
                self.abort_cur = None
            else:
                self.stats["abort_wait"] += 1
        else:
            self.put("ing_abort_valid", 0)

    def pick_count(self):
        if self.rng.random() < self.p_drop_at_commit:
            return 0
        roll = self.rng.random()
        if roll < 0.5:
            return 1
        if roll < 0.85:
            return self.rng.randint(2, 4)
        return self.rng.randint(5, NUM_PORT)

    def step_commit(self):
        fire = self.commit_burst > 0 or self.rng.random() < self.p_commit
        if self.commit_burst > 0:
            self.commit_burst -= 1
        if fire and self.commits and self.commits[0].commit_cycle <= self.cycle:
            frame = self.commits.popleft()
            count = self.pick_count()
            self.put("sta_ref_valid", 1)
            self.put("sta_ref_handle", frame.handle)
            self.put("sta_ref_count", count)
            self.model.set_ref(frame.handle, count)
            self.stats["commits"] += 1
            if count == 0:
                self.stats["drops_at_commit"] += 1
            for _ in range(count):
                send = self.rng.random() < self.p_send
                # release to egress takes a few cycles
                job = Job(frame.handle, self.model.chain[frame.handle], send, self.cycle + RELEASE_DELAY)
                if send and self.rng.random() < self.p_reread:
                    cells = self.model.chain[frame.handle]
                    job.reads += self.rng.choices(cells, k=self.rng.randint(1, 4))
                    self.rng.shuffle(job.reads)
                if not send and self.rng.random() < self.p_urgent:
                    # decrement in the cycle of the commit or right after it
                    job.urgent = True
                    self.decs.appendleft(job)
                    self.stats["urgent_decs"] += 1
                else:
                    self.jobs.append(job)
        else:
            self.put("sta_ref_valid", 0)

    def step_egress(self, rd_ready, desc_ready, dec_ready):
        # cell reads
        if self.rd_cur is None and self.rng.random() < self.p_rd:
            readers = [job for job in self.jobs[:8] if job.reads and job.start <= self.cycle]
            if readers:
                job = self.rng.choice(readers)
                cell = job.reads.pop(0)
                job.outstanding += 1
                self.rd_cur = (self.tag, cell, job)
                self.tag = (self.tag + 1) & TAG_MASK
        if self.rd_cur is not None:
            tag, cell, job = self.rd_cur
            self.put("egr_rd_req_valid", 1)
            self.put("egr_rd_req_cell", cell)
            self.put("egr_rd_req_tag", tag)
            if rd_ready:
                self.rd_expect.append((tag, cell, job))
                self.stats["cell_reads"] += 1
                self.rd_cur = None
            else:
                self.stats["rd_wait"] += 1
        else:
            self.put("egr_rd_req_valid", 0)

        # descriptor reads
        if self.desc_cur is None and self.rng.random() < self.p_desc:
            readers = [job for job in self.jobs[:8] if job.desc_read and job.start <= self.cycle]
            if readers:
                job = self.rng.choice(readers)
                job.desc_read = False
                job.outstanding += 1
                self.desc_cur = (self.desc_tag, job.handle, job)
                self.desc_tag = (self.desc_tag + 1) & TAG_MASK
        if self.desc_cur is not None:
            tag, handle, job = self.desc_cur
            self.put("egr_desc_rd_valid", 1)
            self.put("egr_desc_rd_handle", handle)
            self.put("egr_desc_rd_tag", tag)
            if desc_ready:
                self.desc_expect.append((tag, handle, job))
                self.stats["desc_reads"] += 1
                self.desc_cur = None
        else:
            self.put("egr_desc_rd_valid", 0)

        # jobs that have everything go on to their decrement
        finished = [job for job in self.jobs if job.done_reading()]
        for job in finished:
            self.jobs.remove(job)
            self.decs.append(job)

        # decrements, several destinations of one handle at a time
        if self.dec_cur is None and self.decs:
            if self.decs[0].urgent or self.rng.random() < self.p_dec:
                first = self.decs.popleft()
                count = 1
                if self.rng.random() < self.p_merge:
                    limit = self.rng.randint(1, NUM_PORT)
                    for job in [job for job in self.decs if job.handle == first.handle]:
                        if count == limit:
                            break
                        self.decs.remove(job)
                        count += 1
                self.dec_cur = (first.handle, count)
        if self.dec_cur is not None:
            handle, count = self.dec_cur
            self.put("egr_ref_dec_valid", 1)
            self.put("egr_ref_dec_handle", handle)
            self.put("egr_ref_dec_count", count)
            if dec_ready:
                self.model.dec_ref(handle, count)
                self.stats["decs"] += 1
                self.stats["dec_refs"] += count
                self.stats["merged_decs"] += int(count > 1)
                self.dec_cur = None
            else:
                self.stats["dec_wait"] += 1
        else:
            self.put("egr_ref_dec_valid", 0)

    def check_responses(self):
        if self.get("buf_rd_rsp_valid"):
            if not self.rd_expect:
                self.fail("cell read response without a request")
                return
            tag, cell, job = self.rd_expect.popleft()
            got_tag = self.get("buf_rd_rsp_tag")
            data = self.get("buf_rd_rsp_data")
            link = self.get("buf_rd_rsp_next")
            want_data, want_link = self.model.cell[cell]
            if got_tag != tag:
                self.fail(f"cell read tag {got_tag}, expected {tag}")
            if data != want_data:
                self.fail(f"cell {cell} data {data:#x}, expected {want_data:#x}")
            if link != want_link:
                self.fail(f"cell {cell} link {link}, expected {want_link}")
            job.outstanding -= 1
        if self.get("buf_desc_rsp_valid"):
            if not self.desc_expect:
                self.fail("descriptor response without a request")
                return
            tag, handle, job = self.desc_expect.popleft()
            got_tag = self.get("buf_desc_rsp_tag")
            desc = self.get("buf_desc_rsp_data")
            if got_tag != tag:
                self.fail(f"descriptor tag {got_tag}, expected {tag}")
            if desc != self.model.desc[handle]:
                self.fail(f"descriptor of {handle} is {desc:#x}, expected {self.model.desc[handle]:#x}")
            job.outstanding -= 1

    def step(self):
        """One cycle, at the falling edge: every ready and valid seen here
        holds at the next rising edge, where the transfers happen."""
        self.check_responses()
        free_valid = self.get("buf_free_valid")
        free_cell = self.get("buf_free_cell") if free_valid else 0
        self.step_ingress(free_valid, free_cell, self.get("ing_cell_wr_ready"), self.get("ing_abort_ready"))
        self.step_commit()
        self.step_egress(self.get("egr_rd_req_ready"), self.get("egr_desc_rd_ready"), self.get("egr_ref_dec_ready"))
        # coverage only: a write and a read met in one bank
        self.stats["same_bank"] += int(self.dut.u_cells.conflict_s1.value)
        if self.get("buf_free_count") > NUM_CELL:
            self.fail("free count above the number of cells")
        self.cycle += 1

    def busy(self):
        return bool(
            self.building
            or self.writes
            or self.wr_cur
            or self.desc_pending
            or self.aborts
            or self.abort_cur
            or self.commits
            or self.jobs
            or self.decs
            or self.dec_cur
            or self.rd_cur
            or self.desc_cur
            or self.rd_expect
            or self.desc_expect
        )


async def run_cycles(env, count):
    for _ in range(count):
        await FallingEdge(env.dut.clk)
        env.step()


async def settle(env, limit=200000):
    """Finish every frame in flight, then let the free walk run dry."""
    env.make_frames = False
    cycles = 0
    while env.busy():
        await FallingEdge(env.dut.clk)
        env.step()
        cycles += 1
        assert cycles < limit, "traffic did not drain"
    # longest chain plus the queue and list latencies
    await run_cycles(env, 2 * NCELL_MAX + 64)
    # the walk may still run if many frames were freed at once
    last = -1
    while env.get("buf_free_count") != last:
        last = env.get("buf_free_count")
        await run_cycles(env, 64)
    env.make_frames = True


def check_count(env):
    count = env.get("buf_free_count")
    want = len(env.model.free)
    if count != want:
        env.fail(f"free count {count}, expected {want}")
    return count


async def start(dut, seed_offset=0):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    return await reset(dut, seed_offset)


async def reset(dut, seed_offset):
    """Reset the buffer, wait for init done, and start a fresh model."""
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + seed_offset
    env = Env(dut, seed)
    env.idle_inputs()
    dut.rst_n.value = 0
    await Timer(35, unit="ns")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        cycles += 1
        if env.get("buf_init_done"):
            break
        assert env.get("buf_free_valid") == 0, "free list offered before init done"
        assert env.get("buf_rd_rsp_valid") == 0, "cell read response without a request"
        assert env.get("buf_desc_rsp_valid") == 0, "descriptor response without a request"
        assert cycles <= INIT_EDGES, "initialization sweep too long"
    dut._log.info("init done after %d cycles", cycles)
    assert cycles == INIT_EDGES, f"init done after {cycles} cycles, expected {INIT_EDGES}"
    assert env.get("buf_free_count") == NUM_CELL, "not every cell listed at init done"
    return env


def finish(env):
    env.dut._log.info("stats: %s", env.stats)
    assert not env.errors, f"{len(env.errors)} mismatches, first: {env.errors[0]}"


async def write_queued(env):
    """Every queued cell write in order, each held until the buffer takes it."""
    while env.writes:
        await FallingEdge(env.dut.clk)
        (cell, data, link), _ = env.writes[0]
        env.put("ing_cell_wr_valid", 1)
        env.put("ing_cell_wr_cell", cell)
        env.put("ing_cell_wr_data", data)
        env.put("ing_cell_wr_next", link)
        if env.get("ing_cell_wr_ready"):
            env.writes.popleft()
            env.model.write(cell, data, link)
    await FallingEdge(env.dut.clk)
    env.put("ing_cell_wr_valid", 0)


async def drain_free_list(env):
    """Pop every cell back to back: one a cycle, each exactly once."""
    seen = set()
    for _ in range(NUM_CELL):
        await FallingEdge(env.dut.clk)
        assert env.get("buf_free_valid") == 1, f"free list empty after {len(seen)} pops"
        cell = env.get("buf_free_cell")
        assert cell not in seen, f"cell {cell} handed out twice"
        seen.add(cell)
        env.model.pop(cell)
        env.put("ing_free_pop", 1)
    await FallingEdge(env.dut.clk)
    env.put("ing_free_pop", 0)
    assert seen == set(range(NUM_CELL))
    await RisingEdge(env.dut.clk)
    await FallingEdge(env.dut.clk)
    assert env.get("buf_free_valid") == 0, "free list not empty after every cell was taken"
    assert env.get("buf_free_count") == 0, "free count not zero after every cell was taken"
    return seen


@cocotb.test()
async def test_init_and_full_cycle(dut):
    """Every cell is listed after reset, can be taken at one a cycle, and
    comes back through aborts of long chains at one a cycle."""
    env = await start(dut)
    assert env.get("buf_free_count") == NUM_CELL
    env.make_frames = False
    await run_cycles(env, 4)

    cells = list(await drain_free_list(env))
    env.rng.shuffle(cells)

    # chains of up to 63 cells, every link written
    chains = []
    while cells:
        size = min(len(cells), env.rng.randint(1, NCELL_MAX))
        chains.append(cells[:size])
        cells = cells[size:]
    env.writes = deque()
    for chain in chains:
        env.model.chain[chain[0]] = chain
        for index, cell in enumerate(chain):
            link = chain[index + 1] if index + 1 < len(chain) else 0
            env.writes.append(((cell, env.rng.getrandbits(CELL_BITS), link), None))

    # write every cell, then abort all chains
    await write_queued(env)

    pending = deque(chains)
    cycles = 0
    while pending:
        await FallingEdge(dut.clk)
        cycles += 1
        chain = pending[0]
        env.put("ing_abort_valid", 1)
        env.put("ing_abort_handle", chain[0])
        env.put("ing_abort_ncell", len(chain))
        if env.get("ing_abort_ready"):
            pending.popleft()
            env.model.release(chain[0])
    await FallingEdge(dut.clk)
    env.put("ing_abort_valid", 0)
    last_abort = cycles
    while env.get("buf_free_count") < NUM_CELL:
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < 3 * NUM_CELL, "cells did not come back"
    dut._log.info("%d chains (%d cells) returned after %d cycles, last abort at %d",
                  len(chains), NUM_CELL, cycles, last_abort)
    # the walk returns one cell a cycle, so the whole buffer takes little
    # more than NUM_CELL cycles
    assert cycles <= NUM_CELL + 64, f"walk took {cycles} cycles for {NUM_CELL} cells"
    check_count(env)
    await drain_free_list(env)
    finish(env)


@cocotb.test()
async def test_reference_forwarding(dut):
    """Decrements right behind the commit write and behind each other see
    the newest count, whatever their size; cells return exactly when the
    count reaches zero."""
    env = await start(dut, 101)
    env.make_frames = False

    async def take(ncell):
        cells = []
        while len(cells) < ncell:
            await FallingEdge(dut.clk)
            env.put("ing_free_pop", 0)
            if env.get("buf_free_valid"):
                cell = env.get("buf_free_cell")
                env.model.pop(cell)
                cells.append(cell)
                env.put("ing_free_pop", 1)
        await FallingEdge(dut.clk)
        env.put("ing_free_pop", 0)
        for index, cell in enumerate(cells[:-1]):
            await write_cell(cell, cells[index + 1])
        await write_cell(cells[-1], 0)
        env.model.chain[cells[0]] = cells
        return cells

    async def write_cell(cell, link):
        data = env.rng.getrandbits(CELL_BITS)
        env.put("ing_cell_wr_valid", 1)
        env.put("ing_cell_wr_cell", cell)
        env.put("ing_cell_wr_data", data)
        env.put("ing_cell_wr_next", link)
        while True:
            ready = env.get("ing_cell_wr_ready")
            await FallingEdge(dut.clk)
            if ready:
                break
        env.put("ing_cell_wr_valid", 0)
        env.model.write(cell, data, link)

    async def quiet(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            env.put("sta_ref_valid", 0)
            env.put("egr_ref_dec_valid", 0)
            env.put("ing_desc_wr_valid", 0)

    cases = [
        # count, decrements as (cycles after the commit, 0 = same cycle; amount)
        (1, [(0, 1)]),
        (1, [(1, 1)]),
        (2, [(0, 1), (1, 1)]),
        (3, [(1, 1), (2, 1), (3, 1)]),
        (3, [(2, 1), (3, 1), (4, 1)]),
        (4, [(0, 1), (1, 1), (2, 1), (3, 1)]),
        (2, [(5, 1), (6, 1)]),
        (5, [(1, 1), (3, 1), (5, 1), (7, 1), (9, 1)]),
        (NUM_PORT, [(k, 1) for k in range(NUM_PORT)]),
        (0, []),
        (5, [(0, 5)]),
        (NUM_PORT, [(1, NUM_PORT)]),
        (7, [(0, 3), (1, 4)]),
        (NUM_PORT, [(0, 7), (1, 6), (2, 7)]),
        (6, [(2, 2), (3, 1), (4, 3)]),
        (9, [(1, 1), (2, 8)]),
        (NUM_PORT, [(3, 16), (5, 4)]),
    ]
    for count, decrements in cases:
        ncell = env.rng.randint(1, 6)
        cells = await take(ncell)
        handle = cells[0]
        length = env.rng.randint((ncell - 1) * CELL_BYTES + 1, ncell * CELL_BYTES)
        await FallingEdge(dut.clk)
        before = env.get("buf_free_count")

        # descriptor and commit in one cycle: the count of cells is forwarded too
        env.put("ing_desc_wr_valid", 1)
        env.put("ing_desc_wr_handle", handle)
        env.put("ing_desc_wr_data", length)
        env.put("sta_ref_valid", 1)
        env.put("sta_ref_handle", handle)
        env.put("sta_ref_count", count)
        env.model.desc[handle] = length
        env.model.set_ref(handle, count)
        schedule = deque(decrements)
        cycle = 0
        while schedule:
            if schedule[0][0] <= cycle:
                env.put("egr_ref_dec_valid", 1)
                env.put("egr_ref_dec_handle", handle)
                env.put("egr_ref_dec_count", schedule[0][1])
                ready = env.get("egr_ref_dec_ready")
            else:
                env.put("egr_ref_dec_valid", 0)
                ready = 0
            await FallingEdge(dut.clk)
            env.put("sta_ref_valid", 0)
            env.put("ing_desc_wr_valid", 0)
            if ready:
                _, amount = schedule.popleft()
                env.model.dec_ref(handle, amount)
            cycle += 1
            # until the last decrement, none of the cells may come back
            if schedule and env.get("buf_free_count") != before:
                env.fail(f"count {count}: cells returned with {sum(a for _, a in schedule)} references left")
        env.put("egr_ref_dec_valid", 0)
        await quiet(40)
        after = env.get("buf_free_count")
        if after != before + ncell:
            env.fail(f"count {count}: free count {after}, expected {before + ncell}")
        check_count(env)

    # a count that stays above zero keeps the cells
    cells = await take(3)
    env.put("ing_desc_wr_valid", 1)
    env.put("ing_desc_wr_handle", cells[0])
    env.put("ing_desc_wr_data", 3 * CELL_BYTES)
    env.put("sta_ref_valid", 1)
    env.put("sta_ref_handle", cells[0])
    env.put("sta_ref_count", 6)
    env.model.desc[cells[0]] = 3 * CELL_BYTES
    env.model.set_ref(cells[0], 6)
    await FallingEdge(dut.clk)
    env.put("sta_ref_valid", 0)
    env.put("ing_desc_wr_valid", 0)
    env.put("egr_ref_dec_valid", 1)
    env.put("egr_ref_dec_handle", cells[0])
    env.put("egr_ref_dec_count", 5)
    while not env.get("egr_ref_dec_ready"):
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    env.put("egr_ref_dec_valid", 0)
    env.model.dec_ref(cells[0], 5)
    await quiet(40)
    check_count(env)
    assert cells[0] in env.model.refs
    finish(env)


@cocotb.test()
async def test_bank_conflicts(dut):
    """Writes and reads aimed at one bank share it fairly and stay correct."""
    env = await start(dut, 202)
    env.make_frames = False

    # the free list starts in cell order, so cells of bank 0 are every 16th
    taken = list(await drain_free_list(env))
    bank0 = [cell for cell in taken if cell % BANKS == 0]
    others = [cell for cell in taken if cell % BANKS != 0]

    # fill bank 0 with known data
    contents = {}
    for cell in bank0:
        contents[cell] = (env.rng.getrandbits(CELL_BITS), env.rng.randrange(NUM_CELL))
    writes = deque(bank0)
    reads = deque()
    expect = deque()
    tag = 0
    wr_cur = None
    rd_cur = None
    wr_done = 0
    rd_done = 0
    both_waiting = 0
    wr_run = rd_run = 0
    longest_wait = 0
    cycles = 0

    # first pass writes only, second pass writes and reads the same bank
    for phase in range(2):
        if phase == 1:
            reads = deque(env.rng.choices(bank0, k=2 * len(bank0)))
            writes = deque(bank0)
            for cell in bank0:
                contents[cell] = (env.rng.getrandbits(CELL_BITS), env.rng.randrange(NUM_CELL))
        while writes or reads or wr_cur or rd_cur or expect:
            await FallingEdge(dut.clk)
            cycles += 1
            if env.get("buf_rd_rsp_valid"):
                want_tag, cell, choices = expect.popleft()
                data = env.get("buf_rd_rsp_data")
                link = env.get("buf_rd_rsp_next")
                # the link is written ahead of the data, so each may be old or new
                data_ok = data in [choice[0] for choice in choices]
                link_ok = link in [choice[1] for choice in choices]
                if env.get("buf_rd_rsp_tag") != want_tag or not (data_ok and link_ok):
                    env.fail(f"bank 0 cell {cell}: read {data:#x}/{link} not among the written values "
                             f"{[(hex(d), l) for d, l in choices]}, tag {env.get('buf_rd_rsp_tag')}/{want_tag}, cycle {cycles}")
                rd_done += 1
            wr_ready = env.get("ing_cell_wr_ready")
            rd_ready = env.get("egr_rd_req_ready")
            if wr_cur is None and writes:
                wr_cur = writes.popleft()
            if rd_cur is None and reads:
                rd_cur = reads.popleft()
                # a read of a cell whose write is still in flight may see either value
                choices = [contents[rd_cur]]
                if phase == 1:
                    choices.append(old[rd_cur])
                expect.append((tag, rd_cur, choices))
                rd_tag = tag
                tag = (tag + 1) & TAG_MASK
            if wr_cur is not None and rd_cur is not None and not wr_ready and not rd_ready:
                both_waiting += 1
            wr_run = wr_run + 1 if wr_cur is not None and not wr_ready else 0
            rd_run = rd_run + 1 if rd_cur is not None and not rd_ready else 0
            longest_wait = max(longest_wait, wr_run, rd_run)
            if wr_cur is not None:
                data, link = contents[wr_cur]
                env.put("ing_cell_wr_valid", 1)
                env.put("ing_cell_wr_cell", wr_cur)
                env.put("ing_cell_wr_data", data)
                env.put("ing_cell_wr_next", link)
                if wr_ready:
                    wr_done += 1
                    wr_cur = None
            else:
                env.put("ing_cell_wr_valid", 0)
            if rd_cur is not None:
                env.put("egr_rd_req_valid", 1)
                env.put("egr_rd_req_cell", rd_cur)
                env.put("egr_rd_req_tag", rd_tag)
                if rd_ready:
                    rd_cur = None
            else:
                env.put("egr_rd_req_valid", 0)
            assert cycles < 20000, "bank traffic stalled"
        old = dict(contents)
        if phase == 1:
            dut._log.info("bank 0: %d writes and %d reads in %d cycles", wr_done, rd_done, cycles)

    env.put("ing_cell_wr_valid", 0)
    env.put("egr_rd_req_valid", 0)
    assert both_waiting == 0, "a write and a read waited in the same cycle"
    # the loser of a conflict goes next, so neither side waits twice in a row
    assert longest_wait <= 1, f"a request waited {longest_wait} cycles in a row"

    # one bank serves one access a cycle, so both streams together take
    # about as many cycles as they have accesses
    total = len(bank0) + 3 * len(bank0)
    assert cycles <= total + 64, f"{cycles} cycles for {total} accesses to one bank"

    # every cell goes back as a chain of one
    env.model.chain.update({cell: [cell] for cell in taken})
    for cell in others:
        env.model.release(cell)
    for cell in bank0:
        env.model.release(cell)
    for cell in taken:
        env.put("ing_abort_valid", 1)
        env.put("ing_abort_handle", cell)
        env.put("ing_abort_ncell", 1)
        while True:
            ready = env.get("ing_abort_ready")
            await FallingEdge(dut.clk)
            if ready:
                break
    env.put("ing_abort_valid", 0)
    await run_cycles(env, 200)
    check_count(env)
    assert env.get("buf_free_count") == NUM_CELL
    finish(env)


@cocotb.test()
async def test_random_traffic(dut):
    """Frames of random size are stored, aborted, committed to up to 20
    destinations with drops, read back and released; every cell comes back."""
    env = await start(dut, 303)
    rounds = int(os.environ.get("BUF_ROUNDS", "8"))
    cycles = int(os.environ.get("BUF_ROUND_CYCLES", "6000"))
    for index in range(rounds):
        # vary the load from round to round
        env.p_pop = env.rng.choice([0.5, 0.9, 1.0])
        env.p_wr = env.rng.choice([0.6, 1.0])
        env.p_rd = env.rng.choice([0.6, 1.0])
        env.p_dec = env.rng.choice([0.3, 0.9])
        env.p_commit = env.rng.choice([0.3, 0.9])
        env.max_ncell = env.rng.choice([6, 48, NCELL_MAX])
        for chunk in range(cycles // 500):
            if env.rng.random() < 0.3:
                # commits in every cycle, alongside the decrements
                env.commit_burst = 40
            await run_cycles(env, 500)
        await settle(env)
        count = check_count(env)
        dut._log.info("round %d: %d free after settling, stats %s", index, count, env.stats)
        assert count == NUM_CELL, f"round {index}: {NUM_CELL - count} cells did not come back"
        assert not env.model.refs, "reference counts left over"
    assert env.stats["commits"] > 0 and env.stats["aborts"] > 0
    assert env.stats["same_bank"] > 0, "no bank conflict was exercised"
    # commits and decrements share no cycle any more, so a decrement waits
    # only when the queue of commit drops is nearly full
    assert env.stats["dec_wait"] == 0, f"decrements waited {env.stats['dec_wait']} cycles"
    assert env.stats["merged_decs"] > 0, "no decrement carried more than one reference"
    await drain_free_list(env)
    finish(env)


@cocotb.test()
async def test_abort_backpressure(dut):
    """Frees from commits in every cycle hold the aborts back without
    losing any of them."""
    env = await start(dut, 404)
    env.make_frames = False

    # frames of one to three cells, links and descriptors written
    frames = []
    for _ in range(96):
        frame = Frame(env.rng.randint(1, 3), False)
        frame.length = env.rng.randint((frame.ncell - 1) * CELL_BYTES + 1, frame.ncell * CELL_BYTES)
        frames.append(frame)
    for frame in frames:
        while not frame.complete():
            await FallingEdge(dut.clk)
            env.put("ing_free_pop", 0)
            if env.get("buf_free_valid"):
                cell = env.get("buf_free_cell")
                env.model.pop(cell)
                frame.cells.append(cell)
                env.put("ing_free_pop", 1)
    await FallingEdge(dut.clk)
    env.put("ing_free_pop", 0)
    for frame in frames:
        env.queue_writes(frame)
    await write_queued(env)
    committed = frames[:64]
    aborted = frames[64:]
    for frame in committed:
        env.put("ing_desc_wr_valid", 1)
        env.put("ing_desc_wr_handle", frame.handle)
        env.put("ing_desc_wr_data", frame.length)
        env.model.desc[frame.handle] = frame.length
        await FallingEdge(dut.clk)
    env.put("ing_desc_wr_valid", 0)
    await run_cycles(env, 8)
    before = env.get("buf_free_count")

    # a commit that frees at once in every cycle, aborts offered throughout
    commits = deque(committed)
    aborts = deque(aborted)
    waits = 0
    while commits or aborts:
        await FallingEdge(dut.clk)
        if commits:
            frame = commits.popleft()
            env.put("sta_ref_valid", 1)
            env.put("sta_ref_handle", frame.handle)
            env.put("sta_ref_count", 0)
            env.model.set_ref(frame.handle, 0)
        else:
            env.put("sta_ref_valid", 0)
        if aborts:
            frame = aborts[0]
            env.put("ing_abort_valid", 1)
            env.put("ing_abort_handle", frame.handle)
            env.put("ing_abort_ncell", frame.ncell)
            if env.get("ing_abort_ready"):
                aborts.popleft()
                env.model.release(frame.handle)
            else:
                waits += 1
        else:
            env.put("ing_abort_valid", 0)
    await FallingEdge(dut.clk)
    env.put("sta_ref_valid", 0)
    env.put("ing_abort_valid", 0)
    await run_cycles(env, 400)
    returned = env.get("buf_free_count") - before
    total = sum(frame.ncell for frame in frames)
    dut._log.info("aborts waited %d cycles, %d of %d cells returned", waits, returned, total)
    assert waits > 0, "aborts were never held back"
    assert returned == total, f"{returned} of {total} cells returned"
    check_count(env)
    assert env.get("buf_free_count") == NUM_CELL
    finish(env)


@cocotb.test()
async def test_read_latency(dut):
    """Read responses come back a fixed number of clock edges after the
    request is accepted."""
    env = await start(dut, 505)
    env.make_frames = False
    await FallingEdge(dut.clk)
    cell = env.get("buf_free_cell")
    env.model.pop(cell)
    env.put("ing_free_pop", 1)
    await FallingEdge(dut.clk)
    env.put("ing_free_pop", 0)
    data = env.rng.getrandbits(CELL_BITS)
    env.put("ing_cell_wr_valid", 1)
    env.put("ing_cell_wr_cell", cell)
    env.put("ing_cell_wr_data", data)
    env.put("ing_cell_wr_next", 77)
    env.put("ing_desc_wr_valid", 1)
    env.put("ing_desc_wr_handle", cell)
    env.put("ing_desc_wr_data", 40)
    assert env.get("ing_cell_wr_ready")
    await FallingEdge(dut.clk)
    env.put("ing_cell_wr_valid", 0)
    env.put("ing_desc_wr_valid", 0)
    await run_cycles(env, 8)

    for name, handle_port, delay in (("egr_rd_req", "egr_rd_req_cell", CELL_READ_EDGES),
                                     ("egr_desc_rd", "egr_desc_rd_handle", DESC_READ_EDGES)):
        response = "buf_rd_rsp" if name == "egr_rd_req" else "buf_desc_rsp"
        env.put(f"{name}_valid", 1)
        env.put(handle_port, cell)
        env.put(f"{name}_tag", 9)
        assert env.get(f"{name}_ready")
        edges = 0
        await FallingEdge(dut.clk)
        env.put(f"{name}_valid", 0)
        while not env.get(f"{response}_valid"):
            await FallingEdge(dut.clk)
            edges += 1
            assert edges < 20, f"no response to {name}"
        assert env.get(f"{response}_tag") == 9
        dut._log.info("%s: response %d edges after the accepting edge", name, edges)
        assert edges == delay, f"{name}: response after {edges} edges, expected {delay}"
    assert env.get("buf_desc_rsp_data") == 40
    await run_cycles(env, 1)
    finish(env)


@cocotb.test()
async def test_reset_during_free_walk(dut):
    """A reset while a long chain is being returned to the free list starts
    the buffer afresh: init takes as long as after power-up, every cell is
    listed exactly once, and traffic is served as before."""
    env = await start(dut, 606)
    env.make_frames = False
    await run_cycles(env, 4)

    # one chain of the longest frame, every link written
    chain = []
    for _ in range(NCELL_MAX):
        await FallingEdge(dut.clk)
        cell = env.get("buf_free_cell")
        env.model.pop(cell)
        chain.append(cell)
        env.put("ing_free_pop", 1)
    await FallingEdge(dut.clk)
    env.put("ing_free_pop", 0)
    for index, cell in enumerate(chain):
        link = chain[index + 1] if index + 1 < len(chain) else 0
        env.put("ing_cell_wr_valid", 1)
        env.put("ing_cell_wr_cell", cell)
        env.put("ing_cell_wr_data", env.rng.getrandbits(CELL_BITS))
        env.put("ing_cell_wr_next", link)
        assert env.get("ing_cell_wr_ready"), "cell write refused without reads"
        await FallingEdge(dut.clk)
    env.put("ing_cell_wr_valid", 0)
    await run_cycles(env, 4)

    # abort it, and reset once part of the chain is back
    before = env.get("buf_free_count")
    env.put("ing_abort_valid", 1)
    env.put("ing_abort_handle", chain[0])
    env.put("ing_abort_ncell", len(chain))
    assert env.get("ing_abort_ready")
    await FallingEdge(dut.clk)
    env.put("ing_abort_valid", 0)
    cycles = 0
    while env.get("buf_free_count") < before + len(chain) // 3:
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < 4 * NCELL_MAX, "aborted chain did not come back"
    back = env.get("buf_free_count") - before
    assert back < len(chain), "the walk ended before the reset"
    dut._log.info("reset with %d of %d cells of the chain back", back, len(chain))

    env = await reset(dut, 607)
    env.max_ncell = NCELL_MAX
    await run_cycles(env, 3000)
    await settle(env)
    count = check_count(env)
    assert count == NUM_CELL, f"{NUM_CELL - count} cells did not come back after the reset"
    assert env.stats["frames"] > 0 and env.stats["commits"] > 0
    await drain_free_list(env)
    finish(env)


# clock edges from the edge that takes the last decrement to the falling
# edge at which its free request is seen, at most
DEC_FREE_EDGES = 4


async def build_frames(env, sizes):
    """Take cells for frames of the given sizes, write their links and
    descriptors, and return (handle, ncell) pairs."""
    dut = env.dut
    frames = []
    for size in sizes:
        cells = []
        while len(cells) < size:
            await FallingEdge(dut.clk)
            env.put("ing_free_pop", 0)
            if env.get("buf_free_valid"):
                cell = env.get("buf_free_cell")
                env.model.pop(cell)
                cells.append(cell)
                env.put("ing_free_pop", 1)
        frames.append(cells)
    await FallingEdge(dut.clk)
    env.put("ing_free_pop", 0)

    # the walk follows every link but the last cell's
    writes = deque()
    for cells in frames:
        env.model.chain[cells[0]] = cells
        for index, cell in enumerate(cells[:-1]):
            writes.append((cell, env.rng.getrandbits(CELL_BITS), cells[index + 1]))
    while writes:
        cell, data, link = writes[0]
        env.put("ing_cell_wr_valid", 1)
        env.put("ing_cell_wr_cell", cell)
        env.put("ing_cell_wr_data", data)
        env.put("ing_cell_wr_next", link)
        ready = env.get("ing_cell_wr_ready")
        await FallingEdge(dut.clk)
        if ready:
            writes.popleft()
            env.model.write(cell, data, link)
    env.put("ing_cell_wr_valid", 0)

    result = []
    for cells in frames:
        ncell = len(cells)
        length = env.rng.randint((ncell - 1) * CELL_BYTES + 1, ncell * CELL_BYTES)
        env.put("ing_desc_wr_valid", 1)
        env.put("ing_desc_wr_handle", cells[0])
        env.put("ing_desc_wr_data", length)
        env.model.desc[cells[0]] = length
        await FallingEdge(dut.clk)
        result.append((cells[0], ncell))
    env.put("ing_desc_wr_valid", 0)
    return result


class RefBench:
    """Drives commits and decrements cycle by cycle and checks every free
    request against its own count of references."""

    def __init__(self, env, free_edges=DEC_FREE_EDGES):
        self.env = env
        self.free_edges = free_edges
        self.ncell = {}
        self.refs = {}
        self.set_cycle = {}
        self.expect = {}
        self.cycle = 0
        self.dec_cur = None
        self.decs_taken = 0
        self.dec_waits = 0
        self.frees = 0

    def add(self, frames):
        for handle, ncell in frames:
            self.ncell[handle] = ncell

    def set(self, handle, count):
        """Present a commit in this cycle."""
        assert handle not in self.refs
        self.env.put("sta_ref_valid", 1)
        self.env.put("sta_ref_handle", handle)
        self.env.put("sta_ref_count", count)
        self.set_cycle[handle] = self.cycle
        if count == 0:
            # no deadline: drops queue behind the decrement frees
            self.expect[handle] = (self.cycle + 1, None)
        else:
            self.refs[handle] = count

    def offer(self, handle, count):
        assert self.dec_cur is None
        assert 0 < count <= self.refs[handle]
        self.dec_cur = (handle, count)

    def drive_dec(self):
        """Present the current decrement; returns whether it is taken at
        the next rising edge."""
        if self.dec_cur is None:
            self.env.put("egr_ref_dec_valid", 0)
            return False
        handle, count = self.dec_cur
        self.env.put("egr_ref_dec_valid", 1)
        self.env.put("egr_ref_dec_handle", handle)
        self.env.put("egr_ref_dec_count", count)
        if not self.env.get("egr_ref_dec_ready"):
            self.dec_waits += 1
            return False
        self.refs[handle] -= count
        if self.refs[handle] == 0:
            del self.refs[handle]
            self.expect[handle] = (self.cycle + 1, self.cycle + self.free_edges)
        self.decs_taken += 1
        self.dec_cur = None
        return True

    def monitor(self):
        """Free requests as seen at this falling edge."""
        dut = self.env.dut
        if int(dut.u_ref.req_valid.value):
            handle = int(dut.u_ref.req_handle.value)
            ncell = int(dut.u_ref.req_ncell.value)
            if handle not in self.expect:
                held = self.refs.get(handle)
                self.env.fail(f"free of handle {handle} not due ({held} references held)")
                return
            earliest, _ = self.expect.pop(handle)
            if self.cycle < earliest:
                self.env.fail(f"handle {handle} freed before its last reference was taken")
            if ncell != self.ncell[handle]:
                self.env.fail(f"handle {handle} freed with {ncell} cells, expected {self.ncell[handle]}")
            self.env.model.release(handle)
            self.frees += 1
        for handle, (_, deadline) in self.expect.items():
            if deadline is not None and self.cycle > deadline:
                self.env.fail(f"handle {handle} not freed {self.free_edges} edges after its last reference")
                self.expect[handle] = (0, None)

    async def tick(self):
        """End the cycle: wait for the next falling edge and look at it."""
        await FallingEdge(self.env.dut.clk)
        self.cycle += 1
        self.env.cycle = self.cycle
        self.env.put("sta_ref_valid", 0)
        self.monitor()

    async def drain(self, limit=4000):
        """Decrement everything still held, then wait for the last frees."""
        while self.refs or self.dec_cur is not None:
            if self.dec_cur is None:
                handle = self.env.rng.choice(sorted(self.refs))
                self.offer(handle, self.env.rng.randint(1, self.refs[handle]))
            self.drive_dec()
            await self.tick()
            limit -= 1
            assert limit > 0, "decrements did not drain"
        self.env.put("egr_ref_dec_valid", 0)
        for _ in range(400):
            if not self.expect:
                break
            await self.tick()
        assert not self.expect, f"{len(self.expect)} frames never freed"


async def settle_free_walk(env):
    last = -1
    while env.get("buf_free_count") != last:
        last = env.get("buf_free_count")
        await run_cycles_idle(env, 200)


async def run_cycles_idle(env, count):
    for _ in range(count):
        await FallingEdge(env.dut.clk)


@cocotb.test()
async def test_commit_burst_decrements(dut):
    """128 commits in consecutive cycles leave the decrement port ready in
    every cycle, and every frame frees exactly when its last reference goes."""
    env = await start(dut, 606)
    env.make_frames = False
    bench = RefBench(env)
    others = await build_frames(env, [env.rng.randint(1, 4) for _ in range(64)])
    burst = await build_frames(env, [env.rng.randint(1, 4) for _ in range(128)])
    bench.add(others + burst)
    await bench.tick()

    # frames whose decrements run through the burst
    for handle, _ in others:
        bench.set(handle, env.rng.randint(5, NUM_PORT))
        await bench.tick()
    for _ in range(8):
        await bench.tick()
    held = sum(bench.refs.values())
    assert held >= 2 * 128, f"only {held} references to decrement"

    # one commit and one decrement offered in every cycle
    not_ready = 0
    taken_before = bench.decs_taken
    for index, (handle, _) in enumerate(burst):
        count = 0 if index % 16 == 5 else env.rng.randint(1, NUM_PORT)
        bench.set(handle, count)
        if bench.dec_cur is None:
            choices = sorted(h for h, _ in others if h in bench.refs)
            target = env.rng.choice(choices)
            bench.offer(target, env.rng.randint(1, min(2, bench.refs[target])))
        if not env.get("egr_ref_dec_ready"):
            not_ready += 1
        bench.drive_dec()
        await bench.tick()
    taken = bench.decs_taken - taken_before
    dut._log.info("burst: %d decrements taken in 128 cycles, ready low in %d", taken, not_ready)
    assert not_ready == 0, f"decrement ready low in {not_ready} cycles of the burst"
    assert taken == 128, f"{taken} decrements taken during the burst"

    # the burst's own references
    await bench.drain()
    env.put("egr_ref_dec_valid", 0)
    await settle_free_walk(env)
    assert bench.frees == len(others) + len(burst)
    check_count(env)
    assert env.get("buf_free_count") == NUM_CELL
    finish(env)


@cocotb.test()
async def test_reference_random(dut):
    """Random commits and decrements with merged counts, many of them right
    behind their commit; frees match an independent count of references."""
    env = await start(dut, 707)
    env.make_frames = False
    # enough rounds for the free list to come round, so handles are reused
    # after their sums went back to zero
    rounds = int(os.environ.get("BUF_REF_ROUNDS", "7"))
    distance = {0: 0, 1: 0, 2: 0, 3: 0}
    merged = 0
    used = set()
    reused = 0
    for round_index in range(rounds):
        bench = RefBench(env)
        frames = await build_frames(env, [env.rng.choice([1, 1, 2, 3, 6, NCELL_MAX // 4]) for _ in range(200)])
        bench.add(frames)
        reused += sum(1 for handle, _ in frames if handle in used)
        used.update(handle for handle, _ in frames)
        await bench.tick()
        pending = deque(frames)
        p_set = env.rng.choice([0.3, 0.7, 1.0])
        p_dec = env.rng.choice([0.5, 1.0])
        recent = deque(maxlen=4)
        while pending or bench.refs or bench.dec_cur is not None:
            if pending and env.rng.random() < p_set:
                handle, _ = pending.popleft()
                count = 0 if env.rng.random() < 0.1 else env.rng.randint(1, NUM_PORT)
                bench.set(handle, count)
                if count:
                    recent.appendleft(handle)
            if bench.dec_cur is None and bench.refs and env.rng.random() < p_dec:
                young = [h for h in recent if h in bench.refs]
                if young and env.rng.random() < 0.5:
                    target = young[0]
                else:
                    target = env.rng.choice(sorted(bench.refs))
                left = bench.refs[target]
                roll = env.rng.random()
                count = left if roll < 0.3 else env.rng.randint(1, left) if roll < 0.7 else 1
                bench.offer(target, count)
            if bench.dec_cur is not None:
                handle, count = bench.dec_cur
                gap = bench.cycle - bench.set_cycle[handle]
                if bench.drive_dec():
                    if gap in distance:
                        distance[gap] += 1
                    merged += int(count > 1)
            else:
                bench.drive_dec()
            await bench.tick()
            assert bench.cycle < 200000, "reference traffic did not finish"
        env.put("egr_ref_dec_valid", 0)
        await bench.drain()
        await settle_free_walk(env)
        assert bench.frees == len(frames), f"round {round_index}: {bench.frees} of {len(frames)} frames freed"
        check_count(env)
        assert env.get("buf_free_count") == NUM_CELL
    dut._log.info("decrements by distance from their commit %s, %d merged, %d handles reused",
                  distance, merged, reused)
    assert reused > 0, "no handle was used twice"
    assert all(distance[gap] > 0 for gap in distance), f"not every short distance was exercised: {distance}"
    assert merged > 0
    finish(env)


@cocotb.test()
async def test_drop_burst_with_frees(dut):
    """Commit drops in every cycle while every decrement frees its frame:
    the queue port serves both, and no free is lost or duplicated."""
    env = await start(dut, 808)
    env.make_frames = False
    # a decrement taken into the skid buffer may wait there while the drops
    # catch up, so its free can come as late as the drop queue takes to drain
    bench = RefBench(env, DEC_FREE_EDGES + 512)
    # more drops than their queue holds, so the decrements must give way
    drops = await build_frames(env, [env.rng.randint(1, 2) for _ in range(320)])
    lasts = await build_frames(env, [env.rng.randint(1, 2) for _ in range(320)])
    bench.add(drops + lasts)
    await bench.tick()
    for handle, _ in lasts:
        bench.set(handle, env.rng.randint(1, NUM_PORT))
        await bench.tick()
    for _ in range(8):
        await bench.tick()
    targets = deque(handle for handle, _ in lasts)
    for handle, _ in drops:
        bench.set(handle, 0)
        if bench.dec_cur is None and targets:
            target = targets.popleft()
            bench.offer(target, bench.refs[target])
        bench.drive_dec()
        await bench.tick()
    dut._log.info("decrements waited %d cycles behind the drops", bench.dec_waits)
    assert bench.dec_waits > 0, "the drop queue never filled"
    await bench.drain()
    await settle_free_walk(env)
    assert bench.frees == len(drops) + len(lasts)
    check_count(env)
    assert env.get("buf_free_count") == NUM_CELL
    finish(env)


@cocotb.test()
async def test_desc_reads_beside_commits(dut):
    """Descriptor reads offered in every cycle beside commits, which take
    the descriptor read port for the cell counts: the reads wait, return
    every descriptor in request order, and every free still carries the
    cell count of its descriptor's length."""
    env = await start(dut, 909)
    env.make_frames = False
    bench = RefBench(env)
    frames = await build_frames(env, [env.rng.randint(1, 8) for _ in range(96)])
    bench.add(frames)
    handles = [handle for handle, _ in frames]
    await bench.tick()

    pending = deque()
    current = None
    tag = 0
    requested = 0
    answered = 0
    not_ready = 0

    def step_reads(offer):
        nonlocal current, tag, requested, answered, not_ready
        if env.get("buf_desc_rsp_valid"):
            assert pending, "descriptor response without a request"
            want_tag, handle = pending.popleft()
            assert env.get("buf_desc_rsp_tag") == want_tag, "descriptor responses out of order"
            got = env.get("buf_desc_rsp_data")
            want = env.model.desc[handle]
            if got != want:
                env.fail(f"descriptor of handle {handle} read as {got:#x}, expected {want:#x}")
            answered += 1
        if current is None and offer:
            current = (tag, env.rng.choice(handles))
            tag = (tag + 1) & TAG_MASK
            requested += 1
        if current is None:
            env.put("egr_desc_rd_valid", 0)
            return
        env.put("egr_desc_rd_valid", 1)
        env.put("egr_desc_rd_tag", current[0])
        env.put("egr_desc_rd_handle", current[1])
        if env.get("egr_desc_rd_ready"):
            pending.append(current)
            current = None
        else:
            not_ready += 1

    # a read request in every cycle, commits in most of them, then reads alone
    commits = deque(frames)
    while commits:
        if env.rng.random() < 0.7:
            handle, _ = commits.popleft()
            bench.set(handle, env.rng.randint(1, 3))
        step_reads(True)
        await bench.tick()
    for _ in range(32):
        step_reads(True)
        await bench.tick()
    for _ in range(16):
        step_reads(False)
        await bench.tick()
    env.put("egr_desc_rd_valid", 0)
    dut._log.info("%d descriptor reads, ready low in %d cycles", answered, not_ready)
    assert not_ready > 0, "the commits never held a descriptor read back"
    assert answered == requested, f"{answered} of {requested} descriptor reads answered"
    assert not pending and current is None

    await bench.drain()
    await settle_free_walk(env)
    assert bench.frees == len(frames)
    check_count(env)
    assert env.get("buf_free_count") == NUM_CELL
    finish(env)
