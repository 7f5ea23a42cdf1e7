import random

import pytest
from scapy.all import Dot1AD, Dot1Q, Ether, Raw, raw

from cvy_check import Scoreboard
from cvy_frames import CanFrame, CanOut, Pdu, Template, apply_vlan, build_tunnel_frame
from cvy_model import (REG_ACCEPT_CNT, REG_FREE_CELLS, REG_ID, REG_ST_CMD, REG_ST_FRESH0,
                       REG_ST_GEN, REG_TBL_ACT0, REG_TBL_CMD, REG_TBL_HASH, REG_TBL_KEY0,
                       REG_TBL_KEY1, REG_TUN_CFG, REG_TUN_CTRL, RSN_INVALID_KEY, RSN_LENGTH,
                       RSN_NO_ROUTE, RSN_NONE, RSN_REPLACED, RSN_RX_ERROR, RSN_SHORT_SECURED, RSN_TUN_FORMAT, ST_OP_INIT,
                       ST_OP_READ, TBL_OP_READ, TBL_OP_WRITE, TBL_TGT_DEFAULT, TBL_TGT_EXACT,
                       CvyModel, Outcome, drop_cnt_reg, st_cmd, tbl_cmd)
from cvy_tables import (HIT_DEFAULT, HIT_EXACT, HIT_NONE, HIT_TERN, Action, CuckooPlacer,
                        Tables, candidate_slots, can_key, eth_key, hash0, hash1)


def write_entry(model, target, index, key, action, mask=0):
    model.write(REG_TBL_KEY0, key & 0xFFFFFFFF)
    model.write(REG_TBL_KEY1, key >> 32)
    model.write(REG_TBL_KEY0 + 8, mask & 0xFFFFFFFF)
    model.write(REG_TBL_KEY1 + 8, mask >> 32)
    bits = action.pack()
    for word in range(4):
        model.write(REG_TBL_ACT0 + 4 * word, bits >> 32 * word & 0xFFFFFFFF)
    assert not model.write(REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, target, index))


def test_lookup_priority():
    tables = Tables()
    key = can_key(3, 0, 0, 0x123)
    tables.default[3].valid = True
    tables.default[3].action = 1
    assert tables.lookup(key) == (HIT_DEFAULT, 1)
    tables.tern[9].valid = True
    tables.tern[9].value = key ^ 0xF
    tables.tern[9].mask = 0
    tables.tern[9].action = 2
    assert tables.lookup(key) == (HIT_TERN, 2)
    tables.tern[4] = type(tables.tern[4])(True, key, (1 << 29) - 1, 3)
    assert tables.lookup(key) == (HIT_TERN, 3)
    # type and source bits are compared whatever the mask
    assert tables.lookup(can_key(4, 0, 0, 0x123)) == (HIT_NONE, 0)
    slot = candidate_slots(key)[3]
    tables.exact[slot] = type(tables.exact[slot])(True, key, 4)
    assert tables.lookup(key) == (HIT_EXACT, 4)
    tables.exact[slot].valid = False
    assert tables.lookup(key) == (HIT_TERN, 3)
    tunnel_key = can_key(18, 5, 1, 0x1234567)
    tables.default[22].valid = True
    tables.default[22].action = 7
    assert tables.lookup(tunnel_key) == (HIT_DEFAULT, 7)
    assert tables.lookup(can_key(18, 5, 1, 0x1234566))[0] == HIT_DEFAULT
    assert tables.lookup(eth_key(18, 0, 0x0800))[0] == HIT_NONE


def test_action_layout():
    action = Action(dest=0xABCDE, can_id_en=1, can_id=0x1ABCDEF0, can_ide=1, vlan_op=2, vid=0xFED,
                    pcp=5, rate_prof=9, sec_prof=3, key_idx=33, data_id=0xBEEF, delayed=1,
                    delay_class=6, eth_class=2, state_idx=4183, gen=11)
    bits = action.pack()
    assert bits >> 121 == 0
    assert bits & 0xFFFFF == 0xABCDE and bits >> 21 & 0x1FFFFFFF == 0x1ABCDEF0
    assert bits >> 104 & 0x1FFF == 4183 and bits >> 117 == 11
    assert Action.unpack(bits) == action


