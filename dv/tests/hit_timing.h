#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "harness.h"

namespace cht {

// The read-hit figures of the interface (Timing) for each read, from the ports alone. A read is timed
// only when the Flow control rules show that admission could not have held it back: its domain has a
// token and an order entry for it, an MSHR entry and an R queue line are free, and no other request can
// take its admission slot. A request is taken to hold its token, entries and R line until its response
// has started, which is never sooner than they are returned, so such a read is counted and not timed.
class HitTiming : public Observer {
 public:
  static constexpr uint64_t FIRST_BEAT = 9;
  static constexpr int ORDER_IDS = 4;
  static constexpr int ERR_IDS = 2;
  static constexpr int ERR_ALLOWANCE = 2;
  static constexpr int RQ_LINES = 8;
  static constexpr int BQ_DEPTH = 8;

  // A write can be admitted from the cycle after its last W beat, and it is taken to stay ready for
  // admission this many cycles longer, since the port may mark its data complete a few cycles late.
  static constexpr uint64_t WRITE_SLACK = 3;

  enum Case { LONE, R_BUSY, BEHIND_ID, HELD, RREADY_LOW, UNFINISHED };

  struct Expectation {
    Case kind = UNFINISHED;
    uint64_t bound = 0;    // latest cycle of the first beat, counted from the AR handshake
    uint64_t latency = 0;  // seen
    const char *why = "";
    bool timed() const { return kind == LONE || kind == R_BUSY || kind == BEHIND_ID; }
    bool late() const { return timed() && latency > bound; }
  };

  explicit HitTiming(Harness &h) : h_(h) {
    defaults();
    h_.add_observer(this);
    h_.add_hook([this] { sample(); });
  }

  static const char *name(Case c) {
    switch (c) {
      case LONE: return "lone";
      case R_BUSY: return "R busy in cycle 9";
      case BEHIND_ID: return "behind its ID";
      case HELD: return "admission may hold";
      case RREADY_LOW: return "RREADY low";
      default: return "unfinished";
    }
  }

  Expectation expect(uint64_t serial) {
    if (dirty_) analyse();
    Expectation e;
    auto found = index_.find(serial);
    if (found == index_.end()) return e;
    const Request &x = requests_[found->second];
    if (x.write || x.first == NONE) return e;
    e.latency = x.first - x.accept;

    if (held_[found->second]) {
      e.kind = HELD;
      e.why = why_[found->second];
      return e;
    }
    if (rready_low_.lower_bound(x.accept) != rready_low_.upper_bound(x.first)) {
      e.kind = RREADY_LOW;
      return e;
    }

    // R in cycle 9
    e.kind = LONE;
    e.bound = FIRST_BEAT;
    auto on_r = beat_at_.find(x.accept + FIRST_BEAT);
    if (on_r != beat_at_.end() && requests_[index_.at(on_r->second)].id != x.id) {
      e.kind = R_BUSY;
      e.bound = FIRST_BEAT + 1;
    }

    // the latest older read of its ID still returning at the handshake
    for (size_t j = found->second; j-- > 0;) {
      const Request &y = requests_[j];
      if (y.write || y.id != x.id) continue;
      if (y.last == NONE || y.last >= x.accept) {
        e.kind = BEHIND_ID;
        e.bound = y.last == NONE ? 0 : std::max(e.bound, y.last + 1 - x.accept);
      }
      break;
    }
    return e;
  }

 private:
  static constexpr uint64_t NONE = ~uint64_t{0};

  struct Request {
    uint64_t serial = 0;
    uint64_t line = 0;
    bool write = false;
    bool legal = true;
    uint8_t id = 0;
    uint8_t domain = 0;
    uint64_t accept = 0;
    uint64_t ready = NONE;  // reads at the handshake, writes when their last W beat is in
    uint64_t first = NONE;  // first R beat or B
    uint64_t last = NONE;   // last R beat or B
    int w_left = 0;
  };

