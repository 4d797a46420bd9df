#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vcht_llc.h"
#include "harness.h"

namespace {

constexpr double HIT_RATE_SHARE = 0.99;
constexpr uint64_t ADMISSION_WAIT_LIMIT = 64;
constexpr int THRASH_FACTOR = 4;
constexpr int ATTACKER = 0;
constexpr int VICTIM = 1;
constexpr int ATTACKER_OUTSTANDING = 8;
constexpr int VICTIM_OUTSTANDING = 4;
constexpr int READ_LATENCY_MIN = 100;
constexpr int READ_LATENCY_MAX = 160;
constexpr uint64_t PRESSURE_PERIOD = 2000;
constexpr uint64_t PRESSURE_CYCLES = 400;

struct VictimFigures {
  uint64_t requests = 0;
  uint32_t hits = 0;
  uint32_t misses = 0;
  uint64_t fast = 0;  // first beat sooner than memory can answer
  uint64_t unissued = 0;  // measured reads that completed without an issue event
  std::vector<uint64_t> admission;
  std::vector<uint64_t> to_data;
  uint32_t attacker_occupancy = 0;
  uint64_t attacker_requests = 0;
  uint64_t pressure_cycles = 0;

  double register_rate() const { return hits + misses ? double(hits) / double(hits + misses) : 0.0; }
  double latency_rate() const { return requests ? double(fast) / double(requests) : 0.0; }
};

uint64_t percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = size_t(std::ceil(fraction * double(values.size())));
  return values[std::min(values.size(), std::max<size_t>(rank, 1)) - 1];
}

// With shared buckets both domains use every value of ID[3:0]. Otherwise the thrashing domain keeps to
// buckets 0 to 7 and the victim to buckets 8 to 15.
uint8_t request_id(cht::Harness &h, int domain, bool shared_buckets) {
  const uint8_t base = domain == ATTACKER ? 0 : 64;
  if (shared_buckets) return uint8_t(base + h.rand_range(0, 63));
  const uint8_t bucket = uint8_t(h.rand_range(0, 7) + (domain == ATTACKER ? 0 : 8));
  return uint8_t(base + (h.rand_range(0, 3) << 4) + bucket);
}

