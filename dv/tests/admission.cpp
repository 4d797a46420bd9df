#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vcht_llc.h"
#include "bench.h"
#include "test_util.h"
#include "verilated.h"

using namespace cht;

namespace {

// the interface's order table, error allowance and ingress queue depth
constexpr int ORDER_IDS = 4;
constexpr int ERR_ALLOWANCE = 2;
constexpr int INGRESS_DEPTH = 4;
// A domain with a request queued is admitted within a few rounds of 4 + 2 + 1 admissions. This bound
// is the test's own, because the interface gives none for masters that are not always ready.
constexpr uint64_t STARVE_CYCLES = 100;

void write_reg(Harness& h, uint32_t addr, uint32_t value, const char* what) {
  if (h.apb_write(addr, value)) h.fail(fmt("%s write of %u refused", what, value));
}

struct DomainRegs {
  uint32_t quota = 0, in_use = 0, hits = 0, misses = 0, occupancy = 0;
};

DomainRegs read_regs(Harness& h, int d) {
  DomainRegs r;
  r.quota = h.apb_rd(reg::dom(d, reg::MSHR_QUOTA));
  r.in_use = h.apb_rd(reg::dom(d, reg::MSHR_IN_USE));
  r.hits = h.apb_rd(reg::dom(d, reg::HIT_COUNT));
  r.misses = h.apb_rd(reg::dom(d, reg::MISS_COUNT));
  r.occupancy = h.apb_rd(reg::dom(d, reg::OCCUPANCY));
  return r;
}

// downstream reads answered, for lower bounds on when a held request may move
struct MemoryAnswers : Observer {
  std::vector<uint64_t> cycles;
  Harness* h = nullptr;
  void on_dn_read_done(uint8_t, uint64_t, const Line&, uint8_t) override { cycles.push_back(h->cycle()); }
};

}  // namespace

