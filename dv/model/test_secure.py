import random
import struct

import pytest
from cryptography.hazmat.primitives.ciphers.algorithms import AES
from cryptography.hazmat.primitives.cmac import CMAC

from cvy_frames import CanFrame, build_tunnel_payload, Pdu
from cvy_model import (IRQ_KEY_DONE, REG_IRQ_STATUS, REG_KEY_CMD, REG_SEC_CFG, REG_SEC_WINDOW,
                       REG_ST_CMD, REG_ST_FRESH0, REG_ST_FRESH1, REG_TUN_CTRL, RSN_FRESHNESS,
                       RSN_INVALID_KEY, RSN_MAC, RSN_NO_ROUTE, RSN_NONE, RSN_RATE, RSN_REPLACED,
                       RSN_RX_ERROR, RSN_SHORT_SECURED, ST_OP_INIT, TBL_TGT_DEFAULT,
                       TUN_CTRL_ETYPE_EN, CvyModel, key_value_reg, rate_reg, sec_reg, st_cmd)
from cvy_secure import (SecProfile, candidate, cmac, key_bytes, key_words, mac_message, sec_cfg,
                        secure_data, split, verify)
from cvy_tables import Action
from test_model import write_entry

RFC4493_KEY = bytes.fromhex("2b7e151628aed2a6abf7158809cf4f3c")
RFC4493_TEXT = bytes.fromhex(
    "6bc1bee22e409f96e93d7e117393172a"
    "ae2d8a571e03ac9c9eb76fac45af8e51"
    "30c81c46a35ce411e5fbc1191a0a52ef"
    "f69f2445df4f9b17ad2b417be66c3710")
RFC4493_TAGS = {
    0: "bb1d6929e95937287fa37d129b756746",
    16: "070a16b46b4d4144f79bdd9dd04a287c",
    40: "dfa66747de9ae63030ca32611497c827",
    64: "51f0bebf7e3b9d92fc49741779363cfe",
}
STATE = 40
BUS = 6
DLC_LENGTHS = (0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64)


def reference_tag(key, data_id, payload, fresh):
    engine = CMAC(AES(key))
    engine.update(struct.pack(">H", data_id) + payload + struct.pack(">Q", fresh))
    return engine.finalize()


@pytest.mark.parametrize("length", sorted(RFC4493_TAGS))
def test_cmac_vectors(length):
    assert cmac(RFC4493_KEY, RFC4493_TEXT[:length]).hex() == RFC4493_TAGS[length]


def test_message_layout():
    assert mac_message(0xA1B2, b"\x01\x02", 0x0102030405060708) == bytes.fromhex("a1b201020102030405060708")
    assert mac_message(0, b"", 0) == bytes(10)
    assert key_bytes(key_words(RFC4493_KEY)) == RFC4493_KEY
    # KEY_VALUE3 bits 31:24 hold the first key byte
    assert key_words(bytes(range(16))) == [0x0C0D0E0F, 0x08090A0B, 0x04050607, 0x00010203]


def test_profile_clamping():
    assert SecProfile.from_regs(sec_cfg(0, 0, 0), 5) == SecProfile(3, 0, 0, 5)
    assert SecProfile.from_regs(sec_cfg(31, 7, 63), 0xFFFFFFFF) == SecProfile(16, 4, 32, 0xFFFFFFFF)
    assert SecProfile.from_regs(sec_cfg(2, 1, 12), 0) == SecProfile(3, 1, 8, 0)
    assert SecProfile.from_regs(sec_cfg(9, 3, 20), 7) == SecProfile(9, 3, 20, 7)


def test_candidate():
    assert candidate(0, 0, 0) == 1
    assert candidate((1 << 64) - 1, 0, 0) == 0
    assert candidate(0x1234, 8, 0x35) == 0x1235
    assert candidate(0x1234, 8, 0x34) == 0x1334
    assert candidate(0x12FF, 8, 0x00) == 0x1300
    assert candidate(0x12FE, 8, 0xFF) == 0x12FF
    assert candidate(0x12FF, 4, 0xF) == 0x130F
    assert candidate(0xFFFFFFFF, 32, 0) == 0x100000000
    assert candidate(0x7FFFFFFF, 32, 0x80000000) == 0x80000000
    assert candidate((1 << 64) - 1, 8, 0) == 0
    assert candidate((1 << 64) - 2, 8, 0xFF) == (1 << 64) - 1
    assert candidate((1 << 64) - 1, 8, 5) == 5
    rng = random.Random(3)
    for _ in range(2000):
        committed = rng.getrandbits(64)
        bits = rng.randrange(33)
        received = rng.getrandbits(bits) if bits else 0
        value = candidate(committed, bits, received)
        step = (value - committed) % (1 << 64)
        assert 1 <= step <= 1 << bits
        assert value % (1 << bits) == received


