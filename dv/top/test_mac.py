import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cvy_env import NUM_ETH, CvyEnv, REASON_NAMES
from cvy_frames import build_tunnel_payload
from cvy_model import (IRQ_KEY_DONE, REG_ACCEPT_CNT, REG_IRQ_STATUS, REG_ST_CMD, REG_ST_FRESH0,
                       REG_ST_FRESH1, REG_TBL_CMD, RSN_FRESHNESS, RSN_INVALID_KEY, RSN_MAC, RSN_NONE,
                       RSN_REPLACED, RSN_RX_ERROR, RSN_SHORT_SECURED, ST_OP_INIT, TBL_OP_WRITE,
                       TBL_TGT_EXACT, TUN_CTRL_ETYPE_EN, TUN_CTRL_UDP_EN, Drop, drop_cnt_reg, st_cmd,
                       tbl_cmd)
from cvy_routes import Routes, Sender, configure_tunnels, random_template
from cvy_secure import FRESH_MASK
from cvy_tables import PORT_ETH0, can_key
from cvy_traffic import Traffic

DECAP = TUN_CTRL_ETYPE_EN | TUN_CTRL_UDP_EN
ETYPE = 0x88B5
UDP_PORT = 49152


def random_key(rng):
    return bytes(rng.getrandbits(8) for _ in range(16))


