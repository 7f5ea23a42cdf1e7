from scapy.all import (IP, UDP, BitField, ByteField, Dot1AD, Dot1Q, Ether, FieldLenField, IntField,
                       Packet, PacketListField, StrLenField, bind_layers)

from cvy_frames import Pdu


class CvyPdu(Packet):
    name = "Cavy-GW tunnel PDU"
    fields_desc = [
        ByteField("bus", 0),
        BitField("ide", 0, 1),
        BitField("reserved", 0, 2),
        BitField("ident", 0, 29),
        BitField("flags_reserved", 0, 5),
        BitField("esi", 0, 1),
        BitField("brs", 0, 1),
        BitField("fdf", 0, 1),
        FieldLenField("length", None, length_of="data", fmt="B"),
        IntField("stamp", 0),
        StrLenField("data", b"", length_from=lambda pkt: pkt.length),
    ]

    def extract_padding(self, s):
        return b"", s


class CvyTunnel(Packet):
    name = "Cavy-GW tunnel"
    fields_desc = [
        FieldLenField("count", None, count_of="pdus", fmt="B"),
        PacketListField("pdus", [], CvyPdu, count_from=lambda pkt: pkt.count),
    ]

    def extract_padding(self, s):
        return b"", s


_bound = set()


def bind_tunnel(etype, udp_port):
    if (etype, udp_port) in _bound:
        return
    _bound.add((etype, udp_port))
    bind_layers(Ether, CvyTunnel, type=etype)
    bind_layers(Dot1Q, CvyTunnel, type=etype)
    bind_layers(Dot1AD, CvyTunnel, type=etype)
    bind_layers(UDP, CvyTunnel, dport=udp_port)


def scapy_pdu(pdu):
    return CvyPdu(bus=pdu.bus, ide=pdu.ide, ident=pdu.ident, fdf=pdu.fdf, brs=pdu.brs,
                  esi=pdu.esi, stamp=pdu.stamp, data=bytes(pdu.data))


def model_pdu(layer):
    return Pdu(layer.bus, layer.ide, layer.ident, layer.fdf, layer.brs, layer.esi, layer.stamp,
               bytes(layer.data))


def decode_tunnel_frame(frame, etype, udp_port):
    """Dissects a transmitted tunnel frame with scapy. Returns (pdus,
    encapsulation, problems)."""
    bind_tunnel(etype, udp_port)
    packet = Ether(bytes(frame))
    problems = []
    if IP in packet:
        encapsulation = "udp"
        if UDP not in packet:
            return [], encapsulation, ["IPv4 without UDP"]
        if packet[UDP].dport != udp_port:
            problems.append("UDP destination port 0x%04x" % packet[UDP].dport)
        tunnel = CvyTunnel(bytes(packet[UDP].payload))
    else:
        encapsulation = "etype"
        layer = packet[Dot1Q] if Dot1Q in packet else packet
        if layer.type != etype:
            return [], encapsulation, ["EtherType 0x%04x" % layer.type]
        if CvyTunnel not in packet:
            return [], encapsulation, ["no tunnel layer"]
        tunnel = packet[CvyTunnel]
    if tunnel.count != len(tunnel.pdus):
        problems.append("count %d with %d PDUs" % (tunnel.count, len(tunnel.pdus)))
    pdus = []
    for layer in tunnel.pdus:
        if layer.reserved or layer.flags_reserved:
            problems.append("reserved bits set in a PDU header")
        if len(layer.data) != layer.length:
            problems.append("PDU data shorter than its length")
        pdus.append(model_pdu(layer))
    return pdus, encapsulation, problems
