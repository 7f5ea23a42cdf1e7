import struct
from dataclasses import dataclass, field

# drop reasons
RSN_NONE = 0
RSN_RX_ERROR = 6
RSN_TUN_FORMAT = 7
RSN_LENGTH = 8
RSN_BUF_FULL = 11
RSN_ROQ_FULL = 12

KEY_TYPE_CAN = 0
KEY_TYPE_ETH = 1
KEY_TYPE_UDP = 2

KIND_ETH = 0
KIND_PDU = 1

PORT_ETH0 = 16
CHAN_CAN = 4
MIN_FRAME = 60
MAX_FRAME = 1536
CELL_BYTES = 32
TUN_PDU_HDR = 11
TUN_MAX_PDUS = 32

TPIDS = (0x8100, 0x88A8)
FD_LENGTHS = (12, 16, 20, 24, 32, 48, 64)
DLC_FD = {9: 12, 10: 16, 11: 20, 12: 24, 13: 32, 14: 48, 15: 64}


def dlc_length(dlc, fdf):
    if dlc <= 8:
        return dlc
    return DLC_FD[dlc] if fdf else 8


def can_length_ok(length, fdf):
    return length <= 8 or (fdf and length in FD_LENGTHS)


def key_eth(source, vid, etype):
    return (KEY_TYPE_ETH << 39) | (source << 34) | (vid << 16) | etype


def key_udp(source, vid, port):
    return (KEY_TYPE_UDP << 39) | (source << 34) | (vid << 16) | port


def key_can(source, bus, ide, ident):
    if not ide:
        ident &= 0x7FF
    return (KEY_TYPE_CAN << 39) | (source << 34) | (bus << 30) | (ide << 29) | ident


def desc_word(length, kind, bus=0, ide=0, ident=0, fdf=0, brs=0, esi=0, stamp32=0):
    if not ide:
        ident &= 0x7FF
    return (length | (kind << 11) | (bus << 12) | (ide << 16) | (ident << 17) | (fdf << 46) |
            (brs << 47) | (esi << 48) | ((stamp32 & 0xFFFFFFFF) << 49))


