#pragma once

#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "bench.h"

namespace cht {

struct TrafficKnobs {
  int total = 1000;          // transactions to issue
  int pool_lines = 4096;     // distinct lines
  uint64_t pool_base = 0x40000;
  uint64_t pool_span = 1ull << 22;  // lines are drawn from [base, base + span)
  int hot_lines = 64;        // part of the pool that takes hot_frac of the accesses
  double hot_frac = 0.3;
  double p_write = 0.4;
  double p_full = 0.4;       // of writes: whole line, every strobe
  double p_narrow = 0.2;     // one beat, any size
  double p_wrap = 0.2;       // of two-beat requests
  double p_illegal = 0.0;
  double p_lock = 0.02;
  double p_other_domain = 0.1;  // request uses a random domain instead of the requester's
  int scan_every = 0;        // drain and scan the arrays every n completions (0: never)
  double p_race = 0.0;       // of legal requests: aimed at a line with writes of other IDs outstanding
};

// requests aimed at lines with writes of other IDs outstanding
struct RaceStats {
  int reads = 0;
  int writes = 0;
  int full = 0;          // whole-line writes
  int partial = 0;
  int same_domain = 0;   // writes meeting a write of their own domain
  int other_domain = 0;  // writes meeting a write of another domain
  int overlapping = 0;   // writes sharing a byte with a write they meet
  int missed = 0;        // no such line found, aimed as usual
};

// Random traffic over the harness's requesters. Same-line requests of different IDs are kept
// apart for writes (a line has writes outstanding from one ID at most) except for the share
// p_race, which is aimed at lines with writes of other IDs outstanding. Reads may race with
// writes, and the model checks them against every order the spec allows.
class Traffic {
 public:
  Traffic(Bench& b, const TrafficKnobs& k);
  // issue until total is reached and everything completed; returns false on a stall
  bool run(uint64_t limit_cycles = 20'000'000);
  // issue as many as the requesters take, one cycle
  void step();
  int issued() const { return issued_; }
  int completed() const { return completed_; }
  void stop() { stopped_ = true; }
  void forget_outstanding();  // after a reset
  const RaceStats& races() const { return races_; }
  // lines that a racing request was aimed at
  const std::vector<uint64_t>& raced_lines() const { return raced_lines_; }
  std::vector<uint64_t> pool;

 private:
  struct PendingWrite {
    int token;
    uint8_t id;
    uint8_t domain;
    uint64_t mask;  // bytes of the line written
  };
  struct LineUse {
    int reads = 0;
    std::vector<PendingWrite> writes;
    size_t slot = 0;  // place in written_ while writes are outstanding
  };
  static int other_writes(const LineUse& u, uint8_t id);
  void issue_one(Requester& r);
  uint64_t pick_line();
  bool pick_race(uint8_t id, uint64_t& line);
  void add_write(uint64_t line, LineUse& u, const PendingWrite& w);
  void remove_write(uint64_t line, LineUse& u, int token);
  void count_race(const LineUse& u, const PendingWrite& w, bool full);
  Bench& b_;
  TrafficKnobs k_;
  std::unordered_map<uint64_t, LineUse> use_;
  std::vector<uint64_t> written_;  // lines with writes outstanding
  RaceStats races_;
  std::vector<uint64_t> raced_lines_;
  std::unordered_set<uint64_t> raced_seen_;
  int issued_ = 0, completed_ = 0, since_scan_ = 0;
  bool stopped_ = false;
  uint64_t epoch_ = 0;  // bumped on reset so stale callbacks are ignored
  static constexpr uint64_t NOT_SETTLING = UINT64_MAX;
  uint64_t settle_start_ = NOT_SETTLING;  // first quiet cycle of a pending scan
};

}  // namespace cht
