import itertools

import cocotb
from cocotb.triggers import ClockCycles

from cvy_env import CvyEnv
from cvy_release import UnitWatch, cycle_of
from cvy_routes import Routes
from cvy_scenarios import measure, summary
from cvy_tables import PORT_ETH0, Action, eth_key
from cvy_traffic import Traffic

OUT_PORT = 1
EGRESS = PORT_ETH0 + OUT_PORT
IN_PORTS = (0, 2, 3)
# EtherType of the route of each class
CLASS_TYPES = (0x88F7, 0x86DD, 0x1234, 0x22F0)
QUEUE_FRAMES = 32
# frames that can start ahead of a class 3 frame after it entered its queue:
# the frame being sent, whose first beat may still be on its way, and one
# frame fetched ahead of it
AHEAD_LIMIT = 2
LOAD_FRAMES = 96
HIGH_EVERY = 12


class ClassBench:
    def __init__(self, dut):
        self.env = CvyEnv(dut)
        self.rng = self.env.rng
        self.traffic = Traffic(self.rng)
        self.errors = []
        self.watch = None
        self.sent = []

    async def start(self):
        env = self.env
        await env.start()
        routes = Routes(env, self.traffic)
        for port in IN_PORTS:
            for eth_class, ethertype in enumerate(CLASS_TYPES):
                action = Action(dest=1 << EGRESS, eth_class=eth_class, state_idx=self.traffic.state_index())
                await routes.exact(eth_key(PORT_ETH0 + port, 0, ethertype), action)
        self.watch = UnitWatch(env)

    def send(self, port, eth_class, gap=0):
        frame = self.traffic.eth_frame(size=60, tags=0, udp=False, ethertype=CLASS_TYPES[eth_class])
        outcome, = self.env.send_eth(port, frame, gap=gap)
        self.sent.append((port, eth_class, outcome))
        return outcome

    def stall(self, stalled):
        self.env.set_eth_ready(OUT_PORT, itertools.repeat(False) if stalled else None)

    def classes_sent(self):
        """Classes of the frames the port sent, in the order sent."""
        order = sorted((outcome.expected[EGRESS].tx_start, eth_class) for _, eth_class, outcome in self.sent
                       if EGRESS in outcome.expected and outcome.expected[EGRESS].tx_start is not None)
        return [eth_class for _, eth_class in order]

    def finish(self):
        self.env.finish(self.errors + self.watch.errors)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_class3_under_load(dut):
    """Ports 0, 2 and 3 each send a 60-byte frame every 24 cycles to port 1
    on class 0 routes, five times its line rate, and every twelfth frame of
    port 0 takes a class 3 route. A class 3 frame waits for at most the
    frame being sent and one frame fetched ahead of it."""
    bench = ClassBench(dut)
    env = bench.env
    await bench.start()
    for number in range(LOAD_FRAMES):
        for port in IN_PORTS:
            high = port == 0 and number % HIGH_EVERY == HIGH_EVERY - 1
            bench.send(port, 3 if high else 0)
    await env.drain()
    bench.errors += await env.check_traffic(allow_tx_drops=True)

    # frames that started on the port between the class 3 frame's enqueue and its own start
    starts = sorted((cycle_of(outcome.expected[EGRESS].tx_start), eth_class) for _, eth_class, outcome in bench.sent
                    if outcome.expected[EGRESS].tx_start is not None)
    ahead_counts = []
    for port, eth_class, outcome in bench.sent:
        if eth_class != 3:
            continue
        item = outcome.expected[EGRESS]
        if item.tx_start is None:
            bench.errors.append("class 3 frame ending at %s never sent on eth%d" % (outcome.end, OUT_PORT))
            continue
        enqueued = outcome.enq.get(EGRESS)
        if enqueued is None:
            bench.errors.append("class 3 frame ending at %s never seen entering its queue" % outcome.end)
            continue
        start = cycle_of(item.tx_start)
        ahead = [other for cycle, other in starts if enqueued <= cycle < start]
        ahead_counts.append(len(ahead))
        if len(ahead) > AHEAD_LIMIT:
            bench.errors.append("class 3 frame entering its queue in cycle %d started in cycle %d after %d "
                                "frames of classes %s, at most %d allowed"
                                % (enqueued, start, len(ahead), ahead, AHEAD_LIMIT))
    low = [outcome for _, eth_class, outcome in bench.sent if eth_class == 0]
    dropped = sum(outcome.expected[EGRESS].tx_start is None for outcome in low)
    measure(env, "class3_frames_ahead", summary(ahead_counts), limit=AHEAD_LIMIT, unit="frames")
    env.log.info("class 0 frames: %d sent, %d dropped as egress full", len(low) - dropped, dropped)
    if not dropped:
        bench.errors.append("test construction: no class 0 frame found its queue full")
    env.cover("class 0 frames dropped at a full queue", dropped)
    bench.finish()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_order_after_stall(dut):
    """Port 1 stalled while 60 frames of mixed classes arrive for it. When it
    resumes, only the frame it was sending and one frame fetched ahead can
    leave out of class order, and the rest leave class 3 first."""
    bench = ClassBench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    bench.stall(True)
    classes = [eth_class for eth_class in range(4) for _ in range(15)]
    rng.shuffle(classes)
    for number, eth_class in enumerate(classes):
        bench.send(IN_PORTS[number % len(IN_PORTS)], eth_class, gap=rng.randrange(0, 30))
    await env.wait_sources()
    await ClockCycles(dut.clk, 500)
    bench.stall(False)
    await env.drain()
    bench.errors += await env.check_traffic()

    order = bench.classes_sent()
    env.log.info("classes in arrival order: %s", " ".join(map(str, classes)))
    env.log.info("classes as sent after the stall: %s", " ".join(map(str, order)))
    for index in range(AHEAD_LIMIT + 1, len(order)):
        if order[index] > order[index - 1]:
            bench.errors.append("frame %d sent after the stall has class %d, after one of class %d; classes "
                                "as sent: %s" % (index, order[index], order[index - 1],
                                                 " ".join(map(str, order[:12]))))
            break
    measure(env, "order_after_stall", "first classes %s" % " ".join(map(str, order[:8])), unit=None)
    bench.finish()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_stalled_queue_depth(dut):
    """A stalled port fed 40 frames of one class keeps the 32 frames of the
    class queue, the frame it is sending and at most one frame fetched
    ahead. The others are dropped as egress full and counted."""
    bench = ClassBench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    eth_class = rng.randrange(4)
    bench.stall(True)
    outcomes = [bench.send(0, eth_class) for _ in range(40)]
    await env.wait_sources()
    await ClockCycles(dut.clk, 500)
    bench.stall(False)
    await env.drain()
    bench.errors += await env.check_traffic(allow_tx_drops=True)

    sent = [outcome.expected[EGRESS].tx_start is not None for outcome in outcomes]
    count = sum(sent)
    if not QUEUE_FRAMES + 1 <= count <= QUEUE_FRAMES + 2:
        bench.errors.append("stalled eth%d sent %d of 40 class %d frames afterwards, expected %d or %d"
                            % (OUT_PORT, count, eth_class, QUEUE_FRAMES + 1, QUEUE_FRAMES + 2))
    if sent != [True] * count + [False] * (40 - count):
        bench.errors.append("frames kept by the stalled port are not the first ones to arrive: %s"
                            % "".join("s" if flag else "d" for flag in sent))
    measure(env, "stalled_queue_depth", "class=%d sent=%d dropped=%d" % (eth_class, count, 40 - count),
            limit="%d to %d" % (QUEUE_FRAMES + 1, QUEUE_FRAMES + 2), unit="frames")
    bench.errors += await env.check_drop_log()
    bench.finish()
