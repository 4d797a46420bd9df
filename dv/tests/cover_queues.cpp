#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

constexpr int RESPONSE_QUEUE = 8;  // RQ_LINES and BQ_DEPTH

uint32_t hits(Harness& h) {
  uint32_t sum = 0;
  for (int d = 0; d < h.cfg.domains; d++) sum += h.apb_rd(reg::dom(d, reg::HIT_COUNT));
  return sum;
}

// Hits of several domains against a master that takes no response: admission needs space in
// the response queue, so exactly as many hits as the queue holds are looked up, and the rest
// wait until the master takes responses again.
void held_responses(Bench& b, const std::vector<Requester*>& rq, const std::vector<uint64_t>& lines, bool write,
                    const std::string& what) {
  Harness& h = b.h;
  for (auto* r : rq) r->set_ready(write ? 1.0 : 0.0, write ? 0.0 : 1.0);
  uint32_t before = hits(h);
  int issued = 0;
  for (size_t i = 0; i < lines.size(); i++) {
    Requester& r = *rq[i % rq.size()];
    uint8_t id = uint8_t(r.id_lo() + i / rq.size() % 4);
    if (write)
      r.write_line(lines[i], id, r.domain(), b.random_line());
    else
      r.read_line(lines[i], id, r.domain());
    issued++;
  }
  h.tick(2000);
  uint32_t looked_up = hits(h) - before;
  if (looked_up != uint32_t(RESPONSE_QUEUE))
    h.fail(fmt("%s: %u of %d hits looked up while the master held its ready low, the queue holds %d", what.c_str(),
               looked_up, issued, RESPONSE_QUEUE));
  for (auto* r : rq) r->set_ready(1.0, 1.0);
  h.drain();
  uint32_t total = hits(h) - before;
  if (total != uint32_t(issued)) h.fail(fmt("%s: %u hits counted after the drain, %d issued", what.c_str(), total, issued));
}

}  // namespace

// the R and B queues full behind a master that holds its ready low
CHT_TEST(cover_full_response_queues) {
  return verdict("cover_full_response_queues", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    auto rq = requesters(h, std::min(4, h.cfg.domains), 16);
    b.start();
    std::vector<uint64_t> lines;
    for (int i = 0; i < 24; i++) {
      uint64_t line = 0x61000 + uint64_t(i) * 0x1F7;
      lines.push_back(line);
      rq[size_t(i) % rq.size()]->read_line(line, 1, rq[size_t(i) % rq.size()]->domain());
    }
    h.drain();
    held_responses(b, rq, lines, false, "reads");
    held_responses(b, rq, lines, true, "writes");
    held_responses(b, rq, lines, false, "reads after writes");
    note = fmt("%zu hits a direction, %d held in the queue", lines.size(), RESPONSE_QUEUE);
    return b.finish();
  });
}
