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
// to map to that bank's set. A miss into a set with an invalid way must take the lowest invalid way;
// into a full set it must take the tree-PLRU victim of every access to the set since it was empty.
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
        int lowest = 0;
        while (before[size_t(lowest)].valid) lowest++;
        if (way != lowest)
          h.fail(fmt("miss %d: bank %d set %u had %d invalid ways, the lowest way %d, and the fill took way %d", misses,
                     bank, target[size_t(bank)], invalid, lowest, way));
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

// A domain at its cap of two lines holds both in one set, next to lines of another domain and
// invalid ways. Each of its misses is made to map to that set in one bank and to sets without an own
// line in the others, so the search always ends at that set. After an access to one own line the
// miss must replace the other one, never an invalid way or another domain's line. With the way of the
// other own line taken out of the mask the one accessed last is replaced, and with both taken out the
// miss installs nothing.
CHT_TEST(cap_own_line_victim) {
  return verdict("cap_own_line_victim", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    if (h.cfg.domains < 2) return b.finish();
    const int A = 1;
    Requester& r0 = h.add_requester(0, 15, 0, 8);
    Requester& ra = h.add_requester(16, 31, A, 8);
    int R = h.cfg.r, W = h.cfg.ways;
    uint32_t all = W >= 32 ? 0xFFFFFFFFu : (1u << W) - 1u;
    int rounds = std::max(3, int(6 * ctx.scale)), replaced = 0, masked = 0, skipped = 0;
    for (int round = 0; round < rounds && h.errors() == 0; round++) {
      b.start();
      const Geometry& g = b.m.geometry();
      const SaltSet& ss = b.m.salts().current();
      ChoiceLfsr lfsr(ss.choice_seed);
      std::set<uint64_t> used;
      int bank = int(h.rand_range(0, uint64_t(R) - 1));
      uint32_t set = uint32_t(h.rand_range(0, uint64_t(h.cfg.sets) - 1));
      auto fresh = [&](bool in_set) {
        const BankSalt& s = ss.bank.at(size_t(bank));
        for (;;) {
          uint64_t tag = h.rng() & g.tag_mask();
          uint32_t idx = in_set ? (toeplitz(tag, s.ks, g) ^ s.right ^ set) & g.index_mask() : uint32_t(h.rng()) & g.index_mask();
          uint64_t l = g.line_of(tag, idx);
          bool hit_set = candidate_set(l, unsigned(bank), ss, g) == set;
          if (hit_set == in_set && !b.m.touched(l) && used.insert(l).second) return l;
        }
      };
      auto peek = [&] {
        ChoiceLfsr c = lfsr;
        return int(c.draw(g));
      };
      auto miss = [&](Requester& r, uint64_t l, int dom) {
        lfsr.draw(g);
        blocking_read(h, r, l << 6, uint8_t(r.id_lo() + 1), uint8_t(dom));
        h.drain(100000, 4);
      };
      // the LFSR's next draw is the target bank: domain 0 misses elsewhere until it is
      auto steer = [&] {
        while (peek() != bank) miss(r0, fresh(false), 0);
      };
      auto way_of = [&](uint64_t l) {
        int bk, st, wy;
        if (!b.m.locate(l, bk, st, wy) || bk != bank || uint32_t(st) != set) return -1;
        return wy;
      };

      // two own lines and two of domain 0 in the set, the rest invalid
      if (h.apb_write(reg::dom(A, reg::OCC_CAP), 2)) h.fail("OCC_CAP write refused");
      std::vector<uint64_t> own;
      for (int i = 0; i < 4; i++) {
        steer();
        uint64_t l = fresh(true);
        if (i % 2) {
          miss(ra, l, A);
          own.push_back(l);
        } else {
          miss(r0, l, 0);
        }
      }
      if (own.size() != 2 || way_of(own[0]) < 0 || way_of(own[1]) < 0) {
        h.fail(fmt("round %d: own lines not installed in bank %d set %u", round, bank, set));
        break;
      }

      for (int step = 0; step < 6 && h.errors() == 0; step++) {
        int last = int(h.rand_range(0, 1));
        blocking_read(h, step % 2 ? r0 : ra, own[size_t(last)] << 6, uint8_t((step % 2 ? 0 : 16) + 2), step % 2 ? 0 : A);
        h.drain(100000, 4);
        uint32_t mask = all;
        int counted = 2;
        if (step == 4) {
          mask &= ~(1u << way_of(own[size_t(1 - last)]));
          counted = 1;
        }
        if (step == 5) {
          mask &= ~(1u << way_of(own[0])) & ~(1u << way_of(own[1]));
          counted = 0;
        }
        if (h.apb_write(reg::dom(A, reg::WAY_MASK), mask)) h.fail("WAY_MASK write refused");
        auto before = h.backdoor.ways(bank, int(set));
        uint64_t y = fresh(true);
        // the candidates of y outside the target bank must hold no own line
        bool clean = true;
        for (int k = 0; k < R; k++)
          if (k != bank)
            for (auto& w : h.backdoor.ways(k, int(candidate_set(y, unsigned(k), ss, g))))
              if (w.valid && w.owner == A) clean = false;
        if (!clean) {
          skipped++;
          continue;
        }
        uint32_t occ_before = h.apb_rd(reg::dom(A, reg::OCCUPANCY));
        miss(ra, y, A);
        uint32_t occ = h.apb_rd(reg::dom(A, reg::OCCUPANCY));
        int wy = way_of(y);
        if (counted == 0) {
          masked++;
          int bk, st, w2;
          if (b.m.locate(y, bk, st, w2))
            h.fail(fmt("round %d: at the cap with no own line in its ways, line %011llx was installed", round,
                       (unsigned long long)y));
          if (occ != occ_before) h.fail(fmt("round %d: OCCUPANCY[%d] moved from %u to %u on a miss that installs nothing", round, A, occ_before, occ));
          if (h.apb_write(reg::dom(A, reg::WAY_MASK), all)) h.fail("WAY_MASK write refused");
          continue;
        }
        if (wy < 0) {
          h.fail(fmt("round %d step %d: at the cap, line %011llx not installed in bank %d set %u", round, step,
                     (unsigned long long)y, bank, set));
          break;
        }
        replaced++;
        const WayInfo& old = before[size_t(wy)];
        // the victim: the other own line, or the one accessed last when only it is in the mask
        int victim = counted == 2 ? 1 - last : last;
        int expect_way = way_of(own[size_t(victim)]);
        if (!old.valid)
          h.fail(fmt("round %d step %d: at the cap the miss took invalid way %d", round, step, wy));
        else if (old.owner != A)
          h.fail(fmt("round %d step %d: at the cap the miss replaced a line of domain %d in way %d", round, step, old.owner, wy));
        else if (expect_way >= 0)
          h.fail(fmt("round %d step %d: the miss replaced way %d and kept the own line in way %d, which %s", round, step,
                     wy, expect_way, counted == 2 ? "was accessed less recently" : "was the only own line in the mask"));
        if (occ != 2) h.fail(fmt("round %d step %d: OCCUPANCY[%d] reads %u at its cap of 2", round, step, A, occ));
        own[size_t(victim)] = y;
        if (h.apb_write(reg::dom(A, reg::WAY_MASK), all)) h.fail("WAY_MASK write refused");
      }
      h.drain();
    }
    if (replaced == 0 || masked == 0) h.fail("no own-line replacement or no masked-out miss was made");
    note = fmt("%d rounds: %d own-line replacements, %d misses with both own lines masked out, %d steps skipped for an "
               "own line in another candidate",
               rounds, replaced, masked, skipped);
    return b.finish();
  });
}

