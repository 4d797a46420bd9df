#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

uint32_t all_ways(const Harness& h) { return h.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h.cfg.ways) - 1u; }

// AR and AW handshakes and APB access phases, in the harness's cycle numbering
struct Accepts : Observer {
  Harness& h;
  std::map<uint64_t, uint64_t> at;  // serial -> handshake cycle
  uint64_t apb_access = 0;
  explicit Accepts(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override { at.clear(); }
  void on_up_accept(const Txn& t) override { at[t.serial] = t.accept_cycle; }
  void on_apb(uint32_t, bool write, uint32_t, uint32_t, bool) override {
    if (write) apb_access = h.cycle() - 1;
  }
  bool accepted(uint64_t s) const { return at.count(s) != 0; }
};

std::vector<uint64_t> warm(Harness& h, Requester& r, uint64_t base, int n) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < n; i++) lines.push_back(base + uint64_t(i) * 0x3D);
  for (auto l : lines) r.read_line(l, r.id_lo(), r.domain());
  h.drain();
  return lines;
}

}  // namespace

// A request of domain 0 waits in its queue without an MSHR token (quota 0). A request of the same
// direction and ID from domain 1, or an erroneous one of that ID, must not be accepted until the
// first is admitted, while a request of that ID in the other direction is accepted and completes.
// Raising the quota then admits both, in request order.
CHT_TEST(same_id_waits_on_channel) {
  return verdict("same_id_waits_on_channel", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int D = h.cfg.domains;
    if (D < 3) return b.finish();
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& r1 = h.add_requester(0, 255, 1, 16);
    Requester& r2 = h.add_requester(0, 255, 2, 16);
    Accepts acc(h);
    b.start();
    uint32_t q = uint32_t(h.cfg.mshrs / D);
    auto hot0 = warm(h, r0, 0xC10000, 8);
    auto hot1 = warm(h, r1, 0xC20000, 8);
    auto hot2 = warm(h, r2, 0xC30000, 8);
    int rounds = std::max(4, int(8 * ctx.scale)), held = 0;
    for (int k = 0; k < rounds; k++) {
      bool writes = k % 2 == 1;
      bool erroneous = k % 4 >= 2;
      uint8_t id = uint8_t(h.rand_range(0, 255));
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA[0] write of 0 refused");
      Completions c;
      auto request = [&](Requester& r, uint8_t dom, uint64_t line, bool write) {
        return write ? partial_line_write(b, r, line, id, dom, c.cb()) : r.read_line(line, id, dom, c.cb());
      };
      uint64_t first = request(r0, 0, hot0[size_t(k) % 8], writes);
      if (!h.run_until([&] { return acc.accepted(first); }, 2000)) h.fail(fmt("round %d: domain 0's request not accepted", k));
      h.tick(10);
      uint64_t second;
      if (erroneous) {
        uint8_t bad = uint8_t(D + k % (16 - D));
        second = writes ? r1.issue_write(hot1[size_t(k) % 8] << 6, id, bad, {b.random_beat(), b.random_beat()},
                                         strobes_full(), 1, 5, BURST_INCR, false, c.cb())
                        : r1.issue_read(hot1[size_t(k) % 8] << 6, id, bad, 1, 5, BURST_INCR, false, c.cb());
      } else {
        second = request(r1, 1, hot1[size_t(k) % 8], writes);
      }
      uint64_t other = request(r2, 2, hot2[size_t(k) % 8], !writes);
      if (!h.run_until([&] { return c.finished(other); }, 2000))
        h.fail(fmt("round %d: a request of the same ID in the other direction did not complete", k));
      h.tick(300);
      if (acc.accepted(second))
        h.fail(fmt("round %d: %s %s of ID %02x accepted while domain 0's request of that ID waited for admission", k,
                   erroneous ? "an erroneous" : "domain 1's", writes ? "write" : "read", id));
      else
        held++;
      if (c.finished(first)) h.fail(fmt("round %d: domain 0's request completed with MSHR_QUOTA 0", k));
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q)) h.fail("MSHR_QUOTA[0] write refused");
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      check_order(h, c, {first, second}, fmt("round %d (%s, ID %02x)", k, writes ? "AW" : "AR", id));
    }
    note = fmt("%d rounds, the second request held off the channel in %d", rounds, held);
    return b.finish();
  });
}

