#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vcht_llc.h"
#include "bench.h"
#include "test_util.h"
#include "verilated.h"

using namespace cht;

namespace {

HarnessOptions quick_watchdog() {
  HarnessOptions o;
  o.stall_limit = 20000;
  o.max_cycles = 2'000'000;
  return o;
}

Line line_from_read(const Txn& t) {
  Line l{};
  if (t.rdata.size() == 2) {
    std::memcpy(l.data(), t.rdata[0].data(), 32);
    std::memcpy(l.data() + 32, t.rdata[1].data(), 32);
  }
  return l;
}

// bytes of a line after a write of the given beats; beat k covers line half `first_half + k`
Line merge_beats(Line base, const std::vector<Beat>& data, const std::vector<uint32_t>& strb, int first_half) {
  for (size_t k = 0; k < data.size(); k++) {
    size_t half = size_t(first_half) + k;
    for (int i = 0; i < 32; i++)
      if ((strb[k] >> i) & 1) base[half * 32 + size_t(i)] = data[k][size_t(i)];
  }
  return base;
}

int first_difference(const Line& a, const Line& b) {
  for (int i = 0; i < LINE_BYTES; i++)
    if (a[size_t(i)] != b[size_t(i)]) return i;
  return -1;
}

// Downstream view of one line. While armed and stale (the latest data of the line is not in
// memory), a downstream AR of the line is a read of stale memory. A writeback carrying the
// latest data clears the stale state when its B arrives.
struct LineWatch : Observer {
  Harness& h;
  uint64_t line;
  bool armed = false;
  bool stale = false;
  Line latest{};
  int ars = 0, aws = 0, bs = 0;
  uint64_t first_ar = 0, first_aw = 0, first_b = 0, read_done = 0;
  std::map<uint8_t, bool> carries_latest;  // by AWID

  LineWatch(Harness& hh, uint64_t l) : h(hh), line(l) { h.add_observer(this); }
  void arm(const Line& data) {
    armed = true;
    stale = true;
    latest = data;
  }
  void on_reset() override {
    armed = stale = false;
    ars = aws = bs = 0;
    first_ar = first_aw = first_b = read_done = 0;
    carries_latest.clear();
  }
  void on_dn_read_done(uint8_t, uint64_t l, const Line&, uint8_t) override {
    if (l == line && !read_done) read_done = h.cycle();
  }
  void on_dn_ar(uint8_t id, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    if (line_of(addr) != line) return;
    ars++;
    if (!first_ar) first_ar = h.cycle();
    if (armed && stale)
      h.fail(fmt("downstream AR (ARID %u) of line %011llx before the B of the writeback of its latest data", id,
                 (unsigned long long)line));
  }
  void on_dn_aw(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    if (line_of(addr) != line) return;
    aws++;
    if (!first_aw) first_aw = h.cycle();
  }
  void on_dn_write(uint8_t id, uint64_t l, const Line& data, bool) override {
    if (l != line) return;
    bool same = data == latest;
    carries_latest[id] = same;
    if (armed && stale && !same)
      h.fail(fmt("writeback of line %011llx differs from the latest data at byte %d", (unsigned long long)line,
                 first_difference(data, latest)));
  }
  void on_dn_b(uint8_t id, uint64_t l, uint8_t resp) override {
    if (l != line) return;
    bs++;
    if (!first_b) first_b = h.cycle();
    if (armed && resp == RESP_OKAY && carries_latest[id]) stale = false;
  }
};

// one read or write with its completion
struct Tracked {
  std::shared_ptr<Txn> txn = std::make_shared<Txn>();
  std::shared_ptr<bool> done = std::make_shared<bool>(false);
  TxnCallback callback(std::function<void(const Txn&)> then = nullptr) {
    auto t = txn;
    auto d = done;
    return [t, d, then](const Txn& x) {
      *t = x;
      *d = true;
      if (then) then(x);
    };
  }
};

// response checks shared by every case
void expect_okay(Harness& h, const Tracked& t, const char* what) {
  if (!*t.done) {
    h.fail(fmt("%s never responded", what));
    return;
  }
  for (auto r : t.txn->resp)
    if (r != RESP_OKAY) {
      h.fail(fmt("%s answered with response %u, expected OKAY", what, r));
      return;
    }
}

void expect_line(Harness& h, const Tracked& t, const Line& want, const char* what) {
  expect_okay(h, t, what);
  if (!*t.done) return;
  if (t.txn->rdata.size() != 2) {
    h.fail(fmt("%s returned %zu beats, expected 2", what, t.txn->rdata.size()));
    return;
  }
  Line got = line_from_read(*t.txn);
  if (got != want) h.fail(fmt("%s data differs from the expected line at byte %d", what, first_difference(got, want)));
}

// runs one case per offset in a fresh bench and prints one line per offset
struct Sweep {
  const char* name;
  int runs = 0, failed = 0;
  std::vector<std::string> lines;
  explicit Sweep(const char* n) : name(n) {}

