#include <string>
#include <vector>

#include "test_util.h"

using namespace cht;

namespace {

int draw_words(const Harness& h) { return 3 * h.cfg.r + 1; }

// after initialization: epoch 0, no re-key, no interrupt, one salt draw taken from the TRNG
void check_init(Harness& h, const std::string& when) {
  h.wait_init();
  uint32_t status = h.apb_rd(reg::STATUS);
  if (status != 1) h.fail(fmt("%s: STATUS %x after initialization, expected INIT_DONE alone", when.c_str(), status));
  uint32_t irq = h.apb_rd(reg::IRQ_STATUS);
  if (irq != 0) h.fail(fmt("%s: IRQ_STATUS %x after reset", when.c_str(), irq));
  if (h.trng.log().size() != size_t(draw_words(h)))
    h.fail(fmt("%s: %zu TRNG words taken by initialization, one draw is %d", when.c_str(), h.trng.log().size(),
               draw_words(h)));
}

// lines installed after a reset sit where the salts drawn since that reset place them
void check_placement(Bench& b, Requester& r, uint64_t base, const std::string& when) {
  for (int i = 0; i < 6; i++) {
    uint64_t line = base + uint64_t(i) * 0x2F1;
    if (i % 2)
      r.read_line(line, 2, 0);
    else
      partial_write(b, r, line, 1, 0);
  }
  b.h.drain();
  if (b.m.scan_arrays(true)) b.h.fail(when + ": lines placed against the salts drawn after the reset");
}

// AXI readies stay low until initialization ends
void tick_in_init(Harness& h, int cycles, const std::string& when) {
  for (int i = 0; i < cycles; i++) {
    h.tick();
    if (h.s_arready() || h.s_awready() || h.s_wready()) {
      h.fail(fmt("%s: AXI ready high %d cycles after reset, before initialization ended", when.c_str(), i + 1));
      return;
    }
  }
}

bool wait_words(Harness& h, size_t words, uint64_t limit) {
  return h.run_until([&] { return h.trng.log().size() >= words; }, limit);
}

}  // namespace

// a reset in every state of the salt manager: while drawing, while computing key streams, at
// the install, idle, holding for the epoch flip, walking and draining the walk
CHT_TEST(cover_reset_salt_states) {
  return verdict("cover_reset_salt_states", [&](std::string& note) {
    Bench b(ctx);
    Harness& h = b.h;
    assert_mode(h);
    Requester& r = h.add_requester(0, 15, 0, 8);
    int words = draw_words(h);

    // stalled TRNG: initialization waits for it, and a reset there starts the draw again
    h.trng.valid_prob = 0.0;
    h.reset(2);
    tick_in_init(h, h.cfg.sets + 200, "stalled TRNG");
    if (h.apb_rd(reg::STATUS) & 1) h.fail("INIT_DONE set while the TRNG offered no word");
    h.trng.valid_prob = 1.0;
    h.tick(words / 2 + 1);
    h.trng.valid_prob = 0.0;
    h.tick(20);
    h.trng.valid_prob = 1.0;
    h.reset(2);
    check_init(h, "reset while drawing");

    // every cycle of the draw, the key stream computation and the install
    int last = words + h.cfg.tag_bits + 6;
    for (int d = 1; d <= last; d++) {
      h.reset(2);
      tick_in_init(h, d, fmt("initialization cut after %d cycles", d));
    }
    h.reset(2);
    check_init(h, "after the initialization sweep");
    check_placement(b, r, 0x21000, "after the initialization sweep");

    // every cycle around the end of the re-key's key streams, through the hold to the walk
    int hold_from = h.cfg.tag_bits - 3, hold_to = h.cfg.tag_bits + 3;
    for (int d = hold_from; d <= hold_to; d++) {
      h.reset(2);
      check_init(h, fmt("re-key sweep %d", d));
      rekey_start(h);
      if (!wait_words(h, size_t(2 * words), 10000)) h.fail("re-key drew no salts");
      h.tick(d);
    }
    h.reset(2);
    check_init(h, "after the re-key sweep");
    check_placement(b, r, 0x43000, "after the re-key sweep");

    // one walk on an empty cache, timed from the command to the interrupt
    if (h.apb_write(reg::IRQ_ENABLE, 1)) h.fail("IRQ_ENABLE write refused");
    Rekey rk(b);
    rk.scan_every = 0;
    rk.start();
    uint64_t start = rk.started;
    uint64_t limit = 40ull * uint64_t(h.cfg.r * h.cfg.sets) + 20000;
    if (!h.run_until([&] { return h.irq(); }, limit)) h.fail("no REKEY_DONE interrupt after the walk");
    uint64_t span = h.cycle() - start;
    if (span < 5ull * uint64_t(h.cfg.r * h.cfg.sets))
      h.fail(fmt("re-key took %llu cycles, under five a set", (unsigned long long)span));
    rk.check_after();

    // the same walk cut in its last cycles, while it drains
    std::vector<uint64_t> cuts = {span - 3, span - 2};
    for (auto cut : cuts) {
      h.reset(2);
      check_init(h, fmt("walk cut at %llu", (unsigned long long)cut));
      if (h.apb_write(reg::IRQ_ENABLE, 1)) h.fail("IRQ_ENABLE write refused");
      start = h.cycle();
      rekey_start(h);
      h.run_until([&] { return h.cycle() >= start + cut; }, cut + 10);
    }
    h.reset(2);
    check_init(h, "after the walk cuts");
    if (h.irq()) h.fail("o_irq high after reset");
    check_placement(b, r, 0x65000, "after the walk cuts");
    note = fmt("%d initialization cuts, %d re-key cuts, %zu walk cuts, walk of %llu cycles, %llu cycles in all", last,
               hold_to - hold_from + 1, cuts.size(), (unsigned long long)span, (unsigned long long)h.cycle());
    return b.finish();
  });
}
