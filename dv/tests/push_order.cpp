#include <algorithm>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

// one request of a round: a hit, an erroneous request, or a miss served from the fill buffer
enum Kind { HIT, ERROR, SERVE };

const char* kind_name(Kind k) { return k == HIT ? "hit" : k == ERROR ? "error" : "serve"; }

struct Seen {
  uint64_t serial = 0;
  uint64_t accept = 0;
  uint64_t first = 0;
  bool done = false;
};

}  // namespace

// One ID, a read hit, an erroneous read and a read served from the fill buffer, issued back to
// back in every order. Each path reaches the R queue with its own latency, and the responses
// must still leave in acceptance order. The reference model checks data, RRESP and the order
// per ID; the test checks the order itself, that the three requests overlapped, and that the
// hit hit and the serve missed. The same is done for writes on the B channel.
CHT_TEST(push_order) {
  return verdict("push_order", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r = h.add_requester(0, 255, 0, 8);
    b.start();

    const uint8_t id = 0x2A;
    const uint8_t domain = 0;
    const uint8_t bad_domain = uint8_t(h.cfg.domains);
    const uint64_t hot = 0x51000;
    uint64_t next_miss = 0x5A000;
    r.read_line(hot, 0x01, domain);
    h.drain();

    std::vector<std::vector<Kind>> orders;
    std::vector<Kind> perm = {HIT, ERROR, SERVE};
    do orders.push_back(perm);
    while (std::next_permutation(perm.begin(), perm.end()));

    const int passes = std::max(2, scaled(ctx, 4));
    int rounds = 0, out_of_order = 0, overlapped = 0, spacing_worst = 0;
    for (int pass = 0; pass < passes; pass++)
      for (bool write : {false, true})
        for (const auto& order : orders) {
          // the fill returns as early as memory allows in odd passes, so the serve races the hit
          const uint64_t miss = next_miss;
          next_miss += 0x43;
          if (pass % 2) h.dram.set_read_latency(miss, 1);
          const uint32_t hits0 = h.apb_rd(reg::dom(domain, reg::HIT_COUNT));
          const uint32_t misses0 = h.apb_rd(reg::dom(domain, reg::MISS_COUNT));

          std::vector<Seen> seen(order.size());
          std::vector<uint64_t> serials;
          for (size_t i = 0; i < order.size(); i++) {
            auto cb = [&seen, i](const Txn& t) {
              seen[i].accept = t.accept_cycle;
              seen[i].first = t.first_cycle;
              seen[i].done = true;
            };
            const bool bad = order[i] == ERROR;
            const uint64_t line = order[i] == HIT ? hot : miss;
            const uint8_t dom = (bad && pass % 2 == 0) ? bad_domain : domain;
            uint64_t s;
            if (write) {
              // erroneous by domain in even passes, by burst (FIXED) in odd ones
              const uint8_t burst = (bad && pass % 2) ? BURST_FIXED : BURST_INCR;
              s = r.issue_write(line << 6, id, dom, {b.random_beat(), b.random_beat()}, {0x0F0F0F0Fu, 0xFFFF0000u}, 1,
                                5, burst, false, cb);
            } else {
              const uint8_t len = (bad && pass % 2) ? 2 : 1;
              s = r.issue_read(line << 6, id, dom, len, 5, BURST_INCR, false, cb);
            }
            seen[i].serial = s;
            serials.push_back(s);
          }
          if (!h.drain(200000)) h.fail(fmt("round %d did not complete", rounds));

          std::string what;
          for (size_t i = 0; i < order.size(); i++) what += std::string(i ? "," : "") + kind_name(order[i]);
          what = fmt("%s %s", write ? "write" : "read", what.c_str());

          // the requests were accepted in issue order, and each before the one ahead responded
          bool overlap = true;
          for (size_t i = 0; i < seen.size(); i++) {
            if (!seen[i].done) {
              h.fail(fmt("%s: request %zu never completed", what.c_str(), i));
              overlap = false;
              continue;
            }
            if (i == 0) continue;
            if (seen[i].accept <= seen[i - 1].accept) h.fail(fmt("%s: accepted out of issue order", what.c_str()));
            if (seen[i].accept >= seen[i - 1].first) overlap = false;
            spacing_worst = std::max(spacing_worst, int(seen[i].accept - seen[i - 1].accept));
          }
          if (overlap) overlapped++;
          else h.fail(fmt("%s: a request was accepted only after the one ahead of it responded", what.c_str()));

          // responses in acceptance order
          for (size_t i = 1; i < seen.size(); i++)
            if (seen[i].done && seen[i - 1].done && seen[i].first <= seen[i - 1].first) {
              out_of_order++;
              h.fail(fmt("%s: %s responded at cycle %llu, ahead of %s at %llu", what.c_str(), kind_name(order[i]),
                         (unsigned long long)seen[i].first, kind_name(order[i - 1]),
                         (unsigned long long)seen[i - 1].first));
            }

          // the hit hit and the serve missed
          const uint32_t hits = h.apb_rd(reg::dom(domain, reg::HIT_COUNT)) - hits0;
          const uint32_t misses = h.apb_rd(reg::dom(domain, reg::MISS_COUNT)) - misses0;
          if (hits != 1 || misses != 1)
            h.fail(fmt("%s: HIT_COUNT +%u and MISS_COUNT +%u, expected +1 each", what.c_str(), hits, misses));
          rounds++;
        }

    note = fmt("%d rounds, %d overlapped, %d out of order, widest acceptance spacing %d cycles", rounds, overlapped,
               out_of_order, spacing_worst);
    return b.finish();
  });
}