def test_split_and_build():
    profile = SecProfile(5, 2, 12, 100)
    key = bytes(range(16))
    data = secure_data(b"\xAA\xBB\xCC", profile, key, 0x55AA, 0x123456789, fresh_high=0xF)
    assert len(data) == 3 + 2 + 5
    payload, received, mac = split(data, profile)
    assert payload == b"\xAA\xBB\xCC" and received == 0x789 and data[3:5] == b"\xF7\x89"
    assert mac == reference_tag(key, 0x55AA, payload, 0x123456789)[:5]
    assert split(data[:6], profile) is None
    assert split(data[:7], profile) == (b"", int.from_bytes(data[:2], "big") & 0xFFF, data[2:7])


def test_verify_order():
    profile = SecProfile(4, 1, 8, 3)
    key = bytes(16)
    good = secure_data(b"xy", profile, key, 7, 0x502)
    assert verify(good, profile, key, 7, 0x500) == (RSN_NONE, 0x502)
    assert verify(good, profile, key, 7, 0x4FF) == (RSN_NONE, 0x502)
    assert verify(good, profile, key, 7, 0x4FE) == (RSN_FRESHNESS, 0x502)
    assert verify(good, profile, key, 7, 0x502) == (RSN_FRESHNESS, 0x602)
    assert verify(good, profile, key, 8, 0x500) == (RSN_MAC, 0x502)
    assert verify(good, profile, bytes([1]) + bytes(15), 7, 0x500) == (RSN_MAC, 0x502)
    assert verify(good, profile, None, 7, 0x500) == (RSN_INVALID_KEY, None)
    assert verify(good[:4], profile, None, 7, 0x500) == (RSN_SHORT_SECURED, None)
    # the window does not depend on the MAC
    assert verify(secure_data(b"xy", profile, key, 7, 0x503, bad_mac=True), profile, key, 7,
                  0x500)[0] == RSN_MAC
    assert verify(secure_data(b"xy", profile, key, 7, 0x504, bad_mac=True), profile, key, 7,
                  0x500)[0] == RSN_FRESHNESS


def secured_model(profile, key, key_idx=9, data_id=0x4321, fresh=0):
    """Bus 6 and tunnel PDUs of Ethernet port 1 share one secured route
    on security profile 5."""
    model = CvyModel()
    model.write(sec_reg(5, REG_SEC_CFG), sec_cfg(profile.mac_len, profile.fresh_len, profile.fresh_bits))
    model.write(sec_reg(5, REG_SEC_WINDOW), profile.window)
    if key is not None:
        load_key(model, key_idx, key)
    model.write(REG_ST_FRESH0, fresh & 0xFFFFFFFF)
    model.write(REG_ST_FRESH1, fresh >> 32)
    model.write(REG_ST_CMD, st_cmd(ST_OP_INIT, STATE))
    action = Action(dest=1 << 2 | 1 << 17, sec_prof=5, key_idx=key_idx, data_id=data_id,
                    state_idx=STATE, gen=model.state[STATE].gen)
    write_entry(model, TBL_TGT_DEFAULT, BUS, 0, action)
    write_entry(model, TBL_TGT_DEFAULT, 21, 0, action)
    return model


def load_key(model, index, key):
    for word, value in enumerate(key_words(key)):
        assert not model.write(key_value_reg(word), value)
    assert not model.write(REG_KEY_CMD, index)


def send(model, data, stamp=1000):
    dlc = DLC_LENGTHS.index(len(data))
    return model.can_ingress(BUS, CanFrame(0x321, 0, 1, 0, 0, dlc, bytes(data), stamp=stamp), end=stamp + 50)


def test_accept_and_reject_state():
    key = bytes(range(100, 116))
    profile = SecProfile(6, 2, 10, 8)
    model = secured_model(profile, key, fresh=0x3FE)
    data = secure_data(b"abcd", profile, key, 0x4321, 0x401)
    outcome = send(model, data)
    assert outcome.accepted and model.state[STATE].fresh == 0x401
    assert set(outcome.deliveries) == {2, 17} and outcome.deliveries[2].data == data
    # the same PDU again: V = 0x801, far outside the window, state kept
    assert send(model, data).reason == RSN_FRESHNESS and model.state[STATE].fresh == 0x401
    bad = secure_data(b"abcd", profile, key, 0x4321, 0x402, bad_mac=True)
    assert send(model, bad).reason == RSN_MAC and model.state[STATE].fresh == 0x401
    # window edge: V - L equal to the window passes, one more fails
    assert send(model, secure_data(b"abcd", profile, key, 0x4321, 0x40A)).reason == RSN_FRESHNESS
    assert send(model, secure_data(b"abcd", profile, key, 0x4321, 0x409)).accepted
    assert model.state[STATE].fresh == 0x409


