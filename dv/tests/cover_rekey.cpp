#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

// A domain with an empty way mask hammering a few lines. None of its misses installs, so every
// access misses, line entries fill up, later requests wait on them and replay when the FILL
// decides, and the op stream is mostly REPLAY, NEW and FILL.
struct ReplayStream {
  Bench& b;
  Requester& r;
  std::vector<uint64_t> lines;
  int depth;
  bool on = false;
  uint64_t done = 0;
  int next = 0;

  ReplayStream(Bench& bench, Requester& req, uint64_t base, int count, int outstanding)
      : b(bench), r(req), depth(outstanding) {
    for (int i = 0; i < count; i++) lines.push_back(base + uint64_t(i) * 0x3D1);
    r.set_callback([this](const Txn&) { done++; });
  }

  // reads from the four IDs of the read partition, partial writes from one ID per line
  void step() {
    if (!on) return;
    while (r.outstanding() + int(r.queued()) < depth) {
      size_t pick = size_t(next++) % lines.size();
      uint64_t line = lines[pick];
      if (next % 5 == 0)
        partial_write(b, r, line, uint8_t(r.id_lo() + 4 + pick % 4), r.domain());
      else
        r.read_line(line, uint8_t(r.id_lo() + next % 4), r.domain());
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      step();
      b.h.tick();
    }
  }
};

uint32_t status(Harness& h) { return h.apb_rd(reg::STATUS); }

// domain 1 may not allocate and takes every entry, domain 0 none
void hammer_setup(Harness& h) {
  if (h.apb_write(reg::dom(1, reg::WAY_MASK), 0)) h.fail("WAY_MASK write of 0 refused");
  set_quotas(h, {{1, uint32_t(h.cfg.mshrs)}});
}

}  // namespace

// each re-key phase meeting each op kind at the decision: replays and fills while the salts
// are drawn slowly, while the key streams are computed, while the pipeline drains for the
// epoch flip and while it drains at the end of the walk
CHT_TEST(cover_rekey_phase_ops) {
  return verdict("cover_rekey_phase_ops", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& plain = h.add_requester(0, 15, 0, 8);
    Requester& hammer = h.add_requester(16, 31, 1, 2 * h.cfg.mshrs);
    b.start();
    h.dram.knobs.read_lat_min = 4;
    h.dram.knobs.read_lat_max = 12;
    for (int i = 0; i < 8; i++) plain.read_line(0x9200 + uint64_t(i), uint8_t(i), 0);
    h.drain();
    hammer_setup(h);
    ReplayStream stream(b, hammer, 0x7100, 3, h.cfg.mshrs + 8);

    // the hold before the epoch flip lasts only while ops are in flight, so the re-key is
    // started under the stream several times and cut by a reset once the walk has begun
    int attempts = 4;
    for (int attempt = 0; attempt < attempts; attempt++) {
      stream.on = true;
      stream.run(300 + 37 * uint64_t(attempt));
      rekey_start(h);
      uint64_t from = h.cycle();
      bool walking = false;
      while (!walking && h.cycle() - from < 20000) {
        stream.run(4);
        walking = (status(h) & 4) != 0;
      }
      if (!walking) h.fail(fmt("attempt %d: STATUS.WALKING not seen under the stream", attempt));
      stream.on = false;
      h.reset(2);
      h.wait_init();
      uint32_t st = status(h);
      if (st != 1) h.fail(fmt("attempt %d: STATUS %x after the reset, expected INIT_DONE alone", attempt, st));
      hammer_setup(h);
    }

    // a whole re-key: the stream runs through the slow draw, the key streams and the hold
    stream.on = true;
    stream.run(1500);
    uint64_t before_draw = stream.done;
    h.trng.valid_prob = 0.02;
    Rekey rk(b);
    rk.start();
    size_t words = rk.word_start + size_t(3 * h.cfg.r + 1);
    uint64_t draw_start = h.cycle();
    while (h.trng.log().size() < words && h.cycle() - draw_start < 200000) {
      stream.step();
      h.tick();
    }
    uint64_t during_draw = stream.done - before_draw;
    if (during_draw == 0) h.fail("no request completed while the TRNG was slow, the re-key stalled traffic");
    h.trng.valid_prob = 1.0;
    uint64_t wait_start = h.cycle();
    bool walking = false;
    while (!walking && h.cycle() - wait_start < 20000) {
      stream.run(8);
      walking = (status(h) & 4) != 0;
    }
    if (!walking) h.fail("STATUS.WALKING not seen after the slow draw");
    uint64_t walk_seen = h.cycle();

    // stream off, so most of the walk runs alone and gives its length
    stream.on = false;
    rk.wait_done(40ull * uint64_t(h.cfg.r * h.cfg.sets) + 200000);
    uint64_t walk_cycles = h.cycle() - walk_seen;
    h.drain();
    rk.check_after();

    // later re-keys: the stream starts shortly before the walk would end alone, and domain 0
    // reads its own lines in every slot the stream leaves, so the pipeline is full when the
    // last set has been walked
    if (h.apb_write(reg::dom(1, reg::MSHR_QUOTA), uint32_t(h.cfg.mshrs - 4))) h.fail("MSHR_QUOTA write refused");
    set_quotas(h, {{0, 4u}, {1, uint32_t(h.cfg.mshrs - 4)}});
    std::vector<uint64_t> own;
    for (int i = 0; i < 8; i++) own.push_back(0x9400 + uint64_t(i) * 0x11);
    for (auto line : own) plain.read_line(line, 1, 0);
    h.drain();
    size_t own_next = 0;
    auto own_reads = [&] {
      while (plain.outstanding() + int(plain.queued()) < 8) {
        plain.read_line(own[own_next % own.size()], uint8_t(own_next % 4), 0);
        own_next++;
      }
    };
    // repeated with the stream started at a different distance from the walk's end, because a
    // REPLAY reaches the decision during that drain only when its offer falls in its few cycles
    for (int round = 0; round < 4; round++) {
      Rekey rk2(b);
      rk2.start();
      if (!rk2.wait_walking()) h.fail(fmt("round %d: STATUS.WALKING not seen after the draw", round));
      uint64_t lead = 400 + 61 * uint64_t(round);
      uint64_t quiet = walk_cycles > lead ? walk_cycles - lead : 0;
      uint64_t walk2 = h.cycle();
      while (h.cycle() - walk2 < quiet) h.tick(64);
      stream.on = true;
      uint64_t end_start = h.cycle();
      bool busy = true;
      while (busy && h.cycle() - end_start < 200000) {
        for (int i = 0; i < 4; i++) {
          own_reads();
          stream.step();
          h.tick();
        }
        busy = (status(h) & 2) != 0;
      }
      if (busy) h.fail(fmt("round %d: the walk did not end under the replay stream", round));
      stream.run(300);
      stream.on = false;
      h.drain();
      rk2.check_after();
    }

    // the domain without ways installed nothing
    uint32_t occupancy = h.apb_rd(reg::dom(1, reg::OCCUPANCY));
    if (occupancy != 0) h.fail(fmt("OCCUPANCY of the domain without ways is %u", occupancy));
    note = fmt("%d re-keys cut after the flip, %llu requests of the stream, %llu while the TRNG was slow, walk of "
               "%llu cycles",
               attempts, (unsigned long long)stream.done, (unsigned long long)during_draw,
               (unsigned long long)walk_cycles);
    return b.finish();
  });
}
