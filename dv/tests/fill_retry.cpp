#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "line_groups.h"
#include "test_util.h"

using namespace cht;

namespace {

// a retried FILL allocates at least this many cycles after the slot its first pass would have allocated in: the
// retry is decided at that pass's decide stage, four cycles after its issue, and the flagged FILL then needs an
// empty slot. A FILL that is not retried allocates within two cycles of that slot.
constexpr int RETRY_GAP = 4;

// fill data to the tag row write, beyond the idle pipeline's time, for a FILL retried once
constexpr int RETRY_BOUND = 16;

HarnessOptions retry_watchdog() {
  HarnessOptions o;
  o.stall_limit = 4000;
  o.max_cycles = 4'000'000;
  return o;
}

// every response OKAY with its beats
struct Responses {
  Harness& h;
  uint64_t seen = 0;
  Responses(Harness& harness, const std::vector<Requester*>& rq) : h(harness) {
    for (auto* r : rq)
      r->set_callback([this](const Txn& t) {
        seen++;
        const size_t beats = t.write ? 1 : size_t(t.len) + 1;
        if (t.resp.size() != beats) {
          h.fail(fmt("%s %02x of line %011llx: %zu responses, expected %zu", t.write ? "write" : "read", t.id,
                     (unsigned long long)line_of(t.addr), t.resp.size(), beats));
          return;
        }
        for (size_t k = 0; k < beats; k++)
          if (t.resp[k] != RESP_OKAY)
            h.fail(fmt("%s %02x of line %011llx: response %u, expected OKAY", t.write ? "write" : "read", t.id,
                       (unsigned long long)line_of(t.addr), t.resp[k]));
      });
  }
};

// downstream read of each line, from its AR to its last beat
struct ReadTimes : Observer {
  Harness& h;
  std::map<uint64_t, uint64_t> ar, done;
  explicit ReadTimes(Harness& harness) : h(harness) { h.add_observer(this); }
  void on_reset() override {
    ar.clear();
    done.clear();
  }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override { ar[line_of(addr)] = h.cycle(); }
  void on_dn_read_done(uint8_t, uint64_t line, const Line&, uint8_t) override { done[line] = h.cycle(); }
};

// the first cycle the backdoor shows a line installed
struct InstallWatch {
  Bench& b;
  uint64_t line = 0;
  uint64_t seen = 0;
  explicit InstallWatch(Bench& bench) : b(bench) {
    b.h.add_hook([this] {
      int bank, set, way;
      if (line && !seen && b.m.locate(line, bank, set, way)) seen = b.h.cycle();
    });
  }
  void start(uint64_t watched) {
    line = watched;
    seen = 0;
  }
};

uint32_t partial_strobe(Harness& h) {
  const uint32_t s = uint32_t(h.rng()) & uint32_t(h.rng());
  return s == 0xFFFFFFFFu ? 0x7FFFFFFFu : (s | 1u);
}

// a line never requested whose candidate set in the bank is the given set
uint64_t line_in_row(Bench& b, const SaltSet& salts, int bank, uint32_t set, std::set<uint64_t>& used) {
  const Geometry& g = b.m.geometry();
  for (;;) {
    const uint64_t tag = b.h.rng() & g.tag_mask();
    const uint32_t index = (set ^ toeplitz(tag, salts.bank[size_t(bank)].ks, g) ^ salts.bank[size_t(bank)].right) &
                           g.index_mask();
    const uint64_t line = g.line_of(tag, index);
    if (line == 0 || b.m.touched(line) || !used.insert(line).second) continue;
    if (candidate_set(line, unsigned(bank), salts, g) != set)
      b.h.fail(fmt("line %011llx built for set %u of bank %d falls elsewhere", (unsigned long long)line, set, bank));
    return line;
  }
}

bool in_rows(const std::vector<uint32_t>& sets, int bank, int set) {
  return bank < int(sets.size()) && sets[size_t(bank)] == uint32_t(set);
}

struct Placed {
  uint64_t line;
  int bank, set, way;
};

// reads until every bank holds two lines of the requester, then the arrays are scanned
std::vector<Placed> warm_banks(Bench& b, Requester& r, std::set<uint64_t>& used) {
  Harness& h = b.h;
  std::vector<uint64_t> lines;
  std::vector<Placed> placed;
  for (int round = 0; round < 16; round++) {
    for (int k = 0; k < 4 * h.cfg.r; k++) {
      uint64_t line;
      do line = h.rand_range(1, (uint64_t{1} << 42) - 1);
      while (!used.insert(line).second);
      lines.push_back(line);
      r.read_line(line, uint8_t(r.id_lo() + k % 4), r.domain());
    }
    if (!h.drain()) break;
    b.m.scan_arrays(true);
    placed.clear();
    std::vector<int> per_bank(size_t(h.cfg.r), 0);
    for (uint64_t line : lines) {
      Placed p{line, 0, 0, 0};
      if (b.m.locate(line, p.bank, p.set, p.way)) {
        placed.push_back(p);
        per_bank[size_t(p.bank)]++;
      }
    }
    if (*std::min_element(per_bank.begin(), per_bank.end()) >= 2) return placed;
  }
  h.fail("warm-up reads left a bank without two lines");
  return placed;
}

}  // namespace

