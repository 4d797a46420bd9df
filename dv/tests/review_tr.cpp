#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "line_groups.h"
#include "test_util.h"

using namespace cht;

namespace {

// tag row written at the latest this many cycles after the first R beat of the miss's last target:
// the entry asks for its FILL before that beat leaves, the FILL is granted within two ready cycles,
// a retry is decided at its decide stage (4 cycles after the grant) and offered again through the
// picker (2 cycles), the retried FILL is granted behind one empty slot (2 cycles) and writes its
// tag row from the decision register (5 cycles after its grant); 2 + 4 + 2 + 2 + 5 = 15, with a
// stale-line check and a withheld offer on the way (2 cycles) and a margin of 7
constexpr int FILL_BOUND = 24;

HarnessOptions hang_watchdog() {
  HarnessOptions o;
  o.stall_limit = 4000;
  o.max_cycles = 4'000'000;
  return o;
}

// every response of the requesters: OKAY, the right number of beats, RLAST on the last
struct Responses {
  Harness& h;
  uint64_t seen = 0;
  explicit Responses(Harness& harness, const std::vector<Requester*>& rq) : h(harness) {
    for (auto* r : rq)
      r->set_callback([this](const Txn& t) {
        seen++;
        size_t beats = t.write ? 1 : size_t(t.len) + 1;
        if (t.resp.size() != beats) {
          h.fail(fmt("%s %02x of line %011llx: %zu responses, expected %zu", t.write ? "write" : "read", t.id,
                     (unsigned long long)line_of(t.addr), t.resp.size(), beats));
          return;
        }
        for (size_t k = 0; k < beats; k++)
          if (t.resp[k] != RESP_OKAY)
            h.fail(fmt("%s %02x of line %011llx: response %u, expected OKAY", t.write ? "write" : "read", t.id,
                       (unsigned long long)line_of(t.addr), t.resp[k]));
        if (!t.write && (t.rlast.empty() || !t.rlast.back()))
          h.fail(fmt("read %02x of line %011llx: no RLAST on its last beat", t.id,
                     (unsigned long long)line_of(t.addr)));
      });
  }
};

// completion of each downstream line read
struct FillWatch : Observer {
  Harness& h;
  std::map<uint64_t, uint64_t> done;
  explicit FillWatch(Harness& harness) : h(harness) { h.add_observer(this); }
  void on_dn_read_done(uint8_t, uint64_t line, const Line&, uint8_t) override { done[line] = h.cycle(); }
};

// memory read of one line, from its AR to its last R beat
struct MissWatch : Observer {
  Harness& h;
  uint64_t line = 0, ar_cycle = 0, fill_cycle = 0;
  explicit MissWatch(Harness& harness) : h(harness) { h.add_observer(this); }
  void start(uint64_t watched) {
    line = watched;
    ar_cycle = fill_cycle = 0;
  }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    if (line_of(addr) == line) ar_cycle = h.cycle();
  }
  void on_dn_read_done(uint8_t, uint64_t done, const Line&, uint8_t) override {
    if (done == line) fill_cycle = h.cycle();
  }
};

uint64_t fresh_line(Harness& h, std::set<uint64_t>& used) {
  for (;;) {
    uint64_t line = h.rand_range(1, (uint64_t{1} << 42) - 1);
    if (used.insert(line).second) return line;
  }
}

uint32_t partial_strobe(Harness& h) {
  uint32_t s = uint32_t(h.rng()) & uint32_t(h.rng());
  return s == 0xFFFFFFFFu ? 0x7FFFFFFFu : (s | 1u);
}

bool all_idle(const std::vector<Requester*>& rq) {
  for (auto* r : rq)
    if (!r->idle()) return false;
  return true;
}

// fixes the backdoor row layout so that the model can locate lines
void warm_and_scan(Bench& b, Requester& r, uint8_t domain, std::set<uint64_t>& used, std::vector<uint64_t>& out,
                   int n) {
  for (int i = 0; i < n; i++) {
    uint64_t line = fresh_line(b.h, used);
    out.push_back(line);
    r.read_line(line, uint8_t(r.id_lo()), domain);
  }
  if (!b.h.drain()) b.h.fail("warm-up reads did not drain");
  b.m.scan_arrays(true);
}

}  // namespace

