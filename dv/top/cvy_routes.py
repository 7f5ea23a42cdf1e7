import model_path  # noqa: F401
from cvy_frames import DLC_LENGTHS, CanFrame, Pdu, Template, length_to_dlc
from cvy_model import (NUM_ETH, REG_TPL_CTRL, REG_TPL_DMAC_HI, REG_TPL_DMAC_LO, REG_TPL_IP,
                       REG_TPL_IP_DST, REG_TPL_IP_SRC, REG_TPL_SMAC_HI, REG_TPL_SMAC_LO,
                       REG_TPL_UDP, REG_TPL_VLAN, REG_TBL_CMD, REG_TUN_CFG, REG_TUN_CTRL,
                       REG_TUN_FLUSH, TBL_OP_WRITE, TBL_TGT_DEFAULT, TBL_TGT_EXACT, TBL_TGT_TERN,
                       port_reg, tbl_cmd)
from cvy_secure import FRESH_MASK, SecProfile, secure_data
from cvy_tables import (KEY_TYPE_CAN, NUM_CAN, NUM_DEFAULT, NUM_SEC_PROF, PORT_ETH0, CuckooPlacer,
                        candidate_slots, exact_index_fields, hash0, hash1, key_type)


async def set_template(env, port, template):
    values = {
        REG_TPL_CTRL: int(template.udp) | int(template.vlan) << 1 | template.eth_class << 2,
        REG_TPL_DMAC_LO: template.dmac & 0xFFFFFFFF,
        REG_TPL_DMAC_HI: template.dmac >> 32,
        REG_TPL_SMAC_LO: template.smac & 0xFFFFFFFF,
        REG_TPL_SMAC_HI: template.smac >> 32,
        REG_TPL_VLAN: template.pcp << 12 | template.vid,
        REG_TPL_IP_SRC: template.ip_src,
        REG_TPL_IP_DST: template.ip_dst,
        REG_TPL_UDP: template.sport,
        REG_TPL_IP: template.tos << 8 | template.ttl,
    }
    for offset, value in values.items():
        await env.write(port_reg(port, offset), value)


def random_template(rng, udp=None, vlan=None):
    return Template(dmac=rng.getrandbits(48), smac=rng.getrandbits(48) & ~(1 << 40),
                    vlan=bool(rng.getrandbits(1)) if vlan is None else vlan, vid=rng.getrandbits(12),
                    pcp=rng.getrandbits(3), udp=bool(rng.getrandbits(1)) if udp is None else udp,
                    ip_src=rng.getrandbits(32), ip_dst=rng.getrandbits(32), sport=rng.getrandbits(16),
                    ttl=rng.randrange(1, 256), tos=rng.getrandbits(8), eth_class=rng.randrange(4))


async def configure_tunnels(env, templates, pack_mask, flush_ns, decap=0, etype=0x88B5,
                            udp_port=49152):
    await env.write(REG_TUN_CFG, udp_port << 16 | etype)
    await env.write(REG_TUN_FLUSH, flush_ns)
    await env.write(REG_TUN_CTRL, pack_mask | decap)
    for port in range(NUM_ETH):
        await set_template(env, port, templates[port])


