#include <algorithm>
#include <cmath>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "hit_timing.h"
#include "test_util.h"

using namespace cht;

namespace {

constexpr uint64_t HIT_LATENCY_LIMIT = 9;
constexpr int INGRESS_DEPTH = 4;

// Domain 1 reads every few cycles in the partition and error tests, so at many of its handshakes four of
// its IDs may still hold order entries and the interface binds no latency. At least this share of its
// read hits must be timed.
constexpr double MIN_TIMED_SHARE = 1.0 / 3;

// downstream read requests per line (cycle of the latest AR)
struct MemoryReads : Observer {
  Harness& h;
  std::map<uint64_t, uint64_t> ar;
  explicit MemoryReads(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override { ar.clear(); }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override { ar[line_of(addr)] = h.cycle(); }
};

bool wait_ar(Harness& h, const MemoryReads& reads, uint64_t line, uint64_t limit = 5000) {
  return h.run_until([&] { return reads.ar.count(line) != 0; }, limit);
}

// every other domain's quota to zero first, so the sum stays within MSHRS
std::vector<uint64_t> warm(Harness& h, Requester& r, uint64_t base, int n) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < n; i++) lines.push_back(base + uint64_t(i) * 0x3D);
  for (auto l : lines) r.read_line(l, r.id_lo(), r.domain());
  h.drain();
  return lines;
}

// per-domain registers that erroneous requests must leave alone
struct DomainCounters {
  std::vector<uint32_t> hits, misses, occupancy, in_use;
  static DomainCounters read(Harness& h) {
    DomainCounters c;
    for (int d = 0; d < h.cfg.domains; d++) {
      c.hits.push_back(h.apb_rd(reg::dom(d, reg::HIT_COUNT)));
      c.misses.push_back(h.apb_rd(reg::dom(d, reg::MISS_COUNT)));
      c.occupancy.push_back(h.apb_rd(reg::dom(d, reg::OCCUPANCY)));
      c.in_use.push_back(h.apb_rd(reg::dom(d, reg::MSHR_IN_USE)));
    }
    return c;
  }
};

uint8_t bad_domain(const Harness& h, int k) { return uint8_t(h.cfg.domains + k % (16 - h.cfg.domains)); }

}  // namespace

// one full ID from several domains, the first a miss or a request waiting for a token
CHT_TEST(full_id_order_domains) {
  return verdict("full_id_order_domains", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    std::vector<Requester*> rq;
    for (int d = 0; d < 3; d++) rq.push_back(&h.add_requester(0, 255, uint8_t(d), 32));
    MemoryReads reads(h);
    b.start();
    set_quotas(h, {{0, 4}, {1, 4}, {2, 4}});
    std::vector<std::vector<uint64_t>> hot;
    for (int d = 0; d < 3; d++) hot.push_back(warm(h, *rq[size_t(d)], 0x400000 + 0x10000 * uint64_t(d), 16));

    const int rounds = std::max(16, int(32 * ctx.scale));
    uint64_t next = 0x440000;
    int tokenless = 0;
    for (int k = 0; k < rounds; k++) {
      bool writes = k % 2 == 1;
      bool no_token = k % 4 >= 2;
      uint8_t id = uint8_t(h.rand_range(0, 255));
      Completions c;
      std::vector<uint64_t> same_id;
      auto request = [&](int d, uint64_t line) {
        return writes ? partial_line_write(b, *rq[size_t(d)], line, id, uint8_t(d), c.cb())
                      : rq[size_t(d)]->read_line(line, id, uint8_t(d), c.cb());
      };
      if (no_token) {
        // domain 0 spends its four tokens on misses of two other IDs, then its request of the ID waits
        std::vector<uint64_t> held;
        for (int i = 0; i < 4; i++) {
          uint64_t l = next++;
          h.dram.set_read_latency(l, 300);
          held.push_back(l);
          rq[0]->read_line(l, uint8_t(id ^ (0x81 + (i & 1))), 0, c.cb());
        }
        for (auto l : held)
          if (!wait_ar(h, reads, l)) h.fail(fmt("round %d: a token-holding miss never read memory", k));
        same_id.push_back(request(0, hot[0][size_t(k) % 16]));
        tokenless++;
      } else {
        uint64_t x = next++;
        h.dram.set_read_latency(x, 300);
        same_id.push_back(request(0, x));
      }
      h.tick();
      same_id.push_back(request(1, hot[1][size_t(k) % 16]));
      h.tick();
      same_id.push_back(request(2, hot[2][size_t(k + 3) % 16]));
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      check_order(h, c, same_id, fmt("round %d (%s, ID %02x%s)", k, writes ? "AW" : "AR", id,
                                     no_token ? ", first request without a token" : ""));
    }
    note = fmt("%d rounds of one ID from domains 0, 1 and 2 in order, %d with domain 0's request waiting for a token",
               rounds, tokenless);
    return b.finish();
  });
}

