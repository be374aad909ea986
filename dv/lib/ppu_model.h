#ifndef PPU_MODEL_H
#define PPU_MODEL_H

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "ppu_loader.h"

namespace ppu {

// PHV METADATA
constexpr int kMetaBits = 363;
constexpr int kMetaWords = 12;

struct Meta {
  uint32_t id = 0;
  uint32_t port = 0;
  uint64_t ts = 0;
  uint32_t wlen = 0;
  bool trunc = false;
  uint32_t err_code = 0;
  uint32_t err_flags = 0;
  uint32_t stop_stage = 0;
  uint64_t hv = 0;
  uint64_t hv_parse = 0;
  uint32_t pay_off = 0;
  uint16_t l4len[2] = {0, 0};
  uint32_t csum_valid = 0;     // bit r for role r
  uint16_t sum[4] = {0, 0, 0, 0};
  uint32_t egr_port = 0;
  bool drop = false;
  uint32_t bank = 0;           // configuration bank that parsed the packet
  bool ptp = false;            // correction update asked for by match-action
  bool int_md = false;         // INT time fields asked for by match-action
  uint32_t copies = 0;         // copies of the packet less one, set by match-action
};

void pack_meta(const Meta &meta, uint32_t *words);
Meta unpack_meta(const uint32_t *words);

enum ParseError { kErrNone = 0, kErrNoMatch = 1, kErrOverrun = 2, kErrDepth = 3, kErrParity = 4, kErrCsum = 5 };

// PARSER
// Interprets the tables stage by stage. The window holds wlen bytes and reads
// as zero past them. id, port, ts and trunc are copied into the metadata.
struct ParseOut {
  uint8_t phv[kPhvBytes];
  Meta meta;
  int hit[kStages];                 // entry matched at each stage, -1 where none matched or the parse had ended
  std::vector<std::string> trace;   // one line a stage when tracing
};

void model_parse(const Tables &tables, const uint8_t *window, int wlen, bool trunc, ParseOut &out,
                 bool trace = false);

// DEPARSER
enum DeparseStatus { kSent = 0, kDropped = 1, kCapacity = 2, kNoProgram = 3, kBankMismatch = 4 };

// PTP correction update of one kept packet, all but its egress time. The
// field and the checksum word are positions in the egress packet.
struct PtpJob {
  bool requested = false;           // the return has ptp set
  bool update = false;              // a usable PTP slot was emitted
  bool miss = false;                // requested without a usable slot, counts in PTP_MISSED
  int field_pos = 0;
  uint64_t correction = 0;          // c as the header region holds it
  bool csum = false;                // a checksum word is adjusted
  int csum_pos = 0;
  uint16_t csum_written = 0;        // C, as the rewrite step left it
  bool csum_udp = false;
  int csum_level = 0;               // 0 outer, 1 inner
};

// INT time fields of one kept packet, all but its egress time. A field is
// written when its slot is usable, and the positions are in the egress packet.
struct IntJob {
  bool requested = false;           // the return has int_md set
  bool update = false;              // at least one field is written
  bool miss = false;                // counts in INT_MISSED
  bool latency = false;             // hop latency written
  int latency_pos = 0;
  uint32_t latency_before = 0;      // as the template has it
  bool stamp = false;               // egress timestamp written
  int stamp_pos = 0;
  uint64_t stamp_before = 0;
  bool csum = false;
  int csum_pos = 0;
  uint16_t csum_written = 0;
  bool csum_udp = false;
  int csum_level = 0;
};

// Values of the INT fields for one take
struct IntFields {
  uint32_t latency = 0;
  uint64_t stamp = 0;
  int64_t residence = 0;            // R
  uint16_t csum = 0;
};

struct SlotSpan {
  int hv_idx;
  int start;                        // first byte in the new header region
  int length;
  int csum_kind;
};

struct DeparseOut {
  int status = kSent;
  PtpJob ptp;
  IntJob int_job;
  std::vector<SlotSpan> spans;      // emitted slots in emit order
  std::vector<uint8_t> bytes;       // egress packet, padded to 60
  std::vector<uint8_t> known;       // 0 where the byte comes from an unmapped template byte
  uint32_t port = 0;
  int header_len = 0;               // H'
};

// packet holds the buffer packet. loaded is false when the active bank has
// not been loaded since reset.
void model_deparse(const DeparseProgram &program, bool loaded, const uint8_t *phv, const Meta &meta,
                   const std::vector<uint8_t> &packet, DeparseOut &out);

// A return paired with its buffer packet. A drop wins over every deparse
// error, and a return that names another bank than the buffer packet's is a
// bank mismatch. Otherwise the program of the return's bank serves it.
void model_deparse_paired(const DeparseProgram &program, bool loaded, int buffer_bank, const uint8_t *phv,
                          const Meta &meta, const std::vector<uint8_t> &packet, DeparseOut &out);

// PTP TRANSPARENT CLOCK
constexpr int kPtpLag = 3;   // cycles from the sampled ts to the take

// E = ts(m - kPtpLag) + floor(B x byte_time / 2^16)
uint64_t ptp_egress_time(uint64_t ts_lag, uint32_t bytes_ahead, uint32_t byte_time);

// c' = c + E - I + D, and the checksum word by RFC 1624 with a UDP result of
// zero sent as ffff. Writes both into the egress bytes and returns c'.
uint64_t ptp_apply(const PtpJob &job, uint64_t egress_time, uint64_t ingress_time, uint64_t delay,
                   std::vector<uint8_t> &bytes);
uint16_t ptp_checksum(uint16_t written, uint64_t before, uint64_t after, bool udp);

// IN-BAND TELEMETRY
// R = E - I + D, latency 0 for R < 0, all ones from 2^48, else R / 2^16, and
// the timestamp (E + sext(G)) / 2^16. The checksum word by RFC 1624 over the
// written fields, a UDP result of zero sent as ffff. Writes the written
// fields and the word into the egress bytes.
IntFields int_fields(const IntJob &job, uint64_t egress_time, uint64_t ingress_time, uint64_t delay,
                     uint32_t egress_delay);
IntFields int_apply(const IntJob &job, uint64_t egress_time, uint64_t ingress_time, uint64_t delay,
                    uint32_t egress_delay, std::vector<uint8_t> &bytes);
uint16_t int_checksum(uint16_t written, uint64_t words_before, uint64_t words_after, bool udp);

// Pairing of a return with the buffer head by ID
enum PairAction { kPair = 0, kDiscardBuffer = 1, kDiscardReturn = 2 };
PairAction pairing_action(uint32_t return_id, uint32_t buffer_id);

// CHECKSUM HELPERS
// IPv4 residue fold(~HC + ~S) and header verify on a plain byte array
uint16_t ipv4_residue(const uint8_t *header, int bytes);
bool ipv4_header_ok(const uint8_t *header, int bytes);

// DISSECTION
// One packet of the generator's dissection: layer name and field = hex value.
struct Layer {
  std::string name;
  int offset = -1;     // first byte in the packet, when the file gives it
  std::vector<std::pair<std::string, std::string>> fields;
};
using Dissection = std::vector<Layer>;

// Compares a PHV and its metadata with scapy's dissection through the field
// table of the graph. Every valid header must match its layer, and every
// layer the graph knows must be valid when the parse had no error. Returns
// the number of mismatches and appends a line for each to report.
int check_dissection(const Graph &graph, const Dissection &layers, const uint8_t *phv, const Meta &meta,
                     std::vector<std::string> &report);

// Reads the packet and dissection files of dv/gen/gen_packets.py.
bool read_packets(const std::string &path, std::vector<std::vector<uint8_t>> &packets,
                  std::vector<std::string> &kinds);
bool read_dissections(const std::string &path, std::vector<Dissection> &dissections);

// MULTICAST COPIES
// The deparser's marks and commands, the packet buffer's judging of the
// commands and the pairing of records with offers, by the rules of the
// interface. Packets are named by their sequence since reset, and the
// buffer holds every packet given to hold(), in that order. Records carry a
// handle of the caller's.
constexpr uint32_t kIdMask = 0xFFFF;
constexpr uint32_t kIdHalf = 0x8000;

struct McCommand {
  bool release = false;
  uint32_t id = 0;
  uint32_t copies = 0;
};

enum McEventKind { kMcPaired = 0, kMcRecordDiscard = 1, kMcOfferDiscard = 2 };

struct McEvent {
  int kind = kMcPaired;
  int handle = -1;             // record's handle, -1 for a discarded offer
  int64_t seq = -1;            // the offer's packet, -1 for a discarded record
  bool last = false;           // the offer is its packet's last
  bool marked = false;
  int64_t take = -1;           // SOP take of a discarded offer, -1 when not known
};

class McModel {
 public:
  void reset();

