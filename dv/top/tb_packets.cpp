#include "tb_bench.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

namespace tb {

namespace {

uint32_t ones_sum(const uint8_t *bytes, size_t count, uint32_t total) {
  for (size_t i = 0; i < count; i += 2) {
    uint32_t word = static_cast<uint32_t>(bytes[i]) << 8;
    if (i + 1 < count) word |= bytes[i + 1];
    total += word;
  }
  while (total >> 16) total = (total & 0xFFFF) + (total >> 16);
  return total;
}

void put16(std::vector<uint8_t> &bytes, size_t at, uint32_t value) {
  bytes[at] = static_cast<uint8_t>(value >> 8);
  bytes[at + 1] = static_cast<uint8_t>(value);
}

}  // namespace

// CHECKSUMS
void set_ipv4_checksum(std::vector<uint8_t> &bytes, int offset) {
  int header = 4 * (bytes[offset] & 15);
  put16(bytes, offset + 10, 0);
  put16(bytes, offset + 10, ~ones_sum(&bytes[offset], header, 0) & 0xFFFF);
}

// The L4 header follows an IPv4 header at ip_offset and runs to the end of the packet.
void set_l4_checksum(std::vector<uint8_t> &bytes, int ip_offset) {
  int header = 4 * (bytes[ip_offset] & 15);
  int protocol = bytes[ip_offset + 9];
  int l4 = ip_offset + header;
  int total = (bytes[ip_offset + 2] << 8) | bytes[ip_offset + 3];
  int length = total - header;
  int at = l4 + (protocol == 17 ? 6 : 16);
  put16(bytes, at, 0);
  uint32_t sum = ones_sum(&bytes[ip_offset + 12], 8, 0);
  sum = ones_sum(&bytes[l4], length, sum + protocol + length);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  uint32_t check = ~sum & 0xFFFF;
  if (protocol == 17 && check == 0) check = 0xFFFF;
  put16(bytes, at, check);
}

// The UDP header follows a 40-byte IPv6 header at ip_offset.
void set_udp6_checksum(std::vector<uint8_t> &bytes, int ip_offset) {
  int l4 = ip_offset + 40;
  int length = (bytes[ip_offset + 4] << 8) | bytes[ip_offset + 5];
  put16(bytes, l4 + 6, 0);
  uint32_t sum = ones_sum(&bytes[ip_offset + 8], 32, 0);
  sum = ones_sum(&bytes[l4], length, sum + 17 + length);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  uint32_t check = ~sum & 0xFFFF;
  put16(bytes, l4 + 6, check == 0 ? 0xFFFF : check);
}

// Changes the first payload word so the UDP sum comes out as 0xFFFF, whose
// checksum 0x0000 must be sent as 0xFFFF. Returns false if the packet has no
// payload word for it.
bool udp_checksum_all_ones(Packet &packet, int ip_offset, bool ipv6) {
  std::vector<uint8_t> &b = packet.bytes;
  int l4 = ip_offset + (ipv6 ? 40 : 4 * (b[ip_offset] & 15));
  int length = (b[l4 + 4] << 8) | b[l4 + 5];
  if (length < 10 || l4 + 10 > static_cast<int>(b.size())) return false;
  put16(b, l4 + 6, 0);
  uint32_t sum = ipv6 ? ones_sum(&b[ip_offset + 8], 32, 0) : ones_sum(&b[ip_offset + 12], 8, 0);
  sum = ones_sum(&b[l4], length, sum + 17 + length);
  uint32_t word = (b[l4 + 8] << 8) | b[l4 + 9];
  word += ~sum & 0xFFFF;
  while (word >> 16) word = (word & 0xFFFF) + (word >> 16);
  put16(b, l4 + 8, word);
  if (ipv6) set_udp6_checksum(b, ip_offset);
  else set_l4_checksum(b, ip_offset);
  return b[l4 + 6] == 0xFF && b[l4 + 7] == 0xFF;
}

// BUILT PACKETS
// Ethernet, up to two VLAN tags, IPv4 and UDP or TCP, padded with a counting
// pattern so a shifted body byte shows.
Packet build_udp(uint32_t length, uint32_t serial, int vlan_tags, bool tcp) {
  Packet packet;
  std::vector<uint8_t> &b = packet.bytes;
  int l2 = 14 + 4 * vlan_tags;
  int l4_header = tcp ? 20 : 8;
  uint32_t minimum = l2 + 20 + l4_header;
  if (length < minimum) length = minimum;
  if (length < 60) length = 60;
  b.assign(length, 0);
  for (uint32_t i = 0; i < length; i++) b[i] = static_cast<uint8_t>(i * 7 + serial);

  const uint8_t dst[6] = {0x02, 0x00, 0x5e, 0x10, 0x00, 0x01};
  const uint8_t src[6] = {0x02, 0x00, 0x5e, 0x20, static_cast<uint8_t>(serial >> 8), static_cast<uint8_t>(serial)};
  memcpy(&b[0], dst, 6);
  memcpy(&b[6], src, 6);
  size_t at = 12;
  for (int t = 0; t < vlan_tags; t++) {
    put16(b, at, t == 0 && vlan_tags > 1 ? 0x88A8 : 0x8100);
    put16(b, at + 2, (serial + 100 * t) & 0x0FFF);
    at += 4;
  }
  put16(b, at, 0x0800);
  at += 2;

  size_t ip = at;
  uint32_t ip_total = length - ip;
  b[ip] = 0x45;
  b[ip + 1] = 0;
  put16(b, ip + 2, ip_total);
  put16(b, ip + 4, serial & 0xFFFF);
  put16(b, ip + 6, 0x4000);
  b[ip + 8] = 64;
  b[ip + 9] = tcp ? 6 : 17;
  const uint8_t sip[4] = {10, 1, static_cast<uint8_t>(serial >> 8), static_cast<uint8_t>(serial)};
  const uint8_t dip[4] = {10, 2, 0, 7};
  memcpy(&b[ip + 12], sip, 4);
  memcpy(&b[ip + 16], dip, 4);

  size_t l4 = ip + 20;
  put16(b, l4, 1024 + (serial & 0x3FF));
  put16(b, l4 + 2, tcp ? 80 : 4000);
  if (tcp) {
    put16(b, l4 + 4, serial >> 16);
    put16(b, l4 + 6, serial & 0xFFFF);
    put16(b, l4 + 8, 0);
    put16(b, l4 + 10, 1);
    b[l4 + 12] = 0x50;
    b[l4 + 13] = 0x18;
    put16(b, l4 + 14, 8192);
    put16(b, l4 + 18, 0);
  } else {
    put16(b, l4 + 4, ip_total - 20);
  }
  set_ipv4_checksum(b, ip);
  set_l4_checksum(b, ip);
  char name[48];
  snprintf(name, sizeof name, "built-%u-%u", serial, length);
  packet.name = name;
  return packet;
}

// Ethernet, IPv6 and UDP with the same counting pattern
Packet build_udp6(uint32_t length, uint32_t serial) {
  Packet packet;
  std::vector<uint8_t> &b = packet.bytes;
  if (length < 14 + 40 + 8 + 2) length = 14 + 40 + 8 + 2;
  b.assign(length, 0);
  for (uint32_t i = 0; i < length; i++) b[i] = static_cast<uint8_t>(i * 5 + serial);
  const uint8_t dst[6] = {0x02, 0x00, 0x5e, 0x10, 0x00, 0x02};
  const uint8_t src[6] = {0x02, 0x00, 0x5e, 0x30, static_cast<uint8_t>(serial >> 8), static_cast<uint8_t>(serial)};
  memcpy(&b[0], dst, 6);
  memcpy(&b[6], src, 6);
  put16(b, 12, 0x86DD);
  int ip = 14;
  b[ip] = 0x60;
  b[ip + 1] = 0;
  put16(b, ip + 2, serial & 0xFFFF);
  put16(b, ip + 4, length - ip - 40);
  b[ip + 6] = 17;
  b[ip + 7] = 64;
  for (int i = 0; i < 16; i++) {
    b[ip + 8 + i] = static_cast<uint8_t>(i == 0 ? 0xfd : i == 15 ? serial : 0x11 * i);
    b[ip + 24 + i] = static_cast<uint8_t>(i == 0 ? 0xfd : i == 15 ? 7 : 0x22);
  }
  int l4 = ip + 40;
  put16(b, l4, 2048 + (serial & 0x3FF));
  put16(b, l4 + 2, 5000);
  put16(b, l4 + 4, length - l4);
  set_udp6_checksum(b, ip);
  char name[48];
  snprintf(name, sizeof name, "built6-%u-%u", serial, length);
  packet.name = name;
  return packet;
}

// CAPTURE FILE
void pcap_write(const std::string &path, const std::vector<std::vector<uint8_t>> &frames) {
  FILE *file = fopen(path.c_str(), "wb");
  if (!file) return;
  const uint32_t header[6] = {0xa1b2c3d4u, 0x00040002u, 0, 0, 65535, 1};
  fwrite(header, sizeof header, 1, file);
  uint32_t second = 0;
  for (const auto &frame : frames) {
    const uint32_t record[4] = {second++, 0, static_cast<uint32_t>(frame.size()),
                                static_cast<uint32_t>(frame.size())};
    fwrite(record, sizeof record, 1, file);
    fwrite(frame.data(), 1, frame.size(), file);
  }
  fclose(file);
}

// VERDICTS
// One line a frame: a checksum status of 0 is bad, and a malformed field
// means the dissection ran off the frame.
struct Verdict {
  bool bad = false;
  bool malformed = false;
};

static bool tshark_verdicts(const std::string &path, std::vector<Verdict> &verdicts) {
  std::string out = path + ".fields";
  // Dissection stops at the tunnel and transport headers, so payload bytes
  // are never taken for an application protocol and reported malformed.
  std::string command = "tshark -r " + path +
                        " --disable-all-protocols --enable-protocol frame,eth,ethertype,vlan,ieee8021ad,mpls,ip,ipv6,"
                        "ipv6.hopopts,ipv6.dstopts,udp,tcp,vxlan,geneve,gre"
                        " -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE"
                        " -o tcp.check_checksum:TRUE -T fields -E separator=/t"
                        " -e frame.number -e ip.checksum.status -e udp.checksum.status"
                        " -e tcp.checksum.status -e _ws.malformed > " + out + " 2> " + path + ".log";
  if (system(command.c_str()) != 0) return false;
  std::ifstream in(out);
  std::string line;
  while (std::getline(in, line)) {
    std::vector<std::string> fields;
    std::stringstream split(line);
    std::string field;
    while (std::getline(split, field, '\t')) fields.push_back(field);
    if (fields.empty()) continue;
    Verdict verdict;
    for (size_t f = 1; f < fields.size() && f <= 3; f++) {
      std::stringstream values(fields[f]);
      std::string value;
      while (std::getline(values, value, ',')) verdict.bad |= value == "0";
    }
    verdict.malformed = fields.size() > 4 && !fields[4].empty();
    verdicts.push_back(verdict);
  }
  return true;
}

// tshark reads the egress capture and the model's capture of the same
// packets. A frame fails when tshark judges the two differently, or when it
// finds a bad checksum or a malformed header in a packet that must be good.
// Returns the number of failing frames, or -1 when tshark can't run.
int tshark_check(const std::string &path, const std::string &model_path, const std::vector<bool> &expect_good,
                 int frames) {
  if (system("command -v tshark >/dev/null 2>&1") != 0) {
    printf("tshark: not found on PATH\n");
    return -1;
  }
  std::vector<Verdict> seen;
  std::vector<Verdict> model;
  if (!tshark_verdicts(path, seen) || !tshark_verdicts(model_path, model)) {
    printf("tshark: could not read %s or %s\n", path.c_str(), model_path.c_str());
    return -1;
  }
  int wrong = 0;
  int bad_frames = 0;
  int malformed = 0;
  for (size_t i = 0; i < seen.size() && i < model.size(); i++) {
    bad_frames += seen[i].bad;
    malformed += seen[i].malformed;
    bool good_expected = i < expect_good.size() && expect_good[i];
    bool differs = seen[i].bad != model[i].bad || seen[i].malformed != model[i].malformed;
    if (differs || (good_expected && (seen[i].bad || seen[i].malformed))) {
      if (wrong < 10)
        printf("tshark: frame %zu checksum %s%s, model frame %s%s\n", i + 1, seen[i].bad ? "bad" : "good",
               seen[i].malformed ? " malformed" : "", model[i].bad ? "bad" : "good",
               model[i].malformed ? " malformed" : "");
      wrong++;
    }
  }
  printf("tshark: %zu frames read, %d with a bad checksum, %d malformed, %d not as expected\n", seen.size(),
         bad_frames, malformed, wrong);
  if (static_cast<int>(seen.size()) != frames || static_cast<int>(model.size()) != frames) {
    printf("tshark: read %zu and %zu frames of %d\n", seen.size(), model.size(), frames);
    wrong++;
  }
  return wrong;
}

// The correctionField as tshark's PTP dissector shows it: whole nanoseconds
// as a signed number and the fraction below them.
int tshark_ptp_check(const std::string &path, const std::vector<bool> &has_field,
                     const std::vector<uint64_t> &correction) {
  if (system("command -v tshark >/dev/null 2>&1") != 0) {
    printf("tshark: not found on PATH\n");
    return -1;
  }
  std::string out = path + ".ptp";
  std::string command = "tshark -r " + path +
                        " --disable-all-protocols --enable-protocol frame,eth,ethertype,vlan,ip,ipv6,udp,vxlan,ptp"
                        " -T fields -E separator=/t -e frame.number -e ptp.v2.correction.ns"
                        " -e ptp.v2.correction.subns > " + out + " 2> " + path + ".ptp.log";
  if (system(command.c_str()) != 0) {
    printf("tshark: could not read %s for the PTP fields\n", path.c_str());
    return -1;
  }
  std::ifstream in(out);
  std::string line;
  size_t frame = 0;
  int checked = 0;
  int wrong = 0;
  while (std::getline(in, line)) {
    std::vector<std::string> fields;
    std::stringstream split(line);
    std::string field;
    while (std::getline(split, field, '\t')) fields.push_back(field);
    if (frame >= has_field.size()) break;
    if (has_field[frame]) {
      checked++;
      int64_t want_ns = static_cast<int64_t>(correction[frame]) >> 16;
      double want_sub = static_cast<double>(correction[frame] & 0xFFFF) / 65536.0;
      bool good = fields.size() >= 3 && !fields[1].empty() && !fields[2].empty();
      if (good) {
        // Only the last value is compared when a frame shows several.
        std::string ns = fields[1].substr(fields[1].rfind(',') + 1);
        std::string sub = fields[2].substr(fields[2].rfind(',') + 1);
        good = std::stoll(ns) == want_ns && std::abs(std::stod(sub) - want_sub) < 1e-4;
      }
      if (!good) {
        if (wrong < 10)
          printf("tshark: frame %zu correctionField %s ns %s, model %lld ns %.6f\n", frame + 1,
                 fields.size() > 1 ? fields[1].c_str() : "-", fields.size() > 2 ? fields[2].c_str() : "-",
                 static_cast<long long>(want_ns), want_sub);
        wrong++;
      }
    }
    frame++;
  }
  printf("tshark: correctionField of %d updated frames read, %d not the model's\n", checked, wrong);
  int expected = 0;
  for (bool field : has_field) expected += field;
  if (checked != expected) {
    printf("tshark: %d updated frames in the capture, %d read\n", expected, checked);
    wrong++;
  }
  return wrong;
}

}  // namespace tb