// Three reading domains at weights 4:2:1 behind one AR channel, each master keeping more reads
// outstanding than its ingress queue holds. A full queue stalls the channel for every domain, so
// admissions follow the channel's 1:1:1 order and the weights cannot act.
CHT_TEST(order_wrr_three_domains) {
  return verdict("order_wrr_three_domains", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    const int D = 3;
    const uint32_t weights[D] = {4, 2, 1};
    std::vector<Requester*> r;
    for (int d = 0; d < D; d++) r.push_back(&h.add_requester(uint8_t(16 * d), uint8_t(16 * d + 15), uint8_t(d), 48));
    b.start();
    // every entry to the three domains, so tokens never hold them back
    for (int d = D; d < h.cfg.domains; d++) write_reg(h, reg::dom(d, reg::MSHR_QUOTA), 0, "MSHR_QUOTA");
    write_reg(h, reg::dom(0, reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs / 2), "MSHR_QUOTA");
    write_reg(h, reg::dom(1, reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs / 4), "MSHR_QUOTA");
    write_reg(h, reg::dom(2, reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs / 4), "MSHR_QUOTA");

    // Each domain keeps to four IDs, so its ID partition never holds it back.
    const int N = 64;
    std::vector<std::vector<uint64_t>> lines(D);
    for (int d = 0; d < D; d++)
      for (int i = 0; i < N; i++) {
        lines[size_t(d)].push_back(0x700000 + uint64_t(d) * 0x40000 + uint64_t(i) * 0x29);
        r[size_t(d)]->read_line(lines[size_t(d)].back(), uint8_t(16 * d + (i & 3)), uint8_t(d));
      }
    h.drain();

    // ingress queue contents from the port's acceptances and the pipeline's issues
    struct Accepts : Observer {
      std::vector<int64_t> count = std::vector<int64_t>(3, 0);
      void on_up_accept(const Txn& t) override {
        if (!t.write && t.domain < 3) count[t.domain]++;
      }
    } accepts;
    h.add_observer(&accepts);
    std::vector<int64_t> admitted(D, 0);
    h.on_issue([&](const IssueEvent& e, const Txn*) {
      if (!e.is_write && !e.is_error && e.domain < D) admitted[e.domain]++;
    });

    // queue depths at the start of each cycle, the channel's stalls, and each domain's longest wait
    // for an admission while its queue held a request
    std::vector<int64_t> depth(D, 0), last_admitted(D, 0);
    std::vector<uint64_t> waiting(D, 0), longest_wait(D, 0), stall_at(D, 0);
    int64_t most_queued = 0;
    uint64_t stalls = 0, bad_stalls = 0, first_bad = 0;
    int bad_depth = 0, bad_domain = 0;
    h.add_hook([&] {
      const PortSample& s = h.last_sample();
      if (s.rst_n && s.s_arvalid && !s.s_arready) {
        stalls++;
        int d = s.s_aruser;
        if (d < D) stall_at[size_t(d)]++;
        if (d >= D || depth[size_t(d)] < INGRESS_DEPTH) {
          if (!bad_stalls++) {
            first_bad = h.cycle() - 1;
            bad_domain = d;
            bad_depth = d < D ? int(depth[size_t(d)]) : -1;
          }
        }
      }
      for (int d = 0; d < D; d++) {
        bool moved = admitted[size_t(d)] != last_admitted[size_t(d)];
        waiting[size_t(d)] = depth[size_t(d)] > 0 && !moved ? waiting[size_t(d)] + 1 : 0;
        longest_wait[size_t(d)] = std::max(longest_wait[size_t(d)], waiting[size_t(d)]);
        last_admitted[size_t(d)] = admitted[size_t(d)];
        depth[size_t(d)] = accepts.count[size_t(d)] - admitted[size_t(d)];
        most_queued = std::max(most_queued, depth[size_t(d)]);
      }
    });

    std::vector<uint64_t> done(D, 0), next(D, 0);
    for (int d = 0; d < D; d++) r[size_t(d)]->set_callback([&done, d](const Txn&) { done[size_t(d)]++; });
    auto feed = [&] {
      for (int d = 0; d < D; d++) {
        Requester& q = *r[size_t(d)];
        while (q.queued() < 8) {
          uint64_t k = next[size_t(d)]++;
          uint64_t l = lines[size_t(d)][k % N];
          q.issue_read((l << 6) + 32 * ((k / N) & 1), uint8_t(16 * d + (k & 3)), uint8_t(d), 0, 5);
        }
      }
    };
    for (int d = 0; d < D; d++) write_reg(h, reg::dom(d, reg::WEIGHT), weights[d], "WEIGHT");
    for (int i = 0; i < 500; i++) {
      feed();
      h.tick();
    }
    const int window = 4000;
    std::vector<uint64_t> start = done;
    std::fill(longest_wait.begin(), longest_wait.end(), 0);
    int starved = 0;
    for (int i = 0; i < window; i++) {
      feed();
      h.tick();
      for (int d = 0; d < D; d++)
        if (r[size_t(d)]->queued() == 0) starved++;
    }
    if (starved) h.fail(fmt("a master ran out of queued requests in %d cycles", starved));
    std::vector<uint64_t> wait = longest_wait;

    // the channel's order: a third of the completions each
    double n[D], total = 0;
    for (int d = 0; d < D; d++) total += n[d] = double(done[size_t(d)] - start[size_t(d)]);
    std::string split;
    for (int d = 0; d < D; d++) {
      double share = total > 0 ? n[d] / total : 0.0;
      split += fmt("%s%.0f", d ? ":" : "", n[d]);
      if (std::abs(share * D - 1.0) > 0.10)
        h.fail(fmt("domain %d (weight %u) completed %.0f of %.0f reads in %d cycles, share %.3f, the channel's order "
                   "gives %.3f within 10%%",
                   d, weights[d], n[d], total, window, share, 1.0 / D));
    }
    for (int d = 0; d < D; d++)
      if (wait[size_t(d)] > STARVE_CYCLES)
        h.fail(fmt("domain %d waited %llu cycles for an admission with a request in its queue", d,
                   (unsigned long long)wait[size_t(d)]));
    fprintf(stderr, "completions %s in %d cycles, longest waits %llu, %llu and %llu cycles\n", split.c_str(), window,
            (unsigned long long)wait[0], (unsigned long long)wait[1], (unsigned long long)wait[2]);
    for (int d = 0; d < D; d++) r[size_t(d)]->set_callback(nullptr);
    h.drain();
    if (most_queued > INGRESS_DEPTH)
      h.fail(fmt("%lld reads of one domain accepted and not yet issued, its queue holds %d", (long long)most_queued,
                 INGRESS_DEPTH));
    if (bad_stalls)
      h.fail(fmt("AR stalled in %llu cycles with the head's queue not full, first in cycle %llu (domain %d, %d queued)",
                 (unsigned long long)bad_stalls, (unsigned long long)first_bad, bad_domain, bad_depth));
    note = fmt("weights 4:2:1, %s single-beat read hits in %d cycles; AR stalled %llu cycles (heads of domains "
               "%llu:%llu:%llu), every one on a full queue; longest wait for admission %llu:%llu:%llu cycles",
               split.c_str(), window, (unsigned long long)stalls, (unsigned long long)stall_at[0],
               (unsigned long long)stall_at[1], (unsigned long long)stall_at[2], (unsigned long long)wait[0],
               (unsigned long long)wait[1], (unsigned long long)wait[2]);
    return b.finish();
  });
}

