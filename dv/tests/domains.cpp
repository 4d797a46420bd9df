#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vcht_llc.h"
#include "bench.h"
#include "test_util.h"
#include "verilated.h"

using namespace cht;

namespace {

uint32_t all_ways(const Harness& h) { return h.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h.cfg.ways) - 1u; }

void write_reg(Harness& h, uint32_t addr, uint32_t value, const char* what) {
  if (h.apb_write(addr, value)) h.fail(fmt("%s write of %u refused", what, value));
}

// one requester per domain, IDs 16 d .. 16 d + 15
std::vector<Requester*> per_domain(Harness& h, int max_out) {
  std::vector<Requester*> v;
  for (int d = 0; d < h.cfg.domains; d++)
    v.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), max_out));
  return v;
}

// downstream activity per line
struct DomainDownLog : Observer {
  Harness& h;
  std::map<uint64_t, int> reads, writes;
  explicit DomainDownLog(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override {
    reads.clear();
    writes.clear();
  }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override { reads[addr >> 6]++; }
  void on_dn_aw(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override { writes[addr >> 6]++; }
};

// the whole tag state, slot (bank * SETS + set) * WAYS + way
std::vector<WayInfo> snapshot(Harness& h) {
  std::vector<WayInfo> v;
  v.reserve(size_t(h.cfg.r * h.cfg.sets * h.cfg.ways));
  for (int b = 0; b < h.cfg.r; b++)
    for (int s = 0; s < h.cfg.sets; s++) {
      auto ws = h.backdoor.ways(b, s);
      for (auto& w : ws) v.push_back(w);
    }
  return v;
}

int owned(const std::vector<WayInfo>& snap, int domain) {
  int n = 0;
  for (auto& w : snap)
    if (w.valid && w.owner == domain) n++;
  return n;
}

bool same_way(const WayInfo& a, const WayInfo& b) {
  if (a.valid != b.valid) return false;
  if (!a.valid) return true;
  return a.tag == b.tag && a.epoch == b.epoch && a.owner == b.owner;
}

// fresh lines, never requested, with fixed sets in some banks (current salts)
struct LineMaker {
  Bench& b;
  std::set<uint64_t> used;
  explicit LineMaker(Bench& bb) : b(bb) {}

  bool fresh(uint64_t l) { return !b.m.touched(l) && !used.count(l); }

  uint64_t any() {
    for (;;) {
      uint64_t l = b.h.rng() & ((uint64_t{1} << LINE_ADDR_BITS) - 1);
      if (fresh(l)) {
        used.insert(l);
        return l;
      }
    }
  }

  // sets: (bank, set) pairs the line must map to; avoid: (bank, set) pairs it must not map to
  uint64_t with_sets(const std::vector<std::pair<int, uint32_t>>& sets,
                     const std::vector<std::pair<int, uint32_t>>& avoid = {}) {
    const Geometry& g = b.m.geometry();
    const SaltSet& ss = b.m.salts().current();
    for (uint64_t tries = 0; tries < 50'000'000; tries++) {
      uint64_t tag = b.h.rng() & g.tag_mask();
      uint32_t idx;
      if (sets.empty()) {
        idx = uint32_t(b.h.rng()) & g.index_mask();
      } else {
        const BankSalt& s0 = ss.bank.at(size_t(sets[0].first));
        idx = (toeplitz(tag, s0.ks, g) ^ s0.right ^ sets[0].second) & g.index_mask();
      }
      uint64_t l = g.line_of(tag, idx);
      bool ok = true;
      for (auto& p : sets) ok = ok && candidate_set(l, unsigned(p.first), ss, g) == p.second;
      for (auto& p : avoid) ok = ok && candidate_set(l, unsigned(p.first), ss, g) != p.second;
      if (ok && fresh(l)) {
        used.insert(l);
        return l;
      }
    }
    throw std::runtime_error("no line found for the requested candidate sets");
  }
};

}  // namespace

// disjoint way masks: installs stay in the owner's ways and a victim's working set survives
// the other domains' thrash of its own sets
CHT_TEST(dom_way_masks) {
  return verdict("dom_way_masks", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    int D = h.cfg.domains, W = h.cfg.ways, R = h.cfg.r;
    auto rq = per_domain(h, 8);
    b.start();
    LineMaker lines(b);

    int per = W / D;
    std::vector<uint32_t> mask(static_cast<size_t>(D));
    for (int d = 0; d < D; d++) {
      mask[size_t(d)] = ((1u << per) - 1u) << (d * per);
      write_reg(h, reg::dom(d, reg::WAY_MASK), mask[size_t(d)], "WAY_MASK");
      uint32_t rb = h.apb_rd(reg::dom(d, reg::WAY_MASK));
      if (rb != mask[size_t(d)]) h.fail(fmt("WAY_MASK[%d] reads %x after writing %x", d, rb, mask[size_t(d)]));
    }

    // victim working set
    const int V = 0, N = 32;
    std::vector<uint64_t> victim;
    for (int i = 0; i < N; i++) {
      victim.push_back(lines.any());
      rq[V]->read_line(victim.back(), uint8_t(i & 15), V);
    }
    h.drain();
    b.m.scan_arrays();
    struct Where {
      int bank, set, way;
    };
    std::vector<Where> at(N);
    for (int i = 0; i < N; i++) {
      Where& w = at[size_t(i)];
      if (!b.m.locate(victim[size_t(i)], w.bank, w.set, w.way)) {
        h.fail(fmt("victim line %011llx not installed below its cap", (unsigned long long)victim[size_t(i)]));
        w.bank = -1;
      }
    }

    // every other domain misses on lines sharing the victim's sets, 4 R lines per victim line,
    // so each of them lands about 4 times in each victim set against 2 ways of its own
    std::vector<std::vector<uint64_t>> thrash(static_cast<size_t>(D));
    for (int d = 1; d < D; d++)
      for (int i = 0; i < N; i++) {
        if (at[size_t(i)].bank < 0) continue;
        for (int k = 0; k < 4 * R; k++)
          thrash[size_t(d)].push_back(lines.with_sets({{at[size_t(i)].bank, uint32_t(at[size_t(i)].set)}}));
      }
    size_t issued = 0;
    for (int pass = 0; pass < 2; pass++)
      for (int d = 1; d < D; d++)
        for (size_t i = 0; i < thrash[size_t(d)].size(); i++) {
          rq[size_t(d)]->read_line(thrash[size_t(d)][i], uint8_t(16 * d + (i & 15)), uint8_t(d));
          issued++;
        }
    h.drain(5'000'000);

    // victim lines in place, installs inside the owner's mask
    int lost = 0;
    for (int i = 0; i < N; i++) {
      int bk, st, wy;
      if (at[size_t(i)].bank < 0) continue;
      if (!b.m.locate(victim[size_t(i)], bk, st, wy)) {
        if (lost++ < 3)
          h.fail(fmt("victim line %011llx (bank %d set %d way %d) evicted during the other domains' thrash",
                     (unsigned long long)victim[size_t(i)], at[size_t(i)].bank, at[size_t(i)].set, at[size_t(i)].way));
      } else if (bk != at[size_t(i)].bank || st != at[size_t(i)].set || wy != at[size_t(i)].way) {
        h.fail(fmt("victim line %011llx moved", (unsigned long long)victim[size_t(i)]));
      }
    }
    if (lost) h.fail(fmt("%d of %d victim lines lost", lost, N));
    b.m.scan_arrays(true);
    int outside = 0, in_victim_sets = 0;
    std::set<std::pair<int, int>> vsets;
    for (auto& w : at) vsets.insert({w.bank, w.set});
    for (int bk = 0; bk < R; bk++)
      for (int s = 0; s < h.cfg.sets; s++) {
        auto ws = h.backdoor.ways(bk, s);
        for (int w = 0; w < W; w++) {
          const WayInfo& wi = ws[size_t(w)];
          if (!wi.valid) continue;
          if (wi.owner >= D || !((mask[size_t(wi.owner)] >> w) & 1)) {
            if (outside++ < 3)
              h.fail(fmt("bank %d set %d way %d owned by domain %d, outside its WAY_MASK %x", bk, s, w, wi.owner,
                         wi.owner < D ? mask[size_t(wi.owner)] : 0u));
          }
          if (wi.owner != V && vsets.count({bk, s})) in_victim_sets++;
        }
      }
    // the thrash must have filled the other domains' ways of the victim sets and evicted there
    int thrash_cached = 0;
    size_t thrash_lines = 0;
    for (int d = 1; d < D; d++)
      for (auto l : thrash[size_t(d)]) {
        int bk, st, wy;
        thrash_lines++;
        if (b.m.locate(l, bk, st, wy)) thrash_cached++;
      }
    if (in_victim_sets == 0) h.fail("no thrash line reached a victim set, the test has no teeth");
    if (size_t(thrash_cached) >= thrash_lines) h.fail("the thrash evicted nothing, the test has no teeth");

    // the working set still hits
    uint32_t hit0 = h.apb_rd(reg::dom(V, reg::HIT_COUNT)), miss0 = h.apb_rd(reg::dom(V, reg::MISS_COUNT));
    for (int i = 0; i < N; i++) rq[V]->read_line(victim[size_t(i)], uint8_t(i & 15), V);
    h.drain();
    uint32_t hits = h.apb_rd(reg::dom(V, reg::HIT_COUNT)) - hit0, misses = h.apb_rd(reg::dom(V, reg::MISS_COUNT)) - miss0;
    if (hits != uint32_t(N) || misses != 0)
      h.fail(fmt("victim re-read: %u hits and %u misses, expected %d hits", hits, misses, N));
    note = fmt("%d victim lines survived %zu thrash misses from %d domains (%d thrash lines in victim sets, %d of %zu "
               "cached), %d ways each",
               N - lost, issued, D - 1, in_victim_sets, thrash_cached, thrash_lines, per);
    return b.finish();
  });
}

