#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "line_groups.h"
#include "test_util.h"

using namespace cht;

namespace {

constexpr int STREAMS = 4;
constexpr int INGRESS_DEPTH = 4;
constexpr int ORDER_IDS = 4;
constexpr double RATE_SHARE = 0.9;
constexpr double PIPELINE_LINES_PER_CYCLE = 1.0 / 3.0;

// fixed memory latency, AR handshake to first R beat and last W beat to B
constexpr int SHORT_LATENCY = 40;
constexpr int LONG_LATENCY = 200;

// line groups of the write phase
constexpr unsigned GROUP_MIN_DIMS = 5;
constexpr int GROUPS_PER_DOMAIN = 32;

// reads accepted at the downstream AR channel whose last R beat has not returned
struct Downstream : Observer {
  Harness& h;
  int in_flight = 0;
  int peak = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;
  explicit Downstream(Harness& harness) : h(harness) { h.add_observer(this); }
  void on_reset() override { in_flight = 0; }
  void on_dn_ar(uint8_t, uint64_t, uint8_t, uint8_t, uint8_t) override {
    reads++;
    peak = std::max(peak, ++in_flight);
  }
  void on_dn_read_done(uint8_t, uint64_t, const Line&, uint8_t) override { in_flight--; }
  void on_dn_aw(uint8_t, uint64_t, uint8_t, uint8_t, uint8_t) override { writes++; }
};

struct Figures {
  uint64_t window = 0;
  uint64_t lines = 0;
  uint64_t writebacks = 0;
  uint64_t memory_reads = 0;
  int peak = 0;
  double rate() const { return window ? double(lines) / double(window) : 0.0; }
};

struct MissBench {
  Bench b;
  Harness& h;
  Downstream down;
  std::vector<Requester*> streams;
  std::set<uint64_t> used;
  const TestContext& ctx;

  explicit MissBench(const TestContext& context) : b(context), h(b.h), down(b.h), ctx(context) {
    streams = requesters(h, STREAMS, 1);
  }

  int quota() const { return h.cfg.mshrs / STREAMS; }

  void configure(int latency) {
    b.start();
    h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = latency;
    h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = latency;
    std::map<int, uint32_t> quotas;
    for (int d = 0; d < STREAMS; d++) quotas[d] = uint32_t(quota());
    set_quotas(h, quotas);
    for (int d = 0; d < STREAMS; d++)
      if (h.apb_rd(reg::dom(d, reg::MSHR_QUOTA)) != uint32_t(quota()))
        h.fail(fmt("MSHR_QUOTA[%d] does not read back %d", d, quota()));
    h.tick(2);
    for (auto* r : streams) r->set_max_outstanding(quota() + INGRESS_DEPTH);
  }

  uint64_t fresh_line() {
    for (;;) {
      uint64_t line = h.rand_range(1, (uint64_t{1} << 42) - 1);
      if (used.insert(line).second) return line;
    }
  }

  // lone read misses, AR handshake to first beat and to last beat
  void unloaded(double& first, double& last) {
    const int samples = 8;
    uint64_t first_total = 0, last_total = 0;
    for (int i = 0; i < samples; i++) {
      Txn t = blocking_read(h, *streams[0], fresh_line() << 6, 0, 0);
      first_total += t.first_cycle - t.accept_cycle;
      last_total += t.done_cycle - t.accept_cycle;
    }
    first = double(first_total) / samples;
    last = double(last_total) / samples;
  }