  template <typename Body>
  void run(const std::string& label, Body body) {
    ErrorTap tap;
    std::string info;
    int errors;
    try {
      errors = body(info);
    } catch (const std::exception& e) {
      errors = 1;
      info += fmt(" (stopped: %s)", e.what());
    }
    runs++;
    if (errors) failed++;
    lines.push_back(fmt("  %s: %s %s%s%s", label.c_str(), errors ? "FAIL" : "pass", info.c_str(),
                        errors ? " | first error: " : "", errors ? tap.first.c_str() : ""));
  }

  int verdict(const std::string& summary) {
    for (auto& l : lines) printf("%s\n", l.c_str());
    if (failed)
      printf("%s: FAIL: %d of %d runs failed; %s\n", name, failed, runs, summary.c_str());
    else
      printf("%s: PASS: %d runs; %s\n", name, runs, summary.c_str());
    fflush(stdout);
    return failed;
  }
};

uint32_t full_mask(const Harness& h) { return h.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h.cfg.ways) - 1u; }

bool idle_all(Harness& h) {
  for (int i = 0; i < h.num_requesters(); i++)
    if (!h.requester(i).idle()) return false;
  return true;
}

// a line away from the low addresses other tests use, different per run label
uint64_t pick_line(Harness& h, uint64_t region) {
  return (region << 20) + h.rand_range(0, (uint64_t(1) << 18) - 1);
}