VictimFigures run(const cht::TestContext &ctx, bool thrash, bool shared_buckets) {
  cht::HarnessOptions options;
  options.seed = ctx.seed;
  options.verbose = ctx.verbose;
  options.max_cycles = uint64_t{1} << 40;
  cht::Harness h(options);
  h.dram.knobs.read_lat_min = READ_LATENCY_MIN;
  h.dram.knobs.read_lat_max = READ_LATENCY_MAX;
  // the probe sets tag_issue_cycle of every transaction
  h.on_issue([](const cht::IssueEvent &, const cht::Txn *) {});
  cht::Requester &attacker = h.add_requester(0, 63, ATTACKER, ATTACKER_OUTSTANDING);
  cht::Requester &victim = h.add_requester(64, 127, VICTIM, VICTIM_OUTSTANDING);
  VictimFigures figures;

  // R back-pressure in bursts
  bool pressure = false;
  h.add_hook([&] {
    const bool on = h.cycle() % PRESSURE_PERIOD < PRESSURE_CYCLES;
    if (on != pressure) {
      pressure = on;
      attacker.set_ready(on ? 0.5 : 1.0, 1.0);
      victim.set_ready(on ? 0.5 : 1.0, 1.0);
    }
    if (!h.top()->i_s_rready) ++figures.pressure_cycles;
  });

  h.reset();
  h.wait_init();

  // partitions
  const uint32_t all_ways = (1u << h.cfg.ways) - 1u;
  const uint32_t low_ways = (1u << (h.cfg.ways / 2)) - 1u;
  const uint32_t cap = uint32_t(h.cfg.sets * h.cfg.r * h.cfg.ways / 64);
  bool refused = false;
  for (int d = 0; d < h.cfg.domains; ++d)
    if (d != ATTACKER && d != VICTIM) refused |= h.apb_write(cht::reg::dom(d, cht::reg::MSHR_QUOTA), 0);
  refused |= h.apb_write(cht::reg::dom(ATTACKER, cht::reg::MSHR_QUOTA), ATTACKER_OUTSTANDING);
  refused |= h.apb_write(cht::reg::dom(ATTACKER, cht::reg::WAY_MASK), low_ways);
  refused |= h.apb_write(cht::reg::dom(VICTIM, cht::reg::WAY_MASK), all_ways & ~low_ways);
  refused |= h.apb_write(cht::reg::dom(ATTACKER, cht::reg::OCC_CAP), cap);
  if (refused) h.fail("perf_isolation: a configuration write returned PSLVERR");

  // working sets
  std::set<uint64_t> unique;
  auto draw_lines = [&](size_t count) {
    std::vector<uint64_t> lines;
    while (lines.size() < count) {
      const uint64_t line = h.rand_range(0, (uint64_t{1} << 42) - 1);
      if (unique.insert(line).second) lines.push_back(line);
    }
    return lines;
  };
  const std::vector<uint64_t> attacker_lines = draw_lines(size_t(cap) * THRASH_FACTOR);
  const std::vector<uint64_t> victim_lines =
      draw_lines(std::max<size_t>(64, size_t(h.cfg.sets * h.cfg.r * h.cfg.ways / 32 * std::min(ctx.scale, 1.0))));

  auto check_data = [&h](const cht::Txn &txn) {
    const cht::Line expected = h.dram.peek(cht::line_of(txn.addr));
    if (txn.rdata.size() != 2) h.fail("perf_isolation: read did not return two beats");
    for (size_t beat = 0; beat < txn.rdata.size() && beat < 2; ++beat)
      if (!std::equal(txn.rdata[beat].begin(), txn.rdata[beat].end(), expected.begin() + 32 * beat))
        h.fail("perf_isolation: read data differs from memory");
  };

  // attacker keeps its queue topped up while running
  bool attacking = false;
  std::function<void()> attack = [&] {
    const uint64_t line = attacker_lines[h.rand_range(0, attacker_lines.size() - 1)];
    attacker.read_line(line, request_id(h, ATTACKER, shared_buckets), ATTACKER, [&](const cht::Txn &txn) {
      check_data(txn);
      ++figures.attacker_requests;
      if (attacking) attack();
    });
  };
  if (thrash) {
    attacking = true;
    for (int i = 0; i < 2 * ATTACKER_OUTSTANDING; ++i) attack();
    bool at_cap = false;
    for (int poll = 0; poll < 400 && !at_cap; ++poll) {
      h.tick(500);
      at_cap = h.apb_rd(cht::reg::dom(ATTACKER, cht::reg::OCCUPANCY)) >= cap;
    }
    if (!at_cap) h.fail("perf_isolation: the thrashing domain never reached its occupancy cap");
  }

  // victim warm-up
  for (uint64_t line : victim_lines) victim.read_line(line, request_id(h, VICTIM, shared_buckets), VICTIM, check_data);
  if (!h.run_until([&] { return victim.idle(); }, 2'000'000)) h.fail("perf_isolation: victim warm-up stalled");
  h.tick(100);

  // victim measurement
  const uint32_t hits_before = h.apb_rd(cht::reg::dom(VICTIM, cht::reg::HIT_COUNT));
  const uint32_t misses_before = h.apb_rd(cht::reg::dom(VICTIM, cht::reg::MISS_COUNT));
  const uint64_t reads = std::max<uint64_t>(500, uint64_t(8000 * ctx.scale));
  for (uint64_t i = 0; i < reads; ++i) {
    const uint64_t line = victim_lines[h.rand_range(0, victim_lines.size() - 1)];
    victim.read_line(line, request_id(h, VICTIM, shared_buckets), VICTIM, [&](const cht::Txn &txn) {
      check_data(txn);
      ++figures.requests;
      if (txn.latency() < uint64_t(READ_LATENCY_MIN)) ++figures.fast;
      figures.to_data.push_back(txn.first_cycle - txn.valid_cycle);
      if (!txn.tag_issued) {
        ++figures.unissued;
        return;
      }
      if (txn.valid_cycle > txn.accept_cycle || txn.accept_cycle > txn.tag_issue_cycle)
        h.fail("perf_isolation: ARVALID, AR handshake and issue of a read out of order");
      figures.admission.push_back(txn.tag_issue_wait());
    });
  }
  if (!h.run_until([&] { return victim.idle(); }, 5'000'000)) h.fail("perf_isolation: victim measurement stalled");
  figures.hits = h.apb_rd(cht::reg::dom(VICTIM, cht::reg::HIT_COUNT)) - hits_before;
  figures.misses = h.apb_rd(cht::reg::dom(VICTIM, cht::reg::MISS_COUNT)) - misses_before;
  figures.attacker_occupancy = h.apb_rd(cht::reg::dom(ATTACKER, cht::reg::OCCUPANCY));

  attacking = false;
  h.drain();
  if (figures.requests != reads || uint64_t(figures.hits) + figures.misses != reads)
    h.fail("perf_isolation: victim requests and HIT_COUNT plus MISS_COUNT disagree");
  if (thrash && figures.attacker_occupancy > cap) h.fail("perf_isolation: the thrashing domain exceeds its cap");
  if (figures.pressure_cycles == 0) h.fail("perf_isolation: R back-pressure was never applied");
  if (figures.unissued)
    h.fail("perf_isolation: " + std::to_string(figures.unissued) + " victim reads completed without issuing");
  if (h.issues_unmatched())
    h.fail("perf_isolation: " + std::to_string(h.issues_unmatched()) +
           " issue events match no accepted transaction");
  if (h.errors()) figures.requests = 0;
  return figures;
}