class Bench:
    """A started block with tunnels in both encapsulations and helpers for
    secured routes on exact keys."""

    def __init__(self, dut):
        self.env = CvyEnv(dut)
        self.rng = self.env.rng
        self.traffic = Traffic(self.rng)
        self.routes = None
        self.errors = []
        self.construction = []
        self.next_state = 100

    async def start(self, pack_mask=0, early_key=None):
        """early_key (index, key) is loaded before INIT_DONE, which the block
        must refuse."""
        env, rng = self.env, self.rng
        if early_key is None:
            await env.start()
        else:
            await env.reset()
            env.model.init_done = False
            await env.load_key(*early_key)
            await env.wait_init()
            env.model.init_done = True
            await env.sacrifice()
        templates = [random_template(rng, udp=port % 2 == 1) for port in range(NUM_ETH)]
        await configure_tunnels(env, templates, pack_mask=pack_mask, flush_ns=1000, decap=DECAP)
        self.routes = Routes(env, self.traffic)

    async def route(self, key, sec_prof, key_idx, key_bytes, fresh, dest=None):
        """A secured exact route on its own state; returns its sender."""
        rng = self.rng
        if dest is None:
            dest = 1 << rng.randrange(16) if rng.random() < 0.6 else 1 << (PORT_ETH0 + rng.randrange(NUM_ETH))
        action = self.traffic.action("pdu", dest=dest, state=False, secure=False)
        action.sec_prof, action.key_idx = sec_prof, key_idx
        action.state_idx = self.next_state
        self.next_state += 1
        await self.routes.exact(key, action, fresh=fresh)
        return Sender(rng, key_bytes, action, self.env.model.sec_profile(sec_prof), fresh)

    def stamp(self):
        return self.traffic.new_stamp()

    def send_can(self, bus, ident, sender, kind="good", value=None, length=None, gap=0):
        frame = sender.can_frame(ident, 0, self.stamp(), kind, length, value)
        return self.env.send_can(bus, frame, gap)

    def send_tunnel(self, port, items, udp=None, gap=0, error=False, pad=0):
        """items: (bus, ident, sender, kind, value, length) for each PDU."""
        stamp = self.stamp()
        pdus = [sender.pdu(bus, ident, 0, stamp, kind, length, value)
                for bus, ident, sender, kind, value, length in items]
        return self.send_pdus(port, pdus, udp, gap, error, pad)

    def send_pdus(self, port, pdus, udp=None, gap=0, error=False, pad=0):
        rng = self.rng
        udp = rng.random() < 0.5 if udp is None else udp
        frame = self.traffic.tunnel_frame(build_tunnel_payload(pdus), udp, ETYPE, UDP_PORT,
                                          tags=rng.choice((0, 1)), pad=pad)
        self.env.cover("secured tunnel frame, %s" % ("UDP" if udp else "EtherType"))
        return self.env.send_eth(port, frame, gap=gap, error=error)

    def expect(self, what, outcomes, reasons):
        """Checks that the test built the case it means to: the model's
        reasons for the outcomes."""
        seen = [outcome.reason for outcome in outcomes]
        if seen != list(reasons):
            self.construction.append("test construction, %s: model gives %s, meant %s"
                                     % (what, [REASON_NAMES[r] for r in seen],
                                        [REASON_NAMES[r] for r in reasons]))
        for reason in reasons:
            self.env.cover("%s: %s" % (what, REASON_NAMES[reason]))

    async def check(self, states=(), allow_tx_drops=False):
        env = self.env
        await env.drain()
        self.errors += await env.check_traffic(allow_tx_drops=allow_tx_drops)
        self.errors += await env.check_drop_log()
        for index in states:
            await env.check_fresh(index)

    def finish(self):
        for error in self.construction:
            self.env.log.error(error)
        self.env.finish(self.construction + self.errors)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_window_and_wrap(dut):
    """Freshness low bits wrapping past multiples of 2^F and 2^64, and
    V - L equal to the window and one more."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(1, 4, 1, 8, 20)
    await env.set_sec_profile(2, 3, 0, 0, 1)
    await env.set_sec_profile(3, 16, 4, 32, 0xFFFFFFFF)
    await env.set_sec_profile(4, 8, 1, 4, 16)
    await env.set_sec_profile(5, 5, 2, 12, 0xFFF)
    await env.set_sec_profile(6, 3, 1, 8, 0)
    key = random_key(rng)
    await env.load_key(11, key)

    starts = {1: 0x1000000F8 | rng.getrandbits(20) << 40, 2: FRESH_MASK - 1, 3: 0x7FFFFFFF0,
              4: 0x3E + (rng.getrandbits(30) << 8), 5: FRESH_MASK - 0x802, 6: rng.getrandbits(64)}
    senders = {}
    for profile, fresh in starts.items():
        senders[profile] = await bench.route(can_key(2, 0, 0, 0x100 + profile), profile, 11, key, fresh)
    tunnel = await bench.route(can_key(PORT_ETH0 + 1, 9, 0, 0x101), 1, 11, key, starts[1])

    # (relative value, MAC good, meant outcome) from the route's start, in order
    plans = {
        1: [(8, True, RSN_NONE), (8 + 20, True, RSN_NONE), (8 + 20 + 21, True, RSN_FRESHNESS),
            (8 + 20 + 20, True, RSN_NONE), (48 + 256, True, RSN_FRESHNESS), (48 + 1, False, RSN_MAC),
            (48 + 2, True, RSN_NONE), (48 + 2, True, RSN_FRESHNESS)],
        2: [(1, True, RSN_NONE), (2, True, RSN_NONE), (3, False, RSN_MAC), (3, True, RSN_NONE),
            (3, True, RSN_MAC)],
        3: [(0x20, True, RSN_NONE), (0x20 + 0xFFFFFFFF, True, RSN_NONE),
            (0x20 + 0xFFFFFFFF + 0x100000000, True, RSN_FRESHNESS), (0x20 + 0xFFFFFFFF + 1, True, RSN_NONE)],
        4: [(16, True, RSN_NONE), (16 + 17, True, RSN_MAC), (16 + 1, True, RSN_NONE), (17 + 15, True, RSN_NONE)],
        5: [(0x7FF, True, RSN_NONE), (0x7FF + 0xFFF, True, RSN_NONE), (0x7FF + 0xFFF + 0x1000, True, RSN_FRESHNESS),
            (0x7FF + 0xFFF + 2, True, RSN_NONE)],
        6: [(1, True, RSN_FRESHNESS), (0, True, RSN_FRESHNESS)],
    }
    sent = []
    for profile, plan in plans.items():
        for relative, good, meant in plan:
            value = (starts[profile] + relative) & FRESH_MASK
            outcome = bench.send_can(2, 0x100 + profile, senders[profile], "good" if good else "bad MAC",
                                     value=value, gap=rng.randrange(0, 40))
            sent.append(("profile %d, V - start %#x" % (profile, relative), outcome, meant))
    items = [(9, 0x101, tunnel, "good" if good else "bad MAC", (starts[1] + relative) & FRESH_MASK, None)
             for relative, good, _ in plans[1]]
    for index in range(0, len(items), 4):
        outcomes = bench.send_tunnel(1, items[index:index + 4], gap=30)
        for outcome, (_, _, meant) in zip(outcomes, plans[1][index:index + 4]):
            sent.append(("tunnel, profile 1", outcome, meant))
    await env.wait_sources()
    for what, outcome, meant in sent:
        bench.expect(what, [outcome], [meant])
    await bench.check(states=[sender.state_idx for sender in senders.values()] + [tunnel.state_idx])
    bench.finish()


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_back_to_back_after_bad_mac(dut):
    """Two PDUs of one route back to back, the first with a wrong MAC: the
    second is checked against the freshness committed before the first."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(6, 6, 0, 0, 1)
    await env.set_sec_profile(7, 6, 1, 8, 10)
    key = random_key(rng)
    await env.load_key(3, key)
    cases = []
    for round_number in range(3):
        for profile, bus in ((6, 3), (7, 4)):
            fresh = rng.getrandbits(64)
            ident = 0x200 + 16 * round_number + profile
            sender = await bench.route(can_key(bus, 0, 0, ident), profile, 3, key, fresh)
            second = 1 if profile == 6 else 2
            length = rng.choice((12, 16, 64))
            first_outcome = bench.send_can(bus, ident, sender, "bad MAC", (fresh + 1) & FRESH_MASK, length)
            second_outcome = bench.send_can(bus, ident, sender, "good", (fresh + second) & FRESH_MASK, length)
            cases.append(("CAN, F %d" % (0 if profile == 6 else 8), [first_outcome, second_outcome], sender))

            port = rng.randrange(NUM_ETH)
            sender = await bench.route(can_key(PORT_ETH0 + port, bus, 0, ident), profile, 3, key, fresh)
            outcomes = bench.send_tunnel(port, [(bus, ident, sender, "bad MAC", (fresh + 1) & FRESH_MASK, length),
                                                (bus, ident, sender, "good", (fresh + second) & FRESH_MASK, length)])
            cases.append(("tunnel, F %d" % (0 if profile == 6 else 8), outcomes, sender))
        await env.wait_sources()
        await ClockCycles(dut.clk, 50)
    for what, outcomes, _ in cases:
        bench.expect(what, outcomes, [RSN_MAC, RSN_NONE])

    # A forged PDU ahead of the sender: against the forged candidate the
    # next PDU lands beyond the window, against the committed value inside it.
    await env.set_sec_profile(8, 6, 1, 4, 5)
    far_cases = []
    for round_number in range(3):
        fresh = rng.getrandbits(60) << 4 | 4
        ident = 0x280 + round_number
        steps = ((5, "bad MAC"), (1, "good"), (2, "good"))
        sender = await bench.route(can_key(3, 0, 0, ident), 8, 3, key, fresh)
        outcomes = [bench.send_can(3, ident, sender, kind, (fresh + step) & FRESH_MASK, 12)
                    for step, kind in steps]
        far_cases.append(("CAN, far prediction", outcomes, sender))
        port = rng.randrange(NUM_ETH)
        sender = await bench.route(can_key(PORT_ETH0 + port, 3, 0, ident), 8, 3, key, fresh)
        outcomes = bench.send_tunnel(port, [(3, ident, sender, kind, (fresh + step) & FRESH_MASK, 12)
                                            for step, kind in steps])
        far_cases.append(("tunnel, far prediction", outcomes, sender))
    await env.wait_sources()
    for what, outcomes, _ in far_cases:
        bench.expect(what, outcomes, [RSN_MAC, RSN_NONE, RSN_NONE])
    await bench.check(states=[sender.state_idx for _, _, sender in cases + far_cases])
    bench.finish()


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_short_and_invalid_key(dut):
    """A secured PDU shorter than its freshness and MAC bytes, and one whose
    key was never loaded, natively and in tunnels."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(8, 12, 4, 16, 100)
    key = random_key(rng)
    await env.load_key(40, key)
    loaded = await bench.route(can_key(5, 0, 0, 0x300), 8, 40, key, 1000)
    unloaded = await bench.route(can_key(5, 0, 0, 0x301), 8, 41, random_key(rng), 1000)
    tunnel = await bench.route(can_key(PORT_ETH0 + 2, 5, 0, 0x300), 8, 40, key, 5000)
    tunnel_unloaded = await bench.route(can_key(PORT_ETH0 + 2, 5, 0, 0x301), 8, 63, key, 5000)
    cases = [
        ("short", bench.send_can(5, 0x300, loaded, "short", length=12), RSN_SHORT_SECURED),
        ("short, no data", bench.send_can(5, 0x300, loaded, "short", length=0), RSN_SHORT_SECURED),
        ("empty payload", bench.send_can(5, 0x300, loaded, "good", value=1001, length=16), RSN_NONE),
        ("key never loaded", bench.send_can(5, 0x301, unloaded, "good", value=1001, length=20),
         RSN_INVALID_KEY),
        ("short before the key", bench.send_can(5, 0x301, unloaded, "short", length=8), RSN_SHORT_SECURED),
        ("key before freshness", bench.send_can(5, 0x301, unloaded, "old", length=32), RSN_INVALID_KEY),
        ("after the drops", bench.send_can(5, 0x300, loaded, "good", value=1002, length=64), RSN_NONE),
    ]
    outcomes = bench.send_tunnel(2, [(5, 0x300, tunnel, "short", None, 12),
                                     (5, 0x301, tunnel_unloaded, "good", 5001, 24),
                                     (5, 0x300, tunnel, "good", 5001, 16),
                                     (5, 0x301, tunnel_unloaded, "short", None, 3)])
    cases += [("tunnel " + what, outcome, reason) for outcome, (what, reason) in zip(outcomes, (
        ("short", RSN_SHORT_SECURED), ("key never loaded", RSN_INVALID_KEY), ("empty payload", RSN_NONE),
        ("short", RSN_SHORT_SECURED)))]
    await env.wait_sources()
    for what, outcome, reason in cases:
        bench.expect(what, [outcome], [reason])
    await bench.check(states=[loaded.state_idx, unloaded.state_idx, tunnel.state_idx])

    # a reset forgets every key, and a key load before INIT_DONE is refused
    await bench.start(early_key=(41, key))
    await env.set_sec_profile(8, 12, 4, 16, 100)
    after_reset = await bench.route(can_key(5, 0, 0, 0x300), 8, 40, key, 1000)
    refused = await bench.route(can_key(5, 0, 0, 0x301), 8, 41, key, 1000)
    cases = [("key loaded before the reset", bench.send_can(5, 0x300, after_reset, "good", length=20),
              RSN_INVALID_KEY),
             ("key load refused before INIT_DONE", bench.send_can(5, 0x301, refused, "good", length=20),
              RSN_INVALID_KEY)]
    await env.wait_sources()
    for what, outcome, reason in cases:
        bench.expect(what, [outcome], [reason])
    await bench.check()
    bench.finish()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_key_reload(dut):
    """A key reloaded between two PDUs of a route, while none is in flight:
    the first verifies under the old key, the second under the new."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(9, 8, 2, 16, 50)
    old = random_key(rng)
    await env.load_key(20, old)
    native = await bench.route(can_key(7, 0, 0, 0x400), 9, 20, old, rng.getrandbits(64))
    tunnel = await bench.route(can_key(PORT_ETH0 + 3, 1, 0, 0x400), 9, 20, old, rng.getrandbits(64))
    cases = []
    for round_number in range(3):
        cases.append(("old key", bench.send_can(7, 0x400, native), RSN_NONE))
        cases.append(("old key, tunnel", bench.send_tunnel(3, [(1, 0x400, tunnel, "good", None, None)])[0],
                      RSN_NONE))
        await bench.check()
        new = random_key(rng)
        await env.write(REG_IRQ_STATUS, IRQ_KEY_DONE)
        error = await env.load_key(20, new)
        if error:
            bench.errors.append("KEY_CMD write refused")
        if not await env.read(REG_IRQ_STATUS, check=False) & IRQ_KEY_DONE:
            bench.errors.append("IRQ_STATUS.KEY_DONE clear after a key load")
        stale = native.key
        native.key = tunnel.key = new
        cases.append(("new key", bench.send_can(7, 0x400, native), RSN_NONE))
        cases.append(("new key, tunnel", bench.send_tunnel(3, [(1, 0x400, tunnel, "good", None, None)])[0],
                      RSN_NONE))
        native.key, fresh = stale, native.fresh
        cases.append(("the old key after the reload", bench.send_can(7, 0x400, native), RSN_MAC))
        native.key, native.fresh = new, fresh
        await bench.check(states=[native.state_idx, tunnel.state_idx])
        env.cover("key reloads", 1 + round_number)
    for what, outcome, reason in cases:
        bench.expect(what, [outcome], [reason])
    bench.finish()


