import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cvy_env import NUM_ETH, CvyEnv, as_int, sim_cycle, time_after
from cvy_model import (IRQ_ALL, IRQ_TIME_STEP, RATE_BYTES, RATE_INTERVAL, RATE_PDUS, REG_IRQ_ENABLE,
                       REG_IRQ_STATUS, REG_RATE_BURST, REG_RATE_COST, REG_RATE_MODE, REG_TUN_CTRL,
                       TUN_CTRL_ETYPE_EN, rate_reg)
from cvy_release import Release, cycle_of
from cvy_routes import configure_tunnels, random_template
from cvy_tables import PORT_ETH0, Action
from cvy_traffic import Traffic

NS = 1 << 16
ETYPE = 0x88B5
HELD_CLASS = 7
PACKED = 0b1100
# path: (source kind, ingress, default route, egress)
PATHS = {
    "CAN to CAN": ("can", 0, 0, 8),
    "eth to eth": ("eth", 0, PORT_ETH0 + 0, PORT_ETH0 + 1),
    "tunnel to CAN": ("tunnel", 2, 20 + 2, 12),
    "CAN to tunnel": ("can", 4, 4, PORT_ETH0 + 2),
}
# frames held at the step, one per egress
HELD = {
    "CAN to CAN": [("can", bus, bus, 8 + bus) for bus in range(4)],
    "eth to eth": [("eth", 0, PORT_ETH0 + 0, PORT_ETH0 + 1)],
    "tunnel to CAN": [("tunnel", 2, 20 + 2, 12)],
}
# rate-limited routes: (kind, ingress, default route, egress, profile)
RATED = [("can", 6, 6, 13, 1), ("can", 7, 7, 14, 2), ("eth", 3, PORT_ETH0 + 3, PORT_ETH0 + 2, 3)]


async def wait_cycle(env, cycle):
    while sim_cycle() < cycle:
        await RisingEdge(env.dut.clk)


