#include <map>
#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

enum Kind { MISS, HIT, FILL_ERROR, SAME_LINE, ERRONEOUS, FULL_WRITE, OLD_LINE };

// One ID of one direction: a head miss on slow memory, then requests of every kind behind it.
// None of them is due before the head responds, so each keeps its entry (and a read its fill
// buffer slot) until then, and the kinds land in entries up to the last one.
struct Round {
  Bench& b;
  Requester& r;
  DownLog& log;
  bool write;
  uint8_t id;
  Completions done;
  std::vector<uint64_t> serials;
  std::map<uint64_t, uint8_t> expect;  // serial -> response every beat must carry
  std::map<uint64_t, int> reads;       // line -> downstream reads expected, -1 for at most one
  uint64_t next_line;

  Round(Bench& bench, Requester& req, DownLog& down, bool is_write, uint8_t ident, uint64_t base)
      : b(bench), r(req), log(down), write(is_write), id(ident), next_line(base) {}

  uint64_t fresh() {
    next_line += 0x1C3;
    return next_line;
  }

  void access(uint64_t line, uint8_t resp) {
    uint64_t s;
    if (write)
      s = partial_line_write(b, r, line, id, r.domain(), done.cb());
    else
      s = r.read_line(line, id, r.domain(), done.cb());
    serials.push_back(s);
    expect[s] = resp;
  }

  void head(int latency) {
    uint64_t line = fresh();
    b.h.dram.set_read_latency(line, latency);
    reads[line] = 1;
    access(line, RESP_OKAY);
  }

  void add(Kind k, const std::vector<uint64_t>& cached, size_t& cached_next) {
    Harness& h = b.h;
    switch (k) {
      case MISS: {
        uint64_t line = fresh();
        reads[line] = 1;
        access(line, RESP_OKAY);
        break;
      }
      case HIT:
      case OLD_LINE: {
        // an old line that the walk reached first is read from memory once
        uint64_t line = cached[cached_next++ % cached.size()];
        reads[line] = k == OLD_LINE ? -1 : 0;
        access(line, RESP_OKAY);
        break;
      }
      case FILL_ERROR: {
        uint64_t line = fresh();
        h.dram.inject_read_error(line, serials.size() % 2 ? RESP_DECERR : RESP_SLVERR, int(serials.size() / 2 % 2));
        reads[line] = 1;
        access(line, RESP_SLVERR);
        break;
      }
      case SAME_LINE: {
        // four targets fill the line entry, the next ones wait on it and on each other
        uint64_t line = fresh();
        reads[line] = 1;
        for (int i = 0; i < 6; i++) access(line, RESP_OKAY);
        break;
      }
      case ERRONEOUS: {
        uint64_t addr = fresh() << 6;
        uint64_t s;
        if (write)
          s = r.issue_write(addr, id, r.domain(), {b.random_beat(), b.random_beat(), b.random_beat()},
                            {~0u, ~0u, ~0u}, 2, 5, BURST_INCR, false, done.cb());
        else
          s = r.issue_read(addr, id, r.domain(), 2, 5, BURST_INCR, false, done.cb());
        serials.push_back(s);
        expect[s] = RESP_SLVERR;
        break;
      }
      case FULL_WRITE: {
        uint64_t line = fresh();
        uint64_t s;
        if (write) {
          s = r.write_line(line, id, r.domain(), b.random_line(), done.cb());
          reads[line] = 0;
        } else {
          s = r.read_line(line, id, r.domain(), done.cb());
          reads[line] = 1;
        }
        serials.push_back(s);
        expect[s] = RESP_OKAY;
        break;
      }
      default:
        break;
    }
  }

  // in request order, with the expected response codes and one memory read per missed line
  void check(const std::string& what) {
    Harness& h = b.h;
    check_order(h, done, serials, what);
    for (auto& e : expect) {
      if (!done.finished(e.first)) continue;
      const Txn& t = done.at(e.first);
      for (auto resp : t.resp)
        if (resp != e.second) {
          h.fail(fmt("%s: %s %011llx answered %u, expected %u", what.c_str(), t.write ? "write" : "read",
                     (unsigned long long)line_of(t.addr), resp, e.second));
          break;
        }
    }
    for (auto& l : reads) {
      int seen = log.reads.count(l.first) ? log.reads.at(l.first) : 0;
      if (l.second < 0 ? seen > 1 : seen != l.second)
        h.fail(fmt("%s: line %011llx read %d times from memory, expected %d", what.c_str(),
                   (unsigned long long)l.first, seen, l.second));
    }
  }
};

