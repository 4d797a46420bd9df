#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

uint32_t all_ways(const Harness& h) { return h.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h.cfg.ways) - 1u; }

uint32_t lines_total(const Harness& h) { return uint32_t(h.cfg.r * h.cfg.sets * h.cfg.ways); }

std::vector<Requester*> per_domain(Harness& h, int max_out) {
  std::vector<Requester*> v;
  for (int d = 0; d < h.cfg.domains; d++)
    v.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), max_out));
  return v;
}

// domains with a changed rule each: no quota, no ways, a cap of one line
struct Programmed {
  int no_quota = 0, no_ways = 1, one_line = 2, big_quota = 3;
};

// every per-domain register away from its reset value
void program(Harness& h, const Programmed& p) {
  int D = h.cfg.domains;
  uint32_t q = uint32_t(h.cfg.mshrs / D);
  for (int d = 0; d < D; d++) {
    uint32_t mask = d == p.no_ways ? 0 : uint32_t(0x3C3Cu >> (d % 4)) & all_ways(h);
    if (h.apb_write(reg::dom(d, reg::WAY_MASK), mask)) h.fail(fmt("WAY_MASK[%d] write refused", d));
    uint32_t cap = d == p.one_line ? 1 : uint32_t(5 + d);
    if (h.apb_write(reg::dom(d, reg::OCC_CAP), cap)) h.fail(fmt("OCC_CAP[%d] write refused", d));
    if (h.apb_write(reg::dom(d, reg::WEIGHT), uint32_t(2 + d % 13))) h.fail(fmt("WEIGHT[%d] write refused", d));
  }
  if (h.apb_write(reg::dom(p.no_quota, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA write of 0 refused");
  if (h.apb_write(reg::dom(p.big_quota, reg::MSHR_QUOTA), 2 * q)) h.fail("MSHR_QUOTA write within the sum refused");
}

// the per-domain registers read their reset values; returns the number of registers read
int check_reset_values(Harness& h, const std::string& when) {
  int D = h.cfg.domains;
  int n = 0;
  for (int d = 0; d < D; d++) {
    struct Expect {
      uint32_t off;
      uint32_t value;
      const char* name;
    };
    const Expect expect[] = {
        {reg::WAY_MASK, all_ways(h), "WAY_MASK"},
        {reg::OCC_CAP, lines_total(h), "OCC_CAP"},
        {reg::MSHR_QUOTA, uint32_t(h.cfg.mshrs / D), "MSHR_QUOTA"},
        {reg::WEIGHT, 1, "WEIGHT"},
        {reg::OCCUPANCY, 0, "OCCUPANCY"},
        {reg::HIT_COUNT, 0, "HIT_COUNT"},
        {reg::MISS_COUNT, 0, "MISS_COUNT"},
        {reg::MSHR_IN_USE, 0, "MSHR_IN_USE"},
    };
    for (auto& e : expect) {
      uint32_t v = 0;
      if (h.apb_read(reg::dom(d, e.off), v)) h.fail(fmt("%s: %s[%d] read answered PSLVERR", when.c_str(), e.name, d));
      if (v != e.value)
        h.fail(fmt("%s: %s[%d] reads %u, reset value %u", when.c_str(), e.name, d, v, e.value));
      n++;
    }
  }
  return n;
}

// misses of the changed domains after the reset: the reset rules apply to admission and install
void check_reset_rules(Bench& b, const std::vector<Requester*>& rq, const Programmed& p, uint64_t base,
                       const std::string& when, uint32_t cap_one_line) {
  Harness& h = b.h;
  Completions c;
  std::map<int, std::vector<uint64_t>> lines;
  for (int d : {p.no_quota, p.no_ways, p.one_line}) {
    for (int i = 0; i < 4; i++) {
      uint64_t l = base + uint64_t(d) * 0x1000 + uint64_t(i) * 0x35;
      lines[d].push_back(l);
      rq[size_t(d)]->read_line(l, uint8_t(16 * d + i), uint8_t(d), c.cb());
    }
  }
  if (!h.drain(100000)) h.fail(fmt("%s: reads of the reprogrammed domains did not complete", when.c_str()));
  for (auto& kv : lines)
    for (auto l : kv.second)
      if (!b.m.touched(l)) h.fail(fmt("%s: a read of domain %d was never accepted", when.c_str(), kv.first));
  int bank, set, way;
  for (auto l : lines[p.no_ways])
    if (!b.m.locate(l, bank, set, way))
      h.fail(fmt("%s: domain %d, whose WAY_MASK was 0 before the reset, did not install line %011llx", when.c_str(),
                 p.no_ways, (unsigned long long)l));
  uint32_t occ = h.apb_rd(reg::dom(p.one_line, reg::OCCUPANCY));
  uint32_t expect = std::min<uint32_t>(4, cap_one_line);
  if (cap_one_line >= 4 ? occ != 4 : occ > cap_one_line)
    h.fail(fmt("%s: OCCUPANCY[%d] reads %u after 4 misses with OCC_CAP %u (expected %s%u)", when.c_str(), p.one_line,
               occ, cap_one_line, cap_one_line >= 4 ? "" : "at most ", expect));
}

}  // namespace

// Every per-domain register written away from its reset value, then a reset alone, a reset under
// miss traffic on slow memory and a reset with AXI requests and an APB write waiting for its first
// cycle. The registers must read their reset values from the first cycle after each reset, and
// the domains whose quota, way mask or cap was changed must be admitted and install as at reset.
CHT_TEST(reset_domain_registers) {
  return verdict("reset_domain_registers", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Programmed p;
    p.big_quota = 3 % h.cfg.domains;
    auto rq = per_domain(h, 8);
    b.start();
    int reads = 0;
    const uint32_t full_cap = lines_total(h);

    // alone
    for (int cycles = 1; cycles <= 3; cycles++) {
      program(h, p);
      for (int d = 0; d < h.cfg.domains; d++)
        if (d != p.no_quota)
          for (int i = 0; i < 6; i++) rq[size_t(d)]->read_line(0x700000 + uint64_t(d) * 0x100 + uint64_t(i % 3), uint8_t(16 * d + i), uint8_t(d));
      if (!h.drain(100000)) h.fail("traffic before the reset did not drain");
      h.reset(cycles);
      reads += check_reset_values(h, fmt("reset of %d cycles alone", cycles));
      h.wait_init();
      check_reset_rules(b, rq, p, 0x710000 + uint64_t(cycles) * 0x10000, fmt("reset of %d cycles alone", cycles),
                        full_cap);
    }

    // mid-traffic: every domain with misses outstanding on slow memory and hits behind them
    for (int round = 0; round < 3; round++) {
      program(h, p);
      h.dram.knobs.read_lat_min = 300;
      h.dram.knobs.read_lat_max = 600;
      for (int i = 0; i < 8; i++)
        for (int d = 0; d < h.cfg.domains; d++) {
          uint64_t l = 0x780000 + uint64_t(round) * 0x10000 + uint64_t(d) * 0x100 + uint64_t(i);
          if (i % 3 == 2)
            partial_line_write(b, *rq[size_t(d)], l, uint8_t(16 * d + i), uint8_t(d), nullptr);
          else
            rq[size_t(d)]->read_line(l, uint8_t(16 * d + i), uint8_t(d));
        }
      h.tick(150 + 40 * round);
      uint32_t in_use = 0;
      for (int d = 0; d < h.cfg.domains; d++) in_use += h.apb_rd(reg::dom(d, reg::MSHR_IN_USE));
      if (in_use == 0) h.fail(fmt("mid-traffic round %d: no MSHR entry in use at the reset", round));
      h.reset(1 + round);
      h.dram.knobs.read_lat_min = 20;
      h.dram.knobs.read_lat_max = 60;
      reads += check_reset_values(h, fmt("reset in traffic, round %d", round));
      h.wait_init();
      check_reset_rules(b, rq, p, 0x7C0000 + uint64_t(round) * 0x10000, fmt("reset in traffic, round %d", round),
                        full_cap);
    }

    // first cycle: requests of every reprogrammed domain and an APB write wait for the reset to end
    for (int round = 0; round < 2; round++) {
      program(h, p);
      h.reset(2 + round);
      Completions c;
      std::vector<uint64_t> first;
      for (int d : {p.no_quota, p.no_ways, p.one_line})
        first.push_back(rq[size_t(d)]->read_line(0x7F0000 + uint64_t(round) * 0x1000 + uint64_t(d), uint8_t(16 * d + 9),
                                                 uint8_t(d), c.cb()));
      uint64_t t0 = h.cycle();
      if (h.apb_write(reg::dom(p.one_line, reg::OCC_CAP), 2)) h.fail("OCC_CAP write in the first cycle after reset refused");
      if (h.cycle() - t0 > 2) h.fail("APB write in the first cycle after reset took more than two cycles");
      if (h.apb_rd(reg::dom(p.one_line, reg::OCC_CAP)) != 2) h.fail("OCC_CAP write in the first cycle after reset lost");
      reads += 1;
      h.wait_init();
      if (!h.drain(100000)) h.fail("requests waiting at the end of the reset did not complete");
      for (auto s : first)
        if (!c.finished(s)) h.fail(fmt("first-cycle round %d: a request queued at the end of the reset never completed", round));
      check_reset_rules(b, rq, p, 0x7E0000 + uint64_t(round) * 0x10000, fmt("first-cycle round %d", round), 2);
      h.apb_write(reg::dom(p.one_line, reg::OCC_CAP), full_cap);
    }
    note = fmt("8 resets (3 alone, 3 in traffic, 2 with first-cycle accesses), %d register reads checked", reads);
    return b.finish();
  });
}

// A write is cut to its field's width before the quota sum is judged: a quota whose bits above the
// field would lift the sum past MSHRS is accepted when its cut value fits, and refused when the cut
// value does not.
CHT_TEST(quota_write_cut) {
  return verdict("quota_write_cut", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    b.start();
    int D = h.cfg.domains;
    uint32_t q = uint32_t(h.cfg.mshrs / D);
    // bit 6 lies above the quota field of every build (MSHRS is at most 32)
    const uint32_t above = 0x40;
    int checks = 0;
    auto write = [&](int d, uint32_t value, bool refused, uint32_t expect, const char* what) {
      bool err = h.apb_write(reg::dom(d, reg::MSHR_QUOTA), value);
      if (err != refused)
        h.fail(fmt("MSHR_QUOTA[%d] write of 0x%08x (%s): %s, expected %s", d, value, what, err ? "refused" : "accepted",
                   refused ? "refused" : "accepted"));
      uint32_t v = h.apb_rd(reg::dom(d, reg::MSHR_QUOTA));
      if (v != expect) h.fail(fmt("MSHR_QUOTA[%d] reads %u after a write of 0x%08x (%s), expected %u", d, v, value, what, expect));
      checks++;
    };
    write(0, q | above, false, q, "own value with a bit above the field");
    write(0, 0xFFFFFFC0u, false, 0, "zero with every bit above the field");
    write(1 % D, (2 * q) | above, false, 2 * q, "sum at MSHRS with a bit above the field");
    write(2 % D, (q + 1) | above, true, 2 % D == 1 % D ? 2 * q : q, "cut value over the sum");
    write(2 % D, uint32_t(h.cfg.mshrs + 1), true, 2 % D == 1 % D ? 2 * q : q, "above MSHRS");
    write(0, q | 0x80000000u, true, 0, "cut value over the sum, top bit set");

    // the occupancy cap is cut to a line count
    uint32_t cap_bits = 0;
    while ((1ull << cap_bits) <= uint64_t(lines_total(h))) cap_bits++;
    uint32_t v = 0;
    if (h.apb_write(reg::dom(0, reg::OCC_CAP), (0xA5A5A5A5u << cap_bits) | 7u)) h.fail("OCC_CAP write refused");
    h.apb_read(reg::dom(0, reg::OCC_CAP), v);
    if (v != 7) h.fail(fmt("OCC_CAP reads %u after a write of 7 with bits set above %u, expected 7", v, cap_bits));
    checks++;
    note = fmt("%d quota and cap writes, quota field below bit 6, cap field %u bits", checks, cap_bits);
    return b.finish();
  });
}