  // The buffer's write port: a packet's SOP, then its EOP kept or dropped
  void start() { writing_ = true; }
  void hold(int64_t seq);
  void drop();

  // A return accepted at the return port. Sets marked, and returns true with
  // the read command it must send.
  bool accept(uint32_t id, uint32_t copies, int handle, bool &marked, McCommand &command);

  // The deparser's kept state after a release naming id
  void release(uint32_t id);

  // A command as the buffer takes it. The buffer follows the commands seen
  // on the port, which the caller checks against those accept() gives.
  void command(const McCommand &command);

  // The next offer's SOP segment taken on the read port
  void offer_taken(int64_t cycle);

  // Offers of the old bank that reach pairing with no record waiting are
  // discarded while force is on. An offer reaches the pairing head up to
  // bound cycles after its SOP segment is taken, and a record accepted
  // before that may still pair with it, so an offer is discarded only once
  // that time has passed with no record. Returns the offers so discarded.
  int force_head(bool (*old_bank)(int64_t seq), int64_t cycle, int64_t bound);

  // The old-bank offer that force_head waits on: false for none, else its
  // packet, whether it is the packet's last and its SOP take (-1 before it)
  bool force_waiting(bool (*old_bank)(int64_t seq), int64_t &seq, bool &last, int64_t &take) const;

