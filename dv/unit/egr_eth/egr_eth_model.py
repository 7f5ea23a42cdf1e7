"""Reference model of the Ethernet egress, written from the interface specification."""

from fractions import Fraction

from scapy.all import (IP, UDP, ByteField, Dot1AD, Dot1Q, Ether, FieldLenField, IntField, Packet,
                       PacketListField, StrLenField, bind_layers, raw)

MIN_FRAME = 60
MAX_PDUS = 32
MAX_PAYLOAD = 1500
IP_UDP_BYTES = 28
PDU_HDR_BYTES = 11
WIRE_EXTRA = 24
CYCLE_NS = Fraction(5, 3)

VLAN_KEEP = 0
VLAN_SET = 1
VLAN_REMOVE = 2

KIND_ETH = 0
KIND_PDU = 1

TPIDS = (0x8100, 0x88A8)

# descriptor layout
DESC_LEN_LSB = 0
DESC_KIND_BIT = 11
DESC_BUS_LSB = 12
DESC_IDE_BIT = 16
DESC_ID_LSB = 17
DESC_FDF_BIT = 46
DESC_BRS_BIT = 47
DESC_ESI_BIT = 48
DESC_STAMP_LSB = 49

# enqueue entry layout
ENQ_W = 78
ENQ_HANDLE_LSB = 0
ENQ_KIND_BIT = 12
ENQ_LEN_LSB = 13
ENQ_IDE_BIT = 24
ENQ_ID_LSB = 25
ENQ_VLAN_OP_LSB = 54
ENQ_VID_LSB = 56
ENQ_PCP_LSB = 68
ENQ_CLASS_LSB = 71
ENQ_SRC_LSB = 73


class CvyPdu(Packet):
    name = "CvyPdu"
    fields_desc = [
        ByteField("bus", 0),
        IntField("ident", 0),
        ByteField("flags", 0),
        FieldLenField("length", None, length_of="data", fmt="B"),
        IntField("stamp", 0),
        StrLenField("data", b"", length_from=lambda pkt: pkt.length),
    ]

    def extract_padding(self, s):
        return b"", s


class CvyTunnel(Packet):
    name = "CvyTunnel"
    fields_desc = [
        FieldLenField("count", None, count_of="pdus", fmt="B"),
        PacketListField("pdus", [], CvyPdu, count_from=lambda pkt: pkt.count),
    ]


def bind_tunnel(etype, udp_port):
    bind_layers(Ether, CvyTunnel, type=etype)
    bind_layers(Dot1Q, CvyTunnel, type=etype)
    bind_layers(UDP, CvyTunnel, dport=udp_port)


def desc_word(length, kind, bus, ide, ident, fdf, brs, esi, stamp):
    return ((length << DESC_LEN_LSB) | (kind << DESC_KIND_BIT) | (bus << DESC_BUS_LSB)
            | (ide << DESC_IDE_BIT) | (ident << DESC_ID_LSB) | (fdf << DESC_FDF_BIT)
            | (brs << DESC_BRS_BIT) | (esi << DESC_ESI_BIT) | ((stamp & 0xFFFFFFFF) << DESC_STAMP_LSB))


def enq_word(handle, kind, length, ide=0, ident=0, vlan_op=0, vid=0, pcp=0, eth_class=0, src=0):
    return ((handle << ENQ_HANDLE_LSB) | (kind << ENQ_KIND_BIT) | (length << ENQ_LEN_LSB)
            | (ide << ENQ_IDE_BIT) | (ident << ENQ_ID_LSB) | (vlan_op << ENQ_VLAN_OP_LSB)
            | (vid << ENQ_VID_LSB) | (pcp << ENQ_PCP_LSB) | (eth_class << ENQ_CLASS_LSB)
            | (src << ENQ_SRC_LSB))


def pad(frame):
    if len(frame) < MIN_FRAME:
        return frame + bytes(MIN_FRAME - len(frame))
    return frame


def vlan_rewrite(frame, op, vid, pcp):
    """The outer tag after the action's VLAN operation, before padding."""
    tpid = int.from_bytes(frame[12:14], "big")
    tagged = tpid in TPIDS
    if op == VLAN_SET:
        if tagged:
            dei = frame[14] & 0x10
            tci = (pcp << 13) | (dei << 8) | vid
            return frame[:14] + tci.to_bytes(2, "big") + frame[16:]
        tci = (pcp << 13) | vid
        return frame[:12] + (0x8100).to_bytes(2, "big") + tci.to_bytes(2, "big") + frame[12:]
    if op == VLAN_REMOVE and tagged:
        return frame[:12] + frame[16:]
    return frame


def expected_eth(frame, op, vid, pcp):
    return pad(vlan_rewrite(frame, op, vid, pcp))


def pdu_bytes(pdu):
    return PDU_HDR_BYTES + len(pdu["data"])


def payload_limit(udp):
    return MAX_PAYLOAD - (IP_UDP_BYTES if udp else 0)


def greedy_pack(pdus, udp):
    """Split one back-to-back burst into frames by the PDU and payload limits."""
    frames = []
    current = []
    payload = 1
    for pdu in pdus:
        size = pdu_bytes(pdu)
        if current and (len(current) == MAX_PDUS or payload + size > payload_limit(udp)):
            frames.append(current)
            current = []
            payload = 1
        current.append(pdu)
        payload += size
    if current:
        frames.append(current)
    return frames


