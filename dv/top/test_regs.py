import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from cvy_env import CvyEnv, as_int
from cvy_scenarios import check_reset_values
from cvy_model import (COMMAND_REGISTERS, IRQ_ALL, IRQ_CMD_DONE, IRQ_TIME_STEP, READ_BACK_REGISTERS,
                       REG_FREE_CELLS, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_LOG_COUNT,
                       REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2, REG_LOG_LOST, REG_LOG_POP,
                       REG_ST_CMD, REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_GEN, REG_ST_TIME0,
                       REG_ST_TIME1, REG_STATUS, REG_TBL_CMD, REG_TBL_HASH, REG_TBL_KEY0,
                       REG_TBL_KEY1, REG_TUN_FLUSH, RO_REGISTERS, RW_REGISTERS,
                       ST_OP_INIT, ST_OP_READ, STATUS_CMD_BUSY, STATUS_CMD_VALID, STATUS_INIT_DONE,
                       STATUS_ST_BUSY, TBL_OP_INVALIDATE,
                       TBL_OP_READ, TBL_OP_WRITE, TBL_TGT_DEFAULT, TBL_TGT_EXACT, TBL_TGT_TERN,
                       st_cmd, tbl_cmd)
from cvy_tables import hash0, hash1

UNMAPPED = (0x0002, 0x0018, 0x001C, 0x002C, 0x0030, 0x00FC, 0x012C, 0x013C, 0x01EC, 0x01FC,
            0x0204, 0x020C, 0x0234, 0x0244, 0x024C, 0x0264, 0x026C, 0x0290, 0x02FC, 0x030C,
            0x03FC, 0x0400, 0x0438, 0x047C, 0x04D0, 0x04EC, 0x04F4, 0x05F8, 0x0614, 0x07FC, 0x080C,
            0x081C, 0x0820, 0x1000, 0x8000, 0xFFFC)
STATUS_STABLE = STATUS_INIT_DONE | STATUS_CMD_VALID


