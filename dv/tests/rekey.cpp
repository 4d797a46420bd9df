#include <limits>
#include <map>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

// fill lines from domain 0: even ones dirty by a partial write, odd ones clean
void install(Bench& b, Requester& r, const std::vector<uint64_t>& lines, uint8_t id, uint8_t dom) {
  for (size_t i = 0; i < lines.size(); i++) {
    if (i % 2 == 0)
      partial_write(b, r, lines[i], id, dom);
    else
      r.read_line(lines[i], id, dom);
  }
  b.h.drain();
}

std::vector<uint64_t> fresh_lines(Harness& h, uint64_t base, int n) {
  std::vector<uint64_t> v;
  for (int i = 0; i < n; i++) v.push_back(base + uint64_t(i) * 0x101 + h.rand_range(0, 0x7F));
  return v;
}

void read_back(Bench& b, Requester& r, const std::vector<uint64_t>& lines, uint8_t id, uint8_t dom) {
  for (auto l : lines) r.read_line(l, id, dom);
  b.h.drain();
}

}  // namespace

// misses and a partial write in flight on slow memory when the epoch flips
CHT_TEST(rekey_miss_inflight) {
  return verdict("rekey_miss_inflight", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(4, h.cfg.domains), 16);
    DownLog log(h);
    b.start();
    auto old_lines = fresh_lines(h, 0x100000, 64);
    install(b, *rq[0], old_lines, 1, 0);
    b.m.scan_arrays(true);

    h.dram.knobs.read_lat_min = 600;
    h.dram.knobs.read_lat_max = 900;
    auto flight = fresh_lines(h, 0x300000, 32);
    for (size_t i = 0; i < flight.size(); i++) {
      Requester& r = *rq[i % rq.size()];
      uint8_t dom = r.domain();
      if (i % 3 == 0)
        partial_write(b, r, flight[i], uint8_t(r.id_lo() + 2), dom);
      else
        r.read_line(flight[i], uint8_t(r.id_lo() + 3), dom);
      // hits to old-epoch lines between them
      rq[(i + 1) % rq.size()]->read_line(old_lines[i], uint8_t(rq[(i + 1) % rq.size()]->id_lo() + 4),
                                          rq[(i + 1) % rq.size()]->domain());
    }
    // default quotas give each domain MSHRS / DOMAINS entries
    int want = std::min(8, int(rq.size()) * h.cfg.mshrs / h.cfg.domains);
    if (!h.run_until([&] { return h.dram.reads_outstanding() >= want; }, 5000))
      h.fail("misses did not reach memory before the re-key");
    Rekey rk(b);
    rk.start();
    bool walking = rk.wait_walking();
    int outstanding_at_flip = h.dram.reads_outstanding();
    if (!walking) h.fail("STATUS.WALKING never seen");
    if (outstanding_at_flip == 0) h.fail("no memory read outstanding when the walk began; stimulus missed the case");

    // more misses and old-line accesses during the walk
    auto during = fresh_lines(h, 0x500000, 32);
    for (size_t i = 0; i < during.size(); i++) {
      Requester& r = *rq[(i + 2) % rq.size()];
      if (i % 2)
        partial_write(b, r, during[i], uint8_t(r.id_lo() + 5), r.domain());
      else
        r.read_line(during[i], uint8_t(r.id_lo() + 6), r.domain());
      rq[0]->read_line(old_lines[(i * 7) % old_lines.size()], 7, 0);
    }
    rk.wait_done(400000);
    h.drain();
    rk.check_after();

    std::vector<uint64_t> all = old_lines;
    all.insert(all.end(), flight.begin(), flight.end());
    all.insert(all.end(), during.begin(), during.end());
    read_back(b, *rq.back(), all, uint8_t(rq.back()->id_lo() + 8), rq.back()->domain());

    // a second walk writes back every line dirtied after the flip, restored with the new salts
    h.dram.knobs.read_lat_min = 20;
    h.dram.knobs.read_lat_max = 60;
    Rekey rk2(b);
    rk2.start();
    rk2.wait_done(400000);
    h.drain();
    rk2.check_after();
    read_back(b, *rq[0], all, 9, 0);
    note = fmt("%d memory reads outstanding at the flip, %llu writebacks checked", outstanding_at_flip,
               (unsigned long long)b.m.writebacks_checked());
    return b.finish();
  });
}

