#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "line_groups.h"
#include "test_util.h"

using namespace cht;

namespace {

// Lines whose candidate sets equal the anchor's in banks 0 .. k-1. The tags differ from the
// anchor's by the shared-set null space, and the index follows from bank 0.
std::vector<uint64_t> group_lines(Harness& h, const SaltSet& ss, const Geometry& g, uint64_t anchor, size_t want,
                                  int& banks) {
  unsigned tags = g.tag_bits;
  int k = 1;
  while (k < int(g.r) && g.index_bits * unsigned(k) + 7 <= tags) k++;
  banks = k;
  const std::vector<uint64_t> basis = shared_set_basis(ss, g, k);
  std::vector<uint64_t> out;
  uint64_t ta = g.tag_of(anchor);
  auto sets = candidate_sets(anchor, ss, g);
  size_t combos = basis.size() >= 20 ? (size_t(1) << 20) : (size_t(1) << basis.size());
  for (size_t m = 0; m < combos && out.size() < want; m++) {
    uint64_t n = 0;
    for (size_t bi = 0; bi < basis.size() && bi < 20; bi++)
      if ((m >> bi) & 1) n ^= basis[bi];
    uint64_t t = ta ^ n;
    uint32_t idx = (toeplitz(t, ss.bank[0].ks, g) ^ ss.bank[0].right ^ sets[0]) & g.index_mask();
    uint64_t l = g.line_of(t, idx);
    for (int i = 0; i < k; i++)
      if (candidate_set(l, unsigned(i), ss, g) != sets[size_t(i)]) {
        h.fail(fmt("group_lines: line %011llx misses the set of bank %d", (unsigned long long)l, i));
        return out;
      }
    out.push_back(l);
  }
  return out;
}

// a line, never requested, that shares x's set in the bank x sits in
uint64_t conflict_line(Bench& b, uint64_t x, uint64_t from) {
  int bank, set, way;
  if (!b.m.locate(x, bank, set, way)) {
    b.h.fail(fmt("line %011llx is not in the arrays", (unsigned long long)x));
    return from;
  }
  const SaltSet& ss = b.m.salts().current();
  for (uint64_t y = from;; y++)
    if (y != x && !b.m.touched(y) && candidate_set(y, unsigned(bank), ss, b.m.geometry()) == uint32_t(set)) return y;
}

// records completion order and acceptance cycle of chosen serials
struct Order {
  std::vector<uint64_t> done;
  std::map<uint64_t, uint64_t> accepted;
  TxnCallback cb() {
    return [this](const Txn& t) {
      done.push_back(t.serial);
      accepted[t.serial] = t.accept_cycle;
    };
  }
  int pos(uint64_t s) const {
    for (size_t i = 0; i < done.size(); i++)
      if (done[i] == s) return int(i);
    return -1;
  }
  // every serial completed, and in the order the port accepted them
  bool in_accept_order(const std::vector<uint64_t>& serials) const {
    std::vector<std::pair<uint64_t, int>> v;
    for (auto s : serials) {
      auto it = accepted.find(s);
      if (it == accepted.end()) return false;
      v.push_back({it->second, pos(s)});
    }
    std::sort(v.begin(), v.end());
    for (size_t i = 1; i < v.size(); i++)
      if (v[i].second < v[i - 1].second) return false;
    return true;
  }
};

}  // namespace

