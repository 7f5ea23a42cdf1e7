"""rst_n is asynchronous and the block releases it synchronously inside, so
the edge that first samples rst_n high can fall before or after the
internal release. The tests therefore raise rst_n at a falling edge and
count the first cycle after reset as the clock cycle that starts at the
next rising edge. Inputs driven for that cycle are sampled at the edge
that closes it, and an APB transfer whose setup phase is in that cycle has
its two access cycles in the two cycles after it. The cycle in which
rst_n rose is not counted.

A read returns the value a register holds in its first access cycle, so
STATUS reads place the first cycle that holds INIT_DONE. The receive ports
accept beats from the cycle after that one, as irq follows the bits of
IRQ_STATUS one cycle after they are set. Every receive port offers a beat
from the first cycle after reset, and tready is low only during reset and
initialization, so the first beat must be taken in exactly that cycle. A
command is refused only before INIT_DONE, so a command write whose first
access cycle is the first that holds INIT_DONE must be accepted, and one a
cycle earlier refused.
"""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from cvy_env import NUM_ETH, CvyEnv, EthRxItem, as_int
from cvy_frames import CanFrame
from cvy_model import (IRQ_CMD_DONE, IRQ_KEY_DONE, REG_FREE_CELLS, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS,
                       REG_KEY_CMD, REG_ST_CMD, REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_GEN, REG_ST_TIME0,
                       REG_ST_TIME1, REG_STATUS, REG_TBL_ACT0, REG_TBL_CMD, REG_TUN_CFG, REG_TUN_CTRL,
                       REG_TUN_FLUSH, RSN_INVALID_KEY, ST_OP_INIT, ST_OP_READ, STATUS_CMD_BUSY,
                       STATUS_CMD_VALID, STATUS_INIT_DONE, STATUS_KEY_BUSY, STATUS_ST_BUSY, TBL_OP_READ,
                       TBL_OP_WRITE, TBL_TGT_DEFAULT, key_value_reg, st_cmd, tbl_cmd)
from cvy_routes import routes_to_every_port
from cvy_tables import NUM_CAN, PORT_ETH0, Action
from cvy_traffic import Traffic

REG_CNT_SNAP = 0x0900
REG_CNT_STATUS = 0x0904
REG_ROUTE_CNT_CMD = 0x0908
REG_ROUTE_ACCEPT = 0x090C
REG_ROUTE_DROP = 0x0910
STATUS_BUSY = STATUS_CMD_BUSY | STATUS_ST_BUSY | STATUS_KEY_BUSY
NUM_RX = NUM_CAN + NUM_ETH
COMMANDS = ("table", "state", "key", "snapshot", "route count")
# targets of the commands under test
SPARE_DEFAULT = 23
SPARE_STATE = 4183
SPARE_KEY = 63
SECURED_BUS = 5
SECURED_STATE = 4000


def port_name(port):
    return "can%d" % port if port < NUM_CAN else "eth%d" % (port - PORT_ETH0)


def bit_names(bits, kind):
    names = []
    for port in range(NUM_RX):
        if bits >> port & 1:
            names.append("%s %s" % (port_name(port), kind))
    return names


class Epoch:
    """What the port watch saw from one assertion of rst_n to the next."""

    def __init__(self, number):
        self.number = number
        self.release = None
        self.status = []
        self.first_ready = {}
        self.first_taken = {}
        self.offer_gap = {}
        self.eth_ready_low = []
        self.sink_ready = None
        self.offering = 0

    @property
    def first_cycle(self):
        return self.release + 1


