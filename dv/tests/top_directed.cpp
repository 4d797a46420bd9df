#include <cstdio>
#include <map>

#include "traffic.h"

using namespace cht;

namespace {

// counts downstream reads and writes per line
struct DownstreamLog : Observer {
  std::map<uint64_t, int> reads, writes;
  std::map<uint64_t, uint64_t> last_aw_cycle;
  Harness& h;
  explicit DownstreamLog(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override {
    reads.clear();
    writes.clear();
  }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override { reads[addr >> 6]++; }
  void on_dn_aw(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    writes[addr >> 6]++;
    last_aw_cycle[addr >> 6] = h.cycle();
  }
};

std::string fmt(const char* f, unsigned long long a, unsigned long long b = 0, unsigned long long c = 0) {
  char buf[256];
  snprintf(buf, sizeof buf, f, a, b, c);
  return buf;
}

// a line, never requested, whose candidate set in the bank of x is x's set
uint64_t conflict_line(Bench& b, uint64_t x, uint64_t seed_line) {
  int bank, set, way;
  if (!b.m.locate(x, bank, set, way)) {
    b.h.fail(fmt("line %011llx is not in the arrays", x));
    return seed_line;
  }
  const SaltSet& ss = b.m.salts().current();
  for (uint64_t y = seed_line;; y++)
    if (y != x && !b.m.touched(y) && candidate_set(y, unsigned(bank), ss, b.m.geometry()) == uint32_t(set)) return y;
}

// domain d may hold one line only, so its next miss that shares the set evicts it
void cap_one(Harness& h, int d) {
  if (h.apb_write(reg::dom(d, reg::OCC_CAP), 1)) h.fail("OCC_CAP write refused");
}

int scaled_count(const TestContext& ctx, int n) { return std::max(1, int(n * ctx.scale)); }

std::vector<uint32_t> full_strobes() { return {0xFFFFFFFFu, 0xFFFFFFFFu}; }

}  // namespace

CHT_TEST(illegal) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r = h.add_requester(0, 255, 0, 16);
  b.start();
  struct Case {
    const char* name;
    uint64_t addr;
    uint8_t dom, len, size, burst;
  };
  uint64_t a = 0x5000ull << 6;
  int top_dom = h.cfg.domains;
  std::vector<Case> cases = {
      {"fixed", a, 0, 0, 5, BURST_FIXED},        {"fixed two beats", a, 0, 1, 5, BURST_FIXED},
      {"wrap one beat", a, 0, 0, 5, BURST_WRAP}, {"len 2", a, 0, 2, 5, BURST_INCR},
      {"len 3 wrap", a, 0, 3, 5, BURST_WRAP},    {"len 255", a, 0, 255, 5, BURST_INCR},
      {"len 1 size 4", a, 0, 1, 4, BURST_INCR},  {"len 1 size 0", a, 0, 1, 0, BURST_INCR},
      {"wrap size 3", a, 0, 1, 3, BURST_WRAP},   {"incr upper half", a + 32, 0, 1, 5, BURST_INCR},
      {"wrap unaligned", a + 8, 0, 1, 5, BURST_WRAP},
      {"size 6", a, 0, 0, 6, BURST_INCR},        {"reserved burst", a, 0, 1, 5, BURST_RSVD},
      {"domain DOMAINS", a, uint8_t(top_dom), 1, 5, BURST_INCR},
      {"domain 15", a, 15, 0, 2, BURST_INCR},
  };
  auto issue = [&](const Case& c, uint8_t id, bool write) {
    Txn* keep = nullptr;
    (void)keep;
    if (write) {
      std::vector<Beat> d(size_t(c.len) + 1);
      for (auto& x : d) x = b.random_beat();
      r.issue_write(c.addr, id, c.dom, d, std::vector<uint32_t>(size_t(c.len) + 1, 0xFFFFFFFFu), c.len, c.size, c.burst);
    } else {
      r.issue_read(c.addr, id, c.dom, c.len, c.size, c.burst);
    }
  };

