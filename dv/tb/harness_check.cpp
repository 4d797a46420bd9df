#include <map>
#include <vector>

#include "test_util.h"

namespace cht {

namespace {

// downstream read and write times per line
struct DownTimes : Observer {
  Harness& h;
  std::map<uint64_t, uint64_t> ar, read_done, write_done, b;
  explicit DownTimes(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_dn_ar(uint8_t, uint64_t addr, uint8_t, uint8_t, uint8_t) override { ar[line_of(addr)] = h.cycle(); }
  void on_dn_read_done(uint8_t, uint64_t line, const Line&, uint8_t) override { read_done[line] = h.cycle(); }
  void on_dn_write(uint8_t, uint64_t line, const Line&, bool) override { write_done[line] = h.cycle(); }
  void on_dn_b(uint8_t, uint64_t line, uint8_t) override { b[line] = h.cycle(); }
};

// A memory read of two beats ends one cycle after its first beat is due. The block may hold RREADY or BREADY
// low for a few cycles, hence the slack.
constexpr uint64_t SLACK = 40;

void expect_span(Harness& h, const char* what, const std::map<uint64_t, uint64_t>& from,
                 const std::map<uint64_t, uint64_t>& to, uint64_t line, uint64_t lo, uint64_t hi) {
  auto f = from.find(line);
  auto t = to.find(line);
  if (f == from.end() || t == to.end()) {
    h.fail(fmt("%s: line %011llx has no downstream transaction", what, (unsigned long long)line));
    return;
  }
  uint64_t span = t->second - f->second;
  if (span < lo || span > hi)
    h.fail(fmt("%s: line %011llx took %llu cycles, expected %llu to %llu", what, (unsigned long long)line,
               (unsigned long long)span, (unsigned long long)lo, (unsigned long long)hi));
}

}  // namespace

// the memory latency override and the admission and issue probes of the harness itself
CHT_TEST(harness_probes) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r = h.add_requester(0x00, 0x0F, 0, 8);
  Requester& w = h.add_requester(0x10, 0x1F, 1, 8);
  DownTimes down(h);
  std::vector<IssueEvent> events;
  h.on_issue([&](const IssueEvent& e, const Txn* x) {
    events.push_back(e);
    if (x && (x->write != e.is_write || x->id != e.id || line_of(x->addr) != e.line))
      h.fail("issue probe matched a transaction of another direction, ID or line");
  });
  std::vector<AdmissionEvent> admissions;
  h.on_admission([&](const AdmissionEvent& e, const Txn* x) {
    admissions.push_back(e);
    if (x && (x->write != e.is_write || x->id != e.id || line_of(x->addr) != e.line))
      h.fail("admission probe matched a transaction of another direction, ID or line");
    if (x && x->tag_issued)
      h.fail(fmt("admission probe: a request admitted in cycle %llu had issued in cycle %llu",
                 (unsigned long long)e.cycle, (unsigned long long)x->tag_issue_cycle));
  });
  b.start();

  // one read to an idle block is admitted in the cycle after its handshake and issues in the next
  const uint64_t slow = 0x123456, plain = 0x234567, asked = 0x345678, other = 0x456789;
  h.dram.set_read_latency(slow, 300);
  Txn first = blocking_read(h, r, slow << 6, 3, 0);
  if (!first.admission_seen)
    h.fail("admission probe: the first read was never admitted");
  else if (first.admission_cycle != first.accept_cycle + 1 || first.valid_cycle > first.accept_cycle)
    h.fail(fmt("admission probe: read ARVALID %llu, accepted %llu, admitted %llu; an idle block admits in the cycle "
               "after the handshake",
               (unsigned long long)first.valid_cycle, (unsigned long long)first.accept_cycle,
               (unsigned long long)first.admission_cycle));
  if (!first.tag_issued)
    h.fail("issue probe: the first read never issued");
  else if (first.tag_issue_cycle != first.accept_cycle + 2)
    h.fail(fmt("issue probe: read accepted %llu, issued %llu; an idle block issues in the cycle after the admission",
               (unsigned long long)first.accept_cycle, (unsigned long long)first.tag_issue_cycle));
  if (events.size() != 1 || events[0].is_write || events[0].is_error || events[0].id != 3 || events[0].domain != 0 ||
      events[0].line != slow)
    h.fail(fmt("issue probe: %zu events for one read, or its fields decoded wrong", events.size()));
  if (admissions.size() != 1 || admissions[0].is_write || admissions[0].is_error || admissions[0].id != 3 ||
      admissions[0].domain != 0 || admissions[0].line != slow)
    h.fail(fmt("admission probe: %zu events for one read, or its fields decoded wrong", admissions.size()));
  expect_span(h, "read latency set for one line", down.ar, down.read_done, slow, 301, 301 + SLACK);