class PortWatch:
    """Samples the handshakes of every port in the middle of each cycle.
    Cycle n starts at the n-th rising edge, so a handshake seen in cycle n
    completes at the edge that closes it."""

    def __init__(self, dut, errors):
        self.dut = dut
        self.errors = errors
        self.cycle = 0
        self.epochs = [Epoch(0)]
        self.handles = [(getattr(dut, "eth%d_rx_tvalid" % port), getattr(dut, "eth%d_rx_tready" % port),
                         getattr(dut, "eth%d_tx_tvalid" % port), getattr(dut, "eth%d_tx_tready" % port))
                        for port in range(NUM_ETH)]
        cocotb.start_soon(self._run())

    @property
    def epoch(self):
        return self.epochs[-1]

    def begin(self):
        self.epochs.append(Epoch(len(self.epochs)))
        return self.epoch

    def sample(self):
        dut = self.dut
        rx_valid = as_int(dut.can_rx_valid)
        rx_ready = as_int(dut.can_rx_ready)
        tx_valid = as_int(dut.can_tx_valid)
        tx_ready = as_int(dut.can_tx_ready)
        for port, (valid, ready, out_valid, out_ready) in enumerate(self.handles):
            shift = PORT_ETH0 + port
            rx_valid |= as_int(valid) << shift
            rx_ready |= as_int(ready) << shift
            tx_valid |= as_int(out_valid) << shift
            tx_ready |= as_int(out_ready) << shift
        return as_int(dut.rst_n), rx_valid, rx_ready, tx_valid, tx_ready

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.check(*self.sample())

    def check(self, rst_n, rx_valid, rx_ready, tx_valid, tx_ready):
        cycle = self.cycle
        epoch = self.epoch
        if not rst_n or epoch.release is None or cycle == epoch.release:
            loud = bit_names(rx_ready, "rx ready") + bit_names(tx_valid, "tx valid")
            if loud:
                state = "in reset" if not rst_n else "in the cycle rst_n rose"
                self.errors.append("cycle %d %s (epoch %d): %s" % (cycle, state, epoch.number, ", ".join(loud)))
            return
        if cycle == epoch.first_cycle:
            epoch.sink_ready = tx_ready
        for port in range(NUM_RX):
            if port in epoch.first_taken:
                if port >= PORT_ETH0 and not rx_ready >> port & 1:
                    epoch.eth_ready_low.append((port, cycle))
                continue
            if rx_ready >> port & 1 and port not in epoch.first_ready:
                epoch.first_ready[port] = cycle
            if rx_valid >> port & 1 and rx_ready >> port & 1:
                epoch.first_taken[port] = cycle
            elif (cycle >= epoch.first_cycle and epoch.offering >> port & 1 and not rx_valid >> port & 1
                  and port not in epoch.offer_gap):
                epoch.offer_gap[port] = cycle