// back-to-back FILLs to one candidate set, with hits and misses to filled lines and victims
CHT_TEST(fill_same_set_back_to_back) {
  return verdict("fill_same_set_back_to_back", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(4, h.cfg.domains), 16);
    b.start();
    // a few unrelated lines fix the backdoor row layout
    for (int i = 0; i < 16; i++) rq[0]->read_line(0x10000 + uint64_t(i) * 0x31, 1, 0);
    h.drain();
    b.m.scan_arrays(true);
    const SaltSet& ss = b.m.salts().current();
    const Geometry& g = b.m.geometry();
    int banks = 0;
    uint64_t anchor = (h.rng() & ((uint64_t(1) << 40) - 1)) | (uint64_t(1) << 40);
    auto group = group_lines(h, ss, g, anchor, size_t(3 * h.cfg.ways * h.cfg.r), banks);
    if (group.size() < size_t(2 * h.cfg.ways)) h.fail(fmt("only %zu lines share the candidate sets", group.size()));
    auto sets = candidate_sets(anchor, ss, g);

    // no line twice in the shared sets, checked every cycle
    int dup = 0;
    h.add_hook([&] {
      std::map<uint64_t, int> seen;
      for (int i = 0; i < banks; i++)
        for (auto& w : h.backdoor.ways(i, int(sets[size_t(i)])))
          if (w.valid && unsigned(w.epoch) == b.m.salts().epoch()) {
            uint64_t l = restore_line(unsigned(i), sets[size_t(i)], w.tag, ss, g);
            if (seen[l]++ && dup++ < 5)
              h.fail(fmt("line %011llx twice in its candidate sets", (unsigned long long)l));
          }
    });

    h.dram.knobs.read_lat_min = 4;
    h.dram.knobs.read_lat_max = 12;
    h.dram.knobs.write_lat_min = 4;
    h.dram.knobs.write_lat_max = 30;
    h.dram.knobs.interleave = true;
    int n = int(4000 * ctx.scale);
    size_t recent = 0;
    for (int i = 0; i < n; i++) {
      size_t j = size_t(i) % group.size();
      rq[0]->read_line(group[j], uint8_t(i % 16), 0);
      recent = j;
      if (rq.size() > 1) {
        // the line just requested and its likely victims
        size_t v = h.urand() < 0.5 ? recent : size_t(h.rand_range(0, group.size() - 1));
        rq[1]->read_line(group[v], uint8_t(16 + i % 16), rq[1]->domain());
      }
      if (rq.size() > 2 && i % 3 == 0) {
        size_t v = size_t(h.rand_range(0, group.size() - 1));
        partial_write(b, *rq[2], group[v], uint8_t(32 + v % 8), rq[2]->domain());
      }
      if (rq.size() > 3 && i % 2 == 0) {
        size_t v = (recent + group.size() - 1) % group.size();
        rq[3]->issue_read((group[v] << 6) + 32 * (i & 1), uint8_t(48 + i % 16), rq[3]->domain(), 0, 5);
      }
      while (rq[0]->queued() > 4) h.tick();
    }
    h.drain();
    b.m.scan_arrays(true);
    note = fmt("%zu lines sharing %d candidate sets, %llu memory reads, %llu reads checked", group.size(), banks,
               (unsigned long long)h.dram.stats().reads, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// partial writes to the two halves of a line back to back, and a read right behind
CHT_TEST(partial_write_halves) {
  return verdict("partial_write_halves", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 2, 16);
    b.start();
    std::vector<uint64_t> lines;
    for (int i = 0; i < 48; i++) lines.push_back(0x40000 + uint64_t(i) * 0x53);
    for (int i = 0; i < 24; i++) rq[0]->read_line(lines[size_t(i)], 1, 0);
    h.drain();
    int after_b = 0;
    for (size_t i = 0; i < lines.size(); i++) {
      uint64_t l = lines[i];
      int pending = 2;
      auto on_b = [&, l](const Txn&) {
        if (--pending == 0) {
          rq[1]->read_line(l, 20, rq[1]->domain());
          after_b++;
        }
      };
      // two halves, two buckets, then a read on the next cycle
      rq[0]->issue_write(l << 6, 2, 0, {b.random_beat()}, {uint32_t(h.rng()) | 1u}, 0, 5, BURST_INCR, false, on_b);
      rq[0]->issue_write((l << 6) + 32, 3, 0, {b.random_beat()}, {uint32_t(h.rng()) | 1u}, 0, 5, BURST_INCR, false, on_b);
      rq[1]->read_line(l, 17, rq[1]->domain());
      // one half twice on one ID, then a narrow read of it
      rq[0]->issue_write((l << 6) + 32, 4, 0, {b.random_beat()}, {0x00FF00FFu}, 0, 5);
      rq[0]->issue_write((l << 6) + 32, 4, 0, {b.random_beat()}, {0x0FF00FF0u}, 0, 5);
      rq[1]->issue_read((l << 6) + 40, 18, rq[1]->domain(), 0, 3);
      h.drain();
    }
    note = fmt("%zu lines, %d reads after both B responses, %llu reads checked", lines.size(), after_b,
               (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// evict, full-line write, evict again while memory answers the writes out of order
CHT_TEST(evict_fullwrite_evict_ooo) {
  return verdict("evict_fullwrite_evict_ooo", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 2, 8);
    DownLog log(h);
    b.start();
    int rounds = 8;
    uint64_t wb1_at = 0, wb2_at = 0;
    bool restore = false;
    h.add_hook([&] {
      if (restore) {
        restore = false;
        h.dram.knobs.write_lat_min = 5;
        h.dram.knobs.write_lat_max = 20;
      }
    });
    for (int k = 0; k < rounds; k++) {
      if (k) {
        h.reset(2);
        h.wait_init();
      }
      h.dram.knobs.out_of_order = true;
      h.dram.knobs.write_lat_min = 5;
      h.dram.knobs.write_lat_max = 20;
      if (h.apb_write(reg::dom(1, reg::OCC_CAP), 1)) h.fail("OCC_CAP write refused");
      uint64_t x = 0x60000 + uint64_t(k) * 0x4F1;
      partial_write(b, *rq[1], x, 17, 1);
      h.drain();
      uint64_t y = conflict_line(b, x, 0x2000000 + uint64_t(k) * 0x10000);
      // the first writeback of x gets a long B
      wb1_at = 0;
      wb2_at = 0;
      log.on_write = [&](uint64_t l) {
        if (l != x) return;
        if (!wb1_at) {
          wb1_at = h.cycle();
          h.dram.knobs.write_lat_min = 1200;
          h.dram.knobs.write_lat_max = 1500;
          restore = true;
        } else if (!wb2_at) {
          wb2_at = h.cycle();
        }
      };
      int reads_x = log.reads[x];
      rq[1]->read_line(y, 18, 1);
      if (!h.run_until([&] { return wb1_at != 0; }, 5000)) h.fail(fmt("round %d: x not written back on eviction", k));
      Line second = b.random_line();
      bool wrote = false;
      rq[1]->write_line(x, 19, 1, second, [&](const Txn&) { wrote = true; });
      h.run_until([&] { return wrote; }, 20000);
      if (log.reads[x] != reads_x) h.fail(fmt("round %d: full-line write of x read memory", k));
      // x installs only after the first writeback's B; then y evicts it again
      int bank, set, way;
      if (!h.run_until([&] { return b.m.locate(x, bank, set, way); }, 5000))
        h.fail(fmt("round %d: full-line write of x not installed", k));
      if (log.reads[x] != reads_x) h.fail(fmt("round %d: full-line write of x read memory", k));
      rq[1]->read_line(y, 18, 1);
      h.drain(200000);
      if (!wb2_at) h.fail(fmt("round %d: x not written back a second time", k));
      if (h.dram.peek(x) != second) h.fail(fmt("round %d: memory holds a stale copy of x after both writebacks", k));
      blocking_read(h, *rq[0], x << 6, 3, 0);
      log.on_write = nullptr;
      h.drain();
    }
    note = fmt("%d rounds of evict, full-line write, evict with the first B held 1200 cycles", rounds);
    return b.finish();
  });
}

// a non-allocating partial write and a read of the line at once, and right after its B
CHT_TEST(nonalloc_write_then_read) {
  return verdict("nonalloc_write_then_read", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    int d = h.cfg.domains - 1;
    Requester& rn = h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 8);
    Requester& r0 = h.add_requester(0, 15, 0, 8);
    DownLog log(h);
    b.start();
    if (h.apb_write(reg::dom(d, reg::WAY_MASK), 0)) h.fail("WAY_MASK write refused");
    h.dram.knobs.write_lat_min = 600;
    h.dram.knobs.write_lat_max = 900;
    int rounds = 16, installed = 0;
    for (int k = 0; k < rounds; k++) {
      uint64_t x = 0x90000 + uint64_t(k) * 0x65;
      bool cached = k % 4 == 3;
      if (cached) {
        r0.read_line(x, 1, 0);
        h.drain();
      }
      bool read_done = false;
      rn.issue_write((x << 6) + 32 * uint64_t(k & 1), uint8_t(16 * d + 1), uint8_t(d), {b.random_beat()}, {0x5A5AA5A5u},
                     0, 5, BURST_INCR, false, [&, x](const Txn&) {
                       // right behind the B, from the same domain
                       rn.read_line(x, uint8_t(16 * d + 2), uint8_t(d), [&](const Txn&) { read_done = true; });
                     });
      // at once, racing with the write
      rn.read_line(x, uint8_t(16 * d + 3), uint8_t(d));
      h.run_until([&] { return read_done; }, 20000);
      int bank, set, way;
      if (!cached && b.m.locate(x, bank, set, way)) installed++;
      r0.read_line(x, 2, 0);
      h.drain();
      if (!cached && log.writes[x] < 1) h.fail(fmt("round %d: non-allocating write never reached memory", k));
    }
    if (installed) h.fail(fmt("%d lines installed by a domain with WAY_MASK 0", installed));
    note = fmt("%d rounds, %llu reads checked", rounds, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// same ID from two domains, the first a miss
CHT_TEST(same_id_miss_then_hit_domains) {
  return verdict("same_id_miss_then_hit_domains", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& r1 = h.add_requester(0, 255, 1, 16);
    b.start();
    std::vector<uint64_t> hot;
    for (int i = 0; i < 16; i++) hot.push_back(0xA0000 + uint64_t(i) * 0x71);
    for (auto l : hot) r1.read_line(l, 9, 1);
    h.drain();
    h.dram.knobs.read_lat_min = 300;
    h.dram.knobs.read_lat_max = 500;
    Order ord;
    int wrong = 0, pairs = 0;
    for (int k = 0; k < 16; k++) {
      // the same full ID in both domains, two values that share ID[3:0]
      uint8_t id = uint8_t(k % 2 ? 0x03 : 0x13);
      uint8_t id2 = id;
      uint64_t miss = 0xB0000 + uint64_t(k) * 0x83;
      uint64_t s1, s2;
      if (k % 4 < 2) {
        s1 = r0.read_line(miss, id, 0, ord.cb());
        h.tick();
        s2 = r1.read_line(hot[size_t(k)], id2, 1, ord.cb());
      } else {
        s1 = r0.issue_write(miss << 6, id, 0, {b.random_beat()}, {0xFFFF0000u}, 0, 5, BURST_INCR, false, ord.cb());
        h.tick();
        s2 = r1.issue_write(hot[size_t(k)] << 6, id2, 1, {b.random_beat()}, {0x0000FFFFu}, 0, 5, BURST_INCR, false,
                            ord.cb());
      }
      h.drain();
      pairs++;
      if (ord.accepted[s1] > ord.accepted[s2]) h.fail(fmt("round %d: the miss was not accepted first", k));
      if (!ord.in_accept_order({s1, s2})) {
        wrong++;
        h.fail(fmt("round %d: the hit of domain 1 responded ahead of the same-ID miss of domain 0", k));
      }
    }
    note = fmt("%d pairs in order", pairs - wrong);
    return b.finish();
  });
}

// an illegal burst and an out-of-range domain behind a same-ID miss, on AR and AW
CHT_TEST(error_behind_same_id_miss) {
  return verdict("error_behind_same_id_miss", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& r1 = h.add_requester(0, 255, 1, 16);
    b.start();
    uint64_t hot = 0xC0000;
    r0.read_line(hot, 1, 0);
    h.drain();
    h.dram.knobs.read_lat_min = 400;
    h.dram.knobs.read_lat_max = 600;
    Order ord;
    int rounds = 8, bad = 0;
    uint8_t bad_dom = uint8_t(h.cfg.domains);
    for (int k = 0; k < rounds; k++) {
      uint64_t miss = 0xC8000 + uint64_t(k) * 0x97;
      uint8_t id = uint8_t(0x06 + 0x10 * (k % 3));
      std::vector<uint64_t> s;
      if (k % 2 == 0) {
        s.push_back(r0.read_line(miss, id, 0, ord.cb()));
        s.push_back(r0.issue_read(miss << 6, id, 0, 1, 5, BURST_FIXED, false, ord.cb()));
        s.push_back(r1.issue_read(miss << 6, id, bad_dom, 1, 5, BURST_INCR, false, ord.cb()));
        s.push_back(r0.issue_read((hot << 6) + 32, id, 0, 2, 5, BURST_INCR, false, ord.cb()));
        s.push_back(r1.read_line(hot, id, 1, ord.cb()));
      } else {
        std::vector<Beat> two = {b.random_beat(), b.random_beat()};
        s.push_back(r0.issue_write(miss << 6, id, 0, {b.random_beat()}, {0xF0F0F0F0u}, 0, 5, BURST_INCR, false, ord.cb()));
        s.push_back(r0.issue_write(miss << 6, id, 0, two, strobes_full(), 1, 5, BURST_FIXED, false, ord.cb()));
        s.push_back(r1.issue_write(miss << 6, id, bad_dom, two, strobes_full(), 1, 5, BURST_INCR, false, ord.cb()));
        s.push_back(r0.issue_write((miss << 6) + 32, id, 0, two, strobes_full(), 1, 5, BURST_WRAP, false, ord.cb()));
        s.push_back(r1.issue_write(hot << 6, id, 1, {b.random_beat()}, {0x0000000Fu}, 0, 5, BURST_INCR, false, ord.cb()));
      }
      h.drain();
      if (!ord.in_accept_order(s)) {
        bad++;
        h.fail(fmt("round %d (%s): responses on one ID not in acceptance order", k, k % 2 ? "AW" : "AR"));
      }
    }
    note = fmt("%d rounds of a miss, two erroneous requests and a legal one on one ID, in order", rounds - bad);
    return b.finish();
  });
}

// one ID, a miss followed by hits and misses
CHT_TEST(one_id_miss_hits_misses) {
  return verdict("one_id_miss_hits_misses", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    Requester& r1 = h.add_requester(0, 255, 1, 32);
    b.start();
    std::vector<uint64_t> hot;
    for (int i = 0; i < 12; i++) hot.push_back(0xD0000 + uint64_t(i) * 0x29);
    for (auto l : hot) r0.read_line(l, 1, 0);
    h.drain();
    h.dram.knobs.read_lat_min = 20;
    h.dram.knobs.read_lat_max = 400;
    Order ord;
    int rounds = 12;
    uint64_t next_miss = 0xE0000;
    for (int k = 0; k < rounds; k++) {
      uint8_t id = 7;
      std::vector<uint64_t> rd, wr;
      rd.push_back(r0.read_line(next_miss++, id, 0, ord.cb()));
      for (int i = 0; i < 20; i++) {
        Requester& r = i % 5 == 4 ? r1 : r0;
        uint8_t dom = r.domain();
        bool miss = h.urand() < 0.35;
        uint64_t l = miss ? next_miss++ : hot[h.rand_range(0, hot.size() - 1)];
        if (h.urand() < 0.3)
          wr.push_back(r.issue_write(l << 6, id, dom, {b.random_beat()}, {uint32_t(h.rng())}, 0, 5, BURST_INCR, false,
                                     ord.cb()));
        else
          rd.push_back(r.read_line(l, id, dom, ord.cb()));
      }
      if (!h.drain(300000)) h.fail(fmt("round %d: one-ID chain did not complete", k));
      if (!ord.in_accept_order(rd)) h.fail(fmt("round %d: read responses on one ID not in acceptance order", k));
      if (!ord.in_accept_order(wr)) h.fail(fmt("round %d: write responses on one ID not in acceptance order", k));
    }
    note = fmt("%d rounds of 21 requests on one ID completed in order", rounds);
    return b.finish();
  });
}

// a hit held behind a same-ID miss while its line is evicted and missed again
CHT_TEST(held_hit_line_evicted_remiss) {
  return verdict("held_hit_line_evicted_remiss", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 15, 0, 16);
    Requester& r1 = h.add_requester(16, 31, 1, 16);
    DownLog log(h);
    b.start();
    int rounds = 8, hit_case = 0;
    for (int k = 0; k < rounds; k++) {
      if (k) {
        h.reset(2);
        h.wait_init();
      }
      h.dram.knobs.read_lat_min = 20;
      h.dram.knobs.read_lat_max = 40;
      if (h.apb_write(reg::dom(1, reg::OCC_CAP), 1)) h.fail("OCC_CAP write refused");
      uint64_t x = 0x110000 + uint64_t(k) * 0x3B5, z = 0x120000 + uint64_t(k) * 0x1D3;
      bool writes = k % 2 == 1;
      partial_write(b, r1, x, 17, 1);
      h.drain();
      uint64_t y = conflict_line(b, x, 0x3000000 + uint64_t(k) * 0x10000);
      Order ord;
      // P: Z misses on slow memory
      h.dram.knobs.read_lat_min = 3000;
      h.dram.knobs.read_lat_max = 3200;
      bool z_out = false;
      log.on_ar = [&](uint64_t l) {
        if (l == z) z_out = true;
      };
      uint64_t p = writes ? r0.issue_write(z << 6, 3, 0, {b.random_beat()}, {0x00FFFF00u}, 0, 5, BURST_INCR, false, ord.cb())
                          : r0.read_line(z, 3, 0, ord.cb());
      h.run_until([&] { return z_out; }, 2000);
      h.dram.knobs.read_lat_min = 20;
      h.dram.knobs.read_lat_max = 40;
      // A: X hits, behind P
      uint64_t a = writes ? r0.issue_write(x << 6, 3, 0, {b.random_beat()}, {0xFFFFFFFFu}, 0, 5, BURST_INCR, false, ord.cb())
                          : r0.read_line(x, 3, 0, ord.cb());
      h.tick(20);
      // other traffic evicts X; B follows on the same ID once X's writeback leaves
      uint64_t bser = 0;
      bool p_open = false;
      log.on_aw = [&](uint64_t l) {
        if (l != x || bser) return;
        p_open = ord.pos(p) < 0;
        bser = writes ? r0.issue_write(x << 6, 3, 0, {b.random_beat()}, {0x0FFFFFF0u}, 0, 5, BURST_INCR, false, ord.cb())
                      : r0.read_line(x, 3, 0, ord.cb());
      };
      r1.read_line(y, 18, 1);
      if (!h.drain(100000)) h.fail(fmt("round %d: requests on ID 3 did not complete", k));
      log.on_aw = nullptr;
      log.on_ar = nullptr;
      if (!bser) {
        h.fail(fmt("round %d: X was not evicted; stimulus missed the case", k));
        continue;
      }
      if (p_open) hit_case++;
      if (!(ord.pos(p) >= 0 && ord.pos(p) < ord.pos(a) && ord.pos(a) < ord.pos(bser)))
        h.fail(fmt("round %d: P, A, B completed at positions %d, %d, %d", k, ord.pos(p), ord.pos(a), ord.pos(bser)));
      blocking_read(h, r0, x << 6, 5, 0);
      h.drain();
    }
    if (hit_case == 0) h.fail("B never issued while P was outstanding");
    note = fmt("%d rounds (reads and writes), B issued behind an open P in %d", rounds, hit_case);
    return b.finish();
  });
}

