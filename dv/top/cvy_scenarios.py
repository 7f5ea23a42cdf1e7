import random

from cocotb.triggers import ClockCycles

from cvy_env import NUM_ETH, CvyEnv
from cvy_frames import Pdu, build_tunnel_payload
from cvy_model import (NUM_REASON, REG_ACCEPT_CNT, REG_ID, REG_IRQ_STATUS, REG_LOG_COUNT,
                       REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2, REG_LOG_LOST, REG_LOG_POP,
                       REG_ST_GEN, REG_TBL_HASH, REG_VERSION, RW_REGISTERS, TUN_CTRL_ETYPE_EN,
                       delay_reg, drop_cnt_reg, txdrop_cnt_reg)
from cvy_release import UnitWatch, mac_unit_present
from cvy_routes import Routes, configure_tunnels, random_template
from cvy_tables import NUM_CAN, NUM_PORT, PORT_ETH0, Action, can_key, eth_key
from cvy_traffic import CYCLES_PER_NS, STD_IDS, LineRate, Security, Traffic, can_bus_ns, wire_ns

ETYPE = 0x88B5
# bus field of a CAN key
KEY_BUS_MASK = 0xF << 30


def random_ready(rng, share):
    while True:
        yield rng.random() < share


def bursty_ready(rng):
    while True:
        ready = rng.random() < 0.5
        for _ in range(rng.randrange(1, 200)):
            yield ready


def seeded(rng):
    return random.Random(rng.getrandbits(32))


