import struct

import model_path  # noqa: F401

from cvy_frames import (DLC_LENGTHS, TPID_CTAG, TPID_STAG, CanFrame, Pdu, build_ipv4_udp,
                        build_tunnel_payload, can_beats, ipv4_checksum)
from cvy_model import NUM_ETH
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

