import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import (ClockCycles, Event, FallingEdge, RisingEdge, SimTimeoutError, Timer,
                             with_timeout)
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamSink

import model_path  # noqa: F401
from cvy_check import Scoreboard
from cvy_frames import CanFrame, CanOut, can_beats, dlc_to_length, length_to_dlc
from cvy_model import (NUM_REASON, REG_ACCEPT_CNT, REG_FREE_CELLS, REG_KEY_CMD, REG_LOG_COUNT,
                       REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2, REG_LOG_LOST, REG_LOG_POP,
                       REG_PORT_SPEED, REG_SEC_CFG, REG_SEC_WINDOW, REG_ST_CMD, REG_ST_FRESH0,
                       REG_ST_FRESH1, REG_ST_GEN, REG_ST_TIME0, REG_ST_TIME1, REG_STATUS,
                       REG_TBL_ACT0, REG_TBL_CMD, REG_TBL_KEY0, REG_TBL_KEY1, REG_TBL_MASK0,
                       REG_TBL_MASK1, RSN_EGR_FULL, ST_OP_INIT, ST_OP_READ, STATUS_CMD_BUSY,
                       STATUS_INIT_DONE, STATUS_KEY_BUSY, STATUS_ST_BUSY, TBL_OP_INVALIDATE,
                       TBL_OP_WRITE, CvyModel, drop_cnt_reg, key_value_reg, port_reg, sec_reg,
                       st_cmd, tbl_cmd, txdrop_cnt_reg)
from cvy_secure import key_words, sec_cfg
from cvy_tables import NUM_CAN, NUM_PORT, PORT_ETH0

CLOCK_PS = 1667
# the time base adds 1 ns and 43691/65536 ns every cycle
FRAC_STEP = 43691
REASON_NAMES = ("accepted", "no route", "rate", "MAC", "freshness", "route replaced", "RX error",
                "tunnel format", "length", "secured PDU too short", "invalid key", "buffer full",
                "reorder queue full", "egress full")
NUM_ETH = 4


def as_int(handle):
    value = handle.value
    return int(value) if value.is_resolvable else 0


def sim_ns():
    return get_sim_time("ns")


def get_sim_time_ns(steps):
    return get_time_from_sim_steps(steps, "ns")


def sim_cycle(steps=None):
    """Number of the rising edge at or before a simulation time; edges fall
    half a period after every multiple of the period."""
    if steps is None:
        return int(get_sim_time("ps")) // CLOCK_PS
    return int(get_time_from_sim_steps(steps, "ps")) // CLOCK_PS


def time_after(ns, frac, cycles):
    """time_ns seen cycles edges after an edge that saw (ns, frac), when the
    time base runs freely."""
    return ns + cycles + (frac + cycles * FRAC_STEP) // 65536


def cycles_until(ns, frac, target):
    """Edges after one that saw (ns, frac) until time_ns first reaches
    target."""
    if ns >= target:
        return 0
    low, high = 0, target - ns
    while low < high:
        middle = (low + high) // 2
        if time_after(ns, frac, middle) >= target:
            high = middle
        else:
            low = middle + 1
    return low


def bits_of(mask):
    bus = 0
    while mask:
        if mask & 1:
            yield bus
        mask >>= 1
        bus += 1


def not_ready(pattern):
    for ready in pattern:
        yield not ready


class CanRxDriver:
    """Drives the 16 CAN receive ports from per-bus queues. A bus holds its
    beat until can_rx_ready takes it, then waits its gap before the next
    frame."""

    def __init__(self, dut, on_frame=None):
        self.dut = dut
        self.on_frame = on_frame
        self.queues = [deque() for _ in range(NUM_CAN)]
        self.active = [None] * NUM_CAN
        self.hold_until = [0] * NUM_CAN
        self.wake = Event()
        self.idle_event = Event()
        self.idle_event.set()
        self.words = [0] * NUM_CAN
        self.header = [(0, 0, 0, 0, 0, 0, 0)] * NUM_CAN
        self.valid = 0
        self.last = 0
        self._drive_all()
        self.task = cocotb.start_soon(self._run())

    def send(self, bus, frame, gap=0, outcome=None):
        self.queues[bus].append((frame, gap, outcome))
        self.idle_event.clear()
        self.wake.set()

    def idle(self):
        return not any(self.queues) and not any(self.active)

    def clear(self):
        for queue in self.queues:
            queue.clear()
        self.active = [None] * NUM_CAN
        self.valid = 0
        self.last = 0
        self._drive_all()
        self.idle_event.set()

    def _drive_all(self):
        dut = self.dut
        dut.can_rx_valid.value = self.valid
        dut.can_rx_last.value = self.last
        dut.can_rx_data.value = sum(word << 64 * bus for bus, word in enumerate(self.words))
        ident = ide = fdf = brs = esi = dlc = stamp = 0
        for bus, (h_id, h_ide, h_fdf, h_brs, h_esi, h_dlc, h_stamp) in enumerate(self.header):
            ident |= h_id << 29 * bus
            ide |= h_ide << bus
            fdf |= h_fdf << bus
            brs |= h_brs << bus
            esi |= h_esi << bus
            dlc |= h_dlc << 4 * bus
            stamp |= h_stamp << 64 * bus
        dut.can_rx_id.value = ident
        dut.can_rx_ide.value = ide
        dut.can_rx_fdf.value = fdf
        dut.can_rx_brs.value = brs
        dut.can_rx_esi.value = esi
        dut.can_rx_dlc.value = dlc
        dut.can_rx_stamp.value = stamp

    async def _run(self):
        clock = RisingEdge(self.dut.clk)
        cycle = 0
        while True:
            if self.idle():
                self.idle_event.set()
                self.wake.clear()
                await self.wake.wait()
            await clock
            cycle += 1
            done = as_int(self.dut.can_rx_ready) & self.valid if self.valid else 0
            header_changed = False
            for bus in bits_of(done):
                state = self.active[bus]
                if state[2] == 0:
                    state[0].start_ns = sim_ns()
                    state[0].accepted_ns = as_int(self.dut.time_ns)
                    state[0].start_cycle = sim_cycle()
                state[2] += 1
                if state[2] == len(state[1]):
                    frame = state[0]
                    frame.end = as_int(self.dut.time_ns)
                    frame.end_frac = as_int(self.dut.time_frac)
                    frame.end_cycle = sim_cycle()
                    if self.on_frame is not None:
                        self.on_frame(bus, frame, state[4])
                    self.active[bus] = None
                    self.valid &= ~(1 << bus)
                    self.last &= ~(1 << bus)
                    self.hold_until[bus] = cycle + state[3]
                else:
                    self.words[bus] = state[1][state[2]]
                    if state[2] == len(state[1]) - 1:
                        self.last |= 1 << bus
            for bus in range(NUM_CAN):
                if self.active[bus] is None and self.queues[bus] and cycle >= self.hold_until[bus]:
                    frame, gap, outcome = self.queues[bus].popleft()
                    words = frame.beat_data()
                    self.active[bus] = [frame, words, 0, gap, outcome]
                    self.header[bus] = (frame.ident, frame.ide, frame.fdf, frame.brs, frame.esi,
                                        frame.dlc, frame.stamp)
                    self.words[bus] = words[0]
                    self.valid |= 1 << bus
                    if len(words) == 1:
                        self.last |= 1 << bus
                    else:
                        self.last &= ~(1 << bus)
                    header_changed = True
            if done or header_changed:
                self._drive_all()