class Routes:
    """Installs routes through the table commands, with exact entries placed
    over their four candidate slots like software would."""

    def __init__(self, env, traffic):
        self.env = env
        self.traffic = traffic
        self.placer = CuckooPlacer(env.rng)
        self.exact_keys = {}
        self.tern_indexes = set()
        self.moves = 0

    async def exact(self, key, action, fresh=None):
        steps = self.placer.place(key)
        if steps is None:
            raise AssertionError("no slot for key 0x%011x" % key)
        for step in steps:
            if step[0] == "move":
                await self.move(step[1], step[2], step[3])
            else:
                await self.env.install(TBL_TGT_EXACT, step[2], key, action, fresh=fresh)
        self.exact_keys[key] = action

    async def crowd(self, key):
        """Fills the four candidate slots of key with other keys that hash
        to the same rows, so that placing key needs a move."""
        rng = self.env.rng
        for slot in candidate_slots(key):
            if slot in self.placer.owner:
                continue
            way, _, row = exact_index_fields(slot)
            while True:
                filler = rng.getrandbits(41) & ~(3 << 39) | 1 << 39
                if (hash0(filler) if way == 0 else hash1(filler)) == row and self.placer.slot_of(filler) is None:
                    break
            await self.env.install(TBL_TGT_EXACT, slot, filler, self.traffic.action("eth"))
            self.placer.owner[slot] = filler
            self.exact_keys[filler] = None

    async def move(self, key, source, target):
        """Rewrites an entry into another slot, then frees the old one; the
        entry keeps its action and state."""
        action = self.env.model.tables.exact[source].action
        await self.env.load_table_regs(key, 0, action)
        await self.env.command(REG_TBL_CMD, tbl_cmd(TBL_OP_WRITE, TBL_TGT_EXACT, target))
        await self.env.invalidate(TBL_TGT_EXACT, source)
        self.moves += 1
        self.env.cover("exact entry moved")

    async def restart(self, key, action, rate_time=0):
        """Installs the exact route of key again on a fresh route state
        whose rate time is rate_time."""
        await self.env.install(TBL_TGT_EXACT, self.placer.slot_of(key), key, action, rate_time=rate_time)
        self.exact_keys[key] = action

    async def restart_default(self, index, action, rate_time=0):
        await self.env.install(TBL_TGT_DEFAULT, index, 0, action, rate_time=rate_time)

    async def ternary(self, index, value, mask, action):
        self.tern_indexes.add(index)
        await self.env.install(TBL_TGT_TERN, index, value, action, mask=mask)

    async def default(self, index, action, fresh=None):
        await self.env.install(TBL_TGT_DEFAULT, index, 0, action, fresh=fresh)


def default_kind(index):
    return "eth" if PORT_ETH0 <= index < PORT_ETH0 + NUM_ETH else "pdu"


def key_kind(key):
    return "pdu" if key_type(key) == KEY_TYPE_CAN else "eth"


async def random_routes(routes, rng, keys, exact_count, tern_count, default_share=0.75, crowded=0):
    """Default actions for most sources, ternary entries over neighbours of
    keys, and exact entries for a sample of keys, the first crowded of them
    placed only after their four slots were filled."""
    traffic = routes.traffic
    for index in range(NUM_DEFAULT):
        if rng.random() < default_share:
            await routes.default(index, traffic.action(default_kind(index)))
    for index in sorted(rng.sample(range(64), tern_count)):
        value, mask = traffic.ternary(rng.choice(keys))
        await routes.ternary(index, value, mask, traffic.action(key_kind(value)))
    for number, key in enumerate(rng.sample(keys, min(exact_count, len(keys)))):
        if number < crowded:
            await routes.crowd(key)
        await routes.exact(key, traffic.action(key_kind(key)))


def source_keys(traffic):
    keys = []
    for port in range(NUM_ETH):
        keys += traffic.eth_keys(port)
    for bus in range(NUM_CAN):
        keys += traffic.can_keys(bus)
    return keys


async def random_setup(env, traffic, flush_ns, **route_args):
    """Random tunnel templates on every Ethernet port and random routes over
    the keys of every source."""
    rng = env.rng
    templates = [random_template(rng) for _ in range(NUM_ETH)]
    await configure_tunnels(env, templates, pack_mask=rng.getrandbits(4), flush_ns=flush_ns)
    keys = source_keys(traffic)
    routes = Routes(env, traffic)
    await random_routes(routes, rng, keys, **route_args)
    return routes


async def routes_to_every_port(env, traffic, exact_count, tern_count):
    """Random setup with a default action for every source and one CAN
    route to every egress, so that every transmit port sends a frame."""
    routes = await random_setup(env, traffic, flush_ns=1000, exact_count=exact_count, tern_count=tern_count,
                                default_share=1.0)
    await routes.default(0, traffic.action("pdu", dest=(1 << 20) - 1))
    return routes


# secured routes

def random_sec_config(rng, window=None):
    """Raw SEC_CFG fields and window, now and then outside the range that
    the hardware clamps to."""
    if rng.random() < 0.15:
        mac_len, fresh_len = rng.randrange(32), rng.randrange(8)
        fresh_bits = rng.randrange(64)
    else:
        mac_len, fresh_len = rng.randrange(3, 17), rng.randrange(5)
        fresh_bits = rng.randrange(8 * fresh_len + 1)
    if window is None:
        bits = min(fresh_bits, 8 * min(fresh_len, 4))
        window = rng.choice((1, 2, 3, 7, 100, 0xFFFFFFFF, max(1, (1 << bits) - 1), 1 << bits))
    return mac_len, fresh_len, fresh_bits, window & 0xFFFFFFFF