namespace {

struct IrqProbe : Observer {
  Harness& h;
  uint64_t line = 0;
  uint64_t write_done = 0;  // cycles after the edges of the line's downstream W, its B and the clear
  uint64_t b_done = 0;
  uint64_t clear_at = 0;
  explicit IrqProbe(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override { write_done = b_done = clear_at = 0; }
  void on_dn_write(uint8_t, uint64_t l, const Line&, bool) override {
    if (l == line) write_done = h.cycle();
  }
  void on_dn_b(uint8_t, uint64_t l, uint8_t resp) override {
    if (l == line && resp != RESP_OKAY) b_done = h.cycle();
  }
  void on_apb(uint32_t addr, bool write, uint32_t, uint32_t, bool slverr) override {
    if (write && !slverr && addr == reg::IRQ_STATUS) clear_at = h.cycle();
  }
};

}  // namespace

// IRQ_STATUS.WB_ERROR set by a failed writeback in the cycle that software clears it stays set.
// Memory answers the writeback a fixed time after its data, and the clear's access phase is swept
// across the cycle the error sets the bit, taken from a run without a clear (the first cycle o_irq
// is high). An event is lost when o_irq never rises after the B and the bit reads clear after the
// write.
CHT_TEST(irq_set_during_clear) {
  return verdict("irq_set_during_clear", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    Requester& r = h.add_requester(0, 15, 0, 8);
    IrqProbe probe(h);
    const int B_LATENCY = 24;
    bool irq_seen = false;
    uint64_t irq_rise = 0;
    h.add_hook([&] {
      if (!irq_seen && probe.b_done && h.irq()) {
        irq_seen = true;
        irq_rise = h.cycle();
      }
    });

    // one dirty line of domain 0, evicted by a conflicting read into a failing writeback, and a
    // clear whose access phase ends target cycles after the writeback's data (none when negative)
    struct Outcome {
      bool ok = false;
      int64_t clear = -1;  // offsets from the writeback's data
      int64_t b = -1;
      int64_t rise = -1;
      bool bit_after = false;
    };
    auto round = [&](int k, int target) {
      Outcome o;
      h.reset(2);
      h.wait_init();
      h.apb_write(reg::dom(0, reg::OCC_CAP), 1);
      h.apb_write(reg::IRQ_ENABLE, 0x2);
      irq_seen = false;
      uint64_t x = 0x4A0000 + uint64_t(k) * 0x71;
      probe.line = x;
      blocking_write(h, r, x << 6, 1, 0, Bench::beats_of(b.random_line()), strobes_full());
      h.drain();
      int bank, set, way;
      if (!b.m.locate(x, bank, set, way)) {
        h.fail(fmt("round %d: written line %011llx not installed", k, (unsigned long long)x));
        return o;
      }
      uint64_t y = 0x5B0000 + uint64_t(k) * 0x10000;
      while (b.m.touched(y) || candidate_set(y, unsigned(bank), b.m.salts().current(), b.m.geometry()) != uint32_t(set)) y++;
      h.dram.inject_write_error(x, RESP_SLVERR);
      h.dram.set_write_latency(x, B_LATENCY);
      r.read_line(y, 2, 0);
      if (!h.run_until([&] { return probe.write_done != 0; }, 20000)) {
        h.fail(fmt("round %d: the eviction of line %011llx never wrote it back", k, (unsigned long long)x));
        return o;
      }
      uint64_t w = probe.write_done;
      if (target >= 0) {
        // an APB write started in cycle c ends its access phase at the edge that starts c + 2
        while (h.cycle() + 2 < w + uint64_t(target)) h.tick();
        if (h.apb_write(reg::IRQ_STATUS, 0x2)) h.fail("IRQ_STATUS write refused");
        o.clear = int64_t(probe.clear_at) - int64_t(w);
      }
      h.tick(40);
      o.bit_after = (h.apb_rd(reg::IRQ_STATUS) & 2) != 0;
      o.b = probe.b_done ? int64_t(probe.b_done) - int64_t(w) : -1;
      o.rise = irq_seen ? int64_t(irq_rise) - int64_t(w) : -1;
      h.drain();
      o.ok = true;
      return o;
    };

    Outcome cal = round(0, -1);
    if (!cal.ok) return b.finish();
    if (!cal.bit_after || cal.rise < 0 || cal.b < 0) {
      h.fail("failed writeback without a clear: WB_ERROR or o_irq never set");
      return b.finish();
    }
    // o_irq may follow the bit by a cycle, so the sweep spans both readings of the rise
    std::string seen;
    bool met = false;
    int k = 1;
    for (int64_t target = std::max<int64_t>(3, cal.rise - 5); target <= cal.rise + 2; target++, k++) {
      Outcome o = round(k, int(target));
      if (!o.ok) break;
      if (o.b != cal.b) h.fail(fmt("round %d: memory's B came %lld cycles after the data, %lld in the first run", k,
                                   (long long)o.b, (long long)cal.b));
      bool lost = o.rise < 0 && !o.bit_after;
      if (lost)
        h.fail(fmt("WB_ERROR lost: the clear's access phase %lld cycles after the writeback data (bit seen set at %lld "
                   "without a clear), o_irq never rose and the bit reads 0",
                   (long long)o.clear, (long long)cal.rise));
      if (o.clear >= cal.rise - 1 && o.clear <= cal.rise) met = true;
      seen += fmt(" %lld:%s", (long long)o.clear, o.bit_after ? "set" : (lost ? "lost" : "cleared"));
    }
    if (!met) h.fail(fmt("the sweep never put the clear at the cycle the bit is set (%lld after the data)", (long long)cal.rise));
    note = fmt("B %lld and o_irq %lld cycles after the writeback data; clear offset:outcome%s", (long long)cal.b,
               (long long)cal.rise, seen.c_str());
    return b.finish();
  });
}