class CanTxSink:
    """Takes frames from the 16 CAN transmit ports, checks the beat rules
    and the closing beat after reset, and keeps the frames of the current
    epoch per bus."""

    def __init__(self, dut, errors):
        self.dut = dut
        self.errors = errors
        self.frames = [[] for _ in range(NUM_CAN)]
        self.starts = [[] for _ in range(NUM_CAN)]
        self.partial = [None] * NUM_CAN
        self.closed = [False] * NUM_CAN
        self.cut = [False] * NUM_CAN
        self.holding = True
        self.ready_bits = 0
        self.ready_patterns = [None] * NUM_CAN
        self.last_activity = 0
        self.closing_beats = 0
        dut.can_tx_ready.value = self.ready_bits
        self.task = cocotb.start_soon(self._run())

    def new_epoch(self):
        self.cut = [partial is not None for partial in self.partial]
        self.clear()
        self.closed = [False] * NUM_CAN

    def clear(self):
        self.frames = [[] for _ in range(NUM_CAN)]
        self.starts = [[] for _ in range(NUM_CAN)]

    def set_ready(self, bus, pattern):
        """pattern: None for always ready, else an iterator of bools."""
        self.ready_patterns[bus] = pattern
        if self.holding:
            return
        if pattern is None or next(pattern):
            self.ready_bits |= 1 << bus
        else:
            self.ready_bits &= ~(1 << bus)
        self.dut.can_tx_ready.value = self.ready_bits

    def hold(self, holding):
        """Takes no beat while holding, as a controller kept in reset."""
        self.holding = holding
        self.ready_bits = 0
        if not holding:
            for bus, pattern in enumerate(self.ready_patterns):
                if pattern is None or next(pattern):
                    self.ready_bits |= 1 << bus
        self.dut.can_tx_ready.value = self.ready_bits

    def _take(self, bus, vectors):
        data, last, error, ident, ide, fdf, brs, esi, dlc = vectors
        header = ((ident >> 29 * bus) & ((1 << 29) - 1), ide >> bus & 1, fdf >> bus & 1,
                  brs >> bus & 1, esi >> bus & 1, dlc >> 4 * bus & 15)
        word = data >> 64 * bus & ((1 << 64) - 1)
        partial = self.partial[bus]
        if partial is None:
            partial = self.partial[bus] = [header, [], sim_ns()]
        elif partial[0] != header and not (last >> bus & 1 and error >> bus & 1):
            self.errors.append("can%d: header changed within a frame: %s then %s"
                               % (bus, partial[0], header))
        partial[1].append(word)
        if not last >> bus & 1:
            return
        self.partial[bus] = None
        self.last_activity = sim_ns()
        if error >> bus & 1:
            self.closing_beats += 1
            if self.closed[bus]:
                self.errors.append("can%d: frame with can_tx_error set at %.0f ns" % (bus, sim_ns()))
            elif len(partial[1]) != 1 and not self.cut[bus]:
                self.errors.append("can%d: closing beat ended a %d-beat frame" % (bus, len(partial[1])))
            self.closed[bus] = True
            return
        ident, ide, fdf, brs, esi, dlc = partial[0]
        if not self.closed[bus]:
            self.errors.append("can%d: frame before the closing beat after reset" % bus)
            self.closed[bus] = True
        length = dlc_to_length(dlc, fdf)
        raw = b"".join(word.to_bytes(8, "little") for word in partial[1])
        if len(partial[1]) != can_beats(length):
            self.errors.append("can%d: %d beats for DLC %d" % (bus, len(partial[1]), dlc))
        if not fdf and dlc > 8:
            self.errors.append("can%d: classical frame with DLC %d" % (bus, dlc))
        elif length_to_dlc(length) != dlc:
            self.errors.append("can%d: DLC %d is not the smallest code for %d bytes" % (bus, dlc, length))
        if any(raw[length:8 * can_beats(length)]):
            self.errors.append("can%d: nonzero data past the length: %s" % (bus, raw.hex()))
        if not ide:
            ident &= 0x7FF
        self.frames[bus].append(CanOut(ident, ide, fdf, brs, esi, raw[:length]))
        self.starts[bus].append(partial[2])

    async def _run(self):
        clock = RisingEdge(self.dut.clk)
        dut = self.dut
        while True:
            await clock
            valid = as_int(dut.can_tx_valid)
            taken = valid & self.ready_bits
            if taken:
                vectors = (as_int(dut.can_tx_data), as_int(dut.can_tx_last), as_int(dut.can_tx_error),
                           as_int(dut.can_tx_id), as_int(dut.can_tx_ide), as_int(dut.can_tx_fdf),
                           as_int(dut.can_tx_brs), as_int(dut.can_tx_esi), as_int(dut.can_tx_dlc))
                for bus in bits_of(taken):
                    self._take(bus, vectors)
            patterned = False
            bits = 0
            for bus, pattern in enumerate(self.ready_patterns):
                if pattern is None:
                    bits |= 1 << bus
                else:
                    patterned = True
                    if next(pattern):
                        bits |= 1 << bus
            if self.holding:
                bits = 0
            if bits != self.ready_bits:
                self.ready_bits = bits
                dut.can_tx_ready.value = bits
            if not valid and not patterned:
                await dut.can_tx_valid.value_change


