#include "test_util.h"
#include "traffic.h"

using namespace cht;

namespace {

// requester i drives domain i with IDs 16*i .. 16*i+15
void add_requesters(Harness& h, int n, int max_out) {
  for (int i = 0; i < n; i++)
    h.add_requester(uint8_t(16 * i), uint8_t(16 * i + 15), uint8_t(i % h.cfg.domains), max_out);
}

void backpressure(Harness& h) {
  for (int i = 0; i < h.num_requesters(); i++) h.requester(i).set_ready(0.6 + 0.1 * i, 0.7);
  h.opt.ar_valid = 0.8;
  h.opt.aw_valid = 0.8;
  h.opt.w_valid = 0.7;
  h.dram.knobs.read_lat_min = 10;
  h.dram.knobs.read_lat_max = 120;
  h.dram.knobs.write_lat_min = 5;
  h.dram.knobs.write_lat_max = 150;
  h.dram.knobs.ar_ready = 0.7;
  h.dram.knobs.aw_ready = 0.6;
  h.dram.knobs.w_ready = 0.7;
  h.dram.knobs.r_valid = 0.8;
  h.dram.knobs.b_valid = 0.8;
  h.dram.knobs.interleave = true;
}

// domain 1 gets two ways, domain 2 a small cap, domain 3 no ways: evictions, own-line
// replacement and non-allocating misses all happen in a short run
void partition(Harness& h) {
  if (h.cfg.domains > 1) h.apb_write(reg::dom(1, reg::WAY_MASK), 0x3);
  if (h.cfg.domains > 2) h.apb_write(reg::dom(2, reg::OCC_CAP), 48);
  if (h.cfg.domains > 3) h.apb_write(reg::dom(3, reg::WAY_MASK), 0);
}

}  // namespace

CHT_TEST(random) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 8);
  b.start();
  backpressure(h);
  partition(h);
  TrafficKnobs k;
  k.total = scaled(ctx, 20000);
  k.pool_lines = 6000;
  k.hot_lines = 48;
  k.p_illegal = 0.02;
  k.scan_every = 5000;
  Traffic t(b, k);
  t.run();
  int e = b.finish();
  fprintf(stderr, "random: %d transactions, %llu cycles, %llu reads and %llu writebacks checked (%llu unchecked), %llu memory reads\n",
          t.completed(), (unsigned long long)h.cycle(), (unsigned long long)b.m.reads_checked(),
          (unsigned long long)b.m.writebacks_checked(), (unsigned long long)b.m.unchecked(), (unsigned long long)h.dram.stats().reads);
  return e;
}

// short random run with hot lines only: many hits, merges and same-line reads racing writes
CHT_TEST(random_hot) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 12);
  b.start();
  backpressure(h);
  h.dram.knobs.interleave = false;
  h.dram.knobs.out_of_order = true;
  TrafficKnobs k;
  k.total = scaled(ctx, 6000);
  k.pool_lines = 40;
  k.hot_lines = 8;
  k.hot_frac = 0.5;
  k.p_write = 0.5;
  Traffic t(b, k);
  t.run();
  return b.finish();
}

CHT_TEST(reset_mid_traffic) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 8);
  b.start();
  backpressure(h);
  TrafficKnobs k;
  k.total = 1 << 30;  // cut by the resets
  k.pool_lines = 3000;
  Traffic t(b, k);
  // run part way, reset while everything is in flight, then run again
  for (int round = 0; round < 3; round++) {
    uint64_t until = h.cycle() + 2000 + h.rand_range(0, 2000);
    while (h.cycle() < until) {
      t.step();
      h.tick();
    }
    int in_flight = 0;
    for (int i = 0; i < h.num_requesters(); i++) in_flight += h.requester(i).outstanding();
    if (in_flight == 0) h.fail("reset_mid_traffic: nothing in flight at the reset");
    t.forget_outstanding();
    h.reset(int(h.rand_range(1, 5)));
    // first cycle after reset: requests already valid
    t.step();
    h.wait_init();
  }
  t.stop();
  h.drain();
  TrafficKnobs k2 = k;
  k2.total = scaled(ctx, 3000);
  Traffic t2(b, k2);
  t2.run();
  return b.finish();
}

