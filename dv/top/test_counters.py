import cocotb
from cocotb.triggers import ClockCycles, Timer

from cvy_env import CvyEnv
from cvy_model import RSN_LENGTH, RSN_RX_ERROR, RSN_TUN_FORMAT
from cvy_routes import random_setup
from cvy_scenarios import routed_traffic
from cvy_tables import NUM_CAN
from cvy_traffic import Traffic

NUM_PORT = 20
NUM_REASON = 14
MASK = 0xFFFFFFFF

# banked counter registers, from the interface specification
REG_CNT_SNAP = 0x0900
REG_CNT_STATUS = 0x0904
REG_ROUTE_CNT_CMD = 0x0908
REG_ROUTE_ACCEPT = 0x090C
REG_ROUTE_DROP = 0x0910
REG_SNAP_DROP = 0x0A00
REG_SNAP_ACCEPT = 0x0A40
REG_SNAP_STEP = 0x0A44
REG_SNAP_TXDROP = 0x0A80
REG_SNAP_RX_FRAMES = 0x0B00
REG_SNAP_RX_BYTES = 0x0B80
REG_SNAP_TX_FRAMES = 0x0C00
REG_SNAP_TX_BYTES = 0x0C80
SNAP_BUSY = 1 << 0
ROUTE_BUSY = 1 << 1
# a drop for one of these reasons may be decided before or after the lookup
EITHER_REASONS = (RSN_RX_ERROR, RSN_LENGTH, RSN_TUN_FORMAT)


def global_registers():
    regs = {("drop", reason): REG_SNAP_DROP + 4 * reason for reason in range(1, NUM_REASON)}
    regs["accept"] = REG_SNAP_ACCEPT
    regs["step"] = REG_SNAP_STEP
    for port in range(NUM_PORT):
        regs["txdrop", port] = REG_SNAP_TXDROP + 4 * port
        regs["rx_frames", port] = REG_SNAP_RX_FRAMES + 4 * port
        regs["rx_bytes", port] = REG_SNAP_RX_BYTES + 4 * port
        regs["tx_frames", port] = REG_SNAP_TX_FRAMES + 4 * port
        regs["tx_bytes", port] = REG_SNAP_TX_BYTES + 4 * port
    return regs


class Expected:
    """Counter totals as the specification defines them, taken from the
    frames sent, the model's outcomes and the frames seen on the transmit
    ports."""

    def __init__(self, env):
        self.env = env
        self.rx = [[0, 0] for _ in range(NUM_PORT)]
        self.route = {}
        self.route_either = {}
        self.steps = 0
        model = env.model
        count = model._count

        def counted(outcome):
            count(outcome)
            self.outcome(outcome)

        model._count = counted
        # every frame given to a receive port, the discarded first ones too
        send_eth = env.eth_rx.send
        send_can = env.can_rx.send

        def eth(port, item):
            self.rx[NUM_CAN + port][0] += 1
            self.rx[NUM_CAN + port][1] += len(item.frame)
            return send_eth(port, item)

        def can(bus, frame, *args, **kwargs):
            self.rx[bus][0] += 1
            self.rx[bus][1] += frame.length
            return send_can(bus, frame, *args, **kwargs)

        env.eth_rx.send = eth
        env.can_rx.send = can

    def outcome(self, outcome):
        if outcome.state_idx is None:
            return
        table = self.route_either if outcome.reason in EITHER_REASONS else self.route
        pair = table.setdefault(outcome.state_idx, [0, 0])
        pair[0 if outcome.accepted else 1] += 1

    def totals(self):
        env = self.env
        model = env.model
        totals = {("drop", reason): model.drop_cnt[reason] for reason in range(1, NUM_REASON)}
        totals["accept"] = model.accept_cnt
        totals["step"] = self.steps
        for port in range(NUM_PORT):
            totals["txdrop", port] = model.txdrop_cnt[port]
            totals["rx_frames", port], totals["rx_bytes", port] = self.rx[port]
            if port < NUM_CAN:
                sent = env.can_tx.frames[port]
            else:
                sent = env.monitors[port - NUM_CAN].frames
            totals["tx_frames", port] = len(sent)
            totals["tx_bytes", port] = sum(len(getattr(frame, "data", frame)) for frame in sent)
        return {name: value & MASK for name, value in totals.items()}


