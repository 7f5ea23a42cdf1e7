from cvy_frames import CanFrame, Pdu, build_tunnel_payload
from cvy_model import (REG_ST_CMD, REG_ST_TIME0, REG_ST_TIME1, REG_TUN_CTRL, RSN_INVALID_KEY, RSN_NO_ROUTE,
                       RSN_NONE, RSN_RATE, ST_OP_INIT, TBL_TGT_DEFAULT, TUN_CTRL_ETYPE_EN, CvyModel,
                       rate_reg, rate_time, st_cmd)
from cvy_tables import PORT_ETH0, Action
from test_model import write_entry

NS = 1 << 16
STATE = 7


def routed_model(mode, cost, burst, sec_prof=0, dest=1 << 3):
    """Bus 2 (default route) and tunnel PDUs of Ethernet port 0 share one
    rate profile and route state."""
    model = CvyModel()
    model.write(rate_reg(5, 0), mode)
    model.write(rate_reg(5, 4), cost)
    model.write(rate_reg(5, 8), burst)
    for index in (2, 20):
        action = Action(dest=dest, rate_prof=5, state_idx=STATE, sec_prof=sec_prof)
        write_entry(model, TBL_TGT_DEFAULT, index, 0, action)
    return model


def can(model, stamp, length=8):
    frame = CanFrame(0x123, 0, 1, 0, 0, [0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64].index(length),
                     bytes(length), stamp=stamp)
    return model.can_ingress(2, frame, end=stamp + 100).reason


def set_state_time(model, value):
    model.write(REG_ST_TIME0, value & 0xFFFFFFFF)
    model.write(REG_ST_TIME1, value >> 32)
    model.write(REG_ST_CMD, st_cmd(ST_OP_INIT, STATE))
    # the route keeps matching: rewrite the defaults with the new generation
    for index in (2, 20):
        action = Action(dest=1 << 3, rate_prof=5, state_idx=STATE, gen=model.state[STATE].gen)
        write_entry(model, TBL_TGT_DEFAULT, index, 0, action)


def test_byte_bucket_boundaries():
    model = routed_model(1, NS, 1400)
    assert can(model, 10000, 64) == RSN_NONE
    assert model.state[STATE].time == 10064 * NS
    for _ in range(20):
        assert can(model, 10000, 64) == RSN_NONE
    assert model.state[STATE].time == (10000 + 21 * 64) * NS
    assert can(model, 10000, 64) == RSN_RATE
    assert model.state[STATE].time == 11344 * NS
    # S = t + tau - c exactly: 11344 = 10008 + 1400 - 64
    assert can(model, 10008, 64) == RSN_NONE
    assert model.state[STATE].time == 11408 * NS
    assert can(model, 10071, 64) == RSN_RATE
    assert can(model, 10072, 64) == RSN_NONE


def test_fractional_boundary():
    model = routed_model(2, 3 * NS + 5, 10)
    # passes when S <= t + tau - c, in units of 2^-16 ns
    set_state_time(model, (993 * NS) + 10 * NS - (3 * NS + 5))
    assert can(model, 993) == RSN_NONE
    assert model.state[STATE].time == 1003 * NS
    set_state_time(model, (993 * NS) + 10 * NS - (3 * NS + 5) + 1)
    assert can(model, 993) == RSN_RATE
    assert model.state[STATE].time == 1000 * NS - 4


def test_cost_above_burst_never_passes():
    model = routed_model(1, NS, 1400)
    assert can(model, 10 ** 9, 64) == RSN_NONE
    model.write(rate_reg(5, 8), 63)
    assert can(model, 2 * 10 ** 9, 64) == RSN_RATE
    model.write(rate_reg(5, 8), 64)
    assert can(model, 3 * 10 ** 9, 64) == RSN_NONE


def test_minimum_interval():
    model = routed_model(3, 1000 * NS, 5)
    assert can(model, 50000) == RSN_NONE
    assert can(model, 50999) == RSN_RATE
    assert can(model, 51000) == RSN_NONE
    assert model.state[STATE].time == 52000 * NS
    # the burst register plays no part
    model.write(rate_reg(5, 8), 100000)
    assert can(model, 51999) == RSN_RATE


def test_idle_after_backward_step():
    model = routed_model(2, 100 * NS, 300)
    set_state_time(model, 5000000 * NS)
    # S beyond t + tau: treated as idle, so S becomes t + c
    assert can(model, 400) == RSN_NONE
    assert model.state[STATE].time == 500 * NS
    # S within t + tau is a bucket that is not yet empty
    set_state_time(model, 700 * NS)
    assert can(model, 400) == RSN_RATE
    assert can(model, 500) == RSN_NONE
    assert model.state[STATE].time == 800 * NS


def test_long_idle_wraps_to_idle():
    model = routed_model(2, 100 * NS, 100)
    set_state_time(model, 200 * NS)
    # more than 2^47 ns later the signed difference turns positive
    late = (1 << 47) + 300
    assert can(model, late) == RSN_NONE
    assert model.state[STATE].time == rate_time(late) + 100 * NS
    assert model.state[STATE].time == ((late << 16) + 100 * NS) % (1 << 64)


