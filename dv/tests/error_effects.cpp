#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

struct BadShape {
  const char* name;
  uint64_t offset;
  uint8_t len, size, burst;
};

// the erroneous shapes of the accepted-transaction rules, each with a valid domain
const std::vector<BadShape>& bad_shapes() {
  static const std::vector<BadShape> v = {
      {"FIXED", 0, 0, 5, BURST_FIXED},          {"FIXED two beats", 0, 1, 5, BURST_FIXED},
      {"WRAP one beat", 0, 0, 5, BURST_WRAP},   {"INCR three beats", 0, 2, 5, BURST_INCR},
      {"WRAP four beats", 0, 3, 5, BURST_WRAP}, {"two beats of 16 bytes", 0, 1, 4, BURST_INCR},
      {"WRAP two beats of 8 bytes", 0, 1, 3, BURST_WRAP}, {"INCR two beats from the upper half", 32, 1, 5, BURST_INCR},
      {"reserved burst", 0, 1, 5, BURST_RSVD},  {"INCR 16 beats", 0, 15, 5, BURST_INCR},
  };
  return v;
}

struct Counters {
  std::vector<uint32_t> hits, misses, occupancy, in_use;
  static Counters read(Harness& h) {
    Counters c;
    for (int d = 0; d < h.cfg.domains; d++) {
      c.hits.push_back(h.apb_rd(reg::dom(d, reg::HIT_COUNT)));
      c.misses.push_back(h.apb_rd(reg::dom(d, reg::MISS_COUNT)));
      c.occupancy.push_back(h.apb_rd(reg::dom(d, reg::OCCUPANCY)));
      c.in_use.push_back(h.apb_rd(reg::dom(d, reg::MSHR_IN_USE)));
    }
    return c;
  }
};

}  // namespace

// Erroneous requests of valid domains, to a dirty cached line, to a line never cached and to a line
// whose miss is outstanding. None may change the cache, memory or any domain's HIT_COUNT,
// MISS_COUNT, OCCUPANCY or MSHR_IN_USE, and each is answered SLVERR with AxLEN + 1 zero beats. The
// reference model checks the responses and the later reads of every line.
CHT_TEST(error_no_side_effects) {
  return verdict("error_no_side_effects", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int D = std::min(4, h.cfg.domains);
    std::vector<Requester*> rq;
    for (int d = 0; d < D; d++) rq.push_back(&h.add_requester(uint8_t(32 * d), uint8_t(32 * d + 31), uint8_t(d), 16));
    DownLog down(h);
    b.start();
    int rounds = std::max(4, int(12 * ctx.scale));
    int sent = 0, in_use_samples = 0;
    for (int k = 0; k < rounds; k++) {
      int d = k % D;
      Requester& r = *rq[size_t(d)];
      uint64_t dirty = 0x910000 + uint64_t(k) * 0x101, never = 0x930000 + uint64_t(k) * 0x107,
               pending = 0x950000 + uint64_t(k) * 0x10B;
      blocking_write(h, r, dirty << 6, uint8_t(32 * d), uint8_t(d), Bench::beats_of(b.random_line()), strobes_full());
      h.drain();
      Counters before = Counters::read(h);
      auto reads_before = down.reads, writes_before = down.writes;
      int bank, set, way;
      if (!b.m.locate(dirty, bank, set, way)) h.fail(fmt("round %d: written line %011llx not installed", k, (unsigned long long)dirty));

      // erroneous requests alone
      Completions c;
      std::vector<uint64_t> errs;
      for (size_t i = 0; i < bad_shapes().size(); i++) {
        const BadShape& s = bad_shapes()[(i + size_t(k)) % bad_shapes().size()];
        uint8_t id = uint8_t(32 * d + 1 + i % 8);
        for (uint64_t l : {dirty, never}) {
          std::vector<Beat> data(size_t(s.len) + 1);
          for (auto& x : data) x = b.random_beat();
          errs.push_back(r.issue_write((l << 6) + s.offset, id, uint8_t(d), data,
                                       std::vector<uint32_t>(size_t(s.len) + 1, 0xFFFFFFFFu), s.len, s.size, s.burst,
                                       false, c.cb()));
          errs.push_back(r.issue_read((l << 6) + s.offset, uint8_t(id + 8), uint8_t(d), s.len, s.size, s.burst, false,
                                      c.cb()));
        }
      }
      while (!r.idle()) {
        for (int e = 0; e < h.cfg.domains; e++)
          if (h.apb_rd(reg::dom(e, reg::MSHR_IN_USE)) != 0)
            h.fail(fmt("round %d: MSHR_IN_USE[%d] non-zero with only erroneous requests in flight", k, e));
        in_use_samples++;
      }
      h.drain();
      sent += int(errs.size());
      Counters alone = Counters::read(h);
      for (int e = 0; e < h.cfg.domains; e++)
        if (alone.hits[size_t(e)] != before.hits[size_t(e)] || alone.misses[size_t(e)] != before.misses[size_t(e)] ||
            alone.occupancy[size_t(e)] != before.occupancy[size_t(e)])
          h.fail(fmt("round %d: domain %d HIT_COUNT %u->%u MISS_COUNT %u->%u OCCUPANCY %u->%u after erroneous requests "
                     "of domain %d",
                     k, e, before.hits[size_t(e)], alone.hits[size_t(e)], before.misses[size_t(e)],
                     alone.misses[size_t(e)], before.occupancy[size_t(e)], alone.occupancy[size_t(e)], d));
      if (down.reads != reads_before || down.writes != writes_before)
        h.fail(fmt("round %d: erroneous requests reached memory", k));
      if (b.m.locate(never, bank, set, way))
        h.fail(fmt("round %d: erroneous requests installed line %011llx", k, (unsigned long long)never));
      if (!b.m.locate(dirty, bank, set, way))
        h.fail(fmt("round %d: erroneous requests removed line %011llx", k, (unsigned long long)dirty));
      for (auto s : errs)
        if (!c.finished(s)) h.fail(fmt("round %d: an erroneous request never completed", k));

      // erroneous requests on the ID of an outstanding miss, then reads of the three lines
      h.dram.set_read_latency(pending, 300);
      uint8_t held = uint8_t(32 * d + 20);
      r.read_line(pending, held, uint8_t(d));
      h.tick(10);
      for (int i = 0; i < 4; i++) {
        const BadShape& s = bad_shapes()[size_t(i + k) % bad_shapes().size()];
        std::vector<Beat> data(size_t(s.len) + 1);
        for (auto& x : data) x = b.random_beat();
        r.issue_write((pending << 6) + s.offset, held, uint8_t(d), data,
                      std::vector<uint32_t>(size_t(s.len) + 1, 0xFFFFFFFFu), s.len, s.size, s.burst);
        r.issue_read((pending << 6) + s.offset, held, uint8_t(d), s.len, s.size, s.burst);
        sent += 2;
      }
      h.drain();
      Counters after = Counters::read(h);
      if (after.misses[size_t(d)] - alone.misses[size_t(d)] + after.hits[size_t(d)] - alone.hits[size_t(d)] != 1)
        h.fail(fmt("round %d: domain %d counted %u lookups for one miss and eight erroneous requests of its ID", k, d,
                   after.misses[size_t(d)] - alone.misses[size_t(d)] + after.hits[size_t(d)] - alone.hits[size_t(d)]));
      for (uint64_t l : {dirty, never, pending}) r.read_line(l, uint8_t(32 * d + 30), uint8_t(d));
      h.drain();
    }
    note = fmt("%d rounds, %d erroneous requests of valid domains, %d MSHR_IN_USE sweeps", rounds, sent, in_use_samples);
    return b.finish();
  });
}

