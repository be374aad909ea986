#ifndef TB_BENCH_H
#define TB_BENCH_H

#include <cstdint>
#include <string>
#include <vector>

#include "ppu_model.h"

namespace tb {

constexpr int PHV_BYTES = 512;
constexpr int META_BITS = 363;
constexpr int META_WORDS = (META_BITS + 31) / 32;
constexpr int WINDOW_BYTES = 256;

// METADATA FIELDS
struct Meta {
  uint32_t id = 0;
  uint32_t port = 0;
  uint64_t ts = 0;
  uint32_t wlen = 0;
  uint32_t trunc = 0;
  uint32_t err_code = 0;
  uint32_t err_flags = 0;
  uint32_t stop_stage = 0;
  uint64_t hv = 0;
  uint64_t hv_parse = 0;
  uint32_t pay_off = 0;
  uint32_t l4len[2] = {0, 0};
  uint32_t csum_valid = 0;
  uint32_t sum[4] = {0, 0, 0, 0};
  uint32_t egr_port = 0;
  uint32_t drop = 0;
  uint32_t bank = 0;
  uint32_t ptp = 0;
  uint32_t int_md = 0;
  uint32_t copies = 0;
};

Meta meta_unpack(const uint32_t *words);
void meta_pack(const Meta &meta, uint32_t *words);

struct Phv {
  uint8_t data[PHV_BYTES];
  Meta meta;
};

// MATCH-ACTION EDITS
struct Edit {
  bool drop = false;
  bool ptp = false;             // correction update asked for
  bool int_md = false;          // INT time fields asked for
  int egr_port = -1;            // -1 leaves the parser's value
  uint64_t hv_clear = 0;        // header-valid bits cleared
  uint64_t hv_set = 0;          // header-valid bits set, for inserted headers
  std::vector<std::pair<int, uint8_t>> bytes;   // PHV byte writes
};

// MULTICAST GROUPS
// The edits of one copy. kind and value are those of a directed edit
// (EditKind). kEditRandom draws the test's own edit. -1 leaves a field as
// drawn.
struct CopyEdit {
  int kind = 0;
  uint32_t value = 0;
  int port = -1;
  int drop = -1;
  int ptp = -1;
  int int_md = -1;
  int64_t mac_dst = -1;         // new first Ethernet destination, -1 for none
  int64_t mac_src = -1;
  std::string encap;            // hex of an outer header put in front, empty for none
};

// One return of a group: whose edits it carries, the copies field and, for
// an order break, the later sequence whose returns it follows.
struct ReturnPlan {
  int copy = 0;
  int copies = -1;              // -1 for the group's count less one
  int after = -1;
  bool isolate = false;         // offered only once the egress owes nothing
};

struct GroupPlan {
  int count = 1;                // N, the copies field plus one
  std::vector<CopyEdit> edits;  // by copy, at least count long
  bool returns_given = false;   // returns lists them all, else one a copy in order
  std::vector<ReturnPlan> returns;
  int plan_packet = -1;         // line of the packet in the generator's plan file
};

// PACKETS
constexpr int kHoldNone = -1;
constexpr int kHoldZero = -2;   // held until the adjusted UDP checksum comes out as zero
constexpr int64_t kZeroTakeAfter = 600;   // cycles from the receive beat to that take

// PTP ARITHMETIC PLANS
// Each sets the receive time of a frame so that, with the bytes ahead of its
// planned segment, the value ahead of the egress time (c - I + D + offset)
// or the field at its planned take lands on a corner.
enum ArithPlan {
  kArithNone = 0,
  kArithCarry0 = 1,     // offset add carries out of word 0 only
  kArithCarry1 = 2,     // out of word 1, not out of word 0
  kArithCarry2 = 3,     // rippling out of words 0 to 2
  kArithWrap = 4,       // past bit 63
  kArithBaseZero = 5,   // to zero, past bit 63
  kArithBaseOnes = 6,   // to all ones
  kArithBaseSum = 7,    // to 0x000000000000ffff, past bit 63
  kArithFieldZero = 8,  // field 0 at the take
  kArithFieldOnes = 9,  // field all ones at the take
  kArithCsumZero = 10,  // adjusted UDP checksum 0 at the take, sent as ffff
};

// INT ARITHMETIC PLANS
// Each aims the residence time R or the egress time of one frame, sent
// alone, at a corner of the INT time fields. The receive time and, for some,
// TS_EGRESS_DELAY are set ahead, and the SOP beat is then held until the
// first cycle that reaches the corner.
enum IntArithPlan {
  kIntArithNone = 0,
  kIntArithReview = 1,       // PTP_DELAY - I = fffff00000100000, R = 0c358000
  kIntArithLowWord = 2,      // R[15:0] at ff00 or above
  kIntArithLatCarry0 = 3,    // no carry out of the low column of the latency add
  kIntArithLatCarry1 = 4,
  kIntArithStampCarry0 = 5,  // and of the timestamp add
  kIntArithStampCarry1 = 6,
  kIntArithSaturated = 7,    // R at or above 2^48
  kIntArithNegative = 8,
  kIntArithTopMinusOne = 9,  // R = 2^48 - 1
  kIntArithTop = 10,         // R = 2^48
  kIntArithLatSum = 11,      // latency field words sum to a multiple of ffff
  kIntArithStampSum = 12,    // and the timestamp field words
  kIntArithUdpZero = 13,     // adjusted UDP checksum 0, sent as ffff
  kIntArithBeforeWrap = 14,  // lagged ts within 2^20 before its wrap
  kIntArithAfterWrap = 15,   // and after it
};

// INT ROLES
// What match-action does to a packet of an INT test, and what it did
enum IntRole {
  kIntPlain = 0,        // no INT edit
  kIntTransit = 1,      // a hop added on top of the stack
  kIntSource = 2,       // shim, INT-MD header and the first hop inserted
  kIntRhcZero = 3,      // no hop left: the E bit is set and nothing inserted
};

// One INT egress frame's expectation for the stack check
struct IntExpect {
  int frame = 0;
  int input = 0;
  int role = kIntPlain;
  uint32_t bitmap = 0;
  int hop_ml = 0;
  int rhc_out = 0;
  int e_bit = 0;
  std::string hop_hex;          // empty for none
};

struct Packet {
  std::vector<uint8_t> bytes;
  uint8_t port = 0;
  bool err = false;
  bool checksums_good = true;   // tshark must find every checksum good
  std::string name;
  int dissection = -1;          // scapy's dissection, when the packet came from scapy
  int dissection_graph = -1;    // graph whose headers that dissection names, -1 for any
  int merge_segment = -1;       // a stray SOP in this segment merges two frames into this packet
  int edit_kind = 0;            // a directed edit, see EditKind
  uint32_t edit_value = 0;

