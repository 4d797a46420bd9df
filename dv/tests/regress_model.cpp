#include "bench.h"

using namespace cht;

namespace {

struct Injector {
  Bench& b;
  uint64_t serial = 1u << 30;

  // whole-line write of the bytes in mask
  Txn write(uint64_t line, uint8_t id, const Line& data, uint64_t mask, uint64_t accept) {
    Txn t;
    t.serial = serial++;
    t.write = true;
    t.addr = line << 6;
    t.id = id;
    t.len = 1;
    t.size = 5;
    t.burst = BURST_INCR;
    t.wdata = Bench::beats_of(data);
    t.wstrb = {uint32_t(mask), uint32_t(mask >> 32)};
    t.accept_cycle = accept;
    b.m.on_up_accept(t);
    return t;
  }
  void answer(Txn& t, uint64_t cycle) {
    t.first_cycle = t.done_cycle = cycle;
    t.resp = {RESP_OKAY};
    b.m.on_up_done(t);
  }
  // errors the model reports for one writeback
  int writeback(uint64_t line, const Line& data) {
    int before = b.h.errors();
    b.m.on_dn_write(0, line, data, true);
    return b.h.errors() - before;
  }
};

Line merge(const Line& base, const Line& data, uint64_t mask) {
  Line out = base;
  for (int i = 0; i < 64; i++)
    if ((mask >> i) & 1) out[size_t(i)] = data[size_t(i)];
  return out;
}

}  // namespace

// writebacks handed to the model directly: every order of two racing writes passes, and a
// flipped byte, a torn merge, a write accepted after the writeback and a broken same-ID order
// each give one error
CHT_TEST(model_writeback_selfcheck) {
  Bench b(ctx);
  Harness& h = b.h;
  b.start();
  h.tick(100);
  Injector in{b};
  const uint64_t low = (uint64_t(1) << 48) - 1;       // bytes 0 .. 47
  const uint64_t high = ~((uint64_t(1) << 16) - 1);   // bytes 16 .. 63
  int wrong = 0;
  auto expect = [&](const char* name, int seen, int expected) {
    fprintf(stderr, "model_writeback_selfcheck: %s: %d errors, expected %d\n", name, seen, expected);
    if (seen != expected) wrong++;
  };

  // two writes of different IDs, each accepted before the other's B
  auto racing = [&](uint64_t line, Line& base, Line& first, Line& second) {
    base = h.dram.peek(line);
    first = b.random_line();
    second = b.random_line();
    uint64_t now = h.cycle();
    Txn a = in.write(line, 1, first, low, now - 30);
    Txn c = in.write(line, 2, second, high, now - 29);
    in.answer(c, now - 20);
    in.answer(a, now - 19);
  };
  Line base, first, second;
  uint64_t line = 0x5a5000;
  const char* names[] = {"low then high", "high then low", "flipped byte", "torn merge"};
  for (int c = 0; c < 4; c++, line++) {
    racing(line, base, first, second);
    Line low_last = merge(merge(base, second, high), first, low);
    Line high_last = merge(merge(base, first, low), second, high);
    Line data = c == 0 ? high_last : low_last;
    if (c == 2) data[5] ^= 0x10;
    // bytes 16 .. 31 from the low write performed last, 32 .. 47 from the high one
    if (c == 3)
      for (int i = 32; i < 48; i++) data[size_t(i)] = high_last[size_t(i)];
    expect(names[c], in.writeback(line, data), c < 2 ? 0 : 1);
  }

  // a write accepted after the writeback cannot be in it
  base = h.dram.peek(line);
  first = b.random_line();
  Txn late = in.write(line, 3, first, ~uint64_t(0), h.cycle() + 10);
  expect("write accepted later", in.writeback(line, first), 1);
  in.answer(late, h.cycle() + 20);
  line++;

  // writes of one ID are performed in AW order even when they overlap in time; an older read
  // left outstanding keeps them pending in the model
  base = h.dram.peek(line);
  first = b.random_line();
  second = b.random_line();
  uint64_t now = h.cycle();
  Txn read;
  read.serial = in.serial++;
  read.addr = line << 6;
  read.id = 5;
  read.accept_cycle = now - 31;
  b.m.on_up_accept(read);
  Txn a = in.write(line, 4, first, low, now - 30);
  Txn c = in.write(line, 4, second, high, now - 29);
  in.answer(a, now - 20);
  in.answer(c, now - 19);
  expect("same ID reversed", in.writeback(line, merge(merge(base, second, high), first, low)), 1);

  fprintf(stderr, "model_writeback_selfcheck: %d of 6 cases differ from the expectation\n", wrong);
  return wrong;
}