// Configuration written under traffic applies to requests decided from the second cycle after the
// write's access phase, and a new OCC_CAP to installs decided from the third. Admission decides a
// request in the cycle it leaves its queue, so a read of a domain raised from quota 0, with nothing
// else waiting, is admitted in exactly the second cycle. The tag pipeline's decisions are not visible
// at the ports, so the others are bounded by the issue into the pipeline: a miss that issues from the
// second cycle on installs within the way mask written, and one that issues from the third cycle
// after a cap of zero installs nothing.
CHT_TEST(config_second_cycle) {
  return verdict("config_second_cycle", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int D = h.cfg.domains;
    Requester& r0 = h.add_requester(0, 15, 0, 16);
    Requester& r1 = h.add_requester(16, 31, 1 % D, 16);
    Accepts acc(h);
    std::map<uint64_t, uint64_t> admitted;  // serial -> admission cycle
    h.on_admission([&](const AdmissionEvent& e, const Txn* t) {
      if (t) admitted[t->serial] = e.cycle;
    });
    std::map<uint64_t, uint64_t> issued;  // serial -> issue cycle
    h.on_issue([&](const IssueEvent& e, const Txn* t) {
      if (t) issued[t->serial] = e.cycle;
    });
    b.start();
    uint32_t q = uint32_t(h.cfg.mshrs / D);
    auto hot = warm(h, r0, 0xD10000, 8);
    std::string quota_offsets;
    int rounds = std::max(4, int(8 * ctx.scale));
    for (int k = 0; k < rounds; k++) {
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA[0] write of 0 refused");
      Completions c;
      uint64_t s = r0.read_line(hot[size_t(k) % 8], uint8_t(k % 16), 0, c.cb());
      h.tick(20 + k);
      if (!acc.accepted(s)) h.fail(fmt("round %d: the read of domain 0 was not accepted", k));
      if (admitted.count(s)) h.fail(fmt("round %d: a read of domain 0 admitted with MSHR_QUOTA 0", k));
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q)) h.fail("MSHR_QUOTA[0] write refused");
      uint64_t a = acc.apb_access;
      if (!h.drain(20000) || !admitted.count(s)) {
        h.fail(fmt("round %d: the read was never admitted after its quota was raised", k));
        continue;
      }
      int64_t off = int64_t(admitted[s]) - int64_t(a);
      if (off != 2)
        h.fail(fmt("round %d: the read was admitted %lld cycles after the access phase that raised its quota, not in "
                   "the second cycle",
                   k, (long long)off));
      quota_offsets += fmt(" %lld", (long long)off);
    }

    // way mask flipped from the lower to the upper half while misses of domain 1 arrive around it
    int checked = 0, low_after = 0;
    if (D >= 2) {
      int half = h.cfg.ways / 2;
      uint32_t low = (1u << half) - 1u, high = all_ways(h) & ~low;
      for (int k = 0; k < rounds; k++) {
        if (h.apb_write(reg::dom(1, reg::WAY_MASK), low)) h.fail("WAY_MASK write refused");
        std::vector<std::pair<uint64_t, uint64_t>> misses;  // serial, line
        uint64_t start = h.cycle();
        int lead = 6 + k % 4;
        uint64_t line = 0xD40000 + uint64_t(k) * 0x100;
        bool written = false;
        uint64_t a = 0;
        while (h.cycle() < start + 24) {
          if (!written && h.cycle() >= start + uint64_t(lead)) {
            if (h.apb_write(reg::dom(1, reg::WAY_MASK), high)) h.fail("WAY_MASK write refused");
            a = acc.apb_access;
            written = true;
          }
          misses.push_back({r1.read_line(line, uint8_t(16 + misses.size() % 16), 1 % D), line});
          line += 0x3;
          h.tick();
        }
        h.drain();
        for (auto& m : misses) {
          if (!issued.count(m.first) || issued[m.first] < a + 2) continue;
          int bank, set, way;
          if (!b.m.locate(m.second, bank, set, way)) continue;
          checked++;
          if (!((high >> way) & 1)) {
            low_after++;
            h.fail(fmt("round %d: miss issued %lld cycles after the WAY_MASK write's access phase installed in way %d, "
                       "outside the new mask %x",
                       k, (long long)(int64_t(issued[m.first]) - int64_t(a)), way, high));
          }
        }
      }
    }
    // a cap of zero for a domain without lines: misses issued from the third cycle on install nothing
    int cap_checked = 0;
    if (D >= 2) {
      for (int k = 0; k < rounds; k++) {
        b.start();
        std::vector<std::pair<uint64_t, uint64_t>> misses;
        uint64_t start = h.cycle();
        int lead = 6 + k % 4;
        uint64_t line = 0xD80000 + uint64_t(k) * 0x100;
        bool written = false;
        uint64_t a = 0;
        while (h.cycle() < start + 24) {
          if (!written && h.cycle() >= start + uint64_t(lead)) {
            if (h.apb_write(reg::dom(1, reg::OCC_CAP), 0)) h.fail("OCC_CAP write refused");
            a = acc.apb_access;
            written = true;
          }
          misses.push_back({r1.read_line(line, uint8_t(16 + misses.size() % 16), 1 % D), line});
          line += 0x3;
          h.tick();
        }
        h.drain();
        for (auto& m : misses) {
          if (!issued.count(m.first) || issued[m.first] < a + 3) continue;
          cap_checked++;
          int bank, set, way;
          if (b.m.locate(m.second, bank, set, way))
            h.fail(fmt("round %d: miss issued %lld cycles after the write of OCC_CAP 0 installed its line", k,
                       (long long)(int64_t(issued[m.first]) - int64_t(a))));
        }
      }
    }
    note = fmt("quota raise to admission (cycles):%s; %d misses issued from the second cycle after a mask write and %d "
               "from the third after a cap write checked",
               quota_offsets.c_str(), checked, cap_checked);
    return b.finish();
  });
}