  // requests queued up front, and no stream may run dry inside the window
  template <typename Issue>
  Figures run(uint64_t warmup, uint64_t window, int per_stream, Issue issue) {
    for (int k = 0; k < STREAMS; k++)
      for (int i = 0; i < per_stream; i++) issue(*streams[size_t(k)], k, i);
    h.tick(int(warmup));
    const uint64_t done_before = h.upstream_done();
    const uint64_t writes_before = down.writes;
    const uint64_t reads_before = down.reads;
    down.peak = down.in_flight;
    bool starved = false;
    for (uint64_t c = 0; c < window; c++) {
      h.tick();
      for (auto* r : streams)
        if (r->queued() == 0) starved = true;
    }
    Figures f;
    f.window = window;
    f.lines = h.upstream_done() - done_before;
    f.writebacks = down.writes - writes_before;
    f.memory_reads = down.reads - reads_before;
    f.peak = down.peak;
    if (starved) h.fail("perf_miss: a stream ran out of requests inside the window");
    if (!h.drain()) h.fail("perf_miss: the streams did not drain");
    for (auto* r : streams)
      if (!r->idle()) h.fail("perf_miss: a stream still has requests outstanding after the drain");
    return f;
  }

  uint64_t window() const { return uint64_t(std::max(2000, int(6000 * ctx.scale))); }
  int per_stream(uint64_t warmup) const {
    return int(PIPELINE_LINES_PER_CYCLE * double(warmup + window()) / STREAMS) + quota() + INGRESS_DEPTH + 32;
  }
};

struct ReadResult {
  int latency = 0;
  double unloaded_first = 0, unloaded_last = 0;
  double bound = 0;
  Figures f;
};

ReadResult read_phase(MissBench& mb, int latency) {
  Harness& h = mb.h;
  ReadResult out;
  out.latency = latency;
  mb.configure(latency);
  mb.unloaded(out.unloaded_first, out.unloaded_last);
  const uint64_t warmup = uint64_t(2 * latency + 500);
  out.f = mb.run(warmup, mb.window(), mb.per_stream(warmup), [&](Requester& r, int k, int i) {
    r.read_line(mb.fresh_line(), uint8_t(16 * k + i % ORDER_IDS), uint8_t(k));
  });
  out.bound = std::min(double(h.cfg.mshrs) / out.unloaded_first, PIPELINE_LINES_PER_CYCLE);
  mb.b.m.final_check();
  return out;
}

}  // namespace

