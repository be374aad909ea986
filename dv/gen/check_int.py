#!/usr/bin/env python3
"""Check the INT stacks and lengths of egress frames against the testbench's expected rows."""

import argparse
import random
import sys
import tempfile
from pathlib import Path

from scapy.all import Ether, conf, rdpcap, wrpcap

from int_layers import (ALL_BITMAP, BIT_EGRESS_TIME, BIT_HOP_LATENCY, INT_DSCP, INT_PORT, MD_BYTES, SHIM_BYTES,
                        IntView, bitmap_of, build_hop, hop_words, parse_stack, random_hop, walk)

conf.verb = 0

COLUMNS = ["frame", "input", "role", "bitmap", "hop_ml", "rhc_out", "e_bit", "hop_hex"]
ROLES = ("transit", "source", "rhc0", "plain")


# CHECKSUMS

def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def pseudo_header(data, level, proto):
    length = len(data) - level.l4
    if level.version == 4:
        addresses = data[level.ip + 12:level.ip + 20]
    else:
        addresses = data[level.ip + 8:level.ip + 40]
    return addresses + bytes([0, proto]) + length.to_bytes(2, "big")


def checksum_states(data):
    """State of the IPv4 header checksum and of the L4 checksum of each level: good, bad or zero."""
    data = bytes(data)
    states = []
    for level in walk(data).levels:
        ip_state = None
        if level.version == 4:
            header = data[level.ip:level.l4]
            ip_state = "good" if ones_sum(header) == 0xFFFF else "bad"
        l4_state = None
        if level.proto in (6, 17) and level.l4 + 8 <= len(data):
            word = 16 if level.proto == 6 else 6
            if level.proto == 17 and data[level.l4 + word:level.l4 + word + 2] == b"\0\0":
                l4_state = "zero"
            else:
                total = ones_sum(pseudo_header(data, level, level.proto) + data[level.l4:])
                l4_state = "good" if total == 0xFFFF else "bad"
        states.append((ip_state, l4_state, level.proto))
    return states


# ROW CHECKS

class Row:
    def __init__(self, fields):
        self.frame = int(fields[0])
        self.input = int(fields[1])
        self.role = fields[2]
        if self.role not in ROLES:
            raise ValueError(f"unknown role {self.role}")
        self.bitmap = int(fields[3], 16)
        self.hop_ml = int(fields[4])
        self.rhc_out = int(fields[5])
        self.e_bit = int(fields[6])
        if self.e_bit not in (0, 1):
            raise ValueError(f"e_bit {fields[6]}")
        if fields[7] == "-":
            self.hop = None
        else:
            self.hop = bytes.fromhex(fields[7])
        if self.frame < 0 or self.input < 0:
            raise ValueError("negative index")
        if self.role in ("transit", "source"):
            if self.hop is None:
                raise ValueError(f"{self.role} row without hop_hex")
            if len(self.hop) != 4 * self.hop_ml:
                raise ValueError(f"hop_hex of {len(self.hop)} bytes for hop_ml {self.hop_ml}")
        elif self.hop is not None:
            raise ValueError(f"{self.role} row with hop_hex")
        if self.role == "rhc0" and self.e_bit != 1:
            raise ValueError("rhc0 row with e_bit 0")


def check_lengths(frame, levels, note):
    for number, level in enumerate(levels):
        if level.version == 4:
            seen = int.from_bytes(frame[level.ip + 2:level.ip + 4], "big")
            note(f"ipv4 total length, level {number}", len(frame) - level.ip, seen)
        else:
            seen = int.from_bytes(frame[level.ip + 4:level.ip + 6], "big")
            note(f"ipv6 payload length, level {number}", len(frame) - level.ip - 40, seen)
        if level.proto == 17:
            seen = int.from_bytes(frame[level.l4 + 4:level.l4 + 6], "big")
            note(f"udp length, level {number}", len(frame) - level.l4, seen)


def check_checksums(frame, original, note):
    # A checksum that was good on input must leave good, and a zero UDP
    # checksum must stay zero. Bad input checksums are not followed.
    seen_states = checksum_states(frame)
    want_states = checksum_states(original)
    if len(seen_states) != len(want_states):
        note("header levels", len(want_states), len(seen_states))
        return
    for number, (want, seen) in enumerate(zip(want_states, seen_states)):
        if want[0] == "good":
            note(f"ipv4 checksum, level {number}", "good", seen[0])
        if want[1] in ("good", "zero"):
            name = "tcp" if want[2] == 6 else "udp"
            note(f"{name} checksum, level {number}", want[1], seen[1])