int report(const cht::TestContext &ctx, const char *name, bool shared_buckets) {
  const VictimFigures alone = run(ctx, false, shared_buckets);
  const VictimFigures shared = run(ctx, true, shared_buckets);

  const double register_share = alone.register_rate() > 0 ? shared.register_rate() / alone.register_rate() : 0.0;
  const double latency_share = alone.latency_rate() > 0 ? shared.latency_rate() / alone.latency_rate() : 0.0;
  const uint64_t wait_p99 = percentile(shared.admission, 0.99);

  std::printf("%s: victim domain %d on ID[3:0] %s, thrashing domain %d at %dx its cap, disjoint way masks\n", name,
              VICTIM, shared_buckets ? "0 to 15 shared with the thrashing domain" : "8 to 15 (thrashing domain 0 to 7)",
              ATTACKER, THRASH_FACTOR);
  std::printf("  admission wait: first ARVALID cycle to the cycle the read issues into the tag pipeline\n");
  for (const VictimFigures *figures : {&alone, &shared}) {
    std::printf("  %-10s %llu reads  HIT_COUNT %u MISS_COUNT %u (hit rate %.4f)  first beat under %d cycles "
                "%llu (hit rate %.4f)  admission p50 %llu p99 %llu max %llu  ARVALID to data p50 %llu p99 %llu  "
                "rready low %llu cycles\n",
                figures == &alone ? "standalone" : "thrashed", (unsigned long long)figures->requests,
                figures->hits, figures->misses, figures->register_rate(), READ_LATENCY_MIN,
                (unsigned long long)figures->fast, figures->latency_rate(),
                (unsigned long long)percentile(figures->admission, 0.5),
                (unsigned long long)percentile(figures->admission, 0.99),
                (unsigned long long)percentile(figures->admission, 1.0),
                (unsigned long long)percentile(figures->to_data, 0.5),
                (unsigned long long)percentile(figures->to_data, 0.99),
                (unsigned long long)figures->pressure_cycles);
  }
  std::printf("  thrashing domain: %llu reads, OCCUPANCY %u\n", (unsigned long long)shared.attacker_requests,
              shared.attacker_occupancy);

  // The first-beat figure takes a read answered sooner than memory can answer for a hit, so R back-pressure
  // or a wait behind a miss of the same ID[3:0] turns a hit into a miss. HIT_COUNT and MISS_COUNT decide;
  // with shared ID[3:0] values the first-beat figure decides too, as it shows the cost of that ordering.
  const bool register_pass = register_share >= HIT_RATE_SHARE;
  const bool latency_pass = latency_share >= HIT_RATE_SHARE;
  const bool wait_pass = !shared.admission.empty() && wait_p99 <= ADMISSION_WAIT_LIMIT;
  std::printf("%s: hit rate kept (HIT_COUNT, MISS_COUNT) %.4f, target >= %.2f: %s\n", name, register_share,
              HIT_RATE_SHARE, register_pass ? "PASS" : "FAIL");
  std::printf("%s: hit rate kept (first-beat latency) %.4f, target >= %.2f: %s\n", name, latency_share,
              HIT_RATE_SHARE,
              shared_buckets ? (latency_pass ? "PASS" : "FAIL")
                             : (latency_pass ? "met, reported only" : "not met, reported only"));
  std::printf("%s: victim p99 admission wait %llu cycles, target <= %llu: %s\n", name, (unsigned long long)wait_p99,
              (unsigned long long)ADMISSION_WAIT_LIMIT, wait_pass ? "PASS" : "FAIL");

  int failures = 0;
  if (alone.requests == 0 || shared.requests == 0) ++failures;
  failures += !register_pass + !wait_pass;
  if (shared_buckets) failures += !latency_pass;
  return failures;
}

}  // namespace

CHT_TEST(perf_isolation) { return report(ctx, "perf_isolation", false); }

CHT_TEST(perf_isolation_shared_ids) { return report(ctx, "perf_isolation_shared_ids", true); }