class TimeStep:
    def __init__(self, env, traffic):
        self.env = env
        self.rng = env.rng
        self.traffic = traffic
        self.release = Release(env, traffic, PATHS, ETYPE)
        self.errors = self.release.errors

    async def setup(self):
        env, rng = self.env, self.rng
        release = self.release
        await release.calibrate(rounds=2)
        await env.write(REG_TUN_CTRL, PACKED | TUN_CTRL_ETYPE_EN)
        for path, routes in HELD.items():
            for kind, ingress, index, egress in routes:
                await release.routes.default(index, Action(dest=1 << egress, delayed=1, delay_class=HELD_CLASS,
                                                           state_idx=100 + index))
        await release.routes.default(5, Action(dest=1 << (PORT_ETH0 + 3), state_idx=105))
        # the frame in flight at the step has an egress of its own
        await release.routes.default(PORT_ETH0 + 1, Action(dest=1 << PORT_ETH0, delayed=1,
                                                           delay_class=HELD_CLASS, state_idx=117))
        profiles = {1: (RATE_INTERVAL, rng.randrange(800, 3000) * NS + rng.getrandbits(16), 0),
                    2: (RATE_PDUS, rng.randrange(300, 900) * NS, rng.randrange(1000, 3000)),
                    3: (RATE_BYTES, rng.randrange(NS, 4 * NS), rng.randrange(500, 3000))}
        for number, (mode, cost, burst) in profiles.items():
            await env.write(rate_reg(number, REG_RATE_MODE), mode)
            await env.write(rate_reg(number, REG_RATE_COST), cost)
            await env.write(rate_reg(number, REG_RATE_BURST), burst)
        for kind, ingress, index, egress, profile in RATED:
            await release.routes.default(index, Action(dest=1 << egress, rate_prof=profile, state_idx=100 + index))

    def rated_traffic(self, count):
        """Frames on the rate-limited routes, CAN ones stamped with the
        current time."""
        env, rng, traffic = self.env, self.rng, self.traffic
        now = as_int(env.dut.time_ns)
        for kind, ingress, _, _, _ in RATED:
            stamp = now
            for _ in range(count):
                if kind == "can":
                    stamp += rng.randrange(0, 2500)
                    frame = traffic.can_frame(fdf=0, dlc=rng.randrange(9))
                    frame.stamp = stamp
                    env.send_can(ingress, frame, gap=rng.randrange(0, 1500))
                else:
                    env.send_eth(ingress, traffic.eth_frame(size=rng.randrange(60, 400), udp=False, tags=0),
                                 gap=rng.randrange(0, 800))

    def held_traffic(self):
        held = []
        for path, routes in HELD.items():
            for kind, ingress, index, egress in routes:
                self.release.paths["held"] = (kind, ingress, index, egress)
                for outcome in self.release.send("held", long_frame=True):
                    held.append((path, outcome, egress))
        del self.release.paths["held"]
        return held

    def open_tunnel_frames(self):
        """PDUs that wait in the packers of ports 2 and 3."""
        env, traffic = self.env, self.traffic
        packed = []
        for bus, egress in ((4, PORT_ETH0 + 2), (5, PORT_ETH0 + 3)):
            for _ in range(3):
                packed.append((env.send_can(bus, traffic.can_frame(fdf=0, dlc=self.rng.randrange(9))), egress))
        return packed

    async def step(self, jump_to, label):
        """A time step with frames held, tunnel frames open and a frame in
        flight, then rate-limited traffic in the new time base."""
        env, rng = self.env, self.rng
        release = self.release
        self.rated_traffic(4)
        await env.wait_sources()
        held = self.held_traffic()
        packed = self.open_tunnel_frames()
        await env.wait_sources()
        await ClockCycles(env.dut.clk, 600)
        await env.write(REG_IRQ_STATUS, IRQ_ALL)
        await env.write(REG_IRQ_ENABLE, IRQ_TIME_STEP)

        # a long frame whose last beat comes just before the step
        await RisingEdge(env.dut.clk)
        ns, frac, cycle = env.time_now()
        lead = 400
        frame = self.traffic.eth_frame(size=rng.randrange(900, 1200), udp=False, tags=0)
        in_flight = env.send_eth(1, frame, at=time_after(ns, frac, lead))[0]
        last_beat = cycle + lead + 3 * ((len(frame) + 7) // 8 - 1)
        await wait_cycle(env, last_beat + rng.randrange(0, 4))
        if as_int(env.dut.irq):
            self.errors.append("%s: irq high before the time step" % label)
        step_cycle = await env.pulse_time_step(None if jump_to is None else jump_to % (1 << 64))
        env.cover("time step " + label)
        await ClockCycles(env.dut.clk, 3)
        if not as_int(env.dut.irq):
            self.errors.append("%s: irq low after the time step with TIME_STEP enabled" % label)
        status = await env.read(REG_IRQ_STATUS)
        if not status & IRQ_TIME_STEP:
            self.errors.append("%s: IRQ_STATUS 0x%x without TIME_STEP after a step" % (label, status))
        await env.write(REG_IRQ_STATUS, IRQ_TIME_STEP)
        status = await env.read(REG_IRQ_STATUS)
        if status & IRQ_TIME_STEP:
            self.errors.append("%s: TIME_STEP still set after it was cleared" % label)
        await env.write(REG_IRQ_ENABLE, 0)

        await ClockCycles(env.dut.clk, 200)
        self.rated_traffic(6)
        # frames released by a step leave in an order the specification leaves free
        for _, outcome, _ in held:
            outcome.due = None
        in_flight.due = None
        await env.drain(limit_ns=60000)
        self.errors.extend(await env.check_traffic())

        if in_flight.end_cycle is None or in_flight.end_cycle >= step_cycle:
            self.errors.append("%s: test construction, the frame meant to be in flight ended at cycle %s, "
                               "the step came at %d" % (label, in_flight.end_cycle, step_cycle))
        else:
            env.cover("frame stamped before the step and committed around it")
        late = []
        for path, outcome, egress in held + [("eth to eth", in_flight, PORT_ETH0 + 0)]:
            late.append(release.judge(path, outcome, egress, due=step_cycle, what="time step"))
        env.log.info("%s: held frames sent %s cycles after the step", label, late)
        for outcome, egress in packed:
            item = outcome.expected.get(egress)
            if item is None or item.tx_start is None:
                self.errors.append("%s: PDU of an open tunnel frame never sent" % label)
                continue
            late = cycle_of(item.tx_start) - step_cycle
            bound = release.latency["CAN to tunnel"][1] + 1
            if late < 0:
                self.errors.append("%s: open tunnel frame sent %d cycles before the step" % (label, -late))
            elif late > bound:
                self.errors.append("%s: open tunnel frame sent %d cycles after the step, at most %d allowed"
                                   % (label, late, bound))
        env.cover("held frames released at a step", len(held))

        # a delayed frame after the step waits its full delay in the new time base
        after = self.held_traffic()
        await env.drain(limit_ns=60000)
        self.errors.extend(await env.check_traffic())
        for path, outcome, egress in after:
            release.judge(path, outcome, egress)
        await self.check_rate_state(label)

    async def check_rate_state(self, label):
        env = self.env
        for _, _, index, _, _ in RATED:
            state = 100 + index
            value = await env.read_state_time(state)
            if value != env.model.state[state].time:
                self.errors.append("%s: state %d rate time 0x%016x, expected 0x%016x"
                                   % (label, state, value, env.model.state[state].time))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_time_steps(dut):
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    templates = [random_template(rng, udp=False) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=0, flush_ns=1000000, decap=TUN_CTRL_ETYPE_EN, etype=ETYPE)
    # start the time base far from zero, so that a backward step stays positive
    await env.pulse_time_step(rng.getrandbits(52) + (1 << 40))
    steps = TimeStep(env, traffic)
    await steps.setup()

    await RisingEdge(dut.clk)
    now = as_int(dut.time_ns)
    await steps.step(now - rng.randrange(200000, 5000000), "backward")
    await RisingEdge(dut.clk)
    now = as_int(dut.time_ns)
    # beyond 2^47 ns the stored times compare as if in the future
    await steps.step(now + (1 << 47) + rng.getrandbits(40), "forward past 39 hours")
    await RisingEdge(dut.clk)
    await steps.step(None, "without a jump")
    await RisingEdge(dut.clk)
    now = as_int(dut.time_ns)
    await steps.step(now + rng.randrange(1000, 100000), "forward")
    env.cover("epoch after the steps", env.epoch)
    env.finish(steps.errors)