// two lines with four targets each and crossed IDs, X's data first
CHT_TEST(crossed_targets_response_space) {
  return verdict("crossed_targets_response_space", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 15, 0, 32);
    DownLog log(h);
    b.start();
    r0.set_ready(0.3, 0.5);
    int rounds = 8;
    for (int k = 0; k < rounds; k++) {
      uint64_t x = 0x140000 + uint64_t(k) * 0x2A1, y = 0x150000 + uint64_t(k) * 0x1C7;
      bool seen_x = false, seen_y = false;
      log.on_ar = [&](uint64_t l) {
        if (l == x) seen_x = true;
        if (l == y) seen_y = true;
      };
      Order ord;
      h.dram.knobs.read_lat_min = 100;
      h.dram.knobs.read_lat_max = 110;
      std::vector<uint64_t> s;
      s.push_back(r0.read_line(x, 1, 0, ord.cb()));
      h.run_until([&] { return seen_x; }, 2000);
      h.dram.knobs.read_lat_min = 1500;
      h.dram.knobs.read_lat_max = 1600;
      s.push_back(r0.read_line(y, 2, 0, ord.cb()));
      h.run_until([&] { return seen_y; }, 2000);
      h.dram.knobs.read_lat_min = 20;
      h.dram.knobs.read_lat_max = 40;
      for (int i = 0; i < 3; i++) s.push_back(r0.read_line(x, 2, 0, ord.cb()));
      for (int i = 0; i < 3; i++) s.push_back(r0.read_line(y, 3, 0, ord.cb()));
      if (!h.drain(100000)) h.fail(fmt("round %d: first pattern did not complete", k));
      if (int(ord.done.size()) != 8) h.fail(fmt("round %d: %zu of 8 reads completed", k, ord.done.size()));

      // ID1 X, ID2 Y, ID1 Y, ID2 X
      uint64_t x2 = x + 0x8000, y2 = y + 0x8000;
      h.dram.knobs.read_lat_min = 20;
      h.dram.knobs.read_lat_max = 800;
      Order ord2;
      r0.read_line(x2, 1, 0, ord2.cb());
      r0.read_line(y2, 2, 0, ord2.cb());
      r0.read_line(y2, 1, 0, ord2.cb());
      r0.read_line(x2, 2, 0, ord2.cb());
      if (!h.drain(100000)) h.fail(fmt("round %d: crossed pattern did not complete", k));
      if (ord2.done.size() != 4) h.fail(fmt("round %d: %zu of 4 crossed reads completed", k, ord2.done.size()));
      log.on_ar = nullptr;
    }
    note = fmt("%d rounds of both patterns completed with R backpressure", rounds);
    return b.finish();
  });
}