// IDs equal in bits [3:0]: one domain's miss must not delay another domain's hit
CHT_TEST(upper_id_bits_independent) {
  return verdict("upper_id_bits_independent", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& r1 = h.add_requester(0, 255, 1, 16);
    MemoryReads reads(h);
    b.start();
    auto hot = warm(h, r1, 0x480000, 16);

    const int rounds = std::max(16, int(32 * ctx.scale));
    uint64_t next = 0x4A0000, worst = 0;
    int late = 0;
    for (int k = 0; k < rounds; k++) {
      uint8_t low = uint8_t(h.rand_range(0, 15));
      uint8_t high_miss = uint8_t(h.rand_range(1, 15));
      uint8_t high_hit = uint8_t((high_miss + h.rand_range(1, 15)) % 16);
      uint8_t miss_id = uint8_t(high_miss << 4 | low), hit_id = uint8_t(high_hit << 4 | low);
      uint64_t x = next++;
      h.dram.set_read_latency(x, 400);
      Completions c;
      uint64_t miss = r0.read_line(x, miss_id, 0, c.cb());
      if (!wait_ar(h, reads, x)) h.fail(fmt("round %d: the miss never read memory", k));
      h.tick(int(h.rand_range(0, 20)));
      uint64_t hit = r1.read_line(hot[size_t(k) % hot.size()], hit_id, 1, c.cb());
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      if (!c.finished(miss) || !c.finished(hit)) {
        h.fail(fmt("round %d: a request never completed", k));
        continue;
      }
      uint64_t latency = c.at(hit).latency();
      worst = std::max(worst, latency);
      if (latency > HIT_LATENCY_LIMIT || c.pos(hit) > c.pos(miss)) {
        late++;
        h.fail(fmt("round %d: hit ID %02x of domain 1 took %llu cycles (limit %llu) behind miss ID %02x of domain 0 "
                   "(%s)",
                   k, hit_id, (unsigned long long)latency, (unsigned long long)HIT_LATENCY_LIMIT, miss_id,
                   c.pos(hit) > c.pos(miss) ? "completed after the miss" : "completed first"));
      }
    }
    note = fmt("%d rounds, worst hit latency %llu cycles (limit %llu)", rounds, (unsigned long long)worst,
               (unsigned long long)HIT_LATENCY_LIMIT);
    return b.finish();
  });
}

