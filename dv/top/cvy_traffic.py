import math
import struct

import model_path  # noqa: F401
from cryptography.hazmat.primitives.ciphers import algorithms
from cryptography.hazmat.primitives.cmac import CMAC

from cvy_frames import (DLC_LENGTHS, TPID_CTAG, TPID_STAG, CanFrame, Pdu, build_ipv4_udp,
                        build_tunnel_payload, can_beats, ipv4_checksum)
from cvy_model import (NUM_ETH, REG_STATUS, RSN_FRESHNESS, RSN_INVALID_KEY, RSN_MAC, RSN_NONE,
                       RSN_SHORT_SECURED)
from cvy_tables import (KEY_FORCED_MASK, NUM_CAN, PORT_ETH0, Action, can_key, eth_key, udp_key)

ETHERTYPES = (0x88F7, 0x86DD, 0x1234, 0x22F0)
VIDS = (0, 7, 100, 4000)
UDP_PORTS = (53, 319, 4789, 30000)
STD_IDS = (0x010, 0x123, 0x3A5, 0x7F0)
EXT_IDS = (0x0ABCDEF, 0x1FFFFFF0)


class Traffic:
    """Random frames and routes over a small key space, so that routes are
    hit often."""

    def __init__(self, rng):
        self.rng = rng
        self.serial = 0
        self.stamp = rng.getrandbits(63)
        self.next_state = 1

    def tag(self):
        self.serial += 1
        return struct.pack(">I", self.serial)

    def new_stamp(self):
        self.stamp += self.rng.randrange(1, 5000)
        return self.stamp & ((1 << 64) - 1)

    def state_index(self):
        index = self.next_state
        self.next_state += 1
        return index

    # Ethernet

    def mac(self, multicast=None):
        value = self.rng.getrandbits(48) & ~(3 << 40)
        if multicast if multicast is not None else self.rng.random() < 0.3:
            value |= 1 << 40
        return value

    def frame_size(self):
        roll = self.rng.random()
        if roll < 0.7:
            return self.rng.randrange(60, 129)
        if roll < 0.95:
            return self.rng.randrange(129, 513)
        return self.rng.randrange(513, 1533)

    def eth_header(self, tags=None, vid=None):
        rng = self.rng
        header = self.mac().to_bytes(6, "big") + self.mac(False).to_bytes(6, "big")
        tags = rng.choice((0, 0, 1, 1, 2)) if tags is None else tags
        for index in range(tags):
            tpid = rng.choice((TPID_CTAG, TPID_STAG)) if index == 0 else TPID_CTAG
            tag_vid = (rng.choice(VIDS) if vid is None else vid) if index == 0 else rng.getrandbits(12)
            header += struct.pack(">HH", tpid, rng.getrandbits(4) << 12 | tag_vid)
        return header

    def eth_frame(self, size=None, tags=None, vid=None, ethertype=None, udp=None, dport=None):
        rng = self.rng
        size = self.frame_size() if size is None else size
        header = self.eth_header(tags, vid)
        udp = rng.random() < 0.3 if udp is None else udp
        if udp:
            dport = rng.choice(UDP_PORTS) if dport is None else dport
            options = bytes(4 * rng.choice((0, 0, 0, 1, 3)))
            fixed = len(header) + 2 + 20 + len(options) + 8
            body = self.tag() + bytes(rng.getrandbits(8) for _ in range(max(0, size - fixed - 4)))
            frame = header + struct.pack(">H", 0x0800) + build_ipv4_udp(
                rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(16), dport, body,
                ttl=rng.randrange(1, 256), ip_id=rng.getrandbits(16),
                flags_offset=rng.choice((0, 0x4000)), options=options)
        else:
            if ethertype is None:
                ethertype = rng.choice(ETHERTYPES) if rng.random() < 0.9 else rng.choice((0x0800, 0x9000))
            fixed = len(header) + 2
            body = self.tag() + bytes(rng.getrandbits(8) for _ in range(max(0, size - fixed - 4)))
            if ethertype == 0x0800:
                body = self.non_udp_ipv4(body)
            frame = header + struct.pack(">H", ethertype) + body
        return frame

    def short_frame(self):
        return self.eth_header(0) + struct.pack(">H", self.rng.choice(ETHERTYPES)) + self.tag() + bytes(
            self.rng.randrange(0, 40))

    def long_frame(self):
        return self.eth_frame(size=self.rng.randrange(1537, 1600), udp=False)

    def non_udp_ipv4(self, body):
        # TCP, or UDP that is a fragment
        rng = self.rng
        protocol, flags_offset = rng.choice(((6, 0), (17, 0x2000), (17, 0x0010)))
        header = struct.pack(">BBHHHBBHII", 0x45, 0, 20 + len(body), 0, flags_offset, 64, protocol, 0,
                             rng.getrandbits(32), rng.getrandbits(32))
        header = header[:10] + struct.pack(">H", ipv4_checksum(header)) + header[12:]
        return header + body

    def eth_keys(self, port):
        source = PORT_ETH0 + port
        keys = [eth_key(source, vid, ethertype) for vid in VIDS for ethertype in ETHERTYPES]
        keys += [udp_key(source, vid, dport) for vid in VIDS for dport in UDP_PORTS]
        return keys

    # CAN

    def can_ident(self):
        rng = self.rng
        if rng.random() < 0.8:
            if rng.random() < 0.7:
                return 0, rng.choice(STD_IDS)
            return 1, rng.choice(EXT_IDS)
        ide = rng.getrandbits(1)
        return ide, rng.getrandbits(29) if ide else rng.getrandbits(11)

    def can_frame(self, ide=None, ident=None, fdf=None, dlc=None, bad_beats=False):
        rng = self.rng
        if ident is None:
            ide, ident = self.can_ident()
        fdf = rng.getrandbits(1) if fdf is None else fdf
        dlc = rng.randrange(16) if dlc is None else dlc
        frame = CanFrame(ident, ide, fdf, rng.getrandbits(1) if fdf else 0, rng.getrandbits(1), dlc, b"",
                         stamp=self.new_stamp())
        frame.data = self.tag()[-min(4, frame.length):] + bytes(
            rng.getrandbits(8) for _ in range(max(0, frame.length - 4)))
        frame.data = frame.data[:frame.length]
        frame.filler = bytes(rng.getrandbits(8) for _ in range(64))
        if bad_beats:
            beats = can_beats(frame.length)
            frame.beats = beats + 1 if beats == 1 or rng.random() < 0.5 else beats - 1
        return frame

    def can_keys(self, bus):
        return ([can_key(bus, 0, 0, ident) for ident in STD_IDS]
                + [can_key(bus, 0, 1, ident) for ident in EXT_IDS])

    # tunnel PDUs

    def pdu(self, bus=None, length=None, fdf=None):
        rng = self.rng
        fdf = rng.getrandbits(1) if fdf is None else fdf
        if length is None:
            length = rng.choice(DLC_LENGTHS) if fdf else rng.randrange(9)
        ide, ident = self.can_ident()
        data = (self.tag() + bytes(rng.getrandbits(8) for _ in range(length)))[:length]
        return Pdu(rng.randrange(NUM_CAN) if bus is None else bus, ide, ident, fdf,
                   rng.getrandbits(1) if fdf else 0, rng.getrandbits(1), self.new_stamp() & 0xFFFFFFFF,
                   data)

    def tunnel_keys(self, port):
        source = PORT_ETH0 + port
        return ([can_key(source, bus, 0, ident) for bus in range(0, NUM_CAN, 3) for ident in STD_IDS]
                + [can_key(source, bus, 1, ident) for bus in range(0, NUM_CAN, 5) for ident in EXT_IDS])

    def tunnel_frame(self, payload, udp, etype, udp_port, tags=0, options=0, bad_checksum=False,
                     pad=0):
        rng = self.rng
        header = self.eth_header(tags)
        if udp:
            checksum = None
            if bad_checksum:
                checksum = rng.getrandbits(16)
            body = struct.pack(">H", 0x0800) + build_ipv4_udp(
                rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(16), udp_port, payload,
                options=bytes(4 * options), checksum=checksum)
            if bad_checksum and ipv4_checksum(body[2:2 + 20 + 4 * options]) == 0:
                body = body[:12] + bytes([body[12] ^ 1]) + body[13:]
        else:
            body = struct.pack(">H", etype) + payload
        if pad < 0:
            assert len(header) + len(body) >= 60
            return header + body
        frame = header + body + bytes(rng.getrandbits(8) for _ in range(pad))
        if len(frame) < 60:
            frame += bytes(rng.getrandbits(8) for _ in range(60 - len(frame)))
        return frame

    def tunnel_payload(self, count=None, max_bytes=1400):
        count = self.rng.randrange(1, 33) if count is None else count
        pdus = []
        size = 1
        for _ in range(count):
            pdu = self.pdu()
            if size + pdu.size > max_bytes:
                break
            pdus.append(pdu)
            size += pdu.size
        return pdus, build_tunnel_payload(pdus)

    # actions

    def action(self, kind, dest=None, state=True, secure=None):
        """kind is "eth" for Ethernet and UDP keys, "pdu" for CAN keys. A
        PDU route is secured at random only when its destinations are too."""
        rng = self.rng
        if secure is None:
            secure = dest is None and rng.random() < 0.08
        if dest is None:
            dest = 0
            for _ in range(rng.choice((1, 1, 2, 3))):
                if kind == "eth":
                    dest |= 1 << (PORT_ETH0 + rng.randrange(NUM_ETH))
                else:
                    dest |= 1 << rng.randrange(PORT_ETH0 + NUM_ETH)
            if kind == "eth" and rng.random() < 0.3:
                dest |= rng.getrandbits(16)
        can_ide = rng.getrandbits(1)
        action = Action(
            dest=dest,
            can_id_en=int(rng.random() < 0.3),
            can_id=rng.getrandbits(29) if can_ide else rng.getrandbits(11),
            can_ide=can_ide,
            vlan_op=rng.randrange(4),
            vid=rng.getrandbits(12),
            pcp=rng.getrandbits(3),
            rate_prof=rng.randrange(16),
            sec_prof=0,
            key_idx=rng.getrandbits(6),
            data_id=rng.getrandbits(16),
            delayed=0,
            delay_class=rng.getrandbits(3),
            eth_class=rng.randrange(4),
            state_idx=self.state_index() if state else 0,
        )
        if kind == "pdu" and dest and secure:
            action.sec_prof = rng.randrange(1, 16)
        return action

    def ternary(self, key, field_mask=None):
        """A value and mask that match key and part of its neighbours."""
        rng = self.rng
        if field_mask is None:
            field_mask = rng.getrandbits(34) | rng.getrandbits(34)
        return key, field_mask & ~KEY_FORCED_MASK