  // alone: SLVERR (checked by the model) and nothing downstream
  for (bool write : {false, true})
    for (auto& c : cases) {
      uint64_t reads = h.dram.stats().reads, writes = h.dram.stats().writes;
      issue(c, 0x21, write);
      h.drain();
      if (h.dram.stats().reads != reads || h.dram.stats().writes != writes)
        h.fail(std::string("erroneous request reached memory: ") + c.name);
    }

  // behind a same-ID miss on slow memory: the error response must wait for the miss
  h.dram.knobs.read_lat_min = 400;
  h.dram.knobs.read_lat_max = 500;
  uint64_t line = 0x9000;
  for (bool write : {false, true})
    for (auto& c : cases) {
      uint8_t id = uint8_t(0x40 + (line & 0xF));
      if (write) {
        std::vector<Beat> d = {b.random_beat(), b.random_beat()};
        r.issue_write(line << 6, id, 1, d, {0x0F0F0F0Fu, 0xF0u});
      } else {
        r.read_line(line, id, 1);
      }
      h.tick(5);
      issue(c, id, write);
      // and one with the same low ID bits from another domain
      issue(c, uint8_t(id + 0x10), write);
      line += 0x101;
    }
  return b.finish();
}

CHT_TEST(exclusive) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r = h.add_requester(0, 15, 0, 8);
  b.start();
  Line d = b.random_line();
  Txn w = blocking_write(h, r, 0x7700ull << 6, 1, 0, Bench::beats_of(d), full_strobes(), 1, 5, BURST_INCR, true);
  Txn rd = blocking_read(h, r, 0x7700ull << 6, 2, 0, 1, 5, BURST_INCR, true);
  Txn rm = blocking_read(h, r, 0x7701ull << 6, 3, 1, 0, 3, BURST_INCR, true);
  Txn wm = blocking_write(h, r, (0x7702ull << 6) + 32, 4, 2, {b.random_beat()}, {0xFF00FF00u}, 0, 5, BURST_INCR, true);
  for (const Txn* t : {&w, &rd, &rm, &wm})
    for (auto resp : t->resp)
      if (resp != RESP_OKAY) h.fail(fmt("exclusive request serial %llu answered %llu, expected OKAY", t->serial, resp));
  return b.finish();
}

CHT_TEST(rd_error) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r0 = h.add_requester(0, 15, 0, 8);
  Requester& r1 = h.add_requester(16, 31, 1, 8);
  b.start();
  h.dram.knobs.read_lat_min = 100;
  h.dram.knobs.read_lat_max = 150;
  for (int k = 0; k < 4; k++) {
    uint64_t x = 0xA000 + uint64_t(k) * 0x333;
    h.dram.inject_read_error(x, k & 1 ? RESP_DECERR : RESP_SLVERR, k >> 1);
    Txn first;
    bool done = false;
    r0.read_line(x, 1, 0, [&](const Txn& t) {
      first = t;
      done = true;
    });
    h.tick(3);
    // targets that join the failing fill: a partial write and a read from another domain
    r1.issue_write((x << 6) + 32, 17, 1, {b.random_beat()}, {0x00FF00FFu}, 0, 5);
    r1.read_line(x, 18, 1);
    h.run_until([&] { return done; }, 10000);
    for (auto resp : first.resp)
      if (resp != RESP_SLVERR) h.fail(fmt("read of line %011llx whose fill failed answered %llu, expected SLVERR", x, resp));
    h.drain();
    // the line was not installed: the next read goes to memory and succeeds
    uint64_t reads = h.dram.stats().reads;
    Txn again = blocking_read(h, r0, x << 6, 2, 0);
    if (again.resp.size() != 2 || again.resp[0] != RESP_OKAY || again.resp[1] != RESP_OKAY)
      h.fail(fmt("read of line %011llx after the failed fill not OKAY", x));
    if (h.dram.stats().reads != reads + 1) h.fail(fmt("line %011llx read from memory %llu times after the failed fill", x, h.dram.stats().reads - reads));
  }
  return b.finish();
}

