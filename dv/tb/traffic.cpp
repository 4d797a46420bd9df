#include "traffic.h"

#include <algorithm>

namespace cht {

namespace {
constexpr uint64_t SETTLE_CYCLES = 50;
}  // namespace

Traffic::Traffic(Bench& b, const TrafficKnobs& k) : b_(b), k_(k) {
  std::unordered_set<uint64_t> seen;
  while (int(pool.size()) < k.pool_lines) {
    uint64_t l = k.pool_base + b.h.rand_range(0, k.pool_span - 1);
    if (seen.insert(l).second) pool.push_back(l);
  }
}

uint64_t Traffic::pick_line() {
  if (k_.hot_lines > 0 && b_.h.urand() < k_.hot_frac)
    return pool[b_.h.rand_range(0, uint64_t(std::min<int>(k_.hot_lines, int(pool.size())) - 1))];
  return pool[b_.h.rand_range(0, pool.size() - 1)];
}

int Traffic::other_writes(const LineUse& u, uint8_t id) {
  int n = 0;
  for (auto& w : u.writes)
    if (w.id != id) n++;
  return n;
}

// a line with writes of other IDs outstanding, from a few draws
bool Traffic::pick_race(uint8_t id, uint64_t& line) {
  Harness& h = b_.h;
  for (int tries = 0; tries < 8 && !written_.empty(); tries++) {
    uint64_t candidate = written_[h.rand_range(0, written_.size() - 1)];
    if (other_writes(use_.at(candidate), id) > 0) {
      line = candidate;
      return true;
    }
  }
  return false;
}

void Traffic::add_write(uint64_t line, LineUse& u, const PendingWrite& w) {
  if (u.writes.empty()) {
    u.slot = written_.size();
    written_.push_back(line);
  }
  u.writes.push_back(w);
}

void Traffic::remove_write(uint64_t line, LineUse& u, int token) {
  auto it = std::find_if(u.writes.begin(), u.writes.end(), [token](const PendingWrite& w) { return w.token == token; });
  if (it == u.writes.end()) return;
  u.writes.erase(it);
  if (!u.writes.empty()) return;

  // swap the last written line into the freed slot
  uint64_t moved = written_.back();
  written_[u.slot] = moved;
  written_.pop_back();
  if (moved != line) use_.at(moved).slot = u.slot;
}

void Traffic::count_race(const LineUse& u, const PendingWrite& w, bool full) {
  bool same = false, other = false, overlap = false;
  for (auto& x : u.writes) {
    if (x.id == w.id) continue;
    if (x.domain == w.domain)
      same = true;
    else
      other = true;
    if (x.mask & w.mask) overlap = true;
  }
  races_.writes++;
  if (full)
    races_.full++;
  else
    races_.partial++;
  if (same) races_.same_domain++;
  if (other) races_.other_domain++;
  if (overlap) races_.overlapping++;
}

void Traffic::forget_outstanding() {
  use_.clear();
  written_.clear();
  settle_start_ = NOT_SETTLING;
  epoch_++;
}

void Traffic::issue_one(Requester& r) {
  Harness& h = b_.h;
  uint8_t id = uint8_t(h.rand_range(r.id_lo(), r.id_hi()));
  uint8_t dom = r.domain();
  if (h.urand() < k_.p_other_domain) dom = uint8_t(h.rand_range(0, uint64_t(h.cfg.domains) - 1));
  bool lock = h.urand() < k_.p_lock;
  bool write = h.urand() < k_.p_write;
  issued_++;
  uint64_t ep = epoch_;

  // erroneous request
  if (h.urand() < k_.p_illegal) {
    uint64_t addr = (pick_line() << 6) | (h.rand_range(0, 63));
    uint8_t len = 0, size = 5, burst = BURST_INCR;
    switch (h.rand_range(0, 6)) {
      case 0: burst = BURST_FIXED; len = uint8_t(h.rand_range(0, 1)); break;
      case 1: burst = BURST_WRAP; len = 0; break;
      case 2: len = uint8_t(h.rand_range(2, 15)); break;
      case 3: len = 1; size = uint8_t(h.rand_range(0, 4)); break;
      case 4: len = 1; addr |= 32; break;
      case 5: dom = uint8_t(h.rand_range(uint64_t(h.cfg.domains), 15)); len = 1; addr &= ~uint64_t(63); break;
      default: burst = BURST_RSVD; len = 1; addr &= ~uint64_t(63); break;
    }
    auto cb = [this, ep](const Txn&) {
      if (ep == epoch_) completed_++;
    };
    if (write) {
      std::vector<Beat> d(size_t(len) + 1);
      for (auto& x : d) x = b_.random_beat();
      std::vector<uint32_t> s(size_t(len) + 1, uint32_t(h.rng()));
      r.issue_write(addr, id, dom, d, s, len, size, burst, lock, cb);
    } else {
      r.issue_read(addr, id, dom, len, size, burst, lock, cb);
    }
    return;
  }

  // legal request; writes keep one ID per line unless aimed at a race
  uint64_t line = pick_line();
  bool race = false;
  if (k_.p_race > 0 && h.urand() < k_.p_race) {
    race = pick_race(id, line);
    if (!race) races_.missed++;
  }
  if (write && !race) {
    for (int tries = 0; tries < 8; tries++) {
      auto it = use_.find(line);
      if (it == use_.end() || other_writes(it->second, id) == 0) break;
      line = pick_line();
    }
    auto it = use_.find(line);
    if (it != use_.end() && other_writes(it->second, id) > 0) write = false;
  }
  LineUse& u = use_[line];
  if (!write) u.reads++;
  int token = issued_;
  auto done = [this, line, write, token, ep](const Txn&) {
    if (ep != epoch_) return;
    completed_++;
    since_scan_++;
    auto it = use_.find(line);
    if (it == use_.end()) return;
    if (write)
      remove_write(line, it->second, token);
    else
      it->second.reads--;
    if (it->second.writes.empty() && it->second.reads == 0) use_.erase(it);
  };
  if (race && raced_seen_.insert(line).second) raced_lines_.push_back(line);

  uint64_t addr = line << 6;
  uint8_t len = 1, size = 5, burst = BURST_INCR;
  double shape = h.urand();
  if (shape < k_.p_narrow) {
    len = 0;
    size = uint8_t(h.rand_range(0, 5));
    addr |= h.rand_range(0, 63) & ~((uint64_t(1) << size) - 1);
  } else if (h.urand() < k_.p_wrap) {
    burst = BURST_WRAP;
    addr |= h.rand_range(0, 1) << 5;
  } else {
    addr |= h.rand_range(0, 31);  // low bits are free on a two-beat INCR
  }
  if (!write) {
    if (race) races_.reads++;
    r.issue_read(addr, id, dom, len, size, burst, lock, done);
    return;
  }
  std::vector<Beat> d(size_t(len) + 1);
  std::vector<uint32_t> s(size_t(len) + 1);
  bool full = len == 1 && h.urand() < k_.p_full;
  for (int i = 0; i <= len; i++) {
    d[size_t(i)] = b_.random_beat();
    if (full) {
      s[size_t(i)] = 0xFFFFFFFFu;
    } else if (len == 0) {
      // narrow: only the strobes of the addressed bytes
      uint32_t nbytes = 1u << size;
      uint32_t off = uint32_t(addr & 31) & ~(nbytes - 1);
      uint32_t m = nbytes == 32 ? 0xFFFFFFFFu : ((1u << nbytes) - 1) << off;
      s[size_t(i)] = m & uint32_t(h.rng());
    } else {
      s[size_t(i)] = uint32_t(h.rng()) & uint32_t(h.rng());
    }
  }

  // bytes written, for the race counts
  Txn shape_of;
  shape_of.write = true;
  shape_of.addr = addr;
  shape_of.len = len;
  shape_of.size = size;
  shape_of.burst = burst;
  shape_of.wdata = d;
  shape_of.wstrb = s;
  PendingWrite w{token, id, dom, write_bytes(shape_of).mask};
  if (race) count_race(u, w, full);
  add_write(line, u, w);
  r.issue_write(addr, id, dom, d, s, len, size, burst, lock, done);
}

void Traffic::step() {
  Harness& h = b_.h;
  if (stopped_) return;
  if (k_.scan_every > 0 && since_scan_ >= k_.scan_every) {
    // let the traffic settle, then scan
    if (!h.quiet()) {
      settle_start_ = NOT_SETTLING;
      return;
    }
    // Wait as long as drain() does before scanning, because a line can be installed after its
    // last response, its FILL writes the data array a cycle after the tag row, and its victim
    // reaches memory later still.
    if (settle_start_ == NOT_SETTLING) settle_start_ = h.cycle();
    if (h.cycle() - settle_start_ < SETTLE_CYCLES) return;
    settle_start_ = NOT_SETTLING;
    since_scan_ = 0;
    b_.m.scan_arrays(true);
    b_.m.check_data();
  }
  for (int i = 0; i < h.num_requesters() && issued_ < k_.total; i++) {
    Requester& r = h.requester(i);
    if (r.queued() == 0) issue_one(r);
  }
}

bool Traffic::run(uint64_t limit_cycles) {
  Harness& h = b_.h;
  uint64_t start = h.cycle();
  while (h.cycle() - start < limit_cycles) {
    step();
    if (issued_ >= k_.total && completed_ >= issued_) return true;
    h.tick();
  }
  h.fail("traffic: cycle limit reached");
  return false;
}

}  // namespace cht