def test_register_file():
    model = CvyModel()
    assert model.read(REG_ID) == (0x43565947, False)
    assert model.read(REG_TUN_CFG) == (0xC00088B5, False)
    assert model.read(0x0018)[1] and model.read(0x0400)[1] and model.read(0x0438)[1]
    assert model.read(drop_cnt_reg(13)) == (0, False)
    assert model.write(0x0018, 1)
    assert not model.write(REG_ID, 5) and model.read(REG_ID)[0] == 0x43565947
    model.write(REG_TUN_CTRL, 0xFFFFFFFF)
    assert model.read(REG_TUN_CTRL)[0] == 0x30F
    model.write(REG_TUN_CFG, 0x12345678, strobe=0b0101)
    assert model.read(REG_TUN_CFG)[0] == 0xC0348878
    model.write(REG_TBL_KEY0, 0x89ABCDEF)
    model.write(REG_TBL_KEY1, 0x1A5)
    key = 0x1A5 << 32 | 0x89ABCDEF
    assert model.read(REG_TBL_HASH)[0] == hash0(key) | hash1(key) << 16
    assert model.read(REG_FREE_CELLS)[0] == 4096
    model.init_done = False
    assert model.write(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_EXACT, 1))
    model.init_done = True
    assert model.write(REG_ST_CMD, 1, busy=True)


def test_state_and_generation():
    model = CvyModel()
    model.write(REG_ST_FRESH0, 77)
    model.write(REG_ST_CMD, st_cmd(ST_OP_INIT, 100))
    model.write(REG_ST_FRESH0, 0)
    model.write(REG_ST_CMD, st_cmd(ST_OP_READ, 100))
    assert model.read(REG_ST_GEN)[0] == 1 and model.read(REG_ST_FRESH0)[0] == 77
    write_entry(model, TBL_TGT_DEFAULT, 2, 0, Action(dest=1 << 5, state_idx=100, gen=0))
    outcome = model.can_ingress(2, CanFrame(0x55, 0, 0, 0, 0, 2, b"hi", stamp=5))
    assert outcome.reason == RSN_REPLACED
    write_entry(model, TBL_TGT_DEFAULT, 2, 0, Action(dest=1 << 5, state_idx=100, gen=1))
    outcome = model.can_ingress(2, CanFrame(0x55, 0, 0, 0, 0, 2, b"hi", stamp=5))
    assert outcome.accepted and outcome.deliveries == {5: CanOut(0x55, 0, 0, 0, 0, b"hi")}
    model.write(REG_TBL_CMD, tbl_cmd(TBL_OP_READ, TBL_TGT_DEFAULT, 2))
    assert Action.unpack(sum(model.read(REG_TBL_ACT0 + 4 * w)[0] << 32 * w for w in range(4))).gen == 1
    assert model.read(REG_ACCEPT_CNT)[0] == 1 and model.read(drop_cnt_reg(RSN_REPLACED))[0] == 1