def ipv4_checksum_ok(header):
    total = 0
    for index in range(0, len(header), 2):
        total += (header[index] << 8) | header[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


@dataclass
class Expect:
    """One outcome: accepted with its key, data and descriptor, or dropped."""
    reason: int
    source: int
    key: int = 0
    data: bytes = b""
    kind: int = KIND_ETH
    bus: int = 0
    ide: int = 0
    ident: int = 0
    flags: int = 0
    stamp32: int = None
    frame: int = 0
    can_stamp: int = None

    @property
    def accepted(self):
        return self.reason == RSN_NONE


@dataclass
class TunnelConfig:
    etype: int = 0x88B5
    udp_port: int = 49152
    etype_en: bool = True
    udp_en: bool = True


@dataclass
class EthParse:
    tags: int = 0
    vid: int = 0
    etype: int = None
    l3: int = 14
    key: int = None
    tunnel: bool = False
    tunnel_udp: bool = False
    payload: int = 0
    csum_ok: bool = True


def parse_eth(frame, source, cfg):
    """Header parse as the interface specification defines it. A frame that
    ends before its IPv4 or UDP header is complete forms an Ethernet key."""
    info = EthParse()
    n = len(frame)
    if n < 14:
        return info
    first = int.from_bytes(frame[12:14], "big")
    if first in TPIDS:
        info.tags = 1
        info.vid = int.from_bytes(frame[14:16], "big") & 0xFFF if n >= 16 else 0
        if n < 18:
            return info
        second = int.from_bytes(frame[16:18], "big")
        if second in TPIDS:
            info.tags = 2
            if n < 22:
                return info
            info.etype = int.from_bytes(frame[20:22], "big")
            info.l3 = 22
        else:
            info.etype = second
            info.l3 = 18
    else:
        info.etype = first
        info.l3 = 14
    if cfg.etype_en and info.etype == cfg.etype:
        info.tunnel = True
        info.payload = info.l3
        return info
    info.key = key_eth(source, info.vid, info.etype)
    if info.etype != 0x0800:
        return info
    l3 = info.l3
    if n <= l3:
        return info
    version_ihl = frame[l3]
    ihl = version_ihl & 0xF
    if version_ihl >> 4 != 4 or ihl < 5:
        return info
    if n < l3 + 8:
        return info
    if int.from_bytes(frame[l3 + 6:l3 + 8], "big") & 0x3FFF:
        return info
    if n < l3 + 10:
        return info
    if frame[l3 + 9] != 17:
        return info
    l4 = l3 + 4 * ihl
    if n < l4 + 8:
        return info
    port = int.from_bytes(frame[l4 + 2:l4 + 4], "big")
    if cfg.udp_en and port == cfg.udp_port:
        info.key = None
        info.tunnel = True
        info.tunnel_udp = True
        info.payload = l4 + 8
        info.csum_ok = ipv4_checksum_ok(frame[l3:l4])
        return info
    info.key = key_udp(source, info.vid, port)
    return info


def frame_reason(frame, error):
    if error:
        return RSN_RX_ERROR
    if len(frame) < MIN_FRAME or len(frame) > MAX_FRAME:
        return RSN_LENGTH
    return RSN_NONE


def expect_eth(frame, error, port, cfg, frame_id):
    """Expected outcomes of one Ethernet frame in arrival order."""
    source = PORT_ETH0 + port
    info = parse_eth(frame, source, cfg)
    reason = frame_reason(frame, error)
    if not info.tunnel:
        if reason != RSN_NONE:
            return [Expect(reason, source, frame=frame_id)]
        return [Expect(RSN_NONE, source, key=info.key, data=bytes(frame), kind=KIND_ETH, frame=frame_id)]
    pdus, failed = split_tunnel(frame, info)
    if reason == RSN_NONE and failed:
        reason = RSN_TUN_FORMAT
    if reason != RSN_NONE:
        return [Expect(reason, source, frame=frame_id) for _ in range(max(1, len(pdus)))]
    return [Expect(RSN_NONE, source, key=key_can(source, bus, ide, ident), data=data, kind=KIND_PDU,
                   bus=bus, ide=ide, ident=ident, flags=flags, stamp32=stamp, frame=frame_id)
            for bus, ide, ident, flags, stamp, data in pdus]


def split_tunnel(frame, info):
    """PDUs whose header passed the checks (the last may be truncated), and
    whether the format check failed. Headers past byte 1,535 are not read."""
    n = len(frame)
    pdus = []
    p0 = info.payload
    if p0 >= n:
        return pdus, True
    count = frame[p0]
    if count == 0 or count > TUN_MAX_PDUS:
        return pdus, True
    position = p0 + 1
    for _ in range(count):
        last = position + TUN_PDU_HDR - 1
        if last >= n or last >= MAX_FRAME:
            return pdus, True
        bus = frame[position]
        word = int.from_bytes(frame[position + 1:position + 5], "big")
        flags = frame[position + 5] & 7
        length = frame[position + 6]
        stamp = int.from_bytes(frame[position + 7:position + 11], "big")
        if bus > 15 or not can_length_ok(length, flags & 1) or not info.csum_ok:
            return pdus, True
        start = position + TUN_PDU_HDR
        ide = word >> 31
        ident = word & 0x1FFFFFFF
        if not ide:
            ident &= 0x7FF
        pdus.append((bus, ide, ident, flags, stamp, bytes(frame[start:start + length])))
        if start + length > n:
            return pdus, True
        position = start + length
    return pdus, False


def build_pdu(bus, ide, ident, fdf, brs, esi, stamp, data):
    word = (ide << 31) | (ident & 0x1FFFFFFF)
    flags = fdf | (brs << 1) | (esi << 2)
    header = struct.pack(">BIBBI", bus, word, flags, len(data), stamp)
    return header + b"\x00" * (TUN_PDU_HDR - len(header)) + bytes(data)


def expect_can(bus, ide, ident, fdf, brs, esi, dlc, beats, frame_id, stamp):
    length = dlc_length(dlc, fdf)
    expected_beats = max(1, (length + 7) // 8)
    if beats != expected_beats:
        return Expect(RSN_RX_ERROR, bus, frame=frame_id)
    return Expect(RSN_NONE, bus, key=key_can(bus, 0, ide, ident), kind=KIND_PDU, bus=bus, ide=ide,
                  ident=ident, flags=fdf | (brs << 1) | (esi << 2), stamp32=stamp & 0xFFFFFFFF,
                  frame=frame_id, can_stamp=stamp)
