#include "bench.h"

using namespace cht;

CHT_TEST(smoke) {
  Bench b(ctx);
  Harness& h = b.h;
  Requester& r = h.add_requester(0x00, 0x0F, 0, 8);

  // requests valid from the first cycle after reset; ready must wait for INIT_DONE
  uint64_t first_ready = 0;
  h.add_hook([&] {
    if (!first_ready && (h.s_arready() || h.s_awready() || h.s_wready())) first_ready = h.cycle();
  });
  h.reset(4);
  uint64_t reset_end = h.cycle();
  Line d0 = b.random_line();
  r.write_line(0x1000, 1, 0, d0);
  r.read_line(0x1000, 2, 0);
  r.read_line(0x2345, 2, 0);
  uint64_t init_seen = 0;
  while (h.cycle() - reset_end < 200000) {
    uint32_t s = h.apb_rd(reg::STATUS);
    if (s & 1) {
      init_seen = h.cycle();
      break;
    }
  }
  if (!init_seen) h.fail("INIT_DONE never set");
  if (first_ready && first_ready + 3 < init_seen) {
    char buf[160];
    snprintf(buf, sizeof buf, "AXI ready high at cycle %llu, INIT_DONE first read at %llu",
             (unsigned long long)first_ready, (unsigned long long)init_seen);
    h.fail(buf);
  }
  if (h.cycle() - reset_end < uint64_t(h.cfg.sets)) h.fail("INIT_DONE set before the state sweep could finish");
  h.drain();

  // read back, partial writes, narrow reads, wrap
  Txn t = blocking_read(h, r, 0x1000 << 6, 3, 0);
  Beat hb = b.random_beat();
  blocking_write(h, r, (0x1000 << 6) + 32, 4, 0, {hb}, {0x0000FFFFu}, 0, 5);
  blocking_read(h, r, (0x1000 << 6) + 32, 5, 0, 1, 5, BURST_WRAP);
  blocking_read(h, r, (0x1000 << 6) + 7, 5, 0, 0, 0);
  blocking_write(h, r, (0x2345 << 6) + 3, 6, 1, {hb}, {0x8u}, 0, 0);
  blocking_read(h, r, (0x2345 << 6), 7, 2, 1, 5);
  for (int i = 0; i < 16; i++) r.read_line(0x3000 + i * 0x40, uint8_t(i), uint8_t(i % h.cfg.domains));
  h.drain();
  for (int i = 0; i < 16; i++) r.read_line(0x3000 + i * 0x40, uint8_t(i), uint8_t((i + 1) % h.cfg.domains));
  if (h.apb_rd(reg::STATUS) & 0x8) h.fail("STATUS.EPOCH is 1 after reset");
  return b.finish();
}
