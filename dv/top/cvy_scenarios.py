import random

from cvy_env import NUM_ETH
from cvy_model import (NUM_REASON, REG_ACCEPT_CNT, REG_ID, REG_IRQ_STATUS, REG_LOG_COUNT,
                       REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2, REG_LOG_LOST, REG_LOG_POP,
                       REG_ST_GEN, REG_TBL_HASH, REG_VERSION, RW_REGISTERS, drop_cnt_reg,
                       txdrop_cnt_reg)
from cvy_tables import NUM_CAN, NUM_PORT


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