def test_time_is_48_bits_of_ns():
    assert rate_time((1 << 48) + 7) == 7 * NS
    assert rate_time((1 << 64) - 1) == ((1 << 48) - 1) * NS


def test_off_leaves_state():
    model = routed_model(0, 1, 1)
    set_state_time(model, 12345)
    for _ in range(5):
        assert can(model, 100) == RSN_NONE
    assert model.state[STATE].time == 12345


def test_rate_is_the_last_check():
    model = routed_model(2, 100 * NS, 100, sec_prof=1)
    assert can(model, 1000) == RSN_INVALID_KEY
    assert model.state[STATE].time == 0
    model = routed_model(2, 100 * NS, 100, dest=0)
    assert can(model, 1000) == RSN_NO_ROUTE
    assert model.state[STATE].time == 0


def test_tunnel_pdus_share_the_start_stamp():
    model = routed_model(3, 500 * NS, 0)
    model.write(REG_TUN_CTRL, TUN_CTRL_ETYPE_EN)
    pdus = [Pdu(2, 0, 0x100 + index, 0, 0, 0, 0, bytes(4)) for index in range(3)]
    frame = bytes(12) + b"\x88\xb5" + build_tunnel_payload(pdus)
    frame += bytes(max(0, 60 - len(frame)))
    outcomes = model.eth_ingress(0, frame, start=7000, end=7100)
    assert [outcome.reason for outcome in outcomes] == [RSN_NONE, RSN_RATE, RSN_RATE]
    assert all(outcome.source == PORT_ETH0 for outcome in outcomes)
    assert model.state[STATE].time == 7500 * NS
    model.write(rate_reg(5, 0), 2)
    model.write(rate_reg(5, 8), 1000)
    outcomes = model.eth_ingress(0, frame, start=7000, end=7100)
    assert [outcome.reason for outcome in outcomes] == [RSN_NONE, RSN_RATE, RSN_RATE]
    outcomes = model.eth_ingress(0, frame, start=8000, end=8100)
    assert [outcome.reason for outcome in outcomes] == [RSN_NONE, RSN_NONE, RSN_RATE]
    assert model.state[STATE].time == 9000 * NS


def test_ethernet_length_as_received():
    model = CvyModel()
    model.write(rate_reg(1, 0), 1)
    model.write(rate_reg(1, 4), NS)
    model.write(rate_reg(1, 8), 1400)
    write_entry(model, TBL_TGT_DEFAULT, PORT_ETH0 + 1, 0,
                Action(dest=1 << 18, rate_prof=1, state_idx=9, vlan_op=1, vid=5))
    frame = bytes(12) + b"\x12\x34" + bytes(1386)
    assert model.eth_ingress(1, frame, start=100000, end=100400)[0].reason == RSN_NONE
    assert model.state[9].time == 101400 * NS
    assert model.eth_ingress(1, bytes(12) + b"\x12\x34" + bytes(1486), start=200000)[0].reason == RSN_RATE
    assert model.state[9].time == 101400 * NS


def tunnel_pdu(model, start, frac):
    pdus = [Pdu(2, 0, 0x100, 0, 0, 0, 0, bytes(4))]
    frame = bytes(12) + b"\x88\xb5" + build_tunnel_payload(pdus)
    frame += bytes(max(0, 60 - len(frame)))
    return model.eth_ingress(0, frame, start=start, end=start + 100, start_frac=frac)[0].reason


def test_start_fraction_in_the_time():
    assert rate_time(7, 0x8000) == 7 * NS + 0x8000
    assert rate_time((1 << 48) + 7, 0xFFFF) == 7 * NS + 0xFFFF


def test_fractional_minimum_interval():
    for interval in (10 * NS + NS // 2, 37 * NS + NS // 4):
        model = routed_model(3, interval, 0)
        model.write(REG_TUN_CTRL, TUN_CTRL_ETYPE_EN)
        assert tunnel_pdu(model, 5000, 0x4000) == RSN_NONE
        stored = 5000 * NS + 0x4000 + interval
        assert model.state[STATE].time == stored
        # the earliest pass lies inside a nanosecond, one unit short is a drop
        earliest_ns, earliest_frac = stored >> 16, stored & 0xFFFF
        assert earliest_frac != 0
        assert tunnel_pdu(model, earliest_ns, earliest_frac - 1) == RSN_RATE
        assert tunnel_pdu(model, earliest_ns, 0) == RSN_RATE
        assert model.state[STATE].time == stored
        assert tunnel_pdu(model, earliest_ns, earliest_frac) == RSN_NONE
        assert model.state[STATE].time == stored + interval


def test_fraction_after_the_stored_time():
    model = routed_model(2, 3 * NS, 10)
    model.write(REG_TUN_CTRL, TUN_CTRL_ETYPE_EN)
    # S between t's whole ns and t: late, so S becomes t + c
    set_state_time(model, 2000 * NS + 0x1000)
    assert tunnel_pdu(model, 2000, 0x3000) == RSN_NONE
    assert model.state[STATE].time == 2003 * NS + 0x3000
