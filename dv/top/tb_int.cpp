#include <algorithm>
#include <cstdio>
#include <cstring>

#include "ppu_graph.h"
#include "tb_glue.h"

namespace tb {

namespace {

// CHECKSUMS OF BUILT FRAMES
uint64_t byte_words(const std::vector<uint8_t> &b, size_t first, size_t last) {
  uint64_t total = 0;
  for (size_t p = first; p < last; p += 2) total += (static_cast<uint32_t>(b[p]) << 8) | (p + 1 < last ? b[p + 1] : 0);
  return total;
}

uint16_t ones(uint64_t total) {
  while (total >> 16) total = (total & 0xFFFF) + (total >> 16);
  return static_cast<uint16_t>(total);
}

void put16(std::vector<uint8_t> &b, size_t at, uint32_t value) {
  b[at] = static_cast<uint8_t>(value >> 8);
  b[at + 1] = static_cast<uint8_t>(value);
}

void put_value(std::vector<uint8_t> &b, size_t at, int count, uint64_t value) {
  for (int i = 0; i < count; i++) b[at + i] = static_cast<uint8_t>(value >> (8 * (count - 1 - i)));
}

struct IpHeader {
  size_t at = 0;
  bool v6 = false;
};

void ipv4_checksum(std::vector<uint8_t> &b, size_t ip) {
  put16(b, ip + 10, 0);
  put16(b, ip + 10, static_cast<uint16_t>(~ones(byte_words(b, ip, ip + 20))));
}

// The L4 checksum over the rest of the frame, or zero for a UDP header that
// asks for none
void l4_checksum(std::vector<uint8_t> &b, const IpHeader &ip, size_t l4, bool udp, bool zero) {
  size_t at = l4 + (udp ? 6 : 16);
  put16(b, at, 0);
  if (zero) return;
  uint64_t total = byte_words(b, l4, b.size());
  total += ip.v6 ? byte_words(b, ip.at + 8, ip.at + 40) : byte_words(b, ip.at + 12, ip.at + 20);
  total += (udp ? 17 : 6) + (b.size() - l4);
  uint16_t c = static_cast<uint16_t>(~ones(total));
  if (udp && c == 0) c = 0xFFFF;
  put16(b, at, c);
}

// PACKET BUILDER
struct Level {
  IpHeader ip;
  size_t l4 = 0;
  bool udp = false;
  bool zero = false;
};

size_t add_ip(std::vector<uint8_t> &b, bool v6, int dscp, uint32_t serial, Rng &rng) {
  size_t at = b.size();
  if (v6) {
    b.resize(at + 40, 0);
    uint32_t tc = static_cast<uint32_t>(dscp) << 2 | rng.below(4);
    b[at] = static_cast<uint8_t>(0x60 | tc >> 4);
    b[at + 1] = static_cast<uint8_t>((tc & 15) << 4 | rng.below(16));
    put16(b, at + 2, rng.below(65536));
    b[at + 7] = 64;
    for (int i = 8; i < 40; i++) b[at + i] = static_cast<uint8_t>(rng.next());
  } else {
    b.resize(at + 20, 0);
    b[at] = 0x45;
    b[at + 1] = static_cast<uint8_t>(dscp << 2 | rng.below(4));
    put16(b, at + 4, serial & 0xFFFF);
    put16(b, at + 6, 0x4000);
    b[at + 8] = 64;
    for (int i = 12; i < 20; i++) b[at + i] = static_cast<uint8_t>(rng.next());
  }
  return at;
}

// tshark takes either UDP port for a tunnel, so no source port may be a
// VXLAN, GENEVE or INT port.
uint32_t source_port(Rng &rng) {
  for (;;) {
    uint32_t port = 1024 + rng.below(30000);
    if (port != ppu::kIntUdpPort && port != 4789 && port != 6081) return port;
  }
}

size_t add_l4(std::vector<uint8_t> &b, bool tcp, uint32_t port, Rng &rng) {
  size_t at = b.size();
  b.resize(at + (tcp ? 20 : 8), 0);
  put16(b, at, source_port(rng));
  put16(b, at + 2, port);
  if (tcp) {
    put_value(b, at + 4, 4, rng.next());
    put_value(b, at + 8, 4, rng.next());
    b[at + 12] = 0x50;
    b[at + 13] = 0x18;
    put16(b, at + 14, 1 + rng.below(65535));
  }
  return at;
}

uint32_t plain_port(Rng &rng) {
  for (;;) {
    uint32_t port = 20000 + rng.below(40000);
    if (port != ppu::kIntUdpPort && port != 4789 && port != 6081) return port;
  }
}

}  // namespace

int int_hop_ml(uint32_t bitmap) {
  int bytes = 0;
  for (int f = 0; f < ppu::kIntFields; f++)
    if (bitmap & (0x8000u >> ppu::kIntBitmapBit[f])) bytes += ppu::kIntFieldBytes[f];
  return bytes / 4;
}

Packet build_int(const IntShape &shape, uint32_t serial, Rng &rng) {
  Packet packet;
  std::vector<uint8_t> &b = packet.bytes;
  const uint8_t dst[6] = {0x02, 0x00, 0x5e, 0x40, 0x00, 0x01};
  b.assign(dst, dst + 6);
  const uint8_t src[6] = {0x02, 0x00, 0x5e, 0x50, static_cast<uint8_t>(serial >> 8), static_cast<uint8_t>(serial)};
  b.insert(b.end(), src, src + 6);
  b.push_back(shape.ipv6 ? 0x86 : 0x08);
  b.push_back(shape.ipv6 ? 0xDD : 0x00);

  // The INT level is the inner one in a tunnel
  bool tunnel = shape.tunnel != kIntTunnelNone;
  bool int_tcp = tunnel ? shape.inner_tcp : shape.tcp;
  bool by_port = shape.by_port && !int_tcp;
  int int_dscp = shape.with_int && !by_port ? ppu::kIntDscp : static_cast<int>(rng.below(0x17));
  uint32_t int_port = shape.with_int && by_port ? ppu::kIntUdpPort : plain_port(rng);

  std::vector<Level> levels;
  Level outer;
  outer.ip.v6 = shape.ipv6;
  outer.ip.at = add_ip(b, shape.ipv6, tunnel ? 0 : int_dscp, serial, rng);
  b[outer.ip.at + (shape.ipv6 ? 6 : 9)] = (tunnel || !shape.tcp) ? 17 : 6;
  outer.udp = tunnel || !shape.tcp;
  uint32_t outer_port = shape.tunnel == kIntTunnelVxlan ? 4789 : shape.tunnel == kIntTunnelGeneve ? 6081 : int_port;
  outer.l4 = add_l4(b, !outer.udp, outer_port, rng);
  outer.zero = shape.outer_udp_zero && outer.udp;
  levels.push_back(outer);

  if (tunnel) {
    size_t at = b.size();
    if (shape.tunnel == kIntTunnelVxlan) {
      b.resize(at + 8, 0);
      b[at] = 0x08;
      put_value(b, at + 4, 3, serial);
    } else {
      int words = shape.geneve_words;
      b.resize(at + 8 + 4 * words, 0);
      b[at] = static_cast<uint8_t>(words);
      put16(b, at + 2, 0x6558);
      put_value(b, at + 4, 3, serial);
      if (words > 0) {
        put16(b, at + 8, 0x0102);
        b[at + 10] = 0x80;
        b[at + 11] = static_cast<uint8_t>(words - 1);
        for (int i = 12; i < 8 + 4 * words; i++) b[at + i] = static_cast<uint8_t>(rng.next());
      }
    }
    const uint8_t inner_mac[12] = {0x02, 0x00, 0x5e, 0x60, 0, 1, 0x02, 0x00, 0x5e, 0x70, 0, 2};
    b.insert(b.end(), inner_mac, inner_mac + 12);
    b.push_back(shape.inner_ipv6 ? 0x86 : 0x08);
    b.push_back(shape.inner_ipv6 ? 0xDD : 0x00);
    Level inner;
    inner.ip.v6 = shape.inner_ipv6;
    inner.ip.at = add_ip(b, shape.inner_ipv6, int_dscp, serial, rng);
    b[inner.ip.at + (shape.inner_ipv6 ? 6 : 9)] = shape.inner_tcp ? 6 : 17;
    inner.udp = !shape.inner_tcp;
    inner.l4 = add_l4(b, shape.inner_tcp, int_port, rng);
    inner.zero = shape.inner_udp_zero && inner.udp;
    levels.push_back(inner);
  }

  // shim, INT-MD header and the stack of earlier hops
  if (shape.with_int) {
    int hop_ml = int_hop_ml(shape.bitmap);
    int stack = 4 * hop_ml * shape.hops;
    size_t at = b.size();
    b.resize(at + ppu::kIntHeaderBytes + stack, 0);
    b[at] = static_cast<uint8_t>(1 << 4 | (by_port ? 1 : 0) << 2);
    b[at + 1] = static_cast<uint8_t>((ppu::kIntHeaderBytes + stack) / 4);
    put16(b, at + 2, by_port ? plain_port(rng) : rng.below(0x17) << 10);
    b[at + 4] = static_cast<uint8_t>(2 << 4 | (shape.e_bit ? 0x04 : 0));
    b[at + 6] = static_cast<uint8_t>(hop_ml & 0x1F);
    b[at + 7] = static_cast<uint8_t>(shape.rhc);
    put16(b, at + 8, shape.bitmap);
    put16(b, at + 10, rng.below(65536));
    put16(b, at + 12, rng.below(65536));
    put16(b, at + 14, rng.below(65536));
    for (int i = 0; i < stack; i++) b[at + ppu::kIntHeaderBytes + i] = static_cast<uint8_t>(rng.next());
  }
  // The payload fills a short frame, so every length covers the whole frame
  for (int i = 0; i < shape.payload || b.size() < 60; i++) b.push_back(static_cast<uint8_t>(serial * 11 + i));

  // lengths and checksums, inside out
  for (size_t k = levels.size(); k-- > 0;) {
    const Level &l = levels[k];
    if (l.udp) put16(b, l.l4 + 4, static_cast<uint32_t>(b.size() - l.l4));
    if (l.ip.v6) put16(b, l.ip.at + 4, static_cast<uint32_t>(b.size() - l.ip.at - 40));
    else put16(b, l.ip.at + 2, static_cast<uint32_t>(b.size() - l.ip.at));
    l4_checksum(b, l.ip, l.l4, l.udp, l.zero);
    if (!l.ip.v6) ipv4_checksum(b, l.ip.at);
  }

  char name[96];
  snprintf(name, sizeof name, "int_%s%s_%s%s%s_%s_h%d", shape.ipv6 ? "ip6" : "ip4",
           shape.tunnel == kIntTunnelVxlan ? "_vxlan" : shape.tunnel == kIntTunnelGeneve ? "_geneve" : "",
           tunnel ? (shape.inner_ipv6 ? "ip6_" : "ip4_") : "", int_tcp ? "tcp" : "udp",
           shape.with_int ? (by_port ? "_port" : "_dscp") : "_plain", shape.with_int ? "md" : "none", shape.hops);
  packet.name = name;
  packet.int_plan = shape.with_int ? kIntTransit : kIntPlain;
  return packet;
}

// MATCH-ACTION EDITS
namespace {

const ppu::HeaderInfo *header_of(const ppu::Graph &graph, const std::string &name) {
  for (const auto &h : graph.headers)
    if (h.name == name) return &h;
  return nullptr;
}

bool valid(const Phv &phv, int hv) { return (phv.meta.hv >> hv) & 1; }

uint32_t field_of(const ppu::HeaderInfo *h, const Phv &phv, int first, int count) {
  uint32_t value = 0;
  for (int i = 0; i < count; i++) value = value << 8 | phv.data[h->phv_byte[first + i]];
  return value;
}

void set_field(const ppu::HeaderInfo *h, Edit &edit, int first, int count, uint64_t value) {
  for (int i = 0; i < count; i++)
    edit.bytes.push_back({h->phv_byte[first + i], static_cast<uint8_t>(value >> (8 * (count - 1 - i)))});
}

void set_phv(Edit &edit, int at, int count, uint64_t value) {
  for (int i = 0; i < count; i++) edit.bytes.push_back({at + i, static_cast<uint8_t>(value >> (8 * (count - 1 - i)))});
}

// Metadata of this hop in the containers, and the valid bits of the field
// slots the bitmap asks for. The time fields are all ones, read as not
// available where the deparser does not write them.
bool add_hop(const Packet &packet, const Phv &phv, uint32_t bitmap, Edit &edit) {
  bool timed = false;
  for (int f = 0; f < ppu::kIntFields; f++) {
    if (!(bitmap & (0x8000u >> ppu::kIntBitmapBit[f]))) continue;
    int bytes = ppu::kIntFieldBytes[f];
    uint64_t value = 0;
    switch (f) {
      case 0: value = 0x0A0B0C01; break;
      case 1: value = static_cast<uint64_t>(packet.port) << 16 | phv.meta.egr_port; break;
      case 3: value = 0x03000040; break;
      case 4: value = phv.meta.ts >> 16; break;
      case 6: value = 0x0000000100000002ull; break;
      case 7: value = 0x00000010; break;
      case 8: value = 0x02000080; break;
      case 9: value = 0; break;
      default: value = ~0ull; break;
    }
    set_phv(edit, ppu::int_field_phv(f), bytes, value);
    edit.hv_set |= 1ull << (ppu::kHvIntField + f);
    timed |= f == ppu::kIntLatencyField || f == ppu::kIntStampField;
  }
  return timed;
}

// Every IP and UDP header ahead of the stack grows
void grow_lengths(const ppu::Graph &graph, const Phv &phv, Edit &edit, int bytes) {
  const char *ips[] = {"ipv4", "inner_ipv4"};
  const char *ip6s[] = {"ipv6", "inner_ipv6"};
  const char *udps[] = {"udp", "inner_udp"};
  for (int level = 0; level < 2; level++) {
    const ppu::HeaderInfo *ip = header_of(graph, ips[level]);
    const ppu::HeaderInfo *ip6 = header_of(graph, ip6s[level]);
    const ppu::HeaderInfo *udp = header_of(graph, udps[level]);
    if (ip && valid(phv, ip->hv_idx)) set_field(ip, edit, 2, 2, (field_of(ip, phv, 2, 2) + bytes) & 0xFFFF);
    if (ip6 && valid(phv, ip6->hv_idx)) set_field(ip6, edit, 4, 2, (field_of(ip6, phv, 4, 2) + bytes) & 0xFFFF);
    if (udp && valid(phv, udp->hv_idx)) set_field(udp, edit, 4, 2, (field_of(udp, phv, 4, 2) + bytes) & 0xFFFF);
  }
}

}  // namespace

// INT-MD source and transit edits of the INT tests, then their extras
void int_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv) {
  Edit &edit = packet.edit;
  edit = Edit();
  packet.int_role = kIntPlain;
  packet.int_bitmap = 0;
  packet.int_hop_ml = 0;
  packet.int_rhc_out = 0;
  packet.int_e = 0;
  (void)rng;
  const ppu::Graph &graph = config.graph[packet.graph];
  bool parsed = phv.meta.err_code == 0 && graph.name == "int";
  int base = ppu::int_header_phv();

  if (parsed && valid(phv, ppu::kHvInt)) {
    uint32_t rhc = phv.data[base + 7];
    uint32_t bitmap = static_cast<uint32_t>(phv.data[base + 8] << 8 | phv.data[base + 9]);
    int hop_ml = phv.data[base + 6] & 0x1F;
    packet.int_bitmap = bitmap;
    packet.int_hop_ml = hop_ml;
    packet.int_e = (phv.data[base + 4] >> 2) & 1;
    if (rhc == 0) {
      packet.int_role = kIntRhcZero;
      packet.int_e = 1;
      set_phv(edit, base + 4, 1, phv.data[base + 4] | 0x04);
    } else {
      packet.int_role = kIntTransit;
      packet.int_rhc_out = static_cast<int>(rhc - 1);
      edit.int_md = add_hop(packet, phv, bitmap, edit);
      set_phv(edit, base + 7, 1, rhc - 1);
      set_phv(edit, base + 1, 1, (phv.data[base + 1] + hop_ml) & 0xFF);
      grow_lengths(graph, phv, edit, 4 * hop_ml);
    }
  } else if (parsed && packet.int_plan == kIntSource) {
    // The innermost IP and L4 headers take the INT marking
    bool inner = valid(phv, ppu::kHvInnerUdp) || valid(phv, ppu::kHvInnerTcp);
    const ppu::HeaderInfo *ip4 = header_of(graph, inner ? "inner_ipv4" : "ipv4");
    const ppu::HeaderInfo *ip6 = header_of(graph, inner ? "inner_ipv6" : "ipv6");
    const ppu::HeaderInfo *udp = header_of(graph, inner ? "inner_udp" : "udp");
    bool is_udp = valid(phv, udp->hv_idx);
    bool by_port = packet.int_by_port && is_udp;
    uint32_t info = 0;
    if (by_port) {
      info = field_of(udp, phv, 2, 2);
      set_field(udp, edit, 2, 2, ppu::kIntUdpPort);
    } else if (valid(phv, ip4->hv_idx)) {
      uint32_t tos = field_of(ip4, phv, 1, 1);
      info = (tos >> 2) << 10;
      set_field(ip4, edit, 1, 1, static_cast<uint32_t>(ppu::kIntDscp) << 2 | (tos & 3));
    } else if (valid(phv, ip6->hv_idx)) {
      uint32_t head = field_of(ip6, phv, 0, 2);
      uint32_t tc = head >> 4 & 0xFF;
      info = (tc >> 2) << 10;
      tc = static_cast<uint32_t>(ppu::kIntDscp) << 2 | (tc & 3);
      set_field(ip6, edit, 0, 2, (head & 0xF00F) | tc << 4);
    }
    uint32_t bitmap = packet.int_source_bitmap;
    int hop_ml = int_hop_ml(bitmap);
    packet.int_role = kIntSource;
    packet.int_bitmap = bitmap;
    packet.int_hop_ml = hop_ml;
    packet.int_rhc_out = std::max(packet.int_source_rhc - 1, 0);
    set_phv(edit, base, 1, 1 << 4 | (by_port ? 1 : 0) << 2);
    set_phv(edit, base + 1, 1, 4 + hop_ml);
    set_phv(edit, base + 2, 2, info);
    set_phv(edit, base + 4, 1, 2 << 4);
    set_phv(edit, base + 5, 1, 0);
    set_phv(edit, base + 6, 1, hop_ml & 0x1F);
    set_phv(edit, base + 7, 1, packet.int_rhc_out);
    set_phv(edit, base + 8, 2, bitmap);
    set_phv(edit, base + 10, 2, 0x0001);
    set_phv(edit, base + 12, 2, bitmap);
    set_phv(edit, base + 14, 2, 0);
    edit.hv_set |= 1ull << ppu::kHvInt;
    edit.int_md = add_hop(packet, phv, bitmap, edit);
    grow_lengths(graph, phv, edit, ppu::kIntHeaderBytes + 4 * hop_ml);
  }

  switch (packet.int_extra) {
    case kIntExtraDrop: edit.drop = true; break;
    case kIntExtraPtp:
      edit.ptp = true;
      edit.int_md = true;
      break;
    case kIntExtraMdOnly: edit.int_md = true; break;
    case kIntExtraCapacity: {
      const ppu::HeaderInfo *ip4 = header_of(graph, valid(phv, ppu::kHvInnerIpv4) ? "inner_ipv4" : "ipv4");
      if (parsed && ip4 && valid(phv, ip4->hv_idx)) edit.bytes.push_back({ip4->phv_byte[0], 0x46});
      break;
    }
    default: break;
  }
}