// erroneous reads with a domain outside the range, most with the ID of a slow miss of domain 0
CHT_TEST(order_errors_outside_domains) {
  return verdict("order_errors_outside_domains", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& rx = h.add_requester(0, 255, 0, 16);
    int admitted_errors = 0, answered_errors = 0, most_waiting = 0;
    h.on_issue([&](const IssueEvent& e, const Txn*) {
      if (!e.is_error) return;
      admitted_errors++;
      most_waiting = std::max(most_waiting, admitted_errors - answered_errors);
    });
    b.start();
    const int D = h.cfg.domains;
    std::vector<DomainRegs> before;
    for (int d = 0; d < D; d++) before.push_back(read_regs(h, d));

    h.dram.knobs.read_lat_min = 600;
    h.dram.knobs.read_lat_max = 700;
    const uint8_t id = 0x5A;
    const uint64_t miss_line = 0xD0000;
    std::vector<uint64_t> same_id, other_id, log;
    uint64_t miss = r0.read_line(miss_line, id, 0, [&log](const Txn& t) { log.push_back(t.serial); });
    h.tick(20);
    // every out-of-range domain value, so that AxUSER mod DOMAINS names every domain
    const int errors = 16 - D;
    for (int k = 0; k < errors; k++) {
      uint8_t user = uint8_t(D + k);
      bool same = k % 4 != 3;
      uint64_t s = rx.issue_read((miss_line + 1 + uint64_t(k)) << 6, same ? id : uint8_t(0x60 + k), user, 1, 5,
                                 BURST_INCR, false, [&](const Txn& t) {
                                   log.push_back(t.serial);
                                   answered_errors++;
                                   if (t.resp.empty() || t.resp[0] != RESP_SLVERR)
                                     h.fail(fmt("erroneous read with AxUSER %u answered %u", t.domain,
                                                t.resp.empty() ? 0u : t.resp[0]));
                                 });
      (same ? same_id : other_id).push_back(s);
    }

    // while the miss is outstanding: the errors wait, within their allowance, and no domain counts them
    h.tick(300);
    std::vector<DomainRegs> held;
    for (int d = 0; d < D; d++) held.push_back(read_regs(h, d));
    int waiting = admitted_errors - answered_errors, most_held = most_waiting;
    if (answered_errors != 0) h.fail(fmt("%d erroneous reads answered ahead of the same-ID miss", answered_errors));
    if (most_waiting > ERR_ALLOWANCE)
      h.fail(fmt("%d erroneous requests admitted and unanswered at once, allowance %d", most_waiting, ERR_ALLOWANCE));
    for (int d = 0; d < D; d++) {
      uint32_t expected_in_use = d == 0 ? 1u : 0u;
      if (held[size_t(d)].in_use != expected_in_use)
        h.fail(fmt("MSHR_IN_USE[%d] is %u with the errors held, expected %u", d, held[size_t(d)].in_use,
                   expected_in_use));
      if (held[size_t(d)].quota != before[size_t(d)].quota) h.fail(fmt("MSHR_QUOTA[%d] changed", d));
    }
    h.drain();

    std::vector<DomainRegs> after;
    for (int d = 0; d < D; d++) after.push_back(read_regs(h, d));
    for (int d = 0; d < D; d++) {
      const DomainRegs& a = after[size_t(d)];
      const DomainRegs& p = before[size_t(d)];
      uint32_t more_misses = d == 0 ? 1u : 0u, more_lines = d == 0 ? 1u : 0u;
      if (a.in_use != 0) h.fail(fmt("MSHR_IN_USE[%d] left at %u", d, a.in_use));
      if (a.quota != p.quota) h.fail(fmt("MSHR_QUOTA[%d] changed", d));
      if (a.hits != p.hits) h.fail(fmt("HIT_COUNT[%d] moved by %u", d, a.hits - p.hits));
      if (a.misses != p.misses + more_misses)
        h.fail(fmt("MISS_COUNT[%d] moved by %u, expected %u", d, a.misses - p.misses, more_misses));
      if (a.occupancy != p.occupancy + more_lines)
        h.fail(fmt("OCCUPANCY[%d] moved by %u, expected %u", d, a.occupancy - p.occupancy, more_lines));
    }

    // the errors of the miss's ID answer after it, in request order
    auto pos = [&](uint64_t s) {
      auto it = std::find(log.begin(), log.end(), s);
      return it == log.end() ? -1 : int(it - log.begin());
    };
    int last = pos(miss);
    if (last < 0) h.fail("the miss never completed");
    for (uint64_t s : same_id) {
      int p = pos(s);
      if (p < 0) h.fail(fmt("erroneous read serial %llu never completed", (unsigned long long)s));
      else if (p < last) h.fail(fmt("erroneous read serial %llu answered out of request order", (unsigned long long)s));
      last = std::max(last, p);
    }
    if (answered_errors != errors) h.fail(fmt("%d of %d erroneous reads answered", answered_errors, errors));
    // Once the miss has answered, a response counted here only when its R beats have left, while
    // the allowance returns when the response enters the R queue, so no bound is checked then.
    note = fmt("%d erroneous reads (%zu with the miss's ID), at most %d admitted while held behind the miss "
               "(%d at the sample); no domain's MSHR_IN_USE, HIT_COUNT, MISS_COUNT or OCCUPANCY counted them",
               errors, same_id.size(), most_held, waiting);
    return b.finish();
  });
}