CHT_TEST(perf_miss) {
  return verdict("perf_miss", [&](std::string& note) {
    MissBench mb(ctx);
    Harness& h = mb.h;
    assert_mode(h);
    const uint64_t checked_before = mb.b.m.reads_checked();

    // read misses to distinct lines, at a latency where the pipeline bounds the rate and at one
    // where the entries do
    std::vector<ReadResult> reads;
    for (int latency : {SHORT_LATENCY, LONG_LATENCY}) reads.push_back(read_phase(mb, latency));
    int peak = 0;
    for (auto& r : reads) {
      peak = std::max(peak, r.f.peak);
      const double limit = RATE_SHARE * r.bound;
      const bool pass = r.f.rate() >= limit;
      printf("perf_miss read_misses latency=%d unloaded_first=%.1f unloaded_last=%.1f lines=%llu window=%llu "
             "rate=%.4f bound=%.4f limit=%.4f in_flight_peak=%d: %s\n",
             r.latency, r.unloaded_first, r.unloaded_last, (unsigned long long)r.f.lines,
             (unsigned long long)r.f.window, r.f.rate(), r.bound, limit, r.f.peak, pass ? "PASS" : "FAIL");
      if (!pass)
        h.fail(fmt("perf_miss: read misses at memory latency %d reach %.4f lines a cycle, below %.4f (90%% of %.4f)",
                   r.latency, r.f.rate(), limit, r.bound));
    }
    const bool all_in_flight = peak >= h.cfg.mshrs;
    printf("perf_miss reads_in_flight peak=%d target=%d: %s\n", peak, h.cfg.mshrs, all_in_flight ? "PASS" : "FAIL");
    if (!all_in_flight)
      h.fail(fmt("perf_miss: at most %d reads outstanding at the downstream port, MSHRS is %d", peak, h.cfg.mshrs));

    // write misses evicting dirty lines, with one way per domain so that a line group's rows fill
    // after a few writes
    mb.configure(SHORT_LATENCY);
    for (int d = 0; d < STREAMS; d++)
      if (h.apb_write(reg::dom(d, reg::WAY_MASK), 1u << (d % h.cfg.ways))) h.fail("WAY_MASK write refused");
    h.tick(2);
    const SaltSet& salts = mb.b.m.salts().current();
    const Geometry& g = mb.b.m.geometry();
    std::vector<std::vector<LineGroup>> groups(STREAMS);
    int shared_banks = 0;
    for (int d = 0; d < STREAMS; d++)
      for (int j = 0; j < GROUPS_PER_DOMAIN; j++) {
        LineGroup group = line_group(mb.fresh_line(), salts, g, GROUP_MIN_DIMS, 64);
        if (!group_consistent(group, salts, g)) h.fail("perf_miss: a line group misses its shared sets");
        for (uint64_t line : group.lines) mb.used.insert(line);
        shared_banks = group.banks;
        groups[size_t(d)].push_back(group);
      }
    std::vector<std::vector<size_t>> next(STREAMS, std::vector<size_t>(GROUPS_PER_DOMAIN, 0));
    bool exhausted = false;
    auto group_line = [&](int d, int i) {
      auto& group = groups[size_t(d)][size_t(i % GROUPS_PER_DOMAIN)];
      size_t& n = next[size_t(d)][size_t(i % GROUPS_PER_DOMAIN)];
      if (n >= group.lines.size()) {
        exhausted = true;
        return mb.fresh_line();
      }
      return group.lines[n++];
    };

    const int warm_lines = 2 * h.cfg.r + 2;
    for (int d = 0; d < STREAMS; d++)
      for (int i = 0; i < warm_lines * GROUPS_PER_DOMAIN; i++)
        mb.streams[size_t(d)]->write_line(group_line(d, i), uint8_t(16 * d + i % ORDER_IDS), uint8_t(d),
                                          mb.b.random_line());
    if (!h.drain()) h.fail("perf_miss: the warm-up writes did not drain");

    const uint64_t warmup = uint64_t(2 * SHORT_LATENCY + 500);
    Figures full = mb.run(warmup, mb.window(), mb.per_stream(warmup), [&](Requester& r, int k, int i) {
      r.write_line(group_line(k, i), uint8_t(16 * k + i % ORDER_IDS), uint8_t(k), mb.b.random_line());
    });
    Figures partial = mb.run(warmup, mb.window(), mb.per_stream(warmup), [&](Requester& r, int k, int i) {
      partial_line_write(mb.b, r, group_line(k, i), uint8_t(16 * k + i % ORDER_IDS), uint8_t(k), nullptr);
    });
    if (exhausted) h.fail("perf_miss: a line group ran out of lines, so some writes did not evict");
    for (auto* f : {&full, &partial}) {
      const char* kind = f == &full ? "full_line" : "partial";
      printf("perf_miss write_misses kind=%s latency=%d lines=%llu window=%llu rate=%.4f writebacks_per_miss=%.3f "
             "memory_reads_per_miss=%.3f shared_banks=%d: MEASURED (no bound specified)\n",
             kind, SHORT_LATENCY, (unsigned long long)f->lines, (unsigned long long)f->window, f->rate(),
             f->lines ? double(f->writebacks) / double(f->lines) : 0.0,
             f->lines ? double(f->memory_reads) / double(f->lines) : 0.0, shared_banks);
    }
    if (full.writebacks * 2 < full.lines)
      h.fail(fmt("perf_miss: %llu dirty evictions for %llu full-line write misses, the groups did not fill",
                 (unsigned long long)full.writebacks, (unsigned long long)full.lines));

    const uint64_t checked = mb.b.m.reads_checked() - checked_before;
    note = fmt("read misses %.3f and %.3f lines a cycle (latency %d and %d), %d reads in flight at most, write misses "
               "%.3f and %.3f lines a cycle, %llu reads checked",
               reads[0].f.rate(), reads[1].f.rate(), SHORT_LATENCY, LONG_LATENCY, peak, full.rate(), partial.rate(),
               (unsigned long long)checked);
    if (checked < reads[0].f.lines + reads[1].f.lines)
      h.fail("perf_miss: the model checked fewer reads than completed");
    return mb.b.finish();
  });
}
