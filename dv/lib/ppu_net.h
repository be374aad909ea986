#ifndef PPU_NET_H
#define PPU_NET_H

#include <cstdint>
#include <vector>

namespace ppu {

// Control words are plain bit vectors, bit i of the word is element i.
using Bits = std::vector<uint8_t>;

// NETWORK SHAPES
// A network is a list of column dimensions over N ports. Control bit
// c * N/2 + j drives switch j of column c, and column 0 acts first.
struct NetShape {
  int ports;
  std::vector<int> dims;
  int control_bits() const { return static_cast<int>(dims.size()) * ports / 2; }
};

NetShape key_ibfly_shape();     // 64 bit ports, dimensions 0..5
NetShape xtr_benes_shape();     // 64 byte ports, dimensions 5..0..5
NetShape dprs_benes_shape();    // 512 byte ports, dimensions 8..0..8
NetShape benes_shape(int log2_ports);

// EVALUATION
// Returns, for every output port, the input port whose value arrives there.
std::vector<int> net_eval(const NetShape &shape, const Bits &control);

// ROUTING
// Inverse butterfly control that gathers the set bits of select (64 bits), in
// ascending order, into output bits 0 and up. Outputs above the count are free.
Bits ibfly_gather(uint64_t select);

// Looping algorithm on a Benes network of 2^log2_ports ports. source[j] is
// the input wanted at output j, or -1 when the output is free. Inputs that
// appear twice cannot be routed, and the call returns false.
bool benes_route(int log2_ports, const std::vector<int> &source, Bits &control);

// Software extract used by the reference model (independent of any network).
uint64_t pext64(uint64_t value, uint64_t select);

// SELF-TEST
// Returns the number of failures over count random cases.
int net_selftest(uint32_t seed, int count);

}  // namespace ppu

#endif
