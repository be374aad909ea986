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
};

// Ethernet, 802.1Q and QinQ (two tags), IPv4 with options, IPv6, TCP with
// options and UDP, with a deparse program that emits every parsed header.
Graph fixed_graph();

}  // namespace ppu

#endif
