#pragma once

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vcht_llc.h"
#include "traffic.h"
#include "verilated.h"

namespace cht {

inline std::string fmt(const char* f, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, f);
  vsnprintf(buf, sizeof buf, f, ap);
  va_end(ap);
  return buf;
}

inline int scaled(const TestContext& ctx, int n) { return std::max(1, int(n * ctx.scale)); }

// a stall watchdog for the directed order tests
inline HarnessOptions watchdog() {
  HarnessOptions o;
  o.stall_limit = 20000;
  o.max_cycles = 3'000'000;
  return o;
}

// completions of chosen requests, in the order they completed
struct Completions {
  std::map<uint64_t, Txn> done;
  std::vector<uint64_t> order;
  TxnCallback cb() {
    return [this](const Txn& t) {
      done[t.serial] = t;
      order.push_back(t.serial);
    };
  }
  bool finished(uint64_t s) const { return done.count(s) != 0; }
  const Txn& at(uint64_t s) const { return done.at(s); }
  int pos(uint64_t s) const {
    for (size_t i = 0; i < order.size(); i++)
      if (order[i] == s) return int(i);
    return -1;
  }
};

// requests of one direction and ID, given in issue order, complete in that order
inline void check_order(Harness& h, const Completions& c, const std::vector<uint64_t>& serials, const std::string& what) {
  for (size_t i = 0; i < serials.size(); i++) {
    if (!c.finished(serials[i])) {
      h.fail(fmt("%s: request %zu of %zu never completed", what.c_str(), i + 1, serials.size()));
      return;
    }
    if (i && c.pos(serials[i]) < c.pos(serials[i - 1])) {
      h.fail(fmt("%s: request %zu completed ahead of request %zu of the same ID", what.c_str(), i + 1, i));
      return;
    }
  }
}

// copies stderr and keeps the first ERROR line for the verdict
struct ErrorTap {
  FILE* saved = nullptr;
  FILE* tap = nullptr;
  std::string line, first;
  static ssize_t write_fn(void* cookie, const char* data, size_t n) {
    auto* t = static_cast<ErrorTap*>(cookie);
    fwrite(data, 1, n, t->saved);
    for (size_t i = 0; i < n; i++) {
      if (data[i] != '\n') {
        t->line += data[i];
        continue;
      }
      if (t->first.empty() && t->line.find("ERROR:") != std::string::npos) t->first = t->line;
      t->line.clear();
    }
    return ssize_t(n);
  }
  ErrorTap() {
    saved = stderr;
    cookie_io_functions_t io{nullptr, write_fn, nullptr, nullptr};
    tap = fopencookie(this, "w", io);
    if (tap) {
      setvbuf(tap, nullptr, _IONBF, 0);
      stderr = tap;
    }
  }
  ~ErrorTap() {
    if (!tap) return;
    fflush(tap);
    stderr = saved;
    fclose(tap);
  }
};

// CHT_RTL_ASSERT_OFF=1 turns RTL assertions off for a diagnostic run past a failing assertion;
// the verdict line then says so and such a run never counts as a pass
inline bool assertions_off() {
  const char* e = getenv("CHT_RTL_ASSERT_OFF");
  return e && *e == '1';
}

inline void assert_mode(Harness& h) {
  if (assertions_off()) h.top()->contextp()->assertOn(false);
}

template <typename Body>
inline int verdict(const char* name, Body body) {
  ErrorTap tap;
  std::string note;
  int errors;
  try {
    errors = body(note);
  } catch (const std::exception& e) {
    printf("%s: FAIL: stopped (%s); first error: %s\n", name, e.what(), tap.first.c_str());
    fflush(stdout);
    return 1;
  }
  if (assertions_off()) {
    printf("%s: DIAGNOSTIC (RTL assertions off): %s: %s\n", name, errors ? "FAIL" : "no other error",
           errors ? tap.first.c_str() : note.c_str());
    fflush(stdout);
    return errors + 1;
  }
  if (errors)
    printf("%s: FAIL: %s\n", name, tap.first.empty() ? "errors counted without a message" : tap.first.c_str());
  else
    printf("%s: PASS: %s\n", name, note.c_str());
  fflush(stdout);
  return errors;
}

inline std::vector<Requester*> requesters(Harness& h, int n, int max_out) {
  std::vector<Requester*> v;
  for (int i = 0; i < n; i++)
    v.push_back(&h.add_requester(uint8_t(16 * i), uint8_t(16 * i + 15), uint8_t(i % h.cfg.domains), max_out));
  return v;
}