// Four write IDs of domain 0 outstanding on partial-write misses to slow memory fill its write
// partition. A write of a fifth ID waits until one of them completes, while a write joining one of
// the four IDs, domain 0's reads and domain 1's writes are admitted as usual.
CHT_TEST(id_partition_full_writes) {
  return verdict("id_partition_full_writes", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    if (h.cfg.domains < 2) return b.finish();
    const int M = h.cfg.mshrs;
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    Requester& r1 = h.add_requester(0, 255, 1, 32);
    DownLog down(h);
    b.start();
    set_quotas(h, {{0, uint32_t(M / 2)}, {1, uint32_t(M / 4)}});
    auto hot0 = warm(h, r0, 0xE10000, 16);
    auto hot1 = warm(h, r1, 0xE20000, 16);
    const int rounds = std::max(6, int(12 * ctx.scale));
    uint64_t next = 0xE30000, worst = 0;
    for (int k = 0; k < rounds; k++) {
      std::set<uint8_t> used;
      auto fresh_id = [&] {
        for (;;) {
          uint8_t id = uint8_t(h.rand_range(0, 255));
          if (used.insert(id & 0x0F).second) return id;
        }
      };
      Completions c;
      std::vector<uint64_t> misses;
      std::vector<uint8_t> ids;
      for (int i = 0; i < 4; i++) {
        uint64_t l = next++;
        h.dram.set_read_latency(l, 400 + 10 * i);
        ids.push_back(fresh_id());
        misses.push_back(partial_line_write(b, r0, l, ids.back(), 0, c.cb()));
        if (!h.run_until([&] { return down.reads[l] != 0; }, 5000)) h.fail(fmt("round %d: a write miss never read memory", k));
      }
      uint64_t joined = partial_line_write(b, r0, hot0[size_t(k) % 16], ids[size_t(k) % 4], 0, c.cb());
      uint64_t fifth = partial_line_write(b, r0, hot0[size_t(k + 5) % 16], fresh_id(), 0, c.cb());
      h.tick(4);
      std::vector<uint64_t> reads0, writes1;
      for (int i = 0; i < 4; i++) {
        h.tick(int(h.rand_range(1, 6)));
        reads0.push_back(r0.read_line(hot0[size_t(k + 8 + i) % 16], fresh_id(), 0, c.cb()));
        writes1.push_back(partial_line_write(b, r1, hot1[size_t(k + i) % 16], fresh_id(), 1, c.cb()));
      }
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      uint64_t first_free = UINT64_MAX;
      for (auto s : misses)
        if (c.finished(s)) first_free = std::min(first_free, c.at(s).done_cycle);
      if (first_free == UINT64_MAX || !c.finished(fifth) || !c.finished(joined)) {
        h.fail(fmt("round %d: a write of domain 0 never completed", k));
        continue;
      }
      if (c.at(fifth).done_cycle <= first_free)
        h.fail(fmt("round %d: a fifth write ID of domain 0 answered at cycle %llu, before any of its four outstanding "
                   "write IDs completed (first at %llu)",
                   k, (unsigned long long)c.at(fifth).done_cycle, (unsigned long long)first_free));
      for (auto s : reads0)
        if (c.finished(s) && c.at(s).done_cycle >= first_free)
          h.fail(fmt("round %d: a read hit of domain 0 waited for its full write partition", k));
      for (auto s : writes1) {
        if (!c.finished(s)) continue;
        worst = std::max(worst, c.at(s).done_cycle - c.at(s).accept_cycle);
        if (c.at(s).done_cycle >= first_free)
          h.fail(fmt("round %d: a write hit of domain 1 waited for domain 0's full write partition", k));
      }
    }
    note = fmt("%d rounds, slowest write hit of domain 1 %llu cycles from AW to B", rounds, (unsigned long long)worst);
    return b.finish();
  });
}