CHT_TEST(wb_error) {
  Bench b(ctx);
  Harness& h = b.h;
  int doms = std::min(3, h.cfg.domains);
  std::vector<Requester*> rq;
  for (int d = 0; d < doms; d++) rq.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 8));
  b.start();
  if (h.apb_rd(reg::IRQ_STATUS) != 0 || h.irq()) h.fail("IRQ_STATUS or o_irq set after reset");
  h.apb_write(reg::IRQ_ENABLE, 0x2);
  for (int d = 0; d < doms; d++) cap_one(h, d);

  // a dirty line of domain d evicted into a failing writeback
  auto fail_writeback = [&](int d, uint64_t x) {
    Requester& r = *rq[size_t(d)];
    blocking_write(h, r, x << 6, uint8_t(16 * d), uint8_t(d), Bench::beats_of(b.random_line()), full_strobes());
    h.drain();
    h.dram.inject_write_error(x, d == 1 ? RESP_DECERR : RESP_SLVERR);
    uint64_t y = conflict_line(b, x, 0x3000000 + uint64_t(d) * 0x10000);
    uint64_t werr = h.dram.stats().write_errors;
    blocking_read(h, r, y << 6, uint8_t(16 * d + 1), uint8_t(d));
    h.drain();
    if (h.dram.stats().write_errors != werr + 1) h.fail(fmt("eviction of dirty line %011llx did not write it back", x));
  };

  uint64_t x0 = 0x11000, x1 = 0x22000, x2 = 0x33000;
  fail_writeback(0, x0);
  uint32_t st = h.apb_rd(reg::IRQ_STATUS);
  uint64_t cap = uint64_t(h.apb_rd(reg::WB_ERR_ADDR_LO)) | (uint64_t(h.apb_rd(reg::WB_ERR_ADDR_HI) & 0xFFFF) << 32);
  if (!(st & 2)) h.fail("IRQ_STATUS.WB_ERROR clear after a failed writeback");
  if (cap != x0 << 6) h.fail(fmt("WB_ERR_ADDR %012llx, expected %012llx", cap, x0 << 6));
  if (!h.irq()) h.fail("o_irq low with WB_ERROR set and enabled");
  // the data is lost: memory keeps its old value (the model expects it)
  blocking_read(h, *rq[0], x0 << 6, 3, 0);

  // a second error keeps the first address
  if (doms > 1) {
    fail_writeback(1, x1);
    cap = uint64_t(h.apb_rd(reg::WB_ERR_ADDR_LO)) | (uint64_t(h.apb_rd(reg::WB_ERR_ADDR_HI) & 0xFFFF) << 32);
    if (cap != x0 << 6) h.fail(fmt("WB_ERR_ADDR %012llx after a second error, expected the first %012llx", cap, x0 << 6));
  }
  h.apb_write(reg::IRQ_ENABLE, 0);
  h.tick(2);
  if (h.irq()) h.fail("o_irq high with IRQ_ENABLE 0");
  h.apb_write(reg::IRQ_ENABLE, 0x2);
  if (h.apb_write(reg::IRQ_STATUS, 0x2)) h.fail("IRQ_STATUS write refused");
  h.tick(2);
  if (h.apb_rd(reg::IRQ_STATUS) & 2) h.fail("WB_ERROR not cleared by writing 1");
  if (h.irq()) h.fail("o_irq high after WB_ERROR cleared");

  // after the clear the next error is captured
  if (doms > 2) {
    fail_writeback(2, x2);
    cap = uint64_t(h.apb_rd(reg::WB_ERR_ADDR_LO)) | (uint64_t(h.apb_rd(reg::WB_ERR_ADDR_HI) & 0xFFFF) << 32);
    if (cap != x2 << 6) h.fail(fmt("WB_ERR_ADDR %012llx after the clear, expected %012llx", cap, x2 << 6));
    if (!h.irq()) h.fail("o_irq low after a new writeback error");
  }
  return b.finish();
}

