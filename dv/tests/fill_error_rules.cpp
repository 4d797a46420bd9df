#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

// downstream reads of each line, with the cycles of their AR and of their last R beat
struct FillLog : Observer {
  Harness& h;
  std::map<uint64_t, int> reads;
  std::map<uint64_t, uint64_t> ar_at, done_at;
  std::map<uint8_t, uint64_t> line_of_id;
  explicit FillLog(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override {
    reads.clear();
    ar_at.clear();
    done_at.clear();
  }
  void on_dn_ar(uint8_t id, uint64_t addr, uint8_t, uint8_t, uint8_t) override {
    reads[addr >> 6]++;
    ar_at[addr >> 6] = h.cycle();
    line_of_id[id] = addr >> 6;
  }
  void on_dn_read_done(uint8_t, uint64_t line, const Line&, uint8_t) override { done_at[line] = h.cycle(); }
};

}  // namespace

// A miss whose fill memory answers with SLVERR or DECERR on either beat, with requests of other
// IDs and domains merged onto it while memory is slow: whole-line, narrow and WRAP reads, partial
// writes and a whole-line write. The reference model checks every response code and data beat. The
// test checks that the failed fill installs nothing, that a read after it reads memory again and
// that the memory line keeps its old value (the merged write data dropped).
CHT_TEST(fill_error_merged) {
  return verdict("fill_error_merged", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int D = std::min(4, h.cfg.domains);
    std::vector<Requester*> rq;
    for (int d = 0; d < D; d++) rq.push_back(&h.add_requester(uint8_t(32 * d), uint8_t(32 * d + 31), uint8_t(d), 16));
    FillLog fills(h);
    b.start();
    int rounds = std::max(8, int(16 * ctx.scale)), merged = 0;
    for (int k = 0; k < rounds; k++) {
      uint64_t x = 0xB10000 + uint64_t(k) * 0x137;
      uint8_t resp = k % 2 ? RESP_DECERR : RESP_SLVERR;
      int beat = (k / 2) % 2;
      bool head_write = (k / 4) % 2 == 1;
      h.dram.inject_read_error(x, resp, beat);
      h.dram.set_read_latency(x, 200);
      Completions c;
      Requester& r0 = *rq[0];
      if (head_write)
        partial_line_write(b, r0, x, 1, 0, c.cb());
      else
        r0.read_line(x, 1, 0, c.cb());
      if (!h.run_until([&] { return fills.reads[x] == 1; }, 5000)) {
        h.fail(fmt("round %d: the miss never read memory", k));
        h.drain();
        continue;
      }
      std::vector<uint64_t> joined;
      auto& r1 = *rq[size_t(1 % D)];
      auto& r2 = *rq[size_t(2 % D)];
      auto& r3 = *rq[size_t(3 % D)];
      joined.push_back(r1.read_line(x, uint8_t(r1.id_lo() + 2), r1.domain(), c.cb()));
      h.tick(3);
      joined.push_back(r2.issue_read((x << 6) + 36, uint8_t(r2.id_lo() + 3), r2.domain(), 0, 2, BURST_INCR, false, c.cb()));
      joined.push_back(r1.issue_read((x << 6) + 32, uint8_t(r1.id_lo() + 4), r1.domain(), 1, 5, BURST_WRAP, false, c.cb()));
      h.tick(5);
      joined.push_back(r2.issue_write((x << 6) + 32, uint8_t(r2.id_lo() + 5), r2.domain(), {b.random_beat()},
                                      {0x00FFFF00u}, 0, 5, BURST_INCR, false, c.cb()));
      joined.push_back(partial_line_write(b, r3, x, uint8_t(r3.id_lo() + 6), r3.domain(), c.cb()));
      if (k % 3 == 0) joined.push_back(r3.write_line(x, uint8_t(r3.id_lo() + 7), r3.domain(), b.random_line(), c.cb()));
      joined.push_back(r0.read_line(x, 1, 0, c.cb()));
      if (!h.run_until([&] { return fills.done_at.count(x) != 0; }, 5000)) h.fail(fmt("round %d: the fill never returned", k));
      uint64_t failed_at = fills.done_at[x];
      if (!h.drain(100000)) h.fail(fmt("round %d: requests did not complete", k));
      for (auto s : joined)
        if (c.finished(s) && c.at(s).accept_cycle < failed_at) merged++;
      int bank, set, way;
      if (fills.reads[x] == 1 && b.m.locate(x, bank, set, way))
        h.fail(fmt("round %d: line %011llx cached after its only fill failed", k, (unsigned long long)x));

      // afterwards: a read fetches the line again and sees memory's old value
      int reads = fills.reads[x];
      blocking_read(h, r0, x << 6, 2, 0);
      h.drain();
      if (fills.reads[x] == reads && !b.m.locate(x, bank, set, way))
        h.fail(fmt("round %d: a read after the failed fill neither read memory nor found the line", k));
    }
    if (b.m.failed_fills() != uint64_t(rounds)) h.fail(fmt("the model saw %llu failed fills, %d were injected", (unsigned long long)b.m.failed_fills(), rounds));
    note = fmt("%d failed fills, %d requests accepted before their fill failed, %llu answered SLVERR as their requests",
               rounds, merged, (unsigned long long)b.m.fill_error_responses());
    return b.finish();
  });
}