def test_back_to_back_after_mac_failure():
    key = bytes(16)
    for profile in (SecProfile(8, 0, 0, 1), SecProfile(8, 1, 8, 4)):
        model = secured_model(profile, key, fresh=1000)
        payload = bytes(range(12 - profile.overhead))
        first = secure_data(payload, profile, key, 0x4321, 1001, bad_mac=True)
        assert send(model, first).reason == RSN_MAC
        # the first changed nothing, so the sender's next value is checked against L = 1000
        second_value = 1001 if profile.fresh_bits == 0 else 1002
        second = secure_data(payload, profile, key, 0x4321, second_value)
        assert send(model, second).accepted and model.state[STATE].fresh == second_value


def test_check_order_and_rate_last():
    key = bytes(range(16))
    profile = SecProfile(4, 1, 8, 2)
    model = secured_model(profile, None)
    assert send(model, b"\x01\x02\x03\x04").reason == RSN_SHORT_SECURED
    assert send(model, b"\x01\x02\x03\x04\x05").reason == RSN_INVALID_KEY
    load_key(model, 9, key)
    assert model.read(REG_IRQ_STATUS)[0] & IRQ_KEY_DONE
    assert send(model, secure_data(b"", profile, key, 0x4321, 3)).reason == RSN_FRESHNESS
    assert send(model, secure_data(b"", profile, key, 0x4321, 2)).accepted
    # a refused rate leaves the freshness alone
    model.write(rate_reg(4, 0), 3)
    model.write(rate_reg(4, 4), 1000 << 16)
    write_entry(model, TBL_TGT_DEFAULT, BUS, 0, Action(dest=1 << 2, sec_prof=5, key_idx=9, data_id=0x4321,
                                                       rate_prof=4, state_idx=STATE,
                                                       gen=model.state[STATE].gen))
    assert send(model, secure_data(b"", profile, key, 0x4321, 3), stamp=5000).accepted
    state_time = model.state[STATE].time
    assert send(model, secure_data(b"", profile, key, 0x4321, 4), stamp=5001).reason == RSN_RATE
    assert model.state[STATE].fresh == 3 and model.state[STATE].time == state_time
    assert send(model, secure_data(b"", profile, key, 0x4321, 4), stamp=5001).reason == RSN_RATE
    # a MAC failure does not consume the rate
    assert send(model, secure_data(b"", profile, key, 0x4321, 4, bad_mac=True),
                stamp=8000).reason == RSN_MAC
    assert model.state[STATE].time == state_time
    assert send(model, secure_data(b"", profile, key, 0x4321, 4), stamp=8000).accepted
    # route replaced and no route come before the security checks
    model.write(REG_ST_CMD, st_cmd(ST_OP_INIT, STATE))
    assert send(model, b"").reason == RSN_REPLACED
    write_entry(model, TBL_TGT_DEFAULT, BUS, 0, Action(dest=0, sec_prof=5, state_idx=STATE))
    assert send(model, b"").reason == RSN_NO_ROUTE


def test_keys_registers():
    model = CvyModel()
    assert model.read(REG_KEY_CMD) == (0, False)
    assert model.read(key_value_reg(2)) == (0, False)
    assert model.read(sec_reg(0, REG_SEC_CFG)) == (0, False)
    assert not model.write(sec_reg(15, REG_SEC_CFG), 0xFFFFFFFF)
    assert model.read(sec_reg(15, REG_SEC_CFG))[0] == 0x003F071F
    assert not model.write(sec_reg(15, REG_SEC_WINDOW), 0xFFFFFFFF)
    assert model.read(sec_reg(15, REG_SEC_WINDOW))[0] == 0xFFFFFFFF
    load_key(model, 63, bytes(range(16)))
    assert model.read(key_value_reg(3)) == (0, False)
    assert model.keys[63] == bytes(range(16))
    assert model.write(REG_KEY_CMD, 1, busy=True) and model.keys[1] is None
    model.init_done = False
    assert model.write(REG_KEY_CMD, 2) and model.keys[2] is None
    model.reset()
    assert model.keys[63] is None


def test_key_reload_between_pdus():
    old, new = bytes(16), bytes([0xFF] * 16)
    profile = SecProfile(16, 4, 32, 10)
    model = secured_model(profile, old, fresh=50)
    assert send(model, secure_data(bytes(28), profile, old, 0x4321, 51)).accepted
    load_key(model, 9, new)
    assert send(model, secure_data(bytes(28), profile, old, 0x4321, 52)).reason == RSN_MAC
    assert send(model, secure_data(bytes(28), profile, new, 0x4321, 52)).accepted


