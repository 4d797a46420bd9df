#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

// actions run by a per-cycle hook; an action due at cycle c drives the channels in cycle c
struct Schedule {
  Harness& h;
  std::multimap<uint64_t, std::function<void()>> due;
  explicit Schedule(Harness& hh) : h(hh) {
    h.add_hook([this] { run(); });
  }
  void at(uint64_t cycle, std::function<void()> f) { due.emplace(cycle, std::move(f)); }
  void at(uint64_t base, int64_t offset, std::function<void()> f) {
    at(uint64_t(int64_t(base) + offset), std::move(f));
  }
  void run() {
    while (!due.empty() && due.begin()->first <= h.cycle()) {
      auto f = due.begin()->second;
      due.erase(due.begin());
      f();
    }
  }
};

// downstream read timing per line (latest AR and last data beat)
struct FillTimes : Observer {
  Harness& h;
  std::map<uint64_t, uint64_t> ar, last_beat;
  std::map<uint64_t, uint8_t> arid;
  explicit FillTimes(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override {
    ar.clear();
    last_beat.clear();
    arid.clear();
  }
  void on_dn_ar(uint8_t id, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    ar[line_of(addr)] = h.cycle();
    arid[line_of(addr)] = id;
  }
  void on_dn_read_done(uint8_t, uint64_t line, const Line&, uint8_t) override { last_beat[line] = h.cycle(); }
};

// every other domain's quota to zero first, so the sum stays within MSHRS
// every scheduled action has run and the traffic has drained
bool settle(Harness& h, const Schedule& sched, uint64_t limit) {
  if (!h.run_until([&] { return sched.due.empty(); }, limit)) return false;
  return h.drain(limit);
}

bool wait_ar(Harness& h, const FillTimes& fills, uint64_t line, uint64_t limit = 5000) {
  return h.run_until([&] { return fills.ar.count(line) != 0; }, limit);
}

// a line never requested that shares the set of line x in the bank x sits in
uint64_t conflict_line(Bench& b, uint64_t x, uint64_t& next) {
  int bank, set, way;
  if (!b.m.locate(x, bank, set, way)) {
    b.h.fail(fmt("line %011llx is not in the arrays", (unsigned long long)x));
    return next++;
  }
  const SaltSet& salts = b.m.salts().current();
  while (b.m.touched(next) || candidate_set(next, unsigned(bank), salts, b.m.geometry()) != uint32_t(set)) next++;
  return next++;
}

std::string spread(const std::map<int, int>& counts) {
  std::string s;
  for (auto& kv : counts) s += fmt("%s%+d:%d", s.empty() ? "" : " ", kv.first, kv.second);
  return s;
}

}  // namespace