// Stimulus A of the restore-pending case: a full-line write of a domain with an empty way
// mask is written back by FILL_BYPASS while six write hits keep the data command queue busy,
// and a read of the line by domain 0 follows the write's B after `delay` more cycles.
int nonalloc_run(const TestContext& ctx, int delay, bool& before_wb, std::string& info) {
  Bench b(ctx, quick_watchdog());
  Harness& h = b.h;
  Requester& rq = h.add_requester(0, 15, 0, 16);
  b.start();
  if (h.cfg.domains < 2) {
    h.fail("the case needs two domains");
    return h.errors();
  }
  h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 20;
  h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 200;
  if (h.apb_write(reg::dom(1, reg::WAY_MASK), 0)) h.fail("WAY_MASK[1] write refused");
  if (h.apb_rd(reg::dom(1, reg::WAY_MASK)) != 0) h.fail("WAY_MASK[1] does not read back as empty");
  if (h.apb_rd(reg::dom(0, reg::WAY_MASK)) != full_mask(h)) h.fail("WAY_MASK[0] is not full after reset");

  uint64_t x = pick_line(h, 1), y = pick_line(h, 2);
  LineWatch wx(h, x);

  // Y resident and owned by domain 0
  Tracked fill_y;
  rq.read_line(y, 5, 0, fill_y.callback());
  h.drain();
  Line y_value = h.dram.peek(y);
  expect_line(h, fill_y, y_value, "setup read of Y");
  b.m.scan_arrays(true);
  int bank, set, way;
  if (!b.m.locate(y, bank, set, way)) h.fail("Y is not resident after its read miss by domain 0");

  Line x_old = h.dram.peek(x);
  Line x_new = b.random_line();
  if (x_new == x_old) x_new[0] ^= 1;
  wx.arm(x_new);

  // step 1, then the six hits to Y right behind it on the same port
  Tracked write_x, read_x, later_x;
  std::vector<Tracked> y_writes(6);
  uint64_t read_at = 0;
  rq.write_line(x, 2, 1, x_new, write_x.callback([&](const Txn& t) { read_at = t.done_cycle + 1 + uint64_t(delay); }));
  for (auto& w : y_writes) {
    std::vector<Beat> data = {b.random_beat(), b.random_beat()};
    std::vector<uint32_t> strb = {uint32_t(h.rng()) | 1u, uint32_t(h.rng()) & 0x0F0F0F0Fu};
    y_value = merge_beats(y_value, data, strb, 0);
    rq.issue_write(y << 6, 5, 0, data, strb, 1, 5, BURST_INCR, false, w.callback());
  }

  // step 3 goes on AR in the cycle after the B plus the delay
  bool issued = false;
  h.add_hook([&] {
    if (issued || !*write_x.done || h.cycle() < read_at) return;
    issued = true;
    rq.read_line(x, 1, 0, read_x.callback());
  });
  h.run_until([&] { return *read_x.done || (issued && idle_all(h) && h.dram.idle()); }, 20000);
  h.drain();

  expect_okay(h, write_x, "write of X by domain 1");
  for (size_t i = 0; i < y_writes.size(); i++) expect_okay(h, y_writes[i], "write hit to Y");
  expect_line(h, read_x, x_new, "read of X after the B of its write");
  if (*read_x.done && read_x.txn->accept_cycle != write_x.txn->done_cycle + 1 + uint64_t(delay))
    info += fmt("AR accepted %llu cycles after the B, aimed at %d; ",
                (unsigned long long)(read_x.txn->accept_cycle - write_x.txn->done_cycle), 1 + delay);

  rq.read_line(x, 1, 0, later_x.callback());
  h.drain();
  expect_line(h, later_x, x_new, "later read of X");
  Tracked y_check;
  rq.read_line(y, 6, 0, y_check.callback());
  h.drain();
  expect_line(h, y_check, y_value, "read of Y after its six write hits");
  if (h.dram.peek(x) != x_new) h.fail("memory does not hold the write of X after its writeback");
  if (wx.aws == 0) h.fail("no writeback of X was seen for the write of a domain that cannot allocate");

  uint64_t b_at = wx.first_b;
  before_wb = *read_x.done && wx.aws && read_x.txn->accept_cycle < wx.first_aw;
  if (wx.ars)
    info += fmt("X writeback AW %+lld, B %+lld, first AR %+lld cycles from the read's AR",
                (long long)wx.first_aw - (long long)read_x.txn->accept_cycle,
                (long long)b_at - (long long)read_x.txn->accept_cycle,
                (long long)wx.first_ar - (long long)read_x.txn->accept_cycle);
  else
    info += fmt("no AR of X, writeback AW %+lld, B %+lld cycles from the read's AR",
                (long long)wx.first_aw - (long long)read_x.txn->accept_cycle,
                (long long)b_at - (long long)read_x.txn->accept_cycle);
  return b.finish();
}

// Stimulus B setup: line X dirty in epoch 0 at bank 0, set `want_set`, where the walk reaches it
// within a few tens of cycles after the flip. The bank of a FILL is the next draw of the
// candidate-choice LFSR, so clean fillers to other lines take the draws before the first
// one that gives bank 0.
struct WalkSetup {
  uint64_t x = 0;
  Line value{};
  int bank = -1, set = -1, fillers = 0;
};

