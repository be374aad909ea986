#include "ppu_net.h"

#include <cstdio>

#include "ppu_util.h"

namespace ppu {

// SHAPES

NetShape key_ibfly_shape() { return NetShape{64, {0, 1, 2, 3, 4, 5}}; }

NetShape benes_shape(int log2_ports) {
  NetShape shape{1 << log2_ports, {}};
  for (int d = log2_ports - 1; d >= 0; d--) shape.dims.push_back(d);
  for (int d = 1; d < log2_ports; d++) shape.dims.push_back(d);
  return shape;
}

NetShape xtr_benes_shape() { return benes_shape(6); }
NetShape dprs_benes_shape() { return benes_shape(9); }

static int switch_index(int p0, int d) { return ((p0 >> (d + 1)) << d) | (p0 & ((1 << d) - 1)); }

static void set_switch(Bits &control, int ports, int column, int d, int p0, bool swap) {
  control[column * ports / 2 + switch_index(p0, d)] = swap ? 1 : 0;
}

// EVALUATION

std::vector<int> net_eval(const NetShape &shape, const Bits &control) {
  std::vector<int> at(shape.ports);
  for (int p = 0; p < shape.ports; p++) at[p] = p;
  int half = shape.ports / 2;
  for (size_t c = 0; c < shape.dims.size(); c++) {
    int d = shape.dims[c];
    for (int j = 0; j < half; j++) {
      if (!control[c * half + j]) continue;
      int p0 = ((j >> d) << (d + 1)) | (j & ((1 << d) - 1));
      int p1 = p0 | (1 << d);
      std::swap(at[p0], at[p1]);
    }
  }
  return at;
}

// GATHER
// Each block of 2^L ports leaves its selected bits in order, starting at
// local position rotate. The two halves are solved with the rotations that
// make their bits meet, and the last column moves each bit into its half.

static void gather_block(Bits &control, int base, int level, const std::vector<int> &bits, int rotate) {
  if (level == 0) return;
  int half = 1 << (level - 1);
  std::vector<int> lower, upper;
  for (int b : bits) (b < base + half ? lower : upper).push_back(b);
  int lower_count = static_cast<int>(lower.size());
  gather_block(control, base, level - 1, lower, rotate % half);
  gather_block(control, base + half, level - 1, upper, (rotate + lower_count) % half);
  for (int k = 0; k < static_cast<int>(bits.size()); k++) {
    int target = (rotate + k) % (2 * half);
    bool from_upper = k >= lower_count;
    bool to_upper = target >= half;
    if (from_upper != to_upper) set_switch(control, 64, level - 1, level - 1, base + target % half, true);
  }
}

Bits ibfly_gather(uint64_t select) {
  Bits control(key_ibfly_shape().control_bits(), 0);
  std::vector<int> bits;
  for (int i = 0; i < 64; i++)
    if ((select >> i) & 1) bits.push_back(i);
  gather_block(control, 0, 6, bits, 0);
  return control;
}

uint64_t pext64(uint64_t value, uint64_t select) {
  uint64_t out = 0;
  int k = 0;
  for (int i = 0; i < 64; i++) {
    if (!((select >> i) & 1)) continue;
    out |= ((value >> i) & 1) << k;
    k++;
  }
  return out;
}

// LOOPING ALGORITHM
// A sub-network of 2^L ports at base uses columns n-L to n+L-2. Its first
// column splits by bit L-1 into two sub-networks of half the size.

static void route_block(Bits &control, int n, int level, int base, const std::vector<int> &dest) {
  int ports = 1 << n;
  int first = n - level;
  int last = n + level - 2;
  int d = level - 1;
  if (level == 1) {
    set_switch(control, ports, first, 0, base, dest[0] == 1);
    return;
  }

  int half = 1 << d;
  std::vector<int> source(2 * half);
  for (int i = 0; i < 2 * half; i++) source[dest[i]] = i;

  // two-colour the inputs, one of each switch pair per sub-network
  std::vector<int> subnet(2 * half, -1);
  for (int start = 0; start < half; start++) {
    if (subnet[start] >= 0) continue;
    int input = start;
    while (subnet[input] < 0) {
      subnet[input] = 0;
      int other = source[dest[input] ^ half];
      subnet[other] = 1;
      input = other ^ half;
    }
  }

  for (int s = 0; s < half; s++) set_switch(control, ports, first, d, base + s, subnet[s] == 1);
  for (int k = 0; k < half; k++) set_switch(control, ports, last, d, base + k, subnet[source[k]] == 1);

  std::vector<int> upper_dest(half), lower_dest(half);
  for (int i = 0; i < 2 * half; i++) {
    std::vector<int> &sub = subnet[i] ? lower_dest : upper_dest;
    sub[i & (half - 1)] = dest[i] & (half - 1);
  }
  route_block(control, n, level - 1, base, upper_dest);
  route_block(control, n, level - 1, base + half, lower_dest);
}

bool benes_route(int log2_ports, const std::vector<int> &source, Bits &control) {
  int ports = 1 << log2_ports;
  control.assign(benes_shape(log2_ports).control_bits(), 0);
  if (static_cast<int>(source.size()) > ports) return false;

  // complete the partial mapping with the free inputs in order
  std::vector<int> dest(ports, -1);
  std::vector<uint8_t> used(ports, 0);
  for (size_t j = 0; j < source.size(); j++) {
    int s = source[j];
    if (s < 0) continue;
    if (s >= ports || dest[s] >= 0) return false;
    dest[s] = static_cast<int>(j);
    used[j] = 1;
  }
  int free_output = 0;
  for (int i = 0; i < ports; i++) {
    if (dest[i] >= 0) continue;
    while (used[free_output]) free_output++;
    dest[i] = free_output;
    used[free_output] = 1;
  }

  route_block(control, log2_ports, log2_ports, 0, dest);
  return true;
}

// SELF-TEST

static int check_spot_cases() {
  int failures = 0;

  // ibfly column 0 switch 0 exchanges bits 0 and 1
  Bits control(key_ibfly_shape().control_bits(), 0);
  control[0] = 1;
  std::vector<int> out = net_eval(key_ibfly_shape(), control);
  if (out[0] != 1 || out[1] != 0 || out[2] != 2) failures++;

  // ibfly column 5 switch 3 exchanges bits 3 and 35
  control.assign(control.size(), 0);
  control[5 * 32 + 3] = 1;
  out = net_eval(key_ibfly_shape(), control);
  if (out[3] != 35 || out[35] != 3) failures++;

  // Benes column 0 has dimension 5, switch 1 pairs ports 1 and 33
  control.assign(xtr_benes_shape().control_bits(), 0);
  control[1] = 1;
  out = net_eval(xtr_benes_shape(), control);
  if (out[1] != 33 || out[33] != 1) failures++;

  // Benes column 5 has dimension 0, switch 4 pairs ports 8 and 9
  control.assign(xtr_benes_shape().control_bits(), 0);
  control[5 * 32 + 4] = 1;
  out = net_eval(xtr_benes_shape(), control);
  if (out[8] != 9 || out[9] != 8) failures++;

  if (failures) std::printf("net: %d spot cases disagree\n", failures);
  return failures;
}

static int check_gather(Rng &rng) {
  uint64_t select = 0;
  int mode = static_cast<int>(rng.below(4));
  if (mode == 0) select = rng.next();
  else if (mode == 1) select = rng.next() & rng.next() & rng.next();
  else if (mode == 2) select = 0xFFull << (8 * rng.below(8));
  else
    for (int k = 0; k < 32; k++) select |= 1ull << rng.below(64);

  Bits control = ibfly_gather(select);
  std::vector<int> out = net_eval(key_ibfly_shape(), control);
  int k = 0;
  for (int i = 0; i < 64; i++) {
    if (!((select >> i) & 1)) continue;
    if (out[k] != i) {
      std::printf("net: gather of %016llx puts input %d at output %d, wanted %d\n",
                  static_cast<unsigned long long>(select), out[k], k, i);
      return 1;
    }
    k++;
  }

  // the network result agrees with the software extract
  uint64_t value = rng.next();
  uint64_t routed = 0;
  for (int j = 0; j < k; j++) routed |= ((value >> out[j]) & 1) << j;
  uint64_t low = k == 64 ? ~0ull : ((1ull << k) - 1);
  if ((routed & low) != pext64(value, select)) {
    std::printf("net: gather and pext64 disagree for %016llx\n", static_cast<unsigned long long>(select));
    return 1;
  }
  return 0;
}

static int check_benes(Rng &rng, int log2_ports) {
  int ports = 1 << log2_ports;
  std::vector<int> inputs(ports);
  for (int i = 0; i < ports; i++) inputs[i] = i;
  for (int i = ports - 1; i > 0; i--) std::swap(inputs[i], inputs[rng.below(i + 1)]);

  // full permutation, a sparse mapping, or the low outputs only
  int mode = static_cast<int>(rng.below(3));
  int outputs = mode == 2 ? ports / 2 : ports;
  std::vector<int> source(outputs, -1);
  for (int j = 0; j < outputs; j++)
    if (mode == 0 || rng.chance(40)) source[j] = inputs[j];

  Bits control;
  if (!benes_route(log2_ports, source, control)) {
    std::printf("net: Benes %d refused a legal mapping\n", ports);
    return 1;
  }
  std::vector<int> out = net_eval(benes_shape(log2_ports), control);
  for (int j = 0; j < outputs; j++) {
    if (source[j] >= 0 && out[j] != source[j]) {
      std::printf("net: Benes %d output %d carries input %d, wanted %d\n", ports, j, out[j], source[j]);
      return 1;
    }
  }
  return 0;
}

int net_selftest(uint32_t seed, int count) {
  Rng rng(seed);
  int failures = check_spot_cases();
  for (int n = 0; n < count; n++) {
    failures += check_gather(rng);
    failures += check_benes(rng, 6);
    if (n % 8 == 0) failures += check_benes(rng, 9);
  }

  // a repeated input is refused
  Bits control;
  std::vector<int> twice = {3, 3};
  if (benes_route(6, twice, control)) {
    std::printf("net: Benes accepted an input routed twice\n");
    failures++;
  }
  return failures;
}

}  // namespace ppu
