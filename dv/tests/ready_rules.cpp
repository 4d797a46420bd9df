#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "ready_model.h"
#include "test_util.h"
#include "traffic.h"

using namespace cht;

namespace {

std::string causes(const ReadyModel& rm) {
  std::string s;
  for (auto& c : rm.low_causes) s += fmt("%s%s %llu", s.empty() ? "" : ", ", c.first.c_str(), (unsigned long long)c.second);
  return s.empty() ? "none" : s;
}

// every condition of the channel readiness table must have held a ready low
void require_causes(Harness& h, const ReadyModel& rm, const std::vector<const char*>& names) {
  for (auto n : names)
    if (!rm.low_causes.count(n)) h.fail(fmt("ready model: the condition '%s' never held a ready low", n));
}

}  // namespace

// Each condition of the channel readiness table is made to hold a ready low in turn, with the
// ready model checking ARREADY, AWREADY and WREADY in every cycle: a domain's queues filled behind a
// zero quota, a request of an ID that waits in another domain's queue, four writes whose W beats are
// held back, and erroneous requests filling their queue behind a same-ID miss on slow memory.
CHT_TEST(ready_conditions) {
  return verdict("ready_conditions", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    ReadyModel& rm = h.ready();
    int D = h.cfg.domains;
    Requester& r0 = h.add_requester(0, 255, 0, 32);
    Requester& r1 = h.add_requester(0, 255, 1 % D, 32);
    b.start();
    uint32_t q = uint32_t(h.cfg.mshrs / D);
    std::vector<uint64_t> hot;
    for (int i = 0; i < 16; i++) hot.push_back(0x5C0000 + uint64_t(i) * 0x45);
    for (auto l : hot) r1.read_line(l, 0x70, 1 % D);
    h.drain();

    int rounds = std::max(2, int(4 * ctx.scale));
    for (int k = 0; k < rounds; k++) {
      // domain 0 without a token: its queues fill, and the same IDs from domain 1 wait on the channels
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA[0] write of 0 refused");
      for (int i = 0; i < ReadyModel::QUEUE_DEPTH; i++) {
        r0.read_line(hot[size_t(i)], uint8_t(0x10 + i), 0);
        partial_line_write(b, r0, hot[size_t(8 + i)], uint8_t(0x20 + i), 0, nullptr);
      }
      h.tick(30);
      r1.read_line(hot[4], uint8_t(0x10 + k % 4), 1 % D);
      partial_line_write(b, r1, hot[5], uint8_t(0x20 + k % 4), 1 % D, nullptr);
      h.tick(60);
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q)) h.fail("MSHR_QUOTA[0] write refused");
      if (!h.drain(100000)) h.fail(fmt("round %d: queued requests did not complete", k));

      // one request more than a queue holds
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA[0] write of 0 refused");
      for (int i = 0; i < ReadyModel::QUEUE_DEPTH + 1; i++) {
        r0.read_line(hot[size_t(i)], uint8_t(0x10 + i), 0);
        partial_line_write(b, r0, hot[size_t(8 + i)], uint8_t(0x20 + i), 0, nullptr);
      }
      h.tick(60);
      if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q)) h.fail("MSHR_QUOTA[0] write refused");
      if (!h.drain(100000)) h.fail(fmt("round %d: queued requests did not complete", k));

      // W beats held back: four writes are accepted, the fifth waits
      h.opt.w_valid = 0.0;
      for (int i = 0; i < ReadyModel::W_WRITES + 2; i++)
        partial_line_write(b, r1, hot[size_t(i)], uint8_t(0x30 + i), 1 % D, nullptr);
      h.tick(80);
      h.opt.w_valid = 1.0;
      if (!h.drain(100000)) h.fail(fmt("round %d: writes did not complete after their W beats", k));

      // erroneous requests behind a same-ID miss fill the erroneous queue of each direction
      uint64_t x = 0x5E0000 + uint64_t(k) * 0x11;
      h.dram.set_read_latency(x, 400);
      r0.read_line(x, 0x44, 0);
      uint64_t y = 0x5F0000 + uint64_t(k) * 0x11;
      h.dram.set_read_latency(y, 400);
      partial_line_write(b, r0, y, 0x45, 0, nullptr);
      h.tick(20);
      uint8_t bad = uint8_t(D + k % (16 - D));
      for (int i = 0; i < ReadyModel::ERROR_QUEUE_DEPTH + 3; i++) {
        r0.issue_read(x << 6, 0x44, bad, 1, 5, BURST_INCR);
        r0.issue_write(y << 6, 0x45, bad, {b.random_beat(), b.random_beat()}, strobes_full(), 1, 5, BURST_INCR);
      }
      if (!h.drain(100000)) h.fail(fmt("round %d: erroneous requests did not complete", k));
    }
    require_causes(h, rm,
                   {"AR queue full", "AR ID waits in another queue", "AW queue full", "AW ID waits in another queue",
                    "four writes expect W beats"});
    if (rm.mismatches()) h.fail(fmt("ready model: %llu cycles differ", (unsigned long long)rm.mismatches()));
    note = fmt("%llu AR, %llu AW (%llu left to the data slots) and %llu W cycles checked; low by: %s",
               (unsigned long long)rm.ar_checked(), (unsigned long long)rm.aw_checked(),
               (unsigned long long)rm.aw_unknown(), (unsigned long long)rm.w_checked(), causes(rm).c_str());
    return b.finish();
  });
}

// random traffic with valid and ready throttles, erroneous requests and deep outstanding counts,
// with the ready model checking every cycle
CHT_TEST(random_ready) {
  return verdict("random_ready", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    ReadyModel& rm = h.ready();
    for (int i = 0; i < 4; i++) h.add_requester(uint8_t(16 * i), uint8_t(16 * i + 15), uint8_t(i % h.cfg.domains), 24);
    b.start();
    for (int i = 0; i < h.num_requesters(); i++) h.requester(i).set_ready(0.5 + 0.1 * i, 0.6);
    h.opt.ar_valid = 0.9;
    h.opt.aw_valid = 0.9;
    h.opt.w_valid = 0.5;
    h.dram.knobs.read_lat_min = 40;
    h.dram.knobs.read_lat_max = 300;
    h.dram.knobs.interleave = true;
    if (h.cfg.domains > 2) h.apb_write(reg::dom(2, reg::MSHR_QUOTA), 1);
    TrafficKnobs k;
    k.total = scaled(ctx, 8000);
    k.pool_lines = 2000;
    k.hot_lines = 32;
    k.p_illegal = 0.05;
    k.p_other_domain = 0.3;
    Traffic t(b, k);
    t.run();
    if (rm.mismatches()) h.fail(fmt("ready model: %llu cycles differ", (unsigned long long)rm.mismatches()));
    note = fmt("%d transactions, %llu AR, %llu AW (%llu left to the data slots) and %llu W cycles checked; low by: %s",
               t.completed(), (unsigned long long)rm.ar_checked(), (unsigned long long)rm.aw_checked(),
               (unsigned long long)rm.aw_unknown(), (unsigned long long)rm.w_checked(), causes(rm).c_str());
    return b.finish();
  });
}
