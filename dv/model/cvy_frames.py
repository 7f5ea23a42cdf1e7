import struct
from dataclasses import dataclass, field

MIN_FRAME = 60
MAX_FRAME = 1536
TPID_CTAG = 0x8100
TPID_STAG = 0x88A8
ETHERTYPE_IPV4 = 0x0800
IP_PROTO_UDP = 17

TUN_MAX_PDUS = 32
TUN_MAX_PAYLOAD = 1500
TUN_PDU_HDR = 11
IPV4_UDP_HDR = 28

DLC_LENGTHS = (0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64)


# CAN data length codes

def dlc_to_length(dlc, fdf):
    if fdf:
        return DLC_LENGTHS[dlc]
    return min(dlc, 8)


def length_to_dlc(length):
    return DLC_LENGTHS.index(length)


def valid_length(length, fdf):
    if fdf:
        return length in DLC_LENGTHS
    return 0 <= length <= 8


def can_beats(length):
    return max(1, (length + 7) // 8)


def can_priority(ident, ide):
    if ide:
        return ((ident >> 18) & 0x7FF) << 19 | 1 << 18 | (ident & 0x3FFFF)
    return (ident & 0x7FF) << 19


@dataclass
class CanFrame:
    """A frame on a CAN receive port. beats overrides the beat count."""
    ident: int
    ide: int
    fdf: int
    brs: int
    esi: int
    dlc: int
    data: bytes
    stamp: int = 0
    beats: int = None
    filler: bytes = b""

    @property
    def length(self):
        return dlc_to_length(self.dlc, self.fdf)

    def beat_count(self):
        return self.beats if self.beats is not None else can_beats(self.length)

    def beat_data(self):
        """Data words as driven, bytes past the length taken from filler."""
        total = 8 * self.beat_count()
        raw = bytes(self.data[:self.length]) + bytes(self.filler)
        raw = raw[:total] + bytes(max(0, total - len(raw)))
        return [int.from_bytes(raw[8 * beat:8 * beat + 8], "little")
                for beat in range(self.beat_count())]


@dataclass(frozen=True)
class CanOut:
    """A frame as sent on a CAN transmit port."""
    ident: int
    ide: int
    fdf: int
    brs: int
    esi: int
    data: bytes

    @property
    def dlc(self):
        return length_to_dlc(len(self.data))


@dataclass(frozen=True)
class Pdu:
    """A PDU inside a tunnel payload."""
    bus: int
    ide: int
    ident: int
    fdf: int
    brs: int
    esi: int
    stamp: int
    data: bytes

    @property
    def flags(self):
        return self.fdf | self.brs << 1 | self.esi << 2

    def encode(self, length=None):
        length = len(self.data) if length is None else length
        word = self.ide << 31 | self.ident
        return (struct.pack(">BIBBI", self.bus, word, self.flags, length, self.stamp & 0xFFFFFFFF)
                + bytes(self.data))

    @property
    def size(self):
        return TUN_PDU_HDR + len(self.data)


# Ethernet parsing

@dataclass
class EthInfo:
    vid: int = 0
    tags: int = 0
    ethertype: int = 0
    l3: int = 14
    udp: bool = False
    udp_dport: int = 0
    udp_payload: int = 0
    ip_header_ok: bool = True


def ipv4_checksum(header):
    if len(header) % 2:
        header = header + b"\0"
    total = sum(struct.unpack(">%dH" % (len(header) // 2), header))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def parse_eth(frame):
    info = EthInfo()
    offset = 12
    while info.tags < 2 and len(frame) >= offset + 4:
        tpid = int.from_bytes(frame[offset:offset + 2], "big")
        if tpid not in (TPID_CTAG, TPID_STAG):
            break
        if info.tags == 0:
            info.vid = int.from_bytes(frame[offset + 2:offset + 4], "big") & 0xFFF
        info.tags += 1
        offset += 4
    info.ethertype = int.from_bytes(frame[offset:offset + 2], "big")
    info.l3 = offset + 2
    if info.ethertype != ETHERTYPE_IPV4 or len(frame) < info.l3 + 20:
        return info
    version_ihl = frame[info.l3]
    ihl = version_ihl & 0xF
    flags_offset = int.from_bytes(frame[info.l3 + 6:info.l3 + 8], "big")
    if version_ihl >> 4 != 4 or ihl < 5 or flags_offset & 0x3FFF or frame[info.l3 + 9] != IP_PROTO_UDP:
        return info
    udp = info.l3 + 4 * ihl
    if len(frame) < udp + 8:
        return info
    info.udp = True
    info.udp_dport = int.from_bytes(frame[udp + 2:udp + 4], "big")
    info.udp_payload = udp + 8
    info.ip_header_ok = ipv4_checksum(bytes(frame[info.l3:udp])) == 0
    return info


# tunnel payload

@dataclass
class TunnelParse:
    ok: bool
    pdus: list = field(default_factory=list)
    drops: int = 0
    error: str = ""
    kind: str = ""


def parse_tunnel(payload, ip_header_ok=True):
    """Splits a tunnel payload that runs to the frame's end. A failed frame
    counts one drop for every PDU whose header passed the checks (a PDU whose
    data runs past the end included), and one drop when no PDU did (a bad
    count, a bad IPv4 checksum, or a failure in the first header). pdus
    holds every PDU whose header passed, since each forms a key; one whose
    data runs past the end keeps the bytes that are there."""
    if len(payload) < 1:
        return TunnelParse(False, drops=1, error="empty payload", kind="empty")
    count = payload[0]
    if count == 0 or count > TUN_MAX_PDUS:
        return TunnelParse(False, drops=1, error="count %d" % count, kind="count")
    if not ip_header_ok:
        return TunnelParse(False, drops=1, error="IPv4 header checksum", kind="checksum")
    pdus = []
    position = 1
    for index in range(count):
        if position + TUN_PDU_HDR > len(payload):
            return TunnelParse(False, pdus, max(1, index), "PDU %d header truncated" % index, "truncated header")
        bus, word, flags, length, stamp = struct.unpack(">BIBBI", payload[position:position + TUN_PDU_HDR])
        if bus > 15:
            return TunnelParse(False, pdus, max(1, index), "PDU %d bus %d" % (index, bus), "bus")
        fdf = flags & 1
        if not valid_length(length, fdf):
            return TunnelParse(False, pdus, max(1, index), "PDU %d length %d" % (index, length), "length")
        end = position + TUN_PDU_HDR + length
        pdus.append(Pdu(bus, word >> 31, word & ((1 << 29) - 1), fdf, (flags >> 1) & 1,
                        (flags >> 2) & 1, stamp, bytes(payload[position + TUN_PDU_HDR:end])))
        if end > len(payload):
            return TunnelParse(False, pdus, index + 1, "PDU %d runs past the end" % index, "truncated data")
        position = end
    return TunnelParse(True, pdus, 0)


def build_tunnel_payload(pdus):
    return bytes([len(pdus)]) + b"".join(pdu.encode() for pdu in pdus)


def tunnel_payload_size(pdus):
    return 1 + sum(pdu.size for pdu in pdus)


@dataclass
class Template:
    dmac: int = 0
    smac: int = 0
    vlan: bool = False
    vid: int = 0
    pcp: int = 0
    udp: bool = False
    ip_src: int = 0
    ip_dst: int = 0
    sport: int = 0
    ttl: int = 64
    tos: int = 0
    etype: int = 0x88B5
    udp_port: int = 49152
    eth_class: int = 0

    def overhead(self):
        return IPV4_UDP_HDR if self.udp else 0


def build_eth_header(dmac, smac, vlan_tci=None):
    header = dmac.to_bytes(6, "big") + smac.to_bytes(6, "big")
    if vlan_tci is not None:
        header += struct.pack(">HH", TPID_CTAG, vlan_tci)
    return header


def build_ipv4_udp(src, dst, sport, dport, payload, ttl=64, tos=0, ip_id=0, flags_offset=0,
                   options=b"", checksum=None, protocol=IP_PROTO_UDP):
    ihl = 5 + len(options) // 4
    total = 4 * ihl + 8 + len(payload)
    header = struct.pack(">BBHHHBBHII", 0x40 | ihl, tos, total, ip_id, flags_offset, ttl,
                         protocol, 0, src, dst) + options
    if checksum is None:
        checksum = ipv4_checksum(header)
    header = header[:10] + struct.pack(">H", checksum) + header[12:]
    udp = struct.pack(">HHHH", sport, dport, 8 + len(payload), 0)
    return header + udp + payload


def pad_frame(frame):
    if len(frame) < MIN_FRAME:
        frame = frame + bytes(MIN_FRAME - len(frame))
    return bytes(frame)


def build_tunnel_frame(template, pdus):
    tci = (template.pcp << 13 | template.vid) if template.vlan else None
    header = build_eth_header(template.dmac, template.smac, tci)
    payload = build_tunnel_payload(pdus)
    if template.udp:
        body = struct.pack(">H", ETHERTYPE_IPV4) + build_ipv4_udp(
            template.ip_src, template.ip_dst, template.sport, template.udp_port, payload,
            ttl=template.ttl, tos=template.tos)
    else:
        body = struct.pack(">H", template.etype) + payload
    return pad_frame(header + body)


# VLAN rewrite

def apply_vlan(frame, op, vid, pcp):
    frame = bytes(frame)
    tpid = int.from_bytes(frame[12:14], "big")
    tagged = tpid in (TPID_CTAG, TPID_STAG)
    if op == 1:
        if tagged:
            dei = frame[14] & 0x10
            tci = pcp << 13 | vid
            tci_bytes = bytes([(tci >> 8) | dei, tci & 0xFF])
            frame = frame[:14] + tci_bytes + frame[16:]
        else:
            frame = frame[:12] + struct.pack(">HH", TPID_CTAG, pcp << 13 | vid) + frame[12:]
    elif op == 2 and tagged:
        frame = frame[:12] + frame[16:]
    return pad_frame(frame)