// occupancy cap: at its cap a domain replaces only its own lines, OCCUPANCY stays at the cap
CHT_TEST(dom_occ_cap) {
  return verdict("dom_occ_cap", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    int W = h.cfg.ways;
    auto rq = per_domain(h, 8);
    b.start();
    LineMaker lines(b);
    const int O = 0, A = 1;
    const uint32_t C = 24;
    // both domains share ways 0 and 1, so the capped domain's sets are full and it has
    // to choose between its own and the other domain's lines
    write_reg(h, reg::dom(O, reg::WAY_MASK), 3, "WAY_MASK");
    write_reg(h, reg::dom(A, reg::WAY_MASK), 3, "WAY_MASK");
    write_reg(h, reg::dom(A, reg::OCC_CAP), C, "OCC_CAP");
    if (h.apb_rd(reg::dom(A, reg::OCC_CAP)) != C) h.fail("OCC_CAP does not read back");

    std::vector<uint64_t> other;
    for (int i = 0; i < 48; i++) {
      other.push_back(lines.any());
      rq[O]->read_line(other.back(), uint8_t(i & 15), O);
    }
    h.drain();
    b.m.scan_arrays();
    std::vector<std::pair<int, uint32_t>> osets;
    for (auto l : other) {
      int bk, st, wy;
      if (b.m.locate(l, bk, st, wy)) osets.push_back({bk, uint32_t(st)});
      else h.fail(fmt("line %011llx of domain %d not installed", (unsigned long long)l, O));
    }

    if (osets.empty()) return b.finish();

    // sequential misses aimed at the other domain's sets, each checked against the one before
    int steps = int(4 * C), at_cap_steps = 0, replaced_own = 0, not_installed = 0, other_lost_below = 0;
    bool reached = false;
    auto snap = snapshot(h);
    for (int k = 0; k < steps; k++) {
      auto target = osets[size_t(k) % osets.size()];
      uint64_t y = lines.with_sets({target});
      int before = owned(snap, A);
      bool at_cap = uint32_t(before) >= C;
      // at the cap the line must replace an own line whenever a candidate set holds one in its ways
      bool own_candidate = false;
      const SaltSet& ss = b.m.salts().current();
      for (int bk = 0; bk < h.cfg.r; bk++) {
        uint32_t s = candidate_set(y, unsigned(bk), ss, b.m.geometry());
        for (int w = 0; w < 2; w++) {
          const WayInfo& wi = snap[(size_t(bk) * size_t(h.cfg.sets) + s) * size_t(W) + size_t(w)];
          if (wi.valid && wi.owner == A) own_candidate = true;
        }
      }
      blocking_read(h, *rq[A], y << 6, uint8_t(16 * A + (k & 15)), A);
      h.drain();
      auto now = snapshot(h);
      int changed = 0;
      for (size_t i = 0; i < now.size(); i++) {
        if (same_way(snap[i], now[i])) continue;
        changed++;
        int bk = int(i / size_t(W) / size_t(h.cfg.sets)), st = int(i / size_t(W) % size_t(h.cfg.sets)),
            wy = int(i % size_t(W));
        if (!now[i].valid || now[i].owner != A)
          h.fail(fmt("step %d: bank %d set %d way %d changed without an install of domain %d", k, bk, st, wy, A));
        if (at_cap && (!snap[i].valid || snap[i].owner != A))
          h.fail(fmt("step %d: domain %d at its cap (%d lines) replaced %s at bank %d set %d way %d", k, A, before,
                     snap[i].valid ? fmt("a line of domain %d", snap[i].owner).c_str() : "an invalid way", bk, st, wy));
        if (!at_cap && snap[i].valid && snap[i].owner != A) other_lost_below++;
        if (at_cap && snap[i].valid && snap[i].owner == A) replaced_own++;
      }
      if (changed > 1) h.fail(fmt("step %d: one miss changed %d ways", k, changed));
      if (!at_cap && changed != 1) h.fail(fmt("step %d: below the cap line %011llx was not installed", k, (unsigned long long)y));
      int after = owned(now, A);
      if (at_cap) {
        at_cap_steps++;
        if (after != before) h.fail(fmt("step %d: at the cap the domain went from %d to %d lines", k, before, after));
        if (own_candidate && changed == 0)
          h.fail(fmt("step %d: at the cap with an own line among the candidates, line %011llx was not installed", k,
                     (unsigned long long)y));
        if (!own_candidate && changed != 0)
          h.fail(fmt("step %d: at the cap with no own line among the candidates, line %011llx was installed", k,
                     (unsigned long long)y));
        if (!changed) not_installed++;
      }
      uint32_t occ = h.apb_rd(reg::dom(A, reg::OCCUPANCY));
      if (occ != uint32_t(after)) h.fail(fmt("step %d: OCCUPANCY[%d] reads %u, the arrays hold %d", k, A, occ, after));
      if (reached && occ > C) h.fail(fmt("step %d: OCCUPANCY[%d] = %u above its cap %u", k, A, occ, C));
      if (occ >= C) reached = true;
      snap = std::move(now);
      if (h.errors() > 20) break;
    }
    if (!reached) h.fail(fmt("domain %d never reached its cap of %u", A, C));

    // pipelined thrash at the cap: nothing of the idle domain may go, OCCUPANCY never above the cap
    std::vector<uint64_t> survivors;
    for (auto l : other) {
      int bk, st, wy;
      if (b.m.locate(l, bk, st, wy)) survivors.push_back(l);
    }
    int n = int(4 * C), polled = 0;
    for (int k = 0; k < n; k++)
      rq[A]->read_line(lines.with_sets({osets[size_t(k) % osets.size()]}), uint8_t(16 * A + (k & 15)), A);
    uint32_t peak = 0;
    while (!rq[A]->idle()) {
      uint32_t occ = h.apb_rd(reg::dom(A, reg::OCCUPANCY));
      peak = std::max(peak, occ);
      polled++;
      if (occ > C) {
        h.fail(fmt("OCCUPANCY[%d] = %u above its cap %u under pipelined misses", A, occ, C));
        break;
      }
      h.tick(5);
    }
    h.drain();
    auto fin = snapshot(h);
    int lost = 0;
    for (auto l : survivors) {
      int bk, st, wy;
      if (!b.m.locate(l, bk, st, wy)) lost++;
    }
    if (lost) h.fail(fmt("%d lines of the idle domain %d evicted by domain %d at its cap", lost, O, A));
    uint32_t occ = h.apb_rd(reg::dom(A, reg::OCCUPANCY));
    if (occ != uint32_t(owned(fin, A))) h.fail(fmt("OCCUPANCY[%d] reads %u, the arrays hold %d", A, occ, owned(fin, A)));
    note = fmt("cap %u: %d sequential misses at the cap (%d replaced own lines, %d not installed, %d other lines "
               "replaced below the cap), %d pipelined misses with %zu lines of domain %d kept, peak OCCUPANCY %u over %d "
               "polls",
               C, at_cap_steps, replaced_own, not_installed, other_lost_below, n, survivors.size(), O, peak, polled);
    return b.finish();
  });
}