class EthTxMonitor:
    """Collects the frames of one Ethernet transmit port and checks tkeep,
    tuser, the minimum length and the closing beat after reset."""

    def __init__(self, env, port, sink):
        self.env = env
        self.port = port
        self.sink = sink
        self.frames = []
        self.times = []
        self.starts = []
        self.closed = False
        self.cut = False
        self.closing_beats = 0
        self.stalled = False
        self.task = cocotb.start_soon(self._run())

    def new_epoch(self):
        self.cut = self.sink.active
        self.clear()
        self.closed = False

    def clear(self):
        self.frames = []
        self.times = []
        self.starts = []
        self.stalled = self.env.holding or self.env.eth_patterns[self.port] is not None

    async def _run(self):
        errors = self.env.errors
        name = "eth%d" % self.port
        while True:
            frame = await self.sink.recv(compact=False)
            self.env.last_activity = sim_ns()
            keep = frame.tkeep
            beats = len(keep) // 8
            last_keep = keep[-8:]
            count = sum(last_keep)
            if any(not bit for bit in keep[:-8]) or last_keep != [1] * count + [0] * (8 - count) or count == 0:
                errors.append("%s: tkeep not contiguous at %.0f ns" % (name, sim_ns()))
            data = bytes(byte for byte, bit in zip(frame.tdata, keep) if bit)
            if frame.tuser[-1]:
                self.closing_beats += 1
                if self.closed:
                    errors.append("%s: frame with tuser set at %.0f ns" % (name, sim_ns()))
                elif last_keep != [1] + [0] * 7:
                    errors.append("%s: closing beat with tkeep %s" % (name, last_keep))
                elif beats != 1 and not self.cut:
                    errors.append("%s: closing beat ended a %d-beat frame" % (name, beats))
                self.closed = True
                continue
            if not self.closed:
                errors.append("%s: frame before the closing beat after reset" % name)
                self.closed = True
            if len(data) < 60:
                errors.append("%s: %d-byte frame" % (name, len(data)))
            self.frames.append(data)
            self.times.append(sim_ns())
            self.starts.append(get_sim_time_ns(frame.sim_time_start))


class EthRxItem:
    """One frame for an Ethernet receive port. at asks for the first beat
    to be taken in the cycle whose time_ns equals it."""

    def __init__(self, frame, error=False, gap=0, outcomes=None, at=None):
        self.frame = bytes(frame)
        self.error = error
        self.gap = gap
        self.outcomes = outcomes
        self.at = at
        self.start = self.end = self.end_frac = None
        self.start_frac = 0
        self.start_cycle = self.end_cycle = None

    def beats(self):
        data = self.frame
        beats = []
        for offset in range(0, len(data), 8):
            chunk = data[offset:offset + 8]
            last = offset + 8 >= len(data)
            beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, int(last),
                          int(last and self.error)))
        return beats