def tunnel_payload(pdus):
    out = bytes([len(pdus)])
    for pdu in pdus:
        ident = (pdu["ide"] << 31) | pdu["id"]
        flags = pdu["fdf"] | (pdu["brs"] << 1) | (pdu["esi"] << 2)
        out += bytes([pdu["bus"]]) + ident.to_bytes(4, "big") + bytes([flags, len(pdu["data"])])
        out += (pdu["stamp"] & 0xFFFFFFFF).to_bytes(4, "big") + pdu["data"]
    return out


def ip_checksum(header):
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


def expected_tunnel(tpl, etype, udp_port, pdus):
    """Tunnel frame bytes built field by field, independently of scapy."""
    payload = tunnel_payload(pdus)
    frame = tpl["dmac"].to_bytes(6, "big") + tpl["smac"].to_bytes(6, "big")
    if tpl["vlan"]:
        frame += (0x8100).to_bytes(2, "big") + ((tpl["pcp"] << 13) | tpl["vid"]).to_bytes(2, "big")
    if tpl["udp"]:
        total = 20 + 8 + len(payload)
        ip = bytes([0x45, tpl["tos"]]) + total.to_bytes(2, "big") + bytes(4)
        ip += bytes([tpl["ttl"], 17]) + bytes(2)
        ip += tpl["ip_src"].to_bytes(4, "big") + tpl["ip_dst"].to_bytes(4, "big")
        csum = ip_checksum(ip)
        ip = ip[:10] + csum.to_bytes(2, "big") + ip[12:]
        udp = tpl["udp_src"].to_bytes(2, "big") + udp_port.to_bytes(2, "big")
        udp += (8 + len(payload)).to_bytes(2, "big") + bytes(2)
        frame += (0x0800).to_bytes(2, "big") + ip + udp + payload
    else:
        frame += etype.to_bytes(2, "big") + payload
    return pad(frame)


def frame_cost(sent_len):
    """Credit units of a frame: 24 per byte on the wire."""
    return (sent_len + WIRE_EXTRA) * 24


def port_speed(speed):
    """PORT_SPEED in Gb/s, 0 and values above 10 meaning 10."""
    if speed == 0 or speed > 10:
        return 10
    return speed


def speed_gain(speed):
    return 5 * port_speed(speed)


def paced_cycles(sent_len, speed):
    """Cycles of the 600 MHz clock a frame occupies: (L + 24) * 8 / PORT_SPEED ns."""
    return Fraction((sent_len + WIRE_EXTRA) * 8, port_speed(speed)) / CYCLE_NS


def parse_tunnel(data, tpl, etype, udp_port):
    """Parse a tunnel frame with scapy; return the list of PDU dicts and a list of problems."""
    problems = []
    pkt = Ether(data)
    layer = pkt
    if pkt.dst != mac_text(tpl["dmac"]) or pkt.src != mac_text(tpl["smac"]):
        problems.append("template addresses differ")
    if tpl["vlan"]:
        if Dot1Q not in pkt or Dot1AD in pkt:
            return [], problems + ["missing VLAN tag"]
        tag = pkt[Dot1Q]
        if tag.vlan != tpl["vid"] or tag.prio != tpl["pcp"] or tag.id != 0:
            problems.append(f"VLAN tag {tag.prio}/{tag.id}/{tag.vlan}")
        layer = tag
    elif Dot1Q in pkt:
        problems.append("unexpected VLAN tag")
    if tpl["udp"]:
        if layer.type != 0x0800 or IP not in pkt or UDP not in pkt:
            return [], problems + ["not IPv4 UDP"]
        ip = pkt[IP]
        udp = pkt[UDP]
        payload = raw(udp.payload)
        if ip.version != 4 or ip.ihl != 5 or ip.tos != tpl["tos"] or ip.ttl != tpl["ttl"]:
            problems.append("IPv4 header fields")
        if ip.id != 0 or ip.flags != 0 or ip.frag != 0 or ip.proto != 17:
            problems.append("IPv4 id, flags or protocol")
        if ip.src != ip_text(tpl["ip_src"]) or ip.dst != ip_text(tpl["ip_dst"]):
            problems.append("IPv4 addresses")
        header = raw(ip)[:20]
        if ip_checksum(header) != 0:
            problems.append("IPv4 header checksum")
        if udp.sport != tpl["udp_src"] or udp.dport != udp_port or udp.chksum != 0:
            problems.append("UDP header fields")
        if CvyTunnel not in pkt:
            return [], problems + ["no tunnel payload"]
        tunnel = pkt[CvyTunnel]
        used = len(raw(tunnel)) - len(raw(tunnel.payload)) if tunnel.payload else len(raw(tunnel))
        if ip.len != 28 + used or udp.len != 8 + used:
            problems.append(f"lengths ip {ip.len} udp {udp.len} payload {used}")
        if len(payload) < used:
            problems.append("payload shorter than its PDUs")
    else:
        if layer.type != etype or CvyTunnel not in pkt:
            return [], problems + [f"EtherType {layer.type:#x}"]
        tunnel = pkt[CvyTunnel]
    pdus = []
    for entry in tunnel.pdus:
        pdus.append({
            "bus": entry.bus,
            "ide": entry.ident >> 31,
            "reserved": (entry.ident >> 29) & 3,
            "id": entry.ident & 0x1FFFFFFF,
            "fdf": entry.flags & 1,
            "brs": (entry.flags >> 1) & 1,
            "esi": (entry.flags >> 2) & 1,
            "flag_rest": entry.flags >> 3,
            "stamp": entry.stamp,
            "data": bytes(entry.data),
        })
    if tunnel.count != len(pdus):
        problems.append("count byte")
    return pdus, problems


def mac_text(value):
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def ip_text(value):
    return ".".join(str((value >> (8 * (3 - i))) & 0xFF) for i in range(4))