  Harness &h_;
  std::vector<Request> requests_;
  std::map<uint64_t, size_t> index_;
  std::deque<size_t> w_pending_;
  std::map<uint64_t, uint64_t> beat_at_;  // cycle to the serial of the R beat taken in it
  std::set<uint64_t> rready_low_;
  std::map<uint64_t, std::vector<std::pair<uint64_t, uint64_t>>> memory_reads_;  // line to AR and data cycles
  std::vector<int> quota_;
  std::vector<bool> held_;
  std::vector<const char *> why_;
  std::vector<uint64_t> latest_admission_;
  bool dirty_ = true;

  void defaults() {
    quota_.assign(16, h_.cfg.domains ? h_.cfg.mshrs / h_.cfg.domains : 0);
  }

  void on_reset() override {
    requests_.clear();
    index_.clear();
    w_pending_.clear();
    beat_at_.clear();
    rready_low_.clear();
    memory_reads_.clear();
    defaults();
    dirty_ = true;
  }

  void on_up_accept(const Txn &t) override {
    Request r;
    r.serial = t.serial;
    r.line = line_of(t.addr);
    r.write = t.write;
    r.legal = t.legal(h_.cfg);
    r.id = t.id;
    r.domain = t.domain;
    r.accept = t.accept_cycle;
    if (t.write) {
      r.w_left = int(t.len) + 1;
      w_pending_.push_back(requests_.size());
    } else {
      r.ready = t.accept_cycle;
    }
    index_[t.serial] = requests_.size();
    requests_.push_back(r);
    dirty_ = true;
  }

  void on_up_rbeat(const Txn &t, int beat) override {
    auto found = index_.find(t.serial);
    if (found == index_.end()) return;
    Request &r = requests_[found->second];
    const uint64_t now = h_.cycle() - 1;
    if (beat == 0) r.first = t.first_cycle;
    if (beat == int(t.len)) r.last = now;
    beat_at_[now] = t.serial;
    dirty_ = true;
  }

  void on_up_done(const Txn &t) override {
    auto found = index_.find(t.serial);
    if (found == index_.end() || !t.write) return;
    requests_[found->second].first = t.first_cycle;
    requests_[found->second].last = t.done_cycle;
    dirty_ = true;
  }

  void on_apb(uint32_t addr, bool write, uint32_t wdata, uint32_t, bool slverr) override {
    if (!write || slverr || addr < 0x100) return;
    const uint32_t d = (addr - 0x100) / 0x20;
    if (d < quota_.size() && addr == reg::dom(int(d), reg::MSHR_QUOTA)) quota_[d] = int(wdata);
  }

  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    memory_reads_[line_of(addr)].push_back({h_.cycle(), NONE});
  }

  void on_dn_read_done(uint8_t, uint64_t line, const Line &, uint8_t) override {
    for (auto &read : memory_reads_[line])
      if (read.second == NONE) {
        read.second = h_.cycle();
        break;
      }
  }

  // W beats and RREADY of the cycle just taken
  void sample() {
    if (h_.in_reset()) return;
    const PortSample &p = h_.last_sample();
    const uint64_t now = h_.cycle() - 1;
    if (!p.s_rready) rready_low_.insert(now);
    if (p.s_wvalid && p.s_wready && !w_pending_.empty()) {
      Request &w = requests_[w_pending_.front()];
      if (--w.w_left == 0) {
        w.ready = now;
        w_pending_.pop_front();
        dirty_ = true;
      }
    }
  }

  static bool holding_from(uint64_t cycle, uint64_t at) { return cycle == NONE || cycle >= at; }

  // A request whose line was read from memory after its handshake, with the data still to come two
  // cycles after the given one, cannot have responded, so it still holds its token and order entry.
  bool waits_for_memory(const Request &z, uint64_t cycle) const {
    if (!z.legal || !holding_from(z.first, cycle + 1)) return false;
    auto found = memory_reads_.find(z.line);
    if (found == memory_reads_.end()) return false;
    for (const auto &read : found->second)
      if (read.first >= z.accept && read.first <= cycle && (read.second == NONE || read.second > cycle + 2))
        return true;
    return false;
  }

