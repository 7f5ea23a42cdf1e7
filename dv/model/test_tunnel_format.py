import random
import struct

import pytest
from scapy.all import IP, UDP, Dot1Q, Ether, raw

from cvy_frames import (DLC_LENGTHS, Pdu, Template, build_ipv4_udp, build_tunnel_frame,
                        build_tunnel_payload, parse_eth, parse_tunnel, tunnel_payload_size)
from cvy_scapy import CvyPdu, CvyTunnel, bind_tunnel, decode_tunnel_frame, scapy_pdu


def random_pdu(rng):
    fdf = rng.getrandbits(1)
    length = rng.choice(DLC_LENGTHS) if fdf else rng.randrange(9)
    ide = rng.getrandbits(1)
    return Pdu(rng.randrange(16), ide, rng.getrandbits(29) if ide else rng.getrandbits(11), fdf,
               rng.getrandbits(1) if fdf else 0, rng.getrandbits(1), rng.getrandbits(32),
               bytes(rng.getrandbits(8) for _ in range(length)))


def random_template(rng, udp):
    return Template(dmac=rng.getrandbits(48), smac=rng.getrandbits(48), vlan=bool(rng.getrandbits(1)),
                    vid=rng.getrandbits(12), pcp=rng.getrandbits(3), udp=udp,
                    ip_src=rng.getrandbits(32), ip_dst=rng.getrandbits(32), sport=rng.getrandbits(16),
                    ttl=rng.getrandbits(8), tos=rng.getrandbits(8), etype=0x88B5, udp_port=49152)


@pytest.mark.parametrize("udp", [False, True])
@pytest.mark.parametrize("seed", range(10))
def test_model_frame_through_scapy(udp, seed):
    rng = random.Random(seed * 2 + udp)
    template = random_template(rng, udp)
    pdus = [random_pdu(rng) for _ in range(rng.randrange(1, 33))]
    frame = build_tunnel_frame(template, pdus)
    decoded, encapsulation, problems = decode_tunnel_frame(frame, template.etype, template.udp_port)
    assert problems == []
    assert decoded == pdus
    assert encapsulation == ("udp" if udp else "etype")
    packet = Ether(frame)
    assert packet.dst.replace(":", "") == "%012x" % template.dmac
    assert packet.src.replace(":", "") == "%012x" % template.smac
    ethernet_payload = len(frame) - (18 if template.vlan else 14)
    if template.vlan:
        assert packet[Dot1Q].vlan == template.vid and packet[Dot1Q].prio == template.pcp
    if udp:
        ip = packet[IP]
        assert (ip.version, ip.ihl, ip.tos, ip.ttl, ip.proto, ip.id, ip.flags, ip.frag) == (
            4, 5, template.tos, template.ttl, 17, 0, 0, 0)
        assert ip.len == 28 + tunnel_payload_size(pdus)
        reference = IP(bytes(ip)[:20])
        del reference.chksum
        assert IP(raw(reference)).chksum == ip.chksum
        assert packet[UDP].sport == template.sport and packet[UDP].dport == template.udp_port
        assert packet[UDP].len == 8 + tunnel_payload_size(pdus) and packet[UDP].chksum == 0
    else:
        assert ethernet_payload >= tunnel_payload_size(pdus)
    assert len(frame) == max(60, (18 if template.vlan else 14) + tunnel_payload_size(pdus)
                             + (28 if udp else 0))


@pytest.mark.parametrize("seed", range(10))
def test_scapy_frame_through_model(seed):
    rng = random.Random(100 + seed)
    bind_tunnel(0x88B5, 49152)
    pdus = [random_pdu(rng) for _ in range(rng.randrange(1, 33))]
    tunnel = CvyTunnel(pdus=[scapy_pdu(pdu) for pdu in pdus])
    assert raw(tunnel) == build_tunnel_payload(pdus)
    udp = seed % 2 == 1
    if udp:
        packet = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02") / IP(src="10.0.0.1", dst="10.0.0.2") \
            / UDP(sport=1234, dport=49152) / tunnel
    else:
        packet = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=0x88B5) / tunnel
    frame = raw(packet)
    frame += bytes(max(0, 60 - len(frame)))
    info = parse_eth(frame)
    payload = frame[info.udp_payload:] if udp else frame[info.l3:]
    if udp:
        assert info.udp and info.udp_dport == 49152 and info.ip_header_ok
    parse = parse_tunnel(payload, info.ip_header_ok)
    assert parse.ok and parse.pdus == pdus


