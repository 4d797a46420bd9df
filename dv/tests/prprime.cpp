#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <vector>

#include "cht_hash_model.h"
#include "harness.h"

namespace {

constexpr int PRIME_TRIALS = 1000;
constexpr int ATTACKER_DOMAIN = 0;

// natural numbers of any size, enough for the binomial tail
class Natural {
 public:
  explicit Natural(uint32_t value = 0) {
    if (value) limb_.push_back(value);
  }

  Natural &operator+=(const Natural &other) {
    uint64_t carry = 0;
    limb_.resize(std::max(limb_.size(), other.limb_.size()), 0);
    for (size_t i = 0; i < limb_.size(); ++i) {
      carry += uint64_t{limb_[i]} + (i < other.limb_.size() ? other.limb_[i] : 0u);
      limb_[i] = uint32_t(carry);
      carry >>= 32;
    }
    if (carry) limb_.push_back(uint32_t(carry));
    return *this;
  }

  Natural &operator*=(uint32_t factor) {
    uint64_t carry = 0;
    for (uint32_t &limb : limb_) {
      carry += uint64_t{limb} * factor;
      limb = uint32_t(carry);
      carry >>= 32;
    }
    if (carry) limb_.push_back(uint32_t(carry));
    while (!limb_.empty() && limb_.back() == 0) limb_.pop_back();
    return *this;
  }

  long double value() const {
    long double sum = 0;
    for (size_t i = limb_.size(); i-- > 0;) sum = sum * 4294967296.0L + limb_[i];
    return sum;
  }

