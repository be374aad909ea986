#!/usr/bin/env python3
"""Write a packet set and scapy's dissection of it for the parser tests.

packets.txt has one packet a line, as a kind label and the bytes in hex.
dissect.txt has a block per packet: "packet N", one line per layer with
field=value pairs (values in hex, options as their raw bytes, "-" when
empty), and "end".
"""

import argparse
import random
import sys
from pathlib import Path

from scapy.all import IP, UDP, TCP, Dot1Q, Ether, IPv6, IPOption_NOP, IPOption_RR, Raw, conf

conf.verb = 0

MIN_FRAME = 60
MAX_FRAME = 9216
LAYERS = ("Ether", "Dot1Q", "IP", "IPv6", "TCP", "UDP")

# Destination ports stay clear of the ones scapy binds to a further layer,
# so the dissection ends at the L4 header.
PORT_LOW = 20000
PORT_HIGH = 60000


# FIELD VALUES

def mac(rng):
    return ":".join(f"{rng.randrange(256):02x}" for _ in range(6))


def ipv4_addr(rng):
    return ".".join(str(rng.randrange(1, 255)) for _ in range(4))


def ipv6_addr(rng):
    return ":".join(f"{rng.randrange(65536):x}" for _ in range(8))


def tcp_options(rng):
    choice = rng.randrange(4)
    if choice == 0:
        return []
    if choice == 1:
        return [("MSS", rng.randrange(536, 9000))]
    if choice == 2:
        return [("MSS", 1460), ("NOP", None), ("WScale", rng.randrange(15)), ("SAckOK", b""),
                ("Timestamp", (rng.randrange(1 << 32), rng.randrange(1 << 32)))]
    # 40 bytes, the most TCP allows
    return [("Timestamp", (rng.randrange(1 << 32), 0))] + [("NOP", None)] * 30


def ip_options(rng):
    if rng.random() < 0.6:
        return []
    routers = [ipv4_addr(rng) for _ in range(rng.randrange(1, 10))]
    return [IPOption_NOP(), IPOption_RR(routers=routers)]


# PACKETS

def l4(rng, kind):
    if kind == "tcp":
        flags = rng.choice(["S", "SA", "A", "PA", "FA", "R"])
        return TCP(sport=rng.randrange(PORT_LOW, PORT_HIGH), dport=rng.randrange(PORT_LOW, PORT_HIGH),
                   seq=rng.randrange(1 << 32), ack=rng.randrange(1 << 32), flags=flags,
                   window=rng.randrange(65536), urgptr=rng.randrange(65536) if rng.random() < 0.1 else 0,
                   options=tcp_options(rng))
    return UDP(sport=rng.randrange(PORT_LOW, PORT_HIGH), dport=rng.randrange(PORT_LOW, PORT_HIGH))


def build(rng, index):
    tags = rng.choice([0, 0, 0, 1, 1, 2])
    net = rng.choice(["ipv4", "ipv4", "ipv6", "ipv6", "other"])
    transport = rng.choice(["tcp", "tcp", "udp", "none"]) if net != "other" else "none"

    tag_types = {0: [], 1: [0x8100], 2: [0x88A8, 0x8100]}[tags]
    pkt = Ether(dst=mac(rng), src=mac(rng))
    layers = [pkt]
    for _ in tag_types:
        layers.append(Dot1Q(prio=rng.randrange(8), dei=rng.randrange(2), vlan=rng.randrange(4096)))
    if net == "ipv4":
        proto = {"tcp": 6, "udp": 17, "none": rng.choice([1, 47, 132])}[transport]
        layers.append(IP(src=ipv4_addr(rng), dst=ipv4_addr(rng), tos=rng.randrange(256),
                         id=rng.randrange(65536), ttl=rng.randrange(1, 256), proto=proto,
                         flags=rng.choice([0, 2]), options=ip_options(rng)))
    elif net == "ipv6":
        nh = {"tcp": 6, "udp": 17, "none": 59}[transport]
        layers.append(IPv6(src=ipv6_addr(rng), dst=ipv6_addr(rng), tc=rng.randrange(256),
                           fl=rng.randrange(1 << 20), hlim=rng.randrange(256), nh=nh))
    if transport != "none":
        layers.append(l4(rng, transport))

    # ethertypes of the tag stack, outer first
    types = tag_types + [{"ipv4": 0x0800, "ipv6": 0x86DD, "other": 0x88B5}[net]]
    layers[0].type = types[0]
    for tag, ethertype in zip(layers[1:1 + len(tag_types)], types[1:]):
        tag.type = ethertype

    for layer in layers[1:]:
        pkt = pkt / layer
    header = len(bytes(pkt))

    # sizes from minimum frames to jumbo frames
    draw = rng.random()
    if draw < 0.4:
        size = rng.randrange(MIN_FRAME, 129)
    elif draw < 0.85:
        size = rng.randrange(129, 1519)
    else:
        size = rng.randrange(1519, MAX_FRAME + 1)
    size = max(size, header, MIN_FRAME)
    pkt = pkt / Raw(bytes(rng.randrange(256) for _ in range(size - header)))
    data = bytearray(bytes(pkt))

    kind = "_".join(["eth"] + ["vlan"] * tags + ([net] if net != "other" else ["raw"])
                    + ([transport] if transport != "none" else []))

    # a few checksum corner cases
    if net == "ipv4" and rng.random() < 0.05:
        data[14 + 4 * tags + 10] ^= 0x5A
        kind += "_badsum"
    elif transport == "udp" and rng.random() < 0.1:
        l4_at = 14 + 4 * tags + (len(pkt[IP]) - len(pkt[IP].payload) if net == "ipv4" else 40)
        data[l4_at + 6:l4_at + 8] = b"\x00\x00"
        kind += "_nosum"
    return kind, bytes(data)


# DISSECTION

def field_text(layer, field):
    value = layer.getfieldval(field.name)
    if field.name == "options":
        start = {"IP": 20, "TCP": 20}[layer.__class__.__name__]
        header = bytes(layer)[:len(layer) - len(layer.payload)]
        return header[start:].hex() or "-"
    machine = field.i2m(layer, value)
    if isinstance(machine, (bytes, bytearray)):
        return bytes(machine).hex() or "-"
    try:
        return f"{int(machine):x}"
    except (TypeError, ValueError):
        return None


def dissect(data):
    lines = []
    layer = Ether(data)
    while layer and not isinstance(layer, (Raw,)):
        # an 802.1ad tag has the 802.1Q fields and is compared as one
        name = "Dot1Q" if isinstance(layer, Dot1Q) else layer.__class__.__name__
        if name in LAYERS:
            pairs = []
            for field in layer.fields_desc:
                text = field_text(layer, field)
                if text is not None:
                    pairs.append(f"{field.name}={text}")
            lines.append(" ".join([name] + pairs))
        else:
            lines.append(name)
        layer = layer.payload
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "packets.txt", "w") as packets, open(out / "dissect.txt", "w") as dissection:
        for index in range(args.count):
            kind, data = build(rng, index)
            packets.write(f"{kind} {data.hex()}\n")
            dissection.write(f"packet {index}\n")
            for line in dissect(data):
                dissection.write(line + "\n")
            dissection.write("end\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
