#include "ppu_graph.h"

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

constexpr int kVlanElements = 2;
constexpr int kVlanStride = 4;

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
};

State make_state(const std::string &name, int id, const KeyControl &kctl) {
  State s;
  s.name = name;
  s.id = id;
  s.kctl = kctl;
  return s;
}

// Ethertype and IP protocol branches shared by several states
void ethertype_branches(State &s, const Action &a) {
  s.transitions.push_back(on(0x8100, 0xFFFF, go(a, kVlan)));
  s.transitions.push_back(on(0x88A8, 0xFFFF, go(a, kVlan)));
  s.transitions.push_back(on(0x0800, 0xFFFF, go(a, kIpv4)));
  s.transitions.push_back(on(0x86DD, 0xFFFF, go(a, kIpv6)));
  s.transitions.push_back(on(0, 0, done(a)));
}

void protocol_branches(State &s, const Action &a) {
  s.transitions.push_back(on(6, 0xFF, go(a, kTcp)));
  s.transitions.push_back(on(17, 0xFF, go(a, kUdp)));
  s.transitions.push_back(on(0, 0, done(a)));
}

// HEADER TABLE
HeaderInfo header(const std::string &name, const std::string &layer, int hv, const Layout &layout, int length) {
  HeaderInfo h;
  h.name = name;
  h.layer = layer;
  h.hv_idx = hv;
  h.phv_byte = phv_map(layout, length);
  return h;
}

// DEPARSE
void add_slot(Graph &g, int hv, int pos, int cap, int csum_kind, const std::vector<int> &map) {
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

}  // namespace