async def random_sec_profiles(env, rng, profiles=range(1, NUM_SEC_PROF)):
    """Writes random security profiles; returns them as the hardware uses
    them, by profile number."""
    used = {}
    for profile in profiles:
        await env.set_sec_profile(profile, *random_sec_config(rng))
        used[profile] = env.model.sec_profile(profile)
    return used


class Sender:
    """The sending side of one secured route. It builds each PDU's data
    for the freshness value it chooses and keeps the last value that it
    expects the block to have accepted."""

    def __init__(self, rng, key, action, profile: SecProfile, fresh):
        self.rng = rng
        self.key = key
        self.action = action
        self.profile = profile
        self.fresh = fresh & FRESH_MASK

    @property
    def state_idx(self):
        return self.action.state_idx

    def sync(self, model):
        self.fresh = model.state[self.state_idx].fresh

    def lengths(self, fdf):
        usable = [length for length in (DLC_LENGTHS if fdf else range(9)) if length >= self.profile.overhead]
        return usable or [length for length in DLC_LENGTHS if length >= self.profile.overhead]

    def step(self):
        """A forward step that the receiver reconstructs exactly and accepts."""
        profile = self.profile
        limit = min(profile.window, 1 << profile.fresh_bits, 1 << 20)
        return self.rng.randrange(1, limit + 1) if limit >= 1 else 1

    def value(self, kind):
        rng = self.rng
        profile = self.profile
        if kind in ("good", "bad MAC"):
            return (self.fresh + self.step()) & FRESH_MASK
        if kind == "replay":
            return self.fresh
        if kind == "old":
            return (self.fresh - rng.randrange(1, 1000)) & FRESH_MASK
        if kind == "ahead":
            return (self.fresh + profile.window + rng.randrange(1, 1 << 16)) & FRESH_MASK
        raise ValueError(kind)

    def data(self, kind="good", length=None, fdf=1, value=None):
        """The data of one PDU of kind good, bad MAC, replay, old, ahead or
        short. A good PDU moves the sender's freshness on."""
        rng = self.rng
        profile = self.profile
        if kind == "short":
            length = rng.choice([n for n in DLC_LENGTHS if n < profile.overhead]) if length is None else length
            return bytes(rng.getrandbits(8) for _ in range(length))
        if length is None:
            length = rng.choice(self.lengths(fdf))
        if length < profile.overhead:
            raise ValueError("%d bytes cannot hold %d bytes of freshness and MAC" % (length, profile.overhead))
        if value is None:
            value = self.value(kind)
        payload = bytes(rng.getrandbits(8) for _ in range(length - profile.overhead))
        data = secure_data(payload, profile, self.key, self.action.data_id, value,
                           bad_mac=kind == "bad MAC", fresh_high=rng.getrandbits(8))
        if kind == "good":
            self.fresh = value
        return data

    def can_frame(self, ident, ide, stamp, kind="good", length=None, value=None):
        fdf = 1 if length is not None and length > 8 else self.rng.getrandbits(1)
        data = self.data(kind, length, fdf, value)
        fdf = int(fdf or len(data) > 8)
        return CanFrame(ident, ide, fdf, self.rng.getrandbits(1) if fdf else 0, self.rng.getrandbits(1),
                        length_to_dlc(len(data)), data, stamp=stamp,
                        filler=bytes(self.rng.getrandbits(8) for _ in range(8)))

    def pdu(self, bus, ident, ide, stamp, kind="good", length=None, value=None):
        fdf = 1 if length is not None and length > 8 else self.rng.getrandbits(1)
        data = self.data(kind, length, fdf, value)
        fdf = int(fdf or len(data) > 8)
        return Pdu(bus, ide, ident, fdf, self.rng.getrandbits(1) if fdf else 0, self.rng.getrandbits(1),
                   stamp & 0xFFFFFFFF, data)