CHT_TEST(reset_mshrs_busy) {
  Bench b(ctx);
  Harness& h = b.h;
  int n = h.cfg.mshrs;
  std::vector<Requester*> rq;
  for (int d = 0; d < h.cfg.domains; d++) rq.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 64));
  b.start();
  h.dram.knobs.read_lat_min = 3000;
  h.dram.knobs.read_lat_max = 4000;
  // default quotas give every domain MSHRS / DOMAINS entries
  for (int i = 0; i < n; i++) {
    int d = i % h.cfg.domains;
    rq[size_t(d)]->read_line(0x100000 + uint64_t(i) * 0x1357, uint8_t(16 * d + (i / h.cfg.domains)), uint8_t(d));
  }
  h.tick(400);
  uint32_t in_use = 0;
  for (int d = 0; d < h.cfg.domains; d++) in_use += h.apb_rd(reg::dom(d, reg::MSHR_IN_USE));
  if (in_use != uint32_t(n)) {
    char buf[120];
    snprintf(buf, sizeof buf, "MSHR_IN_USE sums to %u with %d misses outstanding on slow memory", in_use, n);
    h.fail(buf);
  }
  if (h.dram.reads_outstanding() != n) {
    char buf[120];
    snprintf(buf, sizeof buf, "%d memory reads outstanding, expected %d", h.dram.reads_outstanding(), n);
    h.fail(buf);
  }
  h.reset(3);
  h.dram.knobs.read_lat_min = 10;
  h.dram.knobs.read_lat_max = 60;
  // access in the first cycle after the reset
  for (int i = 0; i < n; i++) {
    int d = i % h.cfg.domains;
    rq[size_t(d)]->read_line(0x100000 + uint64_t(i) * 0x1357, uint8_t(16 * d + (i / h.cfg.domains)), uint8_t(d));
    if (i % 3 == 0) rq[size_t(d)]->write_line(0x200000 + uint64_t(i), uint8_t(16 * d), uint8_t(d), b.random_line());
  }
  h.wait_init();
  h.drain();
  for (int d = 0; d < h.cfg.domains; d++)
    if (h.apb_rd(reg::dom(d, reg::MSHR_IN_USE)) != 0) h.fail("MSHR_IN_USE not zero after the traffic drained");
  TrafficKnobs k;
  k.total = scaled(ctx, 1000);
  Traffic t(b, k);
  t.run();
  return b.finish();
}