Graph fixed_graph() {
  Graph g;
  g.name = "fixed";
  g.start_state = kEth;
  g.vlan_limit = kVlanElements;
  g.mpls_limit = 0;

  // ETHERNET
  State eth = make_state("eth", kEth, key_field(12, 2));
  Action a;
  extract(a, kEthLayout, 0, 14);
  a.len_const = 14;
  a.hv_en = true;
  a.hv_idx = kHvEthernet;
  ethertype_branches(eth, a);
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
  ethertype_branches(vlan, a);
  g.states.push_back(vlan);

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
  ipv4.transitions.push_back(on(0, 0, go(a, kIpv4Opt1)));
  g.states.push_back(ipv4);

  KeyControl protocol = with_length(key_field(9, 1), 0, 0, 4);
  Action last;
  last.len_mode = 2;
  last.hv_en = true;
  last.hv_idx = kHvIpv4;

  State ipv4_fixed = make_state("ipv4_fixed", kIpv4Fixed, protocol);
  a = last;
  extract(a, kIpv4Layout, 16, 20);
  protocol_branches(ipv4_fixed, a);
  g.states.push_back(ipv4_fixed);

  State ipv4_opt1 = make_state("ipv4_opt1", kIpv4Opt1, KeyControl());
  a = Action();
  extract(a, kIpv4Layout, 16, 32);
  ipv4_opt1.transitions.push_back(on(0, 0, go(a, kIpv4Opt2)));
  g.states.push_back(ipv4_opt1);

  State ipv4_opt2 = make_state("ipv4_opt2", kIpv4Opt2, KeyControl());
  a = Action();
  extract(a, kIpv4Layout, 32, 48);
  ipv4_opt2.transitions.push_back(on(0, 0, go(a, kIpv4Opt3)));
  g.states.push_back(ipv4_opt2);

  State ipv4_opt3 = make_state("ipv4_opt3", kIpv4Opt3, protocol);
  a = last;
  extract(a, kIpv4Layout, 48, 60);
  protocol_branches(ipv4_opt3, a);
  g.states.push_back(ipv4_opt3);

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
  protocol_branches(ipv6_last, a);
  g.states.push_back(ipv6_last);

  // TCP
  State tcp = make_state("tcp", kTcp, key_bits(12, 0xF0));
  a = Action();
  extract(a, kTcpLayout, 0, 16);
  a.csum_kind = 6;
  tcp.transitions.push_back(on(5, 0xF, go(a, kTcpFixed)));
  tcp.transitions.push_back(on(0, 0, go(a, kTcpOpt1)));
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
  g.states.push_back(tcp_opt1);

  State tcp_opt2 = make_state("tcp_opt2", kTcpOpt2, KeyControl());
  a = Action();
  extract(a, kTcpLayout, 32, 48);
  tcp_opt2.transitions.push_back(on(0, 0, go(a, kTcpOpt3)));
  g.states.push_back(tcp_opt2);

  State tcp_opt3 = make_state("tcp_opt3", kTcpOpt3, data_offset);
  a = last;
  extract(a, kTcpLayout, 48, 60);
  tcp_opt3.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(tcp_opt3);

  // UDP
  State udp = make_state("udp", kUdp, KeyControl());
  a = Action();
  extract(a, kUdpLayout, 0, 8);
  a.len_const = 8;
  a.csum_kind = 5;
  a.hv_en = true;
  a.hv_idx = kHvUdp;
  udp.transitions.push_back(on(0, 0, done(a)));
  g.states.push_back(udp);

  // FIELD TABLE
  HeaderInfo h = header("eth", "Ether", kHvEthernet, kEthLayout, 14);
  h.fields = {{"dst", 0, 48}, {"src", 48, 48}, {"type", 96, 16}};
  g.headers.push_back(h);

  h = header("vlan", "Dot1Q", kHvVlan, kVlanLayout, 4);
  h.elements = kVlanElements;
  h.element_stride = kVlanStride;
  h.fields = {{"prio", 0, 3}, {"dei", 3, 1}, {"vlan", 4, 12}, {"type", 16, 16}};
  g.headers.push_back(h);

  h = header("ipv4", "IP", kHvIpv4, kIpv4Layout, 60);
  h.fields = {{"version", 0, 4}, {"ihl", 4, 4},    {"tos", 8, 8},     {"len", 16, 16},
              {"id", 32, 16},    {"flags", 48, 3}, {"frag", 51, 13},  {"ttl", 64, 8},
              {"proto", 72, 8},  {"chksum", 80, 16}, {"src", 96, 32}, {"dst", 128, 32}};
  h.options_start = 20;
  h.options_len_field = "ihl";
  g.headers.push_back(h);

  h = header("ipv6", "IPv6", kHvIpv6, kIpv6Layout, 40);
  h.fields = {{"version", 0, 4}, {"tc", 4, 8},    {"fl", 12, 20},    {"plen", 32, 16},
              {"nh", 48, 8},     {"hlim", 56, 8}, {"src", 64, 128},  {"dst", 192, 128}};
  g.headers.push_back(h);

  h = header("tcp", "TCP", kHvTcp, kTcpLayout, 60);
  h.fields = {{"sport", 0, 16},   {"dport", 16, 16},   {"seq", 32, 32},     {"ack", 64, 32},
              {"dataofs", 96, 4}, {"reserved", 100, 3}, {"flags", 103, 9},   {"window", 112, 16},
              {"chksum", 128, 16}, {"urgptr", 144, 16}};
  h.options_start = 20;
  h.options_len_field = "dataofs";
  g.headers.push_back(h);

  h = header("udp", "UDP", kHvUdp, kUdpLayout, 8);
  h.fields = {{"sport", 0, 16}, {"dport", 16, 16}, {"len", 32, 16}, {"chksum", 48, 16}};
  g.headers.push_back(h);

  // DEPARSE PROGRAM
  // Template order: Ethernet 0, tags 14 and 18, IPv4 22, IPv6 82, TCP 122, UDP 182
  g.deparse.template_source.assign(kTemplateBytes, -1);
  add_slot(g, kHvEthernet, 0, 14, 0, phv_map(kEthLayout, 14));
  std::vector<int> tag = phv_map(kVlanLayout, 4);
  add_slot(g, kHvVlan, 14, 4, 0, tag);
  for (int &b : tag) b += kVlanStride;
  add_slot(g, kHvVlan + 1, 18, 4, 0, tag);
  std::vector<int> ipv4_map = phv_map(kIpv4Layout, 60);
  add_slot(g, kHvIpv4, 22, 60, 1, ipv4_map);
  length_by_field(g.deparse.slots.back(), ipv4_map[0], 0, 4);
  add_slot(g, kHvIpv6, 82, 40, 3, phv_map(kIpv6Layout, 40));
  std::vector<int> tcp_map = phv_map(kTcpLayout, 60);
  add_slot(g, kHvTcp, 122, 60, 6, tcp_map);
  length_by_field(g.deparse.slots.back(), tcp_map[12], 4, 4);
  add_slot(g, kHvUdp, 182, 8, 5, phv_map(kUdpLayout, 8));
  return g;
}

}  // namespace ppu