class EthRxDriver:
    """Drives the four Ethernet receive ports, one beat every three cycles
    as a MAC delivers them, and stamps every frame with time_ns in the
    cycles its first and last beats were taken."""

    def __init__(self, dut, errors, on_frame):
        self.dut = dut
        self.errors = errors
        self.on_frame = on_frame
        self.queues = [deque() for _ in range(NUM_ETH)]
        self.active = [None] * NUM_ETH
        self.driven = [False] * NUM_ETH
        self.next_cycle = [0] * NUM_ETH
        self.start_at = [None] * NUM_ETH
        self.handles = []
        for port in range(NUM_ETH):
            self.handles.append({name: getattr(dut, "eth%d_rx_%s" % (port, name))
                                 for name in ("tdata", "tkeep", "tvalid", "tready", "tlast", "tuser")})
        self.wake = Event()
        self.idle_event = Event()
        self.idle_event.set()
        self.task = cocotb.start_soon(self._run())

    def send(self, port, item):
        self.queues[port].append(item)
        self.idle_event.clear()
        self.wake.set()

    def idle(self):
        return not any(self.queues) and not any(self.active)

    def port_idle(self, port):
        return not self.queues[port] and self.active[port] is None

    def clear(self):
        for port in range(NUM_ETH):
            self.queues[port].clear()
            self.active[port] = None
            self.start_at[port] = None
            self._drive(port, None)
        self.idle_event.set()

    def _drive(self, port, beat):
        handles = self.handles[port]
        if beat is None:
            if self.driven[port]:
                handles["tvalid"].value = 0
                handles["tlast"].value = 0
                self.driven[port] = False
            return
        data, keep, last, user = beat
        handles["tdata"].value = data
        handles["tkeep"].value = keep
        handles["tlast"].value = last
        handles["tuser"].value = user
        handles["tvalid"].value = 1
        self.driven[port] = True

    def _schedule(self, port, cycle):
        """Picks the next frame of port and returns the cycle in which its
        first beat must be driven."""
        item = self.queues[port][0]
        if item.at is None:
            return max(cycle, self.next_cycle[port])
        ns = as_int(self.dut.time_ns)
        frac = as_int(self.dut.time_frac)
        # driven after this edge, the beat is taken one edge later
        earliest = max(1, self.next_cycle[port] - cycle + 1)
        ahead = cycles_until(ns, frac, item.at)
        if ahead < earliest or time_after(ns, frac, ahead) != item.at:
            self.errors.append("eth%d: time %d cannot be hit from time %d (%d cycles at the earliest)"
                               % (port, item.at, ns, earliest))
            item.at = None
            return max(cycle, self.next_cycle[port])
        return cycle + ahead - 1

    async def _run(self):
        clock = RisingEdge(self.dut.clk)
        start_at = self.start_at
        while True:
            if self.idle():
                self.idle_event.set()
                self.wake.clear()
                await self.wake.wait()
                continue
            await clock
            cycle = sim_cycle()
            for port in range(NUM_ETH):
                state = self.active[port]
                if state is not None and self.driven[port]:
                    if not as_int(self.handles[port]["tready"]):
                        continue
                    item, beats, index = state
                    if index == 0:
                        item.start = as_int(self.dut.time_ns)
                        item.start_frac = as_int(self.dut.time_frac)
                        item.start_cycle = cycle
                        if item.at is not None and item.start != item.at:
                            self.errors.append("eth%d: first beat taken at time %d, %d was planned"
                                               % (port, item.start, item.at))
                    index += 1
                    if index == len(beats):
                        item.end = as_int(self.dut.time_ns)
                        item.end_frac = as_int(self.dut.time_frac)
                        item.end_cycle = cycle
                        self.active[port] = None
                        self._drive(port, None)
                        self.next_cycle[port] = cycle + 2 + item.gap
                        self.on_frame(port, item)
                    else:
                        state[2] = index
                        self._drive(port, None)
                        self.next_cycle[port] = cycle + 2
                    continue
                if state is not None:
                    if cycle >= self.next_cycle[port]:
                        self._drive(port, state[1][state[2]])
                    continue
                if not self.queues[port]:
                    continue
                if start_at[port] is None:
                    start_at[port] = self._schedule(port, cycle)
                if cycle >= start_at[port]:
                    item = self.queues[port].popleft()
                    start_at[port] = None
                    state = self.active[port] = [item, item.beats(), 0]
                    self._drive(port, state[1][0])