def test_forwarding():
    model = CvyModel()
    model.write(REG_TUN_CTRL, 0x300)
    rewrite = Action(dest=1 << 7 | 1 << 17, can_id_en=1, can_id=0x1234567, can_ide=1)
    write_entry(model, TBL_TGT_EXACT, candidate_slots(can_key(4, 0, 0, 0x10))[2], can_key(4, 0, 0, 0x10),
                rewrite)
    frame = CanFrame(0x10, 0, 1, 1, 0, 9, bytes(range(12)), stamp=0x1122334455)
    outcome = model.can_ingress(4, frame)
    assert outcome.deliveries[7] == CanOut(0x1234567, 1, 1, 1, 0, bytes(range(12)))
    assert outcome.deliveries[17] == Pdu(4, 1, 0x1234567, 1, 1, 0, 0x22334455, bytes(range(12)))
    assert model.can_ingress(4, CanFrame(0x10, 0, 0, 0, 0, 2, b"ab", beats=2)).reason == RSN_RX_ERROR
    assert model.can_ingress(4, CanFrame(0x11, 0, 0, 0, 0, 2, b"ab")).reason == RSN_NO_ROUTE
    write_entry(model, TBL_TGT_DEFAULT, 4, 0, Action(dest=1 << 3, sec_prof=2))
    assert model.can_ingress(4, CanFrame(0x11, 0, 0, 0, 0, 2, b"ab")).reason == RSN_SHORT_SECURED
    assert model.can_ingress(4, CanFrame(0x11, 0, 0, 0, 0, 3, b"abc")).reason == RSN_INVALID_KEY
    # Ethernet frames never go to CAN buses
    write_entry(model, TBL_TGT_DEFAULT, 16, 0, Action(dest=0xFFFF))
    eth = raw(Ether(dst="01:02:03:04:05:06", src="02:02:02:02:02:02", type=0x1234) / Raw(bytes(50)))
    assert model.eth_ingress(0, eth)[0].reason == RSN_NO_ROUTE
    assert model.eth_ingress(0, eth[:59])[0].reason == RSN_LENGTH
    assert model.eth_ingress(0, eth, error=True)[0].reason == RSN_RX_ERROR
    write_entry(model, TBL_TGT_DEFAULT, 16, 0, Action(dest=1 << 19 | 1, vlan_op=1, vid=9, pcp=3))
    outcome = model.eth_ingress(0, eth)[0]
    assert list(outcome.deliveries) == [19] and outcome.key == eth_key(16, 0, 0x1234)
    # tunnel frame: two PDUs to the default of port 1's tunnel
    template = Template(etype=0x88B5)
    pdus = [Pdu(3, 0, 0x22, 0, 0, 0, 1, b"x"), Pdu(15, 1, 0x333, 1, 1, 1, 2, bytes(64))]
    write_entry(model, TBL_TGT_DEFAULT, 21, 0, Action(dest=1 << 9))
    outcomes = model.eth_ingress(1, build_tunnel_frame(template, pdus))
    assert [o.key for o in outcomes] == [can_key(17, 3, 0, 0x22), can_key(17, 15, 1, 0x333)]
    assert outcomes[1].deliveries[9] == CanOut(0x333, 1, 1, 1, 1, bytes(64))
    broken = bytearray(build_tunnel_frame(template, pdus))
    broken[14 + 1 + pdus[0].size + 6] = 9
    outcomes = model.eth_ingress(1, bytes(broken))
    assert [o.reason for o in outcomes] == [RSN_TUN_FORMAT]


@pytest.mark.parametrize("tag", [None, Dot1Q, Dot1AD])
@pytest.mark.parametrize("op", [0, 1, 2, 3])
def test_vlan_against_scapy(tag, op):
    base = Ether(dst="01:00:5e:00:00:01", src="02:00:00:00:00:09")
    if tag is None:
        frame = raw(base / Raw(bytes.fromhex("88f7") + bytes(range(60))))
    else:
        frame = raw(base / tag(prio=6, dei=1, vlan=0x321) / Dot1Q(vlan=5, type=0x88F7)
                    / Raw(bytes(range(60))))
    result = apply_vlan(frame, op, 0xABC, 2)
    packet = Ether(result)
    if op == 1:
        outer = packet.payload
        assert (outer.vlan, outer.prio) == (0xABC, 2)
        if tag is None:
            assert isinstance(outer, Dot1Q) and outer.dei == 0
            assert result[16:] == frame[12:]
        else:
            assert isinstance(outer, tag) and outer.dei == 1
            assert result[16:] == frame[16:]
    elif op == 2 and tag is not None:
        assert result[:12] == frame[:12] and result[12:] == frame[16:]
        assert isinstance(packet.payload, Dot1Q) and packet.payload.vlan == 5
    else:
        assert result == frame