class Access:
    def __init__(self, write, address, data, setup):
        self.write = write
        self.address = address
        self.data = data
        self.setup = setup
        self.result = None
        self.error = False
        self.waits = 0

    @property
    def access(self):
        return self.setup + 1

    def __repr__(self):
        kind = "write 0x%04x = 0x%08x" % (self.address, self.data) if self.write else "read 0x%04x" % self.address
        return "%s with setup in cycle %d" % (kind, self.setup)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.env = CvyEnv(dut)
        self.rng = self.env.rng
        self.traffic = Traffic(self.rng)
        self.errors = self.env.errors
        self.watch = PortWatch(dut, self.errors)
        self.model = self.env.model
        self.init_cycles = None
        self.probes = set()
        self.asserted = True
        self.strict = False
        self.follow = False

    # register port, one transfer at a time on chosen cycles

    async def edge(self):
        """Waits for the next rising edge; returns the cycle it starts.
        Drives come 1 ps after the edge, after the APB master of the
        environment has let go of the bus."""
        await RisingEdge(self.dut.clk)
        await Timer(1, "ps")
        return self.watch.cycle

    async def transfer(self, write, address, data=0, strobe=0xF, cut_after=None):
        """One transfer whose setup phase is the current cycle. cut_after
        asserts rst_n in the middle of the given cycle of the transfer (0
        setup, 1 and 2 access) and ends it there, with prdata as it was
        just before."""
        dut = self.dut
        access = Access(write, address, data, self.watch.cycle)
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data if write else 0
        dut.apb_pstrb.value = strobe if write else 0
        dut.apb_pprot.value = 0
        dut.apb_penable.value = 0
        dut.apb_psel.value = 1
        phase = 0
        while True:
            await FallingEdge(dut.clk)
            if cut_after == phase:
                access.result = as_int(dut.apb_prdata)
                self.assert_reset()
                await self.edge()
                self.idle_bus()
                return access
            if phase > 0:
                await ReadOnly()
                if as_int(dut.apb_pready):
                    access.result = as_int(dut.apb_prdata)
                    access.error = bool(as_int(dut.apb_pslverr))
                    break
                access.waits += 1
                if access.waits > 20:
                    self.errors.append("%s: no pready after 20 cycles" % access)
                    raise AssertionError("\n".join(self.errors))
            await self.edge()
            dut.apb_penable.value = 1
            phase += 1
        if access.waits != 1:
            self.errors.append("%s: %d wait states" % (access, access.waits))
        await self.edge()
        self.idle_bus()
        return access

    def idle_bus(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0

    async def read_plain(self, address, what="register"):
        access = await self.transfer(False, address)
        expected, expected_error = self.model.read(address)
        if access.error != expected_error or access.result != expected:
            self.errors.append("%s, %s: read 0x%08x pslverr %d, expected 0x%08x pslverr %d"
                               % (what, access, access.result, access.error, expected, expected_error))
        return access

    async def write_plain(self, address, value, what="register"):
        access = await self.transfer(True, address, value)
        expected_error = self.model.write(address, value)
        if access.error != expected_error:
            self.errors.append("%s, %s: pslverr %d, expected %d" % (what, access, access.error, expected_error))
        return access

    async def read_status(self):
        access = await self.transfer(False, REG_STATUS)
        self.watch.epoch.status.append((access.access, bool(access.result & STATUS_INIT_DONE)))
        return access

    # reset

    def assert_reset(self):
        """Asserts rst_n now, as a MAC, CAN controller and APB master in the
        same reset would see it: the sinks take nothing and the sources drop
        their frames."""
        self.dut.rst_n.value = 0
        self.asserted = True
        self.watch.begin()
        self.env.hold_sinks(True)

    def clear_sources(self):
        # the drivers keep the gap after the last frame, which a reset cuts
        env = self.env
        env.eth_rx.clear()
        env.can_rx.clear()
        env.eth_rx.next_cycle = [0] * NUM_ETH
        env.can_rx.hold_until = [0] * NUM_CAN

    async def reset(self, cycles, keep_sources=False):
        """Asserts rst_n at a falling edge unless it is already low, holds it
        over the given number of rising edges and releases it at the falling
        edge after the last. Returns the first cycle after reset."""
        if not self.asserted:
            await FallingEdge(self.dut.clk)
            self.assert_reset()
        if not keep_sources:
            self.clear_sources()
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.release()
        return self.watch.epoch.first_cycle

    def release(self):
        env = self.env
        epoch = self.watch.epoch
        epoch.release = self.watch.cycle
        env.forget()
        self.model.init_done = False
        env.release()
        self.asserted = False
        self.offer_tails()

    def offer_tails(self):
        """Queues a frame tail on every receive port that has nothing to
        send, so that each port offers a beat from the first cycle after
        reset. A tail that the block did not discard would be counted as a
        length or RX error drop. With follow set, a frame comes right behind
        each tail, before any route is installed, so that the model expects
        it to be dropped as no route."""
        env = self.env
        rng = self.rng
        traffic = self.traffic
        epoch = self.watch.epoch
        for port in range(NUM_ETH):
            if env.eth_rx.port_idle(port):
                tail = bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 40)))
                env.eth_rx.send(port, EthRxItem(tail, error=rng.random() < 0.5))
                if self.follow:
                    env.send_eth(port, traffic.eth_frame())
        for bus in range(NUM_CAN):
            if not env.can_rx.queues[bus] and env.can_rx.active[bus] is None:
                frame = CanFrame(0x100 + bus, 0, 0, 0, 0, 8, bytes(rng.getrandbits(8) for _ in range(8)),
                                 stamp=rng.getrandbits(40), beats=rng.randrange(2, 5))
                env.can_rx.send(bus, frame)
                if self.follow:
                    env.send_can(bus, traffic.can_frame())
        epoch.offering = (1 << NUM_RX) - 1

    # bring-up after a release

    async def first_accesses(self):
        """Transfers from the first cycle after reset: a write and reads of
        plain registers, read or write first by turns."""
        first = await self.edge()
        epoch = self.watch.epoch
        if first != epoch.first_cycle:
            self.errors.append("testbench: first transfer set up in cycle %d, reset ended before cycle %d"
                               % (first, epoch.first_cycle))
        value = self.rng.getrandbits(32)
        if epoch.number % 2:
            await self.read_plain(REG_TUN_CFG, "first read after reset")
            await self.write_plain(REG_TUN_FLUSH, value, "first write after reset")
        else:
            await self.write_plain(REG_TUN_FLUSH, value, "first write after reset")
            await self.read_plain(REG_TUN_FLUSH, "read after the first write")
        await self.read_plain(REG_ID, "ID after reset")

    async def refused_commands(self):
        """Each command before INIT_DONE gets pslverr and changes nothing
        that a read can see."""
        before = await self.read_status()
        if before.result & STATUS_BUSY:
            self.env.log.info("STATUS 0x%x during initialization with no command written", before.result)
            self.env.cover("busy bits during initialization")
        for kind in COMMANDS:
            await self.prepare(kind)
            access = await self.command_write(kind)
            status = await self.read_status()
            if status.result & STATUS_INIT_DONE:
                self.errors.append("INIT_DONE already set %d cycles after reset"
                                   % (status.access - self.watch.epoch.first_cycle))
                continue
            if not access.error:
                self.errors.append("%s command before INIT_DONE, %s: no pslverr" % (kind, access))
            if status.result != before.result:
                self.errors.append("STATUS 0x%x after a refused %s command, 0x%x before it"
                                   % (status.result, kind, before.result))
            await self.check_idle(kind)

    async def check_idle(self, kind):
        counters = await self.transfer(False, REG_CNT_STATUS)
        if counters.result or counters.error:
            self.errors.append("CNT_STATUS 0x%x pslverr %d after a refused %s command"
                               % (counters.result, counters.error, kind))
        irq = await self.transfer(False, REG_IRQ_STATUS)
        if irq.result & (IRQ_CMD_DONE | IRQ_KEY_DONE):
            self.errors.append("IRQ_STATUS 0x%x after a refused %s command" % (irq.result, kind))
        for address in (REG_TBL_CMD, REG_ST_CMD):
            await self.read_plain(address, "command register after a refused %s command" % kind)

    async def prepare(self, kind):
        """Loads the data registers of a command with values that a command
        taken by mistake would leave visible."""
        rng = self.rng
        if kind == "table":
            action = Action(dest=rng.getrandbits(20), state_idx=SPARE_STATE, eth_class=rng.randrange(4)).pack()
            for word in range(4):
                await self.write_plain(REG_TBL_ACT0 + 4 * word, action >> 32 * word & 0xFFFFFFFF)
        elif kind == "state":
            for address in (REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_TIME0, REG_ST_TIME1):
                await self.write_plain(address, rng.getrandbits(32) | 1)
        elif kind == "key":
            for word in range(4):
                await self.write_plain(key_value_reg(word), rng.getrandbits(32))

    async def command_write(self, kind, cut_after=None):
        """Writes the command of a kind with no model update, for the caller
        to judge."""
        address, value = {
            "table": (REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, TBL_TGT_DEFAULT, SPARE_DEFAULT)),
            "state": (REG_ST_CMD, st_cmd(ST_OP_INIT, SPARE_STATE)),
            "key": (REG_KEY_CMD, SPARE_KEY),
            "snapshot": (REG_CNT_SNAP, self.rng.getrandbits(32)),
            "route count": (REG_ROUTE_CNT_CMD, SPARE_STATE),
        }[kind]
        return await self.transfer(True, address, value, cut_after=cut_after)

    async def wait_init(self, phase=0, aim=None, limit=12000):
        """Reads STATUS back to back until INIT_DONE. phase delays the first
        read by that many cycles, which moves the reads against the cycle
        INIT_DONE is set. aim = (kind, cycle) places that command write with
        its first access in the given cycle, or as soon as INIT_DONE shows
        before it. Returns the command's transfer."""
        epoch = self.watch.epoch
        command = None
        if aim is not None:
            await self.prepare(aim[0])
        for _ in range(phase):
            await self.edge()
        while self.watch.cycle - epoch.first_cycle < limit:
            if aim is not None and command is None:
                gap = aim[1] - (self.watch.cycle + 1)
                if gap < 0:
                    self.errors.append("testbench: the %s command could not be placed in cycle %d" % aim)
                    aim = None
                elif gap < 3:
                    for _ in range(gap):
                        await self.edge()
                    command = await self.command_write(aim[0])
                    continue
            status = await self.read_status()
            if status.result & STATUS_INIT_DONE:
                if aim is not None and command is None:
                    command = await self.command_write(aim[0])
                break
        else:
            self.errors.append("INIT_DONE not set %d cycles after reset" % limit)
            raise AssertionError("\n".join(self.errors))
        # the CAN adapter may take the buses' first frames one after another
        await ClockCycles(self.dut.clk, 200)
        self.judge(epoch)
        self.model.init_done = True
        return command

    def judge(self, epoch):
        """Checks the first handshakes of an epoch against its STATUS reads
        and returns the first cycle that held INIT_DONE, one before the
        first beat."""
        first = epoch.first_cycle
        errors = self.errors
        clear = [cycle for cycle, done in epoch.status if not done]
        done = [cycle for cycle, done in epoch.status if done]
        if clear and done and max(clear) > min(done):
            errors.append("epoch %d: STATUS.INIT_DONE read as set in cycle %d and clear in cycle %d"
                          % (epoch.number, min(done), max(clear)))
        low = max(clear) + 1 if clear else first
        high = min(done)
        for port, cycle in sorted(epoch.offer_gap.items()):
            errors.append("testbench: %s offered no beat in cycle %d" % (port_name(port), cycle))
        for port in range(NUM_RX):
            if port not in epoch.first_taken:
                errors.append("epoch %d: %s took no beat after reset" % (epoch.number, port_name(port)))
            if epoch.first_ready.get(port, high + 1) <= low:
                errors.append("epoch %d: %s ready %d cycles after reset, INIT_DONE not held before %d"
                              % (epoch.number, port_name(port), epoch.first_ready[port] - first, low - first))
        eth = [epoch.first_taken.get(PORT_ETH0 + port) for port in range(NUM_ETH)]
        can = [epoch.first_taken[bus] for bus in range(NUM_CAN) if bus in epoch.first_taken]
        taken = min([cycle for cycle in eth if cycle is not None] or [None])
        epoch.init_done = high if taken is None or taken - 1 > high else taken - 1
        if taken is None or not self.strict:
            return self.record(epoch, taken)
        if None in eth or len(set(eth)) != 1:
            errors.append("epoch %d: first beats of the Ethernet ports %s cycles after reset"
                          % (epoch.number, [None if cycle is None else cycle - first for cycle in eth]))
        if taken - 1 > high:
            errors.append("epoch %d: first Ethernet beat taken %d cycles after reset, INIT_DONE held from "
                          "cycle %d or earlier" % (epoch.number, taken - first, high - first))
        if can and min(can) != taken:
            ready = [epoch.first_ready[bus] - first for bus in range(NUM_CAN) if bus in epoch.first_ready]
            errors.append("epoch %d: first CAN beat taken %d cycles after reset, the Ethernet ports' %d cycles "
                          "after reset (first can_rx_ready %d cycles after reset)"
                          % (epoch.number, min(can) - first, taken - first, min(ready)))
        return self.record(epoch, taken)

    def record(self, epoch, taken):
        first = epoch.first_cycle
        sinks = epoch.sink_ready
        if sinks is None or sinks != (1 << NUM_RX) - 1:
            self.errors.append("testbench: transmit ready 0x%s in the first cycle after reset"
                               % ("%05x" % sinks if sinks is not None else "unseen"))
        for cycle, _ in epoch.status:
            self.probes.add(cycle - epoch.init_done)
        if self.init_cycles is None:
            self.init_cycles = epoch.init_done - first
        elif epoch.init_done - first != self.init_cycles:
            self.env.log.info("initialization took %d cycles, %d before", epoch.init_done - first,
                              self.init_cycles)
        self.env.log.info("epoch %d: first beats taken %s cycles after reset, INIT_DONE read at offsets %s",
                          epoch.number, None if taken is None else taken - first,
                          ", ".join("%d:%d" % (cycle - epoch.init_done, done)
                                    for cycle, done in epoch.status[-3:]))
        return epoch.init_done

    async def bring_up(self, phase=0, aim=None, refusals=True):
        await self.first_accesses()
        if refusals:
            await self.refused_commands()
        return await self.wait_init(phase, aim)

    def check_probes(self):
        if not {-1, 0} <= self.probes:
            self.errors.append("STATUS never read in the cycle before and the first cycle that held INIT_DONE "
                               "(offsets seen: %s)" % sorted(offset for offset in self.probes if -4 < offset < 4))

    # command effects after initialization

    async def check_effects(self, accepted, what):
        """Reads back what each command would have changed. accepted holds
        the kinds that the block took, which the model applied too."""
        env = self.env
        await env.wait_commands()
        await env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_DEFAULT, SPARE_DEFAULT))
        status = await env.read(REG_STATUS)
        if bool(status & STATUS_CMD_VALID) != bool(self.model.cmd_valid):
            self.errors.append("%s: default %d valid %d, expected %d" % (what, SPARE_DEFAULT,
                                                                          bool(status & STATUS_CMD_VALID),
                                                                          self.model.cmd_valid))
        elif self.model.cmd_valid:
            for word in range(4):
                await env.expect_read(REG_TBL_ACT0 + 4 * word, what="%s: default %d" % (what, SPARE_DEFAULT))
        await env.command(REG_ST_CMD, st_cmd(ST_OP_READ, SPARE_STATE))
        for address in (REG_ST_GEN, REG_ST_FRESH0, REG_ST_FRESH1, REG_ST_TIME0, REG_ST_TIME1):
            await env.expect_read(address, what="%s: state %d" % (what, SPARE_STATE))
        await env.wait_key()
        irq = await env.read(REG_IRQ_STATUS, check=False)
        if bool(irq & IRQ_KEY_DONE) != ("key" in accepted):
            self.errors.append("%s: IRQ_STATUS 0x%x, KEY_DONE expected %d" % (what, irq, "key" in accepted))
        await env.write(REG_IRQ_STATUS, 0x1F)
        for address, name in ((REG_CNT_STATUS, "CNT_STATUS"), (REG_ROUTE_ACCEPT, "ROUTE_ACCEPT"),
                              (REG_ROUTE_DROP, "ROUTE_DROP")):
            value = await env.read(address, check=False)
            if value:
                self.errors.append("%s: %s 0x%x with nothing counted" % (what, name, value))

    # traffic after initialization

    async def traffic_round(self, secured_key=None):
        """Routes on every source, one CAN route to every egress so that
        each transmit port sends, and frames on every receive port."""
        env = self.env
        rng = self.rng
        traffic = self.traffic
        await env.write(REG_IRQ_STATUS, 0x1F)
        routes = await routes_to_every_port(env, traffic, exact_count=6, tern_count=2)
        secured = None
        if secured_key is not None:
            await env.set_sec_profile(1, 4, 1, 8, 16)
            secured = Action(dest=1 << (SECURED_BUS + 1), sec_prof=1, key_idx=secured_key,
                             data_id=rng.getrandbits(16), state_idx=SECURED_STATE)
            await routes.default(SECURED_BUS, secured)

        for port in range(NUM_ETH):
            for _ in range(3):
                env.send_eth(port, traffic.eth_frame(), gap=rng.randrange(0, 60))
        for bus in range(NUM_CAN):
            env.send_can(bus, traffic.can_frame(), gap=rng.randrange(0, 200))
        # an identifier outside the route keys, so that the route to every egress takes it
        env.send_can(0, traffic.can_frame(ide=1, ident=rng.getrandbits(29)))
        if secured is not None:
            outcome = env.send_can(SECURED_BUS, CanFrame(0x123, 0, 0, 0, 0, 8, bytes(range(8)),
                                                         stamp=traffic.new_stamp()))
        await env.drain()
        self.errors.extend(await env.check_traffic())
        if secured is not None and outcome.reason != RSN_INVALID_KEY:
            self.errors.append("testbench: the model gave the secured PDU reason %d, not invalid key"
                               % outcome.reason)
        missing = [PORT_ETH0 + port for port, monitor in enumerate(env.monitors) if not monitor.closed]
        missing += [bus for bus in range(NUM_CAN) if not env.can_tx.closed[bus]]
        if missing:
            self.errors.append("epoch %d: no closing beat on egress %s" % (self.watch.epoch.number, missing))
        await env.expect_read(REG_FREE_CELLS, 4096, "FREE_CELLS after traffic")

    def finish(self):
        for epoch in self.watch.epochs:
            for port, cycle in epoch.eth_ready_low[:4]:
                self.errors.append("epoch %d: %s tready low %d cycles after reset, after its first beat"
                                   % (epoch.number, port_name(port), cycle - epoch.first_cycle))
        self.env.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_first_access_after_reset(dut):
    """Three resets with the STATUS reads moved by one cycle each time: a
    plain read and write in the first cycle after reset, every command
    refused before INIT_DONE, every receive port taking its first beat in
    the cycle after the first that holds INIT_DONE, the discarded tails, the
    closing beats and routed traffic."""
    bench = Bench(dut)
    bench.strict = True
    bench.follow = True
    for phase in range(3):
        await bench.reset(8 + 3 * phase)
        await bench.bring_up(phase=phase)
        await bench.check_effects(set(), "commands refused before INIT_DONE")
        await bench.traffic_round(secured_key=SPARE_KEY if phase == 0 else None)
    bench.check_probes()
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_commands_at_init_done(dut):
    """Each command written with its first access cycle in the cycle before
    INIT_DONE is set and in the cycle it is set."""
    bench = Bench(dut)
    await bench.reset(8)
    await bench.bring_up(refusals=False)
    model = bench.model
    for kind in COMMANDS:
        for offset in (-1, 0):
            first = await bench.reset(bench.rng.randrange(2, 10))
            await bench.first_accesses()
            command = await bench.wait_init(aim=(kind, first + bench.init_cycles + offset))
            if command is None:
                continue
            init_done = bench.watch.epoch.init_done
            if command.access != init_done + offset:
                bench.errors.append("%s command placed %d cycles from INIT_DONE, %d planned"
                                    % (kind, command.access - init_done, offset))
            refused = command.access < init_done
            what = "%s command %d cycles from INIT_DONE" % (kind, command.access - init_done)
            if command.error != refused:
                bench.errors.append("%s: pslverr %d, expected %d" % (what, command.error, refused))
            bench.env.cover("command %s the cycle INIT_DONE is set" % ("before" if refused else "in"))
            if kind in ("table", "state", "key"):
                model.init_done = not refused
                model.write(command.address, command.data)
                model.init_done = True
            await bench.check_effects(set() if refused else {kind}, what)
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_during_init(dut):
    """A reset in the middle of initialization, with every receive port
    offering throughout: initialization starts again and the first-cycle
    checks hold after the second release."""
    bench = Bench(dut)
    rng = bench.rng
    await bench.reset(8)
    await bench.bring_up(refusals=False)
    for keep_sources in (True, False):
        first = await bench.reset(8)
        await bench.first_accesses()
        await ClockCycles(dut.clk, rng.randrange(500, bench.init_cycles - 500))
        status = await bench.read_status()
        if status.result & STATUS_INIT_DONE:
            bench.errors.append("INIT_DONE set %d cycles after reset" % (status.access - first))
        await bench.reset(rng.randrange(2, 12), keep_sources=keep_sources)
        await bench.bring_up(phase=rng.randrange(3))
        if bench.watch.epoch.init_done < first + bench.init_cycles:
            bench.errors.append("initialization cut by a reset ended %d cycles after the first release"
                                % (bench.watch.epoch.init_done - first))
        await bench.check_effects(set(), "commands refused before INIT_DONE")
        await bench.traffic_round()
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_one_cycle_reset(dut):
    """rst_n low over a single rising edge, once in traffic and once during
    initialization."""
    bench = Bench(dut)
    env = bench.env
    rng = bench.rng
    traffic = bench.traffic
    await bench.reset(8)
    await bench.bring_up(refusals=False)
    await bench.traffic_round()
    await env.write(REG_TUN_CTRL, 0xF)

    for port in range(NUM_ETH):
        for _ in range(6):
            env.send_eth(port, traffic.eth_frame(size=rng.randrange(200, 1500)), gap=rng.randrange(0, 30))
    for bus in range(NUM_CAN):
        for _ in range(3):
            env.send_can(bus, traffic.can_frame(fdf=1, dlc=rng.randrange(9, 16)), gap=rng.randrange(0, 30))
    await ClockCycles(dut.clk, rng.randrange(300, 900))
    first = await bench.reset(1)
    await bench.first_accesses()
    await bench.refused_commands()
    await ClockCycles(dut.clk, 200)
    await bench.reset(1, keep_sources=True)
    await bench.bring_up(phase=rng.randrange(3))
    if bench.watch.epoch.init_done < first + bench.init_cycles:
        bench.errors.append("initialization cut by a one-cycle reset ended %d cycles after the release before"
                            % (bench.watch.epoch.init_done - first))
    await env.expect_read(REG_TUN_CTRL, what="TUN_CTRL after a one-cycle reset")
    await bench.check_effects(set(), "commands refused before INIT_DONE")
    await bench.traffic_round()
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_reset_in_access(dut):
    """rst_n asserted in each cycle of a register write and of a read, and
    while a table, state or key command runs. Nothing of the cut transfer or
    the command remains after reset, and the first-cycle checks hold."""
    bench = Bench(dut)
    env = bench.env
    rng = bench.rng
    await bench.reset(8)
    await bench.bring_up(refusals=False)

    for write in (True, False):
        for phase in range(3):
            await bench.edge()
            if write:
                await bench.transfer(True, REG_IRQ_ENABLE, rng.randrange(1, 32), cut_after=phase)
            else:
                await bench.transfer(False, REG_TUN_CFG, cut_after=phase)
            await bench.reset(rng.randrange(1, 6))
            await bench.bring_up(phase=phase, refusals=phase == 0)
            await env.expect_read(REG_IRQ_ENABLE, what="IRQ_ENABLE after a reset in a transfer")

    for kind in ("table", "state", "key"):
        for cut in (1, None):
            await bench.edge()
            await bench.prepare(kind)
            await bench.edge()
            if cut is None:
                access = await bench.command_write(kind)
                if access.error:
                    bench.errors.append("%s command after initialization: pslverr" % kind)
                status = await bench.transfer(False, REG_STATUS, cut_after=2)
                what = "reset while a %s command runs" % kind
                if status.result & STATUS_BUSY:
                    env.cover("reset while a command is busy")
                else:
                    env.log.warning("%s command done before the reset, STATUS 0x%x", kind, status.result)
            else:
                await bench.command_write(kind, cut_after=cut)
                what = "reset in the access phase of a %s command" % kind
            await bench.reset(rng.randrange(1, 6))
            await bench.bring_up(phase=rng.randrange(3), refusals=False)
            status = await env.read(REG_STATUS)
            if status & STATUS_BUSY:
                bench.errors.append("%s: STATUS 0x%x after initialization" % (what, status))
            await bench.check_effects(set(), what)
    await bench.traffic_round(secured_key=SPARE_KEY)
    bench.check_probes()
    bench.finish()