def test_format_failures():
    rng = random.Random(3)
    pdus = [random_pdu(rng) for _ in range(4)]
    good = build_tunnel_payload(pdus)
    assert parse_tunnel(good + bytes(20)).ok
    assert parse_tunnel(bytes([0]) + good[1:]).drops == 1
    assert parse_tunnel(bytes([33]) + good[1:] + bytes(200)).drops == 1
    classical = Pdu(3, 0, 0x123, 0, 0, 0, 1, bytes(8))
    bad_length = bytes([3]) + pdus[0].encode() + classical.encode(length=9) + pdus[1].encode()
    result = parse_tunnel(bad_length)
    assert not result.ok and result.drops == 1 and "length" in result.error
    fd = Pdu(3, 0, 0x123, 1, 0, 0, 1, bytes(8))
    assert not parse_tunnel(bytes([1]) + fd.encode(length=10) + bytes(20)).ok
    assert parse_tunnel(bytes([1]) + fd.encode(length=8)).ok
    bad_bus = bytes([2]) + pdus[0].encode() + bytes([16]) + pdus[1].encode()[1:]
    result = parse_tunnel(bad_bus)
    assert not result.ok and result.drops == 1 and "bus" in result.error
    truncated = build_tunnel_payload(pdus)[:-1]
    if len(pdus[-1].data):
        result = parse_tunnel(truncated)
        assert not result.ok and result.drops == 4
        # the cut PDU passed its header, so it forms a key like the others
        assert [pdu.ident for pdu in result.pdus] == [pdu.ident for pdu in pdus]
    short_header = bytes([2]) + pdus[0].encode() + bytes(10)
    assert parse_tunnel(short_header).drops == 1
    result = parse_tunnel(good, ip_header_ok=False)
    assert not result.ok and result.drops == 1


def test_udp_detection():
    payload = build_tunnel_payload([Pdu(1, 0, 5, 0, 0, 0, 9, b"ab")])
    base = dict(src=0x0A000001, dst=0x0A000002, sport=7, dport=49152, payload=payload)
    header = bytes(12) + struct.pack(">H", 0x0800)
    assert parse_eth(header + build_ipv4_udp(**base)).udp
    assert parse_eth(header + build_ipv4_udp(**base, options=bytes(4))).udp
    assert parse_eth(header + build_ipv4_udp(**base, options=bytes(4))).udp_payload == 14 + 24 + 8
    assert not parse_eth(header + build_ipv4_udp(**base, flags_offset=0x2000)).udp
    assert not parse_eth(header + build_ipv4_udp(**base, flags_offset=0x0001)).udp
    assert parse_eth(header + build_ipv4_udp(**base, flags_offset=0x4000)).udp
    assert not parse_eth(header + build_ipv4_udp(**base, protocol=6)).udp
    assert not parse_eth(header + build_ipv4_udp(**base, checksum=0x1234)).ip_header_ok
    tagged = bytes(12) + bytes.fromhex("88a8 0123 8100 0456") + struct.pack(">H", 0x0800)
    info = parse_eth(tagged + build_ipv4_udp(**base))
    assert info.udp and info.vid == 0x123 and info.tags == 2


def test_pdu_layer_bits():
    pdu = Pdu(15, 1, 0x1ABCDEF1, 1, 1, 1, 0xDEADBEEF, b"\x01\x02")
    layer = CvyPdu(pdu.encode())
    assert (layer.bus, layer.ide, layer.ident, layer.fdf, layer.brs, layer.esi, layer.length,
            layer.stamp, layer.data) == (15, 1, 0x1ABCDEF1, 1, 1, 1, 2, 0xDEADBEEF, b"\x01\x02")
    assert pdu.encode()[1:5] == bytes.fromhex("9abcdef1")
    assert pdu.encode()[5] == 7