def test_cuckoo_placement():
    rng = random.Random(5)
    placer = CuckooPlacer(rng)
    keys = list(dict.fromkeys(rng.getrandbits(41) for _ in range(6000)))
    moves = 0
    for key in keys:
        steps = placer.place(key)
        assert steps is not None
        moves += sum(step[0] == "move" for step in steps)
        assert steps[-1][:2] == ("write", key)
    assert moves > 0 and len(placer.owner) == len(keys)
    for index, key in placer.owner.items():
        assert index in candidate_slots(key)


def test_scoreboard_packing_rules():
    template = Template(dmac=0x0200000000AA, smac=0x0200000000BB, etype=0x88B5)
    pdus = [Pdu(1, 0, i, 0, 0, 0, 1000 + i, bytes([i])) for i in range(5)]

    def fill():
        board = Scoreboard()
        for pdu in pdus:
            board.add(Outcome(1, "pdu", RSN_NONE, deliveries={16: pdu}))
        return board

    legal = [build_tunnel_frame(template, pdus[:2]), build_tunnel_frame(template, pdus[2:])]
    errors, missing, frames = fill().check_eth_port(0, legal, template, pack=True)
    assert errors == [] and missing == [] and frames == 2
    errors, _, _ = fill().check_eth_port(0, legal, template, pack=True, eager=True)
    assert any("closed early" in error for error in errors)
    errors, _, _ = fill().check_eth_port(0, legal, template, pack=False)
    assert any("packing off" in error for error in errors)
    swapped = [build_tunnel_frame(template, pdus[2:]), build_tunnel_frame(template, pdus[:2])]
    errors, _, _ = fill().check_eth_port(0, swapped, template, pack=True)
    assert any("out of order" in error for error in errors)
    repeated = legal + [build_tunnel_frame(template, pdus[:1])]
    errors, _, _ = fill().check_eth_port(0, repeated, template, pack=True)
    assert any("repeated" in error for error in errors)
    errors, missing, _ = fill().check_eth_port(0, legal[:1], template, pack=True)
    assert errors == [] and len(missing) == 3
    wrong_mac = Template(dmac=0x0200000000AC, smac=0x0200000000BB, etype=0x88B5)
    errors, _, _ = fill().check_eth_port(0, [build_tunnel_frame(wrong_mac, pdus)], template, pack=True)
    assert any("differs from the template" in error for error in errors)


def test_scoreboard_delayed_order():
    frames = [bytes([0x02] + [0] * 11) + b"\x12\x34" + bytes([index]) * 50 for index in range(4)]

    def fill(dues):
        board = Scoreboard()
        for frame, due in zip(frames, dues):
            outcome = Outcome(17, "eth", RSN_NONE, deliveries={16: frame})
            if due is not None:
                outcome.delay, outcome.due = 500, due
            board.add(outcome)
        return board

    template = Template()
    # delayed frames leave by due time, immediate ones by commit order
    errors, _, _ = fill([None, 9000, None, 5000]).check_eth_port(
        0, [frames[0], frames[2], frames[3], frames[1]], template, pack=False)
    assert errors == []
    errors, _, _ = fill([None, 9000, None, 5000]).check_eth_port(
        0, [frames[0], frames[2], frames[1], frames[3]], template, pack=False)
    assert any("due at 5000" in error for error in errors)
    errors, _, _ = fill([None, 5001, None, 5000]).check_eth_port(
        0, [frames[0], frames[2], frames[1], frames[3]], template, pack=False)
    assert errors == []
    errors, _, _ = fill([None, None, 100, None]).check_eth_port(
        0, [frames[1], frames[0], frames[2], frames[3]], template, pack=False)
    assert any("out of order" in error for error in errors)