// a same-ID hit held behind a miss, the fillers of other IDs leaving low entries free
CHT_TEST(same_id_hit_held_behind_miss) {
  return verdict("same_id_hit_held_behind_miss", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    const int M = h.cfg.mshrs;
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    Requester& r1 = h.add_requester(0, 255, 1, 32);
    FillTimes fills(h);
    b.start();
    set_quotas(h, {{0, uint32_t(M / 4)}, {1, uint32_t(M / 2)}});
    std::vector<uint64_t> hot;
    for (int i = 0; i < 16; i++) hot.push_back(0x300000 + uint64_t(i) * 0x45);
    for (auto l : hot) r0.read_line(l, 1, 0);
    h.drain();

    const int rounds = std::max(M / 2 + 1, int(48 * ctx.scale));
    uint64_t next = 0x310000;
    int held = 0, write_rounds = 0;
    std::set<int> miss_arids;
    for (int k = 0; k < rounds; k++) {
      int fillers = k % (M / 2 + 1);
      bool writes = k % 4 == 3;
      uint8_t id = uint8_t(h.rand_range(0, 0x7F));
      Completions c;

      // fillers of domain 1 take entries and leave them free before the hit arrives
      std::vector<uint64_t> filler_serials;
      std::vector<uint64_t> filler_lines;
      for (int i = 0; i < fillers; i++) {
        uint64_t l = next++;
        h.dram.set_read_latency(l, 30 + 2 * i);
        filler_lines.push_back(l);
        filler_serials.push_back(r1.read_line(l, uint8_t(0x80 + i), 1, c.cb()));
      }
      for (auto l : filler_lines)
        if (!wait_ar(h, fills, l)) h.fail(fmt("round %d: filler line never read from memory", k));

      uint64_t x = next++;
      h.dram.set_read_latency(x, 400);
      std::vector<uint64_t> same_id;
      same_id.push_back(writes ? partial_line_write(b, r0, x, id, 0, c.cb()) : r0.read_line(x, id, 0, c.cb()));
      if (!wait_ar(h, fills, x)) h.fail(fmt("round %d: the miss never read memory", k));
      miss_arids.insert(fills.arid[x]);
      h.run_until([&] {
        for (auto s : filler_serials)
          if (!c.finished(s)) return false;
        return true;
      }, 5000);

      // the hit, and in some rounds a second miss and hit behind it
      uint64_t hit_line = hot[size_t(k) % hot.size()];
      uint64_t hit = writes ? partial_line_write(b, r0, hit_line, id, 0, c.cb()) : r0.read_line(hit_line, id, 0, c.cb());
      same_id.push_back(hit);
      if (k % 3 == 1) {
        uint64_t y = next++;
        h.dram.set_read_latency(y, 100);
        same_id.push_back(writes ? partial_line_write(b, r0, y, id, 0, c.cb()) : r0.read_line(y, id, 0, c.cb()));
        uint64_t l2 = hot[size_t(k + 5) % hot.size()];
        same_id.push_back(writes ? partial_line_write(b, r0, l2, id, 0, c.cb()) : r0.read_line(l2, id, 0, c.cb()));
      }
      if (!h.drain(100000)) h.fail(fmt("round %d: the same-ID requests did not complete", k));
      if (writes) write_rounds++;

      if (c.finished(hit) && fills.last_beat.count(x)) {
        if (c.at(hit).accept_cycle < fills.last_beat[x])
          held++;
        else
          h.fail(fmt("round %d: the hit was accepted after the miss's data returned; stimulus missed the case", k));
      }
      check_order(h, c, same_id, fmt("round %d (%s, %d fillers)", k, writes ? "writes" : "reads", fillers));
    }
    std::string arids;
    for (int a : miss_arids) arids += fmt("%s%d", arids.empty() ? "" : " ", a);
    note = fmt("%d rounds (%d on AW), %d hits accepted while the same-ID miss was at memory, miss ARIDs %s", rounds,
               write_rounds, held, arids.c_str());
    return b.finish();
  });
}

// partial writes to a line accepted around the return of its fill, then the line evicted and read back
CHT_TEST(partial_write_around_fill) {
  return verdict("partial_write_around_fill", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& r1 = h.add_requester(0, 255, 1, 16);
    FillTimes fills(h);
    Schedule sched(h);
    b.start();
    for (int i = 0; i < 16; i++) r1.read_line(0x330000 + uint64_t(i) * 0x3B, 1, 1);
    h.drain();
    b.m.scan_arrays(true);
    // Domain 0 keeps one line. Each line under test shares a set with the line domain 0 holds,
    // and the next miss of domain 0 shares a set with the line under test, so it replaces it.
    if (h.apb_write(reg::dom(0, reg::OCC_CAP), 1)) h.fail("OCC_CAP write refused");
    uint64_t owned = 0;

    const int latency = 40;
    uint64_t next = 0x340000;
    std::map<int, int> offsets;
    int rounds = 0, evicted = 0;
    for (int variant = 0; variant < 2; variant++)
      for (int offset = -6; offset <= 8; offset++) {
        uint64_t x = owned ? conflict_line(b, owned, next) : next++;
        h.dram.set_read_latency(x, latency);
        Completions c;
        uint64_t first = variant == 0 ? r0.read_line(x, 1, 0, c.cb()) : partial_line_write(b, r0, x, 1, 0, c.cb());
        if (!wait_ar(h, fills, x)) h.fail(fmt("offset %d: line never read from memory", offset));

        // the last data beat leaves memory latency + 1 cycles after the AR
        uint64_t last = fills.ar[x] + uint64_t(latency) + 1;
        uint64_t w1 = 0, w2 = 0, rd = 0;
        sched.at(last, offset, [&] { w1 = partial_line_write(b, r0, x, 2, 0, c.cb()); });
        sched.at(last, offset + 1, [&] { w2 = partial_line_write(b, r0, x, 3, 0, c.cb()); });
        sched.at(last, offset + 2, [&] { rd = r0.read_line(x, 4, 0, c.cb()); });
        if (!settle(h, sched, 50000)) h.fail(fmt("offset %d: requests to the line did not complete", offset));
        rounds++;
        if (!c.finished(first) || !c.finished(w1) || !c.finished(w2) || !c.finished(rd)) {
          h.fail(fmt("offset %d: a request to the line never completed", offset));
          continue;
        }
        if (fills.last_beat.count(x)) offsets[int(int64_t(c.at(w1).accept_cycle) - int64_t(fills.last_beat[x]))]++;

        // domain 0 replaces the line, then domain 1 reads it back from memory
        owned = conflict_line(b, x, next);
        r0.read_line(owned, 5, 0);
        h.drain();
        int bank, set, way;
        if (b.m.locate(x, bank, set, way))
          h.fail(fmt("offset %d: the line stayed cached after domain 0 replaced it", offset));
        else
          evicted++;
        if (!b.m.locate(owned, bank, set, way))
          h.fail(fmt("offset %d: domain 0's replacing miss was not installed", offset));
        r1.read_line(x, 6, 1);
        h.drain();
      }
    for (int o = -3; o <= 3; o++)
      if (!offsets.count(o)) h.fail(fmt("no partial write was accepted %+d cycles from the fill's last beat", o));
    note = fmt("%d rounds, %d lines evicted and read back; first write accepted at (offset from the fill's last "
               "beat:rounds) %s",
               rounds, evicted, spread(offsets).c_str());
    return b.finish();
  });
}