bool walk_setup(Bench& b, Requester& rq, uint32_t want_set, WalkSetup& out) {
  Harness& h = b.h;
  const Geometry& g = b.m.geometry();
  const SaltSet& salts = b.m.salts().current();
  ChoiceLfsr lfsr;
  lfsr.load(salts.choice_seed);
  int fillers = 0;
  while (lfsr.draw(g) != 0) fillers++;
  if (fillers > 64) {
    h.fail("choice LFSR model gives no draw of bank 0 within 64 fills");
    return false;
  }
  out.fillers = fillers;
  for (int i = 0; i < fillers; i++) {
    Tracked r;
    uint64_t filler = pick_line(h, 3) + uint64_t(i) * 0x40;
    rq.read_line(filler, 2, 0, r.callback());
    h.drain();
    expect_line(h, r, h.dram.peek(filler), "filler read");
  }
  uint32_t set = want_set % g.sets;
  uint64_t tag = h.rand_range(1, g.tag_mask());
  out.x = restore_line(0, set, tag, salts, g);
  Line base = h.dram.peek(out.x);
  std::vector<Beat> data = {b.random_beat(), b.random_beat()};
  std::vector<uint32_t> strb = {uint32_t(h.rng()) | 1u, uint32_t(h.rng()) & 0xFFFF0000u};
  out.value = merge_beats(base, data, strb, 0);
  Tracked w;
  rq.issue_write(out.x << 6, 0, 0, data, strb, 1, 5, BURST_INCR, false, w.callback());
  h.drain();
  expect_okay(h, w, "partial write of X");
  b.m.scan_arrays(true);
  int way;
  if (!b.m.locate(out.x, out.bank, out.set, way)) {
    h.fail("X not cached after its partial write miss");
    return false;
  }
  if (!h.backdoor.ways(out.bank, out.set)[size_t(way)].dirty) h.fail("X cached clean after a partial write");
  if (out.bank != 0 || out.set != int(set))
    h.fail(fmt("X installed in bank %d set %d, the choice LFSR model gives bank 0 set %u", out.bank, out.set, set));
  return true;
}

// STATUS read; returns the cycle whose value the access phase sampled
uint64_t status_sample(Harness& h, uint32_t& status) {
  status = h.apb_rd(reg::STATUS);
  return h.cycle() - 1;
}

// epoch flip seen in STATUS.EPOCH, in cycles after the end of the CMD.REKEY write
struct Flip {
  int64_t last_old = -1, first_new = -1;
  int64_t aw = -1;  // X's writeback AW in a run without the read
};

struct WalkOutcome {
  bool responded = false;
  bool before_wb = false;  // the read was accepted before X's writeback AW
  bool wb = false, ar = false;
};