  // Pairing results since the last call, in order
  std::vector<McEvent> take_events();

  // Offers the buffer owes since the last call, in order: packet and last
  std::vector<std::pair<int64_t, bool>> take_offers();

  bool has_last() const { return has_last_; }
  uint32_t last_id() const { return last_id_; }
  size_t records_waiting() const { return records_.size() - record_head_; }
  size_t offers_waiting() const { return offers_.size() - offer_head_; }
  size_t commands_waiting() const { return commands_.size() - command_head_; }
  int64_t marked() const { return marked_; }
  int64_t unnamed_offers() const { return unnamed_; }
  int64_t ignored() const { return ignored_; }

 private:
  struct Record {
    int handle;
    uint32_t id;
    bool marked;
  };
  struct Offer {
    int64_t seq;
    bool last;
    int64_t take;
  };
  void judge();
  void pair();

  bool writing_ = false;
  bool has_last_ = false;
  uint32_t last_id_ = 0;
  uint32_t last_count_ = 0;
  uint32_t taken_ = 0;
  std::vector<int64_t> held_;     // packets no command has reached, oldest first
  size_t held_head_ = 0;
  std::vector<McCommand> commands_;
  size_t command_head_ = 0;
  std::vector<Record> records_;
  size_t record_head_ = 0;
  std::vector<Offer> offers_;
  size_t offer_head_ = 0;
  size_t offer_takes_ = 0;        // offers whose SOP take is known
  std::vector<McEvent> events_;
  std::vector<std::pair<int64_t, bool>> offer_log_;
  int64_t marked_ = 0;
  int64_t unnamed_ = 0;
  int64_t ignored_ = 0;
};

}  // namespace ppu

#endif