# cycles of the 600 MHz time base in one ns
CYCLES_PER_NS = 65536 / (65536 + 43691)
# a CAN FD frame outside its data bytes, counted at the data phase rate
CAN_FRAME_BITS = 67

REG_SEC_CFG = 0x0500
REG_SEC_WINDOW = 0x0504
REG_KEY_VALUE0 = 0x0600
REG_KEY_CMD = 0x0610
STATUS_KEY_BUSY = 1 << 4


def wire_ns(length, gbps=10):
    """Time on the wire of an Ethernet frame, FCS, preamble and gap included."""
    return (max(length, 60) + 24) * 8 / gbps


def can_bus_ns(length, mbps=8):
    return (CAN_FRAME_BITS + 8 * length) * 1000 / mbps


class LineRate:
    """Gaps for the Ethernet receive driver that start each frame one wire
    time after the previous one. The driver takes a beat every three
    cycles, so a frame of n beats starts 3 n + gap cycles after the one
    before."""

    def __init__(self, gbps=10, start=0.0):
        self.gbps = gbps
        self.time = start
        self.cycle = math.ceil(start)
        self.sent_ns = 0.0

    def gap(self, frame):
        self.time += wire_ns(len(frame), self.gbps) * CYCLES_PER_NS
        self.sent_ns += wire_ns(len(frame), self.gbps)
        start = math.ceil(self.time)
        beats = (len(frame) + 7) // 8
        gap = max(0, start - self.cycle - 3 * beats)
        self.cycle += 3 * beats + gap
        return gap