// With `measure`, polls STATUS from `phase` cycles after the CMD write and records the flip and
// X's writeback without a read. Otherwise sends the read of X `offset` cycles after the flip,
// which is `flip` cycles after the CMD write.
int walk_run(const TestContext& ctx, uint32_t want_set, Flip* measure, int phase, int64_t flip_after_cmd,
             int offset, WalkOutcome& out, std::string& info) {
  Bench b(ctx, quick_watchdog());
  Harness& h = b.h;
  Requester& rq = h.add_requester(0, 15, 0, 16);
  b.start();
  h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 20;
  h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 200;
  WalkSetup s;
  if (!walk_setup(b, rq, want_set, s)) return h.errors();
  LineWatch wx(h, s.x);
  wx.arm(s.value);

  if (h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY refused on an idle block");
  uint64_t cmd_done = h.cycle();
  Tracked read_x;
  if (measure) {
    h.tick(phase);
    for (int i = 0; i < 4000 && measure->first_new < 0; i++) {
      uint32_t st;
      uint64_t at = status_sample(h, st);
      if (st & 8)
        measure->first_new = int64_t(at - cmd_done);
      else
        measure->last_old = int64_t(at - cmd_done);
    }
    if (measure->first_new < 0) {
      h.fail("STATUS.EPOCH never flipped after CMD.REKEY");
      return h.errors();
    }
    h.run_until([&] { return wx.aws > 0; }, 20000);
    if (!wx.aws) h.fail("X's writeback never appeared during the walk");
    measure->aw = int64_t(wx.first_aw - cmd_done);
    info += fmt("%d fillers, X at bank %d set %d; STATUS.EPOCH 0 at CMD %+lld, 1 at CMD %+lld, X writeback AW at CMD %+lld",
                s.fillers, s.bank, s.set, (long long)measure->last_old, (long long)measure->first_new,
                (long long)measure->aw);
  } else {
    uint64_t flip = cmd_done + uint64_t(flip_after_cmd);
    uint64_t at = flip + uint64_t(offset);
    bool issued = false;
    h.add_hook([&] {
      if (issued || h.cycle() < at) return;
      issued = true;
      rq.read_line(s.x, 1, 0, read_x.callback());
    });
    h.run_until([&] { return *read_x.done; }, 20000);
    expect_line(h, read_x, s.value, "read of X during the walk");
    out.responded = *read_x.done;
    if (*read_x.done) {
      long long acc = (long long)read_x.txn->accept_cycle - (long long)flip;
      out.wb = wx.aws > 0;
      out.ar = wx.ars > 0;
      out.before_wb = out.wb && read_x.txn->accept_cycle < wx.first_aw;
      info += fmt("AR accepted at flip %+lld, ", acc);
      info += wx.aws ? fmt("X writeback AW at flip %+lld, ", (long long)wx.first_aw - (long long)flip)
                     : std::string("no writeback of X, ");
      info += wx.bs ? fmt("B at flip %+lld, ", (long long)wx.first_b - (long long)flip) : std::string();
      info += wx.ars ? fmt("AR of X at flip %+lld", (long long)wx.first_ar - (long long)flip)
                     : std::string("no AR of X");
    }
  }

  // the walk ends, then the line reads back unchanged
  for (int i = 0; i < 200000; i++)
    if (!(h.apb_rd(reg::STATUS) & 2)) break;
  if (h.apb_rd(reg::STATUS) & 2) h.fail("re-key did not finish");
  h.drain();
  Tracked later;
  rq.read_line(s.x, 1, 0, later.callback());
  h.drain();
  expect_line(h, later, s.value, "later read of X");
  return b.finish();
}

// Full-line write of X, then a read of X accepted `offset` cycles after the write's AW. An
// entry whose target 0 is a full-line write reads no memory, so the read joins it, waits on
// it or hits the installed line.
int fillq_full_run(const TestContext& ctx, int offset, int& got_new, std::string& info) {
  Bench b(ctx, quick_watchdog());
  Harness& h = b.h;
  Requester& rq = h.add_requester(0, 15, 0, 16);
  b.start();
  if (h.apb_rd(reg::dom(0, reg::WAY_MASK)) != full_mask(h)) h.fail("WAY_MASK[0] is not full after reset");
  uint64_t x = pick_line(h, 4);
  Line x_old = h.dram.peek(x), x_new = b.random_line();
  if (x_new == x_old) x_new[0] ^= 1;
  LineWatch wx(h, x);

  Tracked write_x, read_x, later;
  uint64_t start = h.cycle() + 2;
  bool write_sent = false, read_sent = false;
  h.add_hook([&] {
    if (!write_sent && h.cycle() >= start) {
      write_sent = true;
      rq.write_line(x, 3, 0, x_new, write_x.callback());
    }
    if (!read_sent && h.cycle() >= start + uint64_t(offset)) {
      read_sent = true;
      rq.read_line(x, 4, 0, read_x.callback());
    }
  });
  h.run_until([&] { return *write_x.done && *read_x.done; }, 20000);
  h.drain();

  expect_okay(h, write_x, "full-line write of X");
  expect_okay(h, read_x, "read of X");
  got_new = -1;
  if (*write_x.done && *read_x.done) {
    Line got = line_from_read(*read_x.txn);
    long long sep = (long long)read_x.txn->accept_cycle - (long long)write_x.txn->accept_cycle;
    if (sep != offset) info += fmt("AR accepted %lld cycles after the AW, aimed at %d; ", sep, offset);
    // A read accepted after the B follows the write. One accepted before it is outstanding with
    // the write, so either order is allowed, never a mix (interface.rst, section Ordering).
    if (read_x.txn->accept_cycle > write_x.txn->done_cycle && got != x_new)
      h.fail(fmt("read of X accepted after the write's B differs from the written line at byte %d",
                 first_difference(got, x_new)));
    else if (got != x_new && got != x_old)
      h.fail(fmt("read of X is neither the written line (byte %d differs) nor the old memory line (byte %d)",
                 first_difference(got, x_new), first_difference(got, x_old)));
    got_new = got == x_new ? 1 : 0;
    // a read ordered after the full-line write needs no memory read, one ordered before it one
    int want_ars = got_new ? 0 : 1;
    if (got == x_new || got == x_old) {
      if (wx.ars != want_ars)
        h.fail(fmt("%d downstream reads of X, expected %d for a read that returned the %s line", wx.ars, want_ars,
                   got_new ? "written" : "old"));
    }
    info += fmt("B at AW %+lld, R at AW %+lld, read returned the %s line", 
                (long long)write_x.txn->done_cycle - (long long)write_x.txn->accept_cycle,
                (long long)read_x.txn->done_cycle - (long long)write_x.txn->accept_cycle,
                got_new ? "written" : "old memory");
  }
  rq.read_line(x, 4, 0, later.callback());
  h.drain();
  expect_line(h, later, x_new, "later read of X");
  return b.finish();
}

// Read miss of X, then a write of one half of X accepted `offset` cycles after the last beat
// of the memory read. The read's memory read was issued before the write arrived, so the read
// decided first and returns memory data, and the line ends as memory data with the half merged.
int fillq_partial_run(const TestContext& ctx, int offset, int& actual, std::string& info) {
  Bench b(ctx, quick_watchdog());
  Harness& h = b.h;
  Requester& rq = h.add_requester(0, 15, 0, 16);
  b.start();
  if (h.apb_rd(reg::dom(0, reg::WAY_MASK)) != full_mask(h)) h.fail("WAY_MASK[0] is not full after reset");
  h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 20;
  uint64_t x = pick_line(h, 5);
  Line base = h.dram.peek(x);
  int half = offset & 1;
  Beat data = b.random_beat();
  Line merged = merge_beats(base, {data}, {0xFFFFFFFFu}, half);
  while (merged == base) {
    data = b.random_beat();
    merged = merge_beats(base, {data}, {0xFFFFFFFFu}, half);
  }
  LineWatch wx(h, x);

  Tracked read_x, write_x, later;
  rq.read_line(x, 3, 0, read_x.callback());
  // the last read beat comes 21 cycles after the AR with the fixed latency; a hook at cycle c
  // drives AW in cycle c
  bool write_sent = false;
  h.add_hook([&] {
    if (write_sent || !wx.ars || h.cycle() < wx.first_ar + 21 + uint64_t(offset)) return;
    write_sent = true;
    rq.issue_write((x << 6) | uint64_t(half * 32), 4, 0, {data}, {0xFFFFFFFFu}, 0, 5, BURST_INCR, false,
                   write_x.callback());
  });
  h.run_until([&] { return *write_x.done && *read_x.done; }, 20000);
  h.drain();

  expect_line(h, read_x, base, "read miss of X");
  expect_okay(h, write_x, "half-line write of X");
  actual = -100;
  if (*write_x.done && wx.read_done) {
    actual = int((long long)write_x.txn->accept_cycle - (long long)wx.read_done);
    if (actual != offset) info += fmt("AW accepted %d cycles after the last read beat, aimed at %d; ", actual, offset);
    info += fmt("half %d, read R done at read-beat %+lld, write B at %+lld", half,
                (long long)read_x.txn->done_cycle - (long long)wx.read_done,
                (long long)write_x.txn->done_cycle - (long long)wx.read_done);
  }
  rq.read_line(x, 5, 0, later.callback());
  h.drain();
  expect_line(h, later, merged, "later read of X");
  if (wx.ars != 1) h.fail(fmt("%d downstream reads of X, expected the one of the read miss", wx.ars));
  return b.finish();
}

}  // namespace