CHT_TEST(reset_first_cycle) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r = h.add_requester(0, 31, 0, 8);
  for (int round = 0; round < 3; round++) {
    h.reset(round + 1);
    // APB works from the first cycle after reset; AXI requests are valid from it on
    r.write_line(0x6000 + uint64_t(round), 1, 0, b.random_line());
    r.read_line(0x6100 + uint64_t(round), 2, 0);
    r.read_line(0x6000 + uint64_t(round), 3, 1);
    uint32_t id = 0;
    if (h.apb_read(reg::ID, id) || id != 0x43484C01u) h.fail(fmt("ID read in the first cycle after reset: %08llx", id));
    h.wait_init();
    h.drain();
    // and in mid-traffic
    TrafficKnobs k;
    k.total = 300;
    Traffic t(b, k);
    for (int i = 0; i < 500; i++) {
      t.step();
      h.tick();
    }
    t.forget_outstanding();
  }
  h.reset(2);
  r.read_line(0x6000, 4, 0);
  r.issue_write(0x6001ull << 6, 5, 1, {b.random_beat()}, {0xFFu}, 0, 5);
  h.wait_init();
  return b.finish();
}

CHT_TEST(same_id_domains) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r0 = h.add_requester(0, 15, 0, 8);
  b.start();
  for (int k = 0; k < 8; k++) {
    uint64_t hit = 0x8000 + uint64_t(k), miss = 0x18000 + uint64_t(k) * 7;
    blocking_read(h, r0, hit << 6, 9, 0);
    h.dram.knobs.read_lat_min = 300;
    h.dram.knobs.read_lat_max = 400;
    uint8_t id = uint8_t(3 + k);
    bool write = k & 1;
    uint64_t t_miss = 0, t_hit = 0;
    if (write) {
      r0.issue_write(miss << 6, id, 0, {b.random_beat(), b.random_beat()}, {0xF0F0F0F0u, 0x0F0F0F0Fu}, 1, 5, BURST_INCR,
                     false, [&](const Txn& t) { t_miss = t.done_cycle; });
      r0.issue_write(hit << 6, id, 1, {b.random_beat(), b.random_beat()}, {0xFFu, 0xFF00u}, 1, 5, BURST_INCR, false,
                     [&](const Txn& t) { t_hit = t.done_cycle; });
    } else {
      r0.read_line(miss, id, 0, [&](const Txn& t) { t_miss = t.done_cycle; });
      // one requester keeps the two in AXI order
      r0.read_line(hit, id, 1, [&](const Txn& t) { t_hit = t.done_cycle; });
    }
    h.drain();
    if (!(t_miss && t_hit && t_miss < t_hit))
      h.fail(fmt("same ID %llu across domains: miss done at %llu, hit done at %llu", id, t_miss, t_hit));
    h.dram.knobs.read_lat_min = 20;
    h.dram.knobs.read_lat_max = 60;
  }
  return b.finish();
}

CHT_TEST(id_order) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r = h.add_requester(0, 255, 0, 32);
  b.start();
  // warm the hit lines
  for (int i = 0; i < 16; i++) r.read_line(0xB000 + uint64_t(i), uint8_t(i), 0);
  h.drain();
  h.dram.knobs.read_lat_min = 50;
  h.dram.knobs.read_lat_max = 400;
  h.dram.knobs.out_of_order = true;
  std::vector<uint64_t> done;
  for (int round = 0; round < 6; round++) {
    done.clear();
    std::vector<uint64_t> serial;
    for (int i = 0; i < 12; i++) {
      bool hit = (i % 3) != 0;
      uint64_t line = hit ? 0xB000 + uint64_t((i + round) % 16) : 0x2B000 + uint64_t(round * 64 + i);
      // one ID, and IDs sharing its low four bits
      uint8_t id = uint8_t(0x07 + 0x10 * (i % (round < 3 ? 1 : 4)));
      bool write = (i + round) % 4 == 1;
      auto cb = [&](const Txn& t) { done.push_back(t.serial); };
      if (write)
        serial.push_back(r.issue_write((line << 6) + 32 * uint64_t(i & 1), id, 0, {b.random_beat()}, {0x0FF0u}, 0, 5,
                                       BURST_INCR, false, cb));
      else
        serial.push_back(r.issue_read((line << 6) + 32 * uint64_t(i & 1), id, 0, uint8_t(i & 1 ? 0 : 1), 5, BURST_INCR,
                                      false, cb));
    }
    h.drain();
    // per direction the order must be issue order (the model checks each bucket too)
    if (done.size() != serial.size()) h.fail("id_order: not every request completed");
  }
  return b.finish();
}