// own-line eviction at the cap follows the drawn bank, then bank rotation
CHT_TEST(dom_own_rotation) {
  return verdict("dom_own_rotation", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    int R = h.cfg.r;
    const Geometry& g = b.m.geometry();
    auto rq = per_domain(h, 8);
    const int A = 1;
    int rounds = 8, checked_rotation = 0, checked_chosen = 0, checked_draws = 0, not_lowest = 0;
    for (int round = 0; round < rounds && h.errors() == 0; round++) {
      b.start();
      LineMaker lines(b);
      ChoiceLfsr lfsr(b.m.salts().current().choice_seed);
      auto peek = [&] {
        ChoiceLfsr c = lfsr;
        return int(c.draw(g));
      };
      // one miss, one FILL decision; returns the drawn bank
      std::vector<std::pair<uint64_t, int>> drawn;
      auto miss = [&](uint64_t l, int dom) {
        int bank = int(lfsr.draw(g));
        blocking_read(h, *rq[size_t(dom)], l << 6, uint8_t(16 * dom + 1), uint8_t(dom));
        h.drain(500'000, 20);
        drawn.push_back({l, bank});
        return bank;
      };
      auto check_drawn = [&] {
        for (auto& p : drawn) {
          int bk, st, wy;
          if (!b.m.locate(p.first, bk, st, wy)) continue;
          checked_draws++;
          if (bk != p.second)
            h.fail(fmt("round %d: line %011llx installed below the cap in bank %d, the choice LFSR drew bank %d", round,
                       (unsigned long long)p.first, bk, p.second));
        }
        drawn.clear();
      };
      for (int i = 0; i < 12; i++) miss(lines.any(), 0);
      b.m.scan_arrays(true);
      check_drawn();

      int own_n = R >= 3 ? 2 : 1;
      write_reg(h, reg::dom(A, reg::OCC_CAP), uint32_t(own_n), "OCC_CAP");
      std::vector<uint64_t> own;
      std::vector<int> own_bank;
      std::vector<uint32_t> own_set;
      for (int j = 0; j < own_n; j++) {
        // odd rounds place the two own banks two apart, so a drawn bank between them separates
        // rotation from other orders (lowest bank first, backward rotation)
        bool apart = round % 2 == 1 && R >= 4 && j == 1;
        while (std::count(own_bank.begin(), own_bank.end(), peek()) || (apart && std::abs(peek() - own_bank[0]) < 2))
          miss(lines.any(), 0);
        uint64_t x = lines.any();
        int bank = miss(x, A);
        int bk, st, wy;
        if (!b.m.locate(x, bk, st, wy)) {
          h.fail(fmt("round %d: line %011llx of domain %d not installed below its cap", round, (unsigned long long)x, A));
          break;
        }
        if (bk != bank) h.fail(fmt("round %d: own line in bank %d, the choice LFSR drew bank %d", round, bk, bank));
        own.push_back(x);
        own_bank.push_back(bk);
        own_set.push_back(uint32_t(st));
      }
      check_drawn();
      if (h.errors()) break;
      if (h.apb_rd(reg::dom(A, reg::OCCUPANCY)) != uint32_t(own_n)) h.fail("OCCUPANCY differs from the lines installed");

      std::vector<std::pair<int, uint32_t>> own_sets;
      for (int j = 0; j < own_n; j++) own_sets.push_back({own_bank[size_t(j)], own_set[size_t(j)]});

      // drawn bank without an own line: the next bank in rotation holding one
      if (R >= 2) {
        bool between = round % 2 == 1 && R >= 4;
        int lo = *std::min_element(own_bank.begin(), own_bank.end());
        int hi = *std::max_element(own_bank.begin(), own_bank.end());
        while (std::count(own_bank.begin(), own_bank.end(), peek()) || (between && !(peek() > lo && peek() < hi)))
          miss(lines.any(), 0);
        check_drawn();
        int c = peek();
        int expect = -1;
        for (int k = 1; k < R && expect < 0; k++)
          if (std::count(own_bank.begin(), own_bank.end(), (c + k) % R)) expect = (c + k) % R;
        if (expect != *std::min_element(own_bank.begin(), own_bank.end())) not_lowest++;
        uint64_t y = lines.with_sets(own_sets);
        miss(y, A);
        drawn.clear();
        int bk, st, wy;
        if (!b.m.locate(y, bk, st, wy)) {
          h.fail(fmt("round %d: at the cap, drawn bank %d without an own line, line %011llx not installed (own lines in "
                     "banks %s)",
                     round, c, (unsigned long long)y, own_n == 2 ? fmt("%d,%d", own_bank[0], own_bank[1]).c_str() : fmt("%d", own_bank[0]).c_str()));
        } else {
          checked_rotation++;
          if (bk != expect)
            h.fail(fmt("round %d: at the cap, drawn bank %d, own lines in banks %s: installed in bank %d, rotation gives %d",
                       round, c, own_n == 2 ? fmt("%d,%d", own_bank[0], own_bank[1]).c_str() : fmt("%d", own_bank[0]).c_str(),
                       bk, expect));
          for (int j = 0; j < own_n; j++) {
            int b2, s2, w2;
            bool there = b.m.locate(own[size_t(j)], b2, s2, w2);
            if (own_bank[size_t(j)] == bk && there) h.fail(fmt("round %d: own line in the chosen bank not replaced", round));
            if (own_bank[size_t(j)] != bk && !there) h.fail(fmt("round %d: own line outside the chosen bank lost", round));
            if (own_bank[size_t(j)] == bk) {
              own[size_t(j)] = y;
              if (uint32_t(st) != own_set[size_t(j)]) h.fail(fmt("round %d: line moved to another set", round));
            }
          }
        }
      }

      // drawn bank with an own line: that bank
      while (!std::count(own_bank.begin(), own_bank.end(), peek())) miss(lines.any(), 0);
      check_drawn();
      int c = peek();
      uint64_t y2 = lines.with_sets(own_sets);
      miss(y2, A);
      drawn.clear();
      int bk, st, wy;
      if (!b.m.locate(y2, bk, st, wy))
        h.fail(fmt("round %d: at the cap, drawn bank %d holds an own line, line %011llx not installed", round, c,
                   (unsigned long long)y2));
      else if (bk != c)
        h.fail(fmt("round %d: at the cap, drawn bank %d holds an own line, installed in bank %d", round, c, bk));
      else
        checked_chosen++;
      uint32_t occ = h.apb_rd(reg::dom(A, reg::OCCUPANCY));
      if (occ != uint32_t(own_n)) h.fail(fmt("round %d: OCCUPANCY[%d] reads %u, cap %d", round, A, occ, own_n));
      b.m.scan_arrays(true);
      if (b.m.occupancy_scan(A) != own_n)
        h.fail(fmt("round %d: the arrays hold %d lines of domain %d, cap %d", round, b.m.occupancy_scan(A), A, own_n));
      h.drain();
    }
    note = fmt("%d rounds: %d rotation cases (%d where rotation differs from the lowest own bank), %d drawn-bank cases, "
               "%d below-cap draws matched the choice LFSR",
               rounds, checked_rotation, not_lowest, checked_chosen, checked_draws);
    return b.finish();
  });
}