// way masks, caps, weights and quotas rewritten under traffic
CHT_TEST(random_config) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 10);
  b.start();
  backpressure(h);
  TrafficKnobs k;
  k.total = scaled(ctx, 8000);
  k.pool_lines = 5000;
  k.p_other_domain = 0.3;
  Traffic t(b, k);
  const Config& c = h.cfg;
  std::vector<uint32_t> quota(size_t(c.domains), uint32_t(c.mshrs / c.domains));
  uint32_t all_ways = (1u << c.ways) - 1;
  uint64_t next = h.cycle() + 1000;
  int rewrites = 0;
  auto dump = [&] {
    for (int i = 0; i < c.domains; i++)
      fprintf(stderr, "  domain %d: quota %u (reg %u) in use %u mask %x cap %u weight %u occupancy %u\n", i,
              quota[size_t(i)], h.apb_rd(reg::dom(i, reg::MSHR_QUOTA)), h.apb_rd(reg::dom(i, reg::MSHR_IN_USE)),
              h.apb_rd(reg::dom(i, reg::WAY_MASK)), h.apb_rd(reg::dom(i, reg::OCC_CAP)),
              h.apb_rd(reg::dom(i, reg::WEIGHT)), h.apb_rd(reg::dom(i, reg::OCCUPANCY)));
    for (int i = 0; i < h.num_requesters(); i++)
      fprintf(stderr, "  requester %d: %d outstanding, %zu queued\n", i, h.requester(i).outstanding(),
              h.requester(i).queued());
    fprintf(stderr, "  memory: %d reads, %d writes outstanding\n", h.dram.reads_outstanding(), h.dram.writes_outstanding());
  };
  uint64_t last_done = 0, last_change = h.cycle();
  while (!(t.issued() >= k.total && t.completed() >= t.issued())) {
    t.step();
    h.tick();
    if (uint64_t(t.completed()) != last_done) {
      last_done = uint64_t(t.completed());
      last_change = h.cycle();
    }
    if (h.cycle() - last_change == 40000) {
      fprintf(stderr, "random_config: no completion for 40000 cycles at cycle %llu\n", (unsigned long long)h.cycle());
      dump();
    }
    if (h.cycle() < next) continue;
    next = h.cycle() + 500 + h.rand_range(0, 1500);
    rewrites++;
    int d = int(h.rand_range(0, uint64_t(c.domains) - 1));
    switch (h.rand_range(0, 3)) {
      case 0: {
        uint32_t m = h.urand() < 0.15 ? 0 : (h.urand() < 0.5 ? all_ways : uint32_t(h.rng()) & all_ways);
        if (h.apb_write(reg::dom(d, reg::WAY_MASK), m)) h.fail("WAY_MASK write refused");
        break;
      }
      case 1: {
        uint32_t cap = h.urand() < 0.5 ? uint32_t(h.rand_range(0, 64)) : uint32_t(c.r * c.sets * c.ways);
        if (h.apb_write(reg::dom(d, reg::OCC_CAP), cap)) h.fail("OCC_CAP write refused");
        break;
      }
      case 2:
        if (h.apb_write(reg::dom(d, reg::WEIGHT), uint32_t(h.rand_range(0, 15)))) h.fail("WEIGHT write refused");
        break;
      default: {
        // move quota between two domains, lowering first; sometimes try to exceed the sum
        int e = int(h.rand_range(0, uint64_t(c.domains) - 1));
        uint32_t sum = 0;
        for (auto q : quota) sum += q;
        if (h.urand() < 0.2) {
          uint32_t over = quota[size_t(d)] + uint32_t(c.mshrs) - sum + 1;
          if (!h.apb_write(reg::dom(d, reg::MSHR_QUOTA), over)) h.fail("MSHR_QUOTA above the sum accepted");
          break;
        }
        uint32_t give = uint32_t(h.rand_range(0, quota[size_t(d)]));
        if (h.apb_write(reg::dom(d, reg::MSHR_QUOTA), quota[size_t(d)] - give)) h.fail("MSHR_QUOTA lowering refused");
        quota[size_t(d)] -= give;
        if (h.apb_write(reg::dom(e, reg::MSHR_QUOTA), quota[size_t(e)] + give)) h.fail("MSHR_QUOTA raise within the sum refused");
        quota[size_t(e)] += give;
        break;
      }
    }
    // a domain left without quota stalls the shared channel once its queue fills (as
    // specified), so every domain gets one entry back from the largest quota
    for (int i = 0; i < c.domains; i++) {
      if (quota[size_t(i)] != 0) continue;
      size_t big = 0;
      for (size_t j = 0; j < quota.size(); j++)
        if (quota[j] > quota[big]) big = j;
      if (h.apb_write(reg::dom(int(big), reg::MSHR_QUOTA), quota[big] - 1)) h.fail("MSHR_QUOTA lowering refused");
      quota[big]--;
      if (h.apb_write(reg::dom(i, reg::MSHR_QUOTA), 1)) h.fail("MSHR_QUOTA raise within the sum refused");
      quota[size_t(i)] = 1;
    }
    if (h.cycle() > 20'000'000) {
      h.fail("random_config: traffic did not finish");
      break;
    }
  }
  // restore quotas so the drain cannot wait on an empty one
  for (int i = 0; i < c.domains; i++) h.apb_write(reg::dom(i, reg::MSHR_QUOTA), 0);
  for (int i = 0; i < c.domains; i++) h.apb_write(reg::dom(i, reg::MSHR_QUOTA), uint32_t(c.mshrs / c.domains));
  fprintf(stderr, "random_config: %d rewrites\n", rewrites);
  return b.finish();
}