CHT_TEST(murphi_restore_pending_nonalloc) {
  Sweep sw("murphi_restore_pending_nonalloc");
  int window = 0;
  for (int delay = 0; delay <= 8; delay++) {
    bool before_wb = false;
    sw.run(fmt("B + 1 + %d", delay), [&](std::string& info) { return nonalloc_run(ctx, delay, before_wb, info); });
    if (before_wb) window++;
  }
  std::string summary = fmt("read of X sent 1 + (0 .. 8) cycles after the B of the non-allocating write, %d runs "
                            "with the read accepted before X's writeback AW",
                            window);
  if (window == 0) {
    sw.failed++;
    summary += "; no run accepted the read while the writeback was still queued";
  }
  return sw.verdict(summary);
}

CHT_TEST(murphi_restore_pending_walk) {
  Sweep sw("murphi_restore_pending_walk");
  const uint32_t want_set = 4;
  Flip flips[2];
  WalkOutcome none;
  for (int phase = 0; phase < 2; phase++)
    sw.run(fmt("no read, STATUS polled from CMD %+d", phase), [&](std::string& info) {
      return walk_run(ctx, want_set, &flips[phase], phase, 0, 0, none, info);
    });
  // the two polling phases sample every cycle; the flip is the first cycle with epoch 1
  int64_t last_old = std::max(flips[0].last_old, flips[1].last_old);
  int64_t first_new = std::min(flips[0].first_new < 0 ? INT64_MAX : flips[0].first_new,
                               flips[1].first_new < 0 ? INT64_MAX : flips[1].first_new);
  if (first_new == INT64_MAX || last_old + 1 != first_new) {
    printf("murphi_restore_pending_walk: FAIL: epoch flip not located (epoch 0 up to CMD %+lld, 1 from CMD %+lld)\n",
           (long long)last_old, (long long)first_new);
    fflush(stdout);
    return 1;
  }
  int window = 0, wb_runs = 0, moved = 0;
  for (int offset = 0; offset <= 40; offset++) {
    WalkOutcome o;
    sw.run(fmt("flip %+d", offset), [&](std::string& info) {
      return walk_run(ctx, want_set, nullptr, 0, first_new, offset, o, info);
    });
    if (o.wb) wb_runs++;
    if (!o.wb && o.responded) moved++;
    if (o.before_wb && o.ar) window++;
  }
  std::string summary = fmt("flip at CMD %+lld, X's writeback AW at flip %+lld without the read; %d runs with the "
                            "line moved by PROBE_OLD, %d with X written back, %d with the read accepted before "
                            "that writeback and then read from memory",
                            (long long)first_new, (long long)(flips[0].aw - first_new), moved, wb_runs, window);
  if (window == 0) {
    sw.failed++;
    summary += "; no run put the walk of X's set between the read's decision and its memory read";
  }
  return sw.verdict(summary);
}

CHT_TEST(murphi_fillq_merge_full) {
  Sweep sw("murphi_fillq_merge_full");
  int news = 0, olds = 0;
  for (int offset = 0; offset <= 10; offset++) {
    int got_new = -1;
    sw.run(fmt("AW %+d", offset), [&](std::string& info) { return fillq_full_run(ctx, offset, got_new, info); });
    if (got_new == 1) news++;
    if (got_new == 0) olds++;
  }
  return sw.verdict(fmt("read of X accepted 0 .. 10 cycles after the full-line write's AW; %d reads returned the "
                        "written line, %d the old memory line",
                        news, olds));
}

CHT_TEST(murphi_fillq_merge_partial) {
  Sweep sw("murphi_fillq_merge_partial");
  std::string offsets;
  for (int offset = 0; offset <= 10; offset++) {
    int actual = -100;
    sw.run(fmt("R last %+d", offset), [&](std::string& info) { return fillq_partial_run(ctx, offset, actual, info); });
    offsets += fmt("%s%d", offsets.empty() ? "" : " ", actual);
  }
  return sw.verdict("half-line write accepted at " + offsets + " cycles after the last beat of the memory read");
}