// A write of a domain with no ways goes to memory, and its writeback fails after a full-line write of
// another domain has installed the line anew. The failure loses only the data that writeback carried,
// so a read returns the full-line write.
CHT_TEST(wb_error_behind_full_write) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r0 = h.add_requester(0x00, 0x0F, 0, 8);
  Requester& r1 = h.add_requester(0x10, 0x1F, 1, 8);
  struct Down : Observer {
    Harness& h;
    std::map<uint64_t, uint64_t> written, answered;
    explicit Down(Harness& hh) : h(hh) { h.add_observer(this); }
    void on_dn_write(uint8_t, uint64_t line, const Line&, bool) override { written[line] = h.cycle(); }
    void on_dn_b(uint8_t, uint64_t line, uint8_t) override { answered[line] = h.cycle(); }
  } down(h);
  b.start();
  if (h.apb_write(reg::dom(1, reg::WAY_MASK), 0)) h.fail("WAY_MASK write refused");

  const uint64_t x = 0x4D0123;
  h.dram.inject_write_error(x, RESP_SLVERR);
  h.dram.set_write_latency(x, 400);
  blocking_write(h, r1, x << 6, 0x11, 1, Bench::beats_of(b.random_line()), strobes_full());
  if (!h.run_until([&] { return down.written.count(x) != 0; }, 2000))
    h.fail("the write of domain 1 never reached memory");

  const Line newer = b.random_line();
  Txn full = blocking_write(h, r0, x << 6, 0x02, 0, Bench::beats_of(newer), strobes_full());
  if (down.answered.count(x)) h.fail("the failing writeback was answered before the full-line write completed");
  if (!h.run_until([&] { return down.answered.count(x) != 0; }, 2000)) h.fail("the failing writeback was never answered");
  if (!b.m.wb_error_seen()) h.fail("the writeback did not fail");

  Txn rd = blocking_read(h, r0, x << 6, 0x03, 0);
  if (rd.rdata != Bench::beats_of(newer))
    h.fail(fmt("read after the failed writeback does not return the full-line write answered at cycle %llu",
               (unsigned long long)full.done_cycle));
  return b.finish();
}
