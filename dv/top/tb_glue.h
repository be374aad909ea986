#ifndef TB_GLUE_H
#define TB_GLUE_H

#include <cstddef>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "../../sw/ppu_regs.h"
#include "ppu_loader.h"
#include "ppu_model.h"
#include "ppu_util.h"
#include "tb_bench.h"

namespace tb {

using ppu::get_bytes;
using ppu::put_bytes;
using ppu::Rng;
using WriteList = std::vector<std::pair<uint32_t, uint32_t>>;

// WRITE LISTS
enum ListKind {
  kListBank = 0,        // a whole bank: entries, start entry, limits and deparse program, as address and data
  kListStart = 1,       // start entry of graph 1, for a change under traffic
  kListAlternate = 2,   // entries and limits of graph 1 that graph 0 lacks
  kLists = 3
};

constexpr uint32_t kCmdBank = PPU_CMD_BANK_MASK;   // CMD bit naming the configuration bank

struct Config {
  std::string graph_name;
  int graphs = 1;                       // graph 1 is the one a live commit turns graph 0 into
  int startup_graph = 0;                // graph that configure() loads
  int stages = ppu::kStages;            // stages of the design under test
  size_t send_limit = SIZE_MAX;
  bool need_capture = true;
  bool line_rate = false;
  long long table_parity_expected = 0;
  uint32_t parity_info = 0;             // PARITY_INFO expected at the end of the run
  int parity_phvs = 0;                  // PHVs the model gives the parity code
  int drop_percent = 0;
  int fault_percent = 0;                // returns the match-action model withholds, duplicates or mislabels
  int port_percent = 0;
  int vlan_pop_percent = 0;
  int ttl_percent = 0;
  std::vector<ppu::Graph> graph = std::vector<ppu::Graph>(2);
  std::vector<ppu::Tables> tables = std::vector<ppu::Tables>(2);
  std::vector<bool> named = std::vector<bool>(2, false);   // graphs a bank can be loaded from by name
  std::vector<ppu::DeparseProgram> swapped = std::vector<ppu::DeparseProgram>(2);   // Ethernet addresses swapped
  std::vector<bool> swapped_built = std::vector<bool>(2, false);
  std::vector<ppu::Dissection> dissections;
  WriteList lists[kLists];
  std::vector<ppu::Words> spare;        // staging images for the register tests
  std::vector<size_t> phase_end;        // packets sent by the end of each traffic phase
  uint32_t required_edits = 0;          // directed edit kinds that must reach the egress, bit per kind
  bool kind_errors = false;             // a generator kind ending in _e<N> must parse with error code N
  std::vector<std::pair<std::string, uint32_t>> payload_offsets;   // kind and the payload offset it must get
  bool egress_rate_check = false;       // the deparser throughput rule is checked
  std::vector<std::string> latency_classes;   // name prefixes that need isolated latency samples
  int latency_per_class = 0;
  int latency_total = 0;
  int edit_bytes_max = 0;               // an edit of exactly this many bytes must reach the egress
  bool fault_any = false;               // returns of dropped packets are faulted too
  bool bank_swap = false;               // a bank switch under traffic to the swapped-address program

  // PTP
  int ptp_percent = 0;                  // event messages that get ptp
  int ptp_stray_percent = 0;            // other packets that get ptp
  int ptp_drop_percent = 0;             // packets with ptp that are dropped too
  int ptp_stamps = 0;                   // receive times: 1 per frame, 2 four frames of a beat in every order
  uint64_t ptp_delay = 0;
  uint32_t ptp_byte_time = 0x051EB852;
  std::map<std::pair<int, int>, ppu::DeparseProgram> variants;   // programs of variants 2 and 3
  std::vector<uint64_t> phase_delay;    // PTP_DELAY and PTP_BYTE_TIME of each phase
  std::vector<uint32_t> phase_byte_time;

  // INT
  bool int_mode = false;                // match-action makes INT edits
  uint32_t ts_egress_delay = 0;         // TS_EGRESS_DELAY at bring-up
  bool int_check = false;               // the egress capture goes through the INT stack check
  std::vector<uint32_t> phase_egress_delay;   // TS_EGRESS_DELAY of each phase

