import cocotb

from cvy_mixed import MixedBench, Mix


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