// A domain's ID partition full of slow misses; a request of one of those IDs admitted around the
// cycle that ID's last response leaves; then a request of a new ID, and one of another domain.
CHT_TEST(order_partition_full_reuse) {
  return verdict("order_partition_full_reuse", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    MemoryAnswers mem;
    mem.h = &h;
    h.add_observer(&mem);
    Requester& r0 = h.add_requester(0, 255, 0, 16);
    Requester& r1 = h.add_requester(0, 255, 1, 16);
    h.on_admission([](const AdmissionEvent&, const Txn*) {});
    b.start();
    // domain 0 gets twice its tokens, so that its tokens never hold it back
    const uint32_t share = uint32_t(h.cfg.mshrs / h.cfg.domains);
    write_reg(h, reg::dom(h.cfg.domains - 1, reg::MSHR_QUOTA), 0, "MSHR_QUOTA");
    write_reg(h, reg::dom(0, reg::MSHR_QUOTA), 2 * share, "MSHR_QUOTA");
    const uint64_t hot = 0xE0000;
    r0.read_line(hot, 0x30, 0);
    h.drain();
    const int latency = 300;
    h.dram.knobs.read_lat_min = latency;
    h.dram.knobs.read_lat_max = latency;

    std::map<uint64_t, Txn> seen;
    auto keep = [&seen](const Txn& t) { seen[t.serial] = t; };
    const int rounds = 24;
    int calibrated = -1, close = 0, other_late = 0;
    uint64_t next_line = 0xF0000;
    for (int k = 0; k < rounds; k++) {
      // four slow misses fill domain 0's partition
      std::vector<uint64_t> misses;
      for (int i = 0; i < ORDER_IDS; i++) misses.push_back(r0.read_line(next_line++, uint8_t(0x10 + i), 0, keep));
      if (!h.run_until([&] { return r0.queued() == 0; }, 200)) h.fail("misses not accepted");
      h.tick(4);
      const uint64_t start = h.cycle();
      const size_t answers = mem.cycles.size();

      // the same ID as the first miss, timed to the end of that miss
      int offset = calibrated < 0 ? latency / 2 : calibrated + (k % 12) - 8;
      h.tick(std::max(1, offset));
      uint64_t same = r0.read_line(hot, 0x10, 0, keep);
      uint64_t fresh = r0.read_line(hot, 0x14, 0, keep);
      uint64_t other = r1.read_line(hot, 0x50, 1, keep);
      h.drain();

      const Txn& first = seen[misses[0]];
      const Txn& s = seen[same];
      const Txn& f = seen[fresh];
      const Txn& o = seen[other];
      if (!s.admission_seen || !f.admission_seen || !o.admission_seen) {
        h.fail(fmt("round %d: a request completed without an admission event", k));
        continue;
      }
      if (calibrated < 0) calibrated = int(first.first_cycle - start);
      if (s.first_cycle <= first.done_cycle) h.fail(fmt("round %d: the same-ID read answered before the miss", k));
      if (std::llabs(int64_t(s.admission_cycle) - int64_t(first.first_cycle)) <= 3) close++;
      fprintf(stderr, "round %d: same-ID read admitted at %lld against the miss's first beat, fifth ID at %lld\n", k,
              (long long)(int64_t(s.admission_cycle) - int64_t(first.first_cycle)),
              (long long)(int64_t(f.admission_cycle) - int64_t(first.first_cycle)));
      // the new ID needs an entry, and none is free before memory has answered a miss
      uint64_t first_answer = mem.cycles.size() > answers ? mem.cycles[answers] : UINT64_MAX;
      if (f.admission_cycle < first_answer)
        h.fail(fmt("round %d: a fifth ID of domain 0 admitted at %llu, before memory answered any of its misses "
                   "(%llu)",
                   k, (unsigned long long)f.admission_cycle, (unsigned long long)first_answer));
      // another domain is not held by domain 0's partition
      if (o.admission_cycle > o.valid_cycle + 32) other_late++;
    }
    if (other_late) h.fail(fmt("%d rounds: domain 1 waited more than 32 cycles for admission", other_late));
    if (close == 0) h.fail("no round admitted the same-ID read within 3 cycles of the miss's response");
    note = fmt("%d rounds, %d with the same-ID read admitted within 3 cycles of the miss's first beat", rounds, close);
    return b.finish();
  });
}