std::vector<uint64_t> install(Bench& b, Requester& r, uint64_t base, int count, uint8_t id) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; i++) {
    uint64_t line = base + uint64_t(i) * 0x2E5;
    lines.push_back(line);
    if (i % 2)
      r.read_line(line, id, r.domain());
    else
      partial_write(b, r, line, id, r.domain());
  }
  b.h.drain();
  return lines;
}

// the kinds in rotation, so that each kind starts at a different entry every round
std::vector<Kind> rotation(int round, bool walking) {
  std::vector<Kind> kinds = {MISS, walking ? OLD_LINE : HIT, FILL_ERROR, SAME_LINE, ERRONEOUS, FULL_WRITE};
  if (walking) {
    kinds.push_back(OLD_LINE);
    kinds.push_back(FULL_WRITE);
  }
  std::vector<Kind> out;
  for (size_t i = 0; i < kinds.size(); i++) out.push_back(kinds[(i + size_t(round)) % kinds.size()]);
  return out;
}

// requests behind a slow head of their ID, enough to take every entry
void run_round(Bench& b, Requester& r, DownLog& log, int round, bool walking, const std::vector<uint64_t>& cached,
               uint64_t base, const std::string& what) {
  Harness& h = b.h;
  log.reads.clear();
  int entries = h.cfg.mshrs;
  Round reads(b, r, log, false, uint8_t(0x40 + round % 4), base);
  Round writes(b, r, log, true, uint8_t(0x50 + round % 4), base + 0x800000);
  reads.head(600);
  writes.head(600);
  size_t next = size_t(round) * 3;
  auto kinds = rotation(round, walking);
  // plain misses first, as many as it takes to move the other kinds up to the last entries
  int misses = (round * 7) % (entries - 8);
  for (int i = 0; int(reads.serials.size() + writes.serials.size()) < entries + 8; i++) {
    Kind k = i < misses ? MISS : kinds[size_t(i - misses) / 2 % kinds.size()];
    (i % 2 ? writes : reads).add(k, cached, next);
  }
  h.drain();
  reads.check(what + " reads");
  writes.check(what + " writes");
}

// read misses of one ID behind a slow head take every entry, and each holds its line in the
// fill buffer until the head responds
void run_fill_round(Bench& b, Requester& r, DownLog& log, uint64_t base) {
  log.reads.clear();
  Round reads(b, r, log, false, 0x4F, base);
  reads.head(600);
  std::vector<uint64_t> none;
  size_t next = 0;
  while (int(reads.serials.size()) < b.h.cfg.mshrs + 8) reads.add(MISS, none, next);
  b.h.drain();
  reads.check("fill buffer round");
}

}  // namespace

// every MSHR entry through each of its paths: requests queued behind a slow miss of their ID
// keep their entries until it responds, so all of them are taken, and the kinds rotate over
// the entries from round to round, before and during a walk
CHT_TEST(cover_mshr_every_entry) {
  return verdict("cover_mshr_every_entry", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r = h.add_requester(0, 255, 0, 4 * h.cfg.mshrs);
    DownLog log(h);
    b.start();
    set_quotas(h, {{0, uint32_t(h.cfg.mshrs)}});
    auto cached = install(b, r, 0x30000, 24, 1);

    int rounds = 12;
    for (int round = 0; round < rounds; round++)
      run_round(b, r, log, round, false, cached, 0x100000 + uint64_t(round) * 0x10000, fmt("round %d", round));
    run_fill_round(b, r, log, 0x300000);
    b.m.scan_arrays(true);

    // during a walk: misses probe the old salts, old lines move into their entries
    auto old = install(b, r, 0x50000, 3 * h.cfg.mshrs, 2);
    Rekey rk(b);
    rk.start();
    if (!rk.wait_walking()) h.fail("STATUS.WALKING not seen");
    int walk_rounds = 0;
    for (int round = 0; round < rounds && (h.apb_rd(reg::STATUS) & 4); round++, walk_rounds++)
      run_round(b, r, log, round, true, old, 0x400000 + uint64_t(round) * 0x10000, fmt("walk round %d", round));
    if (walk_rounds < 2) h.fail(fmt("the walk ended after %d rounds, the stimulus missed the walk", walk_rounds));
    rk.wait_done(40ull * uint64_t(h.cfg.r * h.cfg.sets) + 200000);
    h.drain();
    rk.check_after();
    note = fmt("%d rounds before and %d during the walk, %d entries", rounds, walk_rounds, h.cfg.mshrs);
    return b.finish();
  });
}