def test_tunnel_pdus_and_rx_error():
    key = bytes(range(16))
    profile = SecProfile(4, 1, 8, 5)
    model = secured_model(profile, key, fresh=0x10)
    model.write(REG_TUN_CTRL, TUN_CTRL_ETYPE_EN)
    pdus = [Pdu(5, 0, 0x77, 1, 0, 0, 9, secure_data(b"p%d" % n, profile, key, 0x4321, 0x11 + n))
            for n in range(3)]
    frame = bytes(12) + b"\x88\xb5" + build_tunnel_payload(pdus)
    frame += bytes(max(0, 60 - len(frame)))
    outcomes = model.eth_ingress(1, frame, error=True, start=0, end=10)
    assert [outcome.reason for outcome in outcomes] == [RSN_RX_ERROR] * 3
    assert model.state[STATE].fresh == 0x10
    outcomes = model.eth_ingress(1, frame, start=20, end=30)
    assert all(outcome.accepted for outcome in outcomes) and model.state[STATE].fresh == 0x13


def test_ethernet_is_never_verified():
    model = secured_model(SecProfile(16, 4, 32, 0), None)
    write_entry(model, TBL_TGT_DEFAULT, 16, 0, Action(dest=1 << 18, sec_prof=5, key_idx=3, state_idx=STATE,
                                                      gen=model.state[STATE].gen))
    frame = bytes(12) + b"\x12\x34" + bytes(50)
    assert model.eth_ingress(0, frame, start=0, end=10)[0].accepted


def test_random_against_reference():
    """Random profiles and PDUs against a sequential reference written here
    from the cryptography package alone."""
    rng = random.Random(11)
    for _ in range(40):
        key = bytes(rng.getrandbits(8) for _ in range(16))
        mac_len, fresh_len = rng.randrange(3, 17), rng.randrange(5)
        bits = rng.randrange(8 * fresh_len + 1)
        window = rng.choice((0, 1, 2, 5, 200, 0xFFFFFFFF))
        committed = rng.choice((0, rng.getrandbits(64), (1 << 64) - rng.randrange(1, 600)))
        profile = SecProfile(mac_len, fresh_len, bits, window)
        model = secured_model(profile, key, fresh=committed)
        sender = committed
        for _ in range(30):
            length = rng.choice([n for n in DLC_LENGTHS if n >= profile.overhead] or [64])
            payload = bytes(rng.getrandbits(8) for _ in range(length - profile.overhead))
            roll = rng.random()
            value = (sender + (rng.randrange(1, 4) if roll < 0.8 else rng.randrange(1, 1 << 20))) % (1 << 64)
            if roll > 0.95:
                value = sender
            data = secure_data(payload, profile, key, 0x4321, value, bad_mac=rng.random() < 0.15,
                               fresh_high=rng.getrandbits(8))
            # the reference
            end = len(data) - fresh_len - mac_len
            received = int.from_bytes(data[end:end + fresh_len], "big") % (1 << bits)
            expect_value = committed + 1
            if bits:
                expect_value = committed - committed % (1 << bits) + received
                if expect_value <= committed:
                    expect_value += 1 << bits
            expect_value %= 1 << 64
            if (expect_value - committed) % (1 << 64) > window:
                expected = RSN_FRESHNESS
            elif reference_tag(key, 0x4321, data[:end], expect_value)[:mac_len] != data[end + fresh_len:]:
                expected = RSN_MAC
            else:
                expected = RSN_NONE
                committed = expect_value
            assert send(model, data).reason == expected
            assert model.state[STATE].fresh == committed
            if expected == RSN_NONE:
                sender = value


def test_far_prediction_sequence():
    """A forged PDU ahead of the sender, then the sender's own PDUs: checked
    one after another against the committed value, they pass."""
    key = bytes(range(16))
    profile = SecProfile(6, 1, 4, 5)
    for fresh in (0x54, 0xFFFFFFFFFFFFFFF4, 0x123456789ABCDE4):
        model = secured_model(profile, key, fresh=fresh)
        reasons = [send(model, secure_data(bytes(5), profile, key, 0x4321, (fresh + step) % (1 << 64),
                                           bad_mac=bad)).reason
                   for step, bad in ((5, True), (1, False), (2, False))]
        assert reasons == [RSN_MAC, RSN_NONE, RSN_NONE]
        assert model.state[STATE].fresh == (fresh + 2) % (1 << 64)