def compare_bytes(field, want, seen, note):
    if want == seen:
        return
    differ = next((at for at, (a, b) in enumerate(zip(want, seen)) if a != b), min(len(want), len(seen)))
    note(field, f"{len(want)} bytes", f"{len(seen)} bytes, first difference at byte {differ}")


def compare_stack(row, seen, want, note, skip=0):
    """Compares earlier hops hop by hop, so a failure names the hop."""
    try:
        seen_hops = parse_stack(seen, row.bitmap, row.hop_ml)
        want_hops = parse_stack(want, row.bitmap, row.hop_ml)
    except ValueError:
        note("earlier hops", want.hex() or "-", seen.hex() or "-")
        return
    note("earlier hop count", len(want_hops), len(seen_hops))
    for number, (seen_hop, want_hop) in enumerate(zip(seen_hops, want_hops)):
        note(f"hop {number + skip}", build_hop(want_hop, row.bitmap).hex(), build_hop(seen_hop, row.bitmap).hex())


def check_row(row, frame, original, note):
    egress_walk = walk(frame)
    input_walk = walk(original)
    if egress_walk.error:
        note("frame", "whole headers", egress_walk.error)
        return
    check_lengths(frame, egress_walk.levels, note)
    check_checksums(frame, original, note)

    if row.role == "plain":
        if input_walk.shim is None:
            note("int headers", "none", "none" if egress_walk.shim is None else f"shim at byte {egress_walk.shim}")
            return
        if egress_walk.shim is None:
            note("int headers", "kept", "none")
            return
        before, after = IntView(original, input_walk.shim), IntView(frame, egress_walk.shim)
        note("shim length", before.shim.length, after.shim.length)
        note("metadata stack", before.stack.hex() or "-", after.stack.hex() or "-")
        return

    if egress_walk.shim is None:
        note("int headers", "present", "none")
        return
    after = IntView(frame, egress_walk.shim)
    if after.short:
        note("shim length", "within the frame", after.shim.length)
        return
    note("shim type", 1, after.shim.type)
    note("md version", 2, after.md.ver)
    note("bitmap", f"{row.bitmap:04x}", f"{after.md.bitmap:04x}")
    note("hop_ml", row.hop_ml, after.md.hop_ml)
    note("rhc", row.rhc_out, after.md.rhc)
    note("e bit", row.e_bit, after.md.e)

    if row.role == "source":
        if input_walk.shim is not None:
            note("input int headers", "none", f"shim at byte {input_walk.shim}")
            return
        carrier = input_walk.levels[-1]
        if carrier.proto == 17:
            header = 8
        else:
            header = 4 * (original[carrier.l4 + 12] >> 4)
        note("shim length", SHIM_BYTES // 4 + MD_BYTES // 4 + row.hop_ml, after.shim.length)
        note("new hop", row.hop.hex(), after.stack[:4 * row.hop_ml].hex() or "-")
        note("earlier hops", "-", after.stack[4 * row.hop_ml:].hex() or "-")
        compare_bytes("payload", original[carrier.l4 + header:], after.payload, note)
        if after.shim.npt == 1:
            note("shim info (original port)", int.from_bytes(original[carrier.l4 + 2:carrier.l4 + 4], "big"),
                 after.shim.info)
        elif after.shim.npt == 0:
            version = carrier.version
            tos = original[carrier.ip + 1] if version == 4 else \
                ((original[carrier.ip] & 0x0F) << 4 | original[carrier.ip + 1] >> 4)
            note("shim info (original dscp)", tos >> 2, after.shim.info >> 10)
        else:
            note("shim npt", "0 or 1", after.shim.npt)
        return

    if input_walk.shim is None:
        note("input int headers", "present", "none")
        return
    before = IntView(original, input_walk.shim)
    note("shim npt", before.shim.npt, after.shim.npt)
    note("shim info", before.shim.info, after.shim.info)
    for name in ("ds_id", "ds_instr", "ds_flags"):
        note(name, before.md.getfieldval(name), after.md.getfieldval(name))
    compare_bytes("payload", before.payload, after.payload, note)

    if row.role == "transit":
        note("shim length", before.shim.length + row.hop_ml, after.shim.length)
        note("new hop", row.hop.hex(), after.stack[:4 * row.hop_ml].hex() or "-")
        compare_stack(row, after.stack[4 * row.hop_ml:], before.stack, note, skip=1)
    else:
        note("shim length", before.shim.length, after.shim.length)
        compare_stack(row, after.stack, before.stack, note)


def check(frames, expect_lines, inputs, out):
    passed = failed = 0
    if not expect_lines or expect_lines[0].rstrip("\r\n").split("\t") != COLUMNS:
        out.write(f"line 1: header line is not {' '.join(COLUMNS)}\n")
        return 0, 1
    for number, line in enumerate(expect_lines[1:], start=2):
        text = line.rstrip("\r\n")
        if not text.strip():
            continue
        fields = text.split("\t")
        try:
            if len(fields) != len(COLUMNS):
                raise ValueError(f"{len(fields)} columns")
            row = Row(fields)
            if row.frame >= len(frames):
                raise ValueError(f"frame {row.frame} past the {len(frames)} egress frames")
            if row.input >= len(inputs):
                raise ValueError(f"input {row.input} past the {len(inputs)} input packets")
        except ValueError as error:
            out.write(f"line {number}: unparsable row ({error}): {text}\n")
            failed += 1
            continue

        problems = []

        def note(field, expected, seen):
            if expected != seen:
                problems.append((field, expected, seen))

        try:
            check_row(row, frames[row.frame], inputs[row.input][1], note)
        except (IndexError, ValueError) as error:
            problems.append(("dissection", "a whole frame", str(error)))
        for field, expected, seen in problems:
            out.write(f"frame {row.frame}: {field}: expected {expected}, seen {seen}\n")
        if problems:
            failed += 1
        else:
            passed += 1
    if passed + failed == 0:
        out.write("no rows to check\n")
        failed = 1
    return passed, failed


def read_inputs(paths):
    inputs = []
    for path in paths:
        for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
            if not line.strip():
                continue
            words = line.split()
            if len(words) != 2:
                raise ValueError(f"{path} line {number}: expected a kind and the bytes in hex")
            inputs.append((words[0], bytes.fromhex(words[1])))
    return inputs


def run(egress, expect, input_paths, out):
    frames = [bytes(packet) for packet in rdpcap(str(egress))]
    lines = Path(expect).read_text().splitlines(keepends=True)
    passed, failed = check(frames, lines, read_inputs(input_paths), out)
    out.write(f"{passed} passed, {failed} failed\n")
    return passed, failed


# SELF-TEST
# Builds egress frames from generator packets with an editor of its own,
# then checks that the right frames pass and damaged ones fail.

def fix_frame(data, states):
    """Sets every IP and UDP length from the frame size and rewrites the checksums that were good."""
    data = bytearray(data)
    levels = walk(bytes(data)).levels
    for level in levels:
        if level.version == 4:
            data[level.ip + 2:level.ip + 4] = (len(data) - level.ip).to_bytes(2, "big")
        else:
            data[level.ip + 4:level.ip + 6] = (len(data) - level.ip - 40).to_bytes(2, "big")
        if level.proto == 17:
            data[level.l4 + 4:level.l4 + 6] = (len(data) - level.l4).to_bytes(2, "big")

    # inner levels first, because an outer UDP checksum covers them
    for level, (ip_state, l4_state, proto) in reversed(list(zip(levels, states))):
        if l4_state == "good":
            word = level.l4 + (16 if proto == 6 else 6)
            data[word:word + 2] = b"\0\0"
            value = ~ones_sum(pseudo_header(bytes(data), level, proto) + bytes(data[level.l4:])) & 0xFFFF
            if proto == 17 and value == 0:
                value = 0xFFFF
            data[word:word + 2] = value.to_bytes(2, "big")
        if ip_state == "good":
            data[level.ip + 10:level.ip + 12] = b"\0\0"
            value = ~ones_sum(bytes(data[level.ip:level.l4])) & 0xFFFF
            data[level.ip + 10:level.ip + 12] = value.to_bytes(2, "big")
    return bytes(data)


def edit_transit(data, hop, rhc_step=1, length_step=None):
    states = checksum_states(data)
    shim = walk(data).shim
    out = bytearray(data)
    words = len(hop) // 4
    out[shim + 1] += words if length_step is None else length_step
    out[shim + 7] -= rhc_step
    start = shim + SHIM_BYTES + MD_BYTES
    out[start:start] = hop
    return fix_frame(bytes(out), states)


def edit_rhc0(data):
    states = checksum_states(data)
    shim = walk(data).shim
    out = bytearray(data)
    out[shim + 4] |= 0x04
    return fix_frame(bytes(out), states)


def edit_source(data, bitmap, hop, rhc):
    states = checksum_states(data)
    carrier = walk(data).levels[-1]
    out = bytearray(data)
    header = 8 if carrier.proto == 17 else 4 * (data[carrier.l4 + 12] >> 4)
    port = int.from_bytes(data[carrier.l4 + 2:carrier.l4 + 4], "big")
    if carrier.proto == 17:
        shim = bytes([0x14, 4 + len(hop) // 4]) + port.to_bytes(2, "big")
        out[carrier.l4 + 2:carrier.l4 + 4] = INT_PORT.to_bytes(2, "big")
    else:
        tos_at = carrier.ip + 1
        if carrier.version == 4:
            dscp = data[tos_at] >> 2
            out[tos_at] = INT_DSCP << 2 | data[tos_at] & 3
        else:
            dscp = ((data[carrier.ip] & 0x0F) << 4 | data[tos_at] >> 4) >> 2
            out[carrier.ip] = data[carrier.ip] & 0xF0 | INT_DSCP >> 2
            out[tos_at] = (INT_DSCP & 3) << 6 | data[tos_at] & 0x3F
        shim = bytes([0x10, 4 + len(hop) // 4]) + (dscp << 10).to_bytes(2, "big")
    md = bytes([0x20, 0x00, len(hop) // 4, rhc]) + bitmap.to_bytes(2, "big") + bytes(6)
    at = carrier.l4 + header
    out[at:at] = shim + md + hop
    return fix_frame(bytes(out), states)


class Capture:
    def __init__(self):
        self.lines = []

    def write(self, text):
        self.lines.append(text)


def selftest():
    from gen_packets import int_packet

    rng = random.Random(7)
    lat_ts = bitmap_of([BIT_HOP_LATENCY, BIT_EGRESS_TIME])
    packets = [
        int_packet(rng, "udp", 4, None, None, "port", ALL_BITMAP, 2, 3, 200)[0],
        int_packet(rng, "udp", 6, "vxlan", 6, "port", lat_ts, 2, 4, 300, inner_zero=True)[0],
        int_packet(rng, "tcp", 6, None, None, "dscp", bitmap_of([0]), 1, 0, 120)[0],
        int_packet(rng, "udp", 4, None, None, None, size=150)[0],
        int_packet(rng, "tcp", 6, "geneve", 4, None, size=180)[0],
        int_packet(rng, "tcp", 4, None, None, None, size=90)[0],
    ]
    inputs = [(f"selftest_{number}", data) for number, data in enumerate(packets)]
    hops = [build_hop(random_hop(rng, bitmap), bitmap) for bitmap in (ALL_BITMAP, lat_ts, ALL_BITMAP, lat_ts)]

    good = [edit_transit(packets[0], hops[0]), edit_transit(packets[1], hops[1]), edit_rhc0(packets[2]),
            edit_source(packets[3], ALL_BITMAP, hops[2], 5), edit_source(packets[4], lat_ts, hops[3], 2),
            packets[5]]
    rows = [
        [0, 0, "transit", f"{ALL_BITMAP:04x}", hop_words(ALL_BITMAP), 2, 0, hops[0].hex()],
        [1, 1, "transit", f"{lat_ts:04x}", hop_words(lat_ts), 3, 0, hops[1].hex()],
        [2, 2, "rhc0", "8000", 1, 0, 1, "-"],
        [3, 3, "source", f"{ALL_BITMAP:04x}", hop_words(ALL_BITMAP), 5, 0, hops[2].hex()],
        [4, 4, "source", f"{lat_ts:04x}", hop_words(lat_ts), 2, 0, hops[3].hex()],
        [5, 5, "plain", "0", 0, 0, 0, "-"],
    ]

    def lines_of(rows):
        return ["\t".join(COLUMNS) + "\n"] + ["\t".join(str(value) for value in row) + "\n" for row in rows]

    # damaged frames, each with the field its failure must name
    wrong_hop = bytearray(hops[1])
    wrong_hop[0] ^= 0x01
    wrong_length = bytearray(good[0])
    udp = walk(good[0]).levels[0].l4
    wrong_length[udp + 4:udp + 6] = (int.from_bytes(wrong_length[udp + 4:udp + 6], "big") + 4).to_bytes(2, "big")
    changed = bytearray(good[0])
    shim = walk(good[0]).shim
    changed[shim + SHIM_BYTES + MD_BYTES + 3 * len(hops[0]) - 1] ^= 0x80
    stale = bytearray(good[1])
    stale[14 + 40 + 6] ^= 0x10
    damaged = [
        ("wrong hop", 1, edit_transit(packets[1], bytes(wrong_hop)), "new hop"),
        ("wrong UDP length", 0, bytes(wrong_length), "udp length, level 0"),
        ("wrong rhc", 0, edit_transit(packets[0], hops[0], rhc_step=0), "rhc"),
        ("wrong shim length", 1, edit_transit(packets[1], hops[1], length_step=0), "shim length"),
        ("earlier hop changed", 0, fix_frame(bytes(changed), checksum_states(good[0])), "hop 2"),
        ("e bit clear", 2, packets[2], "e bit"),
        ("INT added to plain", 5, edit_source(packets[5], ALL_BITMAP, hops[2], 1), "int headers"),
        ("source hop missing", 3, packets[3], "int headers"),
        ("outer checksum stale", 1, bytes(stale), "udp checksum, level 0"),
    ]

    results = []

    def expect(name, frames, lines, want_pass, field=None):
        text = Capture()
        passed, failed = check(frames, lines, inputs, text)
        ok = (failed == 0 and passed > 0) if want_pass else failed > 0
        if field and ok:
            ok = any(f": {field}:" in line for line in text.lines)
        results.append(ok)
        print(f"selftest {name}: {'as expected' if ok else 'NOT as expected'}")
        if not ok:
            sys.stdout.write("".join(text.lines))

    expect("correct frames", good, lines_of(rows), True)
    for name, index, frame, field in damaged:
        frames = list(good)
        frames[index] = frame
        expect(name, frames, lines_of([rows[index]]), False, field)
    expect("unparsable row", good, lines_of(rows) + ["0\t0\ttransit\tzz\t1\t0\t0\t-\n"], False)
    expect("short row", good, lines_of(rows) + ["3\t3\tsource\n"], False)
    expect("missing header line", good, lines_of(rows)[1:], False)
    expect("no rows", good, lines_of([]), False)

    # the same through the files and the command line path
    with tempfile.TemporaryDirectory() as folder:
        folder = Path(folder)
        wrpcap(str(folder / "egress.pcap"), [Ether(frame) for frame in good])
        (folder / "int_expect.tsv").write_text("".join(lines_of(rows)))
        half = len(inputs) // 2
        for name, part in (("a.txt", inputs[:half]), ("b.txt", inputs[half:])):
            (folder / name).write_text("".join(f"{kind} {data.hex()}\n" for kind, data in part))
        text = Capture()
        passed, failed = run(folder / "egress.pcap", folder / "int_expect.tsv",
                             [folder / "a.txt", folder / "b.txt"], text)
        ok = failed == 0 and passed == len(rows)
        results.append(ok)
        print(f"selftest files: {'as expected' if ok else 'NOT as expected'}")
        if not ok:
            sys.stdout.write("".join(text.lines))

    bad = results.count(False)
    print(f"selftest: {len(results) - bad} as expected, {bad} not")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--egress", help="egress frames (pcap)")
    parser.add_argument("--expect", help="expected rows written by the testbench (tab separated)")
    parser.add_argument("--inputs", action="append", default=[],
                        help="packet file of the generator, repeated to concatenate in order")
    parser.add_argument("--selftest", action="store_true", help="check this script on frames of its own")
    args = parser.parse_args()

    if args.selftest:
        return selftest()
    if not args.egress or not args.expect or not args.inputs:
        parser.error("--egress, --expect and --inputs are required")
    try:
        _, failed = run(args.egress, args.expect, args.inputs, sys.stdout)
    except (OSError, ValueError) as error:
        print(f"cannot check: {error}")
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
