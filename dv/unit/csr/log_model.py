"""Drop log and interrupt status, cycle by cycle, as the interface
specification describes them (Drop log and interrupt)."""

from collections import deque

LOG_COUNT = 0x0800
LOG_LOST = 0x0804
LOG_POP = 0x0808
LOG_ENTRY0 = 0x0810
LOG_ENTRY1 = 0x0814
LOG_ENTRY2 = 0x0818
IRQ_STATUS = 0x0010
IRQ_ENABLE = 0x0014

DROP_LOGGED = 1 << 0
LOG_OVERFLOW = 1 << 1
CMD_DONE = 1 << 2
TIME_STEP = 1 << 3
KEY_DONE = 1 << 4
IRQ_BITS = DROP_LOGGED | LOG_OVERFLOW | CMD_DONE | TIME_STEP | KEY_DONE

LOG_DEPTH = 256
COMMIT_DEPTH = 4
INGRESS_DEPTH = 4
EGRESS_DEPTH = 3
NUM_PORT = 20
EGRESS_FULL = 13
COMMIT, INGRESS, EGRESS = 0, 1, 2


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if strobe >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class Cycle:
    """What the unit sees in one clock cycle."""

    def __init__(self):
        self.commit = None  # (reason, source, state index) of a drop at commit
        self.ingress = None  # (reason, source)
        self.egress = 0  # bitmap of egress-full drops
        self.time_ns = 0
        self.time_step = False
        self.pop = False  # setup phase of a LOG_POP write
        self.write = None  # (address, data, strobe) in the first access cycle of a write


class LogModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.reported = Cycle()
        self.commit_queue = deque()
        self.ingress_queue = deque()
        self.egress_count = [0] * NUM_PORT
        self.last_class = EGRESS
        self.last_port = NUM_PORT - 1
        self.taken = None
        self.ring = deque()
        self.lost = 0
        self.entry = (0, 0, 0, 0, 0)  # valid, reason, source, state index, time
        self.entry_load = None
        self.irq_status = 0
        self.irq_enable = 0
        self.irq = False
        self.irq_enable_used = 0
        self.drop_count = [0] * 16
        self.written = 0
        self.taken_from = [0, 0, 0]
        self.overwritten = 0
        self.offered = 0
        self.events = {"pop with write": 0, "pop of full log with write": 0, "pop of empty log": 0,
                       "pop of empty log with write": 0, "lost": 0, "overwrite": 0, "event during clear": 0}

    # register values seen by a transfer whose first access cycle is the coming cycle
    def read(self, address):
        valid, reason, source, state, time = self.entry
        if address == LOG_COUNT:
            return len(self.ring)
        if address == LOG_POP:
            return 0
        if address == LOG_ENTRY0:
            return valid | reason << 4 | source << 8 | state << 16
        if address == LOG_ENTRY1:
            return time & 0xFFFFFFFF
        if address == LOG_ENTRY2:
            return time >> 32
        if address == IRQ_STATUS:
            return self.irq_status
        if address == IRQ_ENABLE:
            return self.irq_enable
        return None

    def _ready(self, klass):
        if klass == COMMIT:
            return bool(self.commit_queue)
        if klass == INGRESS:
            return bool(self.ingress_queue)
        return any(self.egress_count)

    def _take(self):
        for step in (1, 2, 3):
            klass = (self.last_class + step) % 3
            if self._ready(klass):
                break
        else:
            return None
        self.last_class = klass
        self.taken_from[klass] += 1
        if klass == COMMIT:
            return self.commit_queue.popleft()
        if klass == INGRESS:
            reason, source = self.ingress_queue.popleft()
            return reason, source, 0
        for step in range(1, NUM_PORT + 1):
            port = (self.last_port + step) % NUM_PORT
            if self.egress_count[port]:
                self.egress_count[port] -= 1
                self.last_port = port
                return EGRESS_FULL, port, 0
        raise AssertionError("egress queue ready with no port pending")

    def step(self, cycle):
        """Advance over one cycle, given what the unit saw in it."""
        status_before = self.irq_status
        self.irq = bool(self.irq_status & self.irq_enable)
        self.irq_enable_used = self.irq_enable
        events = 0

        # entry registers load in the access phase of the pop
        if self.entry_load is not None:
            self.entry = self.entry_load
            self.entry_load = None

        # the pop takes the oldest entry written before this cycle
        writing = self.taken is not None
        if cycle.pop:
            if self.ring:
                reason, source, state, time = self.ring.popleft()
                self.entry_load = (1, reason, source, state, time)
                self.events["pop with write"] += writing
                self.events["pop of full log with write"] += writing and len(self.ring) == LOG_DEPTH - 1
            else:
                self.entry_load = (0, 0, 0, 0, 0)
                self.events["pop of empty log"] += 1
                self.events["pop of empty log with write"] += writing

        # the entry taken last cycle is written now, with this cycle's time
        if writing:
            if len(self.ring) == LOG_DEPTH:
                self.ring.popleft()
                events |= LOG_OVERFLOW
                self.overwritten += 1
                self.events["overwrite"] += 1
            self.ring.append(self.taken + (cycle.time_ns,))
            self.written += 1
            events |= DROP_LOGGED

        # drops reported last cycle meet their queues, judged full before the take
        arrived = self.reported
        commit_full = len(self.commit_queue) == COMMIT_DEPTH
        ingress_full = len(self.ingress_queue) == INGRESS_DEPTH
        egress_full = [count == EGRESS_DEPTH for count in self.egress_count]
        self.taken = self._take()
        lost = 0
        if arrived.commit is not None:
            if commit_full:
                lost += 1
            else:
                self.commit_queue.append(arrived.commit)
        if arrived.ingress is not None:
            if ingress_full:
                lost += 1
            else:
                self.ingress_queue.append(arrived.ingress)
        for port in range(NUM_PORT):
            if arrived.egress >> port & 1:
                if egress_full[port]:
                    lost += 1
                else:
                    self.egress_count[port] += 1
        if lost:
            events |= LOG_OVERFLOW
            self.lost += lost
            self.events["lost"] += lost

        # counters take every drop
        if cycle.commit is not None:
            self.drop_count[cycle.commit[0]] += 1
            self.offered += 1
        if cycle.ingress is not None:
            self.drop_count[cycle.ingress[0]] += 1
            self.offered += 1
        egress_drops = bin(cycle.egress).count("1")
        self.drop_count[EGRESS_FULL] += egress_drops
        self.offered += egress_drops
        self.reported = cycle

        # interrupt status: an event keeps its bit set through a clearing write
        if cycle.time_step:
            events |= TIME_STEP
        clear = 0
        if cycle.write is not None:
            address, data, strobe = cycle.write
            if address == IRQ_STATUS:
                clear = data & strobe_mask(strobe)
                if clear & events & status_before:
                    self.events["event during clear"] += 1
            elif address == IRQ_ENABLE:
                self.irq_enable = (self.irq_enable & ~strobe_mask(strobe) | data & strobe_mask(strobe)) & IRQ_BITS
        self.irq_status = ((status_before & ~clear) | events) & IRQ_BITS

    def queued(self):
        return len(self.commit_queue) + len(self.ingress_queue) + sum(self.egress_count) + (self.taken is not None)
