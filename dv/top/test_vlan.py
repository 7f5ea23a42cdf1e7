import struct

import cocotb
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether

from cvy_env import CvyEnv
from cvy_frames import TPID_CTAG, TPID_STAG
from cvy_routes import Routes
from cvy_tables import PORT_ETH0, Action, eth_key
from cvy_traffic import Traffic

ETHERTYPE = 0x88F7
SET_PCP = 5
SET_VID = 0x123
TAGGED_VID = 0x0AB
IN_PORT = 0
OUT_PORT = 1
# first byte after the EtherType of an untagged frame, bit 4 set and clear
UNTAGGED_BYTES = (0x00, 0x10, 0x0F, 0x1F, 0xE0, 0xEF, 0xF0, 0xFF)


def expected_set(frame):
    """Set, worked out on the bytes: a C-tag with DEI 0 goes in after the
    source address, or the PCP and VID of the outer tag are replaced and its
    TPID and DEI kept."""
    tpid = int.from_bytes(frame[12:14], "big")
    if tpid in (TPID_CTAG, TPID_STAG):
        dei = frame[14] >> 4 & 1
        tci = SET_PCP << 13 | dei << 12 | SET_VID
        out = frame[:14] + struct.pack(">H", tci) + frame[16:]
    else:
        out = frame[:12] + struct.pack(">HH", TPID_CTAG, SET_PCP << 13 | SET_VID) + frame[12:]
    return out + bytes(max(0, 60 - len(out)))


def tag_fields(frame):
    packet = Ether(frame)
    layer = Dot1AD if packet.type == TPID_STAG else Dot1Q
    if layer not in packet:
        return None
    tag = packet[layer]
    return packet.type, tag.prio, tag.dei, tag.vlan


class VlanFrames:
    def __init__(self, rng):
        self.rng = rng
        self.serial = 0
        self.dmac = bytes.fromhex("02a0b0c0d0e0")
        self.smac = bytes.fromhex("02f1e2d3c4b5")

    def body(self, first, size, header):
        self.serial += 1
        body = bytes([first]) + struct.pack(">I", self.serial)
        return body + bytes(self.rng.getrandbits(8) for _ in range(max(0, size - header - len(body))))

    def untagged(self, first, size=60):
        return self.dmac + self.smac + struct.pack(">H", ETHERTYPE) + self.body(first, size, 14)

    def tagged(self, tpid, dei, first, size=64):
        pcp = self.rng.getrandbits(3)
        tag = struct.pack(">HH", tpid, pcp << 13 | dei << 12 | TAGGED_VID)
        return self.dmac + self.smac + tag + struct.pack(">H", ETHERTYPE) + self.body(first, size, 18)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_vlan_set(dut):
    """VLAN set on untagged frames whose first byte after the EtherType has
    bit 4 set or clear, and on C-tagged and S-tagged frames with DEI 0 and 1."""
    env = CvyEnv(dut)
    rng = env.rng
    traffic = Traffic(rng)
    await env.start()
    routes = Routes(env, traffic)
    source = PORT_ETH0 + IN_PORT
    for vid in (0, TAGGED_VID):
        action = Action(dest=1 << PORT_ETH0 + OUT_PORT, vlan_op=1, vid=SET_VID, pcp=SET_PCP,
                        eth_class=rng.randrange(4), state_idx=traffic.state_index())
        await routes.exact(eth_key(source, vid, ETHERTYPE), action)

    frames = VlanFrames(rng)
    cases = []
    for first in UNTAGGED_BYTES:
        cases.append(("untagged, byte 14 0x%02x" % first, frames.untagged(first)))
    for size in (61, 100):
        cases.append(("untagged %d bytes, byte 14 0x10" % size, frames.untagged(0x10, size)))
    for tpid, name in ((TPID_CTAG, "C-tag"), (TPID_STAG, "S-tag")):
        for dei in (0, 1):
            for first in (0x00, 0x10):
                cases.append(("%s DEI %d, byte 18 0x%02x" % (name, dei, first), frames.tagged(tpid, dei, first)))
    for _, frame in cases:
        env.send_eth(IN_PORT, frame, gap=40)
    await env.drain()

    errors = []
    sent = list(env.monitors[OUT_PORT].frames)
    if len(sent) != len(cases):
        errors.append("eth%d sent %d frames for %d" % (OUT_PORT, len(sent), len(cases)))
    for (name, frame), out in zip(cases, sent):
        expected = expected_set(frame)
        if out != expected:
            errors.append("%s: sent %s, expected %s (tag seen %s, expected %s)"
                          % (name, out[12:20].hex(" "), expected[12:20].hex(" "), tag_fields(out),
                             tag_fields(expected)))
        fields = tag_fields(out)
        tpid = int.from_bytes(frame[12:14], "big")
        dei = frame[14] >> 4 & 1 if tpid in (TPID_CTAG, TPID_STAG) else 0
        wanted = (tpid if tpid in (TPID_CTAG, TPID_STAG) else TPID_CTAG, SET_PCP, dei, SET_VID)
        if fields != wanted:
            errors.append("%s: outer tag (TPID, PCP, DEI, VID) %s, expected %s" % (name, fields, wanted))
        env.cover("VLAN set, %s" % name.split(",")[0].split(" ")[0])
    errors += await env.check_traffic()
    env.finish(errors)
