#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "hit_timing.h"
#include "test_util.h"

namespace cht {

namespace {

constexpr double MIN_CHECKED_SHARE = 0.5;
constexpr uint8_t ID_SPAN = 0x40;

// R beats per read and interleaves
struct ReadTrace : Observer {
  Harness& h;
  std::set<uint64_t> open;  // reads with a beat out and the last one still to come
  std::map<uint64_t, bool> erroneous;
  uint64_t beats = 0, interleaved = 0, interleaved_error = 0, dn_reads = 0;
  explicit ReadTrace(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override { open.clear(); }
  void on_up_accept(const Txn& t) override {
    if (!t.write) erroneous[t.serial] = !t.legal(h.cfg);
  }
  // a beat of one read while another read has beats still to come is an interleave
  void on_up_rbeat(const Txn& t, int beat) override {
    beats++;
    bool other = false, other_error = false;
    for (uint64_t s : open)
      if (s != t.serial) {
        other = true;
        other_error = other_error || erroneous[s];
      }
    if (other) {
      interleaved++;
      if (other_error || erroneous[t.serial]) interleaved_error++;
    }
    if (beat == t.len)
      open.erase(t.serial);
    else
      open.insert(t.serial);
  }
  void on_dn_ar(uint8_t, uint64_t, uint8_t, uint8_t, uint8_t) override { dn_reads++; }
};

std::vector<uint64_t> warm_lines(Harness& h, Requester& r, int n) {
  std::set<uint64_t> unique;
  while (int(unique.size()) < n) unique.insert(0x900000 + h.rand_range(0, 0xFFFFF));
  std::vector<uint64_t> lines(unique.begin(), unique.end());
  for (auto l : lines) r.read_line(l, r.id_lo(), r.domain());
  h.drain();
  return lines;
}

std::vector<Requester*> domain_requesters(Harness& h, int n, int max_out) {
  std::vector<Requester*> v;
  for (int i = 0; i < n; i++)
    v.push_back(&h.add_requester(uint8_t(ID_SPAN * i), uint8_t(ID_SPAN * i + ID_SPAN - 1), uint8_t(i % h.cfg.domains),
                                 max_out));
  return v;
}

// a read of one or two beats of a hot line, in one of the accepted forms
uint64_t legal_read(Harness& h, Requester& r, uint64_t line, uint8_t id, Completions& c) {
  switch (h.rand_range(0, 3)) {
    case 0:
      return r.issue_read((line << 6) | (h.rand_range(0, 1) << 5), id, r.domain(), 0, 5, BURST_INCR, false, c.cb());
    case 1:
      return r.issue_read((line << 6) | (h.rand_range(0, 63) & ~uint64_t(3)), id, r.domain(), 0, 2, BURST_INCR, false,
                          c.cb());
    case 2:
      return r.issue_read((line << 6) | 32, id, r.domain(), 1, 5, BURST_WRAP, false, c.cb());
    default:
      return r.issue_read(line << 6, id, r.domain(), 1, 5, BURST_INCR, false, c.cb());
  }
}

// with errors, a quarter are INCR bursts of three to eight beats (AxLEN above 1, so SLVERR)
int mixed_reads(const TestContext& ctx, const char* name, bool with_errors) {
  return verdict(name, [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int n = std::min(3, h.cfg.domains);
    auto rq = domain_requesters(h, n, 12);
    for (auto* r : rq) r->set_ready(0.3 + 0.6 * h.urand(), 1.0);
    ReadTrace trace(h);
    b.start();
    auto hot = warm_lines(h, *rq[0], 48);

    // four IDs per requester, so the same ID often has a read waiting
    const int reads = scaled(ctx, 1500);
    Completions c;
    std::map<uint8_t, std::vector<uint64_t>> by_id;
    uint64_t fresh = 0xA00000;
    int errors_issued = 0, misses_issued = 0;
    for (int k = 0; k < reads; k++) {
      Requester& r = *rq[size_t(h.rand_range(0, size_t(n) - 1))];
      uint8_t id = uint8_t(r.id_lo() + h.rand_range(0, 3));
      uint64_t serial;
      if (with_errors && h.urand() < 0.25) {
        uint8_t len = uint8_t(h.rand_range(2, 7));
        serial = r.issue_read(hot[h.rand_range(0, hot.size() - 1)] << 6, id, r.domain(), len, 5, BURST_INCR, false,
                              c.cb());
        errors_issued++;
      } else if (h.urand() < 0.1) {
        serial = legal_read(h, r, fresh++, id, c);
        misses_issued++;
      } else {
        serial = legal_read(h, r, hot[h.rand_range(0, hot.size() - 1)], id, c);
      }
      by_id[id].push_back(serial);
      h.tick(int(h.rand_range(0, 2)));
    }
    if (!h.drain(200000)) h.fail("reads did not complete");

    // beat order within a read is checked by the model's data and RRESP per beat, RLAST by the harness
    for (auto& kv : by_id) check_order(h, c, kv.second, fmt("RID %02x", kv.first));

    // a read whose ID has nothing waiting must go ahead of the beats waiting in the R queue, and with
    // random RREADY and several IDs in flight that happens often. Where its ID has a read waiting,
    // interleaving is allowed and not required, so only a run with no interleave at all fails.
    if (trace.interleaved == 0)
      h.fail(fmt("no R beat of one read left between the beats of another in %llu beats",
                 (unsigned long long)trace.beats));
    if (with_errors && trace.interleaved_error == 0)
      h.fail(fmt("no erroneous burst interleaved with another read in %llu beats (%d erroneous bursts)",
                 (unsigned long long)trace.beats, errors_issued));
    note = fmt("%d reads (%d erroneous, %d misses) on %zu IDs, %llu beats, %llu interleaved (%llu with an erroneous "
               "burst)",
               reads, errors_issued, misses_issued, by_id.size(), (unsigned long long)trace.beats,
               (unsigned long long)trace.interleaved, (unsigned long long)trace.interleaved_error);
    fprintf(stderr, "%s: %s\n", name, note.c_str());
    return b.finish();
  });
}

}  // namespace

// Hits on distinct IDs from two or three domains, one or two cycles apart, RREADY high. Each read's
// bound follows the interface (Timing) from the R beats around it. Reads that admission may have held
// back by the Flow control rules are counted, not timed, and at least MIN_CHECKED_SHARE of the hits
// must be timed.
CHT_TEST(interleave_hit_latency) {
  const char* name = "interleave_hit_latency";
  return verdict(name, [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int n = std::min(3, h.cfg.domains);
    auto rq = domain_requesters(h, n, 16);
    ReadTrace trace(h);
    HitTiming timing(h);
    b.start();
    auto hot = warm_lines(h, *rq[0], 48);
    uint64_t dn_before = trace.dn_reads;

    const int bursts = scaled(ctx, 60);
    Completions c;
    std::vector<uint64_t> all;
    std::vector<uint8_t> next_id(size_t(n), 0);
    for (int k = 0; k < bursts; k++) {
      int len = int(h.rand_range(6, 12));
      for (int i = 0; i < len; i++) {
        Requester& r = *rq[size_t((k + i) % n)];
        uint8_t id = uint8_t(r.id_lo() + next_id[size_t(r.index())]++ % ID_SPAN);
        all.push_back(r.read_line(hot[h.rand_range(0, hot.size() - 1)], id, r.domain(), c.cb()));
        h.tick(int(h.rand_range(1, 2)));
      }
      h.run_until([&] { return idle(h); }, 5000);
      h.tick(int(h.rand_range(0, 6)));
    }
    if (!h.drain(100000)) h.fail("reads did not complete");
    if (trace.dn_reads != dn_before)
      h.fail(fmt("%llu memory reads while only hits were expected", (unsigned long long)(trace.dn_reads - dn_before)));

    std::map<HitTiming::Case, uint64_t> cases;
    std::map<std::string, uint64_t> held_by;
    uint64_t checked = 0, worst = 0, late = 0;
    for (uint64_t s : all) {
      HitTiming::Expectation e = timing.expect(s);
      cases[e.kind]++;
      if (e.kind == HitTiming::HELD) held_by[e.why]++;
      if (!e.timed()) continue;
      checked++;
      worst = std::max(worst, e.latency);
      if (e.late() && late++ < 10) {
        const Txn& t = c.at(s);
        h.fail(fmt("RID %02x domain %u (%s): first beat %llu cycles after the AR handshake, bound %llu", t.id,
                   t.domain, HitTiming::name(e.kind), (unsigned long long)e.latency, (unsigned long long)e.bound));
      }
    }
    if (late > 10) h.fail(fmt("%llu read hits later than their bound in all", (unsigned long long)late));
    if (double(checked) < MIN_CHECKED_SHARE * double(all.size()))
      h.fail(fmt("only %llu of %zu hits were timed, fewer than %.0f%%", (unsigned long long)checked, all.size(),
                 100.0 * MIN_CHECKED_SHARE));
    std::string held;
    for (auto& kv : held_by) held += fmt(", %llu %s", (unsigned long long)kv.second, kv.first.c_str());
    note = fmt("%zu hits: %llu timed (%llu lone, %llu behind R in cycle 9, %llu behind their ID), worst %llu cycles, "
               "%llu late; %llu not timed (%llu RREADY low, %llu unfinished)%s; %llu interleaved beats",
               all.size(), (unsigned long long)checked, (unsigned long long)cases[HitTiming::LONE],
               (unsigned long long)cases[HitTiming::R_BUSY], (unsigned long long)cases[HitTiming::BEHIND_ID],
               (unsigned long long)worst, (unsigned long long)late, (unsigned long long)(all.size() - checked),
               (unsigned long long)cases[HitTiming::RREADY_LOW], (unsigned long long)cases[HitTiming::UNFINISHED],
               held.c_str(), (unsigned long long)trace.interleaved);
    fprintf(stderr, "%s: %s\n", name, note.c_str());
    return b.finish();
  });
}

CHT_TEST(interleave_mixed) { return mixed_reads(ctx, "interleave_mixed", false); }

CHT_TEST(interleave_errors) { return mixed_reads(ctx, "interleave_errors", true); }

}  // namespace cht

namespace cht {

// the interleave count of ReadTrace on made-up beats: two reads back to back, then interleaved
CHT_TEST(interleave_trace_selfcheck) {
  Harness h;
  ReadTrace trace(h);
  auto read = [&](uint64_t serial, uint8_t id, uint8_t len) {
    Txn t;
    t.serial = serial;
    t.id = id;
    t.len = len;
    t.burst = BURST_INCR;
    t.size = 5;
    trace.on_up_accept(t);
    return t;
  };
  Txn a = read(1, 0x10, 1), b = read(2, 0x20, 1), c = read(3, 0x30, 3), d = read(4, 0x40, 0);
  trace.on_up_rbeat(a, 0);
  trace.on_up_rbeat(a, 1);
  trace.on_up_rbeat(b, 0);
  trace.on_up_rbeat(b, 1);
  uint64_t serial_only = trace.interleaved;
  trace.on_up_rbeat(c, 0);
  trace.on_up_rbeat(d, 0);
  trace.on_up_rbeat(c, 1);
  trace.on_up_rbeat(c, 2);
  trace.on_up_rbeat(c, 3);
  uint64_t mixed = trace.interleaved - serial_only;
  bool errors_seen = trace.interleaved_error == 1;
  if (serial_only != 0 || mixed != 1 || !errors_seen)
    h.fail(fmt("interleave count %llu for reads back to back (expected 0), %llu for one beat between the beats of "
               "an erroneous burst (expected 1), %llu with an erroneous burst (expected 1)",
               (unsigned long long)serial_only, (unsigned long long)mixed, (unsigned long long)trace.interleaved_error));
  return h.errors();
}

}  // namespace cht