CHT_TEST(same_line_domains) {
  Bench b(ctx);
  Harness& h = b.h;
  int doms = std::min(4, h.cfg.domains);
  std::vector<Requester*> rq;
  for (int d = 0; d < doms; d++) rq.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 8));
  DownstreamLog log(h);
  b.start();
  h.dram.knobs.read_lat_min = 80;
  h.dram.knobs.read_lat_max = 200;
  for (int k = 0; k < 24; k++) {
    uint64_t x = 0xC0000 + uint64_t(k) * 0x111;
    // every domain misses on x in the same few cycles: reads and partial writes
    for (int d = 0; d < doms; d++) {
      Requester& r = *rq[size_t(d)];
      if ((k + d) % 3 == 1)
        r.issue_write((x << 6) + 32 * uint64_t(d & 1), uint8_t(16 * d + k % 16), uint8_t(d), {b.random_beat()},
                      {uint32_t(0xFu << (4 * d))}, 0, 5);
      else
        r.read_line(x, uint8_t(16 * d + k % 16), uint8_t(d));
    }
    h.drain();
    if (log.reads[x] != 1) h.fail(fmt("line %011llx read from memory %llu times for one miss", x, log.reads[x]));
  }
  return b.finish();
}

CHT_TEST(dirty_in_wb) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r1 = h.add_requester(16, 31, 1, 8);
  Requester& r0 = h.add_requester(0, 15, 0, 8);
  DownstreamLog log(h);
  b.start();
  cap_one(h, 1);
  for (int k = 0; k < 6; k++) {
    uint64_t x = 0xD0000 + uint64_t(k) * 0x77;
    // dirty x, partially written after a fill or wholly written
    if (k & 1)
      blocking_write(h, r1, x << 6, 17, 1, Bench::beats_of(b.random_line()), full_strobes());
    else
      blocking_write(h, r1, (x << 6) + 32, 17, 1, {b.random_beat()}, {0x00FFFF00u}, 0, 5);
    h.drain();
    uint64_t y = conflict_line(b, x, 0x4000000 + uint64_t(k) * 0x1000);
    h.dram.knobs.write_lat_min = 1500;
    h.dram.knobs.write_lat_max = 2000;
    int writes = log.writes[x];
    r1.read_line(y, 18, 1);
    // read x as soon as its writeback leaves
    if (!h.run_until([&] { return log.writes[x] > writes; }, 5000)) h.fail(fmt("dirty line %011llx not written back", x));
    if (k % 3 == 2)
      r0.issue_read((x << 6) + 32, 2, 0, 0, 4);
    else
      r0.read_line(x, 1, 0);
    r1.read_line(x, 19, 1);
    h.drain();
    h.dram.knobs.write_lat_min = 10;
    h.dram.knobs.write_lat_max = 40;
    // the domain now holds y or x; start the next round from an empty domain
    h.reset(2);
    h.wait_init();
    cap_one(h, 1);
  }
  return b.finish();
}