// re-keys under traffic; lines move between epochs
CHT_TEST(random_rekey) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 8);
  b.start();
  backpressure(h);
  h.trng.valid_prob = 0.5;
  partition(h);
  TrafficKnobs k;
  k.total = scaled(ctx, 10000);
  k.pool_lines = 4000;
  k.scan_every = 2500;
  Traffic t(b, k);
  int rekeys = 0;
  uint64_t next = h.cycle() + 3000;
  bool busy = false;
  while (!(t.issued() >= k.total && t.completed() >= t.issued())) {
    t.step();
    h.tick();
    if (h.cycle() < next) continue;
    next = h.cycle() + 200;
    uint32_t st = h.apb_rd(reg::STATUS);
    if (busy && !(st & 2)) {
      busy = false;
      if (!(h.apb_rd(reg::IRQ_STATUS) & 1)) h.fail("REKEY_DONE not set at the end of a re-key");
      h.apb_write(reg::IRQ_STATUS, 1);
      next = h.cycle() + 2000 + h.rand_range(0, 4000);
    } else if (!busy) {
      if (h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY refused while idle");
      busy = true;
      rekeys++;
    }
    if (h.cycle() > 30'000'000) {
      h.fail("random_rekey: traffic did not finish");
      break;
    }
  }
  h.drain();
  if (!h.run_until([&] { return (h.apb_rd(reg::STATUS) & 6) == 0; }, 2'000'000)) h.fail("re-key did not finish");
  fprintf(stderr, "random_rekey: %d re-keys, epoch %u\n", rekeys, b.m.salts().epoch());
  if (((h.apb_rd(reg::STATUS) >> 3) & 1) != b.m.salts().epoch()) h.fail("STATUS.EPOCH differs from the model's epoch");
  return b.finish();
}

// slow memory, slow response channels and deep outstanding counts: full MSHR file, WAIT
// chains and response-space limits
CHT_TEST(random_stress) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 16);
  b.start();
  backpressure(h);
  for (int i = 0; i < h.num_requesters(); i++) h.requester(i).set_ready(0.15 + 0.1 * i, 0.3);
  h.dram.knobs.read_lat_min = 100;
  h.dram.knobs.read_lat_max = 600;
  h.dram.knobs.write_lat_min = 50;
  h.dram.knobs.write_lat_max = 700;
  partition(h);
  TrafficKnobs k;
  k.total = scaled(ctx, 6000);
  k.pool_lines = 3000;
  k.hot_lines = 24;
  k.hot_frac = 0.4;
  k.p_illegal = 0.03;
  k.p_other_domain = 0.2;
  Traffic t(b, k);
  t.run();
  return b.finish();
}