// a domain that cannot allocate reads a dirty old-epoch line during the walk
CHT_TEST(walk_nonalloc_reads_dirty_old) {
  return verdict("walk_nonalloc_reads_dirty_old", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    int nd = std::min(4, h.cfg.domains);
    auto rq = requesters(h, nd, 16);
    DownLog log(h);
    log.print = ctx.verbose;
    b.start();
    if (h.apb_write(reg::dom(1, reg::WAY_MASK), 0)) h.fail("WAY_MASK write refused");
    if (h.apb_write(reg::dom(2, reg::OCC_CAP), 0)) h.fail("OCC_CAP write refused");
    std::vector<uint64_t> lines;
    for (int i = 0; i < 300; i++) lines.push_back(0x160000 + uint64_t(i) * 0x1F);
    for (auto l : lines) partial_write(b, *rq[0], l, 1, 0);
    h.drain();
    h.dram.knobs.write_lat_min = 1500;
    h.dram.knobs.write_lat_max = 2000;
    rekey_start(h);
    if (!wait_walking(h)) h.fail("STATUS.WALKING never seen");
    int second = 0;
    std::map<uint64_t, int> reads_before = log.reads;
    for (size_t i = 0; i < lines.size(); i++) {
      uint64_t l = lines[i];
      Requester& r = *rq[1 + i % 2];
      r.read_line(l, uint8_t(r.id_lo() + 1 + i % 4), r.domain(), [&, l](const Txn&) {
        rq[3 % nd]->read_line(l, uint8_t(rq[3 % nd]->id_lo() + 5), rq[3 % nd]->domain());
        second++;
      });
    }
    uint64_t t0 = h.cycle();
    while (h.apb_rd(reg::STATUS) & 2)
      if (h.cycle() - t0 > 3000000) {
        h.fail("re-key did not end");
        break;
      }
    h.drain();
    rekey_checks(b);
    int from_memory = 0;
    for (auto l : lines)
      if (log.reads[l] > reads_before[l]) from_memory++;
    for (auto l : lines) rq[1]->read_line(l, 30, 1);
    h.drain();
    note = fmt("%zu dirty old-epoch lines read by non-allocating domains, %d read again, %d refetched from memory",
               lines.size(), second, from_memory);
    return b.finish();
  });
}