  // run state
  int epoch = -1;
  uint32_t seq = 0;             // order in its epoch, ID = seq mod 2^16
  uint64_t ts = 0;
  int64_t sop_cycle = -1;
  int64_t lane_cycle = -1;
  int64_t phv_cycle = -1;
  int64_t rtn_cycle = -1;
  int64_t offer_cycle = -1;     // first cycle its return was offered
  int64_t buffered_cycle = -1;  // cycle its EOP was kept by the packet buffer
  bool rtn_isolated = false;
  bool sent = false;
  bool buffered = false;        // whole in the packet buffer
  bool cut = false;
  bool discarded = false;
  bool phv_seen = false;
  bool returned = false;
  bool expect_egress = false;
  bool egress_done = false;
  int graph = 0;                // parse graph that produced the PHV
  int64_t lane_index = -1;      // windows that entered the lanes before it since reset
  int64_t buffer_index = -1;    // packets kept by the buffer before it since reset
  int bank = -1;                // configuration bank, from its lane entry cycle
  int program = -1;             // deparse program of its bank, as the bank content numbers it
  int fault = 0;                // fault put on its return (MauFault)
  int64_t pbr_offer_cycle = -1; // first cycle its buffer SOP was offered
  int64_t pbr_eop_cycle = -1;   // cycle its buffer EOP was taken
  int64_t resync_offer = -1;    // first offer of the next later return, for a packet left without one
  int64_t resync_cycle = -1;    // take of that return
  int64_t force_cycle = -1;     // cycle its forced discard took effect
  bool finished = false;        // its finish is known to the bank model
  bool force_discarded = false;
  Phv phv{};                    // as delivered
  Edit edit;
  std::vector<uint8_t> egress;  // expected
  std::vector<uint8_t> egress_known;
  int egress_header = 0;        // H', the new header region
  uint8_t egress_port = 0;
  bool egress_err = false;
  bool dp_error = false;
  bool tables_cleared = false;  // started in the first cycle after reset, before any table was loaded

