#include "ppu_graph.h"

#include <algorithm>

namespace ppu {

namespace {

// PHV LAYOUT
// A run places count header bytes from first at one slice and slice byte.
struct Run {
  int first;
  int count;
  int slice;
  int byte;
};
using Layout = std::vector<Run>;

const Layout kEthLayout = {{0, 4, 0, 16}, {4, 2, 0, 4}, {6, 4, 0, 20}, {10, 2, 0, 6}, {12, 2, 0, 8}};
const Layout kVlanLayout = {{0, 4, 1, 4}};
const Layout kIpv4Layout = {{0, 1, 2, 0},  {1, 1, 2, 1},   {8, 1, 2, 2},   {9, 1, 2, 3},  {2, 2, 2, 4},
                            {4, 2, 2, 6},  {6, 2, 2, 8},   {10, 2, 2, 10}, {12, 4, 2, 16}, {16, 4, 3, 16},
                            {20, 12, 3, 20}, {32, 16, 4, 16}, {48, 12, 5, 16}};
const Layout kIpv6Layout = {{0, 4, 6, 16}, {4, 2, 6, 4}, {6, 1, 6, 0}, {7, 1, 6, 1},
                            {8, 8, 6, 20}, {16, 16, 7, 16}, {32, 8, 8, 16}};
const Layout kTcpLayout = {{0, 2, 9, 4},   {2, 2, 9, 6},   {4, 4, 9, 16},  {8, 4, 9, 20},
                           {12, 2, 9, 8},  {14, 2, 9, 10}, {16, 2, 10, 4}, {18, 2, 10, 6},
                           {20, 12, 10, 16}, {32, 16, 11, 16}, {48, 12, 12, 16}};
const Layout kUdpLayout = {{0, 8, 13, 4}};

// Tunnel graph only, in the bytes the fixed graph leaves free
const Layout kMplsLayout = {{0, 4, 8, 0}};
const Layout kIpv6ExtLayout = {{0, 8, 13, 12}};
const Layout kVxlanLayout = {{0, 8, 13, 20}};
const Layout kGeneveLayout = {{0, 8, 8, 24}};
const Layout kGreLayout = {{0, 8, 3, 0}};
const Layout kInnerEthLayout = {{0, 4, 14, 16}, {4, 2, 14, 4}, {6, 4, 14, 20}, {10, 2, 14, 6}, {12, 2, 14, 8}};
const Layout kInnerIpv4Layout = {{0, 1, 15, 0}, {1, 1, 15, 1}, {8, 1, 15, 2},   {9, 1, 15, 3},   {2, 2, 15, 4},
                                 {4, 2, 15, 6}, {6, 2, 15, 8}, {10, 2, 15, 10}, {12, 4, 15, 16}, {16, 4, 15, 20}};
const Layout kInnerIpv6Layout = {{0, 16, 4, 0}, {16, 16, 5, 0}, {32, 8, 7, 0}};
const Layout kInnerTcpLayout = {{0, 16, 11, 0}, {16, 4, 12, 0}};
const Layout kInnerUdpLayout = {{0, 8, 10, 8}};
const Layout kInnerVlanLayout = {{0, 4, 1, 12}};
const Layout kPtpLayout = {{0, 16, 1, 16}};

// INT graph only
const Layout kIntGeneveLayout = {{0, 16, 8, 0}};
const Layout kIntLayout = {{0, 16, 1, 16}};
const Layout kIntShimLayout = {{0, 4, 1, 16}};
const Layout kIntMdLayout = {{0, 12, 1, 20}};
// Metadata field containers in bytes no header of the INT graph uses
const int kIntFieldPhv[kIntFields] = {1 * 32 + 0,  1 * 32 + 4,  1 * 32 + 8,  1 * 32 + 12, 3 * 32 + 0,
                                      3 * 32 + 8,  13 * 32 + 12, 2 * 32 + 20, 2 * 32 + 24, 2 * 32 + 28};

constexpr uint32_t kPtpEthertype = 0x88F7;
constexpr uint32_t kPtpEventPort = 319;
constexpr uint32_t kPtpGeneralPort = 320;

constexpr int kVlanElements = 2;
constexpr int kVlanStride = 4;
constexpr int kMplsElements = 2;
constexpr int kMplsStride = 4;

// Hop-by-hop (0) and destination options (60) share one entry, which keeps the
// tunnel stages within 32 entries. The mask also takes next headers 4, 8, ...,
// 56 for an extension header. The packet sets carry none of them.
constexpr uint32_t kExtMask = 0xC3;

std::vector<int> phv_map(const Layout &layout, int length) {
  std::vector<int> map(length, -1);
  for (const Run &r : layout)
    for (int i = 0; i < r.count; i++) map[r.first + i] = r.slice * kSliceBytes + r.byte + i;
  return map;
}

// Moves for header bytes [first, last) of a header parsed at its own start.
void extract(Action &a, const Layout &layout, int first, int last) {
  for (const Run &r : layout) {
    for (int i = 0; i < r.count; i++) {
      int h = r.first + i;
      if (h < first || h >= last) continue;
      a.slice = r.slice;
      a.moves.push_back({h, r.byte + i});
    }
  }
}

// KEYS
KeyControl key_field(int byte, int bytes) {
  KeyControl k;
  for (int i = bytes - 1; i >= 0; i--) k.bytes.push_back({byte + i, 0xFF});
  return k;
}

KeyControl key_bits(int byte, uint8_t mask) {
  KeyControl k;
  k.bytes.push_back({byte, mask});
  return k;
}

KeyControl with_length(KeyControl k, int byte, int shift, int width) {
  k.len_byte = byte;
  k.len_shift = shift;
  k.len_width = width;
  return k;
}

Transition on(uint32_t value, uint32_t mask, const Action &a) {
  Transition t;
  t.value = value;
  t.mask = mask;
  t.action = a;
  return t;
}

Action go(const Action &a, int next) {
  Action b = a;
  b.next_state = next;
  return b;
}

Action done(const Action &a) {
  Action b = a;
  b.accept = true;
  b.next_state = 0;
  return b;
}

enum StateId {
  kEth,
  kVlan,
  kIpv4,
  kIpv4Fixed,
  kIpv4Opt1,
  kIpv4Opt2,
  kIpv4Opt3,
  kIpv6,
  kIpv6Mid,
  kIpv6Last,
  kTcp,
  kTcpFixed,
  kTcpOpt1,
  kTcpOpt2,
  kTcpOpt3,
  kUdp,
  kMpls,
  kIpv6Ext,
  kVxlan,
  kGeneve,
  kGre,
  kInnerEth,
  kInnerIpv4,
  kInnerIpv4Last,
  kInnerIpv6,
  kInnerIpv6Mid,
  kInnerIpv6Last,
  kInnerTcp,
  kInnerTcpLast,
  kInnerUdp,
  kInnerVlan,
  kPtp,
  kIntIpv4Fixed,
  kIntIpv6Mid,
  kIntIpv6Last,
  kIntTcp,
  kIntTcpFixed,
  kIntUdp,
  kIntInnerIpv4Last,
  kIntInnerIpv6Mid,
  kIntInnerIpv6Last,
  kIntInnerTcp,
  kIntInnerTcpLast,
  kIntInnerUdp,
  kInt,
  kIntIpv4Opt1,
  kIntIpv4Opt2,
  kIntIpv4Opt3,
  kIntTcpOpt1,
  kIntTcpOpt2,
  kIntTcpOpt3,
};

State make_state(const std::string &name, int id, const KeyControl &kctl) {
  State s;
  s.name = name;
  s.id = id;
  s.kctl = kctl;
  return s;
}

// Ethertype and IP protocol branches shared by several states
void ethertype_branches(State &s, const Action &a, bool tunnels, bool ptp = false) {
  if (ptp) s.transitions.push_back(on(kPtpEthertype, 0xFFFF, go(a, kPtp)));
  if (!tunnels) {
    s.transitions.push_back(on(0x8100, 0xFFFF, go(a, kVlan)));
    s.transitions.push_back(on(0x88A8, 0xFFFF, go(a, kVlan)));
  }
  s.transitions.push_back(on(0x0800, 0xFFFF, go(a, kIpv4)));
  s.transitions.push_back(on(0x86DD, 0xFFFF, go(a, kIpv6)));
  if (tunnels) s.transitions.push_back(on(0x8847, 0xFFFF, go(a, kMpls)));
  s.transitions.push_back(on(0, 0, done(a)));
}

void protocol_branches(State &s, const Action &a, bool tunnels, bool gre = true) {
  s.transitions.push_back(on(6, 0xFF, go(a, kTcp)));
  s.transitions.push_back(on(17, 0xFF, go(a, kUdp)));
  if (tunnels && gre) s.transitions.push_back(on(47, 0xFF, go(a, kGre)));
  s.transitions.push_back(on(0, 0, done(a)));
}

void inner_protocol_branches(State &s, const Action &a) {
  s.transitions.push_back(on(6, 0xFF, go(a, kInnerTcp)));
  s.transitions.push_back(on(17, 0xFF, go(a, kInnerUdp)));
  s.transitions.push_back(on(0, 0, done(a)));
}

// HEADER TABLE
HeaderInfo header(const std::string &name, const std::string &layer, int hv, const Layout &layout, int length,
                  int level = 0) {
  HeaderInfo h;
  h.name = name;
  h.layer = layer;
  h.hv_idx = hv;
  h.level = level;
  h.phv_byte = phv_map(layout, length);
  return h;
}

// DEPARSE
// Slots are placed one after another in the template.
void add_slot(Graph &g, int hv, int cap, int csum_kind, const std::vector<int> &map) {
  int pos = 0;
  for (const DeparseSlot &prev : g.deparse.slots) pos = std::max(pos, prev.pos + prev.cap);
  DeparseSlot s;
  s.en = true;
  s.hv_idx = hv;
  s.pos = pos;
  s.cap = cap;
  s.len_const = cap;
  s.csum_kind = csum_kind;
  g.deparse.slots.push_back(s);
  for (int i = 0; i < cap; i++) g.deparse.template_source[pos + i] = map[i];
}

void length_by_field(DeparseSlot &s, int phv_byte, int shift, int width) {
  s.len_mode = 2;
  s.len_const = 0;
  s.len_byte = phv_byte;
  s.len_shift = shift;
  s.len_width = width;
}

Graph make_graph(bool tunnels, bool inner_mark, bool ptp = false) {
  Graph g;
  g.name = ptp ? "ptp" : inner_mark ? "tunnel_mark" : tunnels ? "tunnel" : "fixed";
  g.start_state = kEth;
  g.vlan_limit = tunnels ? 0 : kVlanElements;
  g.mpls_limit = tunnels ? kMplsElements : 0;

  // ETHERNET
  State eth = make_state("eth", kEth, key_field(12, 2));
  Action a;
  extract(a, kEthLayout, 0, 14);
  a.len_const = 14;
  a.hv_en = true;
  a.hv_idx = kHvEthernet;
  ethertype_branches(eth, a, tunnels, ptp);
  g.states.push_back(eth);

  // VLAN STACK
  State vlan = make_state("vlan", kVlan, key_field(2, 2));
  a = Action();
  extract(a, kVlanLayout, 0, 4);
  a.len_const = 4;
  a.stack_op = 1;
  a.stack_sel = 1;
  a.stack_stride = kVlanStride;
  a.hv_en = true;
  a.hv_idx = kHvVlan;
  ethertype_branches(vlan, a, tunnels);
  if (!tunnels) g.states.push_back(vlan);

  // IPV4
  // The first part records the checksum state at the header start, and the
  // valid bit is set by the part that advances, so a stop inside the header
  // leaves it to the payload.
  State ipv4 = make_state("ipv4", kIpv4, key_bits(0, 0x0F));
  a = Action();
  extract(a, kIpv4Layout, 0, 16);
  a.csum_kind = 1;
  a.v4_verify = true;
  ipv4.transitions.push_back(on(5, 0xF, go(a, kIpv4Fixed)));
  ipv4.transitions.push_back(on(0, 0, tunnels ? done(Action()) : go(a, kIpv4Opt1)));
  g.states.push_back(ipv4);

  KeyControl protocol = with_length(key_field(9, 1), 0, 0, 4);
  Action last;
  last.len_mode = 2;
  last.hv_en = true;
  last.hv_idx = kHvIpv4;

  State ipv4_fixed = make_state("ipv4_fixed", kIpv4Fixed, protocol);
  a = last;
  extract(a, kIpv4Layout, 16, 20);
  protocol_branches(ipv4_fixed, a, tunnels, !ptp);
  g.states.push_back(ipv4_fixed);

  State ipv4_opt1 = make_state("ipv4_opt1", kIpv4Opt1, KeyControl());
  a = Action();
  extract(a, kIpv4Layout, 16, 32);
  ipv4_opt1.transitions.push_back(on(0, 0, go(a, kIpv4Opt2)));
  if (!tunnels) g.states.push_back(ipv4_opt1);

  State ipv4_opt2 = make_state("ipv4_opt2", kIpv4Opt2, KeyControl());
  a = Action();
  extract(a, kIpv4Layout, 32, 48);
  ipv4_opt2.transitions.push_back(on(0, 0, go(a, kIpv4Opt3)));
  if (!tunnels) g.states.push_back(ipv4_opt2);

  State ipv4_opt3 = make_state("ipv4_opt3", kIpv4Opt3, protocol);
  a = last;
  extract(a, kIpv4Layout, 48, 60);
  protocol_branches(ipv4_opt3, a, tunnels);
  if (!tunnels) g.states.push_back(ipv4_opt3);

  // IPV6
  State ipv6 = make_state("ipv6", kIpv6, KeyControl());
  a = Action();
  extract(a, kIpv6Layout, 0, 16);
  a.csum_kind = 3;
  ipv6.transitions.push_back(on(0, 0, go(a, kIpv6Mid)));
  g.states.push_back(ipv6);

  State ipv6_mid = make_state("ipv6_mid", kIpv6Mid, KeyControl());
  a = Action();
  extract(a, kIpv6Layout, 16, 32);
  ipv6_mid.transitions.push_back(on(0, 0, go(a, kIpv6Last)));
  g.states.push_back(ipv6_mid);

  State ipv6_last = make_state("ipv6_last", kIpv6Last, key_field(6, 1));
  a = Action();
  extract(a, kIpv6Layout, 32, 40);
  a.len_const = 40;
  a.hv_en = true;
  a.hv_idx = kHvIpv6;
  if (tunnels) {
    // Extension headers are not extracted whole, so the mark keeps them
    // and everything after them in the payload.
    Action ext = a;
    ext.mark_en = true;
    ext.mark_const = 40;
    ipv6_last.transitions.push_back(on(0, kExtMask, go(ext, kIpv6Ext)));
  }
  protocol_branches(ipv6_last, a, tunnels, !ptp);
  g.states.push_back(ipv6_last);

  // TCP
  State tcp = make_state("tcp", kTcp, key_bits(12, 0xF0));
  a = Action();
  extract(a, kTcpLayout, 0, 16);
  a.csum_kind = 6;
  tcp.transitions.push_back(on(5, 0xF, go(a, kTcpFixed)));
  tcp.transitions.push_back(on(0, 0, tunnels ? done(Action()) : go(a, kTcpOpt1)));
  g.states.push_back(tcp);

  KeyControl data_offset = with_length(KeyControl(), 12, 4, 4);
  last = Action();
  last.len_mode = 2;
  last.hv_en = true;
  last.hv_idx = kHvTcp;

  State tcp_fixed = make_state("tcp_fixed", kTcpFixed, data_offset);
  a = last;
  extract(a, kTcpLayout, 16, 20);
  tcp_fixed.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(tcp_fixed);

  State tcp_opt1 = make_state("tcp_opt1", kTcpOpt1, KeyControl());
  a = Action();
  extract(a, kTcpLayout, 16, 32);
  tcp_opt1.transitions.push_back(on(0, 0, go(a, kTcpOpt2)));
  if (!tunnels) g.states.push_back(tcp_opt1);

  State tcp_opt2 = make_state("tcp_opt2", kTcpOpt2, KeyControl());
  a = Action();
  extract(a, kTcpLayout, 32, 48);
  tcp_opt2.transitions.push_back(on(0, 0, go(a, kTcpOpt3)));
  if (!tunnels) g.states.push_back(tcp_opt2);

  State tcp_opt3 = make_state("tcp_opt3", kTcpOpt3, data_offset);
  a = last;
  extract(a, kTcpLayout, 48, 60);
  tcp_opt3.transitions.push_back(on(0, 0, done(a)));
  if (!tunnels) g.states.push_back(tcp_opt3);

  // UDP
  State udp = make_state("udp", kUdp, tunnels ? key_field(2, 2) : KeyControl());
  a = Action();
  extract(a, kUdpLayout, 0, 8);
  a.len_const = 8;
  a.csum_kind = 5;
  a.hv_en = true;
  a.hv_idx = kHvUdp;
  if (tunnels) {
    udp.transitions.push_back(on(4789, 0xFFFF, go(a, kVxlan)));
    if (!ptp) udp.transitions.push_back(on(6081, 0xFFFF, go(a, kGeneve)));
  }
  if (ptp) {
    udp.transitions.push_back(on(kPtpEventPort, 0xFFFF, go(a, kPtp)));
    udp.transitions.push_back(on(kPtpGeneralPort, 0xFFFF, go(a, kPtp)));
  }
  udp.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(udp);

  if (tunnels) {
    // MPLS: key bit 0 is bottom of stack, bits 4:1 the nibble after the label
    KeyControl label;
    label.bytes = {{2, 0x01}, {4, 0xF0}};
    State mpls = make_state("mpls", kMpls, label);
    a = Action();
    extract(a, kMplsLayout, 0, 4);
    a.len_const = 4;
    a.stack_op = 2;
    a.stack_sel = 2;
    a.stack_stride = kMplsStride;
    a.hv_en = true;
    a.hv_idx = kHvMpls;
    mpls.transitions.push_back(on(0, 0x1, go(a, kMpls)));
    mpls.transitions.push_back(on(4 << 1 | 1, 0x1F, go(a, kIpv4)));
    mpls.transitions.push_back(on(6 << 1 | 1, 0x1F, go(a, kIpv6)));
    mpls.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(mpls);

    State ext = make_state("ipv6_ext", kIpv6Ext, with_length(key_field(0, 1), 1, 0, 8));
    a = Action();
    extract(a, kIpv6ExtLayout, 0, 8);
    a.len_mode = 3;
    a.len_const = 8;
    a.hv_en = true;
    a.hv_idx = kHvIpv6Ext;
    ext.transitions.push_back(on(0, kExtMask, go(a, kIpv6Ext)));
    ext.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(ext);

    State vxlan = make_state("vxlan", kVxlan, KeyControl());
    a = Action();
    extract(a, kVxlanLayout, 0, 8);
    a.len_const = 8;
    a.hv_en = true;
    a.hv_idx = kHvVxlan;
    a.mark_en = inner_mark;
    a.mark_const = inner_mark ? 8 : 0;
    vxlan.transitions.push_back(on(0, 0, go(a, kInnerEth)));
    g.states.push_back(vxlan);

    // GENEVE: key bits 15:0 protocol, bits 21:16 the option length. Options
    // are not extracted, so with options the mark sits after the fixed
    // header and the options and all after them stay in the payload.
    KeyControl geneve_key = with_length(key_field(2, 2), 0, 0, 6);
    geneve_key.bytes.push_back({0, 0x3F});
    State geneve = make_state("geneve", kGeneve, geneve_key);
    a = Action();
    extract(a, kGeneveLayout, 0, 8);
    a.len_mode = 2;
    a.len_const = 8;
    a.hv_en = true;
    a.hv_idx = kHvGeneve;
    a.mark_const = 8;
    Action bare = a;
    bare.mark_en = inner_mark;
    a.mark_en = true;
    geneve.transitions.push_back(on(0x6558, 0x3FFFFF, go(bare, kInnerEth)));
    geneve.transitions.push_back(on(0, 0, done(a)));
    if (!ptp) g.states.push_back(geneve);

    // GRE: key bits 15:0 protocol, bits 18:16 the S, R and C flags, which
    // must be clear. The key flag adds four bytes through the length field.
    // IPv6 is carried only behind an inner Ethernet header, which keeps the
    // widest stage within 32 entries.
    KeyControl gre_key = with_length(key_field(2, 2), 0, 5, 1);
    gre_key.bytes.push_back({0, 0xD0});
    State gre = make_state("gre", kGre, gre_key);
    a = Action();
    extract(a, kGreLayout, 0, 8);
    a.len_mode = 2;
    a.len_const = 4;
    a.hv_en = true;
    a.hv_idx = kHvGre;
    a.mark_en = inner_mark;
    gre.transitions.push_back(on(0x0800, 0x7FFFF, go(a, kInnerIpv4)));
    gre.transitions.push_back(on(0x6558, 0x7FFFF, go(a, kInnerEth)));
    gre.transitions.push_back(on(0, 0, done(Action())));
    if (!ptp) g.states.push_back(gre);

    // INNER HEADERS
    // Only option-free inner IPv4 and TCP are extracted. Others end the parse
    // at their start.
    State inner_eth = make_state("inner_eth", kInnerEth, key_field(12, 2));
    a = Action();
    extract(a, kInnerEthLayout, 0, 14);
    a.len_const = 14;
    a.hv_en = true;
    a.hv_idx = kHvInnerEth;
    inner_eth.transitions.push_back(on(0x0800, 0xFFFF, go(a, kInnerIpv4)));
    inner_eth.transitions.push_back(on(0x86DD, 0xFFFF, go(a, kInnerIpv6)));
    inner_eth.transitions.push_back(on(0x8100, 0xFFFF, go(a, kInnerVlan)));
    if (ptp) inner_eth.transitions.push_back(on(kPtpEthertype, 0xFFFF, go(a, kPtp)));
    inner_eth.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(inner_eth);

    // One inner tag, outside the VLAN stack counter, whose limit is zero here
    State inner_vlan = make_state("inner_vlan", kInnerVlan, key_field(2, 2));
    a = Action();
    extract(a, kInnerVlanLayout, 0, 4);
    a.len_const = 4;
    a.hv_en = true;
    a.hv_idx = kHvInnerVlan;
    inner_vlan.transitions.push_back(on(0x0800, 0xFFFF, go(a, kInnerIpv4)));
    inner_vlan.transitions.push_back(on(0x86DD, 0xFFFF, go(a, kInnerIpv6)));
    inner_vlan.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(inner_vlan);

    State inner_ipv4 = make_state("inner_ipv4", kInnerIpv4, key_bits(0, 0x0F));
    a = Action();
    extract(a, kInnerIpv4Layout, 0, 16);
    a.csum_kind = 2;
    a.v4_verify = true;
    inner_ipv4.transitions.push_back(on(5, 0xF, go(a, kInnerIpv4Last)));
    inner_ipv4.transitions.push_back(on(0, 0, done(Action())));
    g.states.push_back(inner_ipv4);

    State inner_ipv4_last = make_state("inner_ipv4_last", kInnerIpv4Last, protocol);
    a = Action();
    extract(a, kInnerIpv4Layout, 16, 20);
    a.len_mode = 2;
    a.hv_en = true;
    a.hv_idx = kHvInnerIpv4;
    inner_protocol_branches(inner_ipv4_last, a);
    g.states.push_back(inner_ipv4_last);

    State inner_ipv6 = make_state("inner_ipv6", kInnerIpv6, KeyControl());
    a = Action();
    extract(a, kInnerIpv6Layout, 0, 16);
    a.csum_kind = 4;
    inner_ipv6.transitions.push_back(on(0, 0, go(a, kInnerIpv6Mid)));
    g.states.push_back(inner_ipv6);

    State inner_ipv6_mid = make_state("inner_ipv6_mid", kInnerIpv6Mid, KeyControl());
    a = Action();
    extract(a, kInnerIpv6Layout, 16, 32);
    inner_ipv6_mid.transitions.push_back(on(0, 0, go(a, kInnerIpv6Last)));
    g.states.push_back(inner_ipv6_mid);

    State inner_ipv6_last = make_state("inner_ipv6_last", kInnerIpv6Last, key_field(6, 1));
    a = Action();
    extract(a, kInnerIpv6Layout, 32, 40);
    a.len_const = 40;
    a.hv_en = true;
    a.hv_idx = kHvInnerIpv6;
    Action inner_ext = a;
    inner_ext.mark_en = true;
    inner_ext.mark_const = 40;
    inner_ipv6_last.transitions.push_back(on(0, kExtMask, go(inner_ext, kIpv6Ext)));
    inner_protocol_branches(inner_ipv6_last, a);
    g.states.push_back(inner_ipv6_last);

    State inner_tcp = make_state("inner_tcp", kInnerTcp, key_bits(12, 0xF0));
    a = Action();
    extract(a, kInnerTcpLayout, 0, 16);
    a.csum_kind = 8;
    inner_tcp.transitions.push_back(on(5, 0xF, go(a, kInnerTcpLast)));
    inner_tcp.transitions.push_back(on(0, 0, done(Action())));
    g.states.push_back(inner_tcp);

    State inner_tcp_last = make_state("inner_tcp_last", kInnerTcpLast, data_offset);
    a = Action();
    extract(a, kInnerTcpLayout, 16, 20);
    a.len_mode = 2;
    a.hv_en = true;
    a.hv_idx = kHvInnerTcp;
    inner_tcp_last.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(inner_tcp_last);

    State inner_udp = make_state("inner_udp", kInnerUdp, ptp ? key_field(2, 2) : KeyControl());
    a = Action();
    extract(a, kInnerUdpLayout, 0, 8);
    a.len_const = 8;
    a.csum_kind = 7;
    a.hv_en = true;
    a.hv_idx = kHvInnerUdp;
    if (ptp) {
      inner_udp.transitions.push_back(on(kPtpEventPort, 0xFFFF, go(a, kPtp)));
      inner_udp.transitions.push_back(on(kPtpGeneralPort, 0xFFFF, go(a, kPtp)));
    }
    inner_udp.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(inner_udp);
  }

  // PTP
  // The common header's first 16 bytes, up to the correctionField's end.
  // The rest of the message stays in the payload.
  if (ptp) {
    State ptp_state = make_state("ptp", kPtp, KeyControl());
    a = Action();
    extract(a, kPtpLayout, 0, 16);
    a.len_const = 16;
    a.hv_en = true;
    a.hv_idx = kHvPtp;
    ptp_state.transitions.push_back(on(0, 0, done(a)));
    g.states.push_back(ptp_state);
  }

  // FIELD TABLE
  HeaderInfo h = header("eth", "Ether", kHvEthernet, kEthLayout, 14);
  std::vector<HeaderField> eth_fields = {{"dst", 0, 48}, {"src", 48, 48}, {"type", 96, 16}};
  h.fields = eth_fields;
  g.headers.push_back(h);

  h = header("vlan", "Dot1Q", kHvVlan, kVlanLayout, 4);
  h.elements = kVlanElements;
  h.element_stride = kVlanStride;
  h.fields = {{"prio", 0, 3}, {"dei", 3, 1}, {"vlan", 4, 12}, {"type", 16, 16}};
  g.headers.push_back(h);

  std::vector<HeaderField> ipv4_fields = {{"version", 0, 4}, {"ihl", 4, 4},      {"tos", 8, 8},    {"len", 16, 16},
                                          {"id", 32, 16},    {"flags", 48, 3},   {"frag", 51, 13}, {"ttl", 64, 8},
                                          {"proto", 72, 8},  {"chksum", 80, 16}, {"src", 96, 32},  {"dst", 128, 32}};
  h = header("ipv4", "IP", kHvIpv4, kIpv4Layout, 60);
  h.fields = ipv4_fields;
  h.options_start = 20;
  h.options_len_field = "ihl";
  g.headers.push_back(h);

  std::vector<HeaderField> ipv6_fields = {{"version", 0, 4}, {"tc", 4, 8},    {"fl", 12, 20},   {"plen", 32, 16},
                                          {"nh", 48, 8},     {"hlim", 56, 8}, {"src", 64, 128}, {"dst", 192, 128}};
  h = header("ipv6", "IPv6", kHvIpv6, kIpv6Layout, 40);
  h.fields = ipv6_fields;
  g.headers.push_back(h);

  std::vector<HeaderField> tcp_fields = {{"sport", 0, 16},    {"dport", 16, 16},    {"seq", 32, 32},
                                         {"ack", 64, 32},     {"dataofs", 96, 4},   {"reserved", 100, 3},
                                         {"flags", 103, 9},   {"window", 112, 16},  {"chksum", 128, 16},
                                         {"urgptr", 144, 16}};
  h = header("tcp", "TCP", kHvTcp, kTcpLayout, 60);
  h.fields = tcp_fields;
  h.options_start = 20;
  h.options_len_field = "dataofs";
  g.headers.push_back(h);

  std::vector<HeaderField> udp_fields = {{"sport", 0, 16}, {"dport", 16, 16}, {"len", 32, 16}, {"chksum", 48, 16}};
  h = header("udp", "UDP", kHvUdp, kUdpLayout, 8);
  h.fields = udp_fields;
  g.headers.push_back(h);

  if (tunnels) {
    h = header("mpls", "MPLS", kHvMpls, kMplsLayout, 4);
    h.elements = kMplsElements;
    h.element_stride = kMplsStride;
    h.fields = {{"label", 0, 20}, {"cos", 20, 3}, {"s", 23, 1}, {"ttl", 24, 8}};
    g.headers.push_back(h);

    // The PHV keeps the last extension header of a chain, so only the valid
    // bit is compared.
    h = header("ipv6_hop", "IPv6ExtHdrHopByHop", kHvIpv6Ext, kIpv6ExtLayout, 8);
    g.headers.push_back(h);
    h = header("ipv6_dest", "IPv6ExtHdrDestOpt", kHvIpv6Ext, kIpv6ExtLayout, 8);
    g.headers.push_back(h);

    h = header("inner_ipv6_hop", "IPv6ExtHdrHopByHop", kHvIpv6Ext, kIpv6ExtLayout, 8, 1);
    g.headers.push_back(h);
    h = header("inner_ipv6_dest", "IPv6ExtHdrDestOpt", kHvIpv6Ext, kIpv6ExtLayout, 8, 1);
    g.headers.push_back(h);

    h = header("vxlan", "VXLAN", kHvVxlan, kVxlanLayout, 8);
    h.fields = {{"flags", 0, 8}, {"vni", 32, 24}};
    g.headers.push_back(h);

    h = header("geneve", "GENEVE", kHvGeneve, kGeneveLayout, 8);
    h.fields = {{"version", 0, 2}, {"optionlen", 2, 6}, {"proto", 16, 16}, {"vni", 32, 24}};
    g.headers.push_back(h);

    h = header("gre", "GRE", kHvGre, kGreLayout, 8);
    h.fields = {{"chksum_present", 0, 1}, {"key_present", 2, 1}, {"seqnum_present", 3, 1}, {"proto", 16, 16},
                {"key", 32, 32}};
    g.headers.push_back(h);

    h = header("inner_eth", "Ether", kHvInnerEth, kInnerEthLayout, 14, 1);
    h.fields = eth_fields;
    g.headers.push_back(h);
    h = header("inner_vlan", "Dot1Q", kHvInnerVlan, kInnerVlanLayout, 4, 1);
    h.fields = {{"prio", 0, 3}, {"dei", 3, 1}, {"vlan", 4, 12}, {"type", 16, 16}};
    g.headers.push_back(h);
    h = header("inner_ipv4", "IP", kHvInnerIpv4, kInnerIpv4Layout, 20, 1);
    h.fields = ipv4_fields;
    g.headers.push_back(h);
    h = header("inner_ipv6", "IPv6", kHvInnerIpv6, kInnerIpv6Layout, 40, 1);
    h.fields = ipv6_fields;
    g.headers.push_back(h);
    h = header("inner_tcp", "TCP", kHvInnerTcp, kInnerTcpLayout, 20, 1);
    h.fields = tcp_fields;
    g.headers.push_back(h);
    h = header("inner_udp", "UDP", kHvInnerUdp, kInnerUdpLayout, 8, 1);
    h.fields = udp_fields;
    g.headers.push_back(h);

    if (ptp) {
      std::vector<HeaderField> ptp_fields = {{"transportSpecific", 0, 4}, {"messageType", 4, 4},
                                             {"version", 12, 4},           {"messageLength", 16, 16},
                                             {"domainNumber", 32, 8},      {"flags", 48, 16},
                                             {"correctionField", 64, 64}};
      h = header("ptp", "PTP", kHvPtp, kPtpLayout, 16);
      h.fields = ptp_fields;
      g.headers.push_back(h);
      h = header("inner_ptp", "PTP", kHvPtp, kPtpLayout, 16, 1);
      h.fields = ptp_fields;
      g.headers.push_back(h);
    }

    g.tunnel_layers = {"VXLAN", "GENEVE", "GRE"};
    g.stop_layers = {"GENEVE", "IPv6ExtHdrHopByHop", "IPv6ExtHdrDestOpt"};
  }

  // DEPARSE PROGRAM
  // Slots follow wire order. The extension headers and GENEVE options have
  // none, because they always lie in the payload.
  g.deparse.template_source.assign(kTemplateBytes, -1);
  add_slot(g, kHvEthernet, 14, 0, phv_map(kEthLayout, 14));
  std::vector<int> tag = phv_map(kVlanLayout, 4);
  add_slot(g, kHvVlan, 4, 0, tag);
  for (int &b : tag) b += kVlanStride;
  add_slot(g, kHvVlan + 1, 4, 0, tag);
  if (tunnels) {
    std::vector<int> label = phv_map(kMplsLayout, 4);
    for (int e = 0; e < kMplsElements; e++) {
      add_slot(g, kHvMpls + e, 4, 0, label);
      for (int &b : label) b += kMplsStride;
    }
  }
  std::vector<int> ipv4_map = phv_map(kIpv4Layout, 60);
  add_slot(g, kHvIpv4, 60, 1, ipv4_map);
  length_by_field(g.deparse.slots.back(), ipv4_map[0], 0, 4);
  add_slot(g, kHvIpv6, 40, 3, phv_map(kIpv6Layout, 40));
  std::vector<int> tcp_map = phv_map(kTcpLayout, 60);
  add_slot(g, kHvTcp, 60, 6, tcp_map);
  length_by_field(g.deparse.slots.back(), tcp_map[12], 4, 4);
  add_slot(g, kHvUdp, 8, 5, phv_map(kUdpLayout, 8));
  if (tunnels) {
    add_slot(g, kHvVxlan, 8, 0, phv_map(kVxlanLayout, 8));
    add_slot(g, kHvGeneve, 8, 0, phv_map(kGeneveLayout, 8));
  }
  if (tunnels && !inner_mark) {
    std::vector<int> gre_map = phv_map(kGreLayout, 8);
    add_slot(g, kHvGre, 8, 0, gre_map);
    length_by_field(g.deparse.slots.back(), gre_map[0], 5, 1);
    g.deparse.slots.back().len_const = 4;
    add_slot(g, kHvInnerEth, 14, 0, phv_map(kInnerEthLayout, 14));
    add_slot(g, kHvInnerVlan, 4, 0, phv_map(kInnerVlanLayout, 4));
    std::vector<int> inner_ipv4_map = phv_map(kInnerIpv4Layout, 20);
    add_slot(g, kHvInnerIpv4, 20, 2, inner_ipv4_map);
    length_by_field(g.deparse.slots.back(), inner_ipv4_map[0], 0, 4);
    add_slot(g, kHvInnerIpv6, 40, 4, phv_map(kInnerIpv6Layout, 40));
    std::vector<int> inner_tcp_map = phv_map(kInnerTcpLayout, 20);
    add_slot(g, kHvInnerTcp, 20, 8, inner_tcp_map);
    length_by_field(g.deparse.slots.back(), inner_tcp_map[12], 4, 4);
    add_slot(g, kHvInnerUdp, 8, 7, phv_map(kInnerUdpLayout, 8));
  }
  if (ptp) add_slot(g, kHvPtp, 16, 9, phv_map(kPtpLayout, 16));
  return g;
}


// INT GRAPH
// Each header on the path to an INT stack comes in two forms, one after a
// DSCP of 0x17 and one without, because the L4 header decides only with the
// DSCP of the IP header ahead of it.
Graph make_int_graph() {
  Graph g;
  g.name = "int";
  g.start_state = kEth;
  g.vlan_limit = 0;
  g.mpls_limit = 0;
  const uint32_t v4_key_int = 5 | kIntDscp << 4;
  const uint32_t v6_key_int = (kIntDscp >> 2) | (kIntDscp & 3) << 4;

  // ETHERNET
  State eth = make_state("eth", kEth, key_field(12, 2));
  Action a;
  extract(a, kEthLayout, 0, 14);
  a.len_const = 14;
  a.hv_en = true;
  a.hv_idx = kHvEthernet;
  eth.transitions.push_back(on(0x0800, 0xFFFF, go(a, kIpv4)));
  eth.transitions.push_back(on(0x86DD, 0xFFFF, go(a, kIpv6)));
  eth.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(eth);

  // IP HEADERS OF ONE LEVEL
  // key bits 3:0 IHL and 9:4 DSCP for IPv4, bits 5:0 the DSCP split across
  // the first two bytes for IPv6
  KeyControl v4_key = key_bits(0, 0x0F);
  v4_key.bytes.push_back({1, 0xFC});
  KeyControl v6_key = key_bits(0, 0x0F);
  v6_key.bytes.push_back({1, 0xC0});
  KeyControl protocol = with_length(key_field(9, 1), 0, 0, 4);
  KeyControl data_offset = with_length(KeyControl(), 12, 4, 4);

  struct Level {
    int ipv4, ipv4_last, ipv4_last_int;
    int ipv6, ipv6_mid, ipv6_mid_int, ipv6_last, ipv6_last_int;
    int tcp, tcp_int, tcp_last, tcp_last_int, udp, udp_int;
    const Layout *ipv4_layout, *ipv6_layout, *tcp_layout, *udp_layout;
    int hv_ipv4, hv_ipv6, hv_tcp, hv_udp;
    int kind_ipv4, kind_ipv6, kind_tcp, kind_udp;
    const char *prefix;
  };
  const Level levels[2] = {
      {kIpv4, kIpv4Fixed, kIntIpv4Fixed, kIpv6, kIpv6Mid, kIntIpv6Mid, kIpv6Last, kIntIpv6Last, kTcp, kIntTcp,
       kTcpFixed, kIntTcpFixed, kUdp, kIntUdp, &kIpv4Layout, &kIpv6Layout, &kTcpLayout, &kUdpLayout, kHvIpv4,
       kHvIpv6, kHvTcp, kHvUdp, 1, 3, 6, 5, ""},
      {kInnerIpv4, kInnerIpv4Last, kIntInnerIpv4Last, kInnerIpv6, kInnerIpv6Mid, kIntInnerIpv6Mid, kInnerIpv6Last,
       kIntInnerIpv6Last, kInnerTcp, kIntInnerTcp, kInnerTcpLast, kIntInnerTcpLast, kInnerUdp, kIntInnerUdp,
       &kInnerIpv4Layout, &kInnerIpv6Layout, &kInnerTcpLayout, &kInnerUdpLayout, kHvInnerIpv4, kHvInnerIpv6,
       kHvInnerTcp, kHvInnerUdp, 2, 4, 8, 7, "inner_"},
  };

  for (int v = 0; v < 2; v++) {
    const Level &l = levels[v];
    std::string p = l.prefix;

    State ipv4 = make_state(p + "ipv4", l.ipv4, v4_key);
    a = Action();
    extract(a, *l.ipv4_layout, 0, 16);
    a.csum_kind = l.kind_ipv4;
    a.v4_verify = true;
    ipv4.transitions.push_back(on(v4_key_int, 0x3FF, go(a, l.ipv4_last_int)));
    ipv4.transitions.push_back(on(5, 0xF, go(a, l.ipv4_last)));
    if (v == 0) {
      // Options only outside a tunnel, the second part of each of its two
      // forms keyed by the DSCP alone
      ipv4.transitions.push_back(on(kIntDscp << 4, 0x3F0, go(a, kIntIpv4Opt1)));
      ipv4.transitions.push_back(on(0, 0, go(a, kIpv4Opt1)));
    } else {
      ipv4.transitions.push_back(on(0, 0, done(Action())));
    }
    g.states.push_back(ipv4);

    if (v == 0) {
      for (int marked = 0; marked < 2; marked++) {
        const char *tag = marked ? "_int" : "";
        int first = marked ? kIntIpv4Opt1 : kIpv4Opt1;
        int second = marked ? kIntIpv4Opt2 : kIpv4Opt2;
        int third = marked ? kIntIpv4Opt3 : kIpv4Opt3;
        State opt1 = make_state(std::string("ipv4_opt1") + tag, first, KeyControl());
        a = Action();
        extract(a, kIpv4Layout, 16, 32);
        opt1.transitions.push_back(on(0, 0, go(a, second)));
        g.states.push_back(opt1);
        State opt2 = make_state(std::string("ipv4_opt2") + tag, second, KeyControl());
        a = Action();
        extract(a, kIpv4Layout, 32, 48);
        opt2.transitions.push_back(on(0, 0, go(a, third)));
        g.states.push_back(opt2);
        State opt3 = make_state(std::string("ipv4_opt3") + tag, third, protocol);
        a = Action();
        extract(a, kIpv4Layout, 48, 60);
        a.len_mode = 2;
        a.hv_en = true;
        a.hv_idx = kHvIpv4;
        opt3.transitions.push_back(on(6, 0xFF, go(a, marked ? l.tcp_int : l.tcp)));
        opt3.transitions.push_back(on(17, 0xFF, go(a, marked ? l.udp_int : l.udp)));
        opt3.transitions.push_back(on(0, 0, done(a)));
        g.states.push_back(opt3);
      }
    }

    for (int marked = 0; marked < 2; marked++) {
      State last = make_state(p + (marked ? "ipv4_last_int" : "ipv4_last"), marked ? l.ipv4_last_int : l.ipv4_last,
                              protocol);
      a = Action();
      extract(a, *l.ipv4_layout, 16, 20);
      a.len_mode = 2;
      a.hv_en = true;
      a.hv_idx = l.hv_ipv4;
      last.transitions.push_back(on(6, 0xFF, go(a, marked ? l.tcp_int : l.tcp)));
      last.transitions.push_back(on(17, 0xFF, go(a, marked ? l.udp_int : l.udp)));
      last.transitions.push_back(on(0, 0, done(a)));
      g.states.push_back(last);
    }

    State ipv6 = make_state(p + "ipv6", l.ipv6, v6_key);
    a = Action();
    extract(a, *l.ipv6_layout, 0, 16);
    a.csum_kind = l.kind_ipv6;
    ipv6.transitions.push_back(on(v6_key_int, 0x3F, go(a, l.ipv6_mid_int)));
    ipv6.transitions.push_back(on(0, 0, go(a, l.ipv6_mid)));
    g.states.push_back(ipv6);

    for (int marked = 0; marked < 2; marked++) {
      State mid = make_state(p + (marked ? "ipv6_mid_int" : "ipv6_mid"), marked ? l.ipv6_mid_int : l.ipv6_mid,
                             KeyControl());
      a = Action();
      extract(a, *l.ipv6_layout, 16, 32);
      mid.transitions.push_back(on(0, 0, go(a, marked ? l.ipv6_last_int : l.ipv6_last)));
      g.states.push_back(mid);

      State last = make_state(p + (marked ? "ipv6_last_int" : "ipv6_last"), marked ? l.ipv6_last_int : l.ipv6_last,
                              key_field(6, 1));
      a = Action();
      extract(a, *l.ipv6_layout, 32, 40);
      a.len_const = 40;
      a.hv_en = true;
      a.hv_idx = l.hv_ipv6;
      last.transitions.push_back(on(6, 0xFF, go(a, marked ? l.tcp_int : l.tcp)));
      last.transitions.push_back(on(17, 0xFF, go(a, marked ? l.udp_int : l.udp)));
      last.transitions.push_back(on(0, 0, done(a)));
      g.states.push_back(last);
    }

    // TCP without options, its second part going on to INT after a marked DSCP
    for (int marked = 0; marked < 2; marked++) {
      State tcp = make_state(p + (marked ? "tcp_int" : "tcp"), marked ? l.tcp_int : l.tcp, key_bits(12, 0xF0));
      a = Action();
      extract(a, *l.tcp_layout, 0, 16);
      a.csum_kind = l.kind_tcp;
      tcp.transitions.push_back(on(5, 0xF, go(a, marked ? l.tcp_last_int : l.tcp_last)));
      if (v == 0) tcp.transitions.push_back(on(0, 0, go(a, marked ? kIntTcpOpt1 : kTcpOpt1)));
      else tcp.transitions.push_back(on(0, 0, done(Action())));
      g.states.push_back(tcp);

      if (v == 0) {
        const char *tag = marked ? "_int" : "";
        int first = marked ? kIntTcpOpt1 : kTcpOpt1;
        int second = marked ? kIntTcpOpt2 : kTcpOpt2;
        int third = marked ? kIntTcpOpt3 : kTcpOpt3;
        State opt1 = make_state(std::string("tcp_opt1") + tag, first, KeyControl());
        a = Action();
        extract(a, kTcpLayout, 16, 32);
        opt1.transitions.push_back(on(0, 0, go(a, second)));
        g.states.push_back(opt1);
        State opt2 = make_state(std::string("tcp_opt2") + tag, second, KeyControl());
        a = Action();
        extract(a, kTcpLayout, 32, 48);
        opt2.transitions.push_back(on(0, 0, go(a, third)));
        g.states.push_back(opt2);
        State opt3 = make_state(std::string("tcp_opt3") + tag, third, data_offset);
        a = Action();
        extract(a, kTcpLayout, 48, 60);
        a.len_mode = 2;
        a.hv_en = true;
        a.hv_idx = kHvTcp;
        opt3.transitions.push_back(on(0, 0, marked ? go(a, kInt) : done(a)));
        g.states.push_back(opt3);
      }

      State last = make_state(p + (marked ? "tcp_last_int" : "tcp_last"), marked ? l.tcp_last_int : l.tcp_last,
                              data_offset);
      a = Action();
      extract(a, *l.tcp_layout, 16, 20);
      a.len_mode = 2;
      a.hv_en = true;
      a.hv_idx = l.hv_tcp;
      last.transitions.push_back(on(0, 0, marked ? go(a, kInt) : done(a)));
      g.states.push_back(last);
    }

    // UDP: the tunnels at the outer level, INT by port or after a marked DSCP
    for (int marked = 0; marked < 2; marked++) {
      State udp = make_state(p + (marked ? "udp_int" : "udp"), marked ? l.udp_int : l.udp, key_field(2, 2));
      a = Action();
      extract(a, *l.udp_layout, 0, 8);
      a.len_const = 8;
      a.csum_kind = l.kind_udp;
      a.hv_en = true;
      a.hv_idx = l.hv_udp;
      if (v == 0) {
        udp.transitions.push_back(on(4789, 0xFFFF, go(a, kVxlan)));
        udp.transitions.push_back(on(6081, 0xFFFF, go(a, kGeneve)));
      }
      udp.transitions.push_back(on(kIntUdpPort, 0xFFFF, go(a, kInt)));
      udp.transitions.push_back(on(0, 0, marked ? go(a, kInt) : done(a)));
      g.states.push_back(udp);
    }
  }

  // TUNNELS
  State vxlan = make_state("vxlan", kVxlan, KeyControl());
  a = Action();
  extract(a, kVxlanLayout, 0, 8);
  a.len_const = 8;
  a.hv_en = true;
  a.hv_idx = kHvVxlan;
  vxlan.transitions.push_back(on(0, 0, go(a, kInnerEth)));
  g.states.push_back(vxlan);

  // GENEVE with up to 8 bytes of options, extracted with the fixed header.
  // Longer options end the parse after the fixed header with the mark there.
  KeyControl geneve_key = with_length(key_field(2, 2), 0, 0, 6);
  geneve_key.bytes.push_back({0, 0x3F});
  State geneve = make_state("geneve", kGeneve, geneve_key);
  for (int words = 0; words <= 2; words++) {
    a = Action();
    extract(a, kIntGeneveLayout, 0, 8 + 4 * words);
    a.len_mode = 2;
    a.len_const = 8;
    a.hv_en = true;
    a.hv_idx = kHvGeneve;
    geneve.transitions.push_back(on(0x6558u | static_cast<uint32_t>(words) << 16, 0x3FFFFF, go(a, kInnerEth)));
  }
  a = Action();
  extract(a, kIntGeneveLayout, 0, 8);
  a.len_mode = 2;
  a.len_const = 8;
  a.hv_en = true;
  a.hv_idx = kHvGeneve;
  a.mark_en = true;
  a.mark_const = 8;
  geneve.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(geneve);

  State inner_eth = make_state("inner_eth", kInnerEth, key_field(12, 2));
  a = Action();
  extract(a, kInnerEthLayout, 0, 14);
  a.len_const = 14;
  a.hv_en = true;
  a.hv_idx = kHvInnerEth;
  inner_eth.transitions.push_back(on(0x0800, 0xFFFF, go(a, kInnerIpv4)));
  inner_eth.transitions.push_back(on(0x86DD, 0xFFFF, go(a, kInnerIpv6)));
  inner_eth.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(inner_eth);

  // INT
  // Shim type 1 is INT-MD. The stack after the INT-MD header stays in the body.
  State int_state = make_state("int", kInt, key_bits(0, 0xF0));
  a = Action();
  extract(a, kIntLayout, 0, kIntHeaderBytes);
  a.len_const = kIntHeaderBytes;
  a.hv_en = true;
  a.hv_idx = kHvInt;
  a.mark_en = true;
  a.mark_const = kIntHeaderBytes;
  int_state.transitions.push_back(on(1, 0xF, done(a)));
  int_state.transitions.push_back(on(0, 0, done(Action())));
  g.states.push_back(int_state);

  // FIELD TABLE
  std::vector<HeaderField> eth_fields = {{"dst", 0, 48}, {"src", 48, 48}, {"type", 96, 16}};
  std::vector<HeaderField> ipv4_fields = {{"version", 0, 4}, {"ihl", 4, 4},      {"tos", 8, 8},    {"len", 16, 16},
                                          {"id", 32, 16},    {"flags", 48, 3},   {"frag", 51, 13}, {"ttl", 64, 8},
                                          {"proto", 72, 8},  {"chksum", 80, 16}, {"src", 96, 32},  {"dst", 128, 32}};
  std::vector<HeaderField> ipv6_fields = {{"version", 0, 4}, {"tc", 4, 8},    {"fl", 12, 20},   {"plen", 32, 16},
                                          {"nh", 48, 8},     {"hlim", 56, 8}, {"src", 64, 128}, {"dst", 192, 128}};
  std::vector<HeaderField> tcp_fields = {{"sport", 0, 16},    {"dport", 16, 16},    {"seq", 32, 32},
                                         {"ack", 64, 32},     {"dataofs", 96, 4},   {"reserved", 100, 3},
                                         {"flags", 103, 9},   {"window", 112, 16},  {"chksum", 128, 16},
                                         {"urgptr", 144, 16}};
  std::vector<HeaderField> udp_fields = {{"sport", 0, 16}, {"dport", 16, 16}, {"len", 32, 16}, {"chksum", 48, 16}};
  std::vector<HeaderField> shim_fields = {{"type", 0, 4}, {"npt", 4, 2}, {"res1", 6, 2}, {"length", 8, 8},
                                          {"info", 16, 16}};
  std::vector<HeaderField> md_fields = {{"ver", 0, 4},      {"d", 4, 1},        {"e", 5, 1},
                                        {"m", 6, 1},        {"res", 7, 12},     {"hop_ml", 19, 5},
                                        {"rhc", 24, 8},     {"bitmap", 32, 16}, {"ds_id", 48, 16},
                                        {"ds_instr", 64, 16}, {"ds_flags", 80, 16}};

  HeaderInfo h = header("eth", "Ether", kHvEthernet, kEthLayout, 14);
  h.fields = eth_fields;
  g.headers.push_back(h);
  h = header("ipv4", "IP", kHvIpv4, kIpv4Layout, 60);
  h.fields = ipv4_fields;
  h.options_start = 20;
  h.options_len_field = "ihl";
  g.headers.push_back(h);
  h = header("ipv6", "IPv6", kHvIpv6, kIpv6Layout, 40);
  h.fields = ipv6_fields;
  g.headers.push_back(h);
  h = header("tcp", "TCP", kHvTcp, kTcpLayout, 60);
  h.fields = tcp_fields;
  h.options_start = 20;
  h.options_len_field = "dataofs";
  g.headers.push_back(h);
  h = header("udp", "UDP", kHvUdp, kUdpLayout, 8);
  h.fields = udp_fields;
  g.headers.push_back(h);
  h = header("vxlan", "VXLAN", kHvVxlan, kVxlanLayout, 8);
  h.fields = {{"flags", 0, 8}, {"vni", 32, 24}};
  g.headers.push_back(h);
  h = header("geneve", "GENEVE", kHvGeneve, kIntGeneveLayout, 16);
  h.fields = {{"version", 0, 2}, {"optionlen", 2, 6}, {"proto", 16, 16}, {"vni", 32, 24}};
  g.headers.push_back(h);
  h = header("inner_eth", "Ether", kHvInnerEth, kInnerEthLayout, 14, 1);
  h.fields = eth_fields;
  g.headers.push_back(h);
  h = header("inner_ipv4", "IP", kHvInnerIpv4, kInnerIpv4Layout, 20, 1);
  h.fields = ipv4_fields;
  g.headers.push_back(h);
  h = header("inner_ipv6", "IPv6", kHvInnerIpv6, kInnerIpv6Layout, 40, 1);
  h.fields = ipv6_fields;
  g.headers.push_back(h);
  h = header("inner_tcp", "TCP", kHvInnerTcp, kInnerTcpLayout, 20, 1);
  h.fields = tcp_fields;
  g.headers.push_back(h);
  h = header("inner_udp", "UDP", kHvInnerUdp, kInnerUdpLayout, 8, 1);
  h.fields = udp_fields;
  g.headers.push_back(h);
  for (int level = 0; level < 2; level++) {
    std::string p = level ? "inner_" : "";
    h = header(p + "int_shim", "INTShim", kHvInt, kIntShimLayout, 4, level);
    h.fields = shim_fields;
    g.headers.push_back(h);
    h = header(p + "int_md", "INTMD", kHvInt, kIntMdLayout, 12, level);
    h.fields = md_fields;
    g.headers.push_back(h);
  }
  g.tunnel_layers = {"VXLAN", "GENEVE"};
  g.stop_layers = {"GENEVE"};

  // DEPARSE PROGRAM
  g.deparse.template_source.assign(kTemplateBytes, -1);
  add_slot(g, kHvEthernet, 14, 0, phv_map(kEthLayout, 14));
  std::vector<int> ipv4_map = phv_map(kIpv4Layout, 60);
  add_slot(g, kHvIpv4, 60, 1, ipv4_map);
  length_by_field(g.deparse.slots.back(), ipv4_map[0], 0, 4);
  add_slot(g, kHvIpv6, 40, 3, phv_map(kIpv6Layout, 40));
  std::vector<int> tcp_map = phv_map(kTcpLayout, 60);
  add_slot(g, kHvTcp, 60, 6, tcp_map);
  length_by_field(g.deparse.slots.back(), tcp_map[12], 4, 4);
  add_slot(g, kHvUdp, 8, 5, phv_map(kUdpLayout, 8));
  add_slot(g, kHvVxlan, 8, 0, phv_map(kVxlanLayout, 8));
  std::vector<int> geneve_map = phv_map(kIntGeneveLayout, 16);
  add_slot(g, kHvGeneve, 16, 0, geneve_map);
  length_by_field(g.deparse.slots.back(), geneve_map[0], 0, 6);
  g.deparse.slots.back().len_const = 8;
  add_slot(g, kHvInnerEth, 14, 0, phv_map(kInnerEthLayout, 14));
  std::vector<int> inner_ipv4_map = phv_map(kInnerIpv4Layout, 20);
  add_slot(g, kHvInnerIpv4, 20, 2, inner_ipv4_map);
  length_by_field(g.deparse.slots.back(), inner_ipv4_map[0], 0, 4);
  add_slot(g, kHvInnerIpv6, 40, 4, phv_map(kInnerIpv6Layout, 40));
  std::vector<int> inner_tcp_map = phv_map(kInnerTcpLayout, 20);
  add_slot(g, kHvInnerTcp, 20, 8, inner_tcp_map);
  length_by_field(g.deparse.slots.back(), inner_tcp_map[12], 4, 4);
  add_slot(g, kHvInnerUdp, 8, 7, phv_map(kInnerUdpLayout, 8));
  add_slot(g, kHvInt, kIntHeaderBytes, 0, phv_map(kIntLayout, kIntHeaderBytes));
  for (int f = 0; f < kIntFields; f++) {
    std::vector<int> map;
    for (int i = 0; i < kIntFieldBytes[f]; i++) map.push_back(kIntFieldPhv[f] + i);
    int kind = f == kIntLatencyField ? 10 : f == kIntStampField ? 11 : 0;
    add_slot(g, kHvIntField + f, kIntFieldBytes[f], kind, map);
  }
  return g;
}

}  // namespace

int int_field_phv(int field) { return kIntFieldPhv[field]; }

int int_header_phv() { return 1 * kSliceBytes + 16; }

Graph fixed_graph() { return make_graph(false, false); }

Graph tunnel_graph() { return make_graph(true, false); }

Graph tunnel_mark_graph() { return make_graph(true, true); }

Graph ptp_graph() { return make_graph(true, false, true); }

Graph int_graph() { return make_int_graph(); }

}  // namespace ppu
