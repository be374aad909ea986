#ifndef PPU_GRAPH_H
#define PPU_GRAPH_H

#include "ppu_loader.h"

namespace ppu {

// Header-valid bits of the fixed graph
enum HeaderBit {
  kHvEthernet = 0,
  kHvVlan = 1,      // two elements, bits 1 and 2
  kHvIpv4 = 3,
  kHvIpv6 = 4,
  kHvTcp = 5,
  kHvUdp = 6,
  kHvMpls = 7,      // three elements, bits 7 to 9
  kHvIpv6Ext = 10,
  kHvVxlan = 11,
  kHvGeneve = 12,
  kHvGre = 13,
  kHvInnerEth = 14,
  kHvInnerIpv4 = 15,
  kHvInnerIpv6 = 16,
  kHvInnerTcp = 17,
  kHvInnerUdp = 18,
  kHvInnerVlan = 19,
  kHvPtp = 20,      // outer or inner, one slot serves both
  kHvInt = 21,      // INT shim and INT-MD header, outer or inner
  kHvIntField = 22, // ten metadata fields, bits 22 to 31
};

// INT METADATA
// Fields the deparse program has slots for, in instruction bitmap order.
// Bitmap bit 0 is the most significant bit of the bitmap word.
constexpr int kIntFields = 10;
constexpr int kIntBitmapBit[kIntFields] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 15};
constexpr int kIntFieldBytes[kIntFields] = {4, 4, 4, 4, 8, 8, 8, 4, 4, 4};
constexpr int kIntLatencyField = 2;     // hop latency, bitmap bit 2
constexpr int kIntStampField = 5;       // egress timestamp, bitmap bit 5
constexpr int kIntDscp = 0x17;
constexpr uint32_t kIntUdpPort = 5000;
constexpr int kIntHeaderBytes = 16;     // shim and INT-MD header

// PHV byte of the first byte of each metadata field, of the shim and of
// the INT-MD header
int int_field_phv(int field);
int int_header_phv();

// Ethernet, 802.1Q and QinQ (two tags), IPv4 with options, IPv6, TCP with
// options and UDP, with a deparse program that emits every parsed header.
Graph fixed_graph();

// The fixed graph without VLAN tags, with MPLS (three labels), IPv6
// extension headers, VXLAN,
// GENEVE and GRE (no flags or the key flag) carrying inner Ethernet, one
// optional inner 802.1Q tag, IPv4, IPv6, TCP and UDP. IPv4 and TCP with
// options, outer or inner, end the parse at their start, which keeps the
// stages within 32 entries. Extension headers set the payload mark at their
// start and end the parse of the inner headers, so they and all after them are
// sent from the packet buffer. GENEVE with options sets the mark after its
// fixed header and ends the parse there, and GENEVE without options goes on
// to the inner Ethernet header.
Graph tunnel_graph();

// The tunnel graph with the payload mark at the inner Ethernet header of
// VXLAN and at the start of GRE. GRE and the inner headers are then for
// classification only and have no deparse slots.
Graph tunnel_mark_graph();

// The tunnel graph without GENEVE and GRE, which keeps the stages within 32
// entries, and with PTP over Ethernet (0x88F7) and over UDP ports 319 and
// 320, outer or inner. Bytes 0 to 15 of the PTP header are extracted and
// emitted by a slot of checksum kind 9, the last slot of the program.
Graph ptp_graph();

// INT-MD over TCP and UDP, found by the DSCP 0x17 of the IPv4 or IPv6
// header ahead of the L4 header, or by UDP destination port 5000. Ethernet,
// IPv4 without options, IPv6, TCP without options, UDP, VXLAN and GENEVE
// with up to 8 bytes of options carrying inner Ethernet, IPv4, IPv6, TCP and
// UDP. The shim and the INT-MD header are extracted and the payload mark is
// set after them. The deparse program ends with the INT header slot and a
// slot for each metadata field, hop latency of kind 10 and egress timestamp
// of kind 11.
Graph int_graph();

}  // namespace ppu

#endif