// a FILL right behind a read or write hit on each of its candidate rows, and behind hits on other rows, with the
// hit's issue swept around the FILL's first pass in an otherwise idle pipeline
CHT_TEST(tr2_fill_behind_each_candidate) {
  return verdict("tr2_fill_behind_each_candidate", [&](std::string& note) {
    Bench b(ctx, retry_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 2, 8);
    Requester& misser = *rq[0];
    Requester& hitter = *rq[1];
    Responses responses(h, rq);
    ReadTimes reads(h);
    InstallWatch install(b);
    b.start();
    std::set<uint64_t> used;
    std::vector<Placed> warm = warm_banks(b, hitter, used);
    uint64_t requests = responses.seen;
    if (h.errors()) return b.finish();
    const SaltSet& salts = b.m.salts().current();
    const Geometry& g = b.m.geometry();
    const int latency = 40;
    h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = latency;
    h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 20;

    h.on_issue([&](const IssueEvent&, const Txn*) {});
    std::map<uint64_t, Txn> done;
    auto keep = [&](const Txn& t) { done[t.serial] = t; };
    auto finished = [&](uint64_t serial) { return done.count(serial) != 0; };

    // issue delay of a read and of a write hit, and the cycles from an issue to the row write the backdoor shows
    int read_delay = -1, write_delay = -1, row_delay = -1;
    Placed marked{0, 0, 0, 0};
    uint64_t dirty = 0;
    h.add_hook([&] {
      if (marked.line && !dirty && h.backdoor.ways(marked.bank, marked.set)[size_t(marked.way)].dirty)
        dirty = h.cycle();
    });
    for (int k = 0; k < 2; k++) {
      const Placed& p = warm[size_t(k)];
      uint64_t start = h.cycle();
      const uint64_t rd = hitter.issue_read((p.line << 6) + 32 * uint64_t(k), uint8_t(hitter.id_lo()), 1, 0, 5,
                                            BURST_INCR, false, keep);
      h.run_until([&] { return finished(rd); }, 500);
      const int rdelay = finished(rd) && done[rd].tag_issued ? int(done[rd].tag_issue_cycle - start) : -1;
      marked = p;
      dirty = 0;
      start = h.cycle();
      const uint64_t wr = hitter.issue_write(p.line << 6, uint8_t(hitter.id_lo() + 1), 1, {b.random_beat()},
                                             {partial_strobe(h)}, 0, 5, BURST_INCR, false, keep);
      h.run_until([&] { return finished(wr) && dirty; }, 500);
      requests += 2;
      if (!finished(wr) || !done[wr].tag_issued || !dirty) {
        h.fail(fmt("calibration: write hit of line %011llx not issued, answered or marked dirty",
                   (unsigned long long)p.line));
        return b.finish();
      }
      const int wdelay = int(done[wr].tag_issue_cycle - start);
      const int rows = int(dirty - done[wr].tag_issue_cycle);
      if (k && (rdelay != read_delay || wdelay != write_delay || rows != row_delay))
        h.fail(fmt("calibration: idle issue delays %d and %d and row delay %d differ from %d, %d and %d", rdelay,
                   wdelay, rows, read_delay, write_delay, row_delay));
      read_delay = rdelay;
      write_delay = wdelay;
      row_delay = rows;
      marked.line = 0;
      h.drain(2000, 10);
    }
    if (read_delay < 1 || row_delay < 1) h.fail("calibration: no read hit issue or row write seen");

    // fill data to the FILL's issue, and AR to fill data, in an idle pipeline
    int fill_issue = -1, ar_to_data = -1;
    for (int k = 0; k < 3; k++) {
      const uint64_t line = line_in_row(b, salts, 0, uint32_t(h.rand_range(0, g.sets - 1)), used);
      install.start(line);
      const uint64_t s = misser.read_line(line, uint8_t(misser.id_lo()), 0, keep);
      h.run_until([&] { return finished(s) && install.seen; }, 2000);
      requests++;
      if (!install.seen || !reads.done.count(line)) {
        h.fail(fmt("calibration: miss to line %011llx not filled", (unsigned long long)line));
        return b.finish();
      }
      const int f = int(install.seen) - row_delay - int(reads.done[line]);
      const int d = int(reads.done[line] - reads.ar[line]);
      if (k && (f != fill_issue || d != ar_to_data))
        h.fail(fmt("calibration: idle FILL issue %d and fill data %d cycles differ from %d and %d", f, d,
                   fill_issue, ar_to_data));
      fill_issue = f;
      ar_to_data = d;
      h.drain(2000, 10);
    }
    if (h.errors()) return b.finish();

    // rounds
    const int reps = std::max(1, scaled(ctx, 2));
    const int deltas[] = {-2, -1, 0, 1, 2};
    std::vector<std::array<int, 2>> exercised(size_t(h.cfg.r), {0, 0});
    int retried_other = 0, plain_rounds = 0, retried_rounds = 0, worst = 0, round = 0;
    for (int rep = 0; rep < reps; rep++)
      for (int bank = 0; bank < h.cfg.r; bank++)
        for (int write = 0; write < 2; write++)
          for (int own_row = 0; own_row < 2; own_row++)
            for (int delta : deltas) {
              round++;
              // the hit line, and the missed line with or without the hit's row among its candidates
              std::vector<const Placed*> in_bank;
              for (auto& p : warm)
                if (p.bank == bank) in_bank.push_back(&p);
              const Placed& hot = *in_bank[size_t(h.rand_range(0, in_bank.size() - 1))];
              uint64_t line = 0;
              const Placed* ahead = &hot;
              if (own_row) {
                line = line_in_row(b, salts, bank, uint32_t(hot.set), used);
              } else {
                for (int tries = 0; tries < 64 && !line; tries++) {
                  const uint64_t candidate = line_in_row(b, salts, 0, uint32_t(h.rand_range(0, g.sets - 1)), used);
                  const auto sets = candidate_sets(candidate, salts, g);
                  for (auto& p : warm)
                    if (p.bank == bank && !in_rows(sets, p.bank, p.set)) {
                      line = candidate;
                      ahead = &p;
                      break;
                    }
                }
              }
              const auto sets = candidate_sets(line, salts, g);
              if (!line || in_rows(sets, ahead->bank, ahead->set) != bool(own_row)) {
                h.fail(fmt("round %d: no missed line with the wanted rows", round));
                return b.finish();
              }

              // the miss, then the hit aimed at the FILL's first pass
              install.start(line);
              const uint64_t miss = misser.read_line(line, uint8_t(misser.id_lo() + round % 4), 0, keep);
              if (!h.run_until([&] { return reads.ar.count(line) != 0; }, 500)) {
                h.fail(fmt("round %d: no memory read of line %011llx", round, (unsigned long long)line));
                return b.finish();
              }
              const uint64_t aim = reads.ar[line] + uint64_t(ar_to_data + fill_issue - 1 + delta);
              const int lead = write ? write_delay : read_delay;
              if (h.cycle() + uint64_t(lead) > aim) {
                h.fail(fmt("round %d: memory latency %d too short to aim the hit", round, latency));
                return b.finish();
              }
              h.tick(int(aim - uint64_t(lead) - h.cycle()));
              const uint64_t hit =
                  write ? hitter.issue_write((ahead->line << 6) + 32 * uint64_t(round & 1),
                                             uint8_t(hitter.id_lo() + 4 + round % 4), 1, {b.random_beat()},
                                             {partial_strobe(h)}, 0, 5, BURST_INCR, false, keep)
                        : hitter.issue_read((ahead->line << 6) + 32 * uint64_t(round & 1),
                                            uint8_t(hitter.id_lo() + 8 + round % 4), 1, 0, 5, BURST_INCR, false,
                                            keep);
              requests += 2;
              h.run_until([&] { return finished(miss) && finished(hit) && install.seen; }, 2000);
              if (!finished(miss) || !finished(hit) || !reads.done.count(line)) {
                h.fail(fmt("round %d: miss of line %011llx or the hit of line %011llx not answered", round,
                           (unsigned long long)line, (unsigned long long)ahead->line));
                return b.finish();
              }
              const int64_t data = int64_t(reads.done[line]);
              const int64_t first = data + fill_issue;
              if (!install.seen) {
                h.fail(fmt("round %d: line %011llx not installed 2000 cycles after its fill data", round,
                           (unsigned long long)line));
                return b.finish();
              }
              const int64_t alloc = int64_t(install.seen) - row_delay;
              const int64_t hit_issue = done[hit].tag_issued ? int64_t(done[hit].tag_issue_cycle) : -1;
              const int64_t gap = alloc - first;
              worst = std::max(worst, int(gap));
              const std::string what =
                  fmt("round %d: FILL of line %011llx (candidate of bank %d %s the row of the %s hit of line "
                      "%011llx, bank %d set %d), hit issued %lld cycles from the first pass, allocated %lld cycles "
                      "after it",
                      round, (unsigned long long)line, bank, own_row ? "in" : "not in", write ? "write" : "read",
                      (unsigned long long)ahead->line, ahead->bank, ahead->set, (long long)(hit_issue - first),
                      (long long)gap);
              const bool retried = gap >= RETRY_GAP;
              h.note(what);
              if (hit_issue < 0) h.fail(what + ": the hit never issued");
              if (gap < 0 || (gap > 2 && !retried)) h.fail(what + ": neither the first pass nor a retried one");
              if (gap > RETRY_BOUND) h.fail(fmt("%s: later than the bound of %d", what.c_str(), RETRY_BOUND));
              if (own_row && hit_issue == alloc - 1) h.fail(what + ": allocated right behind a write to its row");
              if (retried && !own_row) {
                retried_other++;
                h.fail(what + ": retried behind an op on another row");
              }
              const bool behind_row_write = own_row && hit_issue == first - 1;
              if (retried && !behind_row_write) h.fail(what + ": retried with no write to its rows one slot ahead");
              if (!retried && behind_row_write) h.fail(what + ": not retried behind a write to its row");
              if (retried && own_row) exercised[size_t(bank)][size_t(write)]++;
              (retried ? retried_rounds : plain_rounds)++;

              // read back both lines, and every warm line still cached
              misser.read_line(line, uint8_t(misser.id_lo() + 4), 0);
              hitter.read_line(ahead->line, uint8_t(hitter.id_lo() + 12), 1);
              requests += 2;
              if (!h.drain(5000, 10)) return b.finish();
              int lb, ls, lw;
              if (!b.m.locate(line, lb, ls, lw)) h.fail(what + ": not cached after its FILL");
              for (auto& p : warm) {
                int pb, ps, pw;
                if (!b.m.locate(p.line, pb, ps, pw) || pb != p.bank || ps != p.set || pw != p.way)
                  h.fail(fmt("%s: line %011llx left bank %d set %d way %d", what.c_str(), (unsigned long long)p.line,
                             p.bank, p.set, p.way));
              }
              if (h.errors()) return b.finish();
            }

    std::string missing;
    for (int bank = 0; bank < h.cfg.r; bank++)
      for (int write = 0; write < 2; write++)
        if (!exercised[size_t(bank)][size_t(write)])
          missing += fmt(" bank %d behind a %s hit", bank, write ? "write" : "read");
    if (!missing.empty()) h.fail("case not exercised: no retried FILL for" + missing);
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen, (unsigned long long)requests));
    printf("tr2_fill_behind_each_candidate rounds=%d retried=%d first_pass=%d retried_other=%d worst_gap=%d "
           "issue_delays=%d/%d row_delay=%d fill_issue=%d\n",
           round, retried_rounds, plain_rounds, retried_other, worst, read_delay, write_delay, row_delay, fill_issue);
    note = fmt("%d rounds over %d candidate banks, %d FILLs retried behind a hit on their row, %d allocated in their "
               "first pass, worst %d cycles past the first pass, %llu reads checked",
               round, h.cfg.r, retried_rounds, plain_rounds, worst, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

namespace {

// old-epoch lines of watched rows, and the cycles the backdoor shows their count falling
struct RowPasses {
  Bench& b;
  std::map<std::pair<int, int>, int> old;
  std::map<std::pair<int, int>, std::vector<uint64_t>> falls;
  explicit RowPasses(Bench& bench) : b(bench) {
    b.h.add_hook([this] {
      for (auto& row : old) {
        const int now = count(row.first.first, row.first.second);
        if (now < row.second) falls[row.first].push_back(b.h.cycle());
        row.second = now;
      }
    });
  }
  int count(int bank, int set) {
    int n = 0;
    const unsigned previous = b.m.salts().epoch() ^ 1u;
    for (auto& w : b.h.backdoor.ways(bank, set))
      if (w.valid && unsigned(w.epoch) == previous) n++;
    return n;
  }
  void watch(int bank, int set) {
    const std::pair<int, int> row{bank, set};
    if (!old.count(row)) old[row] = count(bank, set);
  }
  void forget(int bank, int set) {
    old.erase({bank, set});
    falls.erase({bank, set});
  }
};

}  // namespace

// FILLs whose candidate rows hold dirty old-epoch lines, with fill data timed to land while the re-key walk
// passes over that row, so that WALK ops writing back and clearing ways sit one slot ahead of a FILL
CHT_TEST(tr2_fill_behind_walk) {
  return verdict("tr2_fill_behind_walk", [&](std::string& note) {
    Bench b(ctx, retry_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 3, 8);
    Requester& misser = *rq[0];
    Requester& writer = *rq[1];
    Requester& reader = *rq[2];
    Responses responses(h, rq);
    ReadTimes reads(h);
    InstallWatch install(b);
    b.start();
    std::set<uint64_t> used;
    std::vector<Placed> warm = warm_banks(b, reader, used);
    uint64_t requests = responses.seen;
    if (h.errors()) return b.finish();
    const Geometry& g = b.m.geometry();
    h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 20;
    h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 6;
    h.on_issue([&](const IssueEvent&, const Txn*) {});
    std::map<uint64_t, Txn> done;
    auto keep = [&](const Txn& t) { done[t.serial] = t; };
    auto finished = [&](uint64_t serial) { return done.count(serial) != 0; };

    // the row delay from a write hit, and the idle FILL's issue after its fill data
    int row_delay = -1, fill_issue = -1;
    const Placed p = warm[0];
    uint64_t dirty = 0;
    bool on = true;
    h.add_hook([&] {
      if (on && !dirty && h.backdoor.ways(p.bank, p.set)[size_t(p.way)].dirty) dirty = h.cycle();
    });
    {
      const uint64_t wr = reader.issue_write(p.line << 6, uint8_t(reader.id_lo()), reader.domain(), {b.random_beat()},
                                             {partial_strobe(h)}, 0, 5, BURST_INCR, false, keep);
      h.run_until([&] { return finished(wr) && dirty; }, 500);
      on = false;
      requests++;
      if (!finished(wr) || !done[wr].tag_issued || !dirty) {
        h.fail("calibration: write hit not issued, answered or marked dirty");
        return b.finish();
      }
      row_delay = int(dirty - done[wr].tag_issue_cycle);
      const uint64_t line = line_in_row(b, b.m.salts().current(), 0, 0, used);
      install.start(line);
      const uint64_t s = misser.read_line(line, uint8_t(misser.id_lo()), misser.domain(), keep);
      h.run_until([&] { return finished(s) && install.seen; }, 2000);
      requests++;
      if (!install.seen || !reads.done.count(line)) {
        h.fail("calibration: miss not filled");
        return b.finish();
      }
      fill_issue = int(install.seen) - row_delay - int(reads.done[line]);
      h.drain(2000, 10);
    }

    // target rows spread over the sets, each filled with dirty lines under the old salts
    const int targets = std::max(24, scaled(ctx, 24));
    const int lines_per_row = std::min(h.cfg.ways, 14);
    std::vector<std::pair<int, int>> rows;
    std::vector<uint64_t> written;
    for (int t = 0; t < targets; t++) {
      const int bank = t % h.cfg.r;
      const int set = int((uint64_t(t) * uint64_t(g.sets)) / uint64_t(targets) + h.rand_range(0, 3)) % int(g.sets);
      rows.push_back({bank, set});
    }
    for (auto& row : rows) {
      const SaltSet& old_salts = b.m.salts().current();
      for (int batch = 0; batch < 8 * h.cfg.r; batch++) {
        int in_row = 0;
        for (auto& w : h.backdoor.ways(row.first, row.second))
          if (w.valid) in_row++;
        if (in_row >= lines_per_row) break;
        for (int k = 0; k < lines_per_row - in_row; k++) {
          const uint64_t line = line_in_row(b, old_salts, row.first, uint32_t(row.second), used);
          written.push_back(line);
          partial_line_write(b, writer, line, uint8_t(writer.id_lo() + k % 4), writer.domain(), nullptr);
          requests++;
        }
        if (!h.drain(50000, 10)) return b.finish();
      }
    }
    b.m.scan_arrays(true);

    // the walk
    h.dram.knobs.read_lat_min = 4;
    h.dram.knobs.read_lat_max = 12;
    Rekey rk(b);
    rk.scan_every = 0;
    if (!rk.start() || !rk.wait_walking()) {
      h.fail("the re-key walk did not start");
      return b.finish();
    }
    const SaltSet& salts = b.m.salts().current();
    RowPasses passes(b);
    std::set<std::pair<int, int>> pending;
    int round = 0, exercised = 0, retried_rounds = 0, plain_rounds = 0, skipped = 0, worst = 0;
    for (auto& row : rows) {
      passes.watch(row.first, row.second);
      if (passes.old[row])
        pending.insert(row);
      else
        skipped++;
    }
    const uint64_t walk_limit = 20ull * uint64_t(h.cfg.r) * uint64_t(g.sets) + 20000;
    std::string spacing;
    std::vector<int> by_bank(size_t(h.cfg.r), 0);
    while (!pending.empty()) {
      std::pair<int, int> row{-1, -1};
      auto reached = [&] {
        for (auto& r : pending)
          if (!passes.falls[r].empty()) {
            row = r;
            return true;
          }
        return false;
      };
      if (!h.run_until(reached, walk_limit)) break;
      round++;
      pending.erase(row);

      // a miss whose candidate row in the walked bank is this row, its fill data swept over the passes
      const uint64_t line = line_in_row(b, salts, row.first, uint32_t(row.second), used);
      const auto sets = candidate_sets(line, salts, g);
      for (int bank = 0; bank < h.cfg.r; bank++) passes.watch(bank, int(sets[size_t(bank)]));
      h.dram.set_read_latency(line, 4 + round % 12);
      install.start(line);
      const uint64_t miss = misser.read_line(line, uint8_t(misser.id_lo() + round % 4), misser.domain(), keep);
      requests++;
      h.run_until([&] { return finished(miss) && install.seen; }, 3000);
      if (!finished(miss) || !install.seen || !reads.done.count(line)) {
        h.fail(fmt("round %d: miss of line %011llx not answered or not installed", round, (unsigned long long)line));
        return b.finish();
      }
      const int64_t first = int64_t(reads.done[line]) + fill_issue;
      const int64_t alloc = int64_t(install.seen) - row_delay;
      const int64_t gap = alloc - first;
      worst = std::max(worst, int(gap));
      int ib, is, iw;
      b.m.locate(line, ib, is, iw);

      // WALK ops that cleared a way in a candidate row, by their issue cycle
      std::vector<int64_t> walk_issues;
      std::string near;
      for (int bank = 0; bank < h.cfg.r; bank++) {
        const std::pair<int, int> cand{bank, int(sets[size_t(bank)])};
        for (uint64_t c : passes.falls[cand]) {
          if (cand == std::make_pair(ib, is) && c == install.seen) continue;
          walk_issues.push_back(int64_t(c) - row_delay);
          if (std::llabs(int64_t(c) - row_delay - first) <= 12)
            near += fmt(" %lld(b%d)", (long long)(int64_t(c) - row_delay - first), bank);
        }
      }
      if (round <= 3) {
        std::string all;
        for (uint64_t c : passes.falls[row]) all += fmt(" %lld", (long long)(int64_t(c) - first));
        spacing += fmt(" [row %d/%d:%s]", row.first, row.second, all.c_str());
      }
      const std::string what =
          fmt("round %d: FILL of line %011llx, candidate row bank %d set %d under the walk, allocated %lld cycles "
              "after its first pass, WALK ops on its rows at%s",
              round, (unsigned long long)line, row.first, row.second, (long long)gap,
              near.empty() ? " none near" : near.c_str());
      const bool retried = gap >= RETRY_GAP;
      bool ahead = false;
      for (int64_t w : walk_issues) {
        if (w == alloc - 1) h.fail(what + ": allocated right behind a WALK that cleared a way in its row");
        if (w >= first - 1 && w <= first + 2) ahead = true;
      }
      if (gap < 0 || (gap > 2 && !retried)) h.fail(what + ": neither the first pass nor a retried one");
      if (gap > RETRY_BOUND) h.fail(fmt("%s: later than the bound of %d", what.c_str(), RETRY_BOUND));
      if (retried && !ahead) h.fail(what + ": retried with no write to its rows one slot ahead");
      if (retried && ahead) {
        exercised++;
        by_bank[size_t(row.first)]++;
      }
      (retried ? retried_rounds : plain_rounds)++;
      h.note(what);

      misser.read_line(line, uint8_t(misser.id_lo() + 4), misser.domain());
      requests++;
      for (int bank = 0; bank < h.cfg.r; bank++)
        if (!pending.count({bank, int(sets[size_t(bank)])})) passes.forget(bank, int(sets[size_t(bank)]));
      // rows the walk reached meanwhile cannot be aimed at any longer
      for (auto it = pending.begin(); it != pending.end();)
        if (!passes.falls[*it].empty()) {
          skipped++;
          it = pending.erase(it);
        } else {
          ++it;
        }
      if (h.errors()) return b.finish();
    }
    rk.wait_done(4'000'000);
    rk.check_after();

    // every line written before the re-key, read back after the walk wrote it back
    for (size_t k = 0; k < written.size(); k++)
      reader.read_line(written[k], uint8_t(reader.id_lo() + k % 4), reader.domain());
    requests += written.size();
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen, (unsigned long long)requests));
    if (round < targets / 2)
      h.fail(fmt("the walk reached only %d of %d target rows before it ended", round, targets));
    if (!exercised) h.fail("case not exercised: no FILL retried behind a WALK on its row");
    std::string banks;
    for (int n : by_bank) banks += fmt(" %d", n);
    printf("tr2_fill_behind_walk rows=%d rounds=%d retried_behind_walk=%d by_bank=%s retried=%d first_pass=%d "
           "skipped=%d worst_gap=%d row_delay=%d fill_issue=%d passes:%s\n",
           targets, round, exercised, banks.c_str(), retried_rounds, plain_rounds, skipped, worst, row_delay,
           fill_issue, spacing.c_str());
    note = fmt("%d FILLs under the walk of their row, %d retried behind a WALK that cleared a way in it, %d allocated "
               "in their first pass, worst %d cycles past the first pass, %zu written lines read back, %llu reads "
               "checked",
               round, exercised, plain_rounds, worst, written.size(), (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// two misses to lines that share their candidate rows in as many banks as the salts allow, or in none, with fill
// data a swept number of cycles apart, so that one FILL issues right behind the other's allocation
CHT_TEST(tr2_fill_behind_fill) {
  return verdict("tr2_fill_behind_fill", [&](std::string& note) {
    Bench b(ctx, retry_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 2, 8);
    Responses responses(h, rq);
    ReadTimes reads(h);
    b.start();
    std::set<uint64_t> used;
    std::vector<Placed> warm = warm_banks(b, *rq[1], used);
    uint64_t requests = responses.seen;
    if (h.errors()) return b.finish();
    const SaltSet& salts = b.m.salts().current();
    const Geometry& g = b.m.geometry();
    h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 20;
    h.on_issue([&](const IssueEvent&, const Txn*) {});

    // installs of the round's lines, by the first cycle the backdoor shows them
    std::map<uint64_t, uint64_t> seen;
    h.add_hook([&] {
      for (auto& s : seen) {
        int bank, set, way;
        if (!s.second && b.m.locate(s.first, bank, set, way)) s.second = h.cycle();
      }
    });
    std::map<uint64_t, Txn> done;
    auto keep = [&](const Txn& t) { done[t.serial] = t; };
    auto finished = [&](uint64_t serial) { return done.count(serial) != 0; };

    // the row delay from a write hit, and the idle FILL's issue after its fill data
    h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 30;
    const Placed p = warm[0];
    uint64_t dirty = 0;
    bool on = true;
    h.add_hook([&] {
      if (on && !dirty && h.backdoor.ways(p.bank, p.set)[size_t(p.way)].dirty) dirty = h.cycle();
    });
    const uint64_t wr = rq[1]->issue_write(p.line << 6, uint8_t(rq[1]->id_lo()), rq[1]->domain(), {b.random_beat()},
                                           {partial_strobe(h)}, 0, 5, BURST_INCR, false, keep);
    h.run_until([&] { return finished(wr) && dirty; }, 500);
    on = false;
    requests++;
    if (!finished(wr) || !done[wr].tag_issued || !dirty) {
      h.fail("calibration: write hit not issued, answered or marked dirty");
      return b.finish();
    }
    const int row_delay = int(dirty - done[wr].tag_issue_cycle);
    int fill_issue = -1;
    for (int k = 0; k < 2; k++) {
      const uint64_t line = line_in_row(b, salts, 0, uint32_t(h.rand_range(0, g.sets - 1)), used);
      seen.clear();
      seen[line] = 0;
      const uint64_t s = rq[0]->read_line(line, uint8_t(rq[0]->id_lo()), rq[0]->domain(), keep);
      h.run_until([&] { return finished(s) && seen[line]; }, 2000);
      requests++;
      if (!seen[line] || !reads.done.count(line)) {
        h.fail("calibration: miss not filled");
        return b.finish();
      }
      const int f = int(seen[line]) - row_delay - int(reads.done[line]);
      if (k && f != fill_issue)
        h.fail(fmt("calibration: idle FILL issue %d cycles after its data, then %d", fill_issue, f));
      fill_issue = f;
      h.drain(2000, 10);
    }
    h.dram.knobs.interleave = true;

    const int rounds = std::max(48, scaled(ctx, 96));
    int round = 0, exercised = 0, retried_rounds = 0, other_rows = 0, worst = 0;
    std::vector<int> by_bank(size_t(h.cfg.r), 0);
    for (; round < rounds; round++) {
      // two fresh lines sharing candidate rows, or every fourth round two unrelated lines
      std::vector<uint64_t> pair;
      if (round % 4 == 3) {
        pair.push_back(line_in_row(b, salts, 0, uint32_t(h.rand_range(0, g.sets - 1)), used));
        pair.push_back(line_in_row(b, salts, 0, uint32_t(h.rand_range(0, g.sets - 1)), used));
      } else {
        for (int tries = 0; tries < 64 && pair.size() < 2; tries++) {
          uint64_t anchor;
          do anchor = h.rand_range(1, (uint64_t{1} << 42) - 1);
          while (used.count(anchor) || b.m.touched(anchor));
          LineGroup group = line_group(anchor, salts, g, 1, 2);
          if (group.lines.size() < 2 || !group_consistent(group, salts, g) || used.count(group.lines[1]) ||
              b.m.touched(group.lines[1]))
            continue;
          used.insert(group.lines[0]);
          used.insert(group.lines[1]);
          pair = group.lines;
        }
        if (pair.size() < 2) {
          h.fail("no two fresh lines share a candidate row");
          return b.finish();
        }
      }

      // memory latency of the second line 0 to 3 cycles above the first's, beats of the two reads interleaved
      const int latency = 24 + round % 5;
      h.dram.set_read_latency(pair[0], latency);
      h.dram.set_read_latency(pair[1], latency + (round / 4) % 4);
      seen.clear();
      std::vector<uint64_t> serials;
      for (int k = 0; k < 2; k++) {
        seen[pair[size_t(k)]] = 0;
        serials.push_back(rq[size_t(k)]->read_line(pair[size_t(k)], uint8_t(rq[size_t(k)]->id_lo() + 4 + round % 4),
                                                   rq[size_t(k)]->domain(), keep));
      }
      requests += 2;
      h.run_until([&] { return finished(serials[0]) && finished(serials[1]) && seen[pair[0]] && seen[pair[1]]; },
                  3000);
      struct Fill {
        int64_t first, alloc;
        int bank, set, way;
        std::vector<uint32_t> sets;
      } fill[2];
      for (int k = 0; k < 2; k++) {
        const uint64_t line = pair[size_t(k)];
        if (!finished(serials[size_t(k)]) || !seen[line] || !reads.done.count(line) ||
            !b.m.locate(line, fill[k].bank, fill[k].set, fill[k].way)) {
          h.fail(fmt("round %d: miss of line %011llx not answered or not installed", round, (unsigned long long)line));
          return b.finish();
        }
        fill[k].first = int64_t(reads.done[line]) + fill_issue;
        fill[k].alloc = int64_t(seen[line]) - row_delay;
        fill[k].sets = candidate_sets(line, salts, g);
      }
      for (int k = 0; k < 2; k++) {
        const Fill& self = fill[k];
        const Fill& other = fill[1 - k];
        const bool other_row = in_rows(self.sets, other.bank, other.set);
        const int64_t gap = self.alloc - self.first;
        const bool retried = gap >= RETRY_GAP;
        const bool ahead = other_row && other.alloc >= self.first - 1 && other.alloc <= self.first + 2;
        worst = std::max(worst, int(gap));
        const std::string what =
            fmt("round %d: FILL of line %011llx allocated %lld cycles after its first pass, the FILL of line %011llx "
                "allocating %lld cycles from that pass in bank %d set %d, %s its candidate rows",
                round, (unsigned long long)pair[size_t(k)], (long long)gap, (unsigned long long)pair[size_t(1 - k)],
                (long long)(other.alloc - self.first), other.bank, other.set, other_row ? "one of" : "none of");
        h.note(what);
        if (other_row && other.alloc == self.alloc - 1) h.fail(what + ": allocated right behind a write to its row");
        if (gap < 0 || (gap > 2 && !retried)) h.fail(what + ": neither the first pass nor a retried one");
        if (gap > RETRY_BOUND) h.fail(fmt("%s: later than the bound of %d", what.c_str(), RETRY_BOUND));
        if (retried && !ahead) h.fail(what + ": retried with no write to its rows one slot ahead");
        if (retried) retried_rounds++;
        if (retried && ahead) {
          exercised++;
          by_bank[size_t(other.bank)]++;
        }
        if (!other_row && other.alloc == self.first - 1) other_rows++;
      }

      // both lines read back, every warm line still in place
      rq[0]->read_line(pair[0], uint8_t(rq[0]->id_lo() + 8), rq[0]->domain());
      rq[1]->read_line(pair[1], uint8_t(rq[1]->id_lo() + 8), rq[1]->domain());
      requests += 2;
      if (!h.drain(5000, 10)) return b.finish();
      for (auto& w : warm) {
        int wb, ws, ww;
        if (!b.m.locate(w.line, wb, ws, ww) || wb != w.bank || ws != w.set || ww != w.way)
          h.fail(fmt("round %d: line %011llx left bank %d set %d way %d", round, (unsigned long long)w.line, w.bank,
                     w.set, w.way));
      }
      if (h.errors()) return b.finish();
    }
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen, (unsigned long long)requests));
    if (!exercised) h.fail("case not exercised: no FILL retried right behind another FILL's allocation in its row");
    std::string banks;
    for (int n : by_bank) banks += fmt(" %d", n);
    printf("tr2_fill_behind_fill rounds=%d retried_behind_fill=%d by_bank=%s retried=%d behind_other_row=%d "
           "worst_gap=%d row_delay=%d fill_issue=%d\n",
           round, exercised, banks.c_str(), retried_rounds, other_rows, worst, row_delay, fill_issue);
    note = fmt("%d pairs of misses, %d FILLs retried right behind a FILL allocating in their row, %d issued right "
               "behind one allocating in another row and not retried, worst %d cycles past the first pass, %llu "
               "reads checked",
               round, exercised, other_rows, worst, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// during a walk, a read of an old-epoch line whose PROBE_OLD hit clears its way in a row that is a candidate row
// of a missed line, with the read swept around that line's FILL
CHT_TEST(tr2_fill_behind_probe) {
  return verdict("tr2_fill_behind_probe", [&](std::string& note) {
    Bench b(ctx, retry_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 3, 8);
    Requester& misser = *rq[0];
    Requester& prober = *rq[1];
    Requester& reader = *rq[2];
    Responses responses(h, rq);
    ReadTimes reads(h);
    InstallWatch install(b);
    b.start();
    std::set<uint64_t> used;
    std::vector<Placed> warm = warm_banks(b, reader, used);
    uint64_t requests = responses.seen;
    if (h.errors()) return b.finish();
    const Geometry& g = b.m.geometry();
    const int latency = 30;
    h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = latency;
    h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 6;
    h.on_issue([&](const IssueEvent&, const Txn*) {});
    std::map<uint64_t, Txn> done;
    auto keep = [&](const Txn& t) { done[t.serial] = t; };
    auto finished = [&](uint64_t serial) { return done.count(serial) != 0; };

    // the row delay from a write hit, and the idle FILL's issue after its fill data
    int row_delay = -1, fill_issue = -1, ar_to_data = -1;
    const Placed p = warm[0];
    uint64_t dirty = 0;
    bool on = true;
    h.add_hook([&] {
      if (on && !dirty && h.backdoor.ways(p.bank, p.set)[size_t(p.way)].dirty) dirty = h.cycle();
    });
    {
      const uint64_t wr = reader.issue_write(p.line << 6, uint8_t(reader.id_lo()), reader.domain(), {b.random_beat()},
                                             {partial_strobe(h)}, 0, 5, BURST_INCR, false, keep);
      h.run_until([&] { return finished(wr) && dirty; }, 500);
      on = false;
      requests++;
      if (!finished(wr) || !done[wr].tag_issued || !dirty) {
        h.fail("calibration: write hit not issued, answered or marked dirty");
        return b.finish();
      }
      row_delay = int(dirty - done[wr].tag_issue_cycle);
      const uint64_t line = line_in_row(b, b.m.salts().current(), 0, 0, used);
      install.start(line);
      const uint64_t s = misser.read_line(line, uint8_t(misser.id_lo()), misser.domain(), keep);
      h.run_until([&] { return finished(s) && install.seen; }, 2000);
      requests++;
      if (!install.seen || !reads.done.count(line)) {
        h.fail("calibration: miss not filled");
        return b.finish();
      }
      fill_issue = int(install.seen) - row_delay - int(reads.done[line]);
      ar_to_data = int(reads.done[line] - reads.ar[line]);
      h.drain(2000, 10);
    }

    // clean lines to probe, cached under the old salts
    const int rounds = std::max(48, scaled(ctx, 96));
    std::vector<uint64_t> old_lines;
    for (int k = 0; k < rounds + 32; k++) {
      uint64_t line;
      do line = h.rand_range(1, (uint64_t{1} << 42) - 1);
      while (!used.insert(line).second);
      old_lines.push_back(line);
      prober.read_line(line, uint8_t(prober.id_lo() + k % 4), prober.domain());
      requests++;
    }
    if (!h.drain(100000, 10)) return b.finish();
    b.m.scan_arrays(true);

    Rekey rk(b);
    rk.scan_every = 0;
    if (!rk.start() || !rk.wait_walking()) {
      h.fail("the re-key walk did not start");
      return b.finish();
    }
    const SaltSet& salts = b.m.salts().current();
    const unsigned old_epoch = b.m.salts().epoch() ^ 1u;
    RowPasses passes(b);

    // cycles from a probed read's call to its PROBE_OLD, from the way it clears
    auto probe_delay = [&](uint64_t line, uint64_t called, int bank, int set) -> int {
      for (uint64_t c : passes.falls[{bank, set}])
        if (c > called) return int(c - called) - row_delay;
      (void)line;
      return -1;
    };
    int probe_lead = -1;
    size_t next_old = 0;
    auto take_old = [&](Placed& o) {
      while (next_old < old_lines.size()) {
        o.line = old_lines[next_old++];
        if (b.m.locate(o.line, o.bank, o.set, o.way) &&
            unsigned(h.backdoor.ways(o.bank, o.set)[size_t(o.way)].epoch) == old_epoch)
          return true;
      }
      return false;
    };
    for (int k = 0; k < 2; k++) {
      Placed o{0, 0, 0, 0};
      if (!take_old(o)) break;
      passes.watch(o.bank, o.set);
      const uint64_t called = h.cycle();
      const uint64_t s = prober.read_line(o.line, uint8_t(prober.id_lo() + 8), prober.domain(), keep);
      requests++;
      h.run_until([&] { return finished(s); }, 2000);
      const int d = probe_delay(o.line, called, o.bank, o.set);
      if (d > 0 && (probe_lead < 0 || d < probe_lead)) probe_lead = d;
      passes.forget(o.bank, o.set);
      h.drain(2000, 10);
    }
    if (probe_lead < 0) {
      h.fail("calibration: no PROBE_OLD hit seen clearing its way");
      return b.finish();
    }

    int round = 0, exercised = 0, retried_rounds = 0, plain_rounds = 0, missed_probes = 0, worst = 0;
    std::vector<int> by_bank(size_t(h.cfg.r), 0);
    for (; round < rounds; round++) {
      if (!(h.apb_rd(reg::STATUS) & 4)) break;
      Placed o{0, 0, 0, 0};
      if (!take_old(o)) break;

      // the missed line has the probed line's old row as its candidate row in that bank
      const uint64_t line = line_in_row(b, salts, o.bank, uint32_t(o.set), used);
      const auto sets = candidate_sets(line, salts, g);
      for (int bank = 0; bank < h.cfg.r; bank++) passes.watch(bank, int(sets[size_t(bank)]));
      install.start(line);
      const uint64_t miss = misser.read_line(line, uint8_t(misser.id_lo() + 4 + round % 4), misser.domain(), keep);
      requests++;
      if (!h.run_until([&] { return reads.ar.count(line) != 0; }, 1000)) {
        h.fail(fmt("round %d: no memory read of line %011llx", round, (unsigned long long)line));
        return b.finish();
      }
      const int delta = round % 7 - 3;
      const uint64_t aim = reads.ar[line] + uint64_t(ar_to_data + fill_issue - 1 + delta);
      if (h.cycle() + uint64_t(probe_lead) > aim) {
        h.fail(fmt("round %d: memory latency %d too short to aim the probe", round, latency));
        return b.finish();
      }
      h.tick(int(aim - uint64_t(probe_lead) - h.cycle()));
      const uint64_t probe = prober.read_line(o.line, uint8_t(prober.id_lo() + 8 + round % 4), prober.domain(), keep);
      requests++;
      h.run_until([&] { return finished(miss) && finished(probe) && install.seen; }, 3000);
      if (!finished(miss) || !finished(probe) || !install.seen || !reads.done.count(line)) {
        h.fail(fmt("round %d: miss of line %011llx or read of line %011llx not answered, or the miss not installed",
                   round, (unsigned long long)line, (unsigned long long)o.line));
        return b.finish();
      }
      const int64_t first = int64_t(reads.done[line]) + fill_issue;
      const int64_t alloc = int64_t(install.seen) - row_delay;
      const int64_t gap = alloc - first;
      worst = std::max(worst, int(gap));
      int ib, is, iw;
      b.m.locate(line, ib, is, iw);

      // ops that cleared a way in a candidate row, by their issue cycle
      std::vector<int64_t> clears;
      std::string near;
      for (int bank = 0; bank < h.cfg.r; bank++) {
        const std::pair<int, int> cand{bank, int(sets[size_t(bank)])};
        for (uint64_t c : passes.falls[cand]) {
          if (cand == std::make_pair(ib, is) && c == install.seen) continue;
          clears.push_back(int64_t(c) - row_delay);
          if (std::llabs(int64_t(c) - row_delay - first) <= 12)
            near += fmt(" %lld(b%d)", (long long)(int64_t(c) - row_delay - first), bank);
        }
      }
      if (passes.falls[{o.bank, o.set}].empty()) missed_probes++;
      const std::string what =
          fmt("round %d: FILL of line %011llx allocated %lld cycles after its first pass, ways of its candidate rows "
              "cleared by ops issued at%s, the read of old line %011llx in bank %d set %d called %d cycles ahead",
              round, (unsigned long long)line, (long long)gap, near.empty() ? " none near" : near.c_str(),
              (unsigned long long)o.line, o.bank, o.set, delta);
      h.note(what);
      const bool retried = gap >= RETRY_GAP;
      bool ahead = false;
      for (int64_t c : clears) {
        if (c == alloc - 1) h.fail(what + ": allocated right behind an op that cleared a way in its row");
        if (c >= first - 1 && c <= first + 2) ahead = true;
      }
      if (gap < 0 || (gap > 2 && !retried)) h.fail(what + ": neither the first pass nor a retried one");
      if (gap > RETRY_BOUND) h.fail(fmt("%s: later than the bound of %d", what.c_str(), RETRY_BOUND));
      if (retried && !ahead) h.fail(what + ": retried with no write to its rows one slot ahead");
      if (retried && ahead) {
        exercised++;
        by_bank[size_t(o.bank)]++;
      }
      (retried ? retried_rounds : plain_rounds)++;

      // the moved line and the filled line read back
      reader.read_line(o.line, uint8_t(reader.id_lo() + 4), reader.domain());
      misser.read_line(line, uint8_t(misser.id_lo() + 8), misser.domain());
      requests += 2;
      if (!h.drain(5000, 10)) return b.finish();
      int ob, os, ow;
      if (!b.m.locate(line, ib, is, iw)) h.fail(what + ": line not cached after its FILL");
      if (!b.m.locate(o.line, ob, os, ow)) h.fail(what + ": the probed line not cached after it moved");
      for (int bank = 0; bank < h.cfg.r; bank++) passes.forget(bank, int(sets[size_t(bank)]));
      if (h.errors()) return b.finish();
    }
    rk.wait_done(4'000'000);
    rk.check_after();
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen, (unsigned long long)requests));
    if (round < rounds / 2) h.fail(fmt("only %d of %d rounds ran before the walk ended", round, rounds));
    if (!exercised) h.fail("case not exercised: no FILL retried behind a PROBE_OLD that cleared a way in its row");
    std::string banks;
    for (int n : by_bank) banks += fmt(" %d", n);
    printf("tr2_fill_behind_probe rounds=%d retried_behind_probe=%d by_bank=%s retried=%d first_pass=%d "
           "probes_not_seen=%d worst_gap=%d row_delay=%d fill_issue=%d probe_lead=%d\n",
           round, exercised, banks.c_str(), retried_rounds, plain_rounds, missed_probes, worst, row_delay, fill_issue,
           probe_lead);
    note = fmt("%d FILLs with a read of an old line swept around them, %d retried behind the PROBE_OLD that moved it, "
               "%d allocated in their first pass, worst %d cycles past the first pass, %llu reads checked",
               round, exercised, plain_rounds, worst, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}
