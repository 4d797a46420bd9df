#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "hit_timing.h"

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

// beats of a one- or two-beat read against the line, starting in the half of its address
void check_shape(cht::Harness &h, const cht::Txn &txn) {
  const cht::Line expected = h.dram.peek(cht::line_of(txn.addr));
  const size_t first = (txn.addr >> 5) & 1;
  if (txn.rdata.size() != size_t(txn.len) + 1) {
    h.fail("perf_latency: read returned the wrong number of beats");
    return;
  }
  for (size_t beat = 0; beat < txn.rdata.size(); ++beat) {
    const size_t half = (first + beat) & 1;
    if (!std::equal(txn.rdata[beat].begin(), txn.rdata[beat].end(), expected.begin() + 32 * half))
      h.fail("perf_latency: read data differs from memory");
  }
  for (uint8_t resp : txn.resp)
    if (resp != cht::RESP_OKAY) h.fail("perf_latency: read returned an error response");
}

struct Shape {
  const char *name;
  uint64_t offset;
  uint8_t len;
  uint8_t burst;
};

// Lone hits are one request at a time. A second hit of a pair finds R busy with the first one's
// beats, and behind selects which group the verdict covers; both groups are measured and printed.
// The second hits are held to the interface's figure for what the port shows around each of them.
int run_latency(const cht::TestContext &ctx, bool behind) {
  const char *name = behind ? "perf_latency_behind" : "perf_latency";
  cht::HarnessOptions options;
  options.seed = ctx.seed;
  options.verbose = ctx.verbose;
  cht::Harness h(options);
  cht::Requester &core = h.add_requester(0, 255, DOMAIN, 1);
  core.set_ready(1.0, 1.0);
  cht::HitTiming timing(h);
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

  // lone hits of every shape, one request at a time, from either half of the line
  const Shape shapes[] = {
      {"INCR one beat, lower half", 0, 0, cht::BURST_INCR},
      {"INCR one beat, upper half", 32, 0, cht::BURST_INCR},
      {"WRAP two beats, lower half", 0, 1, cht::BURST_WRAP},
      {"WRAP two beats, upper half", 32, 1, cht::BURST_WRAP},
  };
  LatencyFigures shape_figures[4];
  for (size_t s = 0; s < 4; ++s)
    for (uint64_t line : warm)
      core.issue_read((line << 6) + shapes[s].offset, stream_id, DOMAIN, shapes[s].len, 5, shapes[s].burst, false,
                      [&, s](const cht::Txn &txn) {
                        check_shape(h, txn);
                        shape_figures[s].add(txn.latency());
                      });
  h.drain();

  // pairs on two IDs, the second AR in the cycle after the first, so its first beat finds R
  // busy with the other ID's beats
  LatencyFigures other_first;
  LatencyFigures other_second;
  std::vector<uint64_t> seconds;
  core.set_max_outstanding(2);
  for (size_t k = 0; k + 1 < warm.size(); k += 2) {
    core.read_line(warm[k], stream_id, DOMAIN, [&](const cht::Txn &txn) {
      check_data(h, txn);
      other_first.add(txn.latency());
    });
    seconds.push_back(
        core.read_line(warm[(k * 7 + 1) % warm.size()], uint8_t(stream_id + 1), DOMAIN, [&](const cht::Txn &txn) {
          check_data(h, txn);
          other_second.add(txn.latency());
        }));
    h.drain(100000, 4);
  }

  // same-ID back-to-back pairs, the second AR in the cycle after the first
  LatencyFigures first_of_pair;
  LatencyFigures second_of_pair;
  uint64_t not_adjacent = 0;
  for (size_t k = 0; k + 1 < warm.size(); k += 2) {
    uint64_t first_accept = 0;
    core.read_line(warm[k], stream_id, DOMAIN, [&](const cht::Txn &txn) {
      check_data(h, txn);
      first_of_pair.add(txn.latency());
      first_accept = txn.accept_cycle;
    });
    seconds.push_back(core.read_line(warm[(k * 7 + 1) % warm.size()], stream_id, DOMAIN, [&](const cht::Txn &txn) {
      check_data(h, txn);
      second_of_pair.add(txn.latency());
      if (txn.accept_cycle != first_accept + 1) ++not_adjacent;
    }));
    h.drain(100000, 4);
  }

  const uint32_t hits = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::HIT_COUNT)) - hits_before;
  const uint32_t misses = h.apb_rd(cht::reg::dom(DOMAIN, cht::reg::MISS_COUNT)) - misses_before;
  uint64_t requests = single.count + first_of_pair.count + second_of_pair.count + other_first.count +
                      other_second.count;
  uint64_t worst_lone = single.worst;
  for (const LatencyFigures &f : shape_figures) {
    requests += f.count;
    worst_lone = std::max(worst_lone, f.worst);
  }

  const uint64_t worst = std::max({worst_lone, first_of_pair.worst, other_first.worst});

  // second hits against their own bounds
  uint64_t r_busy = 0, behind_id = 0, untimed = 0, late = 0;
  if (behind)
    for (uint64_t serial : seconds) {
      const cht::HitTiming::Expectation e = timing.expect(serial);
      if (e.kind == cht::HitTiming::R_BUSY) ++r_busy;
      if (e.kind == cht::HitTiming::BEHIND_ID) ++behind_id;
      if (!e.timed()) {
        if (untimed++ < 5)
          h.fail(std::string("perf_latency: a second hit of a pair was not timed (") + cht::HitTiming::name(e.kind) +
                 (e.kind == cht::HitTiming::HELD ? std::string(", ") + e.why : std::string()) + ")");
      } else if (e.late() && late++ < 5) {
        char text[160];
        std::snprintf(text, sizeof text, "perf_latency: second hit of a pair (%s) at %llu cycles, bound %llu",
                      cht::HitTiming::name(e.kind), (unsigned long long)e.latency, (unsigned long long)e.bound);
        h.fail(text);
      }
    }

  std::printf("%s: read hit, AR handshake to first R beat, target <= %llu cycles\n", name,
              (unsigned long long)HIT_LATENCY_LIMIT);
  std::printf("  single-ID stream       %6llu hits  min %llu  mean %.2f  max %llu\n",
              (unsigned long long)single.count, (unsigned long long)single.best,
              single.count ? double(single.total) / single.count : 0.0, (unsigned long long)single.worst);
  for (size_t s = 0; s < 4; ++s)
    std::printf("  %-26s %6llu hits  min %llu  mean %.2f  max %llu\n", shapes[s].name,
                (unsigned long long)shape_figures[s].count, (unsigned long long)shape_figures[s].best,
                shape_figures[s].count ? double(shape_figures[s].total) / shape_figures[s].count : 0.0,
                (unsigned long long)shape_figures[s].worst);
  std::printf("  two-ID pair, first     %6llu hits  min %llu  mean %.2f  max %llu\n",
              (unsigned long long)other_first.count, (unsigned long long)other_first.best,
              other_first.count ? double(other_first.total) / other_first.count : 0.0,
              (unsigned long long)other_first.worst);
  std::printf("  two-ID pair, second    %6llu hits  min %llu  mean %.2f  max %llu  (behind the other ID's beats)\n",
              (unsigned long long)other_second.count, (unsigned long long)other_second.best,
              other_second.count ? double(other_second.total) / other_second.count : 0.0,
              (unsigned long long)other_second.worst);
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
  if (behind)
    std::printf("%s: %zu second hits, %llu behind R in cycle 9 (bound 10), %llu behind their ID (bound the cycle "
                "after its last beat), %llu not timed, %llu late: %s\n",
                name, seconds.size(), (unsigned long long)r_busy, (unsigned long long)behind_id,
                (unsigned long long)untimed, (unsigned long long)late, untimed + late == 0 ? "PASS" : "FAIL");
  else
    std::printf("%s: worst %llu cycles of the lone and first hits, target %llu: %s\n", name,
                (unsigned long long)worst, (unsigned long long)HIT_LATENCY_LIMIT,
                worst <= HIT_LATENCY_LIMIT ? "PASS" : "FAIL");

  if (requests == 0 || single.count != 2 * warm.size()) h.fail("perf_latency: not every request completed");
  if (misses != 0 || hits != requests) h.fail("perf_latency: the measured requests were not all hits");
  if (not_adjacent * 10 > second_of_pair.count)
    h.fail("perf_latency: most same-ID pairs were not accepted back to back");
  if (!behind && worst > HIT_LATENCY_LIMIT) h.fail("perf_latency: read hit latency above the target");
  if (behind && (late > 5 || untimed > 5))
    h.fail("perf_latency: more second hits late or not timed than listed above");
  if (behind && seconds.size() != other_second.count + second_of_pair.count)
    h.fail("perf_latency: not every second hit completed");
  return h.errors();
}

}  // namespace

CHT_TEST(perf_latency) { return run_latency(ctx, false); }

// the second hit of each pair, whose first beat follows the other read's beats on R
CHT_TEST(perf_latency_behind) { return run_latency(ctx, true); }
