#include "ppu_bank.h"

#include <algorithm>

namespace ppu {

void BankModel::reset() {
  entries_.clear();
  switches_.clear();
  active_ = 0;
  loaded_[0] = loaded_[1] = false;
}

// REQUESTS
BankAnswer BankModel::expect_switch(int64_t cycle) const {
  BankPending state = pending(cycle);
  return state == kNotPending ? kBankTaken : state == kPending ? kBankRefused : kBankEither;
}

BankAnswer BankModel::expect_force(int64_t cycle) const {
  BankPending state = pending(cycle);
  return state == kNotPending ? kBankRefused : state == kPending ? kBankTaken : kBankEither;
}

// The new bank's deparse program counts as loaded from the request on.
void BankModel::switch_taken(int64_t cycle) {
  switches_.push_back({cycle, active_, -1});
  active_ ^= 1;
  loaded_[active_] = true;
}

void BankModel::force_taken(int64_t cycle) {
  if (switches_.empty()) return;
  Switch &s = switches_.back();
  int64_t start = std::max(cycle, s.request + kBankForceDelay);
  if (s.force < 0 || start < s.force) s.force = start;
}

// LANES
size_t BankModel::enter(int64_t cycle) {
  entries_.push_back({cycle, -1, -1, -1});
  return entries_.size() - 1;
}

int BankModel::bank_of_entry(size_t n) const {
  if (n >= entries_.size()) return -1;
  int bank = 0;
  for (const Switch &s : switches_)
    if (entries_[n].cycle >= s.request + kBankEntryDelay) bank = s.from ^ 1;
  return bank;
}

// FINISH
void BankModel::finish(size_t n, int64_t first, int64_t last) {
  if (n >= entries_.size()) return;
  Entry &e = entries_[n];
  e.finish_first = first;
  e.finish_last = std::max(first, last);
  if (e.seen >= first) e.finish_last = std::min(e.finish_last, e.seen);
}

bool BankModel::finish_by(size_t n, int64_t cycle) {
  if (!finished(n)) return false;
  Entry &e = entries_[n];
  if (cycle < e.finish_first) return false;
  e.seen = e.seen < 0 ? cycle : std::min(e.seen, cycle);
  e.finish_last = std::min(e.finish_last, e.seen);
  return true;
}

// PENDING SWITCH
// Entries of the old bank: from the first entry after the previous switch
// took effect up to the last one before this switch does.
bool BankModel::old_range(const Switch &s, size_t &first, size_t &last) const {
  int64_t from_cycle = INT64_MIN;
  for (const Switch &other : switches_) {
    if (&other == &s) break;
    from_cycle = other.request + kBankEntryDelay;
  }
  auto by_cycle = [](const Entry &e, int64_t cycle) { return e.cycle < cycle; };
  first = static_cast<size_t>(std::lower_bound(entries_.begin(), entries_.end(), from_cycle, by_cycle) -
                              entries_.begin());
  size_t end = static_cast<size_t>(
      std::lower_bound(entries_.begin(), entries_.end(), s.request + kBankEntryDelay, by_cycle) - entries_.begin());
  if (end <= first) return false;
  last = end - 1;
  return true;
}

bool BankModel::old_packet(size_t n) const {
  if (switches_.empty() || n >= entries_.size()) return false;
  const Switch &s = switches_.back();
  size_t first, last;
  if (!old_range(s, first, last) || n < first || n > last) return false;
  const Entry &e = entries_[n];
  return e.finish_last < 0 || e.finish_last >= s.request;
}

bool BankModel::end_window(int64_t &first, int64_t &last) const {
  if (switches_.empty()) return false;
  const Switch &s = switches_.back();
  first = s.request + 1;
  last = s.request + kBankEndBound;
  size_t from, to;
  if (!old_range(s, from, to)) return true;
  for (size_t n = from; n <= to; n++) {
    const Entry &e = entries_[n];
    if (e.finish_last >= 0 && e.finish_last < s.request) continue;
    if (e.finish_last < 0) return false;
    first = std::max(first, e.finish_first);
    last = std::max(last, e.finish_last + kBankEndBound);
  }
  return true;
}

BankPending BankModel::pending(int64_t cycle) const {
  if (switches_.empty()) return kNotPending;
  int64_t first, last;
  if (!end_window(first, last)) return kPending;
  if (cycle < first) return kPending;
  if (cycle > last) return kNotPending;
  return kMaybePending;
}

bool BankModel::forcing(int64_t cycle) const {
  if (switches_.empty()) return false;
  const Switch &s = switches_.back();
  return s.force >= 0 && cycle >= s.force && pending(cycle) != kNotPending;
}

}  // namespace ppu