// four read IDs of domain 0 outstanding: a fifth waits, other domains and domain 0's writes go on
CHT_TEST(id_partition_full_holds_domain) {
  return verdict("id_partition_full_holds_domain", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    const int M = h.cfg.mshrs;
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    Requester& r1 = h.add_requester(0, 255, 1, 32);
    MemoryReads reads(h);
    HitTiming timing(h);
    b.start();
    set_quotas(h, {{0, uint32_t(M / 2)}, {1, uint32_t(M / 4)}});
    auto hot0 = warm(h, r0, 0x500000, 16);
    auto hot1 = warm(h, r1, 0x510000, 16);

    const int rounds = std::max(8, int(16 * ctx.scale));
    uint64_t next = 0x520000, worst = 0;
    int timed = 0, hits = 0;
    std::map<std::string, int> untimed;
    for (int k = 0; k < rounds; k++) {
      // distinct in bits [3:0] as well, so that no request waits on another's ID under either rule
      std::set<uint8_t> used;
      auto fresh_id = [&] {
        for (;;) {
          uint8_t id = uint8_t(h.rand_range(0, 255));
          if (used.insert(id & 0x0F).second) return id;
        }
      };
      Completions c;
      std::vector<uint64_t> misses;
      std::vector<uint64_t> lines;
      for (int i = 0; i < 4; i++) {
        uint64_t l = next++;
        h.dram.set_read_latency(l, 400 + 10 * i);
        lines.push_back(l);
        misses.push_back(r0.read_line(l, fresh_id(), 0, c.cb()));
      }
      for (auto l : lines)
        if (!wait_ar(h, reads, l)) h.fail(fmt("round %d: a miss never read memory", k));

      uint64_t fifth = r0.read_line(hot0[size_t(k) % 16], fresh_id(), 0, c.cb());
      h.tick(4);
      uint64_t write = partial_line_write(b, r0, hot0[size_t(k + 7) % 16], fresh_id(), 0, c.cb());
      std::vector<uint64_t> others;
      for (int i = 0; i < 6; i++) {
        h.tick(int(h.rand_range(1, 6)));
        others.push_back(r1.read_line(hot1[size_t(k + i) % 16], fresh_id(), 1, c.cb()));
      }
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));

      uint64_t first_free = UINT64_MAX;
      for (auto s : misses)
        if (c.finished(s)) first_free = std::min(first_free, c.at(s).done_cycle);
      if (first_free == UINT64_MAX || !c.finished(fifth) || !c.finished(write)) {
        h.fail(fmt("round %d: a request of domain 0 never completed", k));
        continue;
      }
      if (c.at(fifth).first_cycle <= first_free)
        h.fail(fmt("round %d: a fifth read ID of domain 0 responded at cycle %llu, before any of its four outstanding "
                   "IDs completed (first at %llu)",
                   k, (unsigned long long)c.at(fifth).first_cycle, (unsigned long long)first_free));
      if (c.at(write).done_cycle >= first_free)
        h.fail(fmt("round %d: domain 0's write hit waited for its full read partition", k));
      for (auto s : others) {
        if (!c.finished(s)) continue;
        hits++;
        HitTiming::Expectation e = timing.expect(s);
        if (!e.timed()) {
          untimed[e.kind == HitTiming::HELD ? e.why : HitTiming::name(e.kind)]++;
          continue;
        }
        timed++;
        worst = std::max(worst, e.latency);
        if (e.late())
          h.fail(fmt("round %d: read hit of domain 1 (%s) took %llu cycles while domain 0's partition was full "
                     "(bound %llu)",
                     k, HitTiming::name(e.kind), (unsigned long long)e.latency, (unsigned long long)e.bound));
      }
    }
    std::string held;
    for (auto& kv : untimed) held += fmt(", %d %s", kv.second, kv.first.c_str());
    if (timed < MIN_TIMED_SHARE * hits)
      h.fail(fmt("only %d of domain 1's %d read hits were timed%s", timed, hits, held.c_str()));
    note = fmt("%d rounds, %d of domain 1's %d read hits timed%s, worst %llu cycles", rounds, timed, hits,
               held.c_str(), (unsigned long long)worst);
    return b.finish();
  });
}

