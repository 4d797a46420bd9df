#pragma once

#include <cstdio>
#include <cstring>

#include "harness.h"
#include "ref_model.h"

namespace cht {

// harness, reference model and the usual start and finish of a top-level test
struct Bench {
  static HarnessOptions options(const TestContext& ctx, HarnessOptions o) {
    o.seed = ctx.seed;
    o.verbose = ctx.verbose;
    o.assertions = ctx.assertions;
    return o;
  }
  Harness h;
  RefModel m;

  explicit Bench(const TestContext& ctx, HarnessOptions o = HarnessOptions()) : h(options(ctx, o)), m(h) {}

  void start(int reset_cycles = 4) {
    h.reset(reset_cycles);
    h.wait_init();
  }

  // drain, scan the arrays, compare occupancy; returns the test's error count
  int finish(bool check_arrays = true) {
    h.drain();
    if (check_arrays) m.final_check();
    fprintf(stderr,
            "model: %llu reads (%llu racing a write) and %llu writebacks checked (%llu as an earlier value), %llu "
            "reads and %llu writebacks left unchecked\n",
            (unsigned long long)m.reads_checked(), (unsigned long long)m.reads_with_choice(),
            (unsigned long long)m.writebacks_checked(), (unsigned long long)m.writebacks_earlier(),
            (unsigned long long)m.reads_unchecked(), (unsigned long long)m.writebacks_unchecked());
    return h.errors();
  }

  Line random_line() {
    Line l;
    for (auto& b : l) b = uint8_t(h.rng());
    return l;
  }
  Beat random_beat() {
    Beat b;
    for (auto& x : b) x = uint8_t(h.rng());
    return b;
  }
  static std::vector<Beat> beats_of(const Line& l) {
    std::vector<Beat> v(2);
    std::memcpy(v[0].data(), l.data(), 32);
    std::memcpy(v[1].data(), l.data() + 32, 32);
    return v;
  }
};

// run a blocking transaction and return it
Txn blocking_read(Harness& h, Requester& r, uint64_t addr, uint8_t id, uint8_t domain, uint8_t len = 1,
                  uint8_t size = 5, uint8_t burst = BURST_INCR, bool lock = false, uint64_t limit = 100000);
Txn blocking_write(Harness& h, Requester& r, uint64_t addr, uint8_t id, uint8_t domain, const std::vector<Beat>& data,
                   const std::vector<uint32_t>& strb, uint8_t len = 1, uint8_t size = 5, uint8_t burst = BURST_INCR,
                   bool lock = false, uint64_t limit = 100000);

}  // namespace cht