// writes queued to old dirty lines while the walker writes them back and invalidates them
CHT_TEST(rekey_walk_queued_write) {
  return verdict("rekey_walk_queued_write", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(4, h.cfg.domains), 8);
    DownLog log(h);
    b.start();
    auto lines = fresh_lines(h, 0x200000, 256);
    for (auto l : lines) partial_write(b, *rq[0], l, 1, 0);
    h.drain();
    h.dram.knobs.write_lat_min = 100;
    h.dram.knobs.write_lat_max = 300;
    h.opt.w_valid = 0.5;

    Rekey rk(b);
    rk.start();
    if (!rk.wait_walking()) h.fail("STATUS.WALKING never seen");
    // each line is written from one requester and ID, read from any
    int writes = 0, collided = 0;
    uint64_t t0 = h.cycle();
    auto feed = [&] {
      for (auto* r : rq) {
        if (r->queued() > 2) continue;
        size_t i = size_t(h.rand_range(0, lines.size() - 1));
        Requester& owner = *rq[i % rq.size()];
        if (h.urand() < 0.6) {
          uint64_t l = lines[i];
          if (h.dram.line_busy(l) || log.writes.count(l)) collided++;
          partial_write(b, owner, l, uint8_t(owner.id_lo() + 1 + i % 3), owner.domain());
          writes++;
        } else {
          r->read_line(lines[i], uint8_t(r->id_lo() + 9), r->domain());
        }
      }
    };
    uint64_t took = rk.wait_done(2000000, [&] {
      feed();
      h.tick();
    });
    (void)t0;
    h.opt.w_valid = 1.0;
    h.drain();
    rk.check_after();
    read_back(b, *rq[1], lines, uint8_t(rq[1]->id_lo() + 10), rq[1]->domain());
    if (collided == 0) h.fail("no write issued to a line the walker was writing back; stimulus missed the case");
    note = fmt("walk %llu cycles, %d writes during it, %d to lines being written back", (unsigned long long)took, writes,
               collided);
    return b.finish();
  });
}

// reads and writes to dirty lines whose walker writeback waits for a slow B
CHT_TEST(rekey_wb_hit) {
  return verdict("rekey_wb_hit", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(3, h.cfg.domains), 16);
    DownLog log(h);
    b.start();
    auto lines = fresh_lines(h, 0x700000, 96);
    for (size_t i = 0; i < lines.size(); i++) {
      if (i % 4 == 3)
        rq[0]->write_line(lines[i], 1, 0, b.random_line());
      else
        partial_write(b, *rq[0], lines[i], 1, 0);
    }
    h.drain();
    h.dram.knobs.write_lat_min = 1500;
    h.dram.knobs.write_lat_max = 2500;
    int in_wb = 0, k = 0;
    log.on_aw = [&](uint64_t l) {
      // the line's writeback has just left; hit it while its B is outstanding
      Requester& r = *rq[size_t(k++) % rq.size()];
      r.read_line(l, uint8_t(r.id_lo() + 2), r.domain());
      r.issue_read((l << 6) + 32, uint8_t(r.id_lo() + 3), r.domain(), 0, 4);
      if (k % 3 == 0) partial_write(b, *rq[0], l, 1, 0);
      in_wb++;
    };
    Rekey rk(b);
    rk.start();
    uint64_t took = rk.wait_done(3000000);
    log.on_aw = nullptr;
    h.drain();
    rk.check_after();
    read_back(b, *rq.back(), lines, uint8_t(rq.back()->id_lo() + 4), rq.back()->domain());
    if (in_wb == 0) h.fail("no writeback seen during the walk");
    note = fmt("walk %llu cycles, %d lines accessed while in the writeback buffer", (unsigned long long)took, in_wb);
    return b.finish();
  });
}

// two domains miss on one old-epoch line in the same cycle during the walk, one a partial write
CHT_TEST(rekey_two_domain_miss) {
  return verdict("rekey_two_domain_miss", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(4, h.cfg.domains), 16);
    DownLog log(h);
    b.start();
    auto lines = fresh_lines(h, 0x900000, 128);
    install(b, *rq[0], lines, 1, 0);
    Rekey rk(b);
    rk.start();
    if (!rk.wait_walking()) h.fail("STATUS.WALKING never seen");
    std::map<uint64_t, int> reads_before = log.reads;
    Requester& w = *rq[1 % rq.size()];
    Requester& r = *rq[2 % rq.size()];
    Requester& c = *rq[3 % rq.size()];
    int pairs = 0;
    for (size_t i = 0; i < lines.size(); i++) {
      uint64_t l = lines[i];
      // after the write's B, a third domain must see its bytes
      partial_write(b, w, l, uint8_t(w.id_lo() + 1 + i % 4), w.domain(), [&c, l](const Txn&) {
        c.read_line(l, uint8_t(c.id_lo() + 7), c.domain());
      });
      r.read_line(l, uint8_t(r.id_lo() + 1 + i % 4), r.domain());
      pairs++;
      h.tick(2);
    }
    uint64_t took = rk.wait_done(2000000);
    h.drain();
    rk.check_after();
    int twice = 0;
    for (auto l : lines)
      if (log.reads[l] - reads_before[l] > 1) twice++;
    read_back(b, *rq[0], lines, 2, 0);
    note = fmt("%d same-cycle pairs during a %llu-cycle walk, %d lines read from memory twice", pairs,
               (unsigned long long)took, twice);
    return b.finish();
  });
}

