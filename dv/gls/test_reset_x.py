import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_PS = 1667
NUM_ETH = 4
NUM_CAN = 16
RESET_CYCLES = 8
INIT_LIMIT = 12000
AFTER_INIT_CYCLES = 300
STATUS_POLL_CYCLES = 37
MAX_WAIT_STATES = 16

REG_STATUS = 0x0008
STATUS_INIT_DONE = 1 << 0
STATUS_CMD_BUSY = 1 << 1
STATUS_ST_BUSY = 1 << 3

# known in every cycle after the release
CONTROL = (["irq", "apb_pready", "apb_pslverr", "can_rx_ready", "can_tx_valid", "can_tx_last", "can_tx_error"]
           + ["eth%d_rx_tready" % port for port in range(NUM_ETH)]
           + ["eth%d_tx_%s" % (port, name) for port in range(NUM_ETH)
              for name in ("tvalid", "tkeep", "tlast", "tuser")])

# low in every reset cycle
QUIET_IN_RESET = (["can_rx_ready", "can_tx_valid"]
                  + ["eth%d_rx_tready" % port for port in range(NUM_ETH)]
                  + ["eth%d_tx_tvalid" % port for port in range(NUM_ETH)])

# per bus, known while that bus's can_tx_valid is high
CAN_HEADER = (("can_tx_data", 64), ("can_tx_id", 29), ("can_tx_ide", 1), ("can_tx_fdf", 1), ("can_tx_brs", 1),
              ("can_tx_esi", 1), ("can_tx_dlc", 4))