// write-miss streams from every other domain must not hold off the walk
CHT_TEST(walk_progress_under_write_misses) {
  return verdict("walk_progress_under_write_misses", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    int D = h.cfg.domains, W = h.cfg.ways;
    int per = W / D;
    auto rq = requesters(h, D, 8);
    b.start();
    for (int d = 0; d < D; d++) {
      uint32_t mask = ((1u << per) - 1) << (d * per);
      if (h.apb_write(reg::dom(d, reg::WAY_MASK), mask)) h.fail("WAY_MASK write refused");
      if (d != D - 1 && h.apb_write(reg::dom(d, reg::OCC_CAP), 48)) h.fail("OCC_CAP write refused");
    }
    Requester& idle_rq = *rq[size_t(D - 1)];
    int dirty = 600;
    std::vector<uint64_t> own;
    for (int i = 0; i < dirty; i++) own.push_back(0x200000 + uint64_t(i) * 0x35);
    for (size_t i = 0; i < own.size(); i++) {
      if (i % 2)
        idle_rq.write_line(own[i], idle_rq.id_lo(), idle_rq.domain(), b.random_line());
      else
        partial_write(b, idle_rq, own[i], idle_rq.id_lo(), idle_rq.domain());
    }
    h.drain();
    h.dram.knobs.read_lat_min = 40;
    h.dram.knobs.read_lat_max = 60;
    h.dram.knobs.write_lat_min = 40;
    h.dram.knobs.write_lat_max = 60;
    std::vector<uint64_t> next(size_t(D), 0);
    for (int d = 0; d < D - 1; d++) next[size_t(d)] = 0x1000000 + uint64_t(d) * 0x100000;
    auto feed = [&] {
      for (int d = 0; d < D - 1; d++) {
        Requester& r = *rq[size_t(d)];
        if (r.queued() > 1) continue;
        uint64_t l = next[size_t(d)]++;
        if (h.urand() < 0.7)
          r.write_line(l, uint8_t(r.id_lo() + (l & 7)), r.domain(), b.random_line());
        else
          partial_write(b, r, l, uint8_t(r.id_lo() + (l & 7)), r.domain());
      }
    };
    for (int i = 0; i < 4000; i++) {
      feed();
      h.tick();
    }
    // Bound: one pass over the sets plus one repeat per dirty line. Each WALK waits at most 16
    // issue slots (two cycles each with FILL bubbles) and its own five cycles to a decision,
    // because the walker issues one op at a time. Each dirty line adds one writeback latency.
    uint64_t walks = uint64_t(h.cfg.r) * uint64_t(h.cfg.sets) + uint64_t(dirty);
    uint64_t bound = 2000 + walks * (2 * 16 + 5) + uint64_t(dirty) * (60 + 20);
    uint64_t t0 = h.cycle();
    rekey_start(h);
    bool done = false;
    uint64_t took = 0;
    while (h.cycle() - t0 < 2 * bound) {
      for (int i = 0; i < 8; i++) {
        feed();
        h.tick();
      }
      if (!(h.apb_rd(reg::STATUS) & 2)) {
        done = true;
        took = h.cycle() - t0;
        break;
      }
    }
    uint64_t in_use = 0;
    for (int d = 0; d < D; d++) in_use += h.apb_rd(reg::dom(d, reg::MSHR_IN_USE));
    if (!done) h.fail(fmt("re-key not done after %llu cycles of write-miss traffic (bound %llu)",
                          (unsigned long long)(2 * bound), (unsigned long long)bound));
    else if (took > bound)
      h.fail(fmt("re-key took %llu cycles under write-miss traffic, bound %llu", (unsigned long long)took,
                 (unsigned long long)bound));
    h.drain(2000000);
    if (!done) {
      uint64_t t1 = h.cycle();
      while ((h.apb_rd(reg::STATUS) & 2) && h.cycle() - t1 < 2000000) {
      }
    }
    rekey_checks(b);
    for (size_t i = 0; i < own.size(); i += 3) idle_rq.read_line(own[i], uint8_t(idle_rq.id_lo() + 1), idle_rq.domain());
    h.drain();
    note = fmt("re-key took %llu cycles under write-miss traffic (bound %llu, %llu MSHRs busy at the end)",
               (unsigned long long)took, (unsigned long long)bound, (unsigned long long)in_use);
    return b.finish();
  });
}