async def step_in_access_phase(env, address):
    """Pulses time_step in the access phase of the next write to address."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        if (as_int(dut.apb_psel) and not as_int(dut.apb_penable) and as_int(dut.apb_pwrite)
                and as_int(dut.apb_paddr) == address):
            break
    dut.time_step.value = 1
    await RisingEdge(dut.clk)
    dut.time_step.value = 0


async def table_round_trip(env, target, index, key, mask, action):
    await env.load_table_regs(key, mask, action)
    await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, target, index))
    await env.load_table_regs(env.rng.getrandbits(41), env.rng.getrandbits(41), env.rng.getrandbits(121))
    await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, target, index))
    for address in READ_BACK_REGISTERS[target]:
        await env.expect_read(address, what="table read back (target %d index %d)" % (target, index))
    status = await env.read(REG_STATUS)
    if not status & STATUS_CMD_VALID:
        env.errors.append("STATUS.CMD_VALID low after reading a written entry (target %d)" % target)
    await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_INVALIDATE, target, index))
    await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, target, index))
    status = await env.read(REG_STATUS)
    if status & STATUS_CMD_VALID:
        env.errors.append("STATUS.CMD_VALID high after reading an invalidated entry (target %d)" % target)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_register_access(dut):
    env = CvyEnv(dut)
    model = env.model
    rng = env.rng

    # reset ends mid-cycle, so the next cycle carries the setup phase
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    env.release()
    model.reset()
    model.init_done = False
    value = rng.getrandbits(32)
    first = await env.access_sequence([(True, REG_TUN_FLUSH, value, 0xF), (False, REG_TUN_FLUSH, 0, 0),
                                       (False, REG_ID, 0, 0)])
    model.write(REG_TUN_FLUSH, value)
    if [error for _, error in first] != [False] * 3 or first[1][0] != value or first[2][0] != 0x43565947:
        env.errors.append("accesses in the first cycles after reset: %s, expected TUN_FLUSH 0x%08x"
                          % (first, value))

    # before INIT_DONE: registers work, commands are refused
    status = await env.read(REG_STATUS)
    if status & STATUS_INIT_DONE:
        env.errors.append("INIT_DONE already set a few cycles after reset")
    await env.write(REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, TBL_TGT_DEFAULT, 1))
    await env.write(REG_ST_CMD, st_cmd(ST_OP_INIT, 5))
    await env.expect_read(REG_TBL_CMD, what="TBL_CMD after a refused write")
    await check_reset_values(env, skip={REG_TUN_FLUSH})

    for address in sorted(RW_REGISTERS):
        if address in COMMAND_REGISTERS:
            continue
        for _ in range(2):
            await env.write(address, rng.getrandbits(32), strobe=rng.choice((0xF, 0xF, rng.getrandbits(4))))
            await env.expect_read(address, what="read-write register")
    for address in sorted(RO_REGISTERS) + [REG_IRQ_STATUS]:
        before = await env.read(address)
        await env.write(address, rng.getrandbits(32))
        after = await env.read(address)
        if address not in (REG_STATUS, REG_FREE_CELLS) and after != before:
            env.errors.append("read-only 0x%04x changed from 0x%08x to 0x%08x by a write" % (address, before, after))
    await env.expect_read(REG_LOG_POP, 0, "LOG_POP, write-only")
    await env.write(REG_LOG_POP, rng.getrandbits(32))
    for address in (REG_LOG_COUNT, REG_LOG_LOST, REG_LOG_ENTRY0, REG_LOG_ENTRY1, REG_LOG_ENTRY2):
        await env.expect_read(address, 0, "drop log after a pop of the empty log")
    for address in UNMAPPED:
        data = await env.read(address)
        if data != 0:
            env.errors.append("unmapped 0x%04x read 0x%08x" % (address, data))
        await env.write(address, rng.getrandbits(32))

    for _ in range(24):
        key = rng.getrandbits(41)
        await env.write(REG_TBL_KEY0, key & 0xFFFFFFFF)
        await env.write(REG_TBL_KEY1, key >> 32)
        await env.expect_read(REG_TBL_HASH, hash0(key) | hash1(key) << 16, "TBL_HASH of 0x%011x" % key)

    # wait for INIT_DONE with a command right behind every status read; once
    # one is accepted, the next reads show it busy and refusals are legal
    pending_accept = False
    statuses = []
    for _ in range(4000):
        (status, _), (_, refused) = await env.access_sequence(
            [(False, REG_STATUS, 0, 0), (True, REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_DEFAULT, 0), 0xF)])
        done = bool(status & STATUS_INIT_DONE)
        idle = not status & (STATUS_CMD_BUSY | STATUS_ST_BUSY)
        statuses.append(status)
        if pending_accept and not done:
            env.errors.append("a command was accepted while INIT_DONE was still low")
        if done and idle and refused:
            env.errors.append("TBL_CMD write right after a STATUS read of 0x%x was refused (STATUS "
                              "before: %s)" % (status, ", ".join("0x%x" % value for value in statuses[-4:-1])))
        if not refused:
            model.init_done = True
            model.write(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_DEFAULT, 0))
            pending_accept = not done
            if done:
                break
        elif done and not idle:
            env.cover("command refused while the one before was busy")
    else:
        env.errors.append("INIT_DONE never set")
    env.cover("command accepted right after INIT_DONE")
    await env.wait_commands()
    await env.expect_read(REG_FREE_CELLS, 4096, "FREE_CELLS after initialization")

    # table commands on every target, with the interrupt
    await env.write(REG_IRQ_STATUS, IRQ_CMD_DONE)
    await env.write(REG_IRQ_ENABLE, IRQ_CMD_DONE)
    if as_int(dut.irq):
        env.errors.append("irq high with IRQ_STATUS cleared")
    for target, count in ((TBL_TGT_EXACT, 8192), (TBL_TGT_TERN, 64), (TBL_TGT_DEFAULT, 24)):
        for index in sorted({0, count - 1, rng.randrange(count)}):
            await table_round_trip(env, target, index, rng.getrandbits(41), rng.getrandbits(41),
                                   rng.getrandbits(121))
        await env.expect_read(REG_IRQ_STATUS, IRQ_CMD_DONE, "IRQ_STATUS after commands")
        if not as_int(dut.irq):
            env.errors.append("irq low with CMD_DONE set and enabled")
        await env.write(REG_IRQ_STATUS, IRQ_CMD_DONE)
        await env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing")
        if as_int(dut.irq):
            env.errors.append("irq high after CMD_DONE was cleared")
    await env.write(REG_IRQ_ENABLE, 0)
    await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_DEFAULT, 3))
    if as_int(dut.irq):
        env.errors.append("irq high with IRQ_ENABLE clear")

    # TIME_STEP: set by the pulse, cleared by a write of one, and kept set
    # by a pulse in the access phase of that write
    await env.write(REG_IRQ_STATUS, IRQ_ALL)
    await env.write(REG_IRQ_ENABLE, IRQ_TIME_STEP)
    await env.pulse_time_step()
    await ClockCycles(dut.clk, 2)
    await env.expect_read(REG_IRQ_STATUS, IRQ_TIME_STEP, "IRQ_STATUS after a time step")
    if not as_int(dut.irq):
        env.errors.append("irq low with TIME_STEP set and enabled")
    await env.write(REG_IRQ_STATUS, IRQ_ALL & ~IRQ_TIME_STEP)
    await env.expect_read(REG_IRQ_STATUS, IRQ_TIME_STEP, "IRQ_STATUS after clearing other bits")
    await env.write(REG_IRQ_STATUS, IRQ_TIME_STEP)
    await env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing TIME_STEP")
    if as_int(dut.irq):
        env.errors.append("irq high after TIME_STEP was cleared")
    await env.pulse_time_step()
    stepper = cocotb.start_soon(step_in_access_phase(env, REG_IRQ_STATUS))
    _, error = await env.access(True, REG_IRQ_STATUS, IRQ_TIME_STEP)
    await stepper
    model.write(REG_IRQ_STATUS, IRQ_TIME_STEP)
    model.time_step()
    await env.expect_read(REG_IRQ_STATUS, IRQ_TIME_STEP,
                          "IRQ_STATUS after a time step in the access phase of its clearing write")
    await env.write(REG_IRQ_STATUS, IRQ_ALL)
    await env.write(REG_IRQ_ENABLE, 0)

    # state commands: generations count up, values load and read back
    for index in (0, 4183, rng.randrange(1, 4183)):
        for round_number in range(2):
            for address in (REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_TIME0, REG_ST_TIME1):
                await env.write(address, rng.getrandbits(32))
            await env.command(REG_ST_CMD, st_cmd(ST_OP_INIT, index))
            for address in (REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_TIME0, REG_ST_TIME1):
                await env.write(address, 0)
            await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, index))
            for address in (REG_ST_GEN, REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_TIME0, REG_ST_TIME1):
                await env.expect_read(address, what="state %d after init %d" % (index, round_number + 1))
    await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, 77))
    await env.expect_read(REG_ST_GEN, 0, "generation of a state never initialized")

    # a command right behind another one is refused while the first is busy
    for second in (REG_TBL_CMD, REG_ST_CMD):
        index = rng.randrange(24)
        await env.load_table_regs(0, 0, rng.getrandbits(121))
        await env.wait_commands()
        first_value = tbl_cmd(TBL_OP_WRITE, TBL_TGT_DEFAULT, index)
        second_value = (tbl_cmd(TBL_OP_INVALIDATE, TBL_TGT_DEFAULT, index) if second == REG_TBL_CMD
                        else st_cmd(ST_OP_INIT, 99))
        results = await env.access_sequence([(True, REG_TBL_CMD, first_value, 0xF),
                                             (True, second, second_value, 0xF)])
        model.write(REG_TBL_CMD, first_value)
        busy = results[1][1]
        model.write(second, second_value, busy=busy)
        if results[0][1]:
            env.errors.append("table command refused with no command running")
        if busy:
            env.cover("command refused while busy")
        await env.wait_commands()
        await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_DEFAULT, index))
        status = await env.read(REG_STATUS)
        if bool(status & STATUS_CMD_VALID) != bool(model.cmd_valid):
            env.errors.append("entry valid %d after a %s second command, expected %d"
                              % (bool(status & STATUS_CMD_VALID), "refused" if busy else "accepted",
                                 model.cmd_valid))
        await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, 99))
        await env.expect_read(REG_ST_GEN, what="generation after a back-to-back state command")
    if "command refused while busy" not in env.coverage:
        env.log.warning("no back-to-back command found the first one busy")
    env.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_values_after_reset(dut):
    """A second reset returns every register to its reset value."""
    env = CvyEnv(dut)
    rng = env.rng
    await env.start(sacrifice=False)
    for address in sorted(RW_REGISTERS):
        if address not in COMMAND_REGISTERS:
            await env.write(address, rng.getrandbits(32))
    await env.command(REG_ST_CMD, st_cmd(ST_OP_INIT, 12))
    await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, 12))
    await env.reset()
    env.model.init_done = False
    await check_reset_values(env, skip=COMMAND_REGISTERS)
    await env.wait_init()
    env.model.init_done = True
    await env.expect_read(REG_FREE_CELLS, 4096, "FREE_CELLS after initialization")
    await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, 12))
    await env.expect_read(REG_ST_GEN, 0, "generation after reset")
    await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_EXACT, 0))
    if (await env.read(REG_STATUS)) & STATUS_CMD_VALID:
        env.errors.append("exact entry valid after reset")
    env.finish()
