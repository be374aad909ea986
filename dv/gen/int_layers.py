from scapy.fields import BitField, ByteField, ShortField, XShortField
from scapy.packet import Packet, bind_layers

INT_DSCP = 0x17
INT_PORT = 5000
VXLAN_PORT = 4789
GENEVE_PORT = 6081
SHIM_BYTES = 4
MD_BYTES = 12

# Field bytes by instruction bitmap bit, bit 0 being the most significant
FIELD_BYTES = {0: 4, 1: 4, 2: 4, 3: 4, 4: 8, 5: 8, 6: 8, 7: 4, 8: 4, 15: 4}
BITS = tuple(sorted(FIELD_BYTES))
BIT_HOP_LATENCY = 2
BIT_EGRESS_TIME = 5


class INTShim(Packet):
    name = "INTShim"
    fields_desc = [
        BitField("type", 1, 4),
        BitField("npt", 0, 2),
        BitField("res1", 0, 2),
        ByteField("length", SHIM_BYTES // 4 + MD_BYTES // 4),  # words of shim, header and stack
        ShortField("info", 0),
    ]


class INTMD(Packet):
    name = "INTMD"
    fields_desc = [
        BitField("ver", 2, 4),
        BitField("d", 0, 1),
        BitField("e", 0, 1),
        BitField("m", 0, 1),
        BitField("res", 0, 12),
        BitField("hop_ml", 0, 5),
        ByteField("rhc", 0),
        XShortField("bitmap", 0),
        ShortField("ds_id", 0),
        ShortField("ds_instr", 0),
        ShortField("ds_flags", 0),
    ]


bind_layers(INTShim, INTMD, type=1)


# BITMAP AND STACK

def bitmap_of(bits):
    value = 0
    for bit in bits:
        value |= 0x8000 >> bit
    return value


def bits_of(bitmap):
    return [bit for bit in range(16) if bitmap & (0x8000 >> bit)]


ALL_BITMAP = bitmap_of(BITS)


def hop_bytes(bitmap):
    unknown = [bit for bit in bits_of(bitmap) if bit not in FIELD_BYTES]
    if unknown:
        raise ValueError(f"bitmap {bitmap:04x} asks for bits {unknown} of unknown size")
    return sum(FIELD_BYTES[bit] for bit in bits_of(bitmap))


def hop_words(bitmap):
    return hop_bytes(bitmap) // 4


def random_hop(rng, bitmap):
    return {bit: bytes(rng.randrange(256) for _ in range(FIELD_BYTES[bit])) for bit in bits_of(bitmap)}


def build_hop(hop, bitmap):
    if sorted(hop) != bits_of(bitmap):
        raise ValueError(f"hop fields {sorted(hop)} do not match bitmap {bitmap:04x}")
    return b"".join(hop[bit] for bit in bits_of(bitmap))


def build_stack(hops, bitmap):
    return b"".join(build_hop(hop, bitmap) for hop in hops)


def parse_stack(data, bitmap, hop_ml):
    """Hops of a metadata stack, newest first, each a dict of field bytes by bitmap bit."""
    size = 4 * hop_ml
    if size == 0:
        if data:
            raise ValueError("stack bytes with a hop length of zero")
        return []
    if size != hop_bytes(bitmap):
        raise ValueError(f"hop length {hop_ml} words does not match bitmap {bitmap:04x}")
    if len(data) % size:
        raise ValueError(f"stack of {len(data)} bytes is not a whole number of {size}-byte hops")
    hops = []
    for start in range(0, len(data), size):
        hop, at = {}, start
        for bit in bits_of(bitmap):
            hop[bit] = bytes(data[at:at + FIELD_BYTES[bit]])
            at += FIELD_BYTES[bit]
        hops.append(hop)
    return hops


# FRAME WALK
# Finds the IP and L4 headers of every level and the INT shim from the raw
# bytes alone. Length fields are never used to find a header, because the
# lengths are among the things under test.

class Level:
    def __init__(self, ip, version, l4, proto):
        self.ip = ip
        self.version = version
        self.l4 = l4
        self.proto = proto


class Walk:
    def __init__(self):
        self.levels = []
        self.shim = None     # offset of the INT shim, None without INT
        self.error = None


def dscp_at(data, ip, version):
    if version == 4:
        return data[ip + 1] >> 2
    return ((data[ip] & 0x0F) << 4 | data[ip + 1] >> 4) >> 2


def walk(data):
    data = bytes(data)
    result = Walk()
    at = 0
    try:
        while True:
            ethertype = int.from_bytes(data[at + 12:at + 14], "big")
            at += 14
            while ethertype in (0x8100, 0x88A8):
                ethertype = int.from_bytes(data[at + 2:at + 4], "big")
                at += 4
            if ethertype == 0x0800:
                version, ip = 4, at
                proto = data[ip + 9]
                at = ip + 4 * (data[ip] & 0x0F)
            elif ethertype == 0x86DD:
                version, ip = 6, at
                proto = data[ip + 6]
                at = ip + 40
                while proto in (0, 43, 60):
                    proto = data[at]
                    at += 8 * (data[at + 1] + 1)
            else:
                return result
            result.levels.append(Level(ip, version, at, proto))
            marked = dscp_at(data, ip, version) == INT_DSCP
            if proto == 17:
                dport = int.from_bytes(data[at + 2:at + 4], "big")
                if dport == VXLAN_PORT:
                    at += 8 + 8
                    continue
                if dport == GENEVE_PORT:
                    words = data[at + 8] & 0x3F
                    if int.from_bytes(data[at + 10:at + 12], "big") != 0x6558:
                        return result
                    at += 8 + 8 + 4 * words
                    continue
                if marked or dport == INT_PORT:
                    result.shim = at + 8
            elif proto == 6 and marked:
                result.shim = at + 4 * (data[at + 12] >> 4)
            if result.shim is not None and result.shim + SHIM_BYTES + MD_BYTES > len(data):
                result.error = "INT headers run past the frame end"
            return result
    except IndexError:
        result.error = "frame ends inside a header"
        return result


class IntView:
    """The INT part of a frame: shim, INT-MD header, stack bytes and the payload after them."""

    def __init__(self, data, shim_at):
        data = bytes(data)
        self.shim = INTShim(data[shim_at:shim_at + SHIM_BYTES])
        self.md = INTMD(data[shim_at + SHIM_BYTES:shim_at + SHIM_BYTES + MD_BYTES])
        end = shim_at + 4 * self.shim.length
        start = shim_at + SHIM_BYTES + MD_BYTES
        self.stack = data[start:end]
        self.payload = data[end:]
        self.short = end > len(data) or end < start