// requests of a domain that cannot allocate are served without installing
CHT_TEST(dom_nonalloc) {
  return verdict("dom_nonalloc", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    auto rq = per_domain(h, 8);
    DomainDownLog log(h);
    b.start();
    LineMaker lines(b);
    const int Z = h.cfg.domains - 1, C = 1;
    // a few lines fix the backdoor row layout
    for (int i = 0; i < 12; i++) rq[0]->read_line(lines.any(), uint8_t(i), 0);
    h.drain();
    b.m.scan_arrays();

    write_reg(h, reg::dom(Z, reg::WAY_MASK), 0, "WAY_MASK");
    write_reg(h, reg::dom(C, reg::OCC_CAP), 1, "OCC_CAP");
    uint64_t x = lines.any();
    blocking_read(h, *rq[C], x << 6, uint8_t(16 * C), C);
    h.drain();
    int xb, xs, xw;
    if (!b.m.locate(x, xb, xs, xw)) {
      h.fail("own line of the capped domain not installed");
      return b.finish();
    }

    int cases = 0;
    for (int d : {Z, C}) {
      for (int kind = 0; kind < 3; kind++)
        for (int k = 0; k < 4; k++) {
          Requester& r = *rq[size_t(d)];
          uint64_t l = lines.with_sets({}, {{xb, uint32_t(xs)}});
          const char* what = kind == 0 ? "read" : kind == 1 ? "partial write" : "full-line write";
          Line base = h.dram.peek(l);
          Line expect = base;
          int wb_before = log.writes[l];
          if (kind == 0) {
            Txn t = blocking_read(h, r, l << 6, uint8_t(16 * d + 2), uint8_t(d));
            Line got;
            if (t.rdata.size() == 2) {
              std::memcpy(got.data(), t.rdata[0].data(), 32);
              std::memcpy(got.data() + 32, t.rdata[1].data(), 32);
              if (got != base) h.fail(fmt("domain %d %s of %011llx returned data other than memory's", d, what,
                                          (unsigned long long)l));
            } else {
              h.fail(fmt("domain %d %s of %011llx returned %zu beats", d, what, (unsigned long long)l, t.rdata.size()));
            }
          } else {
            Txn t;
            if (kind == 1) {
              uint32_t s0 = uint32_t(h.rng()) | 1u, s1 = uint32_t(h.rng()) & uint32_t(h.rng());
              t = blocking_write(h, r, l << 6, uint8_t(16 * d + 3), uint8_t(d), {b.random_beat(), b.random_beat()},
                                 {s0, s1});
            } else {
              t = blocking_write(h, r, l << 6, uint8_t(16 * d + 3), uint8_t(d), Bench::beats_of(b.random_line()),
                                 strobes_full());
            }
            if (t.resp.empty() || t.resp[0] != RESP_OKAY) h.fail(fmt("domain %d %s not answered OKAY", d, what));
            expect = apply_write(base, write_bytes(t));
          }
          h.drain();
          int bk, st, wy;
          if (b.m.locate(l, bk, st, wy))
            h.fail(fmt("domain %d %s of %011llx installed the line (bank %d way %d) %s", d, what, (unsigned long long)l,
                       bk, wy, d == Z ? "with WAY_MASK 0" : "at its cap with no own line among the candidates"));
          if (kind) {
            if (log.writes[l] != wb_before + 1)
              h.fail(fmt("domain %d %s of %011llx: %d writebacks of the line, expected one", d, what,
                         (unsigned long long)l, log.writes[l] - wb_before));
            if (h.dram.peek(l) != expect)
              h.fail(fmt("domain %d %s of %011llx: memory does not hold the written data", d, what, (unsigned long long)l));
            // read back from the writer, from an allocating domain, then a hit of the writer
            for (int rd : {d, 0, d}) {
              Txn t = blocking_read(h, *rq[size_t(rd)], l << 6, uint8_t(16 * rd + 4), uint8_t(rd));
              Line got{};
              if (t.rdata.size() == 2) {
                std::memcpy(got.data(), t.rdata[0].data(), 32);
                std::memcpy(got.data() + 32, t.rdata[1].data(), 32);
              }
              if (got != expect)
                h.fail(fmt("domain %d read of %011llx after a %s of domain %d misses the written data", rd,
                           (unsigned long long)l, what, d));
            }
          } else if (log.writes[l] != wb_before) {
            h.fail(fmt("domain %d read of %011llx wrote memory", d, (unsigned long long)l));
          }
          h.drain();
          cases++;
        }
    }
    int b2, s2, w2;
    if (!b.m.locate(x, b2, s2, w2)) h.fail("the capped domain's own line was lost");
    if (h.apb_rd(reg::dom(Z, reg::OCCUPANCY)) != 0) h.fail("OCCUPANCY of the WAY_MASK 0 domain is not 0");
    if (h.apb_rd(reg::dom(C, reg::OCCUPANCY)) != 1) h.fail("OCCUPANCY of the capped domain moved off its cap of 1");
    note = fmt("%d non-allocating reads, partial and full-line writes from a WAY_MASK 0 domain and a domain at its cap",
               cases);
    return b.finish();
  });
}