// MSHR_IN_USE counts an admission from the cycle after it, and a read returns the count of the cycle
// before its access phase. A miss of domain 0 waits without a token until its quota is raised, and
// the register is read with its access phase swept over the cycles around the miss's admission.
CHT_TEST(mshr_in_use_timing) {
  return verdict("mshr_in_use_timing", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 15, 0, 16);
    std::map<uint64_t, uint64_t> admitted;
    h.on_admission([&](const AdmissionEvent& e, const Txn* t) {
      if (t) admitted[t->serial] = e.cycle;
    });
    uint64_t read_access = 0;
    struct Probe : Observer {
      Harness& h;
      uint64_t& access;
      Probe(Harness& hh, uint64_t& a) : h(hh), access(a) { h.add_observer(this); }
      void on_apb(uint32_t addr, bool write, uint32_t, uint32_t, bool) override {
        if (!write && addr == reg::dom(0, reg::MSHR_IN_USE)) access = h.cycle() - 1;
      }
    } probe(h, read_access);
    b.start();
    uint32_t q = uint32_t(h.cfg.mshrs / h.cfg.domains);
    std::string seen;
    std::set<int64_t> offsets;
    int checked = 0;
    for (int k = 0; k < 8; k++) {
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA[0] write of 0 refused");
      uint64_t line = 0xF10000 + uint64_t(k) * 0x29;
      h.dram.set_read_latency(line, 200);
      uint64_t s = r0.read_line(line, uint8_t(k), 0);
      h.tick(20);
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q)) h.fail("MSHR_QUOTA[0] write refused");
      h.tick(k % 4);
      uint32_t v = h.apb_rd(reg::dom(0, reg::MSHR_IN_USE));
      uint64_t p = read_access;
      h.tick(30);
      if (!admitted.count(s)) {
        h.fail(fmt("round %d: the miss was not admitted within 30 cycles of its quota", k));
        h.drain();
        continue;
      }
      int64_t off = int64_t(p) - int64_t(admitted[s]);
      uint32_t expect = off >= 2 ? 1 : 0;
      offsets.insert(off);
      checked++;
      if (v != expect)
        h.fail(fmt("round %d: MSHR_IN_USE[0] read with its access phase %lld cycles after the miss's admission returned "
                   "%u, expected %u",
                   k, (long long)off, v, expect));
      seen += fmt(" %lld:%u", (long long)off, v);
      fprintf(stderr, "mshr_in_use_timing: round %d: admission at %llu, read access phase at %llu, value %u\n", k,
              (unsigned long long)admitted[s], (unsigned long long)p, v);
      h.drain();
    }
    if (!offsets.count(1) || !offsets.count(2))
      h.fail("the reads did not cover access phases one and two cycles after the admission");
    note = fmt("%d reads, access phase minus admission:value%s", checked, seen.c_str());
    return b.finish();
  });
}