// a second CMD.REKEY is refused while REKEY_BUSY, in the draw and in the walk
CHT_TEST(rekey_back_to_back) {
  return verdict("rekey_back_to_back", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 2, 8);
    h.reset(4);
    if (!h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY accepted before INIT_DONE");
    h.wait_init();
    auto lines = fresh_lines(h, 0xB00000, 200);
    install(b, *rq[0], lines, 1, 0);
    int refused = 0, tried = 0, in_draw = 0, in_walk = 0, raced = 0;
    for (int round = 0; round < 3; round++) {
      h.trng.valid_prob = round == 1 ? 0.02 : 1.0;
      Rekey rk(b);
      rk.start();
      // straight behind the accepted command
      tried++;
      if (h.apb_write(reg::CMD, 1)) refused++;
      else h.fail(fmt("round %d: CMD.REKEY accepted right after an accepted CMD.REKEY", round));
      rk.wait_done(2000000, [&] {
        for (int i = 0; i < 2; i++) rq[size_t(i)]->read_line(lines[h.rand_range(0, lines.size() - 1)], uint8_t(16 * i + 3), rq[size_t(i)]->domain());
        h.tick(int(h.rand_range(5, 60)));
        uint32_t st = h.apb_rd(reg::STATUS);
        if (!(st & 2)) return;
        tried++;
        size_t words = b.m.salts().words_used();
        bool err = h.apb_write(reg::CMD, 1);
        if (err) {
          refused++;
          if (st & 4) in_walk++;
          else in_draw++;
        } else if (h.apb_rd(reg::IRQ_STATUS) & 1) {
          // the walk ended between the STATUS read and the write: a new re-key began legally
          raced++;
          h.apb_write(reg::IRQ_STATUS, 1);
          rk.word_start = words;
          rk.started = h.cycle();
        } else {
          h.fail(fmt("round %d: CMD.REKEY accepted while STATUS %x showed REKEY_BUSY", round, st));
        }
      });
      h.drain();
      rk.check_after();
    }
    note = fmt("%d of %d commands refused while busy (%d in the draw, %d in the walk, %d raced the end)", refused, tried,
               in_draw, in_walk, raced);
    if (in_draw == 0 || in_walk == 0) h.fail("refusal not tried in both the draw and the walk");
    return b.finish();
  });
}

// reset in the middle of a walk, then normal traffic and another re-key
CHT_TEST(rekey_reset_mid_walk) {
  return verdict("rekey_reset_mid_walk", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    requesters(h, std::min(4, h.cfg.domains), 8);
    b.start();
    TrafficKnobs k;
    k.total = scaled(ctx, 3000);
    k.pool_lines = 2000;
    Traffic t(b, k);
    uint64_t until = h.cycle() + 4000;
    while (h.cycle() < until) {
      t.step();
      h.tick();
    }
    Rekey rk(b);
    rk.start();
    bool walking = false;
    for (int i = 0; i < 20000 && !walking; i++) {
      t.step();
      h.tick();
      if (i % 16 == 0) walking = (h.apb_rd(reg::STATUS) & 4) != 0;
    }
    if (!walking) h.fail("STATUS.WALKING never seen");
    for (int i = 0; i < 300; i++) {
      t.step();
      h.tick();
    }
    t.forget_outstanding();
    t.stop();
    h.reset(3);
    uint64_t init = h.wait_init();
    uint32_t st = h.apb_rd(reg::STATUS);
    if ((st & 0xE) != 0) h.fail(fmt("STATUS %x after reset, expected no re-key, no walk, epoch 0", st));
    if (h.apb_rd(reg::IRQ_STATUS) != 0) h.fail("IRQ_STATUS not zero after reset");
    TrafficKnobs k2 = k;
    k2.pool_base = 0x80000;
    Traffic t2(b, k2);
    t2.run();
    h.drain();
    b.m.scan_arrays(true);
    Rekey rk2(b);
    rk2.start();
    TrafficKnobs k3 = k2;
    k3.total = scaled(ctx, 1500);
    Traffic t3(b, k3);
    bool done = false;
    uint64_t took = rk2.wait_done(3000000, [&] {
      if (!done) done = t3.issued() >= k3.total && t3.completed() >= t3.issued();
      t3.step();
      h.tick();
    });
    t3.run();
    h.drain();
    rk2.check_after();
    note = fmt("init %llu cycles after the reset, later re-key %llu cycles under traffic", (unsigned long long)init,
               (unsigned long long)took);
    return b.finish();
  });
}