namespace {

struct WriteLog : Observer {
  Harness& h;
  std::map<uint64_t, std::vector<std::pair<uint64_t, uint8_t>>> answers;  // line -> (cycle, BRESP) per write
  explicit WriteLog(Harness& hh) : h(hh) { h.add_observer(this); }
  void on_reset() override { answers.clear(); }
  void on_dn_b(uint8_t, uint64_t line, uint8_t resp) override { answers[line].push_back({h.cycle(), resp}); }
};

}  // namespace

// Writes of a domain without ways, whole-line and partial, alone and with a second write of another
// ID merged behind them, go to memory, which answers SLVERR or DECERR. Their BRESP depends on no
// memory write, so every one is OKAY (the reference model allows SLVERR only to failed fills) and
// leaves before memory's answer. WB_ERROR is set, WB_ERR_ADDR holds the first line, and a read of
// a line afterwards returns what memory holds.
CHT_TEST(nonalloc_write_error_okay) {
  return verdict("nonalloc_write_error_okay", [&](std::string& note) {
    Bench b(ctx, watchdog());
    Harness& h = b.h;
    assert_mode(h);
    int d = std::min(3, h.cfg.domains - 1);
    Requester& rn = h.add_requester(0, 31, uint8_t(d), 16);
    WriteLog log(h);
    b.start();
    if (h.apb_write(reg::dom(d, reg::WAY_MASK), 0)) h.fail("WAY_MASK write refused");
    h.dram.knobs.write_lat_min = 200;
    h.dram.knobs.write_lat_max = 300;
    int rounds = std::max(8, int(16 * ctx.scale)), before_answer = 0;
    uint64_t first = 0;
    for (int k = 0; k < rounds; k++) {
      uint64_t x = 0xC40000 + uint64_t(k) * 0x53;
      h.dram.inject_write_error(x, k % 2 ? RESP_DECERR : RESP_SLVERR);
      Completions c;
      std::vector<uint64_t> writes;
      if (k % 4 < 2)
        writes.push_back(rn.write_line(x, uint8_t(1 + k % 8), uint8_t(d), b.random_line(), c.cb()));
      else
        writes.push_back(partial_line_write(b, rn, x, uint8_t(1 + k % 8), uint8_t(d), c.cb()));
      if (k % 3 == 0) writes.push_back(partial_line_write(b, rn, x, uint8_t(9 + k % 8), uint8_t(d), c.cb()));
      if (!h.drain(100000)) h.fail(fmt("round %d: writes did not complete", k));
      h.run_until([&] { return !log.answers[x].empty() && h.dram.idle(); }, 5000);
      auto& ans = log.answers[x];
      if (ans.empty() || ans[0].second == RESP_OKAY) {
        h.fail(fmt("round %d: line %011llx was not written to memory with an error answer (%zu memory writes, %zu requests, "
                   "first answer %u)",
                   k, (unsigned long long)x, ans.size(), writes.size(), ans.empty() ? 0u : unsigned(ans[0].second)));
        continue;
      }
      if (!first) first = x;
      // the first write is in the first memory write of the line, the second in it or a later one
      for (size_t i = 0; i < writes.size(); i++) {
        if (!c.finished(writes[i])) continue;
        uint64_t answer = i == 0 ? ans.front().first : ans.back().first;
        if (c.at(writes[i]).done_cycle < answer) before_answer++;
        else
          h.fail(fmt("round %d: the B of a write without ways left at cycle %llu, after memory answered its line at %llu",
                     k, (unsigned long long)c.at(writes[i]).done_cycle, (unsigned long long)answer));
      }
      // the data is lost, and a read returns memory's line
      blocking_read(h, rn, x << 6, 20, uint8_t(d));
      h.drain();
    }
    uint32_t irq = h.apb_rd(reg::IRQ_STATUS);
    uint64_t captured = uint64_t(h.apb_rd(reg::WB_ERR_ADDR_LO)) | (uint64_t(h.apb_rd(reg::WB_ERR_ADDR_HI) & 0xFFFF) << 32);
    if (!(irq & 2)) h.fail("IRQ_STATUS.WB_ERROR clear after failed memory writes");
    if (first && captured != first << 6)
      h.fail(fmt("WB_ERR_ADDR %012llx, the first failed write was to %012llx", (unsigned long long)captured,
                 (unsigned long long)(first << 6)));
    note = fmt("%d rounds, %d write responses before memory's error answer", rounds, before_answer);
    return b.finish();
  });
}
