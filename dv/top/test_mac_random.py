import cocotb

from cvy_env import NUM_ETH
from cvy_frames import Pdu
from cvy_routes import random_sec_profiles
from cvy_tables import NUM_CAN, NUM_DEFAULT, PORT_ETH0, can_key
from test_mac import Bench, random_key

KINDS = ("good",) * 14 + ("bad MAC", "bad MAC", "replay", "old", "ahead", "short")
ROUNDS = 6


def pick_kind(rng):
    return rng.choice(KINDS)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_random_secured(dut):
    """Secured and plain PDUs on every CAN bus and in tunnel frames of both
    encapsulations, with random profiles, keys, data IDs and freshness,
    some replayed, old, far ahead, short or with a wrong MAC."""
    bench = Bench(dut)
    env, rng = bench.env, bench.rng
    traffic = bench.traffic
    await bench.start(pack_mask=rng.getrandbits(4))
    profiles = await random_sec_profiles(env, rng)
    keys = {}
    for index in rng.sample(range(64), 48):
        keys[index] = random_key(rng)
        await env.load_key(index, keys[index])
    unloaded = [index for index in range(64) if index not in keys]

    # plain defaults for every source, secured or plain exact routes
    for index in range(NUM_DEFAULT):
        kind = "eth" if PORT_ETH0 <= index < PORT_ETH0 + NUM_ETH else "pdu"
        action = traffic.action(kind, dest=1 << rng.randrange(PORT_ETH0 + NUM_ETH), secure=False)
        if kind == "eth":
            # never verified, whatever the profile
            action.sec_prof = rng.randrange(16)
        await bench.routes.default(index, action)
    flows = {}
    for source in range(PORT_ETH0 + NUM_ETH):
        flows[source] = []
        for _ in range(3 if source < NUM_CAN else 6):
            bus = 0 if source < NUM_CAN else rng.randrange(NUM_CAN)
            ide = rng.getrandbits(1)
            ident = rng.getrandbits(29) if ide else rng.getrandbits(11)
            route_key = can_key(source, bus, ide, ident)
            if rng.random() < 0.75:
                key_idx = rng.choice(unloaded) if rng.random() < 0.08 else rng.choice(list(keys))
                profile = rng.randrange(1, 16)
                fresh = rng.getrandbits(64)
                bits = profiles[profile].fresh_bits
                if bits and rng.random() < 0.4:
                    fresh = (fresh >> bits << bits) - rng.randrange(1, 4)
                sender = await bench.route(route_key, profile, key_idx, keys.get(key_idx, random_key(rng)),
                                           fresh & ((1 << 64) - 1))
            else:
                sender = None
                await bench.routes.exact(route_key, traffic.action("pdu", secure=False))
            flows[source].append((bus, ide, ident, sender))
            env.cover("secured route" if sender else "plain route")

    for _ in range(ROUNDS):
        for bus in range(NUM_CAN):
            for _ in range(6):
                _, ide, ident, sender = rng.choice(flows[bus])
                if sender is None:
                    frame = traffic.can_frame(ide=ide, ident=ident)
                else:
                    kind = pick_kind(rng)
                    frame = sender.can_frame(ident, ide, bench.stamp(), kind)
                    env.cover("native " + kind)
                env.send_can(bus, frame, gap=rng.randrange(100, 600))
        for port in range(NUM_ETH):
            for _ in range(4):
                if rng.random() < 0.15:
                    env.send_eth(port, traffic.eth_frame(), gap=rng.randrange(50, 200))
                    continue
                stamp = bench.stamp()
                pdus = []
                for _ in range(rng.randrange(1, 9)):
                    bus, ide, ident, sender = rng.choice(flows[PORT_ETH0 + port])
                    if sender is None:
                        pdu = traffic.pdu(bus=bus)
                        pdus.append(Pdu(bus, ide, ident, pdu.fdf, pdu.brs, pdu.esi, stamp & 0xFFFFFFFF, pdu.data))
                    else:
                        kind = pick_kind(rng)
                        pdus.append(sender.pdu(bus, ident, ide, stamp, kind))
                        env.cover("tunnel " + kind)
                bench.send_pdus(port, pdus, gap=rng.randrange(100, 400))
        await bench.check(states=[sender.state_idx for source in flows for *_, sender in flows[source]
                                  if sender is not None and rng.random() < 0.2], allow_tx_drops=True)
        for source in flows:
            for *_, sender in flows[source]:
                if sender is not None:
                    sender.sync(env.model)
        env.cover("rounds")
    bench.finish()