// four read IDs outstanding, the first one's ID reused in the cycles around its last response, then new IDs
CHT_TEST(id_reuse_at_last_response) {
  return verdict("id_reuse_at_last_response", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    const int M = h.cfg.mshrs;
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    FillTimes fills(h);
    Schedule sched(h);
    b.start();
    set_quotas(h, {{0, uint32_t(M / 2)}});
    std::vector<uint64_t> hot;
    for (int i = 0; i < 16; i++) hot.push_back(0x360000 + uint64_t(i) * 0x4D);
    for (auto l : hot) r0.read_line(l, 1, 0);
    h.drain();

    const int short_latency = 60, long_latency = 400;
    uint64_t next = 0x370000;
    int64_t delay = -1;  // first ID's AR at memory to its last upstream beat, from the first round
    std::map<int, int> offsets;
    int rounds = 0;
    for (int pass = 0; pass < 3; pass++)
      for (int offset = -6; offset <= 3; offset++) {
        bool calibrate = delay < 0;
        bool reuse_hits = pass != 1;
        std::set<uint8_t> used;
        auto fresh_id = [&] {
          for (;;) {
            uint8_t id = uint8_t(h.rand_range(0, 255));
            if (used.insert(id).second) return id;
          }
        };
        uint8_t ids[6];
        for (auto& id : ids) id = fresh_id();
        Completions c;
        uint64_t first_line = next++;
        h.dram.set_read_latency(first_line, short_latency);
        uint64_t first = r0.read_line(first_line, ids[0], 0, c.cb());
        std::vector<uint64_t> others;
        for (int i = 1; i < 4; i++) {
          uint64_t l = next++;
          h.dram.set_read_latency(l, long_latency + 10 * i);
          others.push_back(r0.read_line(l, ids[i], 0, c.cb()));
        }
        if (!wait_ar(h, fills, first_line)) h.fail("first ID's line never read from memory");
        uint64_t reuse = 0, fifth = 0, sixth = 0;
        if (!calibrate) {
          uint64_t aim = uint64_t(int64_t(fills.ar[first_line]) + delay + offset);
          uint64_t l_reuse = reuse_hits ? hot[size_t(offset + 6) % hot.size()] : next++;
          uint64_t l_fifth = hot[size_t(offset + 7) % hot.size()];
          uint64_t l_sixth = next++;
          sched.at(aim, [&, l_reuse] { reuse = r0.read_line(l_reuse, ids[0], 0, c.cb()); });
          sched.at(aim + 1, [&, l_fifth] { fifth = r0.read_line(l_fifth, ids[4], 0, c.cb()); });
          sched.at(aim + 2, [&, l_sixth] { sixth = r0.read_line(l_sixth, ids[5], 0, c.cb()); });
        }
        if (!settle(h, sched, 100000)) h.fail(fmt("pass %d offset %d: requests did not complete", pass, offset));
        if (!c.finished(first)) continue;
        if (calibrate) {
          delay = int64_t(c.at(first).done_cycle) - int64_t(fills.ar[first_line]);
          continue;
        }
        rounds++;
        for (auto s : others)
          if (!c.finished(s))
            h.fail(fmt("pass %d offset %d: a read of the full partition never completed", pass, offset));
        if (!c.finished(reuse) || !c.finished(fifth) || !c.finished(sixth)) {
          h.fail(fmt("pass %d offset %d: the reused or a new ID never completed", pass, offset));
          continue;
        }
        offsets[int(int64_t(c.at(reuse).accept_cycle) - int64_t(c.at(first).done_cycle))]++;
        check_order(h, c, {first, reuse}, fmt("pass %d offset %d", pass, offset));
      }
    if (!offsets.count(0)) h.fail("no reused ID was accepted in the cycle its last response left");
    note = fmt("%d rounds; reused ID accepted at (offset from the last response of that ID:rounds) %s", rounds,
               spread(offsets).c_str());
    return b.finish();
  });
}