// Weights 4:2:1 over three domains reading hits. The master keeps every domain's ingress queue
// full: it presents the next request only once the channel is free, and only for a domain whose
// queue has room, counted from the port's acceptances and the pipeline's issues. RREADY is high
// half of the time, so admission waits on shared R space and the queues fill behind it. Each
// domain has its own values of ID[3:0], so the port's same-ID guard never holds the channel.
CHT_TEST(wrr_three_domains) {
  return verdict("wrr_three_domains", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    const int D = 3;
    const uint32_t weight[D] = {4, 2, 1};
    std::vector<Requester*> rq;
    for (int d = 0; d < D; d++) rq.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 64));
    b.start();
    set_quotas(h, {{0, uint32_t(h.cfg.mshrs / D)}, {1, uint32_t(h.cfg.mshrs / D)}, {2, uint32_t(h.cfg.mshrs / D)}});
    for (int d = 0; d < D; d++)
      if (h.apb_write(reg::dom(d, reg::WEIGHT), weight[d])) h.fail("WEIGHT write refused");
    std::vector<std::vector<uint64_t>> lines;
    for (int d = 0; d < D; d++) lines.push_back(warm(h, *rq[size_t(d)], 0x580000 + 0x10000 * uint64_t(d), 64));

    struct Accepts : Observer {
      std::vector<uint64_t> count = std::vector<uint64_t>(3, 0);
      void on_up_accept(const Txn& t) override {
        if (!t.write && t.domain < 3) count[t.domain]++;
      }
    } accepts;
    h.add_observer(&accepts);
    std::vector<uint64_t> admitted(D, 0), issued(D, 0), done(D, 0);
    h.on_issue([&](const IssueEvent& e, const Txn*) {
      if (!e.is_write && !e.is_error && e.domain < D) admitted[e.domain]++;
    });
    auto queued = [&](int d) { return int64_t(accepts.count[size_t(d)]) - int64_t(admitted[size_t(d)]); };

    bool feeding = true, counting = false;
    uint64_t window_start = 0;
    int turn = 0;
    std::vector<uint64_t> empty_cycles(D, 0);
    for (int d = 0; d < D; d++)
      rq[size_t(d)]->set_callback([&, d](const Txn&) {
        if (counting) done[size_t(d)]++;
      });
    h.add_hook([&] {
      if (counting)
        for (int d = 0; d < D; d++)
          if (queued(d) <= 0) empty_cycles[size_t(d)]++;
      if (!feeding) return;
      uint64_t on_channel = 0;
      for (int d = 0; d < D; d++) on_channel += issued[size_t(d)] - accepts.count[size_t(d)];
      if (on_channel) return;
      int pick = -1;
      for (int k = 0; k < D; k++) {
        int d = (turn + k) % D;
        if (queued(d) < INGRESS_DEPTH && (pick < 0 || queued(d) < queued(pick))) pick = d;
      }
      if (pick < 0) return;
      const auto& own = lines[size_t(pick)];
      uint64_t i = issued[size_t(pick)]++;
      rq[size_t(pick)]->read_line(own[i % own.size()], uint8_t(16 * pick + 5 * pick + i % 5), uint8_t(pick));
      turn = (pick + 1) % D;
    });

    for (auto* r : rq) r->set_ready(0.5, 1.0);
    h.tick(500);
    const uint64_t window = std::max<uint64_t>(2000, uint64_t(6000 * ctx.scale));
    counting = true;
    window_start = h.cycle();
    h.tick(int(window));
    counting = false;
    feeding = false;
    h.drain();
    for (int d = 0; d < D; d++) rq[size_t(d)]->set_callback(nullptr);

    uint64_t total = done[0] + done[1] + done[2];
    uint32_t weight_sum = weight[0] + weight[1] + weight[2];
    if (total < 16 * weight_sum)
      h.fail(fmt("%llu completions in the window, fewer than 16 rounds of %u", (unsigned long long)total, weight_sum));
    std::string split;
    for (int d = 0; d < D; d++) {
      double share = total ? double(done[size_t(d)]) / double(total) : 0.0;
      double expected = double(weight[d]) / double(weight_sum);
      split += fmt("%s%llu", d ? ":" : "", (unsigned long long)done[size_t(d)]);
      if (std::fabs(share / expected - 1.0) > 0.10)
        h.fail(fmt("domain %d (weight %u) completed %llu of %llu reads, share %.3f, expected %.3f within 10%%", d,
                   weight[d], (unsigned long long)done[size_t(d)], (unsigned long long)total, share, expected));
      if (empty_cycles[size_t(d)] * 100 > window)
        h.fail(fmt("domain %d's ingress queue was empty in %llu of %llu cycles, so it was not backlogged", d,
                   (unsigned long long)empty_cycles[size_t(d)], (unsigned long long)window));
    }
    note = fmt("weights 4:2:1, completions %s over %llu cycles from cycle %llu (%.1f rounds), queue empty in %llu, "
               "%llu, %llu cycles",
               split.c_str(), (unsigned long long)window, (unsigned long long)window_start,
               double(total) / double(weight_sum), (unsigned long long)empty_cycles[0],
               (unsigned long long)empty_cycles[1], (unsigned long long)empty_cycles[2]);
    return b.finish();
  });
}

