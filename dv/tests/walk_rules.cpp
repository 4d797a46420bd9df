#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

uint32_t all_ways(const Harness& h) { return h.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h.cfg.ways) - 1u; }

// the way of a cached line with its owner and epoch, from the tag rows
bool find_way(Bench& b, uint64_t line, WayInfo& info, int& way) {
  int bank, set;
  if (!b.m.locate(line, bank, set, way)) return false;
  info = b.h.backdoor.ways(bank, set)[size_t(way)];
  return true;
}

}  // namespace

// Lines of domain 0 (the lower half of the ways) cached under the old salts, then read or partly
// written by domain 1 (the upper half) right after STATUS.WALKING rises, so most are found under
// the old salts and moved. A moved line keeps its owner and is placed within the owner's way mask,
// so after the walk every line of domain 0 sits in its lower ways, and a line of domain 1 is one
// the walk invalidated before domain 1's miss reached it.
CHT_TEST(walk_moved_line_owner) {
  return verdict("walk_moved_line_owner", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    if (h.cfg.domains < 2) return b.finish();
    Requester& r0 = h.add_requester(0, 31, 0, 16);
    Requester& r1 = h.add_requester(32, 63, 1, 32);
    b.start();
    int half = h.cfg.ways / 2;
    uint32_t low = (1u << half) - 1u, high = all_ways(h) & ~low;
    if (h.apb_write(reg::dom(0, reg::WAY_MASK), low)) h.fail("WAY_MASK[0] write refused");
    if (h.apb_write(reg::dom(1, reg::WAY_MASK), high)) h.fail("WAY_MASK[1] write refused");
    int rounds = std::max(2, int(4 * ctx.scale));
    int n = 96, moved = 0, refetched = 0, wrong = 0;
    for (int round = 0; round < rounds; round++) {
      std::vector<uint64_t> lines;
      for (int i = 0; i < n; i++) lines.push_back(0xA40000 + uint64_t(round) * 0x10000 + uint64_t(i) * 0x3B);
      for (size_t i = 0; i < lines.size(); i++) {
        if (i % 3 == 0)
          r0.write_line(lines[i], uint8_t(i % 16), 0, b.random_line());
        else
          r0.read_line(lines[i], uint8_t(i % 16), 0);
      }
      h.drain();
      std::vector<uint64_t> cached;
      for (auto l : lines) {
        WayInfo w;
        int way;
        if (!find_way(b, l, w, way)) continue;
        if (w.owner != 0 || !((low >> way) & 1)) h.fail(fmt("line %011llx of domain 0 in way %d, owner %d", (unsigned long long)l, way, w.owner));
        cached.push_back(l);
      }
      Rekey rk(b);
      rk.scan_every = 0;
      rk.start();
      if (!rk.wait_walking()) h.fail(fmt("round %d: STATUS.WALKING never seen", round));
      for (size_t i = 0; i < cached.size(); i++) {
        if (i % 4 == 1)
          partial_line_write(b, r1, cached[i], uint8_t(32 + i % 32), 1, nullptr);
        else
          r1.read_line(cached[i], uint8_t(32 + i % 32), 1);
      }
      rk.wait_done(2'000'000);
      h.drain();
      rk.check_after();
      for (auto l : cached) {
        WayInfo w;
        int way;
        if (!find_way(b, l, w, way)) continue;
        if (w.owner == 1) {
          refetched++;
          continue;
        }
        moved++;
        if (w.owner != 0 || !((low >> way) & 1)) {
          wrong++;
          h.fail(fmt("round %d: line %011llx moved by domain 1's miss sits in way %d with owner %d; domain 0 owned it "
                     "and its way mask is %x",
                     round, (unsigned long long)l, way, w.owner, low));
        }
      }
      // both domains read every line back; the owner's count follows the scan
      for (auto l : cached) r0.read_line(l, uint8_t(16), 0);
      h.drain();
      b.m.scan_arrays(true);
      uint32_t occ = h.apb_rd(reg::dom(0, reg::OCCUPANCY));
      if (occ != uint32_t(b.m.occupancy_scan(0)))
        h.fail(fmt("round %d: OCCUPANCY[0] reads %u, the arrays hold %d lines of domain 0", round, occ, b.m.occupancy_scan(0)));
    }
    if (moved == 0) h.fail("no line was moved by a miss during a walk");
    note = fmt("%d walks, %d lines moved by domain 1's misses (%d outside the owner's ways or owner), %d fetched again "
               "after the walk reached them",
               rounds, moved, wrong, refetched);
    return b.finish();
  });
}

// A walk visits R * SETS sets, at least five cycles each. STATUS is polled back to back around an
// idle walk, and the span between the last poll before WALKING and the first poll after it bounds
// the walk from above; that bound must not fall below 5 R SETS cycles.
CHT_TEST(rekey_walk_length) {
  return verdict("rekey_walk_length", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r = h.add_requester(0, 15, 0, 8);
    b.start();
    const uint64_t bound = 5ull * uint64_t(h.cfg.r) * uint64_t(h.cfg.sets);
    std::string spans;
    for (int round = 0; round < 2; round++) {
      // a few dirty lines in the second round, so some passes write back
      if (round == 1)
        for (int i = 0; i < 64; i++) r.write_line(0xB40000 + uint64_t(i) * 0x61, uint8_t(i % 16), 0, b.random_line());
      h.drain();
      Rekey rk(b);
      rk.scan_every = 0;
      rk.start();
      uint64_t before = h.cycle(), first = 0, last = 0, after = 0;
      for (;;) {
        uint64_t at = h.cycle();
        uint32_t st = h.apb_rd(reg::STATUS);
        if (st & 4) {
          if (!first) first = at;
          last = at;
        } else if (first) {
          after = h.cycle();
          break;
        } else {
          before = at;
        }
        if (!(st & 2) && !(st & 4)) break;
        if (h.cycle() - rk.started > 4'000'000) {
          h.fail("walk not finished");
          break;
        }
      }
      if (!first) {
        h.fail(fmt("round %d: STATUS.WALKING never read 1", round));
        continue;
      }
      if (!after) after = h.cycle();
      uint64_t upper = after - before;
      if (upper < bound)
        h.fail(fmt("round %d: the walk took at most %llu cycles (WALKING read 1 from cycle %llu to %llu), below 5 R SETS = "
                   "%llu",
                   round, (unsigned long long)upper, (unsigned long long)first, (unsigned long long)last,
                   (unsigned long long)bound));
      spans += fmt(" %llu..%llu", (unsigned long long)(last - first), (unsigned long long)upper);
      rk.wait_done(1'000'000);
      rk.check_after();
    }
    note = fmt("walk bounds (cycles, WALKING seen..at most):%s, 5 R SETS = %llu", spans.c_str(), (unsigned long long)bound);
    return b.finish();
  });
}