// Memory answers fills and writebacks with errors under random traffic. One error of every kind is
// placed on a line of its own outside the traffic's pool, issued at a random point of the run, and
// further errors are drawn at random.
static int random_errors_run(const TestContext& ctx) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 8);
  b.start();
  backpressure(h);
  partition(h);
  h.dram.knobs.read_error_prob = 0.01;
  h.dram.knobs.write_error_prob = 0.02;
  TrafficKnobs k;
  k.total = scaled(ctx, 6000);
  k.pool_lines = 3000;
  k.hot_lines = 32;
  Traffic t(b, k);

  // fills failing with SLVERR and DECERR on either beat, and writes of domain 3, which has no ways,
  // going to memory into SLVERR and DECERR
  struct Placed {
    int issue_at;
    uint64_t line;
    bool write;
    uint8_t resp;
    int beat;
  };
  std::vector<Placed> placed;
  const uint64_t placed_base = k.pool_base + k.pool_span + 0x1000;
  for (int kind = 0; kind < 6; kind++) {
    Placed p;
    p.issue_at = int(h.rand_range(0, uint64_t(k.total) - 1));
    p.line = placed_base + uint64_t(kind) * 0x100 + h.rand_range(0, 0xFF);
    p.write = kind >= 4;
    p.resp = kind & 1 ? RESP_DECERR : RESP_SLVERR;
    p.beat = kind >> 1 & 1;
    placed.push_back(p);
  }
  int placed_issued = 0, placed_done = 0;
  auto issue_placed = [&](const Placed& p) {
    placed_issued++;
    if (p.write) {
      h.dram.inject_write_error(p.line, p.resp);
      Requester& r = h.requester(3);
      r.write_line(p.line, uint8_t(h.rand_range(r.id_lo(), r.id_hi())), 3, b.random_line(),
                   [&](const Txn&) { placed_done++; });
      return;
    }
    h.dram.inject_read_error(p.line, p.resp, p.beat);
    Requester& r = h.requester(int(h.rand_range(0, 2)));
    r.read_line(p.line, uint8_t(h.rand_range(r.id_lo(), r.id_hi())), r.domain(), [&, p](const Txn& x) {
      placed_done++;
      for (size_t i = 0; i < x.resp.size(); i++)
        if (x.resp[i] != RESP_SLVERR)
          h.fail(fmt("read of line %011llx whose fill failed with %s on beat %d: RRESP %u on beat %zu, expected SLVERR",
                     (unsigned long long)p.line, p.resp == RESP_DECERR ? "DECERR" : "SLVERR", p.beat, x.resp[i], i));
    });
  };

  uint64_t limit = h.cycle() + 20'000'000;
  while (!(t.issued() >= k.total && t.completed() >= t.issued() && placed_done == placed_issued)) {
    for (auto& p : placed)
      if (p.issue_at >= 0 && p.issue_at <= t.issued()) {
        issue_placed(p);
        p.issue_at = -1;
      }
    t.step();
    h.tick();
    if (h.cycle() > limit) {
      h.fail("random_errors: traffic did not finish");
      break;
    }
  }
  h.dram.knobs.read_error_prob = 0;
  h.dram.knobs.write_error_prob = 0;
  h.drain();

  const DramStats& st = h.dram.stats();
  const char* resp_name[2] = {"SLVERR", "DECERR"};
  for (int decerr = 0; decerr < 2; decerr++) {
    for (int beat = 0; beat < 2; beat++)
      if (st.read_error_kinds[decerr][beat] == 0)
        h.fail(fmt("random_errors: no fill answered %s on beat %d", resp_name[decerr], beat));
    if (st.write_error_kinds[decerr] == 0) h.fail(fmt("random_errors: no writeback answered %s", resp_name[decerr]));
  }
  if ((h.apb_rd(reg::IRQ_STATUS) & 2) == 0) h.fail("WB_ERROR clear after failed writebacks");
  uint64_t captured =
      uint64_t(h.apb_rd(reg::WB_ERR_ADDR_LO)) | (uint64_t(h.apb_rd(reg::WB_ERR_ADDR_HI) & 0xFFFF) << 32);
  if (!b.m.wb_error_seen() || captured != b.m.wb_error_addr())
    h.fail(fmt("WB_ERR_ADDR %012llx, the first failed writeback was %012llx", (unsigned long long)captured,
               (unsigned long long)b.m.wb_error_addr()));
  fprintf(stderr,
          "random_errors: seed %llu, %llu fill errors (SLVERR beat 0/1 %llu/%llu, DECERR %llu/%llu), %llu writeback "
          "errors (SLVERR %llu, DECERR %llu)\n",
          (unsigned long long)ctx.seed, (unsigned long long)st.read_errors,
          (unsigned long long)st.read_error_kinds[0][0], (unsigned long long)st.read_error_kinds[0][1],
          (unsigned long long)st.read_error_kinds[1][0], (unsigned long long)st.read_error_kinds[1][1],
          (unsigned long long)st.write_errors, (unsigned long long)st.write_error_kinds[0],
          (unsigned long long)st.write_error_kinds[1]);
  return b.finish();
}

