#ifndef PPU_LOADER_H
#define PPU_LOADER_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace ppu {

// SIZES
constexpr int kStages = 12;
constexpr int kEntries = 32;
constexpr int kWindowBytes = 256;
constexpr int kLookahead = 64;
constexpr int kPhvBytes = 512;
constexpr int kSliceBytes = 32;
constexpr int kSlots = 32;
constexpr int kTemplateBytes = 512;

// PARSE GRAPH DESCRIPTION
// A key byte names a lookahead byte and the bits of it that join the key.
// Bits are gathered from key byte 0 up, low bit first, so a big-endian field
// is listed from its last byte.
struct KeyByte {
  int byte = 0;
  uint8_t mask = 0xFF;
};

struct KeyControl {
  std::vector<KeyByte> bytes;   // key bytes 0 to 7
  int len_byte = 0;
  int len_shift = 0;
  int len_width = 0;
  int key_bits() const;
};

struct Move {
  int src;   // lookahead byte
  int dst;   // slice byte
};

struct Action {
  // short action
  int len_mode = 0;
  int len_const = 0;
  bool round4 = false;
  int next_state = 0;
  bool accept = false;
  int stack_op = 0;
  bool mark_en = false;
  int mark_const = 0;

  // wide action, next key control aside
  int slice = 0;
  std::vector<Move> moves;
  int stack_sel = 0;
  int stack_stride = 0;
  int const_mask = 0;
  int const_pos = 0;
  std::array<uint8_t, 4> const_val{};
  bool hv_en = false;
  int hv_idx = 0;
  int csum_kind = 0;
  bool v4_verify = false;

  uint32_t byte_mask() const;
};

struct Transition {
  uint32_t value = 0;   // key bits, compared where mask is set
  uint32_t mask = 0;
  Action action;
};

struct State {
  std::string name;
  int id = 0;
  KeyControl kctl;
  std::vector<Transition> transitions;
};

// DEPARSE PROGRAM
struct DeparseSlot {
  bool en = false;
  int hv_idx = 0;
  int pos = 0;
  int cap = 0;
  int len_mode = 0;
  int len_byte = 0;
  int len_shift = 0;
  int len_width = 0;
  int len_const = 0;
  int csum_kind = 0;
};

struct DeparseProgram {
  std::vector<DeparseSlot> slots;       // emit order, at most 32
  std::vector<int> template_source;     // PHV byte for each template byte, -1 free
};

// HEADER FIELDS
// Fields are named as scapy names them. bit is counted from the first bit
// on the wire of header byte 0. A header with options gives the option start
// and the field whose value x 4 is the header length.
struct HeaderField {
  std::string name;
  int bit;
  int width;
};

struct HeaderInfo {
  std::string name;
  std::string layer;                 // scapy layer name
  int hv_idx = 0;
  int level = 0;                     // 1 for layers after a tunnel layer
  int elements = 1;                  // stack elements
  int element_stride = 0;            // PHV bytes between elements
  std::vector<int> phv_byte;         // header byte to PHV byte, -1 not extracted
  std::vector<HeaderField> fields;
  int options_start = -1;
  std::string options_len_field;
};

struct Graph {
  std::string name;
  std::vector<State> states;
  int start_state = 0;
  int vlan_limit = 0;
  int mpls_limit = 0;
  DeparseProgram deparse;
  std::vector<HeaderInfo> headers;
  std::vector<std::string> tunnel_layers;   // layers after one of these are inner
  std::vector<std::string> stop_layers;     // layers after one of these may stay unparsed
  const State *find(int id) const;
};

// TABLES AS LOADED
struct Entry {
  bool valid = false;
  int state = 0;
  uint32_t key_value = 0;
  uint32_t key_mask = 0;
  Action action;
  KeyControl next_kctl;
  int graph_state = -1;        // origin, for messages
  bool bad_tcam = false;       // committed with inverted parity
  bool bad_short = false;
  bool bad_wide = false;
};

struct Tables {
  std::array<std::array<Entry, kEntries>, kStages> entry;
  int start_state = 0;
  KeyControl start_kctl;
  int vlan_limit = 0;
  int mpls_limit = 0;
  int stages = kStages;   // stages built, fewer only for the layout sizing
};

// Places each state at every stage where a path from the start reaches it
// with both stack counters within the graph's limits, so the tables suit
// those limits only, in the first stages of the design. Returns an empty
// string, or why the graph does not fit.
std::string build_tables(const Graph &graph, Tables &tables, int stages = kStages);

// ENCODING
// Images use the staging layout of the register header, word 0 first.
using Words = std::vector<uint32_t>;

Words staging_image(const Entry &entry);                    // words 0 to 26
Words start_image(int state, const KeyControl &kctl);        // words 0 to 8
Words bank_image(const DeparseProgram &program, std::string &reason);   // 200 words, empty on failure

// REGISTER WRITES
struct RegWrite {
  uint32_t addr;
  uint32_t data;
};

// Parse tables: every used entry, the start entry and the limits of every
// stage. clear_unused also writes an invalid TCAM word to every other entry.
std::vector<RegWrite> parser_writes(const Tables &tables, bool clear_unused);

// One entry alone, for commits under traffic.
std::vector<RegWrite> entry_writes(const Tables &tables, int stage, int index);

// Deparse bank words and the switch request. Returns an empty list and sets
// reason when the program does not route.
std::vector<RegWrite> deparser_writes(const DeparseProgram &program, int bank, std::string &reason);

}  // namespace ppu

#endif