// masks, caps, quotas and weights rewritten with every MSHR busy
CHT_TEST(dom_rewrite_under_load) {
  return verdict("dom_rewrite_under_load", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    int D = h.cfg.domains, M = h.cfg.mshrs, W = h.cfg.ways;
    auto rq = per_domain(h, M / D + 4);
    b.start();
    h.dram.knobs.read_lat_min = 1200;
    h.dram.knobs.read_lat_max = 2000;
    std::map<uint64_t, int> answered;
    std::set<uint64_t> issued;
    for (auto* r : rq)
      r->set_callback([&](const Txn& t) {
        answered[t.serial]++;
        if (t.resp.empty() || t.resp[0] != RESP_OKAY) h.fail(fmt("request %llu answered with an error", (unsigned long long)t.serial));
      });
    std::vector<uint64_t> next(static_cast<size_t>(D));
    for (int d = 0; d < D; d++) next[size_t(d)] = 0x4000000 + uint64_t(d) * 0x200000;
    bool feeding = true;
    auto feed = [&] {
      if (!feeding) return;
      for (int d = 0; d < D; d++) {
        Requester& r = *rq[size_t(d)];
        if (r.queued() > 2) continue;
        uint64_t l = next[size_t(d)]++;
        // disjoint ID[3:0] buckets per domain, so the port's same-ID guard across domains
        // never holds one domain's request behind another's
        int buckets = std::max(1, 16 / D);
        uint8_t id = uint8_t(r.id_lo() + d * buckets + int(l % uint64_t(buckets)));
        uint64_t s;
        uint64_t pick = h.rng() % 8;
        if (pick == 0)
          s = r.write_line(l, id, uint8_t(d), b.random_line());
        else if (pick == 1)
          s = r.issue_write((l << 6) + 32 * (h.rng() & 1), id, uint8_t(d), {b.random_beat()}, {uint32_t(h.rng()) | 1u},
                            0, 5);
        else
          s = r.read_line(pick == 2 ? l - 40 : l, id, uint8_t(d));
        issued.insert(s);
      }
    };
    auto run = [&](int cycles) {
      for (int i = 0; i < cycles; i++) {
        feed();
        h.tick();
      }
    };
    auto in_use = [&](int d) { return h.apb_rd(reg::dom(d, reg::MSHR_IN_USE)); };
    auto total = [&] {
      uint32_t s = 0;
      for (int d = 0; d < D; d++) s += in_use(d);
      return s;
    };
    std::vector<uint32_t> quota(static_cast<size_t>(D));
    for (int d = 0; d < D; d++) quota[size_t(d)] = h.apb_rd(reg::dom(d, reg::MSHR_QUOTA));

    bool full = false;
    for (int i = 0; i < 200 && !full; i++) {
      run(20);
      full = total() == uint32_t(M);
      if (ctx.verbose && i % 20 == 0) {
        std::string line = fmt("[%llu] in use / outstanding:", (unsigned long long)h.cycle());
        for (int d = 0; d < D; d++) line += fmt(" %u/%d", in_use(d), rq[size_t(d)]->outstanding());
        fprintf(stderr, "%s\n", line.c_str());
      }
    }
    if (!full) h.fail("MSHR_IN_USE never summed to MSHRS under miss traffic");
    for (int d = 0; d < D; d++)
      if (in_use(d) > quota[size_t(d)]) h.fail(fmt("MSHR_IN_USE[%d] above its quota %u", d, quota[size_t(d)]));

    int rewrites = 0, refused_ok = 0, saturations = 0, full_samples = 0, samples = 0, busy_writes = 0;
    for (int round = 0; round < 24; round++) {
      // masks, caps and weights of random domains
      for (int k = 0; k < 3; k++) {
        if (total() == uint32_t(M)) busy_writes++;
        int d = int(h.rng() % uint64_t(D));
        uint32_t m = uint32_t(h.rng()) & all_ways(h);
        if (h.rng() % 6 == 0) m = 0;
        if (h.rng() % 3 == 0) m = all_ways(h);
        write_reg(h, reg::dom(d, reg::WAY_MASK), m, "WAY_MASK");
        uint32_t cap = h.rng() % 3 == 0 ? uint32_t(h.cfg.r * h.cfg.sets * W) : uint32_t(h.rng() % 200);
        write_reg(h, reg::dom(d, reg::OCC_CAP), cap, "OCC_CAP");
        write_reg(h, reg::dom(d, reg::WEIGHT), uint32_t(h.rng() % 16), "WEIGHT");
        rewrites += 3;
        run(50);
      }

      // a quota raise over the sum is refused and changes nothing
      int d = int(h.rng() % uint64_t(D));
      uint32_t sum = 0;
      for (auto q : quota) sum += q;
      uint32_t over = quota[size_t(d)] + uint32_t(M) - sum + 1;
      if (!h.apb_write(reg::dom(d, reg::MSHR_QUOTA), over))
        h.fail(fmt("MSHR_QUOTA[%d] = %u accepted, the quotas would sum to %u", d, over, sum - quota[size_t(d)] + over));
      else
        refused_ok++;
      if (h.apb_rd(reg::dom(d, reg::MSHR_QUOTA)) != quota[size_t(d)]) h.fail("refused MSHR_QUOTA write changed the register");

      // a quota lowered below the entries in use: no admission until they drop under it
      uint32_t u = in_use(d);
      if (u >= 2) {
        uint32_t q = u / 2, old = quota[size_t(d)];
        write_reg(h, reg::dom(d, reg::MSHR_QUOTA), q, "MSHR_QUOTA");
        quota[size_t(d)] = q;
        rq[size_t(d)]->set_max_outstanding(int(q) + 4);
        saturations++;
        // requests already decided before the write may still take their entries
        run(20);
        uint32_t low = in_use(d);
        for (int i = 0; i < 60; i++) {
          run(10);
          uint32_t v = in_use(d);
          samples++;
          if (v > std::max(q, low)) {
            h.fail(fmt("MSHR_IN_USE[%d] rose to %u with quota %u while the lowest use since the write was %u", d, v, q, low));
            break;
          }
          low = std::min(low, v);
        }
        // give the entries to another domain, or back
        int e = int(h.rng() % uint64_t(D));
        uint32_t back = old - q;
        write_reg(h, reg::dom(e, reg::MSHR_QUOTA), quota[size_t(e)] + back, "MSHR_QUOTA");
        quota[size_t(e)] += back;
        rq[size_t(e)]->set_max_outstanding(int(quota[size_t(e)]) + 4);
      }
      run(200);
      if (total() == uint32_t(M)) full_samples++;
      if (h.errors() > 20) break;
    }
    uint32_t sum = 0;
    for (int d = 0; d < D; d++) {
      uint32_t q = h.apb_rd(reg::dom(d, reg::MSHR_QUOTA));
      if (q != quota[size_t(d)]) h.fail(fmt("MSHR_QUOTA[%d] reads %u, last written %u", d, q, quota[size_t(d)]));
      sum += q;
    }
    if (sum > uint32_t(M)) h.fail(fmt("MSHR quotas sum to %u", sum));
    // reset masks and caps, then drain
    for (int d = 0; d < D; d++) {
      write_reg(h, reg::dom(d, reg::WAY_MASK), all_ways(h), "WAY_MASK");
      write_reg(h, reg::dom(d, reg::OCC_CAP), uint32_t(h.cfg.r * h.cfg.sets * W), "OCC_CAP");
    }
    feeding = false;
    h.drain(3'000'000);
    int lost = 0, dup = 0;
    for (auto s : issued) {
      auto it = answered.find(s);
      if (it == answered.end()) lost++;
      else if (it->second != 1) dup++;
    }
    if (answered.size() != issued.size()) h.fail(fmt("%zu answers for %zu requests", answered.size(), issued.size()));
    if (lost) h.fail(fmt("%d requests never answered", lost));
    if (dup) h.fail(fmt("%d requests answered more than once", dup));
    if (busy_writes == 0) h.fail("no mask, cap or weight rewrite found every MSHR busy, the test has no teeth");
    if (saturations == 0) h.fail("no quota was cut below its use, the test has no teeth");
    note = fmt("%zu requests answered once, %d rewrites (%d with every MSHR busy), %d refused quota writes, %d quota "
               "cuts below use (%d samples), all MSHRs busy at %d of 24 checkpoints",
               issued.size(), rewrites, busy_writes, refused_ok, saturations, samples, full_samples);
    return b.finish();
  });
}