// re-keys under full random traffic; scans at each REKEY_DONE while traffic runs
CHT_TEST(rekey_random) {
  return verdict("rekey_random", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    requesters(h, std::min(4, h.cfg.domains), 12);
    b.start();
    h.dram.knobs.read_lat_min = 10;
    h.dram.knobs.read_lat_max = 150;
    h.dram.knobs.write_lat_min = 5;
    h.dram.knobs.write_lat_max = 150;
    h.dram.knobs.interleave = true;
    h.trng.valid_prob = 0.3;
    for (int i = 0; i < h.num_requesters(); i++) h.requester(i).set_ready(0.7, 0.8);
    if (h.cfg.domains > 1) h.apb_write(reg::dom(1, reg::WAY_MASK), 0x3);
    if (h.cfg.domains > 2) h.apb_write(reg::dom(2, reg::OCC_CAP), 40);
    if (h.cfg.domains > 3) h.apb_write(reg::dom(3, reg::WAY_MASK), 0);
    // Traffic runs until the scaled count is issued and at least two re-keys have ended, so that a
    // small scale or a build with more sets still puts two walks under traffic.
    TrafficKnobs k;
    const int wanted = scaled(ctx, 12000);
    k.total = std::numeric_limits<int>::max();
    k.pool_lines = 3000;
    k.p_illegal = 0.02;
    Traffic t(b, k);
    int rekeys = 0;
    std::vector<uint64_t> took;
    auto finished = [&] { return t.issued() >= wanted && rekeys >= 2; };
    while (!finished()) {
      for (int i = 0; i < 1500 && !finished(); i++) {
        t.step();
        h.tick();
      }
      if (finished()) break;
      Rekey rk(b);
      rk.start();
      took.push_back(rk.wait_done(3000000, [&] {
        t.step();
        h.tick();
      }));
      rk.check_after();
      rekeys++;
      if (h.errors()) break;
    }
    t.stop();
    h.drain();
    b.m.scan_arrays(true);
    uint64_t longest = 0;
    for (auto x : took) longest = std::max(longest, x);
    note = fmt("%d re-keys under traffic, longest %llu cycles, %llu reads and %llu writebacks checked", rekeys,
               (unsigned long long)longest, (unsigned long long)b.m.reads_checked(),
               (unsigned long long)b.m.writebacks_checked());
    if (rekeys < 2) h.fail("fewer than two re-keys ran under traffic");
    return b.finish();
  });
}

// a TRNG that stops offering words during the draw holds the re-key, never the traffic
CHT_TEST(rekey_trng_stall) {
  return verdict("rekey_trng_stall", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(4, h.cfg.domains), 8);
    b.start();
    auto hot = fresh_lines(h, 0xD00000, 64);
    install(b, *rq[0], hot, 1, 0);

    // baseline: hits and misses without a re-key
    auto burst = [&](uint64_t base, int n) {
      uint64_t t0 = h.cycle();
      for (int i = 0; i < n; i++) {
        Requester& r = *rq[size_t(i) % rq.size()];
        if (i % 4 == 0)
          r.read_line(base + uint64_t(i) * 3, uint8_t(r.id_lo() + i % 8), r.domain());
        else
          r.read_line(hot[size_t(i) % hot.size()], uint8_t(r.id_lo() + i % 8), r.domain());
      }
      h.run_until([&] {
        for (auto* r : rq)
          if (!r->idle()) return false;
        return true;
      }, 200000);
      return h.cycle() - t0;
    };
    uint64_t base_cycles = burst(0xE00000, 800);

    h.trng.valid_prob = 0.0;
    Rekey rk(b);
    rk.start();
    uint64_t stalled_cycles = burst(0xF00000, 800);
    uint32_t st = h.apb_rd(reg::STATUS);
    if (!(st & 2)) h.fail("re-key ended although the TRNG offered no word");
    if (st & 4) h.fail("walk started although the TRNG offered no word");
    if (stalled_cycles > 2 * base_cycles + 200)
      h.fail(fmt("traffic took %llu cycles with the TRNG stalled, %llu without a re-key", (unsigned long long)stalled_cycles,
                 (unsigned long long)base_cycles));
    h.trng.valid_prob = 1.0;
    rk.wait_done(400000);
    h.drain();
    rk.check_after();
    read_back(b, *rq[1 % rq.size()], hot, 30, rq[1 % rq.size()]->domain());
    note = fmt("800 requests took %llu cycles with the TRNG stalled, %llu without a re-key",
               (unsigned long long)stalled_cycles, (unsigned long long)base_cycles);
    return b.finish();
  });
}
