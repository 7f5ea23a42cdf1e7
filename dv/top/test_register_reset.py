import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from cvy_env import CvyEnv, as_int
from cvy_model import ID_VALUE, REG_ID, REG_TPL_DMAC_LO, port_reg

RESET_CYCLES = 20
# a transfer held by pready low must end within this many cycles after reset
HOLD_LIMIT = 300
DMAC_LO = port_reg(0, REG_TPL_DMAC_LO)
WRITE_VALUE = 0x12345678
BEFORE_VALUE = 0xA5C3F00F

# (name, reset cycle of the first setup phase, transfers as (write, address, data))
SEQUENCES = (
    ("write then read", 4, ((True, DMAC_LO, WRITE_VALUE), (False, REG_ID, 0))),
    ("read then write", 4, ((False, REG_ID, 0), (True, DMAC_LO, WRITE_VALUE))),
    ("write ending in the last reset cycle", RESET_CYCLES - 2, ((True, DMAC_LO, WRITE_VALUE), (False, REG_ID, 0))),
)


class Transfer:
    def __init__(self, write, address, data):
        self.write = write
        self.address = address
        self.data = data
        self.setup_edge = None
        self.end_edge = None
        self.prdata = None
        self.pslverr = None

    def __str__(self):
        what = "write of 0x%08x to 0x%04x" % (self.data, self.address) if self.write else "read of 0x%04x" % self.address
        return "%s set up in cycle %d" % (what, self.setup_edge)


class ResetBench:
    """Drives rst_n and the APB pins cycle by cycle, so that a transfer can
    start while the block is in reset. Edge n is the rising edge that ends
    reset cycle n; rst_n is low at edges 1 to RESET_CYCLES."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.errors = []

    def drive_idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0

    def drive_setup(self, transfer):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(transfer.write)
        dut.apb_paddr.value = transfer.address
        dut.apb_pwdata.value = transfer.data if transfer.write else 0
        dut.apb_pstrb.value = 0xF if transfer.write else 0
        dut.apb_pprot.value = 0

    async def run(self, name, first_setup, transfers):
        env, dut = self.env, self.dut
        transfers = [Transfer(*transfer) for transfer in transfers]

        # rst_n falls half a cycle before edge 1 and rises half a cycle after the last reset edge
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        env.hold_sinks(True)
        env.eth_rx.clear()
        env.can_rx.clear()

        edge = 0
        pending = list(transfers)
        current = None
        phase = None
        while edge < RESET_CYCLES or pending or current is not None:
            if current is None and pending and edge >= first_setup - 1:
                current = pending.pop(0)
                current.setup_edge = edge + 1
                self.drive_setup(current)
                phase = "setup"
            await RisingEdge(dut.clk)
            edge += 1
            if edge <= RESET_CYCLES:
                loud = env.loud_outputs()
                if loud:
                    self.errors.append("%s: reset cycle %d: %s" % (name, edge, ", ".join(loud)))
            if edge == RESET_CYCLES:
                cocotb.start_soon(self.release())
            if current is None:
                continue
            if phase == "setup":
                dut.apb_penable.value = 1
                phase = "access"
                continue
            if not dut.apb_pready.value.is_resolvable:
                self.errors.append("%s: %s: pready unknown at edge %d" % (name, current, edge))
            if as_int(dut.apb_pready):
                current.end_edge = edge
                current.prdata = as_int(dut.apb_prdata)
                current.pslverr = as_int(dut.apb_pslverr)
                current = None
                self.drive_idle()
                continue
            if edge > RESET_CYCLES + HOLD_LIMIT:
                self.errors.append("%s: %s still not completed %d cycles after reset"
                                   % (name, current, edge - RESET_CYCLES))
                self.drive_idle()
                return transfers
        self.drive_idle()
        return transfers

    async def release(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.env.powered = True
        self.env.forget()
        self.env.hold_sinks(False)

    async def judge(self, name, transfers):
        """A transfer that completes in reset must carry pslverr and leave
        nothing behind; one completed after reset must be carried out. The
        block releases rst_n synchronously, so a transfer set up or completed
        in the cycle in which rst_n rose may be taken either way."""
        env = self.env
        await env.wait_init()
        rising = RESET_CYCLES + 1
        for transfer in transfers:
            if transfer.end_edge is None:
                continue
            when = "completed in reset cycle %d" % transfer.end_edge if transfer.end_edge <= RESET_CYCLES else \
                "completed %d cycles after reset" % (transfer.end_edge - RESET_CYCLES)
            env.log.info("%s: %s %s, pslverr %d, prdata 0x%08x", name, transfer, when, transfer.pslverr,
                         transfer.prdata)
            if transfer.end_edge <= RESET_CYCLES:
                if not transfer.pslverr:
                    self.errors.append("%s: %s %s with OKAY" % (name, transfer, when))
                continue
            if transfer.pslverr:
                if rising not in (transfer.setup_edge, transfer.end_edge):
                    self.errors.append("%s: %s %s with pslverr set" % (name, transfer, when))
                env.cover("transfers refused as rst_n rose")
            elif transfer.write:
                env.model.write(transfer.address, transfer.data)
            elif transfer.prdata != env.model.read(transfer.address)[0]:
                self.errors.append("%s: %s %s returned 0x%08x, expected 0x%08x"
                                   % (name, transfer, when, transfer.prdata, env.model.read(transfer.address)[0]))
        # the write's effect, or the reset value where it had none
        expected = env.model.read(DMAC_LO)[0]
        seen = await env.read(DMAC_LO)
        if seen != expected:
            written = [transfer for transfer in transfers if transfer.write]
            self.errors.append("%s: TPL_DMAC_LO of port 0 reads 0x%08x after reset, expected 0x%08x (%s)"
                               % (name, seen, expected, "; ".join(
                                   "%s ended at edge %s with pslverr %s" % (transfer, transfer.end_edge,
                                                                            transfer.pslverr)
                                   for transfer in written)))
        await env.expect_read(REG_ID, ID_VALUE, "ID after reset")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_register_access_in_reset(dut):
    """Transfers started while rst_n is low: each one either completes in
    reset with pslverr and no effect, or is held with pready low and carried
    out after reset. None completes with OKAY in reset."""
    env = CvyEnv(dut)
    await env.start(sacrifice=False)
    bench = ResetBench(env)
    for name, first_setup, transfers in SEQUENCES:
        await env.write(DMAC_LO, BEFORE_VALUE)
        await env.expect_read(DMAC_LO, BEFORE_VALUE, "TPL_DMAC_LO before reset")
        done = await bench.run(name, first_setup, transfers)
        await bench.judge(name, done)
        env.cover("transfers completed in reset", sum(t.end_edge is not None and t.end_edge <= RESET_CYCLES
                                                      for t in done))
        env.cover("transfers completed after reset", sum(t.end_edge is not None and t.end_edge > RESET_CYCLES
                                                   for t in done))
    env.finish(bench.errors)