inline std::vector<uint32_t> strobes_full() { return {0xFFFFFFFFu, 0xFFFFFFFFu}; }

inline void partial_write(Bench& b, Requester& r, uint64_t line, uint8_t id, uint8_t dom,
                          TxnCallback cb = nullptr) {
  uint32_t s0 = uint32_t(b.h.rng()) & uint32_t(b.h.rng());
  uint32_t s1 = uint32_t(b.h.rng()) & uint32_t(b.h.rng());
  r.issue_write(line << 6, id, dom, {b.random_beat(), b.random_beat()}, {s0 | 1u, s1}, 1, 5, BURST_INCR, false,
                std::move(cb));
}

// both halves partial, so the write never covers the line
inline uint64_t partial_line_write(Bench& b, Requester& r, uint64_t line, uint8_t id, uint8_t domain, TxnCallback cb) {
  uint32_t s0 = uint32_t(b.h.rng()) & uint32_t(b.h.rng());
  uint32_t s1 = uint32_t(b.h.rng()) & uint32_t(b.h.rng());
  return r.issue_write(line << 6, id, domain, {b.random_beat(), b.random_beat()}, {s0 | 1u, s1 & ~1u}, 1, 5,
                       BURST_INCR, false, std::move(cb));
}

inline void set_quotas(Harness& h, const std::map<int, uint32_t>& quota) {
  for (int d = 0; d < h.cfg.domains; d++)
    if (!quota.count(d) && h.apb_write(reg::dom(d, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA write of 0 refused");
  for (auto& q : quota)
    if (h.apb_write(reg::dom(q.first, reg::MSHR_QUOTA), q.second))
      h.fail(fmt("MSHR_QUOTA[%d] write of %u refused", q.first, q.second));
}

inline bool idle(Harness& h) {
  for (int i = 0; i < h.num_requesters(); i++)
    if (!h.requester(i).idle()) return false;
  return true;
}

struct DownLog : Observer {
  Harness& h;
  std::map<uint64_t, int> reads, writes, writes_done;
  std::function<void(uint64_t)> on_ar, on_aw, on_write;
  bool print = false;  // downstream trace for a failure case
  explicit DownLog(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_dn_b(uint8_t id, uint64_t line, uint8_t resp) override {
    if (print) fprintf(stderr, "[%llu] dn B id %u line %011llx resp %u\n", (unsigned long long)h.cycle(), id,
                       (unsigned long long)line, resp);
  }
  void on_reset() override {
    reads.clear();
    writes.clear();
    writes_done.clear();
  }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    reads[addr >> 6]++;
    if (on_ar) on_ar(addr >> 6);
  }
  void on_dn_aw(uint8_t id, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    if (print) fprintf(stderr, "[%llu] dn AW id %u line %011llx\n", (unsigned long long)h.cycle(), id,
                       (unsigned long long)(addr >> 6));
    writes[addr >> 6]++;
    if (on_aw) on_aw(addr >> 6);
  }
  void on_dn_write(uint8_t, uint64_t line, const Line&, bool) override {
    writes_done[line]++;
    if (on_write) on_write(line);
  }
};

// one re-key: command, completion and the checks that follow it
struct Rekey {
  Bench& b;
  Harness& h;
  size_t word_start = 0;
  uint64_t started = 0;
  // live scans while the walk runs: both epochs, no line twice
  uint64_t scan_every = 1000, last_scan = 0;
  int scans = 0;
  explicit Rekey(Bench& bb) : b(bb), h(bb.h) {}

  bool start() {
    word_start = b.m.salts().words_used();
    if (word_start != h.trng.log().size())
      h.fail(fmt("TRNG words taken before the re-key (%zu) differ from the words one salt draw uses (%zu)",
                 h.trng.log().size(), word_start));
    started = h.cycle();
    if (h.apb_write(reg::CMD, 1)) {
      h.fail("CMD.REKEY refused while the block was idle");
      return false;
    }
    if (!(h.apb_rd(reg::STATUS) & 2)) h.fail("STATUS.REKEY_BUSY clear right after CMD.REKEY");
    return true;
  }

  // run until STATUS.WALKING reads 1
  bool wait_walking(uint64_t limit = 200000) {
    uint64_t t0 = h.cycle();
    while (h.cycle() - t0 < limit) {
      uint32_t s = h.apb_rd(reg::STATUS);
      if (s & 4) return true;
      if (!(s & 2)) return false;
    }
    return false;
  }

  // run until REKEY_BUSY clears; returns the cycles since the command
  uint64_t wait_done(uint64_t limit, const std::function<void()>& each = nullptr) {
    while (h.cycle() - started < limit) {
      if (each) each();
      uint32_t st = h.apb_rd(reg::STATUS);
      if (!(st & 2)) return h.cycle() - started;
      if ((st & 4) && scan_every && h.cycle() - last_scan >= scan_every) {
        last_scan = h.cycle();
        b.m.scan_arrays(true);
        scans++;
      }
    }
    h.fail(fmt("re-key not done %llu cycles after CMD.REKEY", (unsigned long long)limit));
    return limit;
  }

  // salts from the TRNG log, REKEY_DONE, epoch, and the array scan
  void check_after(bool clear_irq = true) {
    uint32_t st = h.apb_rd(reg::STATUS);
    if (st & 6) h.fail(fmt("STATUS %x after the re-key ended", st));
    uint32_t irq = h.apb_rd(reg::IRQ_STATUS);
    if (!(irq & 1)) h.fail("IRQ_STATUS.REKEY_DONE not set after the re-key");
    if (clear_irq) {
      h.apb_write(reg::IRQ_STATUS, 1);
      if (h.apb_rd(reg::IRQ_STATUS) & 1) h.fail("IRQ_STATUS.REKEY_DONE not cleared by writing one");
    }
    auto draw = derive_salts(h.trng.log(), word_start, b.m.geometry());
    if (!draw) {
      h.fail("TRNG log holds no complete salt draw after the re-key");
      return;
    }
    if (draw->next_word != h.trng.log().size())
      h.fail(fmt("re-key took %zu TRNG words, one draw is %zu", h.trng.log().size() - word_start,
                 draw->next_word - word_start));
    const SaltSet& cur = b.m.salts().current();
    bool same = cur.choice_seed == draw->salts.choice_seed && cur.bank.size() == draw->salts.bank.size();
    for (size_t i = 0; same && i < cur.bank.size(); i++)
      same = cur.bank[i].left == draw->salts.bank[i].left && cur.bank[i].right == draw->salts.bank[i].right;
    if (!same) h.fail("model salts differ from the draw derived from the TRNG log");
    if (((st >> 3) & 1) != b.m.salts().epoch())
      h.fail(fmt("STATUS.EPOCH %u, model epoch %u", (st >> 3) & 1, b.m.salts().epoch()));
    if (b.m.salts().previous_valid()) h.fail("model still holds previous salts after the walk");
    b.m.scan_arrays(true);
    int old = 0;
    for (int bank = 0; bank < h.cfg.r; bank++)
      for (int set = 0; set < h.cfg.sets; set++)
        for (auto& w : h.backdoor.ways(bank, set))
          if (w.valid && unsigned(w.epoch) != b.m.salts().epoch()) old++;
    if (old) h.fail(fmt("%d old-epoch lines in the arrays after REKEY_DONE", old));
  }
};

inline void rekey_start(Harness& h) {
  if (h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY refused while idle");
}

inline bool wait_walking(Harness& h, uint64_t limit = 200000) {
  uint64_t t0 = h.cycle();
  while (h.cycle() - t0 < limit) {
    uint32_t s = h.apb_rd(reg::STATUS);
    if (s & 4) return true;
    if (!(s & 2)) return false;
  }
  return false;
}

// after REKEY_BUSY clears: done flag, epoch, scan, no old-epoch line
inline void rekey_checks(Bench& b) {
  Harness& h = b.h;
  uint32_t st = h.apb_rd(reg::STATUS);
  if (st & 6) h.fail(fmt("STATUS %x after the re-key ended", st));
  if (!(h.apb_rd(reg::IRQ_STATUS) & 1)) h.fail("IRQ_STATUS.REKEY_DONE not set after the re-key");
  h.apb_write(reg::IRQ_STATUS, 1);
  if (((st >> 3) & 1) != b.m.salts().epoch()) h.fail("STATUS.EPOCH differs from the model's epoch");
  b.m.scan_arrays(true);
  int old = 0;
  for (int bank = 0; bank < h.cfg.r; bank++)
    for (int set = 0; set < h.cfg.sets; set++)
      for (auto& w : h.backdoor.ways(bank, set))
        if (w.valid && unsigned(w.epoch) != b.m.salts().epoch()) old++;
  if (old) h.fail(fmt("%d old-epoch lines in the arrays after REKEY_DONE", old));
}

}  // namespace cht
