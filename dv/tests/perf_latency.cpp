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

// beat k of a read carries line half halves[k]
void check_beats(cht::Harness &h, const cht::Txn &txn, const std::vector<int> &halves) {
  const cht::Line expected = h.dram.peek(cht::line_of(txn.addr));
  if (txn.rdata.size() != halves.size()) {
    h.fail("perf_latency: read returned the wrong number of beats");
    return;
  }
  for (size_t beat = 0; beat < halves.size(); ++beat)
    if (!std::equal(txn.rdata[beat].begin(), txn.rdata[beat].end(), expected.begin() + 32 * halves[beat]))
      h.fail("perf_latency: read data differs from memory");
  for (uint8_t resp : txn.resp)
    if (resp != cht::RESP_OKAY) h.fail("perf_latency: read returned an error response");
}

void check_data(cht::Harness &h, const cht::Txn &txn) { check_beats(h, txn, {0, 1}); }

void print_figures(const char *name, const LatencyFigures &f) {
  std::printf("  %-22s %6llu hits  min %llu  mean %.2f  max %llu\n", name, (unsigned long long)f.count,
              (unsigned long long)(f.count ? f.best : 0), f.count ? double(f.total) / f.count : 0.0,
              (unsigned long long)f.worst);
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

  // lone reads that start in the upper half: single beats and WRAP bursts
  LatencyFigures upper_single;
  LatencyFigures upper_wrap;
  core.set_max_outstanding(1);
  for (uint64_t line : warm) {
    core.issue_read((line << 6) | 32, stream_id, DOMAIN, 0, 5, cht::BURST_INCR, false, [&](const cht::Txn &txn) {
      check_beats(h, txn, {1});
      upper_single.add(txn.latency());
    });
    core.issue_read((line << 6) | 32, stream_id, DOMAIN, 1, 5, cht::BURST_WRAP, false, [&](const cht::Txn &txn) {
      check_beats(h, txn, {1, 0});
      upper_wrap.add(txn.latency());
    });
  }
  h.drain();

  const uint32_t hits = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::HIT_COUNT)) - hits_before;
  const uint32_t misses = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::MISS_COUNT)) - misses_before;
  const uint64_t requests =
      single.count + first_of_pair.count + second_of_pair.count + upper_single.count + upper_wrap.count;

  const uint64_t worst =
      std::max({single.worst, first_of_pair.worst, second_of_pair.worst, upper_single.worst, upper_wrap.worst});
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
  print_figures("upper half, one beat", upper_single);
  print_figures("upper half, WRAP", upper_wrap);
  std::printf("  HIT_COUNT +%u  MISS_COUNT +%u over %llu requests\n", hits, misses,
              (unsigned long long)requests);
  std::printf("perf_latency upper_half single_max=%llu wrap_max=%llu target=%llu: %s\n",
              (unsigned long long)upper_single.worst, (unsigned long long)upper_wrap.worst,
              (unsigned long long)HIT_LATENCY_LIMIT,
              std::max(upper_single.worst, upper_wrap.worst) <= HIT_LATENCY_LIMIT ? "PASS" : "FAIL");
  std::printf("perf_latency: worst %llu cycles, target %llu: %s\n", (unsigned long long)worst,
              (unsigned long long)HIT_LATENCY_LIMIT, worst <= HIT_LATENCY_LIMIT ? "PASS" : "FAIL");

  if (requests == 0 || single.count != 2 * warm.size() || upper_single.count != warm.size() ||
      upper_wrap.count != warm.size())
    h.fail("perf_latency: not every request completed");
  if (misses != 0 || hits != requests) h.fail("perf_latency: the measured requests were not all hits");
  if (not_adjacent * 10 > second_of_pair.count)
    h.fail("perf_latency: most same-ID pairs were not accepted back to back");
  if (worst > HIT_LATENCY_LIMIT) h.fail("perf_latency: read hit latency above the target");
  return h.errors();
}