// erroneous requests of domains at or above DOMAINS, alone and behind same-ID legal requests
CHT_TEST(error_domain_outside_tokens) {
  return verdict("error_domain_outside_tokens", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    MemoryReads reads(h);
    b.start();
    auto hot = warm(h, r0, 0x600000, 16);
    DomainCounters before = DomainCounters::read(h);

    // errors alone: no register of any domain moves
    int errors_alone = std::max(32, int(96 * ctx.scale));
    for (int i = 0; i < errors_alone; i++) {
      uint8_t id = uint8_t(h.rand_range(0, 255));
      uint64_t addr = hot[size_t(i) % hot.size()] << 6;
      if (i % 2)
        r0.issue_write(addr, id, bad_domain(h, i), {b.random_beat(), b.random_beat()}, {0xFFFFFFFFu, 0xFFFFFFFFu}, 1,
                       5, BURST_INCR, false);
      else
        r0.issue_read(addr, id, bad_domain(h, i), 1, 5, BURST_INCR, false);
    }
    int samples = 0;
    while (!r0.idle()) {
      for (int d = 0; d < h.cfg.domains; d++)
        if (h.apb_rd(reg::dom(d, reg::MSHR_IN_USE)) != 0)
          h.fail(fmt("MSHR_IN_USE[%d] non-zero while only erroneous requests were in flight", d));
      samples++;
    }
    h.drain();
    DomainCounters alone = DomainCounters::read(h);
    for (int d = 0; d < h.cfg.domains; d++)
      if (alone.hits[size_t(d)] != before.hits[size_t(d)] || alone.misses[size_t(d)] != before.misses[size_t(d)] ||
          alone.occupancy[size_t(d)] != before.occupancy[size_t(d)] || alone.in_use[size_t(d)] != 0)
        h.fail(fmt("domain %d: HIT_COUNT %u->%u, MISS_COUNT %u->%u, OCCUPANCY %u->%u, MSHR_IN_USE %u after erroneous "
                   "requests alone",
                   d, before.hits[size_t(d)], alone.hits[size_t(d)], before.misses[size_t(d)], alone.misses[size_t(d)],
                   before.occupancy[size_t(d)], alone.occupancy[size_t(d)], alone.in_use[size_t(d)]));

    // errors on the ID of a domain 0 miss, then a hit and more errors on that ID
    const int rounds = std::max(8, int(16 * ctx.scale));
    uint64_t next = 0x620000;
    int legal = 0;
    for (int k = 0; k < rounds; k++) {
      bool writes = k % 2 == 1;
      uint8_t id = uint8_t(h.rand_range(0, 255));
      Completions c;
      std::vector<uint64_t> same_id;
      auto error = [&](int i) {
        uint64_t addr = hot[size_t(k + i) % hot.size()] << 6;
        if (writes)
          return r0.issue_write(addr, id, bad_domain(h, k + i), {b.random_beat(), b.random_beat()},
                                {0xFFFFFFFFu, 0xFFFFFFFFu}, 1, 5, BURST_INCR, false, c.cb());
        return r0.issue_read(addr, id, bad_domain(h, k + i), 1, 5, BURST_INCR, false, c.cb());
      };
      uint64_t x = next++;
      h.dram.set_read_latency(x, 300);
      same_id.push_back(writes ? partial_line_write(b, r0, x, id, 0, c.cb()) : r0.read_line(x, id, 0, c.cb()));
      legal++;
      if (!wait_ar(h, reads, x)) h.fail(fmt("round %d: the miss never read memory", k));
      for (int i = 0; i < 4; i++) same_id.push_back(error(i));
      h.tick(20);
      for (int d = 0; d < h.cfg.domains; d++) {
        uint32_t in_use = h.apb_rd(reg::dom(d, reg::MSHR_IN_USE));
        uint32_t want = d == 0 ? 1 : 0;
        if (in_use != want)
          h.fail(fmt("round %d: MSHR_IN_USE[%d] reads %u with one miss of domain 0 and erroneous requests of its ID "
                     "in flight, expected %u",
                     k, d, in_use, want));
      }
      uint64_t hit_line = hot[size_t(k + 5) % hot.size()];
      same_id.push_back(writes ? partial_line_write(b, r0, hit_line, id, 0, c.cb()) : r0.read_line(hit_line, id, 0, c.cb()));
      legal++;
      for (int i = 4; i < 6; i++) same_id.push_back(error(i));
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      check_order(h, c, same_id, fmt("round %d (%s, ID %02x)", k, writes ? "AW" : "AR", id));
      for (size_t i = 0; i < same_id.size(); i++) {
        if (!c.finished(same_id[i])) continue;
        const Txn& t = c.at(same_id[i]);
        bool want_error = !t.legal(h.cfg);
        bool got_error = !t.resp.empty() && t.resp.back() == RESP_SLVERR;
        if (want_error != got_error)
          h.fail(fmt("round %d: request %zu answered %u, expected %s", k, i + 1, t.resp.empty() ? 0xFF : t.resp.back(),
                     want_error ? "SLVERR" : "OKAY"));
      }
    }
    DomainCounters after = DomainCounters::read(h);
    for (int d = 0; d < h.cfg.domains; d++) {
      uint32_t counted =
          (after.hits[size_t(d)] - alone.hits[size_t(d)]) + (after.misses[size_t(d)] - alone.misses[size_t(d)]);
      uint32_t want = d == 0 ? uint32_t(legal) : 0;
      if (counted != want)
        h.fail(fmt("domain %d: HIT_COUNT + MISS_COUNT rose by %u over %d legal requests of domain 0 and their "
                   "erroneous neighbours, expected %u",
                   d, counted, legal, want));
      if (d && after.occupancy[size_t(d)] != alone.occupancy[size_t(d)])
        h.fail(fmt("OCCUPANCY[%d] changed from %u to %u with only domain 0 legal", d, alone.occupancy[size_t(d)],
                   after.occupancy[size_t(d)]));
    }
    note = fmt("%d erroneous requests alone (%d MSHR_IN_USE sweeps), %d rounds of a miss, a hit and six erroneous "
               "requests on one ID",
               errors_alone, samples, rounds);
    return b.finish();
  });
}

