#ifndef PPU_BANK_H
#define PPU_BANK_H

#include <cstddef>
#include <cstdint>
#include <vector>

namespace ppu {

constexpr int kBanks = 2;
constexpr int64_t kBankEntryDelay = 3;    // windows entering this many cycles after the request take the new bank
constexpr int64_t kBankEndBound = 64;     // STATUS and IRQ_STATUS follow the end of a switch within this bound
constexpr int64_t kBankForceDelay = 64;   // force-complete discards start this long after the request

// Expected answer to a DP_CTRL write
enum BankAnswer { kBankTaken = 0, kBankRefused = 1, kBankEither = 2 };

// Whether a switch is pending in a cycle, as far as the model can tell
enum BankPending { kNotPending = 0, kPending = 1, kMaybePending = 2 };

// CONFIGURATION BANKS
// Follows the switch requests and force-completes taken on the register
// port, the windows entering the lanes and the packets finishing, all by
// cycle. Entries and finishes are counted from reset, and the n-th buffer
// packet that pairing takes has the bank of the n-th entry.
class BankModel {
 public:
  void reset();

  // REQUESTS
  BankAnswer expect_switch(int64_t cycle) const;
  BankAnswer expect_force(int64_t cycle) const;
  void switch_taken(int64_t cycle);
  void force_taken(int64_t cycle);
  int active() const { return active_; }
  bool loaded(int bank) const { return loaded_[bank & 1]; }
  int switches() const { return static_cast<int>(switches_.size()); }
  int64_t request_cycle() const { return switches_.empty() ? -1 : switches_.back().request; }

  // LANES
  size_t enter(int64_t cycle);
  size_t entries() const { return entries_.size(); }
  int bank_of_entry(size_t n) const;
  int64_t entry_cycle(size_t n) const { return n < entries_.size() ? entries_[n].cycle : -1; }

  // FINISH
  // Entry n finished no earlier than first and no later than last.
  void finish(size_t n, int64_t first, int64_t last);
  // The ports show that entry n finished by this cycle, which keeps its
  // finish no later than that from now on. False before its first cycle.
  bool finish_by(size_t n, int64_t cycle);
  bool finished(size_t n) const { return n < entries_.size() && entries_[n].finish_last >= 0; }

  // PENDING SWITCH
  // Entry n is one of the old bank's packets that the latest switch waits for.
  bool old_packet(size_t n) const;
  BankPending pending(int64_t cycle) const;
  // Cycles between which the latest switch ends and STATUS bit 2 falls.
  // False while one of its old packets has not finished.
  bool end_window(int64_t &first, int64_t &last) const;
  // Force-complete discards may be made in this cycle.
  bool forcing(int64_t cycle) const;
  // First cycle of force discards for the latest switch, -1 without force-complete
  int64_t force_start() const { return switches_.empty() ? -1 : switches_.back().force; }

 private:
  struct Entry {
    int64_t cycle;
    int64_t finish_first;
    int64_t finish_last;
    int64_t seen;           // finished by this cycle as the ports show, -1 when not known
  };
  struct Switch {
    int64_t request;
    int from;
    int64_t force;          // first cycle of force discards, -1 without force-complete
  };
  bool old_range(const Switch &s, size_t &first, size_t &last) const;

  std::vector<Entry> entries_;
  std::vector<Switch> switches_;
  int active_ = 0;
  bool loaded_[kBanks] = {false, false};
};

}  // namespace ppu

#endif