// target service against a hit stream while read-merge-writes of one line, each with a read of the
// line behind it, hold the command queue's head and fills return at swept times
CHT_TEST(tr1_slot_reservation) {
  return verdict("tr1_slot_reservation", [&](std::string& note) {
    Bench b(ctx, hang_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 4, 8);
    Responses responses(h, rq);
    b.start();
    std::set<uint64_t> used;

    std::vector<uint64_t> hot;
    warm_and_scan(b, *rq[1], 1, used, hot, 17);
    const uint64_t merged = hot.back();
    hot.pop_back();

    const int rounds = scaled(ctx, 120);
    uint64_t issued = 0, misses = 0;
    for (int round = 0; round < rounds; round++) {
      const int latency = 12 + (round % 13) * 4;
      const int offset = (round * 7) % (latency + 12);
      h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = latency;
      h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 20;

      // misses whose targets are due as soon as their fills return
      for (int j = 0; j < 4; j++) rq[3]->read_line(fresh_line(h, used), uint8_t(48 + j), 3);
      for (int j = 0; j < 2; j++) partial_line_write(b, *rq[3], fresh_line(h, used), uint8_t(52 + j), 3, nullptr);
      misses += 6;
      h.tick(offset);

      // hit stream
      const int stream = 24 + (round % 5) * 8;
      for (int k = 0; k < stream; k++) {
        const uint64_t half = uint64_t(32 * (k & 1));
        rq[0]->issue_write((merged << 6) + half, uint8_t(k % 2), 0, {b.random_beat()}, {partial_strobe(h)}, 0, 5);
        rq[1]->issue_read((merged << 6) + half, uint8_t(16 + k % 4), 1, 0, 5);
        rq[2]->issue_read((hot[size_t(k) % hot.size()] << 6) + uint64_t(32 * ((k >> 1) & 1)), uint8_t(32 + k % 4), 2,
                          0, 5);
        if (k % 4 == 0) rq[2]->read_line(hot[size_t(k * 5 + 3) % hot.size()], uint8_t(36 + (k / 4) % 4), 2);
      }
      issued += uint64_t(stream) * 3 + uint64_t((stream + 3) / 4);
      if (!h.run_until([&] { return all_idle(rq); }, 20000)) {
        h.fail(fmt("round %d (memory latency %d, stream %d cycles after the misses): requests still outstanding "
                   "20000 cycles later",
                   round, latency, offset));
        break;
      }
    }
    issued += misses;
    h.drain();
    if (responses.seen != issued + hot.size() + 1)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen,
                 (unsigned long long)(issued + hot.size() + 1)));
    note = fmt("%d rounds, %llu requests with %llu misses, %llu reads checked", rounds, (unsigned long long)issued,
               (unsigned long long)misses, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// misses to four lines with shared candidate rows fill together, so their FILLs queue and issue back
// to back, and reads of every line follow the last fill at swept offsets
CHT_TEST(tr2_fill_row_read_behind) {
  return verdict("tr2_fill_row_read_behind", [&](std::string& note) {
    Bench b(ctx, hang_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 3, 8);
    Responses responses(h, rq);
    FillWatch fills(h);
    b.start();
    std::set<uint64_t> used;
    std::vector<uint64_t> warm;
    warm_and_scan(b, *rq[2], 2, used, warm, 16);
    const SaltSet& salts = b.m.salts().current();
    const Geometry& g = b.m.geometry();

    const int latency = 24;
    const size_t lines = 4;
    const int rounds = std::max(120, scaled(ctx, 240));
    int same_row = 0, banks = 0;
    uint64_t requests = warm.size();
    for (int round = 0; round < rounds; round++) {
      const int offset = round % 24;
      LineGroup group = line_group(fresh_line(h, used), salts, g, 2, lines);
      if (group.lines.size() < lines || !group_consistent(group, salts, g)) {
        h.fail(fmt("fewer than %zu lines share the candidate sets", lines));
        break;
      }
      banks = group.banks;

      // even lines dirty from partial writes, odd lines read, fills within a few cycles of each other
      for (size_t i = 0; i < lines; i++) {
        const uint64_t line = group.lines[i];
        used.insert(line);
        h.dram.set_read_latency(line, latency + int(h.rand_range(0, 4)));
        Requester& r = *rq[i % 2];
        const uint8_t id = uint8_t(16 * (i % 2) + i / 2);
        if (i % 2 == 0)
          partial_line_write(b, r, line, id, r.domain(), nullptr);
        else
          r.read_line(line, id, r.domain());
      }
      // in every other round, hits of other lines around the fills keep FILL offers waiting behind NEW
      // ops, and the FILLs then leave back to back more often
      if (round % 2) {
        for (int k = 0; k < 2 * latency; k++)
          rq[2]->issue_read((warm[size_t(k) % warm.size()] << 6) + uint64_t(32 * (k & 1)), uint8_t(40 + k % 4), 2, 0,
                            5);
        requests += uint64_t(2 * latency);
      }
      auto all_filled = [&] {
        for (uint64_t line : group.lines)
          if (!fills.done.count(line)) return false;
        return true;
      };
      if (!h.run_until(all_filled, 2000)) {
        h.fail(fmt("round %d: the fills of the group of line %011llx did not return", round,
                   (unsigned long long)group.lines[0]));
        break;
      }
      uint64_t last_fill = 0;
      for (uint64_t line : group.lines) last_fill = std::max(last_fill, fills.done[line]);
      if (h.cycle() < last_fill + uint64_t(offset)) h.tick(int(last_fill + uint64_t(offset) - h.cycle()));
      for (size_t i = 0; i < lines; i++) {
        if (i % 2)
          rq[2]->issue_read((group.lines[i] << 6) + 32, uint8_t(32 + i), 2, 0, 5);
        else
          rq[2]->read_line(group.lines[i], uint8_t(32 + i), 2);
      }
      requests += 2 * lines;
      if (!h.run_until([&] { return all_idle(rq); }, 5000)) {
        h.fail(fmt("round %d: requests still outstanding 5000 cycles after the fills", round));
        break;
      }

      // every line cached, and lines that share a row in different ways
      std::map<std::pair<int, int>, std::set<int>> ways_in_row;
      for (uint64_t line : group.lines) {
        int bank, set, way;
        if (!b.m.locate(line, bank, set, way)) {
          h.fail(fmt("round %d: line %011llx not cached after its FILL, with free ways in every candidate row", round,
                     (unsigned long long)line));
          continue;
        }
        auto& row = ways_in_row[{bank, set}];
        if (!row.empty()) same_row++;
        if (!row.insert(way).second) h.fail(fmt("round %d: two lines in way %d of one row", round, way));
      }
      if (h.errors()) break;
    }
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen, (unsigned long long)requests));
    if (same_row == 0) h.fail("no round placed two lines in one row, so the case was not exercised");
    printf("tr2_fill_row_read_behind rounds=%d lines_sharing_a_row=%d shared_banks=%d\n", rounds, same_row, banks);
    note = fmt("%d rounds, %d lines installed in a row another line of the round took, lines sharing %d banks, %llu "
               "reads checked",
               rounds, same_row, banks, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}

// FILLs of lines that have a candidate row which a one-line hit stream writes nearly every cycle
CHT_TEST(tr2_fill_hit_stream) {
  return verdict("tr2_fill_hit_stream", [&](std::string& note) {
    Bench b(ctx, hang_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, 4, 8);
    Responses responses(h, rq);
    b.start();
    std::set<uint64_t> used;
    std::vector<uint64_t> warm;
    warm_and_scan(b, *rq[0], 0, used, warm, 16);
    const SaltSet& salts = b.m.salts().current();
    const Geometry& g = b.m.geometry();

    // the streamed line, in a bank that its group shares
    uint64_t hot = 0;
    int hot_bank = -1, hot_set = -1;
    LineGroup group;
    for (uint64_t line : warm) {
      int bank, set, way;
      if (!b.m.locate(line, bank, set, way)) continue;
      LineGroup candidate = line_group(line, salts, g, 4, 64);
      if (bank < candidate.banks && candidate.lines.size() > 8 && group_consistent(candidate, salts, g)) {
        hot = line;
        hot_bank = bank;
        hot_set = set;
        group = candidate;
        break;
      }
    }
    if (hot_bank < 0) {
      h.fail("no warm line sits in a bank that its line group shares");
      return b.finish();
    }
    for (uint64_t line : group.lines) used.insert(line);

    uint64_t stream_issues = 0;
    bool counting = false;
    h.on_issue([&](const IssueEvent& e, const Txn*) {
      if (counting && e.line == hot) stream_issues++;
    });
    uint64_t requests = warm.size();
    // three readers of single beats, and every eighth request of the third a partial write
    auto feed = [&] {
      for (int k = 0; k < 3; k++)
        while (rq[size_t(k)]->queued() < 4) {
          const uint64_t addr = (hot << 6) + uint64_t(32 * (requests & 1));
          if (k == 2 && requests % 8 == 0)
            rq[2]->issue_write(addr, uint8_t(36 + requests % 2), 2, {b.random_beat()}, {partial_strobe(h)}, 0, 5);
          else
            rq[size_t(k)]->issue_read(addr, uint8_t(16 * k + requests % 4), uint8_t(k), 0, 5);
          requests++;
        }
    };
    h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 20;
    for (int i = 0; i < 200; i++) {
      feed();
      h.tick();
    }

    const int fills = std::min<int>(scaled(ctx, 48), int(group.lines.size()) - 1);
    int worst = 0, late = 0, never = 0, measured = 0;
    uint64_t busy_cycles = 0;
    counting = true;
    const uint64_t counted_from = h.cycle();
    for (int j = 0; j < fills; j++) {
      const uint64_t line = group.lines[size_t(j + 1)];
      h.dram.knobs.read_lat_min = h.dram.knobs.read_lat_max = 16 + (j % 9) * 3;
      uint64_t first_beat = 0;
      bool done = false;
      if (j % 3 == 2)
        partial_line_write(b, *rq[3], line, 52, 3, [&](const Txn& t) {
          first_beat = t.first_cycle;
          done = true;
        });
      else
        rq[3]->read_line(line, uint8_t(48 + j % 4), 3, [&](const Txn& t) {
          first_beat = t.first_cycle;
          done = true;
        });
      requests++;
      uint64_t installed = 0;
      int bank, set, way;
      const uint64_t start = h.cycle();
      while (h.cycle() - start < 3000) {
        feed();
        h.tick();
        if (!installed && b.m.locate(line, bank, set, way)) installed = h.cycle();
        if (installed && done) break;
        if (done && h.cycle() > first_beat + 200) break;
      }
      if (!done) {
        h.fail(fmt("miss %d to line %011llx: no response within 3000 cycles", j, (unsigned long long)line));
        break;
      }
      if (!installed) {
        never++;
        h.fail(fmt("miss %d to line %011llx: FILL did not write its tag row within 200 cycles of the first R beat "
                   "while line %011llx was streamed",
                   j, (unsigned long long)line, (unsigned long long)hot));
        continue;
      }
      const int wait = int(int64_t(installed) - int64_t(first_beat));
      worst = measured++ ? std::max(worst, wait) : wait;
      if (wait > FILL_BOUND) {
        late++;
        h.fail(fmt("miss %d to line %011llx: tag row written %d cycles after the first R beat, bound %d", j,
                   (unsigned long long)line, wait, FILL_BOUND));
      }
    }
    busy_cycles = h.cycle() - counted_from;
    counting = false;
    const double stream_rate = busy_cycles ? double(stream_issues) / double(busy_cycles) : 0.0;
    if (!h.run_until([&] { return all_idle(rq); }, 20000)) h.fail("the hit stream did not drain");
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen, (unsigned long long)requests));
    if (stream_rate < 0.75)
      h.fail(fmt("the hit stream issued in %.2f of the cycles, too few to keep its row busy", stream_rate));
    printf("tr2_fill_hit_stream fills=%d measured=%d worst_wait=%d bound=%d late=%d never=%d stream_rate=%.3f "
           "row=%d/%d: %s\n",
           fills, measured, worst, FILL_BOUND, late, never, stream_rate, hot_bank, hot_set,
           h.errors() ? "FAIL" : "PASS");
    note = fmt("%d FILLs beside a hit stream issuing in %.2f of the cycles, worst %d cycles after the first beat, "
               "bound %d",
               measured, stream_rate, worst, FILL_BOUND);
    return b.finish();
  });
}

// a miss with many readers fills while partial writes of one cached line from two domains hold the
// command queue's head and a third domain's misses issue between them, at swept fill times
CHT_TEST(tr1_last_slot) {
  return verdict("tr1_last_slot", [&](std::string& note) {
    Bench b(ctx, hang_watchdog());
    Harness& h = b.h;
    assert_mode(h);
    const int domains = h.cfg.domains;
    auto rq = requesters(h, 4, 16);
    Requester& readers = *rq[0];
    Requester& misser = *rq[3];
    Requester* writers[2] = {rq[1], rq[2]};
    Responses responses(h, rq);
    b.start();

    // quotas: the domain of the misses takes what the readers and writers leave
    std::vector<std::pair<int, uint32_t>> quotas;
    int given = 0;
    for (int d = domains - 1; d >= 0; d--) {
      if (d == 3) continue;
      const int q = d >= 4 ? 2 : d == 0 ? 4 : 3;
      quotas.push_back({d, uint32_t(q)});
      given += q;
    }
    quotas.push_back({3, uint32_t(h.cfg.mshrs - given)});
    for (auto& q : quotas)
      if (h.apb_write(reg::dom(q.first, reg::MSHR_QUOTA), q.second))
        h.fail(fmt("MSHR_QUOTA[%d] write of %u refused", q.first, q.second));

    // the miss's readers come from domain 0, the domains above 3 and the writing domains' read side
    std::vector<uint8_t> reader_domains = {0};
    for (int d = 4; d < domains; d++) reader_domains.push_back(uint8_t(d));
    if (reader_domains.size() < 3) reader_domains.insert(reader_domains.end(), {1, 2});

    std::set<uint64_t> used;
    std::vector<uint64_t> warm;
    warm_and_scan(b, readers, 0, used, warm, 8);
    uint64_t requests = warm.size();

    // memory read of the missed line, and issues of the written line
    MissWatch watch(h);
    uint64_t written = 0;
    std::vector<uint64_t> issues_of_written;
    h.on_issue([&](const IssueEvent& e, const Txn*) {
      if (e.is_write && e.line == written) issues_of_written.push_back(e.cycle);
    });

    const int rounds = scaled(ctx, 160);
    int round = 0, overlapped = 0, cached_rounds = 0;
    uint64_t writes = 0, misses = 0, reads_of_missed = 0;
    for (; round < rounds; round++) {
      // a cached line to write, moved on when a miss evicted it
      int bank, set, way;
      written = 0;
      for (size_t k = 0; k < warm.size() && !written; k++) {
        const uint64_t line = warm[(size_t(round) + k) % warm.size()];
        if (b.m.locate(line, bank, set, way)) written = line;
      }
      if (written)
        cached_rounds++;
      else
        written = warm[size_t(round) % warm.size()];

      // a read miss with readers of several IDs and domains, more than the entry's targets
      const uint64_t missed = fresh_line(h, used);
      watch.start(missed);
      issues_of_written.clear();
      const int latency = 40 + int(h.rand_range(0, 100));
      h.dram.set_read_latency(missed, latency);
      h.dram.knobs.read_lat_min = 16 + (round % 7) * 4;
      h.dram.knobs.read_lat_max = h.dram.knobs.read_lat_min + 24;
      h.dram.knobs.write_lat_min = h.dram.knobs.write_lat_max = 20;
      const int readers_count = 4 + round % 5;
      for (int k = 0; k < readers_count; k++) {
        const uint8_t domain = reader_domains[size_t(k) % reader_domains.size()];
        const uint8_t id = uint8_t(k);
        if (k == 0 || h.rand_range(0, 1))
          readers.read_line(missed, id, domain);
        else
          readers.issue_read((missed << 6) + 32 * h.rand_range(0, 1), id, domain, 0, 5);
      }
      reads_of_missed += uint64_t(readers_count);
      requests += uint64_t(readers_count);
      if (!h.run_until([&] { return watch.ar_cycle != 0; }, 2000)) {
        h.fail(fmt("round %d: no memory read of line %011llx", round, (unsigned long long)missed));
        break;
      }

      // partial writes of the cached line from two domains, back to back, from a swept offset
      // around the fill's first beat, with the third domain's misses spread between them
      const uint64_t release = watch.ar_cycle + uint64_t(latency);
      const int offset = -40 + int((uint64_t(round) * 11 + h.rand_range(0, 3)) % 53);
      const uint64_t start = uint64_t(int64_t(release) + offset);
      if (h.cycle() < start) h.tick(int(start - h.cycle()));
      const int write_count = 8 + int(h.rand_range(0, 24));
      const int miss_count = 4 + int(h.rand_range(0, 8));
      const int miss_gap = 1 + int(h.rand_range(0, 4));
      int sent_misses = 0;
      for (int k = 0; k < write_count; k++) {
        Requester& w = *writers[k % 2];
        const uint8_t domain = w.domain();
        w.issue_write((written << 6) + 32 * h.rand_range(0, 1), uint8_t(w.id_lo() + (k / 2) % 4), domain,
                      {b.random_beat()}, {partial_strobe(h)}, 0, 5);
      }
      writes += uint64_t(write_count);
      requests += uint64_t(write_count);
      for (int cycle = 0; sent_misses < miss_count; cycle++) {
        if (cycle % miss_gap == 0) {
          misser.issue_read((fresh_line(h, used) << 6) + 32 * h.rand_range(0, 1),
                            uint8_t(misser.id_lo() + sent_misses % 4), misser.domain(), 0, 5);
          sent_misses++;
        }
        h.tick();
      }
      misses += uint64_t(miss_count);
      requests += uint64_t(miss_count);

      if (!h.run_until([&] { return all_idle(rq); }, 20000)) {
        h.fail(fmt("round %d (fill %d cycles after its read, writes %d cycles from the fill, %d writes, %d "
                   "misses): requests still outstanding 20000 cycles later",
                   round, latency, offset, write_count, miss_count));
        break;
      }

      // writes of the line issued while the missed line's targets were served
      if (!watch.fill_cycle) {
        h.fail(fmt("round %d: the fill of line %011llx did not complete", round, (unsigned long long)missed));
        break;
      }
      for (uint64_t c : issues_of_written)
        if (c >= watch.fill_cycle && c <= watch.fill_cycle + 24) {
          overlapped++;
          break;
        }

      // the merged bytes, read back once the round is quiet
      readers.read_line(written, 15, 0);
      requests++;
      if (!h.run_until([&] { return all_idle(rq); }, 2000)) {
        h.fail(fmt("round %d: read of line %011llx after the writes did not complete", round,
                   (unsigned long long)written));
        break;
      }
    }
    h.drain();
    if (responses.seen != requests)
      h.fail(fmt("%llu responses for %llu requests", (unsigned long long)responses.seen,
                 (unsigned long long)requests));
    if (cached_rounds < round / 2)
      h.fail(fmt("the written line was cached in only %d of %d rounds", cached_rounds, round));
    printf("tr1_last_slot rounds=%d cached=%d overlapped=%d writes=%llu misses=%llu reads_of_missed=%llu\n", round,
           cached_rounds, overlapped, (unsigned long long)writes, (unsigned long long)misses,
           (unsigned long long)reads_of_missed);
    note = fmt("%d rounds, %d with writes of the cached line issued within 24 cycles of the fill, %llu partial "
               "writes, %llu misses, %llu reads of the missed lines, %llu reads checked",
               round, overlapped, (unsigned long long)writes, (unsigned long long)misses,
               (unsigned long long)reads_of_missed, (unsigned long long)b.m.reads_checked());
    return b.finish();
  });
}