// weighted round-robin between a reading and a writing domain, both backlogged on hits; the
// two domains use different channels because on one shared channel the port's head-of-line
// stall makes admission follow the master's issue order
CHT_TEST(dom_wrr_weights) {
  return verdict("dom_wrr_weights", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    const int A = 0, B = 1;
    Requester& ra = h.add_requester(0, 15, A, 48);
    Requester& rb = h.add_requester(16, 31, B, 48);
    b.start();
    // every entry to the two domains, so tokens never limit hits
    for (int d = 0; d < h.cfg.domains; d++)
      if (d != A && d != B) write_reg(h, reg::dom(d, reg::MSHR_QUOTA), 0, "MSHR_QUOTA");
    write_reg(h, reg::dom(A, reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs / 2), "MSHR_QUOTA");
    write_reg(h, reg::dom(B, reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs / 2), "MSHR_QUOTA");
    const int N = 64;
    std::vector<uint64_t> la, lb;
    for (int i = 0; i < N; i++) {
      la.push_back(0x800000 + uint64_t(i) * 0x13);
      lb.push_back(0x900000 + uint64_t(i) * 0x17);
      ra.read_line(la.back(), uint8_t(i & 15), A);
      rb.write_line(lb.back(), uint8_t(16 + (i & 15)), B, b.random_line());
    }
    h.drain();

    uint64_t na = 0, nb = 0;
    ra.set_callback([&](const Txn&) { na++; });
    rb.set_callback([&](const Txn&) { nb++; });
    uint64_t ka = 0, kb = 0;
    bool feed_a = true, feed_b = true;
    auto feed = [&] {
      while (feed_a && ra.queued() < 8) {
        uint64_t l = la[ka % N];
        ra.issue_read((l << 6) + 32 * ((ka / N) & 1), uint8_t(ka & 15), A, 0, 5);
        ka++;
      }
      while (feed_b && rb.queued() < 8) {
        uint64_t l = lb[kb % N];
        rb.issue_write((l << 6) + 32 * ((kb / N) & 1), uint8_t(16 + (kb & 15)), B, {b.random_beat()}, {0xFFFFFFFFu}, 0,
                       5);
        kb++;
      }
    };
    struct Phase {
      uint32_t wa, wb;
    };
    std::string results;
    const int window = 4000;
    // each domain alone
    for (int alone = 0; alone < 2; alone++) {
      feed_a = alone == 0;
      feed_b = alone == 1;
      h.drain();
      uint64_t a0 = na, b0 = nb;
      for (int i = 0; i < window; i++) {
        feed();
        h.tick();
      }
      fprintf(stderr, "domain %d alone: %llu completions in %d cycles\n", alone ? B : A,
              (unsigned long long)(alone ? nb - b0 : na - a0), window);
    }
    feed_a = feed_b = true;
    for (Phase p : {Phase{1, 1}, Phase{3, 1}, Phase{1, 3}}) {
      write_reg(h, reg::dom(A, reg::WEIGHT), p.wa, "WEIGHT");
      write_reg(h, reg::dom(B, reg::WEIGHT), p.wb, "WEIGHT");
      for (int i = 0; i < 500; i++) {
        feed();
        h.tick();
      }
      uint64_t a0 = na, b0 = nb;
      int starved = 0;
      for (int i = 0; i < window; i++) {
        feed();
        h.tick();
        // both masters keep requests waiting behind the channel, so neither domain runs dry
        if (ra.queued() == 0 || rb.queued() == 0) starved++;
      }
      if (starved) h.fail(fmt("weights %u:%u: a master ran out of queued requests in %d cycles", p.wa, p.wb, starved));
      double da = double(na - a0), db = double(nb - b0);
      double target = double(p.wa) / double(p.wb);
      double ratio = db > 0 ? da / db : 1e9;
      // deterministic WRR gives exactly wa:wb per round while both are ready; 10% covers the
      // rounds where one queue is briefly empty and the grant passes early
      bool ok = db > 0 && std::abs(ratio / target - 1.0) <= 0.10;
      results += fmt(" %u:%u -> %.0f:%.0f (%.3f)", p.wa, p.wb, da, db, ratio);
      fprintf(stderr, "weights %u:%u: %.0f and %.0f completions in %d cycles, ratio %.3f\n", p.wa, p.wb, da, db, window,
              ratio);
      if (!ok)
        h.fail(fmt("weights %u:%u: %.0f and %.0f completions of domains %d and %d in %d cycles, ratio %.3f, expected "
                   "%.3f +-10%%",
                   p.wa, p.wb, da, db, A, B, window, ratio, target));
    }
    ra.set_callback(nullptr);
    rb.set_callback(nullptr);
    h.drain();
    note = fmt("completions per domain over %d-cycle windows (%s):%s", window,
               "single-beat read hits of domain 0 against single-beat write hits of domain 1",
               results.c_str());
    return b.finish();
  });
}