CHT_TEST(evict_full_write) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r1 = h.add_requester(16, 31, 1, 8);
  Requester& r2 = h.add_requester(32, 47, 2, 8);
  DownstreamLog log(h);
  b.start();
  for (int k = 0; k < 6; k++) {
    cap_one(h, 1);
    cap_one(h, 2);
    uint64_t x = 0xE0000 + uint64_t(k) * 0x99;
    blocking_write(h, r1, (x << 6) + 7, 17, 1, {b.random_beat(), b.random_beat()}, {0xFFFF0000u, 0x0000FFFFu});
    h.drain();
    uint64_t y1 = conflict_line(b, x, 0x5000000 + uint64_t(k) * 0x1000);
    // memory answers writes out of order, the first one late
    h.dram.knobs.write_lat_min = 800;
    h.dram.knobs.write_lat_max = 1200;
    int w0 = log.writes[x];
    r1.read_line(y1, 18, 1);
    h.run_until([&] { return log.writes[x] > w0; }, 5000);
    h.dram.knobs.write_lat_min = 5;
    h.dram.knobs.write_lat_max = 20;
    // full-line write allocates without reading memory while the first writeback waits
    Line second = b.random_line();
    int reads_x = log.reads[x];
    blocking_write(h, r2, x << 6, 33, 2, Bench::beats_of(second), full_strobes(), 1, 5, BURST_INCR, false, 20000);
    if (log.reads[x] != reads_x) h.fail(fmt("full-line write of %011llx read memory", x));
    h.tick(20);
    int bank, set, way;
    if (b.m.locate(x, bank, set, way)) {
      uint64_t y2 = conflict_line(b, x, 0x6000000 + uint64_t(k) * 0x1000);
      r2.read_line(y2, 34, 2);
    }
    h.drain();
    if (log.writes[x] < w0 + 2) h.fail(fmt("line %011llx written back %llu times, expected two", x, log.writes[x] - w0));
    // memory ends with the second line
    if (h.dram.peek(x) != second) h.fail(fmt("memory holds a stale copy of line %011llx after both writebacks", x));
    blocking_read(h, r1, x << 6, 20, 1);
    h.drain();
    h.reset(2);
    h.wait_init();
  }
  return b.finish();
}

CHT_TEST(nonalloc_write_read) {
  Bench b(ctx);
  Harness& h = b.h;
  int d = std::min(3, h.cfg.domains - 1);
  Requester& rn = h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 8);
  Requester& r0 = h.add_requester(0, 15, 0, 8);
  DownstreamLog log(h);
  b.start();
  h.apb_write(reg::dom(d, reg::WAY_MASK), 0);
  h.dram.knobs.write_lat_min = 600;
  h.dram.knobs.write_lat_max = 900;
  for (int k = 0; k < 12; k++) {
    uint64_t x = 0xF0000 + uint64_t(k) * 0x55;
    bool done = false;
    rn.issue_write((x << 6) + 32 * uint64_t(k & 1), uint8_t(16 * d + 1), uint8_t(d), {b.random_beat()},
                   {0x3C3C3C3Cu}, 0, 5, BURST_INCR, false, [&](const Txn&) { done = true; });
    if (k % 3 == 0) {
      // at once, still racing with the write: either order is allowed
      r0.read_line(x, 2, 0);
    }
    h.run_until([&] { return done; }, 10000);
    // after the B: the read must see the write although memory has not answered it
    if (k % 2)
      rn.read_line(x, uint8_t(16 * d + 2), uint8_t(d));
    else
      r0.read_line(x, 3, 0);
    h.drain();
    // a racing read of domain 0 may install the line first, and the write then hits it
    if (k % 3 != 0 && log.writes[x] < 1) h.fail(fmt("non-allocating write of %011llx never reached memory", x));
  }
  int bank, set, way;
  for (int k = 0; k < 12; k++) {
    uint64_t x = 0xF0000 + uint64_t(k) * 0x55;
    if (k % 2 && k % 3 != 0 && b.m.locate(x, bank, set, way))
      h.fail(fmt("line %011llx of a domain without ways was installed", x));
  }
  return b.finish();
}