// one ID: a hit, an erroneous read and a read served from its line's fill, at the least spacing
CHT_TEST(hit_error_fill_serve_order) {
  return verdict("hit_error_fill_serve_order", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    FillTimes fills(h);
    Schedule sched(h);
    b.start();
    std::vector<uint64_t> hot;
    for (int i = 0; i < 16; i++) hot.push_back(0x380000 + uint64_t(i) * 0x2F);
    for (auto l : hot) r0.read_line(l, 1, 0);
    h.drain();

    const int latency = 60;
    const int bad_domains = 16 - h.cfg.domains;
    uint64_t next = 0x390000;
    int rounds = 0, from_fill = 0;
    std::map<int, int> spans;
    for (int variant = 0; variant < 4; variant++)
      for (int offset = -14; offset <= 6; offset++) {
        bool error_second = variant % 2 == 0;
        bool bad_domain = variant / 2 == 1;
        uint8_t id = uint8_t(h.rand_range(0, 255));
        uint8_t miss_id = uint8_t(id ^ 0x55);
        uint64_t x = next++;
        h.dram.set_read_latency(x, latency);
        Completions c;
        r0.read_line(x, miss_id, 0, c.cb());
        if (!wait_ar(h, fills, x)) h.fail("the miss never read memory");

        uint64_t hit = 0, error = 0, serve = 0;
        uint64_t hit_line = hot[size_t(offset + 14) % hot.size()];
        auto issue_error = [&] {
          uint8_t domain = uint8_t(h.cfg.domains + (offset + 14) % bad_domains);
          if (bad_domain) return r0.issue_read(hit_line << 6, id, domain, 1, 5, BURST_INCR, false, c.cb());
          return r0.issue_read(hit_line << 6, id, 0, 1, 5, BURST_FIXED, false, c.cb());
        };
        sched.at(fills.ar[x], latency + offset, [&] {
          hit = r0.read_line(hit_line, id, 0, c.cb());
          if (error_second) {
            error = issue_error();
            serve = r0.read_line(x, id, 0, c.cb());
          } else {
            serve = r0.read_line(x, id, 0, c.cb());
            error = issue_error();
          }
        });
        if (!settle(h, sched, 50000)) h.fail(fmt("variant %d offset %d: requests did not complete", variant, offset));
        rounds++;
        std::vector<uint64_t> order = error_second ? std::vector<uint64_t>{hit, error, serve}
                                                   : std::vector<uint64_t>{hit, serve, error};
        check_order(h, c, order, fmt("variant %d offset %d", variant, offset));
        if (!c.finished(hit) || !c.finished(error) || !c.finished(serve)) continue;
        if (c.at(error).resp.empty() || c.at(error).resp[0] != RESP_SLVERR)
          h.fail(fmt("variant %d offset %d: the erroneous read was not answered with SLVERR", variant, offset));
        if (fills.last_beat.count(x) && c.at(serve).accept_cycle < fills.last_beat[x]) from_fill++;
        spans[int(c.at(order[2]).accept_cycle - c.at(hit).accept_cycle)]++;
      }
    if (!from_fill) h.fail("no read of the filling line was accepted before its fill's data returned");
    std::string span_list;
    for (auto& kv : spans) span_list += fmt("%s%d:%d", span_list.empty() ? "" : " ", kv.first, kv.second);
    note = fmt("%d rounds, %d with the fill-buffer read accepted before its fill's data; cycles from the hit's to the "
               "third read's acceptance (cycles:rounds) %s",
               rounds, from_fill, span_list.c_str());
    return b.finish();
  });
}