// A domain with a cap of one or two lines and none cached sends eight misses at once to memory that
// answers them in the same few cycles, so their fills are decided back to back. Each fill counts the
// installs ahead of it, so the domain never owns more lines than its cap.
CHT_TEST(cap_back_to_back_fills) {
  return verdict("cap_back_to_back_fills", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    if (h.cfg.domains < 2) return b.finish();
    const int A = 1;
    Requester& ra = h.add_requester(16, 31, A, 16);
    int rounds = std::max(4, int(12 * ctx.scale)), max_owned = 0;
    for (int round = 0; round < rounds; round++) {
      b.start();
      uint32_t cap = uint32_t(1 + round % 2);
      if (h.apb_write(reg::dom(A, reg::OCC_CAP), cap)) h.fail("OCC_CAP write refused");
      uint32_t most = 0;
      for (int i = 0; i < 8; i++) {
        uint64_t l = 0xE80000 + uint64_t(round) * 0x1000 + uint64_t(i) * 0x11;
        h.dram.set_read_latency(l, 120 - 2 * i);
        ra.read_line(l, uint8_t(16 + i), A);
      }
      while (!ra.idle()) {
        most = std::max(most, h.apb_rd(reg::dom(A, reg::OCCUPANCY)));
      }
      h.drain();
      b.m.scan_arrays(true);
      int owned = b.m.occupancy_scan(A);
      max_owned = std::max(max_owned, owned);
      if (owned > int(cap) || most > cap)
        h.fail(fmt("round %d: domain %d with OCC_CAP %u owns %d lines after eight back-to-back fills (OCCUPANCY reached %u)",
                   round, A, cap, owned, most));
      if (owned == 0) h.fail(fmt("round %d: no fill installed below the cap", round));
    }
    note = fmt("%d rounds of eight fills at caps of one and two, at most %d lines owned", rounds, max_owned);
    return b.finish();
  });
}