CHT_TEST(race) {
  Bench b(ctx);
  Harness& h = b.h;
  std::vector<Requester*> rq;
  for (int i = 0; i < 4; i++) rq.push_back(&h.add_requester(uint8_t(16 * i), uint8_t(16 * i + 15), uint8_t(i % h.cfg.domains), 8));
  b.start();
  h.dram.knobs.read_lat_min = 5;
  h.dram.knobs.read_lat_max = 200;
  for (int k = 0; k < scaled_count(ctx, 200); k++) {
    uint64_t x = 0x123000 + uint64_t(k % 16);
    // writes from different buckets with overlapping strobes, reads in between
    for (int i = 0; i < 4; i++) {
      Requester& r = *rq[size_t(i)];
      uint8_t id = uint8_t(16 * i + ((k + i) % 16));
      if ((k + i) % 2)
        r.issue_write(x << 6, id, r.domain(), {b.random_beat(), b.random_beat()}, {uint32_t(h.rng()), uint32_t(h.rng())});
      else
        r.issue_read((x << 6) + 32 * uint64_t(i & 1), id, r.domain(), 0, 5);
    }
    h.tick(int(h.rand_range(0, 30)));
  }
  return b.finish();
}

// same-line races while the lines are evicted and fetched again
CHT_TEST(race_evict) {
  Bench b(ctx);
  Harness& h = b.h;
  std::vector<Requester*> rq;
  for (int i = 0; i < 4; i++) rq.push_back(&h.add_requester(uint8_t(16 * i), uint8_t(16 * i + 15), uint8_t(i % h.cfg.domains), 8));
  b.start();
  for (int d = 0; d < std::min(4, h.cfg.domains); d++) h.apb_write(reg::dom(d, reg::OCC_CAP), 4);
  h.dram.knobs.read_lat_min = 5;
  h.dram.knobs.read_lat_max = 150;
  h.dram.knobs.write_lat_min = 5;
  h.dram.knobs.write_lat_max = 300;
  for (int k = 0; k < scaled_count(ctx, 400); k++) {
    uint64_t x = 0x223000 + uint64_t(h.rand_range(0, 63)) * 0x40;
    for (int i = 0; i < 4; i++) {
      Requester& r = *rq[size_t(i)];
      uint8_t id = uint8_t(16 * i + ((k + i) % 16));
      if (h.urand() < 0.5)
        r.issue_write(x << 6, id, r.domain(), {b.random_beat(), b.random_beat()},
                      {uint32_t(h.rng()), h.urand() < 0.3 ? 0xFFFFFFFFu : uint32_t(h.rng())});
      else
        r.read_line(x, id, r.domain());
    }
    h.tick(int(h.rand_range(0, 40)));
  }
  return b.finish();
}

CHT_TEST(model_selfcheck) {
  // the model must catch a read that differs from the flat memory
  Bench b(ctx);
  Harness& h = b.h;
  int d = std::min(3, h.cfg.domains - 1);
  Requester& r = h.add_requester(0, 15, uint8_t(d), 8);
  b.start();
  h.apb_write(reg::dom(d, reg::WAY_MASK), 0);
  uint64_t x = 0x777000;
  blocking_read(h, r, x << 6, 1, uint8_t(d));
  Line bad = h.dram.peek(x);
  bad[5] ^= 0x40;
  h.dram.poke(x, bad);
  int before = h.errors();
  blocking_read(h, r, x << 6, 1, uint8_t(d));
  int caught = h.errors() - before;
  if (caught != 1) {
    fprintf(stderr, "model_selfcheck: corrupted memory line gave %d errors, expected 1\n", caught);
    return h.errors() + 1;
  }
  fprintf(stderr, "model_selfcheck: the corrupted read was caught as expected\n");
  return h.errors() - caught;
}

