#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <vector>

#include "harness.h"

namespace {

constexpr uint64_t HIT_LATENCY_LIMIT = 9;
constexpr int DOMAIN = 0;

struct LatencyFigures {
  uint64_t count = 0;
  uint64_t worst = 0;
  uint64_t best = ~uint64_t{0};
  uint64_t total = 0;

  void add(uint64_t latency) {
    ++count;
    total += latency;
    worst = std::max(worst, latency);
    best = std::min(best, latency);
  }
};

void check_data(cht::Harness &h, const cht::Txn &txn) {
  const cht::Line expected = h.dram.peek(cht::line_of(txn.addr));
  if (txn.rdata.size() != 2) {
    h.fail("perf_latency: read did not return two beats");
    return;
  }
  for (size_t beat = 0; beat < 2; ++beat)
    if (!std::equal(txn.rdata[beat].begin(), txn.rdata[beat].end(), expected.begin() + 32 * beat))
      h.fail("perf_latency: read data differs from memory");
  for (uint8_t resp : txn.resp)
    if (resp != cht::RESP_OKAY) h.fail("perf_latency: read returned an error response");
}

}  // namespace

CHT_TEST(perf_latency) {
  cht::HarnessOptions options;
  options.seed = ctx.seed;
  options.verbose = ctx.verbose;
  cht::Harness h(options);
  cht::Requester &core = h.add_requester(0, 255, DOMAIN, 1);
  core.set_ready(1.0, 1.0);
  h.reset();
  h.wait_init();

  // warm lines
  const int lines = std::max(16, int(256 * ctx.scale));
  std::set<uint64_t> unique;
  while (int(unique.size()) < lines) unique.insert(h.rand_range(0, (uint64_t{1} << 42) - 1));
  std::vector<uint64_t> warm(unique.begin(), unique.end());
  core.set_max_outstanding(8);
  for (uint64_t line : warm) core.read_line(line, uint8_t(h.rand_range(0, 255)), DOMAIN);
  h.drain();

  const uint32_t hits_before = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::HIT_COUNT));
  const uint32_t misses_before = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::MISS_COUNT));

  // single-ID stream, one request at a time
  LatencyFigures single;
  core.set_max_outstanding(1);
  const uint8_t stream_id = 0x15;
  for (int pass = 0; pass < 2; ++pass)
    for (uint64_t line : warm)
      core.read_line(line, stream_id, DOMAIN, [&](const cht::Txn &txn) {
        check_data(h, txn);
        single.add(txn.latency());
      });
  h.drain();

  // same-ID back-to-back pairs, the second AR in the cycle after the first
  LatencyFigures first_of_pair;
  LatencyFigures second_of_pair;
  uint64_t not_adjacent = 0;
  core.set_max_outstanding(2);
  for (size_t k = 0; k + 1 < warm.size(); k += 2) {
    uint64_t first_accept = 0;
    core.read_line(warm[k], stream_id, DOMAIN, [&](const cht::Txn &txn) {
      check_data(h, txn);
      first_of_pair.add(txn.latency());
      first_accept = txn.accept_cycle;
    });
    core.read_line(warm[(k * 7 + 1) % warm.size()], stream_id, DOMAIN, [&](const cht::Txn &txn) {
      check_data(h, txn);
      second_of_pair.add(txn.latency());
      if (txn.accept_cycle != first_accept + 1) ++not_adjacent;
    });
    h.drain(100000, 4);
  }

  const uint32_t hits = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::HIT_COUNT)) - hits_before;
  const uint32_t misses = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::MISS_COUNT)) - misses_before;
  const uint64_t requests = single.count + first_of_pair.count + second_of_pair.count;

  const uint64_t worst = std::max({single.worst, first_of_pair.worst, second_of_pair.worst});
  std::printf("perf_latency: read hit, AR handshake to first R beat, target <= %llu cycles\n",
              (unsigned long long)HIT_LATENCY_LIMIT);
  std::printf("  single-ID stream       %6llu hits  min %llu  mean %.2f  max %llu\n",
              (unsigned long long)single.count, (unsigned long long)single.best,
              single.count ? double(single.total) / single.count : 0.0, (unsigned long long)single.worst);
  std::printf("  same-ID pair, first    %6llu hits  min %llu  mean %.2f  max %llu\n",
              (unsigned long long)first_of_pair.count, (unsigned long long)first_of_pair.best,
              first_of_pair.count ? double(first_of_pair.total) / first_of_pair.count : 0.0,
              (unsigned long long)first_of_pair.worst);
  std::printf("  same-ID pair, second   %6llu hits  min %llu  mean %.2f  max %llu  (%llu not accepted "
              "in the next cycle)\n",
              (unsigned long long)second_of_pair.count, (unsigned long long)second_of_pair.best,
              second_of_pair.count ? double(second_of_pair.total) / second_of_pair.count : 0.0,
              (unsigned long long)second_of_pair.worst, (unsigned long long)not_adjacent);
  std::printf("  HIT_COUNT +%u  MISS_COUNT +%u over %llu requests\n", hits, misses,
              (unsigned long long)requests);
  std::printf("perf_latency: worst %llu cycles, target %llu: %s\n", (unsigned long long)worst,
              (unsigned long long)HIT_LATENCY_LIMIT, worst <= HIT_LATENCY_LIMIT ? "PASS" : "FAIL");

  if (requests == 0 || single.count != 2 * warm.size()) h.fail("perf_latency: not every request completed");
  if (misses != 0 || hits != requests) h.fail("perf_latency: the measured requests were not all hits");
  if (not_adjacent * 10 > second_of_pair.count)
    h.fail("perf_latency: most same-ID pairs were not accepted back to back");
  if (worst > HIT_LATENCY_LIMIT) h.fail("perf_latency: read hit latency above the target");
  return h.errors();
}