  // Flow control: a request that is not ready by its own domain's conditions waits at the head of its
  // queue and does not take the slot of another domain's request
  bool surely_not_ready(size_t j, uint64_t cycle) const {
    const Request &y = requests_[j];
    if (!y.legal) return false;
    int tokens = 0;
    std::set<uint8_t> ids;
    for (size_t i = 0; i < requests_.size(); ++i) {
      const Request &z = requests_[i];
      if (i == j || z.accept >= cycle) continue;
      if (z.write == y.write && z.id == y.id && holding_from(z.first, cycle)) return false;
      if (z.domain != y.domain || !waits_for_memory(z, cycle)) continue;
      ++tokens;
      if (z.write == y.write) ids.insert(z.id);
    }
    return tokens >= quota_[y.domain] || int(ids.size()) >= ORDER_IDS;
  }

  // Flow control, in the order requests became ready. A request is admitted no sooner than the cycle
  // after it became ready and at most one request is admitted a cycle, so a request competes for the
  // slot of a later one while it can still be waiting.
  void analyse() {
    std::vector<size_t> order;
    for (size_t i = 0; i < requests_.size(); ++i)
      if (requests_[i].ready != NONE) order.push_back(i);
    std::stable_sort(order.begin(), order.end(),
                     [&](size_t a, size_t b) { return requests_[a].ready < requests_[b].ready; });
    held_.assign(requests_.size(), true);
    why_.assign(requests_.size(), "write data never completed");
    latest_admission_.assign(requests_.size(), NONE);

    for (size_t i : order) {
      const Request &x = requests_[i];
      const uint64_t at = x.ready;
      const uint64_t slot = at + 1;
      int tokens = 0, entries = 0, errors = 0, r_lines = 0, b_entries = 0;
      uint64_t competitors = 0;
      std::set<uint8_t> ids, error_ids;
      bool joins = false;
      const char *why = nullptr;

      for (size_t j = 0; j < requests_.size(); ++j) {
        const Request &y = requests_[j];
        if (j == i || y.ready == NONE) continue;

        // the admission slot
        const bool earlier = y.ready < at || (y.ready == at && y.accept < x.accept);
        if (y.ready + 1 <= slot && holding_from(y.first, slot)) {
          const uint64_t latest = earlier ? latest_admission_[j] : y.ready + 1 + (y.write ? WRITE_SLACK : 0);
          if (latest >= slot && !surely_not_ready(j, slot)) ++competitors;
        }
        if (y.accept >= at) continue;

        // tokens, order entries and MSHR entries
        const bool responding = holding_from(y.first, at);
        if (responding) {
          if (y.legal) {
            ++entries;
            if (y.domain == x.domain) ++tokens;
          } else {
            ++errors;
          }
          if (y.write == x.write) {
            if (y.id == x.id) joins = true;
            if (!y.legal)
              error_ids.insert(y.id);
            else if (y.domain == x.domain)
              ids.insert(y.id);
          }
        }

        // response space, which a read miss returns at its decision and takes again when it is served
        if (holding_from(y.last, at) && (y.write || !waits_for_memory(y, at))) {
          if (y.write)
            ++b_entries;
          else
            ++r_lines;
        }
      }

      if (x.legal) {
        if (tokens >= quota_[x.domain]) why = "no token in its domain";
        if (!joins && int(ids.size()) >= ORDER_IDS) why = "its order partition full";
      } else {
        if (errors >= ERR_ALLOWANCE) why = "error allowance used";
        if (!joins && int(error_ids.size()) >= ERR_IDS) why = "error partition full";
      }
      if (entries + errors >= h_.cfg.mshrs) why = "no MSHR entry";
      if (!x.write && r_lines >= RQ_LINES) why = "R queue full";
      if (x.write && b_entries >= BQ_DEPTH) why = "B queue full";
      const bool resources = why == nullptr;
      if (resources && competitors) why = "another request ready for its admission slot";

      held_[i] = why != nullptr;
      why_[i] = why ? why : "";
      latest_admission_[i] = resources ? slot + competitors + (x.write ? WRITE_SLACK : 0) : x.first;
    }
    dirty_ = false;
  }
};

}  // namespace cht