  // PTP
  ppu::PtpJob ptp_job;          // from the deparse model, all but the egress time
  std::vector<std::vector<uint8_t>> egress_choices;   // further allowed egress packets, one a register value
  std::vector<uint64_t> correction_choices;           // c' of egress, then of each choice
  uint64_t correction_sent = 0;
  int64_t ptp_take_cycle = -1;  // take of its SOP beat
  int ptp_held_cycles = 0;      // cycles its SOP beat waited
  int ptp_sop_segment = -1;
  bool ptp_later_beat = false;  // part of its field left in a later beat than the SOP
  int hold = kHoldNone;         // cycles its SOP beat is held on the egress
  int64_t zero_take = -1;       // take cycle that gives it a zero checksum, sent as ffff
  uint64_t ptp_ts_lag = 0;      // lagged ts of its take
  uint32_t ptp_ahead = 0;       // bytes ahead of its SOP at the take
  int ptp_full_ahead = 0;       // segments of 64 valid bytes ahead of its SOP at the take
  int arith_plan = kArithNone;
  int arith_position = -1;      // place in its burst
  int arith_beat = 0;           // planned egress beat in its burst
  uint32_t arith_ahead = 0;     // planned bytes ahead
  uint64_t arith_target = 0;    // field aimed at by a take plan

  // INT
  int int_plan = kIntPlain;     // edit asked for, transit follows the packet's own stack
  bool int_by_port = false;     // a source marks INT by UDP port 5000 instead of DSCP
  uint32_t int_source_bitmap = 0;
  int int_source_rhc = 0;       // remaining hop count a source starts with
  int int_extra = 0;            // extra edit of an INT test, see IntExtra
  int int_input = -1;           // index in the INT input file
  int int_role = kIntPlain;     // as match-action did it
  uint32_t int_bitmap = 0;
  int int_hop_ml = 0;
  int int_rhc_out = 0;
  int int_e = 0;
  ppu::IntJob int_job;          // from the deparse model, all but the egress time
  std::vector<ppu::SlotSpan> spans;
  struct IntChoice {
    uint64_t delay;
    uint32_t byte_time;
    uint32_t egress_delay;
    ppu::IntFields fields;
  };
  std::vector<IntChoice> int_choices;   // register values of egress, then of each choice
  size_t int_choice_used = 0;
  bool int_taken = false;
  int int_arith_plan = kIntArithNone;
  bool int_arith_v6 = false;    // IP version of the level whose checksum is adjusted
  int64_t int_arith_take = -1;  // planned take cycle

