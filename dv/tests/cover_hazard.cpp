#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

constexpr int LANES = 4;
constexpr uint64_t LANE_TIMEOUT = 20000;

// second request offsets from the memory read's last beat
constexpr int FILL_LATENCY = 40;
constexpr int EARLIEST = -14;
constexpr int LATEST = 10;

// writebacks from AW to B, and the chosen requests accepted while their line had one open
struct Writebacks : Observer {
  std::map<uint64_t, int> open;
  std::set<uint64_t> watched;
  uint64_t accepted_open = 0;
  std::function<void(uint64_t)> on_writeback;
  void on_reset() override { open.clear(); }
  void on_dn_aw(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    open[addr >> 6]++;
    if (on_writeback) on_writeback(addr >> 6);
  }
  void on_dn_b(uint8_t, uint64_t line, uint8_t) override {
    if (--open[line] <= 0) open.erase(line);
  }
  void on_up_accept(const Txn& t) override {
    if (watched.erase(t.serial) && open.count(line_of(t.addr))) accepted_open++;
  }
};

// Two lines of one domain with an occupancy cap of one share a set, so every miss of either evicts
// the other. Each access follows the AW of its line's writeback, which memory answers late, so
// the access misses while the writeback waits for its B.
struct PingPong {
  Requester* r = nullptr;
  int domain = 0;
  uint64_t line[2] = {0, 0};
  int cached = 0;
  int steps = 0;
  bool waiting = false;
  uint64_t since = 0;
};

// a memory read answered at a known cycle, and a second request to its line around that cycle
struct Race {
  Requester* r = nullptr;
  int domain = 0;
  int iteration = 0;
  uint64_t line = 0;
  uint64_t fire_at = 0;
  uint64_t return_cycle = 0;
  int offset = 0;
  int outstanding = 0;
  enum { IDLE, WAIT_AR, ARMED, WAIT_DONE } phase = IDLE;
};

// One access to a line, always with a write so that the line is dirty when it leaves. A full-line
// write first reads no memory, so its entry goes straight to its FILL and waits there for the B.
uint64_t access(Bench& b, Requester& r, uint64_t line, int kind, int domain) {
  Harness& h = b.h;
  uint8_t id = uint8_t(r.id_lo() + h.rand_range(0, 3));
  uint8_t other = uint8_t(r.id_lo() + 4 + h.rand_range(0, 3));
  uint64_t s;
  if (kind % 4 == 2)
    s = partial_line_write(b, r, line, id, uint8_t(domain), nullptr);
  else
    s = r.write_line(line, id, uint8_t(domain), b.random_line());
  if (kind % 4 == 1 || kind % 4 == 2) r.read_line(line, other, uint8_t(domain));
  if (kind % 4 == 3) partial_line_write(b, r, line, other, uint8_t(domain), nullptr);
  return s;
}

}  // namespace

