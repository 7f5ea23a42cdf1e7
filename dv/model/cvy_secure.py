from dataclasses import dataclass

from cryptography.hazmat.primitives.ciphers.algorithms import AES
from cryptography.hazmat.primitives.cmac import CMAC

FRESH_MASK = (1 << 64) - 1
MAC_LEN_MIN = 3
MAC_LEN_MAX = 16
FRESH_LEN_MAX = 4

# SEC_CFG fields
SEC_CFG_MAC_LEN = (0, 5)
SEC_CFG_FRESH_LEN = (8, 3)
SEC_CFG_FRESH_BITS = (16, 6)
SEC_CFG_BITS = 0x003F071F

# outcome of the security checks, drop reason codes
SEC_PASS = 0
SEC_MAC = 3
SEC_FRESHNESS = 4
SEC_SHORT = 9
SEC_INVALID_KEY = 10


def cmac(key, message):
    engine = CMAC(AES(bytes(key)))
    engine.update(bytes(message))
    return engine.finalize()


def mac_message(data_id, payload, fresh):
    return (data_id & 0xFFFF).to_bytes(2, "big") + bytes(payload) + (fresh & FRESH_MASK).to_bytes(8, "big")


def tag(key, data_id, payload, fresh):
    return cmac(key, mac_message(data_id, payload, fresh))


def key_bytes(words):
    """KEY_VALUE0 to KEY_VALUE3 as the 16 key bytes, KEY_VALUE3 bits 31:24 first."""
    value = 0
    for index, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << 32 * index
    return value.to_bytes(16, "big")


def key_words(key):
    value = int.from_bytes(bytes(key), "big")
    return [value >> 32 * index & 0xFFFFFFFF for index in range(4)]


@dataclass(frozen=True)
class SecProfile:
    """A security profile as the hardware uses it, after clamping."""
    mac_len: int = MAC_LEN_MIN
    fresh_len: int = 0
    fresh_bits: int = 0
    window: int = 0

    @classmethod
    def from_regs(cls, cfg, window):
        mac_len = cfg & 0x1F
        fresh_len = cfg >> 8 & 7
        fresh_bits = cfg >> 16 & 0x3F
        mac_len = min(max(mac_len, MAC_LEN_MIN), MAC_LEN_MAX)
        fresh_len = min(fresh_len, FRESH_LEN_MAX)
        fresh_bits = min(fresh_bits, 8 * fresh_len)
        return cls(mac_len, fresh_len, fresh_bits, window & 0xFFFFFFFF)

    @property
    def overhead(self):
        return self.fresh_len + self.mac_len


def sec_cfg(mac_len, fresh_len, fresh_bits):
    return (mac_len & 0x1F) | (fresh_len & 7) << 8 | (fresh_bits & 0x3F) << 16


def split(data, profile):
    """(payload, received freshness bits, received MAC), or None when the
    PDU is shorter than its freshness and MAC bytes."""
    data = bytes(data)
    if len(data) < profile.overhead:
        return None
    end = len(data) - profile.overhead
    fresh_bytes = data[end:end + profile.fresh_len]
    received = int.from_bytes(fresh_bytes, "big") & ((1 << profile.fresh_bits) - 1)
    return data[:end], received, data[end + profile.fresh_len:]


def candidate(committed, fresh_bits, received):
    """Smallest value above committed whose low fresh_bits bits are received,
    modulo 2^64."""
    committed &= FRESH_MASK
    if fresh_bits == 0:
        return (committed + 1) & FRESH_MASK
    mask = (1 << fresh_bits) - 1
    value = committed & ~mask | received & mask
    if value <= committed:
        value += 1 << fresh_bits
    return value & FRESH_MASK


def distance(value, committed):
    return (value - committed) & FRESH_MASK


def verify(data, profile, key, data_id, committed):
    """Checks of one secured PDU against the committed freshness, in the
    commit order: short, invalid key, freshness, MAC. key is None when it
    was never loaded. Returns (reason, candidate)."""
    parts = split(data, profile)
    if parts is None:
        return SEC_SHORT, None
    if key is None:
        return SEC_INVALID_KEY, None
    payload, received, mac = parts
    value = candidate(committed, profile.fresh_bits, received)
    if distance(value, committed) > profile.window:
        return SEC_FRESHNESS, value
    if tag(key, data_id, payload, value)[:profile.mac_len] != mac:
        return SEC_MAC, value
    return SEC_PASS, value


def secure_data(payload, profile, key, data_id, fresh, bad_mac=False, fresh_high=None):
    """A secured PDU's data as a sender builds it over the full freshness
    value fresh. fresh_high fills the freshness bits above the sent ones,
    which the receiver ignores."""
    payload = bytes(payload)
    mac = bytearray(tag(key, data_id, payload, fresh)[:profile.mac_len])
    if bad_mac:
        mac[len(mac) - 1 - (fresh & 3) % len(mac)] ^= 1 << (fresh & 7)
    sent = fresh & ((1 << profile.fresh_bits) - 1)
    if fresh_high:
        sent |= fresh_high << profile.fresh_bits & ((1 << 8 * profile.fresh_len) - 1)
    return payload + sent.to_bytes(profile.fresh_len, "big") + bytes(mac)