// SCENARIOS
namespace {

const uint32_t kAllFields = 0xFF81;   // bits 0 to 8 and 15

uint32_t random_bitmap(Rng &rng) {
  uint32_t bitmap = 0;
  while (!bitmap)
    for (int f = 0; f < ppu::kIntFields; f++)
      if (rng.chance(35)) bitmap |= 0x8000u >> ppu::kIntBitmapBit[f];
  return bitmap;
}

IntShape random_shape(Rng &rng) {
  IntShape shape;
  shape.ipv6 = rng.chance(50);
  int tunnel = static_cast<int>(rng.below(3));
  shape.tunnel = tunnel;
  shape.geneve_words = static_cast<int>(rng.below(3));
  shape.inner_ipv6 = rng.chance(50);
  shape.tcp = rng.chance(40);
  shape.inner_tcp = rng.chance(40);
  // Deeper stacks than the lanes can extract are no transit hops
  if (shape.ipv6 && tunnel == kIntTunnelGeneve && shape.inner_ipv6) shape.inner_tcp = false;
  shape.by_port = rng.chance(40);
  shape.bitmap = random_bitmap(rng);
  shape.hops = static_cast<int>(rng.below(5));
  shape.rhc = static_cast<int>(rng.below(4));
  shape.payload = static_cast<int>(rng.below(200));
  return shape;
}

// Transit hops, sources and plain packets over every encapsulation
void mixed_int(std::vector<Packet> &packets, int count, Rng &rng) {
  for (int i = 0; i < count; i++) {
    IntShape shape = random_shape(rng);
    uint32_t pick = rng.below(100);
    shape.with_int = pick < 60;
    Packet packet = build_int(shape, static_cast<uint32_t>(packets.size()), rng);
    if (pick >= 60 && pick < 90) {
      packet.int_plan = kIntSource;
      packet.int_by_port = rng.chance(50);
      packet.int_source_bitmap = random_bitmap(rng);
      packet.int_source_rhc = 1 + static_cast<int>(rng.below(8));
    }
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
}

// Generator packets join when the run folder has the set. Transit packets
// follow their own stack, and packets without INT become sources in turn.
bool generator_set(Config &config, std::vector<Packet> &packets, const std::string &prefix, Rng &rng,
                   std::string &reason) {
  FILE *file = fopen((prefix + "packets.txt").c_str(), "r");
  if (!file) return true;
  fclose(file);
  std::vector<Packet> set;
  if (!read_scapy_set(config, set, reason, prefix)) return false;
  for (Packet &packet : set) {
    packet.dissection_graph = 0;
    if (packet.name.find("src") != std::string::npos || packet.name.find("source") != std::string::npos) {
      packet.int_plan = kIntSource;
      packet.int_by_port = rng.chance(50);
      packet.int_source_bitmap = random_bitmap(rng);
      packet.int_source_rhc = 1 + static_cast<int>(rng.below(8));
    } else {
      packet.int_plan = kIntTransit;
    }
    packets.push_back(packet);
  }
  return true;
}

}  // namespace

bool int_scenario(const std::string &test, int count, Config &config, std::vector<Packet> &packets, Rng &rng,
                  std::string &reason) {
  if (!load_graph(config, 0, ppu::int_graph(), reason)) return false;
  config.int_mode = true;
  config.ptp_stamps = 1;
  config.ptp_delay = rng.next() >> 34;
  config.ts_egress_delay = static_cast<uint32_t>(rng.next());

  if (test == "int_mix") {
    if (!generator_set(config, packets, "int_", rng, reason)) return false;
    mixed_int(packets, count > 0 ? count : 240, rng);
    config.int_check = true;
    config.port_percent = 30;
    return true;
  }
  if (test == "int_i2") {
    // VXLAN over IPv6 with a non-zero outer UDP checksum, the inner IPv6 UDP
    // checksum zero, a transit hop asking for the hop latency
    if (!generator_set(config, packets, "int_i2_", rng, reason)) return false;
    for (int i = 0; i < (count > 0 ? count : 16); i++) {
      IntShape shape;
      shape.ipv6 = true;
      shape.tunnel = kIntTunnelVxlan;
      shape.inner_ipv6 = true;
      shape.inner_udp_zero = true;
      shape.by_port = i % 2;
      shape.bitmap = 0x2000;
      shape.hops = 1 + i % 3;
      shape.rhc = 2;
      shape.payload = 20 + 8 * i;
      packets.push_back(build_int(shape, static_cast<uint32_t>(i), rng));
      packets.back().name += "_i2";
    }
    config.int_check = true;
    return true;
  }
  if (test == "int_bitmap") {
    // Each bitmap bit alone and all ten, at a transit hop and a source, with
    // a remaining hop count of 0 and 1 after the hop
    if (!generator_set(config, packets, "int_bitmap_", rng, reason)) return false;
    std::vector<uint32_t> bitmaps;
    for (int f = 0; f < ppu::kIntFields; f++) bitmaps.push_back(0x8000u >> ppu::kIntBitmapBit[f]);
    bitmaps.push_back(kAllFields);
    for (uint32_t bitmap : bitmaps) {
      for (int rhc = 0; rhc < 2; rhc++) {
        for (int source = 0; source < 2; source++) {
          IntShape shape = random_shape(rng);
          shape.with_int = !source;
          shape.bitmap = bitmap;
          shape.rhc = rhc + 1;
          Packet packet = build_int(shape, static_cast<uint32_t>(packets.size()), rng);
          if (source) {
            packet.int_plan = kIntSource;
            packet.int_by_port = rng.chance(50);
            packet.int_source_bitmap = bitmap;
            packet.int_source_rhc = rhc + 1;
          }
          packets.push_back(packet);
        }
        // and a transit hop that finds no hop left
        IntShape shape = random_shape(rng);
        shape.bitmap = bitmap;
        shape.rhc = 0;
        packets.push_back(build_int(shape, static_cast<uint32_t>(packets.size()), rng));
      }
    }
    config.int_check = true;
    return true;
  }
  if (test == "int_edit") {
    // Four phases under bank switches: the INT program, one with its INT
    // slots as plain slots, one with short INT slots, and the INT program
    // again. Drops, deparse errors, ptp with int_md and int_md without a
    // slot are spread over every phase.
    std::vector<Packet> set;
    mixed_int(set, count > 0 ? count : 40, rng);
    for (int phase = 0; phase < 4; phase++) {
      for (Packet packet : set) {
        uint32_t pick = rng.below(100);
        if (pick < 8) packet.int_extra = kIntExtraDrop;
        else if (pick < 16) packet.int_extra = kIntExtraPtp;
        else if (pick < 22) packet.int_extra = kIntExtraCapacity;
        else if (pick < 30 && packet.int_plan == kIntPlain) packet.int_extra = kIntExtraMdOnly;
        packets.push_back(packet);
      }
      config.phase_end.push_back(packets.size());
    }
    return true;
  }
  if (test == "int_hold") {
    // Transit hops with both time fields held 0, 1, 2, 3 and 3,000 cycles
    // one at a time, then deep stacks behind fillers of one to three
    // segments, so their fields reach past the SOP beat.
    const int holds[] = {0, 0, 1, 1, 2, 2, 3, 3000};
    for (int hold : holds) {
      IntShape shape = random_shape(rng);
      shape.with_int = true;
      shape.bitmap = 0x2400 | random_bitmap(rng);
      shape.rhc = 2;
      packets.push_back(build_int(shape, static_cast<uint32_t>(packets.size()), rng));
      packets.back().hold = hold;
    }
    config.phase_end.push_back(packets.size());
    for (int i = 0; i < (count > 0 ? count : 24); i++) {
      packets.push_back(build_udp(65 + rng.below(128), 6000 + static_cast<uint32_t>(i), 0, false));
      IntShape shape;
      shape.ipv6 = true;
      shape.tunnel = kIntTunnelVxlan;
      shape.inner_ipv6 = true;
      shape.bitmap = i % 2 ? kAllFields : 0x2400;
      shape.hops = 1;
      shape.rhc = 3;
      shape.by_port = i % 3 == 0;
      packets.push_back(build_int(shape, static_cast<uint32_t>(packets.size()), rng));
    }
    config.phase_end.push_back(packets.size());
    return true;
  }
  if (test == "int_beat" || test == "int_rate") {
    // Transit hops and sources short enough for four to a receive beat, or at
    // line rate with an insert of 4 to 64 bytes in every packet
    int total = count > 0 ? count : test == "int_beat" ? 800 : 2000;
    for (int i = 0; i < total; i++) {
      IntShape shape;
      shape.payload = 0;
      shape.by_port = rng.chance(50);
      Packet packet;
      if (test == "int_beat" || rng.chance(60)) {
        shape.bitmap = test == "int_beat" ? (rng.chance(50) ? 0x2000 : 0x0400) : random_bitmap(rng);
        shape.rhc = 1 + static_cast<int>(rng.below(3));
        packet = build_int(shape, static_cast<uint32_t>(i), rng);
      } else {
        shape.with_int = false;
        shape.payload = static_cast<int>(rng.below(40));
        packet = build_int(shape, static_cast<uint32_t>(i), rng);
        packet.int_plan = kIntSource;
        packet.int_by_port = shape.by_port;
        uint32_t bitmap = random_bitmap(rng);
        // 16 header bytes and at most 48 of metadata
        while (int_hop_ml(bitmap) > 12) bitmap &= bitmap - 1;
        packet.int_source_bitmap = bitmap;
        packet.int_source_rhc = 4;
      }
      packets.push_back(packet);
    }
    if (test == "int_beat") {
      config.ptp_stamps = 2;
    } else {
      config.line_rate = true;
      config.egress_rate_check = true;
    }
    return true;
  }
  if (test == "int_latency") {
    mixed_int(packets, count > 0 ? count : 60, rng);
    config.latency_total = static_cast<int>(packets.size()) * 3 / 4;
    return true;
  }
  if (test == "int_regs") {
    // Two passes of one set, the registers written under the first and a
    // reset in the middle of the second
    std::vector<Packet> set;
    mixed_int(set, count > 0 ? count : 60, rng);
    for (Packet &packet : set)
      if (packet.int_plan == kIntPlain) packet.int_plan = kIntSource;
    for (Packet &packet : set) {
      packet.int_source_bitmap = packet.int_plan == kIntSource ? 0x2400 : 0;
      packet.int_source_rhc = 3;
    }
    packets = set;
    config.phase_end.push_back(packets.size());
    packets.insert(packets.end(), set.begin(), set.end());
    config.phase_end.push_back(packets.size());
    packets.insert(packets.end(), set.begin(), set.end());
    config.phase_end.push_back(packets.size());
    return true;
  }
  if (test == "int_arith") {
    // Transit hops sent one at a time, each aimed at one corner of the time
    // field arithmetic. The review case leaves behind a 64-byte frame in its
    // egress beat, and PTP_BYTE_TIME makes the 88 bytes ahead of it a wire
    // offset of 8000 hex. The second phase runs across the wrap of ts.
    struct Aim {
      int plan;
      bool ipv6;
      bool tcp;
      uint32_t bitmap;
    };
    const uint32_t latency = 0x2000;
    const uint32_t stamp = 0x0400;
    const uint32_t both = latency | stamp;
    const Aim first[] = {
        {kIntArithReview, false, true, latency},       {kIntArithLowWord, false, false, latency},
        {kIntArithLowWord, true, true, both},          {kIntArithLatCarry0, false, true, latency},
        {kIntArithLatCarry1, true, false, latency},    {kIntArithLatCarry0, true, true, both},
        {kIntArithLatCarry1, false, false, both},      {kIntArithStampCarry0, false, false, stamp},
        {kIntArithStampCarry1, true, true, stamp},     {kIntArithStampCarry0, true, false, both},
        {kIntArithStampCarry1, false, true, both},     {kIntArithSaturated, false, false, both},
        {kIntArithNegative, true, false, latency},     {kIntArithTopMinusOne, false, true, latency},
        {kIntArithTop, true, false, latency},          {kIntArithLatSum, false, false, latency},
        {kIntArithLatSum, true, true, both},           {kIntArithUdpZero, false, false, latency},
        {kIntArithUdpZero, true, false, latency},      {kIntArithSaturated, true, true, latency},
    };
    const Aim second[] = {
        {kIntArithStampSum, false, false, stamp},  {kIntArithStampSum, true, true, both},
        {kIntArithBeforeWrap, false, true, both},  {kIntArithAfterWrap, true, false, both},
        {kIntArithAfterWrap, false, false, latency},
    };
    auto add = [&](const Aim &aim) {
      IntShape shape;
      shape.ipv6 = aim.ipv6;
      shape.tcp = aim.tcp;
      shape.by_port = !aim.tcp && rng.chance(50);
      shape.bitmap = aim.bitmap;
      shape.hops = static_cast<int>(rng.below(3));
      shape.rhc = 2;
      shape.payload = 16 + static_cast<int>(rng.below(120));
      Packet packet = build_int(shape, static_cast<uint32_t>(packets.size()), rng);
      packet.int_arith_plan = aim.plan;
      packet.int_arith_v6 = aim.ipv6;
      packets.push_back(packet);
    };
    packets.push_back(build_udp(64, 9000, 0, false));
    for (const Aim &aim : first) add(aim);
    config.phase_end.push_back(packets.size());
    for (const Aim &aim : second) add(aim);
    config.phase_end.push_back(packets.size());
    config.ptp_byte_time = 0x01745D18;
    config.int_check = true;
    return true;
  }
  reason = "no INT scenario named " + test;
  return false;
}

}  // namespace tb