async def routed_traffic(env, traffic, eth_frames, can_frames, eth_gap, can_gap):
    """Queues random traffic on every port at once; the gaps keep the load
    below what the slowest egress drains."""
    rng = env.rng
    for port in range(NUM_ETH):
        for _ in range(eth_frames):
            roll = rng.random()
            if roll < 0.02:
                frame, error = traffic.short_frame(), False
            elif roll < 0.03:
                frame, error = traffic.long_frame(), False
            else:
                frame, error = traffic.eth_frame(), roll < 0.05
            env.send_eth(port, frame, error=error, gap=rng.randrange(*eth_gap) * (len(frame) // 8 + 1))
    for bus in range(NUM_CAN):
        for _ in range(can_frames):
            frame = traffic.can_frame(bad_beats=rng.random() < 0.03)
            env.send_can(bus, frame, gap=rng.randrange(*can_gap))


async def check_reset_values(env, skip=()):
    for address in sorted(RW_REGISTERS):
        if address not in skip:
            await env.expect_read(address, what="reset value")
    for address in (REG_ID, REG_VERSION, REG_IRQ_STATUS, REG_ST_GEN, REG_TBL_HASH, REG_ACCEPT_CNT,
                    REG_LOG_COUNT, REG_LOG_LOST, REG_LOG_POP, REG_LOG_ENTRY0, REG_LOG_ENTRY1,
                    REG_LOG_ENTRY2):
        await env.expect_read(address, what="reset value")
    for reason in range(1, NUM_REASON):
        await env.expect_read(drop_cnt_reg(reason), what="reset value")
    for egress in range(NUM_PORT):
        await env.expect_read(txdrop_cnt_reg(egress), what="reset value")


def measure(env, name, text, limit=None, unit="cycles"):
    line = "MEASURE %s %s" % (name, text)
    if unit:
        line += " " + unit
    if limit is not None:
        line += " limit=%s" % limit
    env.log.info(line)
    return line


def summary(values):
    if not values:
        return "count=0"
    ordered = sorted(values)
    return "max=%d min=%d median=%d count=%d" % (ordered[-1], ordered[0], ordered[len(ordered) // 2],
                                                 len(ordered))


def release_figures(copies):
    """Release errors, with the copies past the bound of the specification
    (outside), past one cycle plus one per frame due together (strict), and
    those around which a load limit was passed (beyond)."""
    outside = sum(copy.error < 0 or (copy.error > copy.allowed and not copy.beyond) for copy in copies)
    strict = sum(copy.error < 0 or copy.error > copy.strict for copy in copies)
    beyond = sum(copy.beyond for copy in copies)
    return "%s outside=%d strict_outside=%d beyond_limits=%d" % (summary([copy.error for copy in copies]), outside,
                                                                  strict, beyond)


class LoadBench:
    """Environment, routes and line-rate sources for the load tests."""

    def __init__(self, dut, pack_mask=0xF, flush_ns=1500):
        self.dut = dut
        self.env = CvyEnv(dut)
        self.rng = self.env.rng
        self.traffic = Traffic(self.rng)
        self.routes = Routes(self.env, self.traffic)
        self.pack_mask = pack_mask
        self.flush_ns = flush_ns
        self.watch = None
        self.security = None
        self.mac = mac_unit_present(dut)
        self.next_state = 1000

    async def start(self):
        env = self.env
        await env.start()
        templates = [random_template(self.rng, udp=False, vlan=False) for _ in range(NUM_ETH)]
        await configure_tunnels(env, templates, self.pack_mask, self.flush_ns, decap=TUN_CTRL_ETYPE_EN,
                                etype=ETYPE)
        self.watch = UnitWatch(env)

    def state(self):
        self.next_state += 1
        return self.next_state

    async def secure(self, profile=1, key_index=1):
        """Security profile with a 128-bit MAC and 32 freshness bits."""
        self.security = Security(self.env)
        await self.security.profile(profile, mac_len=16, fresh_len=4, fresh_bits=32, window=1 << 20)
        await self.security.key(key_index, bytes(self.rng.getrandbits(8) for _ in range(16)))

    def action(self, dest, delay_class=None, secured=False, eth_class=None):
        action = Action(dest=dest, delayed=int(delay_class is not None), delay_class=delay_class or 0,
                        eth_class=self.rng.randrange(4) if eth_class is None else eth_class,
                        state_idx=self.state())
        if secured:
            action.sec_prof, action.key_idx, action.data_id = 1, 1, self.rng.getrandbits(16)
        return action

    async def eth_route(self, port, ethertype, action):
        await self.routes.exact(eth_key(PORT_ETH0 + port, 0, ethertype), action)

    async def bus_route(self, port, bus, action, index):
        """Ternary entry for every PDU of one bus in the tunnel frames of a port."""
        await self.routes.ternary(index, can_key(PORT_ETH0 + port, bus, 0, 0), KEY_BUS_MASK, action)

    async def set_delays(self, values):
        for delay_class, value in enumerate(values):
            await self.env.write(delay_reg(delay_class), value)

    def plain_frame(self, ethertype, size=64):
        return self.traffic.eth_frame(size=size, tags=0, udp=False, ethertype=ethertype)

    def tunnel(self, pdus):
        return self.traffic.tunnel_frame(build_tunnel_payload(pdus), False, ETYPE, 0)

    def pdu(self, bus, length, actions=None, fdf=None):
        """A PDU with a standard identifier; its data is secured when the
        route of its bus is."""
        traffic = self.traffic
        fdf = int(length > 8) if fdf is None else fdf
        action = None if actions is None else actions.get(bus)
        if action is not None and action.sec_prof:
            payload = length - 20
            data = self.security.data(action, (traffic.tag() + bytes(payload))[:payload])
        else:
            data = (traffic.tag() + bytes(self.rng.getrandbits(8) for _ in range(length)))[:length]
        return Pdu(bus, 0, self.rng.choice(STD_IDS), fdf, 0, 0, traffic.new_stamp() & 0xFFFFFFFF, data)

    def line_rate(self, port, frames, gbps=10):
        """Queues frames on a port back to back at the line rate; returns
        (length, outcomes) of each frame."""
        pacer = LineRate(gbps)
        sent = []
        for frame in frames:
            sent.append((len(frame), self.env.send_eth(port, frame, gap=pacer.gap(frame))))
        return sent

    async def can_bus(self, bus, frames, offset_ns, mbps=8):
        """Frames on one bus each one bus time after the previous one, the
        first offset_ns from now."""
        await ClockCycles(self.dut.clk, max(1, int(offset_ns * CYCLES_PER_NS)))
        outcomes = []
        for frame in frames:
            beats = max(1, (frame.length + 7) // 8)
            gap = max(0, int(can_bus_ns(frame.length, mbps) * CYCLES_PER_NS) - beats)
            outcomes.append(self.env.send_can(bus, frame, gap=gap))
        return outcomes

    @staticmethod
    def offered_gbps(sent):
        """Rate of one port from the start of its first frame to the start
        of its last, counted in wire time."""
        starts = [outcomes[0].start for _, outcomes in sent if outcomes and outcomes[0].start is not None]
        if len(starts) < 2 or starts[-1] == starts[0]:
            return 0.0
        wire = sum(wire_ns(length) for length, _ in sent[:len(starts) - 1])
        return 10 * wire / (starts[-1] - starts[0])
