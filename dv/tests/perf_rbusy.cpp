#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "harness.h"

namespace {

constexpr double R_BUSY_TARGET = 0.95;
constexpr int REQUESTERS = 4;
constexpr int OUTSTANDING = 8;

struct StreamResult {
  double busy = 0;
  uint64_t window = 0;
  uint64_t beats = 0;
  uint32_t hits = 0;
  uint32_t misses = 0;
  uint64_t requests = 0;
};

// Four requesters, one domain each, stream random reads over lines warmed beforehand.
StreamResult run_stream(const cht::TestContext &ctx, bool mixed_ids) {
  cht::HarnessOptions options;
  options.seed = ctx.seed + (mixed_ids ? 17 : 0);
  options.verbose = ctx.verbose;
  cht::Harness h(options);
  const int requesters = std::min(REQUESTERS, h.cfg.domains);
  for (int k = 0; k < requesters; ++k) {
    cht::Requester &core = h.add_requester(uint8_t(k * 64), uint8_t(k * 64 + 63), uint8_t(k), OUTSTANDING);
    core.set_ready(1.0, 1.0);
  }
  h.reset();
  h.wait_init();

  // warm lines, a quarter of the cache
  const int per_requester = std::max(64, int(h.cfg.sets * h.cfg.r * h.cfg.ways / 16 * std::min(ctx.scale, 1.0)));
  std::set<uint64_t> unique;
  std::vector<std::vector<uint64_t>> lines(static_cast<size_t>(requesters));
  for (int k = 0; k < requesters; ++k)
    while (int(lines[size_t(k)].size()) < per_requester) {
      const uint64_t line = h.rand_range(0, (uint64_t{1} << 42) - 1);
      if (unique.insert(line).second) lines[size_t(k)].push_back(line);
    }
  for (int k = 0; k < requesters; ++k)
    for (uint64_t line : lines[size_t(k)])
      h.requester(k).read_line(line, uint8_t(k * 64), uint8_t(k));
  h.drain();

  std::vector<uint32_t> hits_before(static_cast<size_t>(requesters));
  std::vector<uint32_t> misses_before(static_cast<size_t>(requesters));
  for (int k = 0; k < requesters; ++k) {
    hits_before[size_t(k)] = h.apb_rd(cht::reg::dom(k, cht::reg::HIT_COUNT));
    misses_before[size_t(k)] = h.apb_rd(cht::reg::dom(k, cht::reg::MISS_COUNT));
  }

  // streams
  const uint64_t warmup = 500;
  const uint64_t window = std::max<uint64_t>(2000, uint64_t(20000 * ctx.scale));
  const uint64_t per_stream = (warmup + window) / 2 / uint64_t(requesters) * 2 + 256;
  StreamResult result;
  for (int k = 0; k < requesters; ++k) {
    cht::Requester &core = h.requester(k);
    for (uint64_t i = 0; i < per_stream; ++i) {
      const std::vector<uint64_t> &own = lines[size_t(k)];
      const uint64_t line = own[h.rand_range(0, own.size() - 1)];
      const uint8_t id = mixed_ids ? uint8_t(k * 64 + h.rand_range(0, 63)) : uint8_t(k * 64 + k);
      core.read_line(line, id, uint8_t(k), [&h](const cht::Txn &txn) {
        const cht::Line expected = h.dram.peek(cht::line_of(txn.addr));
        for (size_t beat = 0; beat < txn.rdata.size() && beat < 2; ++beat)
          if (!std::equal(txn.rdata[beat].begin(), txn.rdata[beat].end(), expected.begin() + 32 * beat))
            h.fail("perf_rbusy: read data differs from memory");
      });
      ++result.requests;
    }
  }

  h.tick(int(warmup));
  const uint64_t beats_before = h.r_beats();
  bool starved = false;
  for (uint64_t cycle = 0; cycle < window; ++cycle) {
    h.tick();
    for (int k = 0; k < requesters; ++k)
      if (h.requester(k).queued() == 0) starved = true;
  }
  result.window = window;
  result.beats = h.r_beats() - beats_before;
  result.busy = double(result.beats) / double(window);
  if (starved) h.fail("perf_rbusy: a requester ran out of requests inside the window");
  h.drain();

  for (int k = 0; k < requesters; ++k) {
    result.hits += h.apb_rd(cht::reg::dom(k, cht::reg::HIT_COUNT)) - hits_before[size_t(k)];
    result.misses += h.apb_rd(cht::reg::dom(k, cht::reg::MISS_COUNT)) - misses_before[size_t(k)];
  }
  if (result.hits + result.misses != result.requests)
    h.fail("perf_rbusy: HIT_COUNT and MISS_COUNT do not add up to the requests");
  if (result.misses != 0) h.fail("perf_rbusy: the stream was not all hits");
  if (h.errors()) result.busy = -1.0;
  return result;
}

}  // namespace

CHT_TEST(perf_rbusy) {
  int failures = 0;
  for (bool mixed : {false, true}) {
    StreamResult result = run_stream(ctx, mixed);
    const bool pass = result.busy >= R_BUSY_TARGET;
    std::printf("perf_rbusy %-8s R channel busy %.4f (%llu beats in %llu cycles), target >= %.2f, "
                "%u hits %u misses: %s\n",
                mixed ? "mixed-ID" : "same-ID", result.busy, (unsigned long long)result.beats,
                (unsigned long long)result.window, R_BUSY_TARGET, result.hits, result.misses,
                pass ? "PASS" : "FAIL");
    if (!pass) ++failures;
  }
  return failures;
}
