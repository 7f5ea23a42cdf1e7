"""Reference for the MAC unit: freshness reconstruction, window and CMAC."""

from dataclasses import dataclass, field

from cryptography.hazmat.primitives.ciphers import algorithms
from cryptography.hazmat.primitives.cmac import CMAC

MASK_64 = (1 << 64) - 1

RSN_NONE = 0
RSN_MAC = 3
RSN_FRESHNESS = 4
RSN_SHORT_SECURED = 9
RSN_INVALID_KEY = 10


def reconstruct(reference, received, bits):
    """Smallest value above the reference whose low bits equal the received bits."""
    mask = (1 << bits) - 1
    candidate = (reference & ~mask & MASK_64) | (received & mask)
    if candidate <= reference:
        candidate = (candidate + (1 << bits)) & MASK_64
    return candidate


def cmac(key, message):
    mac = CMAC(algorithms.AES(key))
    mac.update(message)
    return mac.finalize()


def mac_message(data_id, payload, fresh):
    return data_id.to_bytes(2, "big") + payload + fresh.to_bytes(8, "big")


@dataclass
class Pdu:
    chan: int
    data: bytes
    mac_len: int
    fresh_len: int
    fresh_bits: int
    window: int
    key_idx: int
    data_id: int
    ref: int
    handle: int = 0
    replay: bool = False
    notes: list = field(default_factory=list)
    tag: int | None = None
    after: object = None

    @property
    def payload_len(self):
        return len(self.data) - self.fresh_len - self.mac_len


@dataclass
class Expected:
    reason: int
    passed: bool
    fresh: int | None
    ref: int
    use: bool = False


def expect(pdu, keys):
    """Outcome of one request; keys maps a loaded index to its 16-byte key."""
    if len(pdu.data) < pdu.fresh_len + pdu.mac_len:
        return Expected(RSN_SHORT_SECURED, False, None, pdu.ref)
    if pdu.key_idx not in keys:
        return Expected(RSN_INVALID_KEY, False, None, pdu.ref)
    payload = pdu.data[: pdu.payload_len]
    fresh_field = pdu.data[pdu.payload_len : pdu.payload_len + pdu.fresh_len]
    received = int.from_bytes(fresh_field, "big") if fresh_field else 0
    fresh = reconstruct(pdu.ref, received, pdu.fresh_bits)
    in_window = ((fresh - pdu.ref) & MASK_64) <= pdu.window
    tag = cmac(keys[pdu.key_idx], mac_message(pdu.data_id, payload, fresh))
    mac_ok = tag[: pdu.mac_len] == pdu.data[len(pdu.data) - pdu.mac_len :]
    if not in_window:
        reason = RSN_FRESHNESS
    elif not mac_ok:
        reason = RSN_MAC
    else:
        reason = RSN_NONE
    return Expected(reason, mac_ok, fresh, pdu.ref, use=in_window)


def secure(key, data_id, payload, fresh, fresh_len, fresh_bits, mac_len):
    """PDU data as a sender forms it: payload, truncated freshness, truncated MAC."""
    mask = (1 << fresh_bits) - 1
    fresh_field = (fresh & mask).to_bytes(fresh_len, "big") if fresh_len else b""
    tag = cmac(key, mac_message(data_id, payload, fresh))
    return payload + fresh_field + tag[:mac_len]
