#include <algorithm>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

// tree-PLRU over one set: node n has children 2n + 1 (lower ways) and 2n + 2 (upper ways), and
// each node points at the half that was used less recently
struct TreePlru {
  int ways;
  std::vector<int> upper;  // 1: the upper half is the less recent one
  explicit TreePlru(int w) : ways(w), upper(size_t(w - 1), 0) {}
  void touch(int way) {
    int node = 0, lo = 0, hi = ways;
    while (hi - lo > 1) {
      int mid = (lo + hi) / 2;
      if (way < mid) {
        upper[size_t(node)] = 1;
        node = 2 * node + 1;
        hi = mid;
      } else {
        upper[size_t(node)] = 0;
        node = 2 * node + 2;
        lo = mid;
      }
    }
  }
  int victim() const {
    int node = 0, lo = 0, hi = ways;
    while (hi - lo > 1) {
      int mid = (lo + hi) / 2;
      if (upper[size_t(node)]) {
        node = 2 * node + 2;
        lo = mid;
      } else {
        node = 2 * node + 1;
        hi = mid;
      }
    }
    return lo;
  }
};

}  // namespace

// One set in every bank is filled by misses of one domain and then kept full, with hits to its
// lines in between. The bank of every miss is predicted from the choice LFSR and the line is made
// to map to that bank's set. A miss into a set with an invalid way must take an invalid way; into a
// full set it must take the tree-PLRU victim of every access to the set since it was empty.
CHT_TEST(plru_victim) {
  return verdict("plru_victim", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r = h.add_requester(0, 15, 0, 8);
    b.start();
    const Geometry& g = b.m.geometry();
    const SaltSet& ss = b.m.salts().current();
    ChoiceLfsr lfsr(ss.choice_seed);
    int R = h.cfg.r, W = h.cfg.ways;
    std::vector<uint32_t> target;
    for (int bank = 0; bank < R; bank++) target.push_back(uint32_t(h.rand_range(0, uint64_t(h.cfg.sets) - 1)));
    std::vector<TreePlru> plru(static_cast<size_t>(R), TreePlru{W});
    std::vector<std::vector<uint64_t>> cached(static_cast<size_t>(R));
    std::set<uint64_t> used;

    // a fresh line whose candidate set in bank is that bank's target
    auto make_line = [&](int bank) {
      const BankSalt& s = ss.bank.at(size_t(bank));
      for (int tries = 0; tries < 1'000'000; tries++) {
        uint64_t tag = h.rng() & g.tag_mask();
        uint32_t idx = (toeplitz(tag, s.ks, g) ^ s.right ^ target[size_t(bank)]) & g.index_mask();
        uint64_t l = g.line_of(tag, idx);
        if (candidate_set(l, unsigned(bank), ss, g) == target[size_t(bank)] && !b.m.touched(l) && used.insert(l).second)
          return l;
      }
      throw std::runtime_error("no line maps to the target set");
    };
    auto where = [&](uint64_t l, int& bank, int& way) {
      int set;
      if (!b.m.locate(l, bank, set, way)) return false;
      return uint32_t(set) == target[size_t(bank)];
    };

    int misses = 0, invalid_fills = 0, plru_fills = 0, hits = 0;
    int total = std::max(R * W * 3, int(R * W * 6 * ctx.scale));
    for (int i = 0; i < total && h.errors() == 0; i++) {
      bool hit = i % 3 == 2;
      int bank = -1, way = -1;
      if (hit) {
        int bk = int(h.rand_range(0, uint64_t(R) - 1));
        if (cached[size_t(bk)].empty()) continue;
        uint64_t l = cached[size_t(bk)][h.rand_range(0, cached[size_t(bk)].size() - 1)];
        if (i % 6 == 5)
          blocking_write(h, r, (l << 6) + 32, 2, 0, {b.random_beat()}, {0x0F0F0F0Fu}, 0, 5);
        else
          blocking_read(h, r, l << 6, 2, 0);
        h.drain(100000, 4);
        if (!where(l, bank, way) || bank != bk) {
          h.fail(fmt("hit on line %011llx moved it", (unsigned long long)l));
          break;
        }
        plru[size_t(bank)].touch(way);
        hits++;
        continue;
      }
      int drawn = int(lfsr.draw(g));
      auto before = h.backdoor.ways(drawn, int(target[size_t(drawn)]));
      int invalid = 0;
      for (auto& w : before)
        if (!w.valid) invalid++;
      uint64_t l = make_line(drawn);
      blocking_read(h, r, l << 6, 1, 0);
      h.drain(100000, 4);
      misses++;
      if (!where(l, bank, way)) {
        h.fail(fmt("miss %d: line %011llx not in set %u of the drawn bank %d", misses, (unsigned long long)l,
                   target[size_t(drawn)], drawn));
        break;
      }
      if (bank != drawn) {
        h.fail(fmt("miss %d: line installed in bank %d, the choice LFSR drew bank %d", misses, bank, drawn));
        break;
      }
      auto& lines = cached[size_t(bank)];
      if (invalid) {
        invalid_fills++;
        if (before[size_t(way)].valid)
          h.fail(fmt("miss %d: bank %d set %u had %d invalid ways, the fill replaced valid way %d", misses, bank,
                     target[size_t(bank)], invalid, way));
      } else {
        plru_fills++;
        int expect = plru[size_t(bank)].victim();
        if (way != expect)
          h.fail(fmt("miss %d: bank %d set %u full, the fill took way %d, tree-PLRU gives way %d", misses, bank,
                     target[size_t(bank)], way, expect));
        uint64_t gone = 0;
        for (auto x : lines) {
          int b2, w2;
          if (!where(x, b2, w2)) gone = x;
        }
        lines.erase(std::remove(lines.begin(), lines.end(), gone), lines.end());
      }
      lines.push_back(l);
      plru[size_t(bank)].touch(way);
    }
    if (plru_fills == 0) h.fail("no fill into a full set");
    note = fmt("%d misses (%d into an invalid way, %d into a full set by tree-PLRU), %d hits", misses, invalid_fills,
               plru_fills, hits);
    return b.finish();
  });
}