INPUTS_IDLE = (["time_step", "time_load", "time_load_ns", "can_rx_valid", "can_rx_data", "can_rx_last",
                "can_rx_id", "can_rx_ide", "can_rx_fdf", "can_rx_brs", "can_rx_esi", "can_rx_dlc", "can_rx_stamp",
                "can_tx_ready"]
               + ["apb_" + name for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")]
               + ["eth%d_rx_%s" % (port, name) for port in range(NUM_ETH)
                  for name in ("tdata", "tkeep", "tvalid", "tlast", "tuser")]
               + ["eth%d_tx_tready" % port for port in range(NUM_ETH)])


def bits(handle):
    """Value as a string, bit 0 last."""
    return str(handle.value).lower()


def unknown(text):
    return any(bit not in "01" for bit in text)


def field(text, index, width):
    end = len(text) - index * width
    return text[end - width:end]


class Watch:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.first_x = {}
        self.errors = []

    def note_x(self, name, text, phase):
        seen = self.first_x.setdefault(name, [self.cycle, phase, text, 0, None])
        seen[3] += 1
        seen[4] = (self.cycle, phase)

    def sample_reset(self):
        for name in QUIET_IN_RESET:
            text = bits(getattr(self.dut, name))
            if unknown(text):
                self.note_x(name, text, "in reset")
            elif "1" in text:
                self.errors.append("cycle %d in reset: %s = %s" % (self.cycle, name, text))

    def sample(self, phase):
        dut = self.dut
        values = {name: bits(getattr(dut, name)) for name in CONTROL}
        for name, text in values.items():
            if unknown(text):
                self.note_x(name, text, phase)

        for port in range(NUM_ETH):
            prefix = "eth%d_tx_" % port
            if values[prefix + "tvalid"] != "1":
                continue
            keep = values[prefix + "tkeep"]
            data = bits(getattr(dut, prefix + "tdata"))
            for byte in range(len(keep)):
                if keep[len(keep) - 1 - byte] == "1" and unknown(field(data, byte, 8)):
                    self.note_x("%stdata byte %d" % (prefix, byte), field(data, byte, 8), phase)

        valid = values["can_tx_valid"]
        for bus in range(NUM_CAN):
            if valid[len(valid) - 1 - bus] != "1":
                continue
            for name, width in CAN_HEADER:
                text = field(bits(getattr(dut, name)), bus, width)
                if unknown(text):
                    self.note_x("%s bus %d" % (name, bus), text, phase)

    def report(self):
        lines = []
        for name, (cycle, phase, text, count, last) in sorted(self.first_x.items(), key=lambda item: item[1][0]):
            lines.append("%s X in %d samples, first in cycle %d (%s) as %s, last in cycle %d (%s)"
                         % (name, count, cycle, phase, text, last[0], last[1]))
        return lines + self.errors


class StatusPoll:
    """Reads STATUS over APB every few cycles, one transfer at a time."""

    def __init__(self, dut, watch):
        self.dut = dut
        self.watch = watch
        self.state = "idle"
        self.waits = 0
        self.first_access = None
        self.init_done_cycle = None
        self.reads = 0

    def drive(self):
        dut = self.dut
        if self.state == "idle" and self.watch.cycle % STATUS_POLL_CYCLES == 0:
            dut.apb_paddr.value = REG_STATUS
            dut.apb_pwrite.value = 0
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            self.state = "setup"
        elif self.state == "setup":
            dut.apb_penable.value = 1
            self.state = "access"
            self.first_access = self.watch.cycle
            self.waits = 0
        elif self.state == "done":
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            self.state = "idle"

    def sample(self, phase):
        if self.state != "access":
            return
        dut = self.dut
        watch = self.watch
        ready = bits(dut.apb_pready)
        if ready != "1":
            self.waits += 1
            if self.waits > MAX_WAIT_STATES:
                raise AssertionError("\n".join(watch.report() + ["STATUS read without pready after %d cycles"
                                                                 % self.waits]))
            return
        self.state = "done"
        self.reads += 1
        data = bits(dut.apb_prdata)
        error = bits(dut.apb_pslverr)
        if unknown(data):
            watch.note_x("apb_prdata of a STATUS read", data, phase)
            return
        if error != "0":
            watch.errors.append("cycle %d: STATUS read with pslverr %s" % (watch.cycle, error))
        status = int(data, 2)
        if status & STATUS_INIT_DONE:
            if self.init_done_cycle is None:
                self.init_done_cycle = self.first_access
        elif self.init_done_cycle is not None:
            watch.errors.append("cycle %d: STATUS 0x%x, INIT_DONE cleared again" % (watch.cycle, status))
        elif status & (STATUS_CMD_BUSY | STATUS_ST_BUSY) != STATUS_CMD_BUSY | STATUS_ST_BUSY:
            watch.errors.append("cycle %d: STATUS 0x%x before INIT_DONE, CMD_BUSY and ST_BUSY not both set"
                                % (watch.cycle, status))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_from_x(dut):
    """Every register and memory starts unknown. Reset, initialization and a
    few hundred cycles after INIT_DONE, with no traffic, and every control
    output known in every cycle after the release."""
    for name in INPUTS_IDLE:
        getattr(dut, name).value = Immediate(0)

    # rst_n falls 1 ps in, so every asynchronous reset sees an edge
    dut.rst_n.value = Immediate(1)
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False))
    await Timer(1, "ps")
    dut.rst_n.value = 0

    watch = Watch(dut)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        watch.cycle += 1
        await FallingEdge(dut.clk)
        await ReadOnly()
        watch.sample_reset()

    # release just after the last falling edge in reset, with every transmit
    # sink ready from then on
    await Timer(1, "ps")
    dut.rst_n.value = 1
    dut.can_tx_ready.value = (1 << NUM_CAN) - 1
    for port in range(NUM_ETH):
        getattr(dut, "eth%d_tx_tready" % port).value = 1
    released = watch.cycle

    poll = StatusPoll(dut, watch)
    not_ready = set()
    end = None
    while end is None or watch.cycle < end:
        await RisingEdge(dut.clk)
        watch.cycle += 1
        await Timer(1, "ps")
        poll.drive()
        await FallingEdge(dut.clk)
        await ReadOnly()
        phase = ("%d cycles after the release" % (watch.cycle - released) if poll.init_done_cycle is None
                 else "%d cycles after INIT_DONE was read" % (watch.cycle - poll.init_done_cycle))
        watch.sample(phase)
        poll.sample(phase)
        if poll.init_done_cycle is not None:
            if end is None:
                end = poll.init_done_cycle + AFTER_INIT_CYCLES
            if watch.cycle > poll.init_done_cycle:
                for port in range(NUM_ETH):
                    name = "eth%d_rx_tready" % port
                    if bits(getattr(dut, name)) == "0" and name not in not_ready:
                        not_ready.add(name)
                        watch.errors.append("cycle %d: %s low after INIT_DONE" % (watch.cycle, name))
        elif watch.cycle - released > INIT_LIMIT:
            raise AssertionError("\n".join(watch.report() + ["INIT_DONE not read %d cycles after the release"
                                                             % INIT_LIMIT]))

    dut._log.info("INIT_DONE read with first access cycle %d, %d cycles after the release; %d STATUS reads",
                  poll.init_done_cycle, poll.init_done_cycle - released, poll.reads)
    problems = watch.report()
    for line in problems:
        dut._log.error(line)
    assert not problems, "%d outputs unknown or wrong after reset" % len(problems)
