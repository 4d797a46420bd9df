#include <cstdio>

#include "bench.h"

using namespace cht;

namespace {
std::string fmt(const char* f, unsigned long long a, unsigned long long b = 0, unsigned long long c = 0) {
  char buf[256];
  snprintf(buf, sizeof buf, f, a, b, c);
  return buf;
}
}  // namespace

CHT_TEST(apb_regs) {
  Bench b(ctx);
  Harness& h = b.h;
  const Config& c = h.cfg;
  h.reset(3);

  // before INIT_DONE: the port answers, a re-key is refused
  if (!h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY accepted before INIT_DONE");
  h.wait_init();

  auto expect = [&](uint32_t addr, uint32_t value, const char* name) {
    uint32_t v = 0;
    bool err = h.apb_read(addr, v);
    if (err) h.fail(fmt("read of %s (0x%03llx) answered PSLVERR", addr) + " " + name);
    if (v != value) h.fail(std::string(name) + fmt(": read %08llx, expected %08llx", v, value));
  };
  uint32_t config = uint32_t(c.log2_r) | uint32_t(c.ways) << 4 | uint32_t(c.mshrs) << 9 | uint32_t(c.domains) << 16 |
                    uint32_t(c.index_bits - 6) << 20 | uint32_t(c.capacity_kib / 64) << 24;
  expect(reg::ID, 0x43484C01u, "ID");
  expect(reg::CONFIG, config, "CONFIG");
  expect(reg::STATUS, 1, "STATUS");
  expect(reg::CMD, 0, "CMD");
  expect(reg::IRQ_STATUS, 0, "IRQ_STATUS");
  expect(reg::IRQ_ENABLE, 0, "IRQ_ENABLE");
  expect(reg::WB_ERR_ADDR_LO, 0, "WB_ERR_ADDR_LO");
  expect(reg::WB_ERR_ADDR_HI, 0, "WB_ERR_ADDR_HI");
  uint32_t all_ways = c.ways >= 32 ? 0xFFFFFFFFu : (1u << c.ways) - 1;
  for (int d = 0; d < c.domains; d++) {
    expect(reg::dom(d, reg::WAY_MASK), all_ways, "WAY_MASK");
    expect(reg::dom(d, reg::OCC_CAP), uint32_t(c.r * c.sets * c.ways), "OCC_CAP");
    expect(reg::dom(d, reg::MSHR_QUOTA), uint32_t(c.mshrs / c.domains), "MSHR_QUOTA");
    expect(reg::dom(d, reg::WEIGHT), 1, "WEIGHT");
    expect(reg::dom(d, reg::OCCUPANCY), 0, "OCCUPANCY");
    expect(reg::dom(d, reg::HIT_COUNT), 0, "HIT_COUNT");
    expect(reg::dom(d, reg::MISS_COUNT), 0, "MISS_COUNT");
    expect(reg::dom(d, reg::MSHR_IN_USE), 0, "MSHR_IN_USE");
  }
  if (h.irq()) h.fail("o_irq high after reset");

  // read-only registers refuse writes and keep their value
  std::vector<std::pair<uint32_t, const char*>> ro = {{reg::ID, "ID"},
                                                      {reg::CONFIG, "CONFIG"},
                                                      {reg::STATUS, "STATUS"},
                                                      {reg::WB_ERR_ADDR_LO, "WB_ERR_ADDR_LO"},
                                                      {reg::WB_ERR_ADDR_HI, "WB_ERR_ADDR_HI"}};
  for (int d = 0; d < c.domains; d++)
    for (uint32_t off : {reg::OCCUPANCY, reg::HIT_COUNT, reg::MISS_COUNT, reg::MSHR_IN_USE}) ro.push_back({reg::dom(d, off), "per-domain RO"});
  for (auto& x : ro) {
    uint32_t before = 0, after = 0;
    h.apb_read(x.first, before);
    if (!h.apb_write(x.first, ~before)) h.fail(std::string("write to read-only ") + x.second + fmt(" (0x%03llx) not refused", x.first));
    h.apb_read(x.first, after);
    if (after != before) h.fail(std::string("refused write changed ") + x.second);
  }

  // unmapped offsets: PSLVERR, reads return zero
  std::vector<uint32_t> unmapped = {0x020, 0x024, 0x0FC, 0x0F0, uint32_t(0x100 + 0x20 * c.domains), 0x7FC, 0xFFC};
  if (c.domains < 16) unmapped.push_back(uint32_t(0x100 + 0x20 * c.domains + 0x4));
  for (uint32_t a : unmapped) {
    uint32_t v = 1;
    if (!h.apb_read(a, v)) h.fail(fmt("read of unmapped 0x%03llx not answered PSLVERR", a));
    if (v != 0) h.fail(fmt("read of unmapped 0x%03llx returned %08llx", a, v));
    if (!h.apb_write(a, 0xFFFFFFFFu)) h.fail(fmt("write to unmapped 0x%03llx not refused", a));
  }
  expect(reg::ID, 0x43484C01u, "ID after unmapped writes");

  // misaligned offsets: PSLVERR, nothing changes
  for (uint32_t a : {0x001u, 0x006u, 0x013u, 0x102u, 0x10Du}) {
    uint32_t v = 0;
    if (!h.apb_read(a, v)) h.fail(fmt("read of misaligned 0x%03llx not answered PSLVERR", a));
    if (!h.apb_write(a, 0xFFFFFFFFu)) h.fail(fmt("write to misaligned 0x%03llx not refused", a));
  }
  expect(reg::IRQ_ENABLE, 0, "IRQ_ENABLE after misaligned writes");
  expect(reg::dom(0, reg::WAY_MASK), all_ways, "WAY_MASK after misaligned writes");

  // writes are cut to the field's width
  if (h.apb_write(reg::IRQ_ENABLE, 0xFFFFFFFFu)) h.fail("IRQ_ENABLE write refused");
  expect(reg::IRQ_ENABLE, 0x3, "IRQ_ENABLE cut to [1:0]");
  if (h.apb_write(reg::dom(0, reg::WEIGHT), 0xFFFFFFF5u)) h.fail("WEIGHT write refused");
  expect(reg::dom(0, reg::WEIGHT), 0x5, "WEIGHT cut to [3:0]");
  if (h.apb_write(reg::dom(0, reg::WAY_MASK), 0xFFFFFFFFu)) h.fail("WAY_MASK write refused");
  expect(reg::dom(0, reg::WAY_MASK), all_ways, "WAY_MASK cut to WAYS bits");
  h.apb_write(reg::IRQ_ENABLE, 0);
  h.apb_write(reg::dom(0, reg::WEIGHT), 1);

  // read-write registers
  if (h.apb_write(reg::IRQ_ENABLE, 0x3)) h.fail("IRQ_ENABLE write refused");
  expect(reg::IRQ_ENABLE, 0x3, "IRQ_ENABLE");
  h.apb_write(reg::IRQ_ENABLE, 0);
  for (int d = 0; d < c.domains; d++) {
    uint32_t mask = uint32_t(0x5A5A5A5Au >> d) & all_ways;
    if (h.apb_write(reg::dom(d, reg::WAY_MASK), mask)) h.fail("WAY_MASK write refused");
    expect(reg::dom(d, reg::WAY_MASK), mask, "WAY_MASK written");
    if (h.apb_write(reg::dom(d, reg::OCC_CAP), uint32_t(100 + d))) h.fail("OCC_CAP write refused");
    expect(reg::dom(d, reg::OCC_CAP), uint32_t(100 + d), "OCC_CAP written");
    if (h.apb_write(reg::dom(d, reg::WEIGHT), uint32_t(d & 0xF))) h.fail("WEIGHT write refused");
    expect(reg::dom(d, reg::WEIGHT), uint32_t(d & 0xF), "WEIGHT written");
  }

  // quotas: a write that lifts the sum above MSHRS is refused and changes nothing
  uint32_t q = uint32_t(c.mshrs / c.domains);
  if (!h.apb_write(reg::dom(0, reg::MSHR_QUOTA), q + 1)) h.fail("MSHR_QUOTA write above the sum accepted");
  expect(reg::dom(0, reg::MSHR_QUOTA), q, "MSHR_QUOTA after a refused write");
  if (h.apb_write(reg::dom(1, reg::MSHR_QUOTA), 0)) h.fail("MSHR_QUOTA write to 0 refused");
  if (h.apb_write(reg::dom(0, reg::MSHR_QUOTA), 2 * q)) h.fail("MSHR_QUOTA write within the sum refused");
  expect(reg::dom(0, reg::MSHR_QUOTA), 2 * q, "MSHR_QUOTA written");
  if (!h.apb_write(reg::dom(2 % c.domains, reg::MSHR_QUOTA), q + 1)) h.fail("MSHR_QUOTA over the sum accepted");

  // IRQ_STATUS is write-one-to-clear with nothing set: stays zero
  if (h.apb_write(reg::IRQ_STATUS, 0x3)) h.fail("IRQ_STATUS write refused");
  expect(reg::IRQ_STATUS, 0, "IRQ_STATUS");

  // CMD reads zero; a re-key now is accepted, a second one while busy is refused
  if (h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY refused after INIT_DONE");
  uint32_t st = h.apb_rd(reg::STATUS);
  if (!(st & 2)) h.fail("STATUS.REKEY_BUSY clear right after CMD.REKEY");
  if (!h.apb_write(reg::CMD, 1)) h.fail("CMD.REKEY accepted while REKEY_BUSY");
  expect(reg::CMD, 0, "CMD during re-key");
  if (!h.run_until([&] { return (h.apb_rd(reg::STATUS) & 2) == 0; }, 200000)) h.fail("re-key did not finish");
  if (!(h.apb_rd(reg::IRQ_STATUS) & 1)) h.fail("IRQ_STATUS.REKEY_DONE not set after the re-key");
  if (!(h.apb_rd(reg::STATUS) & 8)) h.fail("STATUS.EPOCH did not flip");
  return h.errors();
}