CHT_TEST(random_errors) { return random_errors_run(ctx); }

// the same test at a second seed, so that every build runs two
CHT_TEST(random_errors_second_seed) {
  TestContext other = ctx;
  other.seed = ctx.seed + 1000;
  return random_errors_run(other);
}

// Writes and reads aimed at lines with writes of other IDs outstanding, from the requester's own
// domain and from others. Each read is checked against every order of the racing writes, and a
// whole-line read of every raced line at the end checks the value the races left.
static int write_races_run(Bench& b, Traffic& t) {
  Harness& h = b.h;
  t.run();
  h.drain();
  Requester& r = h.requester(0);
  for (uint64_t line : t.raced_lines()) r.read_line(line, uint8_t(h.rand_range(r.id_lo(), r.id_hi())), r.domain());
  h.drain();

  const RaceStats& s = t.races();
  fprintf(stderr,
          "%d writes and %d reads aimed at writes of other IDs (writes %d whole-line, %d partial, %d meeting their own "
          "domain, %d another, %d overlapping), %d not placed, %zu lines read back\n",
          s.writes, s.reads, s.full, s.partial, s.same_domain, s.other_domain, s.overlapping, s.missed,
          t.raced_lines().size());
  if (s.full == 0) h.fail("no whole-line write raced a write of another ID");
  if (s.partial == 0) h.fail("no partial write raced a write of another ID");
  if (s.same_domain == 0) h.fail("no write raced a write of another ID in its own domain");
  if (s.other_domain == 0) h.fail("no write raced a write of another domain");
  if (s.overlapping == 0) h.fail("no racing writes shared a byte");
  if (s.reads == 0) h.fail("no read raced writes of other IDs");
  if (b.m.reads_with_choice() == 0) h.fail("no read had more than one allowed value");
  return b.finish();
}

// racing writes under backpressure, with way partitions and a domain that does not allocate
CHT_TEST(random_write_races) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 8);
  b.start();
  backpressure(h);
  partition(h);
  TrafficKnobs k;
  k.total = scaled(ctx, 12000);
  k.pool_lines = 2000;
  k.hot_lines = 32;
  k.hot_frac = 0.4;
  k.p_write = 0.5;
  k.p_race = 0.3;
  k.p_other_domain = 0.2;
  k.scan_every = 4000;
  Traffic t(b, k);
  return write_races_run(b, t);
}

// racing writes on a few hot lines with slow memory, so many races meet a miss or an eviction in flight
CHT_TEST(random_write_races_hot) {
  Bench b(ctx);
  Harness& h = b.h;
  add_requesters(h, 4, 12);
  b.start();
  backpressure(h);
  partition(h);
  h.dram.knobs.interleave = false;
  h.dram.knobs.read_lat_min = 60;
  h.dram.knobs.read_lat_max = 300;
  TrafficKnobs k;
  k.total = scaled(ctx, 6000);
  k.pool_lines = 64;
  k.hot_lines = 8;
  k.hot_frac = 0.5;
  k.p_write = 0.6;
  k.p_full = 0.5;
  k.p_race = 0.5;
  k.p_other_domain = 0.3;
  Traffic t(b, k);
  return write_races_run(b, t);
}