def cmac(key, message):
    mac = CMAC(algorithms.AES(key))
    mac.update(message)
    return mac.finalize()


class Security:
    """Security profiles, keys and secured PDUs. Where the environment has
    no security registers of its own, the commit check of the interface
    specification is applied in the model in its place."""

    def __init__(self, env):
        self.env = env
        self.keys = {}
        self.profiles = {}
        self.sent = {}
        self.native = hasattr(env, "set_sec_profile") and hasattr(env, "load_key")
        if not self.native:
            env.model.mac_check = self.check

    async def write(self, address, value):
        _, error = await self.env.access(True, address, value)
        if error:
            self.env.errors.append("write 0x%04x = 0x%08x: pslverr set" % (address, value))

    async def profile(self, number, mac_len=16, fresh_len=4, fresh_bits=32, window=1 << 16):
        self.profiles[number] = (mac_len, fresh_len, fresh_bits, window)
        if self.native:
            await self.env.set_sec_profile(number, mac_len, fresh_len, fresh_bits, window)
            return
        await self.write(REG_SEC_CFG + 0x10 * number, mac_len | fresh_len << 8 | fresh_bits << 16)
        await self.write(REG_SEC_WINDOW + 0x10 * number, window)

    async def key(self, index, key):
        self.keys[index] = key
        if self.native:
            await self.env.load_key(index, key)
            return
        value = int.from_bytes(key, "big")
        for word in range(4):
            await self.write(REG_KEY_VALUE0 + 4 * word, value >> 32 * word & 0xFFFFFFFF)
        await self.write(REG_KEY_CMD, index)
        for _ in range(200):
            if not await self.env.read(REG_STATUS, check=False) & STATUS_KEY_BUSY:
                break
        else:
            self.env.errors.append("key %d still busy after 200 status reads" % index)

    def data(self, action, payload):
        """PDU data for a secured route: payload, the next freshness value
        of the route truncated, and the truncated MAC."""
        mac_len, fresh_len, fresh_bits, _ = self.profiles[action.sec_prof]
        fresh = self.sent.get(action.state_idx, 0) + 1
        self.sent[action.state_idx] = fresh
        sent_bits = fresh & ((1 << fresh_bits) - 1)
        message = action.data_id.to_bytes(2, "big") + payload + fresh.to_bytes(8, "big")
        tag = cmac(self.keys[action.key_idx], message)
        return payload + sent_bits.to_bytes(fresh_len, "big") + tag[:mac_len]

    def check(self, action, outcome, pdu):
        mac_len, fresh_len, fresh_bits, window = self.profiles.get(action.sec_prof, (3, 0, 0, 0))
        data = pdu.data
        if len(data) < fresh_len + mac_len:
            return RSN_SHORT_SECURED
        key = self.keys.get(action.key_idx)
        if key is None:
            return RSN_INVALID_KEY
        payload = data[:len(data) - fresh_len - mac_len]
        received = int.from_bytes(data[len(payload):len(data) - mac_len], "big") & ((1 << fresh_bits) - 1)
        state = self.env.model.state[action.state_idx]
        last = state.fresh
        mask = (1 << fresh_bits) - 1
        candidate = (last & ~mask | received) & ((1 << 64) - 1)
        if candidate <= last:
            candidate = (candidate + (1 << fresh_bits)) & ((1 << 64) - 1)
        if (candidate - last) & ((1 << 64) - 1) > window:
            return RSN_FRESHNESS
        tag = cmac(key, action.data_id.to_bytes(2, "big") + payload + candidate.to_bytes(8, "big"))
        if tag[:mac_len] != data[len(data) - mac_len:]:
            return RSN_MAC
        outcome.fresh = candidate
        state.fresh = candidate
        return RSN_NONE