// two erroneous requests held behind a same-ID miss leave other IDs free to flow
CHT_TEST(error_allowance_other_ids) {
  return verdict("error_allowance_other_ids", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    Requester& r1 = h.add_requester(0, 255, 1, 32);
    MemoryReads reads(h);
    HitTiming timing(h);
    b.start();
    auto hot = warm(h, r1, 0x680000, 16);

    const int rounds = std::max(8, int(16 * ctx.scale));
    uint64_t next = 0x6A0000, worst = 0;
    int held = 0, timed = 0, hits = 0;
    std::map<std::string, int> untimed;
    for (int k = 0; k < rounds; k++) {
      bool writes = k % 2 == 1;
      bool illegal_burst = k % 4 >= 2;
      uint8_t id = uint8_t(h.rand_range(0, 255));
      Completions c;
      uint64_t x = next++;
      h.dram.set_read_latency(x, 400);
      std::vector<uint64_t> same_id;
      same_id.push_back(writes ? partial_line_write(b, r0, x, id, 0, c.cb()) : r0.read_line(x, id, 0, c.cb()));
      if (!wait_ar(h, reads, x)) h.fail(fmt("round %d: the miss never read memory", k));
      for (int i = 0; i < 2; i++) {
        uint8_t domain = illegal_burst ? 0 : bad_domain(h, k + i);
        uint8_t burst = illegal_burst ? BURST_FIXED : BURST_INCR;
        if (writes)
          same_id.push_back(r0.issue_write(x << 6, id, domain, {b.random_beat(), b.random_beat()},
                                           {0xFFFFFFFFu, 0xFFFFFFFFu}, 1, 5, burst, false, c.cb()));
        else
          same_id.push_back(r0.issue_read(x << 6, id, domain, 1, 5, burst, false, c.cb()));
      }
      h.tick(10);

      // domain 1 hits on IDs that differ from the held ID in bits [3:0]
      std::vector<uint64_t> others;
      for (int i = 0; i < 8; i++) {
        uint8_t other = uint8_t((id & 0xF0) | ((id + 1 + i % 15) & 0x0F)) ^ uint8_t(i << 4);
        uint64_t l = hot[size_t(k + i) % hot.size()];
        others.push_back(writes && i % 2 ? partial_line_write(b, r1, l, other, 1, c.cb()) : r1.read_line(l, other, 1, c.cb()));
        h.tick(2);
      }
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      check_order(h, c, same_id, fmt("round %d (%s, ID %02x)", k, writes ? "AW" : "AR", id));
      if (!c.finished(same_id[0])) continue;
      uint64_t miss_done = c.at(same_id[0]).done_cycle;
      if (c.finished(same_id[2]) && c.at(same_id[2]).accept_cycle < miss_done) held++;
      for (size_t i = 0; i < others.size(); i++) {
        if (!c.finished(others[i])) continue;
        const Txn& t = c.at(others[i]);
        if (t.done_cycle >= miss_done)
          h.fail(fmt("round %d: domain 1's %s hit %zu completed after the miss that holds two erroneous requests", k,
                     t.write ? "write" : "read", i + 1));
        if (t.write) continue;
        hits++;
        HitTiming::Expectation e = timing.expect(others[i]);
        if (!e.timed()) {
          untimed[e.kind == HitTiming::HELD ? e.why : HitTiming::name(e.kind)]++;
          continue;
        }
        timed++;
        worst = std::max(worst, e.latency);
        if (e.late())
          h.fail(fmt("round %d: domain 1's read hit (%s) took %llu cycles with two erroneous requests held "
                     "(bound %llu)",
                     k, HitTiming::name(e.kind), (unsigned long long)e.latency, (unsigned long long)e.bound));
      }
    }
    if (!held) h.fail("no round had both erroneous requests accepted while the miss was outstanding");
    std::string skipped;
    for (auto& kv : untimed) skipped += fmt(", %d %s", kv.second, kv.first.c_str());
    if (timed < MIN_TIMED_SHARE * hits)
      h.fail(fmt("only %d of domain 1's %d read hits were timed%s", timed, hits, skipped.c_str()));
    note = fmt("%d rounds, %d with both erroneous requests accepted behind the miss, %d of %d read hits timed%s, "
               "worst %llu cycles",
               rounds, held, timed, hits, skipped.c_str(), (unsigned long long)worst);
    return b.finish();
  });
}