  // the override is used once; other lines keep the random range
  blocking_read(h, r, plain << 6, 4, 0);
  expect_span(h, "read without an override", down.ar, down.read_done, plain,
              uint64_t(h.dram.knobs.read_lat_min) + 1, uint64_t(h.dram.knobs.read_lat_max) + 1 + SLACK);

  // latency asked per transaction
  h.dram.latency = [&](bool write, uint8_t, uint64_t line) { return !write && line == asked ? 250 : -1; };
  blocking_read(h, r, asked << 6, 5, 0);
  blocking_read(h, r, other << 6, 6, 0);
  h.dram.latency = nullptr;
  expect_span(h, "read latency from the callback", down.ar, down.read_done, asked, 251, 251 + SLACK);
  expect_span(h, "read the callback declines", down.ar, down.read_done, other,
              uint64_t(h.dram.knobs.read_lat_min) + 1, uint64_t(h.dram.knobs.read_lat_max) + 1 + SLACK);

  // a full-line write of a domain with no ways goes to memory, after its B upstream
  const uint64_t written = 0x567890;
  if (h.apb_write(reg::dom(1, reg::WAY_MASK), 0)) h.fail("WAY_MASK write refused");
  h.dram.set_write_latency(written, 400);
  Txn wr = blocking_write(h, w, written << 6, 0x12, 1, Bench::beats_of(b.random_line()), strobes_full());
  if (!wr.tag_issued) h.fail("issue probe: the write never issued");
  if (!wr.admission_seen || (wr.tag_issued && wr.admission_cycle >= wr.tag_issue_cycle))
    h.fail("admission probe: the write was not admitted ahead of its issue");
  if (admissions.empty() || !admissions.back().is_write || admissions.back().id != 0x12 ||
      admissions.back().domain != 1 || admissions.back().line != written)
    h.fail("admission probe: the write's event missing or decoded wrong");
  h.run_until([&] { return down.b.count(written) != 0; }, 400 + 20 * SLACK);
  expect_span(h, "write latency set for one line", down.write_done, down.b, written, 400, 400 + SLACK);

  if (h.issues_unmatched() || h.done_without_issue())
    h.fail(fmt("issue probe: %llu events without a transaction, %llu transactions done without an event",
               (unsigned long long)h.issues_unmatched(), (unsigned long long)h.done_without_issue()));
  if (h.issues_matched() != 5)
    h.fail(fmt("issue probe: %llu matched events for 5 requests", (unsigned long long)h.issues_matched()));
  if (h.admissions_unmatched() || h.done_without_admission())
    h.fail(fmt("admission probe: %llu events without a transaction, %llu transactions done without an event",
               (unsigned long long)h.admissions_unmatched(), (unsigned long long)h.done_without_admission()));
  if (h.admissions_matched() != 5 || admissions.size() != 5)
    h.fail(fmt("admission probe: %llu matched of %zu events for 5 requests", (unsigned long long)h.admissions_matched(),
               admissions.size()));
  int errors = b.finish();
  if (errors) fprintf(stderr, "harness_probes: first error: %s\n", h.first_error().c_str());
  return errors;
}

// A write of a domain with no ways is answered before it goes to memory. Memory holds AWREADY low
// for a while after that answer, and drain must not return before the write has reached memory.
CHT_TEST(harness_drain_late_write) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& w = h.add_requester(0x10, 0x1F, 1, 8);
  DownTimes down(h);
  b.start();
  if (h.apb_write(reg::dom(1, reg::WAY_MASK), 0)) h.fail("WAY_MASK write refused");

  const uint64_t line = 0x3579B;
  const uint64_t hold = 300;
  uint64_t release = UINT64_MAX;
  h.add_hook([&] { h.dram.knobs.aw_ready = h.cycle() < release ? 0.0 : 1.0; });
  Txn wr = blocking_write(h, w, line << 6, 0x13, 1, Bench::beats_of(b.random_line()), strobes_full(), 1, 5,
                          BURST_INCR, false, 2000);
  release = wr.done_cycle + hold;
  if (down.write_done.count(line)) h.fail("the write reached memory while AWREADY was held low");

  h.drain();
  if (!down.write_done.count(line))
    h.fail(fmt("drain returned at cycle %llu, and the write answered at cycle %llu never reached memory",
               (unsigned long long)h.cycle(), (unsigned long long)wr.done_cycle));
  else if (down.write_done[line] < release)
    h.fail(fmt("the write reached memory at cycle %llu, before AWREADY was released at cycle %llu",
               (unsigned long long)down.write_done[line], (unsigned long long)release));
  return b.finish();
}

}  // namespace cht