class CvyEnv:
    def __init__(self, dut, seed=None):
        self.dut = dut
        seed = cocotb.RANDOM_SEED if seed is None else seed
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.model = CvyModel()
        self.board = Scoreboard()
        self.errors = []
        self.last_activity = 0
        self.coverage = {}
        self.deferred = None
        self.logged_drops = 0
        self.log_lost = 0
        self.speed_writes = []
        self.access_cycles = []

        # rst_n falls just after time 0, so that every asynchronous reset
        # sees an edge even when the start state is random
        dut.rst_n.value = Immediate(1)
        cocotb.start_soon(self._power_on_reset())
        dut.time_step.value = Immediate(0)
        dut.time_load.value = Immediate(0)
        dut.time_load_ns.value = Immediate(0)
        for port in range(NUM_ETH):
            for name in ("tdata", "tkeep", "tvalid", "tlast", "tuser"):
                getattr(dut, "eth%d_rx_%s" % (port, name)).value = Immediate(0)
            getattr(dut, "eth%d_tx_tready" % port).value = Immediate(0)
            logging.getLogger("cocotb.%s.eth%d_rx" % (dut._name, port)).setLevel(logging.WARNING)
            logging.getLogger("cocotb.%s.eth%d_tx" % (dut._name, port)).setLevel(logging.WARNING)
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, "apb_" + name).value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False))

        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.pslverr_present = False
        self.apb.log.setLevel("WARNING")

        self.sinks = []
        self.monitors = []
        self.eth_patterns = [None] * NUM_ETH
        self.holding = True
        for port in range(NUM_ETH):
            sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "eth%d_tx" % port), dut.clk)
            self.sinks.append(sink)
            self.monitors.append(EthTxMonitor(self, port, sink))
        self.eth_rx = EthRxDriver(dut, self.errors, self._eth_taken)
        self.can_rx = CanRxDriver(dut, self._can_taken)
        self.can_tx = CanTxSink(dut, self.errors)
        self.powered = False
        self.epoch = 0
        self.step_cycles = []
        self.hold_sinks(True)

    async def _power_on_reset(self):
        await Timer(1, "ps")
        self.dut.rst_n.value = 0

    def set_eth_ready(self, port, pattern):
        """pattern: None for always ready, else an iterator of bools."""
        self.eth_patterns[port] = pattern
        if pattern is not None:
            self.monitors[port].stalled = True
        if not self.holding:
            self._apply_eth_ready(port)

    def _apply_eth_ready(self, port):
        sink = self.sinks[port]
        pattern = self.eth_patterns[port]
        sink.set_pause_generator(None if pattern is None else not_ready(pattern))
        sink.pause = self.holding

    def hold_sinks(self, holding):
        """The transmit sinks take nothing while held, as MACs and CAN
        controllers kept in reset."""
        self.holding = holding
        for port, sink in enumerate(self.sinks):
            if holding:
                sink.set_pause_generator(None)
                sink.pause = True
            else:
                self._apply_eth_ready(port)
                # a hold that ended with nothing offered delayed no frame
                monitor = self.monitors[port]
                idle = not as_int(getattr(self.dut, "eth%d_tx_tvalid" % port))
                if self.eth_patterns[port] is None and not monitor.frames and idle:
                    monitor.stalled = False
        self.can_tx.hold(holding)

    def release(self):
        """Ends the reset now."""
        self.dut.rst_n.value = 1
        self.powered = True
        self.hold_sinks(False)

    def cover(self, name, amount=1):
        self.coverage[name] = self.coverage.get(name, 0) + amount

    # register port

    async def access_sequence(self, accesses):
        """Issues (write, address, data, strobe) accesses back to back and
        returns (prdata, pslverr) of each as seen in its access phase."""
        results = []
        cycles = self.access_cycles = []
        dut = self.dut

        async def sample():
            while len(results) < len(accesses):
                await FallingEdge(dut.clk)
                if as_int(dut.apb_psel) and as_int(dut.apb_penable) and as_int(dut.apb_pready):
                    results.append((as_int(dut.apb_prdata), bool(as_int(dut.apb_pslverr))))
                    cycles.append(sim_cycle())

        sampler = cocotb.start_soon(sample())
        for write, address, data, strobe in accesses:
            if write:
                self.apb.write_nowait(address, data, strb=strobe)
            else:
                self.apb.read_nowait(address)
        await sampler
        await self.apb.wait()
        self.apb.queue_rx.clear()
        return results

    async def access(self, write, address, data=0, strobe=0xF):
        return (await self.access_sequence([(write, address, data, strobe)]))[0]

    async def read(self, address, check=True):
        data, error = await self.access(False, address)
        if check:
            expected, expected_error = self.model.read(address)
            if error != expected_error:
                self.errors.append("read 0x%04x: pslverr %d, expected %d" % (address, error, expected_error))
        return data

    async def write(self, address, data, strobe=0xF):
        _, error = await self.access(True, address, data, strobe)
        expected_error = self.model.write(address, data, strobe)
        if error != expected_error:
            self.errors.append("write 0x%04x = 0x%08x: pslverr %d, expected %d"
                               % (address, data, error, expected_error))
        self._note_speed(address)
        return error

    def _note_speed(self, address):
        """Keeps the edge from which a PORT_SPEED write applies. The write
        takes effect at the end of the first access cycle, one edge before
        the edge that ends the access, and the new speed applies from the
        third cycle after the first access cycle."""
        for port in range(NUM_ETH):
            if address == port_reg(port, REG_PORT_SPEED):
                self.speed_writes.append((self.access_cycles[0] + 1, port, self.model.regs[address]))

    async def expect_read(self, address, expected=None, what=None):
        data = await self.read(address)
        if expected is None:
            expected = self.model.read(address)[0]
        if data != expected:
            self.errors.append("%s (0x%04x): read 0x%08x, expected 0x%08x"
                               % (what or "register", address, data, expected))
        return data

    async def wait_commands(self, limit=2000):
        for _ in range(limit):
            status = await self.read(REG_STATUS)
            if not status & (STATUS_CMD_BUSY | STATUS_ST_BUSY):
                return status
        self.errors.append("command still busy after %d status reads" % limit)
        raise AssertionError("\n".join(self.errors))

    async def command(self, address, value):
        await self.wait_commands()
        error = await self.write(address, value)
        await self.wait_commands()
        return error

    async def load_table_regs(self, key=0, mask=0, action=0):
        words = [(REG_TBL_KEY0, key & 0xFFFFFFFF), (REG_TBL_KEY1, key >> 32),
                 (REG_TBL_MASK0, mask & 0xFFFFFFFF), (REG_TBL_MASK1, mask >> 32)]
        words += [(REG_TBL_ACT0 + 4 * word, action >> 32 * word & 0xFFFFFFFF) for word in range(4)]
        for address, value in words:
            if self.model.regs[address] != value or address in self.model.undefined:
                await self.write(address, value)

    async def init_state(self, index, rate_time=None, fresh=None):
        """Runs the init and read state commands, with the rate time S and
        the freshness when given, and returns the generation that the block
        reports."""
        if rate_time is not None:
            await self.write(REG_ST_TIME0, rate_time & 0xFFFFFFFF)
            await self.write(REG_ST_TIME1, rate_time >> 32)
        if fresh is not None:
            await self.write(REG_ST_FRESH0, fresh & 0xFFFFFFFF)
            await self.write(REG_ST_FRESH1, fresh >> 32)
        await self.command(REG_ST_CMD, st_cmd(ST_OP_INIT, index))
        await self.command(REG_ST_CMD, st_cmd(ST_OP_READ, index))
        return await self.expect_read(REG_ST_GEN, what="generation of state %d" % index)

    async def install(self, target, index, key, action, mask=0, new_state=True, rate_time=None,
                      fresh=None):
        if new_state:
            action.gen = await self.init_state(action.state_idx, rate_time, fresh)
        await self.load_table_regs(key, mask, action.pack())
        await self.command(REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, target, index))

    async def invalidate(self, target, index):
        await self.command(REG_TBL_CMD, tbl_cmd(TBL_OP_INVALIDATE, target, index))

    # security profiles and keys

    async def set_sec_profile(self, profile, mac_len, fresh_len, fresh_bits, window):
        await self.write(sec_reg(profile, REG_SEC_CFG), sec_cfg(mac_len, fresh_len, fresh_bits))
        await self.write(sec_reg(profile, REG_SEC_WINDOW), window)

    async def wait_key(self, limit=500):
        for _ in range(limit):
            status = await self.read(REG_STATUS)
            if not status & STATUS_KEY_BUSY:
                return status
        self.errors.append("key load still busy after %d status reads" % limit)
        raise AssertionError("\n".join(self.errors))

    async def load_key(self, index, key):
        """Loads a 16-byte key and waits until it is stored. The model takes
        it at the KEY_CMD write, so no PDU under this key may be on its way
        meanwhile."""
        await self.wait_key()
        for word, value in enumerate(key_words(key)):
            await self.write(key_value_reg(word), value)
        error = await self.write(REG_KEY_CMD, index)
        await self.wait_key()
        return error

    # commits held back from the model

    def defer_commits(self):
        """Frames taken from now on are committed in the model only at
        commit_deferred, so that a command can land between their arrival
        and their commit."""
        self.deferred = []

    def commit_deferred(self):
        deferred, self.deferred = self.deferred, None
        for commit in deferred or ():
            commit()

    # reset and start

    def loud_outputs(self):
        dut = self.dut
        names = ["can_rx_ready", "can_tx_valid"]
        for port in range(NUM_ETH):
            names += ["eth%d_rx_tready" % port, "eth%d_tx_tvalid" % port]
        return ["%s=0x%x" % (name, as_int(getattr(dut, name))) for name in names
                if as_int(getattr(dut, name))]

    async def reset(self, cycles=8):
        """Asserts rst_n, dropping whatever the sources were sending, and
        checks that every ready and valid output stays low meanwhile."""
        self.dut.rst_n.value = 0
        self.hold_sinks(True)
        self.eth_rx.clear()
        self.can_rx.clear()
        for cycle in range(cycles):
            await RisingEdge(self.dut.clk)
            loud = self.loud_outputs()
            # a simulated asynchronous reset that is low from time zero only
            # acts at the first clock edge, so a random start state shows there
            if loud and (self.powered or cycle > 0):
                self.errors.append("in reset cycle %d of %d: %s" % (cycle + 1, cycles, ", ".join(loud)))
        self.forget()
        await RisingEdge(self.dut.clk)
        self.release()
        # the register port refuses a transfer set up in the cycle in which
        # rst_n rose, so the first access goes out one cycle later
        await RisingEdge(self.dut.clk)

    def forget(self):
        """Returns the model, the scoreboard and the transmit monitors to
        their state after a reset."""
        self.model.reset()
        self.speed_writes = []
        self.epoch = 0
        self.logged_drops = 0
        self.log_lost = 0
        self.deferred = None
        self.board = Scoreboard()
        for monitor in self.monitors:
            monitor.new_epoch()
        self.can_tx.new_epoch()

    async def wait_init(self, limit=12000):
        start = sim_ns()
        while sim_ns() - start < limit * CLOCK_PS / 1000:
            status = await self.read(REG_STATUS)
            if status & STATUS_INIT_DONE:
                return status
        self.errors.append("INIT_DONE not set %d cycles after reset" % limit)
        raise AssertionError("\n".join(self.errors))

    async def start(self, sacrifice=True):
        await self.reset()
        await self.wait_init()
        if sacrifice:
            await self.sacrifice()

    async def sacrifice(self):
        """Sends the first frame of every receive port, which the block
        discards, and checks that nothing came of it."""
        for port in range(NUM_ETH):
            frame = bytes([0x02, 0, 0, 0, 0x5A, port]) + bytes([0x02, 0, 0, 0, 0xA5, port]) \
                + b"\x88\xb6" + bytes(range(50))
            self.eth_rx.send(port, EthRxItem(frame))
        for bus in range(NUM_CAN):
            self.can_rx.send(bus, CanFrame(0x7E0 + bus, 0, 0, 0, 0, 8, bytes(range(8)), stamp=bus))
        await self.wait_sources()
        await ClockCycles(self.dut.clk, 200)
        for reason in range(1, NUM_REASON):
            await self.expect_read(drop_cnt_reg(reason), 0, "drops with reason %d after the discarded frames"
                                   % reason)
        await self.expect_read(REG_ACCEPT_CNT, 0, "accepted count after the discarded frames")

    # time base

    def time_now(self):
        """(time_ns, time_frac, cycle) as seen at the last edge, when called
        right after one."""
        return as_int(self.dut.time_ns), as_int(self.dut.time_frac), sim_cycle()

    def epoch_at(self, cycle):
        return sum(1 for step in self.step_cycles if step <= cycle) & 3

    async def pulse_time_step(self, jump_to=None):
        """Pulses time_step, after loading time_ns with jump_to when given;
        the pulse comes in the first cycle that shows the new time. Returns
        the cycle of the pulse."""
        dut = self.dut
        await RisingEdge(dut.clk)
        if jump_to is not None:
            dut.time_load_ns.value = jump_to
            dut.time_load.value = 1
            await RisingEdge(dut.clk)
            dut.time_load.value = 0
        dut.time_step.value = 1
        await RisingEdge(dut.clk)
        step_cycle = sim_cycle()
        dut.time_step.value = 0
        self.step_cycles.append(step_cycle)
        self.epoch = (self.epoch + 1) & 3
        self.model.time_step()
        return step_cycle

    # stimulus

    def send_eth(self, port, frame, error=False, gap=0, at=None):
        """Queues a frame; its outcomes are returned at once and committed
        in the model when the port has taken the last beat."""
        outcomes = self.model.eth_parse(port, frame, error)
        self.eth_rx.send(port, EthRxItem(frame, error, gap, outcomes, at))
        return outcomes

    def _eth_taken(self, port, item):
        if item.outcomes is None:
            return
        if self.deferred is not None:
            self.deferred.append(lambda: self._eth_commit(item))
            return
        self._eth_commit(item)

    def _eth_commit(self, item):
        epoch = self.epoch_at(item.end_cycle)
        self.model.eth_commit(item.outcomes, item.start, item.end, epoch, item.start, item.start_frac)
        for outcome in item.outcomes:
            outcome.end_frac = item.end_frac
            outcome.end_cycle = item.end_cycle
            self.board.add(outcome)

    def send_can(self, bus, frame, gap=0):
        outcome = self.model.can_parse(bus, frame)
        self.can_rx.send(bus, frame, gap, outcome)
        return outcome

    def _can_taken(self, bus, frame, outcome):
        if outcome is None:
            return
        if self.deferred is not None:
            self.deferred.append(lambda: self._can_commit(frame, outcome))
            return
        self._can_commit(frame, outcome)

    def _can_commit(self, frame, outcome):
        self.model.can_commit(outcome, frame.end, self.epoch_at(frame.end_cycle), frame.accepted_ns)
        outcome.end_frac = frame.end_frac
        outcome.end_cycle = frame.end_cycle
        self.board.add(outcome)

    async def wait_sources(self, limit_ns=150000):
        """Waits until every frame queued for the receive ports was taken."""
        try:
            await with_timeout(self.eth_rx.idle_event.wait(), limit_ns, "ns")
            await with_timeout(self.can_rx.idle_event.wait(), limit_ns, "ns")
        except SimTimeoutError:
            stuck = ["eth%d: %d frames" % (port, len(self.eth_rx.queues[port]) + bool(self.eth_rx.active[port]))
                     for port in range(NUM_ETH) if not self.eth_rx.port_idle(port)]
            stuck += ["can%d: %d frames" % (bus, len(self.can_rx.queues[bus]) + bool(self.can_rx.active[bus]))
                      for bus in range(NUM_CAN) if self.can_rx.queues[bus] or self.can_rx.active[bus]]
            self.errors.append("receive ports stopped taking frames: %s" % ", ".join(stuck))
            raise AssertionError("\n".join(self.errors))

    async def drain(self, limit_ns=100000, quiet_ns=1000):
        """Waits until every source is idle, every cell is free again and the
        transmit ports have been quiet for quiet_ns."""
        await self.wait_sources()
        start = sim_ns()
        free = None
        while sim_ns() - start < limit_ns:
            await ClockCycles(self.dut.clk, 300)
            quiet = sim_ns() - max(self.last_activity, self.can_tx.last_activity)
            if quiet < quiet_ns:
                continue
            free = await self.read(REG_FREE_CELLS)
            if free == 4096:
                return True
        self.errors.append("not idle %.0f ns after the last frame was sent: FREE_CELLS %s"
                           % (limit_ns, free))
        return False

    # checks

    def received(self):
        return [monitor.frames for monitor in self.monitors], self.can_tx.frames

    @property
    def tx_missing(self):
        return self.model.txdrop_cnt

    async def check_traffic(self, allow_tx_drops=False, eager=False):
        """Compares everything sent since the last check with the model and
        the counters with the model's; returns the list of errors."""
        self.cover_outcomes()
        eth_frames, can_frames = self.received()
        errors, missing = self.board.check_all(
            eth_frames, can_frames, self.model.templates(),
            [self.model.pack_enabled(p) for p in range(NUM_ETH)], eager,
            [monitor.starts for monitor in self.monitors], self.can_tx.starts)
        for egress in range(NUM_PORT):
            for item in missing[egress]:
                self.model.tx_drop(egress, item.outcome, item.outcome.end or 0)
            if missing[egress] and not allow_tx_drops:
                errors.append("egress %d: %d expected frames or PDUs never sent"
                              % (egress, len(missing[egress])))
        errors += await self.check_counters()
        errors += self.check_pacing()
        self.last_tunnel_frames = self.board.tunnel_frames
        self.last_board = self.board
        self.board = Scoreboard()
        for monitor in self.monitors:
            monitor.clear()
        self.can_tx.clear()
        return errors

    async def check_counters(self):
        errors = []
        for egress in range(NUM_PORT):
            value = await self.read(txdrop_cnt_reg(egress))
            if value != self.model.txdrop_cnt[egress]:
                errors.append("TXDROP_CNT[%d] = %d, expected %d (frames or PDUs missing there)"
                              % (egress, value, self.model.txdrop_cnt[egress]))
        for reason in range(1, NUM_REASON):
            value = await self.read(drop_cnt_reg(reason))
            if value != self.model.drop_cnt[reason]:
                errors.append("DROP_CNT[%d] = %d, expected %d" % (reason, value, self.model.drop_cnt[reason]))
        value = await self.read(REG_ACCEPT_CNT)
        if value != self.model.accept_cnt:
            errors.append("ACCEPT_CNT = %d, expected %d" % (value, self.model.accept_cnt))
        return errors

    async def check_drop_log(self):
        """Pops every entry of the drop log and compares them with the
        model's drops since the last call. Sources commit independently and
        the log has a queue for each kind of drop, so the entries are matched
        in order per source and kind. Every drop must have found room in the
        log."""
        errors = []
        drops = self.model.drops[self.logged_drops:]
        self.logged_drops = len(self.model.drops)
        expected = {}
        for drop in drops:
            expected.setdefault((drop.source, self._drop_kind(drop)), deque()).append(drop)
        lost = await self.read(REG_LOG_LOST, check=False)
        if lost != self.log_lost:
            errors.append("LOG_LOST went from %d to %d" % (self.log_lost, lost))
            self.log_lost = lost
        count = await self.read(REG_LOG_COUNT, check=False)
        if count != len(drops):
            errors.append("LOG_COUNT %d for %d drops" % (count, len(drops)))
        now = as_int(self.dut.time_ns)
        for number in range(count):
            await self.write(REG_LOG_POP, 0)
            entry = await self.read(REG_LOG_ENTRY0, check=False)
            time = await self.read(REG_LOG_ENTRY2, check=False) << 32 | await self.read(REG_LOG_ENTRY1, check=False)
            valid, reason, source, state = entry & 1, entry >> 4 & 0xF, entry >> 8 & 0x1F, entry >> 16 & 0x1FFF
            seen = "reason %d (%s), source %d, state %d at %d ns" % (reason, REASON_NAMES[reason % 14], source,
                                                                     state, time)
            if not valid:
                errors.append("log entry %d: not valid" % number)
                continue
            kinds = ("egress",) if reason == RSN_EGR_FULL else ("commit", "ingress")
            queues = [expected[source, kind] for kind in kinds if expected.get((source, kind))]
            queue = next((queue for queue in queues if queue[0].reason == reason), queues[0] if queues else None)
            if not queue:
                errors.append("log entry %d: %s matches no drop" % (number, seen))
                continue
            drop = queue.popleft()
            if reason != drop.reason or state not in drop.state_idx:
                errors.append("log entry %d: %s, expected reason %d (%s), state %s"
                              % (number, seen, drop.reason, REASON_NAMES[drop.reason], drop.state_idx))
            elif not drop.earliest <= time <= now:
                errors.append("log entry %d: %s, outside %d to %d ns" % (number, seen, drop.earliest, now))
        for queue in expected.values():
            for drop in queue:
                errors.append("no log entry for a drop with reason %d (%s) from source %d"
                              % (drop.reason, REASON_NAMES[drop.reason], drop.source))
        self.model.log.clear()
        return errors

    async def check_fresh(self, index):
        """Reads a route's committed freshness through a state read and
        compares it with the model's."""
        await self.command(REG_ST_CMD, st_cmd(ST_OP_READ, index))
        low = await self.expect_read(REG_ST_FRESH0, what="freshness bits 31:0 of state %d" % index)
        high = await self.expect_read(REG_ST_FRESH1, what="freshness bits 63:32 of state %d" % index)
        return high << 32 | low

    @staticmethod
    def _drop_kind(drop):
        if drop.reason == RSN_EGR_FULL:
            return "egress"
        if drop.outcome is not None and drop.outcome.key is None:
            return "ingress"
        return "commit"

    async def read_state_time(self, index):
        """Reads the rate time S of a route state through a state read."""
        await self.command(REG_ST_CMD, st_cmd(ST_OP_READ, index))
        low = await self.read(REG_ST_TIME0)
        high = await self.read(REG_ST_TIME1)
        return high << 32 | low

    def speed_at(self, port, edge):
        """Port speed in Gb/s in the cycle that begins at edge."""
        speed = 10
        for first, written_port, value in self.speed_writes:
            if written_port == port and first <= edge:
                speed = value
        return 10 if speed == 0 or speed > 10 else speed

    def paced_end(self, port, edge, length):
        """Edge, as a fraction, at which a frame of length bytes whose time
        begins at edge has had its time, at the speeds in effect meanwhile,
        and the speeds it saw."""
        ns_per_cycle = 1 + FRAC_STEP / 65536
        bits = (max(length, 60) + 24) * 8
        time = edge
        speeds = [self.speed_at(port, edge)]
        changes = sorted(first for first, written_port, _ in self.speed_writes
                         if written_port == port and first > edge)
        for change in changes:
            span = (change - time) * ns_per_cycle * speeds[-1]
            if span >= bits:
                break
            bits -= span
            time = change
            speed = self.speed_at(port, change)
            if speed != speeds[-1]:
                speeds.append(speed)
        return time + bits / (ns_per_cycle * speeds[-1]), speeds

    def check_pacing(self):
        """The next frame of a port never starts before the previous one has
        had its time on the wire; checked on ports never held back in the
        phase, where a frame starts as soon as it is offered. A frame's time
        may begin one cycle before the cycle of its first beat, and the
        monitors stamp the edge that ends the cycle of a first beat."""
        errors = []
        for port, monitor in enumerate(self.monitors):
            if monitor.stalled:
                continue
            edges = [round(ns * 1000) // CLOCK_PS for ns in monitor.starts]
            for index in range(1, len(edges)):
                length = len(monitor.frames[index - 1])
                end, speeds = self.paced_end(port, edges[index - 1] - 2, length)
                needed = end + 1 - edges[index - 1]
                spacing = edges[index] - edges[index - 1]
                if spacing < needed - 1e-6:
                    errors.append("eth%d: frame %d started %d cycles (%.1f ns) after a %d-byte frame at %s Gb/s, "
                                  "%.1f cycles are needed" % (port, index, spacing,
                                                              monitor.starts[index] - monitor.starts[index - 1],
                                                              length, " then ".join(map(str, speeds)), needed))
                    break
            self.cover("paced frames checked", max(0, len(monitor.starts) - 1))
        return errors

    def cover_outcomes(self):
        for outcome in self.board.outcomes:
            self.cover("%s outcome %s" % (outcome.kind, REASON_NAMES[outcome.reason]))
            destinations = len(outcome.deliveries)
            if destinations > 1:
                self.cover("%s multicast" % outcome.kind)
            if outcome.kind == "pdu" and any(egress >= PORT_ETH0 for egress in outcome.deliveries):
                self.cover("PDU to an Ethernet port")
            if outcome.source >= PORT_ETH0 and outcome.kind == "pdu":
                self.cover("tunnel PDU received")

    def finish(self, errors=()):
        errors = list(self.errors) + list(errors)
        for name, count in sorted(self.coverage.items()):
            self.log.info("cover %s: %d", name, count)
        if errors:
            for error in errors[:40]:
                self.log.error(error)
            raise AssertionError("%d errors, first: %s" % (len(errors), errors[0]))