// zero salt_left words and a zero seed are drawn again; a half-zero salt_left is used
CHT_TEST(trng_zero) {
  Bench b(ctx);
  Harness& h = b.h;
  for (int i = 0; i < 4; i++) h.add_requester(uint8_t(16 * i), uint8_t(16 * i + 15), uint8_t(i % h.cfg.domains), 8);
  size_t seed_pos = 2 + 3 * size_t(h.cfg.r) + 2;  // after the discarded pair and bank 0's extra pair
  const std::vector<std::set<size_t>> patterns = {
      {0, 1},                                 // salt_left[0] zero: drawn again
      {0, 4, 5},                              // low word zero only, then bank 1's salt_left zero
      {size_t(3 * h.cfg.r), size_t(3 * h.cfg.r + 1)},  // seed zero twice
      {0, 1, seed_pos},
  };
  for (size_t p = 0; p < patterns.size(); p++) {
    h.trng.force_zero_at(patterns[p]);
    h.trng.valid_prob = p == 1 ? 0.05 : 0.7;  // a slow TRNG delays initialization only
    h.reset(3);
    h.wait_init();
    TrafficKnobs k;
    k.total = scaled_count(ctx, 1500);
    k.pool_lines = 6000;
    Traffic t(b, k);
    h.apb_write(reg::dom(1 % h.cfg.domains, reg::WAY_MASK), 0x1);
    t.run();
    h.drain();
    b.m.scan_arrays();
    if (b.m.salts().words_used() > h.trng.log().size()) h.fail("model used more TRNG words than were drawn");
  }
  h.trng.force_zero_at({});
  return b.finish();
}

// power-up from random state, reset held for one to three cycles, then traffic
CHT_TEST(reset_short) {
  int errors = 0;
  for (int cycles = 1; cycles <= 3; cycles++)
    for (uint64_t s = 0; s < 8; s++) {
      TestContext c = ctx;
      c.seed = ctx.seed * 1000 + s;
      Bench b(c);
      Harness& h = b.h;
      Requester& r = h.add_requester(0, 15, 0, 8);
      try {
        h.reset(cycles);
        r.read_line(0x9100 + s, 1, 0);
        r.write_line(0x9200 + s, 2, 1, b.random_line());
        h.wait_init();
        TrafficKnobs k;
        k.total = 200;
        Traffic t(b, k);
        t.run();
        b.finish();
      } catch (const std::exception& e) {
        fprintf(stderr, "reset_short: reset of %d cycles, seed %llu: stopped (%s)\n", cycles,
                (unsigned long long)c.seed, e.what());
      }
      errors += h.errors();
    }
  return errors;
}

// with disjoint way masks a thrashing domain never evicts another domain's lines
CHT_TEST(disjoint_masks) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r0 = h.add_requester(0, 15, 0, 8);
  Requester& r1 = h.add_requester(16, 31, 1, 16);
  b.start();
  uint32_t half = (1u << (h.cfg.ways / 2)) - 1;
  h.apb_write(reg::dom(0, reg::WAY_MASK), half);
  h.apb_write(reg::dom(1, reg::WAY_MASK), half << (h.cfg.ways / 2));
  std::vector<uint64_t> own;
  for (int i = 0; i < 64; i++) own.push_back(0x300000 + uint64_t(i) * 0x2F);
  for (auto l : own) {
    if (l & 1)
      r0.write_line(l, uint8_t(l & 15), 0, b.random_line());
    else
      r0.read_line(l, uint8_t(l & 15), 0);
  }
  h.drain();
  int bank, set, way;
  for (auto l : own)
    if (!b.m.locate(l, bank, set, way)) h.fail(fmt("line %011llx of domain 0 not installed", l));
  uint64_t thrash = uint64_t(h.cfg.r) * uint64_t(h.cfg.sets) * uint64_t(h.cfg.ways);
  int n = scaled_count(ctx, int(std::min<uint64_t>(thrash, 40000)));
  for (int i = 0; i < n; i++) {
    uint64_t l = 0x1000000 + uint64_t(i);
    if (i % 4 == 0)
      r1.write_line(l, uint8_t(16 + (i & 15)), 1, b.random_line());
    else
      r1.read_line(l, uint8_t(16 + (i & 15)), 1);
    while (r1.queued() > 4) h.tick();
  }
  h.drain();
  for (auto l : own)
    if (!b.m.locate(l, bank, set, way)) h.fail(fmt("line %011llx of domain 0 evicted by domain 1's traffic", l));
  for (auto l : own) r0.read_line(l, uint8_t(l & 15), 0);
  return b.finish();
}