  // MULTICAST
  bool mc = false;                      // match-action returns groups of copies
  int mc_copies_max = 1;                // groups drawn of 1 to this many copies
  int mc_unicast_percent = 0;           // packets left as groups of one
  int mc_drop_percent = 0;              // copies dropped
  int mc_port_percent = 100;            // copies given an egress port of their own
  int mc_mac_percent = 0;               // copies with an Ethernet address rewritten
  bool mc_no_discard_run = false;       // the throughput rule applies: no drops or deparse errors
  std::string mc_plan_prefix;           // generator plan file read, with the scapy set of this prefix
  int mc_isolate_every = 0;             // returns held until the egress owes nothing, one in this many

  // SOAK
  bool soak = false;                    // graphs change at resets and bank switches, edits drawn per packet
};

// SPARE IMAGES
enum SpareImage {
  kSpareA = 0,          // random entry, state never reached
  kSpareB = 1,          // another one
  kSpareWideMask = 2,   // entry A with 17 bits set in byte_mask
  kSpareStart0 = 3,     // start entry of graph 0
  kSpareStart1 = 4,     // start entry of graph 1
  kSpareLimits = 5,     // stack limits of graph 0
  kSpares = 6
};

bool make_config(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                 std::string &reason);
// A bank test may supply its own scenario. Without one, a test named
// bank_* runs the fixed graph with minimum frames at line rate (a name with
// line64), the mix of test mix (a name with mix), or mixed sizes in phases
// of 100 packets.
bool bank_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                   std::string &reason) __attribute__((weak));
// The table parity priority test, on the fixed graph
bool parity_scenario(int seed, int count, Config &config, std::vector<Packet> &packets, std::string &reason);
int graph_by_name(Config &config, const std::string &name, std::string &reason);
bool load_graph(Config &config, int which, const ppu::Graph &graph, std::string &reason);
// Variant 0 is the graph's program, 1 swaps the Ethernet addresses, 2 has
// its PTP and INT slots as plain slots and 3 a PTP slot of 12 bytes, a hop
// latency slot of 2 and an egress timestamp slot of 4.
const ppu::DeparseProgram *bank_program(Config &config, int graph, int variant, std::string &reason);
bool bank_writes(Config &config, int graph, int variant, int bank, bool clear_unused, std::string &reason);
const WriteList &config_writes(const Config &config, int which);
uint32_t entry_image_word(const Config &config, int stage, int index, int word);
bool entry_valid(const Config &config, int stage, int index);
uint32_t spare_word(const Config &config, int which, int word);
int image_parity(ppu::Words image);
int spare_parity(const Config &config, int which);

void model_parse(const Config &config, int graph, const Packet &packet, Phv &out);
bool model_deparse(const ppu::DeparseProgram &program, bool loaded, int buffer_bank, const Packet &packet,
                   const Phv &rtn, Packet &result);
std::string dissection_check(const Config &config, int graph, const Packet &packet, const Phv &phv);
int kind_error(const std::string &name);
void choose_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv);
void soak_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv);
bool read_scapy_set(Config &config, std::vector<Packet> &packets, std::string &reason, const std::string &prefix);

// MULTICAST
bool mc_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                 std::string &reason);
// Multicast tests of another file may supply their own scenario. Without
// one, a name this file does not know runs packets of the edit graph as
// groups of one, for the test to plan through the bench's hooks.
bool mc_err_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                     std::string &reason) __attribute__((weak));
// The edit of one copy: the plan's, else one drawn from what its PHV allows
void mc_edit(const Config &config, Rng &rng, Packet &copy, const Phv &phv, const CopyEdit &plan);

// INT TRAFFIC
enum IntTunnel { kIntTunnelNone = 0, kIntTunnelVxlan = 1, kIntTunnelGeneve = 2 };

struct IntShape {
  bool ipv6 = false;
  bool tcp = false;
  int tunnel = kIntTunnelNone;
  int geneve_words = 0;                 // option words of a GENEVE header
  bool inner_ipv6 = false;
  bool inner_tcp = false;
  bool with_int = true;                 // false builds a packet a source marks
  bool by_port = false;                 // INT found by UDP port 5000, not by DSCP
  uint32_t bitmap = 0;
  int hops = 0;                         // earlier hops on the stack
  int rhc = 0;
  bool e_bit = false;
  int payload = 32;
  bool outer_udp_zero = false;
  bool inner_udp_zero = false;
};

int int_hop_ml(uint32_t bitmap);
Packet build_int(const IntShape &shape, uint32_t serial, Rng &rng);
void int_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv);
bool int_scenario(const std::string &test, int count, Config &config, std::vector<Packet> &packets, Rng &rng,
                  std::string &reason);

}  // namespace tb

#endif