class Reader:
    """Snapshots and read-and-clear reads, summed per counter."""

    def __init__(self, env, indices):
        self.env = env
        self.indices = indices
        self.sums = {}
        self.route_sums = {}
        self.snapshots = 0
        self.mid_traffic = 0
        self.errors = []

    def compare(self, totals, route, route_either, story=None):
        """Errors of the reads against expected totals and route counts. A
        route's uncertain drops may be counted or not."""
        errors = list(self.errors)
        for name, total in totals.items():
            got = self.sums.get(name, 0)
            if got != total:
                errors.append("%s: reads sum to %d, expected %d" % (name, got, total))
        for index in self.indices:
            certain = route.get(index, [0, 0])
            either = route_either.get(index, [0, 0])
            got = self.route_sums.get(index, [0, 0])
            if got[0] != certain[0] + either[0] or not certain[1] <= got[1] <= certain[1] + either[1]:
                text = "route %d: reads sum to %s, expected %s plus up to %s drops" % (index, got, certain, either)
                if story:
                    text += " (%s)" % story(index)
                errors.append(text)
        return errors

    async def wait_idle(self, limit=2000):
        for _ in range(limit):
            data, _ = await self.env.access(False, REG_CNT_STATUS)
            if not data & (SNAP_BUSY | ROUTE_BUSY):
                return
        self.errors.append("CNT_STATUS stayed busy")

    async def snapshot(self):
        _, error = await self.env.access(True, REG_CNT_SNAP, 1)
        if error:
            self.errors.append("CNT_SNAP refused")
        self.snapshots += 1
        await self.wait_idle()

    async def read_all(self):
        for name, address in global_registers().items():
            data, error = await self.env.access(False, address)
            if error:
                self.errors.append("read 0x%04x: pslverr" % address)
            self.sums[name] = (self.sums.get(name, 0) + data) & MASK
        for index in self.indices:
            _, error = await self.env.access(True, REG_ROUTE_CNT_CMD, index)
            if error:
                self.errors.append("ROUTE_CNT_CMD %d refused" % index)
            await self.wait_idle()
            accept, _ = await self.env.access(False, REG_ROUTE_ACCEPT)
            drop, _ = await self.env.access(False, REG_ROUTE_DROP)
            pair = self.route_sums.setdefault(index, [0, 0])
            pair[0] += accept
            pair[1] += drop

    async def refusals(self):
        """A snapshot written in the transfer after another one is refused,
        because the swap alone takes longer than a transfer."""
        await self.env.access(True, REG_CNT_SNAP, 1)
        self.snapshots += 1
        _, error = await self.env.access(True, REG_CNT_SNAP, 1)
        if not error:
            self.errors.append("snapshot during a snapshot taken")
        await self.wait_idle()
        await self.read_all()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_counters(dut):
    """Snapshots while traffic runs; the reads of every counter add up to the
    totals of the model and of the ports."""
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    expected = Expected(env)
    await env.start()

    await random_setup(env, traffic, flush_ns=1500, exact_count=60, tern_count=12, crowded=4)

    reader = Reader(env, [])
    await routed_traffic(env, traffic, eth_frames=40, can_frames=10, eth_gap=(3, 12), can_gap=(100, 600))
    for _ in range(4):
        await Timer(rng.randrange(3000, 8000), unit="ns")
        await reader.snapshot()
        reader.indices = sorted(set(expected.route) | set(expected.route_either))
        await reader.read_all()
    reader.mid_traffic = sum(reader.sums.values()) + sum(sum(pair) for pair in reader.route_sums.values())
    await env.pulse_time_step()
    expected.steps += 1
    await env.drain()
    await ClockCycles(dut.clk, 400)

    # two snapshots bring out what is left in either bank
    reader.indices = sorted(set(expected.route) | set(expected.route_either) | {0, 4183})
    await reader.refusals()
    await reader.snapshot()
    await reader.read_all()

    # transmit drops reach the model in the traffic check, which then clears
    # the frames seen on the transmit ports
    sent = {name: value for name, value in expected.totals().items() if name[0] in ("tx_frames", "tx_bytes")}
    errors = await env.check_traffic()
    totals = expected.totals()
    totals.update(sent)
    errors += reader.compare(totals, expected.route, expected.route_either)
    # the traffic must have reached every kind of counter
    for kind in ("rx_frames", "rx_bytes", "tx_frames", "tx_bytes"):
        if not any(totals[kind, port] for port in range(NUM_PORT)):
            errors.append("no %s counted anywhere" % kind)
    if not totals["accept"] or not any(pair[0] for pair in expected.route.values()):
        errors.append("no accepted outcome")
    if not reader.mid_traffic:
        errors.append("no count was read while traffic ran")
    dut._log.info("%d snapshots, %d routes read, %d counts read while traffic ran", reader.snapshots,
                  len(reader.indices), reader.mid_traffic)
    env.finish(errors)
