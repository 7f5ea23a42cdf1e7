from collections import defaultdict

import cocotb
from cocotb.triggers import ClockCycles

from cvy_mixed import CAN_DECISION_CYCLES, CAN_DECISION_LENGTH, MixedBench, Mix, mac_blocks
from cvy_scenarios import LoadBench, measure, summary
from cvy_tables import NUM_CAN

# profile, MAC bytes, freshness bytes, freshness bits: four and five MAC blocks
ALONE_PROFILES = ((1, 16, 4, 32), (2, 4, 1, 8))
ALONE_PDUS = 40
ALONE_WAIT_CYCLES = 1000


async def mixed_run(dut, mix):
    bench = MixedBench(dut, mix)
    await bench.start()
    await bench.run()
    await bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_mixed_packed(dut):
    """Packing on every port, some backpressure on every transmit port."""
    await mixed_run(dut, Mix())


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_mixed_slow_ports(dut):
    """Packing on some ports, random port speeds, heavy backpressure, more
    secured routes and a time step while the traffic runs."""
    await mixed_run(dut, Mix(pack_mask=0x5, secure=0.6, random_speed=True, eth_ready=(0.3, 0.6, 1.0),
                             can_ready=(0.2, 0.5), eth_gap=(10, 60), time_step=True))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_mixed_updates(dut):
    """Packing off, most routes delayed and many route and key updates."""
    await mixed_run(dut, Mix(pack_mask=0, delayed=0.6, eth_ready=(0.8, 1.0), can_ready=(0.7, 1.0),
                             long_delay=True, updates={"rewrite": 8, "keep": 4, "key": 4, "move": 3, "snapshot": 1}))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_mixed_can_alone(dut):
    """One secured 64-byte CAN PDU at a time on a random bus, each sent
    after the one before was decided, under a profile whose MAC message
    takes four AES blocks and one whose message takes five."""
    bench = LoadBench(dut, pack_mask=0)
    env, rng = bench.env, bench.rng
    await bench.start()
    if not bench.mac:
        env.finish(["MAC unit not in the top: the latency of secured CAN PDUs was not measured"])
        return
    await bench.secure()
    profiles = {}
    for number, mac_len, fresh_len, fresh_bits in ALONE_PROFILES:
        await bench.security.profile(number, mac_len=mac_len, fresh_len=fresh_len, fresh_bits=fresh_bits,
                                     window=1 << 20)
        profiles[number] = mac_blocks(CAN_DECISION_LENGTH - mac_len - fresh_len)
    actions = {}
    for bus in range(NUM_CAN):
        actions[bus] = bench.action(1 << (bus + 1) % NUM_CAN, secured=True)
        actions[bus].sec_prof = ALONE_PROFILES[bus % len(ALONE_PROFILES)][0]
        await bench.routes.default(bus, actions[bus])

    errors = []
    latencies = defaultdict(list)
    late = []
    for _ in range(ALONE_PDUS):
        bus = rng.randrange(NUM_CAN)
        action = actions[bus]
        mac_len, fresh_len, _, _ = bench.security.profiles[action.sec_prof]
        frame = bench.traffic.can_frame(fdf=1, dlc=15)
        frame.data = bench.security.data(action, frame.data[:CAN_DECISION_LENGTH - mac_len - fresh_len])
        outcome = env.send_can(bus, frame)
        for _ in range(ALONE_WAIT_CYCLES // 10):
            await ClockCycles(dut.clk, 10)
            if getattr(outcome, "commit_cycle", None) is not None:
                break
        else:
            errors.append("bus %d: secured CAN PDU not decided within %d cycles" % (bus, ALONE_WAIT_CYCLES))
            break
        latency = outcome.commit_cycle - outcome.end_cycle
        blocks = profiles[action.sec_prof]
        latencies[blocks].append(latency)
        if latency > CAN_DECISION_CYCLES:
            late.append((latency, blocks, bus, outcome.end_cycle))
        # the next PDU ends at another phase of the MAC calendar
        await ClockCycles(dut.clk, rng.randrange(1, 40))

    await env.wait_sources()
    await env.drain(limit_ns=20000)
    errors += await env.check_traffic()
    errors += bench.watch.errors
    for blocks, values in sorted(latencies.items()):
        measure(env, "decision_latency_can64_alone_%d_blocks" % blocks, summary(values), limit=CAN_DECISION_CYCLES)
    env.finish(errors)
    if late:
        latency, blocks, bus, end = max(late)
        raise AssertionError("decision bound: %d of %d secured 64-byte CAN PDUs sent alone decided after %d "
                             "cycles, the worst %d cycles after the last byte (%d MAC blocks, bus %d, last beat in "
                             "cycle %d)" % (len(late), ALONE_PDUS, CAN_DECISION_CYCLES, latency, blocks, bus, end))