  // MULTICAST
  GroupPlan group;
  int copy = 0;                 // return index in its group, 0 for the packet itself
  int parent = -1;              // index of the packet a copy belongs to
  int group_size = 1;           // returns made for the packet
  int64_t accept_cycle = -1;    // its return taken
  int64_t group_offer_cycle = -1;   // first cycle a return of its group was offered
  bool marked = false;
  bool paired = false;
  bool record_discarded = false;
  bool finish_here = false;     // the copy paired with the last offer, which finishes the packet
  int64_t last_offer_cycle = -1;  // first cycle the SOP of the packet's last offer was on the read port
  int64_t last_offer_end = -1;  // its EOP taken
  bool mc_discard_finish = false;   // the last offer was discarded or its copy sent nothing
  int64_t mc_decided = -1;      // cycle the model decided that
  int64_t mc_earliest = -1;     // earliest cycle it can have happened, when before that
  bool force_either = false;    // paired or its offer discarded by the forced end, as the egress shows
};

// EXTRA EDITS OF THE INT TESTS
enum IntExtra {
  kIntExtraNone = 0,
  kIntExtraDrop = 1,    // dropped as well
  kIntExtraPtp = 2,     // ptp set as well
  kIntExtraCapacity = 3, // a deparse error as well
  kIntExtraMdOnly = 4,  // int_md on a packet that gets no INT slot
};

// DIRECTED EDITS
enum EditKind {
  kEditRandom = 0,      // the test's random edits
  kEditNone = 1,
  kEditVlanPop = 2,
  kEditVlanPush = 3,    // insert a tag with VLAN ID edit_value
  kEditUdpSport = 4,    // UDP source port becomes edit_value
  kEditVni = 5,         // VXLAN VNI becomes edit_value
  kEditInnerMac = 6,    // inner destination MAC rewritten
  kEditInnerAddr = 7,   // inner IPv4 source address becomes edit_value
  kEditDecap = 8,       // outer headers up to VXLAN removed
  kEditInnerVlanPop = 9, // inner tag of a VXLAN or GENEVE frame removed, outer lengths mended
  kEditInsert64 = 10,   // two tags, 40 bytes of IPv4 options and 16 of TCP options inserted
  kEditInsert = 11,     // edit_value bytes inserted after the L4 header
  kEditRemove = 12,     // the shim of edit_value bytes after UDP removed
  kEditStrip = 13,      // edit_value bytes of VLAN tags, IPv4 and TCP options removed
  kEditCapacity = 14,   // inner IPv4 IHL set to 6, longer than its slot
  kEditEncap = 15,      // multicast: an outer VXLAN header put in front
};

// RETURN FAULTS OF THE MATCH-ACTION MODEL
enum MauFault {
  kFaultNone = 0,
  kFaultWithhold = 1,   // the return is never sent
  kFaultDuplicate = 2,  // the return is sent twice
  kFaultWrongId = 3,    // the return carries its ID plus 2^15
  kFaultBank = 4,       // the return names the other bank
  kFaultGroup = 5,      // multicast: the returns are handed out one by one
};

// PACKET SOURCES
Packet build_udp(uint32_t length, uint32_t serial, int vlan_tags, bool tcp);
Packet build_udp6(uint32_t length, uint32_t serial);
void set_ipv4_checksum(std::vector<uint8_t> &bytes, int offset);
void set_l4_checksum(std::vector<uint8_t> &bytes, int ip_offset);
void set_udp6_checksum(std::vector<uint8_t> &bytes, int ip_offset);
bool udp_checksum_all_ones(Packet &packet, int ip_offset, bool ipv6);

// CAPTURE
void pcap_write(const std::string &path, const std::vector<std::vector<uint8_t>> &frames);
int tshark_check(const std::string &path, const std::string &model_path, const std::vector<bool> &expect_good,
                 int frames);
// The correctionField tshark shows for each frame, against the model's c'
// where has_field is set. Returns the failing frames, or -1 when tshark can't run.
int tshark_ptp_check(const std::string &path, const std::vector<bool> &has_field,
                     const std::vector<uint64_t> &correction);

}  // namespace tb

#endif