// Two hazards provoked at the ports, every response checked by the reference model. First, a miss
// to a line whose eviction writeback has not had its B yet, so its entry waits for that B before it
// reads memory or installs. Second, a request to a line whose memory read returns in that cycle or
// close to it, so that it reaches the decide stage while the line's entry asks for its FILL.
CHT_TEST(cover_hazard_points) {
  return verdict("cover_hazard_points", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    std::vector<Requester*> rq;
    for (int d = 0; d < LANES; d++)
      rq.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 16));
    Writebacks wb;
    h.add_observer(&wb);
    DownLog down(h);
    b.start();

    // late and throttled B and R
    h.dram.knobs.write_lat_min = 150;
    h.dram.knobs.write_lat_max = 300;
    h.dram.knobs.b_valid = 0.3;
    h.dram.knobs.read_lat_min = 20;
    h.dram.knobs.read_lat_max = 80;
    h.dram.knobs.r_valid = 0.5;

    // writeback hazard
    std::vector<uint32_t> caps;
    for (int d = 0; d < LANES; d++) {
      caps.push_back(h.apb_rd(reg::dom(d, reg::OCC_CAP)));
      if (h.apb_write(reg::dom(d, reg::OCC_CAP), 1)) h.fail("OCC_CAP write refused");
    }
    const int steps = std::max(20, int(80 * ctx.scale));
    std::vector<PingPong> lanes(LANES);
    for (int d = 0; d < LANES; d++) {
      PingPong& p = lanes[size_t(d)];
      p.r = rq[size_t(d)];
      p.domain = d;
      p.line[0] = 0x240000 + uint64_t(d) * 0x10000 + h.rand_range(0, 0xFFF);
      blocking_write(h, *p.r, p.line[0] << 6, uint8_t(16 * d), uint8_t(d), Bench::beats_of(b.random_line()),
                     strobes_full());
      h.drain();
      int bank, set, way;
      if (!b.m.locate(p.line[0], bank, set, way)) {
        h.fail(fmt("line %011llx not installed after its write", (unsigned long long)p.line[0]));
        return b.finish();
      }
      const SaltSet& salts = b.m.salts().current();
      for (uint64_t y = 0x280000 + uint64_t(d) * 0x10000;; y++)
        if (!b.m.touched(y) && candidate_set(y, unsigned(bank), salts, b.m.geometry()) == uint32_t(set)) {
          p.line[1] = y;
          break;
        }
    }
    int hazard_accesses = 0;
    wb.on_writeback = [&](uint64_t line) {
      for (auto& p : lanes) {
        if (!p.waiting || line != p.line[p.cached]) continue;
        p.cached ^= 1;
        if (p.steps == steps) {
          p.waiting = false;
          continue;
        }
        uint64_t s = access(b, *p.r, p.line[p.cached ^ 1], p.steps, p.domain);
        wb.watched.insert(s);
        hazard_accesses++;
        p.steps++;
        p.since = h.cycle();
      }
    };
    for (auto& p : lanes) {
      access(b, *p.r, p.line[1], 0, p.domain);
      p.waiting = true;
      p.since = h.cycle();
    }
    bool stuck = false;
    h.run_until(
        [&] {
          bool busy = false;
          for (auto& p : lanes) {
            if (p.waiting && h.cycle() - p.since > LANE_TIMEOUT) {
              h.fail(fmt("domain %d: no writeback of line %011llx %llu cycles after the miss that should evict it",
                         p.domain, (unsigned long long)p.line[p.cached], (unsigned long long)LANE_TIMEOUT));
              p.waiting = false;
              stuck = true;
            }
            busy |= p.waiting;
          }
          return !busy;
        },
        uint64_t(steps) * 4000);
    wb.on_writeback = nullptr;
    h.drain();
    if (!stuck && hazard_accesses != LANES * steps)
      h.fail(fmt("%d of %d misses behind a writeback were issued", hazard_accesses, LANES * steps));
    if (wb.accepted_open != uint64_t(hazard_accesses))
      h.fail(fmt("%llu of %d misses accepted while their line's writeback waited for its B",
                 (unsigned long long)wb.accepted_open, hazard_accesses));
    for (int d = 0; d < LANES; d++)
      if (h.apb_write(reg::dom(d, reg::OCC_CAP), caps[size_t(d)])) h.fail("OCC_CAP write refused");

    // fill request hazard: a sweep of arrival offsets around the memory read's last beat, with R
    // first unthrottled and then throttled
    const int races = std::max(2 * (LATEST - EARLIEST + 1), int(100 * ctx.scale));
    std::map<int, int> landed;
    uint64_t next_line = 0x300000;
    std::vector<Race> lanes_b(LANES);
    for (int d = 0; d < LANES; d++) {
      lanes_b[size_t(d)].r = rq[size_t(d)];
      lanes_b[size_t(d)].domain = d;
    }
    down.on_ar = [&](uint64_t line) {
      for (auto& x : lanes_b)
        if (x.phase == Race::WAIT_AR && x.line == line) {
          x.fire_at = uint64_t(int64_t(h.cycle()) + FILL_LATENCY + 1 + x.offset);
          x.phase = Race::ARMED;
        }
    };
    struct Returns : Observer {
      std::vector<Race>* lanes = nullptr;
      Harness* h = nullptr;
      void on_dn_read_done(uint8_t, uint64_t line, const Line&, uint8_t) override {
        for (auto& x : *lanes)
          if (x.line == line && x.phase != Race::IDLE) x.return_cycle = h->cycle();
      }
    } returns;
    returns.lanes = &lanes_b;
    returns.h = &h;
    h.add_observer(&returns);
    auto step = [&](Race& x) {
      auto done = [&x](const Txn&) { x.outstanding--; };
      if (x.phase == Race::IDLE && x.iteration < races) {
        next_line += 0x2B;
        x.line = next_line;
        x.offset = EARLIEST + (x.iteration + x.domain * 7) % (LATEST - EARLIEST + 1);
        x.return_cycle = 0;
        h.dram.set_read_latency(x.line, FILL_LATENCY);
        uint8_t id = uint8_t(x.r->id_lo() + (x.iteration & 3));
        if (x.iteration % 3 == 2)
          partial_line_write(b, *x.r, x.line, id, uint8_t(x.domain), done);
        else
          x.r->read_line(x.line, id, uint8_t(x.domain), done);
        x.outstanding = 1;
        x.phase = Race::WAIT_AR;
      } else if (x.phase == Race::ARMED && h.cycle() >= x.fire_at) {
        uint8_t id = uint8_t(x.r->id_lo() + 4 + (x.iteration & 7));
        auto race_done = [&x, &landed](const Txn& t) {
          x.outstanding--;
          if (x.return_cycle) landed[int(int64_t(t.accept_cycle) - int64_t(x.return_cycle))]++;
        };
        switch (x.iteration % 4) {
          case 0:
          case 3:
            x.r->read_line(x.line, id, uint8_t(x.domain), race_done);
            break;
          case 1:
            partial_line_write(b, *x.r, x.line, id, uint8_t(x.domain), race_done);
            break;
          default:
            x.r->write_line(x.line, id, uint8_t(x.domain), b.random_line(), race_done);
            break;
        }
        x.outstanding++;
        x.phase = Race::WAIT_DONE;
      } else if (x.phase == Race::WAIT_DONE && x.outstanding == 0) {
        x.iteration++;
        x.phase = Race::IDLE;
      }
    };
    for (int pass = 0; pass < 2; pass++) {
      h.dram.knobs.r_valid = pass ? 0.5 : 1.0;
      for (auto& x : lanes_b) x.iteration = 0;
      bool finished = h.run_until(
          [&] {
            bool all = true;
            for (auto& x : lanes_b) {
              step(x);
              all &= x.iteration >= races;
            }
            return all;
          },
          uint64_t(races) * 2000);
      if (!finished) h.fail(fmt("pass %d: the races did not finish", pass));
    }
    down.on_ar = nullptr;

    // the second requests' arrivals relative to the memory read's last beat
    int near = 0;
    std::string spread;
    for (int k = EARLIEST; k <= LATEST; k++) {
      int n = landed.count(k) ? landed[k] : 0;
      spread += fmt("%s%d", k == EARLIEST ? "" : " ", n);
      if (k >= -6 && k <= 6) near += n;
      if (k >= -6 && k <= 6 && n < 2)
        h.fail(fmt("%d second requests accepted %d cycles from their line's memory read return, the sweep missed it",
                   n, k));
    }
    note = fmt("%d misses accepted behind their line's open writeback; %d second requests within 6 cycles of their "
               "line's memory read return (by offset %d to %d: %s)",
               hazard_accesses, near, EARLIEST, LATEST, spread.c_str());
    return b.finish();
  });
}