 private:
  std::vector<uint32_t> limb_;
};

// sum over i = m .. n of C(n, i) (1/r)^i ((r-1)/r)^(n-i), as an exact ratio
double pr_prime(int n, int m, int r) {
  std::vector<Natural> row(1, Natural(1));
  for (int k = 1; k <= n; ++k) {
    std::vector<Natural> next(size_t(k) + 1);
    for (int i = 0; i <= k; ++i) {
      if (i < k) next[size_t(i)] += row[size_t(i)];
      if (i > 0) next[size_t(i)] += row[size_t(i) - 1];
    }
    row.swap(next);
  }

  Natural numerator;
  for (int i = m; i <= n; ++i) {
    Natural term = row[size_t(i)];
    for (int k = 0; k < n - i; ++k) term *= uint32_t(r - 1);
    numerator += term;
  }
  Natural denominator(1);
  for (int k = 0; k < n; ++k) denominator *= uint32_t(r);
  return double(numerator.value() / denominator.value());
}

struct TrialResult {
  bool ran = false;
  bool primed = false;
  int valid = 0;
  int predicted = 0;
};

TrialResult run_trial(cht::Harness &h, cht::Requester &attacker, int n, uint64_t trng_seed) {
  TrialResult result;
  const cht::Geometry geometry = cht::Geometry::from_build(h.cfg.capacity_kib, h.cfg.r, h.cfg.ways);
  char text[256];

  // fresh salts
  h.trng.set_seed(trng_seed);
  h.reset();
  h.wait_init();
  cht::SaltModel salts(geometry);
  for (uint32_t word : h.trng.log()) salts.push_word(word);
  if (!salts.load_initial()) {
    h.fail("prprime: TRNG log after init does not hold a complete salt draw");
    return result;
  }

  // attacker quota
  for (int d = 0; d < h.cfg.domains; ++d)
    if (d != ATTACKER_DOMAIN && h.apb_write(cht::reg::dom(d, cht::reg::MSHR_QUOTA), 0))
      h.fail("prprime: lowering a quota returned PSLVERR");
  if (h.apb_write(cht::reg::dom(ATTACKER_DOMAIN, cht::reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs)))
    h.fail("prprime: raising the attacker quota returned PSLVERR");

  // relevant lines
  const unsigned bank = unsigned(h.rand_range(0, uint64_t(h.cfg.r) - 1));
  const uint32_t set = uint32_t(h.rand_range(0, uint64_t(h.cfg.sets) - 1));
  std::set<uint64_t> tags;
  while (int(tags.size()) < n) tags.insert(h.rand_range(0, geometry.tag_mask()));
  std::set<uint64_t> relevant;
  for (uint64_t tag : tags) {
    const uint64_t line = cht::restore_line(bank, set, tag, salts.current(), geometry);
    if (cht::candidate_set(line, bank, salts.current(), geometry) != set)
      h.fail("prprime: model restore and candidate set disagree");
    relevant.insert(line);
  }

  // accesses
  int id = 0;
  for (uint64_t line : relevant) {
    attacker.read_line(line, uint8_t(id++), ATTACKER_DOMAIN, [&h, line](const cht::Txn &txn) {
      for (uint8_t resp : txn.resp)
        if (resp != cht::RESP_OKAY) h.fail("prprime: read returned an error response");
      const cht::Line expected = h.dram.peek(line);
      for (size_t beat = 0; beat < txn.rdata.size() && beat < 2; ++beat)
        if (!std::equal(txn.rdata[beat].begin(), txn.rdata[beat].end(), expected.begin() + 32 * beat))
          h.fail("prprime: read data differs from memory");
    });
  }
  if (!h.drain()) return result;

  // target set
  for (const cht::WayInfo &way : h.backdoor.ways(int(bank), int(set))) {
    if (!way.valid) continue;
    ++result.valid;
    if (!tags.count(way.tag) || way.epoch != 0 || way.owner != ATTACKER_DOMAIN) {
      std::snprintf(text, sizeof text,
                    "prprime: bank %u set %u holds tag %llx epoch %d owner %d, not a relevant line", bank,
                    set, (unsigned long long)way.tag, way.epoch, way.owner);
      h.fail(text);
    }
  }
  result.primed = result.valid == h.cfg.ways;

  // every FILL draws once, so the count in the target bank follows from the seed alone
  cht::ChoiceLfsr choice(salts.current().choice_seed);
  int drawn = 0;
  for (int k = 0; k < n; ++k)
    if (choice.draw(geometry) == bank) ++drawn;
  result.predicted = std::min(drawn, h.cfg.ways);
  result.ran = true;
  return result;
}

// one prime size n, the k-th of the three, with the TRNG seeds the k-th block of trials would
// take in a single run over all three sizes
int run_prime_size(const cht::TestContext& ctx, int n, int k) {
  cht::HarnessOptions options;
  options.seed = ctx.seed;
  options.verbose = ctx.verbose;
  options.max_cycles = uint64_t{1} << 40;
  cht::Harness h(options);
  const int trials = std::max(1, int(std::lround(PRIME_TRIALS * std::min(ctx.scale, 1.0))));
  const int m = h.cfg.ways;
  const int r = h.cfg.r;
  cht::Requester &attacker = h.add_requester(0, 255, ATTACKER_DOMAIN, h.cfg.mshrs);
  if (!h.backdoor.available()) return h.errors();

  std::printf("prprime: m=%d r=%d n=%d, %d trials%s\n", m, r, n, trials,
              trials < PRIME_TRIALS ? " (reduced mode)" : "");
  uint64_t trng_seed = ctx.seed * 1000003u + uint64_t(k) * uint64_t(trials);
  int primed = 0;
  int ran = 0;
  int model_mismatch = 0;
  for (int trial = 0; trial < trials; ++trial) {
    TrialResult result = run_trial(h, attacker, n, ++trng_seed);
    if (!result.ran) break;
    ++ran;
    primed += result.primed;
    if (result.valid != result.predicted) {
      if (++model_mismatch <= 5) {
        char text[160];
        std::snprintf(text, sizeof text, "prprime n=%d trial %d: %d valid ways, the choice LFSR gives %d", n,
                      trial, result.valid, result.predicted);
        h.fail(text);
      }
    }
  }
  const double expected = pr_prime(n, m, r);
  const double measured = ran ? double(primed) / ran : 0.0;
  const double bound = 3.0 * std::sqrt(expected * (1.0 - expected) / trials);
  const bool pass = ran == trials && std::fabs(measured - expected) <= bound && model_mismatch == 0;
  std::printf("prprime n=%-3d measured %.4f expected %.4f bound +-%.4f (%d of %d primed, %d LFSR "
              "mismatches) %s\n",
              n, measured, expected, bound, primed, ran, model_mismatch, pass ? "PASS" : "FAIL");
  if (!pass && h.errors() == 0) h.fail("prprime: measured probability outside the bound");
  return h.errors() + (pass ? 0 : 1);
}

}  // namespace

// one test per prime size, so the three run side by side
CHT_TEST(prprime_48) { return run_prime_size(ctx, 48, 0); }
CHT_TEST(prprime_64) { return run_prime_size(ctx, 64, 1); }
CHT_TEST(prprime_96) { return run_prime_size(ctx, 96, 2); }