async def when_taken(dut, frame):
    while getattr(frame, "end_cycle", None) is None:
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_route_replaced_in_flight(dut):
    """A route whose state is initialized again while its secured PDU is
    between arrival and commit: the PDU is dropped as route replaced, and
    the route works on with its new freshness."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(10, 16, 4, 32, 1000)
    key = random_key(rng)
    await env.load_key(5, key)
    routes = bench.routes
    cases = []
    for round_number in range(4):
        tunnel = round_number % 2 == 1
        source = PORT_ETH0 + 1 if tunnel else 8
        route_key = can_key(source, 2 if tunnel else 0, 0, 0x500 + round_number)
        sender = await bench.route(route_key, 10, 5, key, rng.getrandbits(64))
        fresh = rng.getrandbits(64)
        await env.write(REG_ST_FRESH0, fresh & 0xFFFFFFFF)
        await env.write(REG_ST_FRESH1, fresh >> 32)
        env.defer_commits()
        if tunnel:
            outcome = bench.send_tunnel(1, [(2, 0x500 + round_number, sender, "good", None, 64)], pad=0)[0]
            item = env.eth_rx.queues[1][-1]
            await when_taken(dut, item)
        else:
            frame = sender.can_frame(0x500 + round_number, 0, bench.stamp(), "good", 64)
            outcome = env.send_can(8, frame)
            await when_taken(dut, frame)
        # the init is issued at once, without the usual busy poll, to land while the PDU is in flight
        await env.write(REG_ST_CMD, st_cmd(ST_OP_INIT, sender.state_idx))
        env.commit_deferred()
        await env.wait_commands()
        cases.append(("in flight during the init", outcome, RSN_REPLACED))

        # the route installed again with the new generation
        action = sender.action
        action.gen = env.model.state[action.state_idx].gen
        await env.load_table_regs(route_key, 0, action.pack())
        await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, TBL_TGT_EXACT, routes.placer.slot_of(route_key)))
        sender.fresh = fresh
        if tunnel:
            outcome = bench.send_tunnel(1, [(2, 0x500 + round_number, sender, "good", None, None)])[0]
        else:
            outcome = bench.send_can(8, 0x500 + round_number, sender)
        cases.append(("after the new install", outcome, RSN_NONE))
        await bench.check(states=[sender.state_idx])
    for what, outcome, reason in cases:
        bench.expect(what, [outcome], [reason])
    bench.finish()


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_rx_error_after_verify(dut):
    """A long tunnel frame whose error flag comes on its last beat, long
    after its secured PDUs could have been verified: every PDU is dropped
    as RX error and the route's freshness stays."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    await bench.start()
    await env.set_sec_profile(11, 4, 1, 8, 40)
    await env.set_sec_profile(12, 10, 0, 0, 1)
    key = random_key(rng)
    await env.load_key(33, key)
    cases = []
    states = []
    for port in range(NUM_ETH):
        profile = 11 if port % 2 else 12
        fresh = rng.getrandbits(64)
        sender = await bench.route(can_key(PORT_ETH0 + port, 4, 0, 0x600), profile, 33, key, fresh)
        states.append(sender.state_idx)
        items = [(4, 0x600, sender, "good", None, rng.choice((12, 16))) for _ in range(8)]
        outcomes = bench.send_tunnel(port, items, udp=port >= 2, error=True, pad=1200)
        cases.append(("PDUs of a frame with an RX error", outcomes, [RSN_RX_ERROR] * len(items)))
        sender.fresh = fresh
        outcomes = bench.send_tunnel(port, [(4, 0x600, sender, "good", None, None)], gap=20)
        cases.append(("next freshness after the RX error", outcomes, [RSN_NONE]))
    await env.wait_sources()
    for what, outcomes, reasons in cases:
        bench.expect(what, outcomes, reasons)
    await bench.check(states=states)
    bench.finish()


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_key_reload_in_flight(dut):
    """A key reloaded right behind a burst of PDUs that use it. A PDU of the
    burst may verify under either key, so the burst bypasses the model and
    is judged loosely: each PDU is accepted or dropped as MAC, and every PDU
    sent after the load verifies under the new key."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    model = env.model
    await bench.start()
    await env.set_sec_profile(15, 8, 1, 8, 200)
    old = random_key(rng)
    await env.load_key(30, old)
    bus, out_bus = 9, 1
    sender = await bench.route(can_key(bus, 0, 0, 0x7C0), 15, 30, old, rng.getrandbits(64), dest=1 << out_bus)
    mac_before = await env.read(drop_cnt_reg(RSN_MAC), check=False)
    accepted_before = await env.read(REG_ACCEPT_CNT, check=False)

    # steps of one keep every PDU inside the window whatever the burst lost
    burst = [sender.can_frame(0x7C0, 0, bench.stamp(), "good", 12, (sender.fresh + 1) & FRESH_MASK)
             for _ in range(10)]
    for frame in burst:
        env.can_rx.send(bus, frame, rng.randrange(0, 4))
    await when_taken(dut, burst[-1])
    new = random_key(rng)
    await env.load_key(30, new)
    sender.key = new
    after = [sender.can_frame(0x7C0, 0, bench.stamp(), "good", 12, (sender.fresh + 1) & FRESH_MASK)
             for _ in range(10)]
    for frame in after:
        env.can_rx.send(bus, frame, rng.randrange(0, 4))
    await env.drain()

    seen = [frame.data for frame in env.can_tx.frames[out_bus]]
    env.can_tx.frames[out_bus] = []
    env.can_tx.starts[out_bus] = []
    old_accepted = [frame for frame in burst if frame.data in seen]
    new_accepted = [frame for frame in after if frame.data in seen]
    env.cover("burst PDUs verified under the old key", len(old_accepted))
    env.log.info("key reload behind a burst: %d of %d PDUs verified under the old key",
                 len(old_accepted), len(burst))
    if len(new_accepted) != len(after):
        bench.errors.append("%d of %d PDUs sent after the key load were accepted"
                            % (len(new_accepted), len(after)))
    if len(seen) != len(old_accepted) + len(new_accepted):
        bench.errors.append("bus %d sent %d frames, %d of them none of the PDUs"
                            % (out_bus, len(seen), len(seen) - len(old_accepted) - len(new_accepted)))
    accepted = await env.read(REG_ACCEPT_CNT, check=False) - accepted_before
    mac_drops = await env.read(drop_cnt_reg(RSN_MAC), check=False) - mac_before
    if accepted != len(seen) or accepted + mac_drops != len(burst) + len(after):
        bench.errors.append("ACCEPT_CNT up by %d and MAC drops by %d for %d PDUs, %d sent on"
                            % (accepted, mac_drops, len(burst) + len(after), len(seen)))

    # the model takes over the outcome the block showed, which the checks above bounded
    model.accept_cnt += len(seen)
    for _ in range(len(burst) + len(after) - len(seen)):
        model.drop_cnt[RSN_MAC] += 1
        model._log_drop(Drop(RSN_MAC, bus, (sender.state_idx,), 0))
    model.state[sender.state_idx].fresh = sender.fresh
    outcome = bench.send_can(bus, 0x7C0, sender)
    await bench.check(states=[sender.state_idx])
    bench.expect("after the loose burst", [outcome], [RSN_NONE])
    bench.finish()