// quotas rewritten under full miss traffic
CHT_TEST(quota_rewrite_full_misses) {
  return verdict("quota_rewrite_full_misses", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    int D = h.cfg.domains, M = h.cfg.mshrs;
    // A domain without tokens blocks the AR channel for every domain once its four-entry queue
    // is full, so each requester keeps at most its quota plus one queue in flight.
    auto rq = requesters(h, D, M / D + 4);
    rq[0]->set_max_outstanding(M / D + 2);
    b.start();
    h.dram.knobs.read_lat_min = 1500;
    h.dram.knobs.read_lat_max = 2500;
    std::vector<uint64_t> next(size_t(D), 0);
    for (int d = 0; d < D; d++) next[size_t(d)] = 0x2000000 + uint64_t(d) * 0x100000;
    bool feeding = true, feed0 = true;
    auto feed = [&] {
      if (!feeding) return;
      for (int d = 0; d < D; d++) {
        if (d == 0 && !feed0) continue;
        Requester& r = *rq[size_t(d)];
        if (r.queued() > 2) continue;
        uint64_t l = next[size_t(d)]++;
        // Domain 0 alone uses ID bucket 15: its requests wait unadmitted under quota 0, and the
        // port holds a same-bucket request of another domain behind them. Domain 1 keeps to the four
        // IDs its order table partition holds, so that its misses can stack on them and use the
        // raised quota. With a new ID per request it would stay at ORDER_IDS entries.
        uint8_t id = uint8_t(d == 0 ? 15 : (d == 1 ? l % 4 : l % 15));
        r.read_line(l, uint8_t(r.id_lo() + id), r.domain());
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
    std::vector<uint32_t> quota(size_t(D), 0);
    for (int d = 0; d < D; d++) quota[size_t(d)] = h.apb_rd(reg::dom(d, reg::MSHR_QUOTA));
    uint32_t q0 = quota[0];
    if (q0 != uint32_t(M / D)) h.fail(fmt("MSHR_QUOTA[0] resets to %u, expected %d", q0, M / D));

    // every MSHR busy
    bool full = false;
    for (int i = 0; i < 200 && !full; i++) {
      run(20);
      full = total() == uint32_t(M);
    }
    if (!full) h.fail("MSHR_IN_USE never summed to MSHRS under miss traffic");
    for (int d = 0; d < D; d++)
      if (in_use(d) > quota[size_t(d)]) h.fail(fmt("MSHR_IN_USE[%d] above its quota", d));

    // over the sum: refused and unchanged
    if (!h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q0 + 1)) h.fail("MSHR_QUOTA write over the sum accepted");
    if (h.apb_rd(reg::dom(0, reg::MSHR_QUOTA)) != q0) h.fail("refused MSHR_QUOTA write changed the register");

    // below the in-use count: domain 0 drains and admits nothing more
    feed0 = false;
    rq[0]->set_max_outstanding(4);
    uint32_t before = in_use(0);
    if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA write of 0 refused");
    uint32_t last = before;
    bool rose = false, zero = false;
    for (int i = 0; i < 400 && !zero; i++) {
      run(25);
      uint32_t u = in_use(0);
      if (u > last) rose = true;
      last = u;
      zero = u == 0;
    }
    if (rose) h.fail("MSHR_IN_USE[0] rose after its quota was set to 0");
    if (!zero) h.fail("MSHR_IN_USE[0] did not drain to 0 after its quota was set to 0");
    uint64_t done0 = rq[0]->completed();
    // freed entries go to domain 1
    rq[1]->set_max_outstanding(int(quota[1] + q0) + 4);
    if (h.apb_write(reg::dom(1, reg::MSHR_QUOTA), quota[1] + q0)) h.fail("MSHR_QUOTA raise within the sum refused");
    if (D > 2 && !h.apb_write(reg::dom(2, reg::MSHR_QUOTA), quota[2] + 1)) h.fail("MSHR_QUOTA write over the sum accepted");
    uint32_t peak1 = 0;
    // the other domains keep completing while domain 0 waits without tokens
    std::vector<uint64_t> window;
    auto others_done = [&] {
      uint64_t n = 0;
      for (int d = 1; d < D; d++) n += rq[size_t(d)]->completed();
      return n;
    };
    uint64_t stalled_from = 0;
    for (int i = 0; i < 300; i++) {
      run(30);
      window.push_back(others_done());
      if (window.size() > 100 && window.back() == window[window.size() - 101] && !stalled_from)
        stalled_from = h.cycle();
      peak1 = std::max(peak1, in_use(1));
      if (ctx.verbose && i % 10 == 0) {
        std::string line = fmt("[%llu] quota/in_use:", (unsigned long long)h.cycle());
        for (int d = 0; d < D; d++)
          line += fmt(" %u/%u", h.apb_rd(reg::dom(d, reg::MSHR_QUOTA)), in_use(d));
        line += fmt(" req1 out %d queued %zu, others done %llu, req0 out %d", rq[1]->outstanding(), rq[1]->queued(),
                    (unsigned long long)others_done(), rq[0]->outstanding());
        fprintf(stderr, "%s\n", line.c_str());
      }
      if (in_use(0) != 0) h.fail("domain 0 admitted a request with quota 0");
      if (total() > uint32_t(M)) h.fail("MSHR_IN_USE sums above MSHRS");
    }
    if (stalled_from)
      h.fail(fmt("domains 1 to %d completed nothing for 100 samples (about 3000 cycles, over the memory latency) "
                 "by cycle %llu while domain 0 had quota 0",
                 D - 1, (unsigned long long)stalled_from));
    if (rq[0]->completed() != done0) h.fail("domain 0 completed requests with quota 0 and nothing in use");
    if (peak1 <= quota[1]) h.fail(fmt("domain 1 never used more than its old quota %u after the raise", quota[1]));
    if (peak1 > quota[1] + q0) h.fail(fmt("domain 1 used %u entries, quota %u", peak1, quota[1] + q0));

    // lower domain 1 below its use, then give domain 0 its quota back
    rq[1]->set_max_outstanding(5);
    if (h.apb_write(reg::dom(1, reg::MSHR_QUOTA), 1)) h.fail("MSHR_QUOTA lowering refused");
    if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q0 + quota[1] - 1)) h.fail("MSHR_QUOTA raise within the sum refused");
    rq[0]->set_max_outstanding(M / D + 4);
    feed0 = true;
    run(4000);
    if (in_use(1) > 1) h.fail("MSHR_IN_USE[1] above its lowered quota after draining");
    if (rq[0]->completed() == done0) h.fail("domain 0 did not resume after its quota returned");
    if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q0)) h.fail("MSHR_QUOTA restore refused");
    if (h.apb_write(reg::dom(1, reg::MSHR_QUOTA), quota[1])) h.fail("MSHR_QUOTA restore refused");
    feeding = false;
    h.drain(2000000);
    note = fmt("all %d MSHRs busy, domain 0 drained from %u to 0 under quota 0, domain 1 peaked at %u", M, before, peak1);
    return b.finish();
  });
}
