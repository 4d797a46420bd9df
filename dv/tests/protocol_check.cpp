#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "test_util.h"

namespace cht {

namespace {

constexpr int MSHRS = 32;

PortSample quiet() {
  PortSample p;
  p.pready = true;
  p.s_arready = p.s_awready = p.s_wready = true;
  p.s_rready = p.s_bready = true;
  p.m_arready = p.m_awready = p.m_wready = true;
  p.m_rready = p.m_bready = true;
  return p;
}

// hand-written trace for a monitor of its own; the bad cycle is where the rule breaks
struct Trace {
  std::vector<std::string> messages;
  ProtocolMonitor monitor;
  std::vector<PortSample> cycles;
  int bad = -1;
  Trace() : monitor(MSHRS, [this](const std::string& m) { messages.push_back(m); }) {}

  PortSample& add(const PortSample& p = quiet()) {
    cycles.push_back(p);
    return cycles.back();
  }
  PortSample& add_bad(const PortSample& p = quiet()) {
    bad = int(cycles.size());
    return add(p);
  }
  void run() {
    for (size_t i = 0; i < cycles.size(); i++) monitor.sample(100 + i, cycles[i]);
  }

  // upstream
  void read(uint8_t id, uint8_t len) {
    auto& p = add();
    p.s_arvalid = true;
    p.s_arid = id;
    p.s_arlen = len;
  }
  void write(uint8_t id, int beats) {
    auto& p = add();
    p.s_awvalid = true;
    p.s_awid = id;
    p.s_awlen = uint8_t(beats - 1);
    for (int i = 0; i < beats; i++) add().s_wvalid = true;
  }
  static PortSample rbeat(uint8_t id, bool last, bool ready = true) {
    PortSample p = quiet();
    p.s_rvalid = true;
    p.s_rid = id;
    p.s_rlast = last;
    p.s_rready = ready;
    p.s_rdata[0] = id;
    return p;
  }
  static PortSample bresp(uint8_t id, bool ready = true) {
    PortSample p = quiet();
    p.s_bvalid = true;
    p.s_bid = id;
    p.s_bready = ready;
    return p;
  }

  // downstream
  static PortSample dn_ar(uint8_t id, uint64_t line, bool ready = true) {
    PortSample p = quiet();
    p.m_arvalid = true;
    p.m_arid = id;
    p.m_araddr = line << 6;
    p.m_arlen = 1;
    p.m_arsize = 5;
    p.m_arburst = BURST_INCR;
    p.m_arready = ready;
    return p;
  }
  static PortSample dn_aw(uint8_t id, uint64_t line, bool ready = true) {
    PortSample p = quiet();
    p.m_awvalid = true;
    p.m_awid = id;
    p.m_awaddr = line << 6;
    p.m_awlen = 1;
    p.m_awsize = 5;
    p.m_awburst = BURST_INCR;
    p.m_awready = ready;
    return p;
  }
  static PortSample dn_w(bool last, bool ready = true) {
    PortSample p = quiet();
    p.m_wvalid = true;
    p.m_wlast = last;
    p.m_wstrb = 0xFFFFFFFFu;
    p.m_wready = ready;
    p.m_wdata[7] = last ? 0xA5 : 0x5A;
    return p;
  }
  static PortSample dn_r(uint8_t id, bool last) {
    PortSample p = quiet();
    p.m_rvalid = true;
    p.m_rid = id;
    p.m_rlast = last;
    return p;
  }
  static PortSample dn_b(uint8_t id) {
    PortSample p = quiet();
    p.m_bvalid = true;
    p.m_bid = id;
    return p;
  }
  void dn_write(uint8_t id, uint64_t line) {
    add(dn_aw(id, line));
    add(dn_w(false));
    add(dn_w(true));
  }
};

struct Case {
  const char* name;
  Rule rule;
  std::function<void(Trace&)> build;
};

std::vector<Case> cases() {
  std::vector<Case> v;

  // upstream R
  v.push_back({"RVALID dropped while RREADY low", Rule::R_VALID_DROP, [](Trace& t) {
                 t.read(5, 1);
                 t.add(Trace::rbeat(5, false, false));
                 t.add_bad();
               }});
  v.push_back({"RDATA changed while RREADY low", Rule::R_CHANGE, [](Trace& t) {
                 t.read(5, 1);
                 t.add(Trace::rbeat(5, false, false));
                 t.add_bad(Trace::rbeat(5, false)).s_rdata[31] ^= 1;
               }});
  v.push_back({"RID changed while RREADY low", Rule::R_CHANGE, [](Trace& t) {
                 t.read(5, 1);
                 t.read(6, 1);
                 t.add(Trace::rbeat(5, false, false));
                 auto& p = t.add_bad(Trace::rbeat(6, false));
                 p.s_rdata[0] = 5;
               }});
  v.push_back({"RLAST changed while RREADY low", Rule::R_CHANGE, [](Trace& t) {
                 t.read(5, 1);
                 t.add(Trace::rbeat(5, false, false));
                 t.add_bad(Trace::rbeat(5, true));
               }});
  v.push_back({"R beat on an ID never requested", Rule::R_NOT_OUTSTANDING, [](Trace& t) {
                 t.read(5, 1);
                 t.add_bad(Trace::rbeat(7, false));
               }});
  v.push_back({"R beat in the cycle of its AR handshake", Rule::R_NOT_OUTSTANDING, [](Trace& t) {
                 t.add();
                 auto& p = t.add_bad(Trace::rbeat(5, true));
                 p.s_arvalid = true;
                 p.s_arid = 5;
                 p.s_arlen = 0;
               }});
  v.push_back({"third R beat of a two-beat read", Rule::R_NOT_OUTSTANDING, [](Trace& t) {
                 t.read(5, 1);
                 t.add(Trace::rbeat(5, false));
                 t.add(Trace::rbeat(5, true));
                 t.add_bad(Trace::rbeat(5, true));
               }});

  // upstream B
  v.push_back({"BVALID dropped while BREADY low", Rule::B_VALID_DROP, [](Trace& t) {
                 t.write(9, 2);
                 t.add(Trace::bresp(9, false));
                 t.add_bad();
               }});
  v.push_back({"BRESP changed while BREADY low", Rule::B_CHANGE, [](Trace& t) {
                 t.write(9, 2);
                 t.add(Trace::bresp(9, false));
                 t.add_bad(Trace::bresp(9)).s_bresp = RESP_SLVERR;
               }});
  v.push_back({"B on an ID never requested", Rule::B_NOT_OUTSTANDING, [](Trace& t) {
                 t.write(9, 1);
                 t.add_bad(Trace::bresp(8));
               }});
  v.push_back({"B after one of two W beats", Rule::B_BEFORE_WLAST, [](Trace& t) {
                 t.write(9, 1);
                 auto& p = t.add();
                 p.s_awvalid = true;
                 p.s_awid = 10;
                 p.s_awlen = 1;
                 t.add().s_wvalid = true;
                 t.add_bad(Trace::bresp(10));
               }});
  v.push_back({"B in the cycle of the last W beat", Rule::B_BEFORE_WLAST, [](Trace& t) {
                 auto& p = t.add();
                 p.s_awvalid = true;
                 p.s_awid = 10;
                 p.s_awlen = 0;
                 t.add_bad(Trace::bresp(10)).s_wvalid = true;
               }});

  // downstream requests held until the handshake
  v.push_back({"downstream ARVALID dropped", Rule::DN_AR_VALID_DROP, [](Trace& t) {
                 t.add(Trace::dn_ar(1, 0x100, false));
                 t.add_bad();
               }});
  v.push_back({"downstream ARADDR changed", Rule::DN_AR_CHANGE, [](Trace& t) {
                 t.add(Trace::dn_ar(1, 0x100, false));
                 t.add_bad(Trace::dn_ar(1, 0x101, false));
                 t.add(Trace::dn_ar(1, 0x101));
               }});
  v.push_back({"downstream AWVALID dropped", Rule::DN_AW_VALID_DROP, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200, false));
                 t.add_bad();
               }});
  v.push_back({"downstream AWID changed", Rule::DN_AW_CHANGE, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200, false));
                 t.add_bad(Trace::dn_aw(3, 0x200));
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream WVALID dropped", Rule::DN_W_VALID_DROP, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200));
                 t.add(Trace::dn_w(false, false));
                 t.add_bad();
               }});
  v.push_back({"downstream WDATA changed", Rule::DN_W_CHANGE, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200));
                 t.add(Trace::dn_w(false, false));
                 t.add_bad(Trace::dn_w(false)).m_wdata[0] ^= 0x80;
                 t.add(Trace::dn_w(true));
               }});

  // downstream transaction shape and IDs
  v.push_back({"downstream AR of one beat", Rule::DN_AR_SHAPE, [](Trace& t) {
                 t.add_bad(Trace::dn_ar(1, 0x100)).m_arlen = 0;
               }});
  v.push_back({"downstream AR of a WRAP burst", Rule::DN_AR_SHAPE, [](Trace& t) {
                 t.add_bad(Trace::dn_ar(1, 0x100)).m_arburst = BURST_WRAP;
               }});
  v.push_back({"downstream AW not line-aligned", Rule::DN_AW_SHAPE, [](Trace& t) {
                 t.add_bad(Trace::dn_aw(2, 0x200)).m_awaddr += 32;
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream AW of size 4", Rule::DN_AW_SHAPE, [](Trace& t) {
                 t.add_bad(Trace::dn_aw(2, 0x200)).m_awsize = 4;
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream ARID equal to MSHRS", Rule::DN_ARID_RANGE, [](Trace& t) {
                 t.add_bad(Trace::dn_ar(uint8_t(MSHRS), 0x100));
               }});
  v.push_back({"downstream AWID 8", Rule::DN_AWID_RANGE, [](Trace& t) {
                 t.add_bad(Trace::dn_aw(8, 0x200));
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream ARID reused after one beat", Rule::DN_ARID_REUSE, [](Trace& t) {
                 t.add(Trace::dn_ar(4, 0x100));
                 t.add(Trace::dn_r(4, false));
                 t.add_bad(Trace::dn_ar(4, 0x101));
               }});
  v.push_back({"downstream AWID reused before its B", Rule::DN_AWID_REUSE, [](Trace& t) {
                 t.dn_write(5, 0x200);
                 t.add_bad(Trace::dn_aw(5, 0x201));
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream read of a line being written", Rule::DN_LINE_OVERLAP, [](Trace& t) {
                 t.dn_write(5, 0x300);
                 t.add_bad(Trace::dn_ar(1, 0x300));
               }});
  v.push_back({"downstream write of a line being read", Rule::DN_LINE_OVERLAP, [](Trace& t) {
                 t.add(Trace::dn_ar(1, 0x300));
                 t.add(Trace::dn_r(1, false));
                 t.add_bad(Trace::dn_aw(5, 0x300));
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"two downstream writes of one line", Rule::DN_LINE_OVERLAP, [](Trace& t) {
                 t.dn_write(5, 0x300);
                 t.add_bad(Trace::dn_aw(6, 0x300));
                 t.add(Trace::dn_w(false));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream WLAST on the first beat", Rule::DN_WLAST, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200));
                 t.add_bad(Trace::dn_w(true));
               }});
  v.push_back({"downstream WLAST missing on the second beat", Rule::DN_WLAST, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200));
                 t.add(Trace::dn_w(false));
                 t.add_bad(Trace::dn_w(false));
               }});
  v.push_back({"downstream WLAST wrong on a beat ahead of its AW", Rule::DN_WLAST, [](Trace& t) {
                 t.add(Trace::dn_w(true));
                 t.add_bad(Trace::dn_aw(2, 0x200));
                 t.add(Trace::dn_w(true));
               }});
  v.push_back({"downstream W strobe clear", Rule::DN_WSTRB, [](Trace& t) {
                 t.add(Trace::dn_aw(2, 0x200));
                 t.add(Trace::dn_w(false));
                 t.add_bad(Trace::dn_w(true)).m_wstrb = 0xFFFF7FFFu;
               }});

  // apb
  v.push_back({"PREADY low out of reset", Rule::APB_PREADY, [](Trace& t) {
                 t.add().psel = true;
                 auto& p = t.add_bad();
                 p.psel = p.penable = true;
                 p.pready = false;
               }});
  v.push_back({"PREADY high in reset", Rule::APB_PREADY, [](Trace& t) {
                 t.add();
                 t.add_bad().rst_n = false;
               }});
  return v;
}

// legal trace: backpressure, readiness changing freely, IDs and lines used again the cycle they
// end, W ahead of AW, interleaved R beats, PRDATA and PSLVERR changing outside an access phase
void legal_trace(Trace& t) {
  // reset with junk on PRDATA and PSLVERR
  for (int i = 0; i < 2; i++) {
    auto& p = t.add();
    p.rst_n = false;
    p.pready = false;
    p.pslverr = i == 0;
    p.prdata = 0xDEAD0000u + uint32_t(i);
  }
  auto& apb_idle = t.add();
  apb_idle.pslverr = true;
  apb_idle.prdata = 0x12345678u;

  // upstream: ARREADY low and high under ARVALID, two reads of different IDs interleaved
  auto& a = t.add();
  a.s_arvalid = true;
  a.s_arid = 1;
  a.s_arlen = 1;
  a.s_arready = false;
  t.read(1, 1);
  t.read(2, 3);
  t.add(Trace::rbeat(1, false, false));
  t.add(Trace::rbeat(1, false, false));
  t.add(Trace::rbeat(1, false));
  t.add(Trace::rbeat(2, false));
  t.add(Trace::rbeat(2, false, false));
  t.add(Trace::rbeat(2, false));
  t.add(Trace::rbeat(1, true));
  t.add(Trace::rbeat(2, false));
  // a read accepted in the cycle the last beat of its ID leaves
  auto& again = t.add(Trace::rbeat(2, true));
  again.s_arvalid = true;
  again.s_arid = 2;
  again.s_arlen = 0;
  t.add(Trace::rbeat(2, true));

  // upstream writes: WREADY low and high, B held, B the cycle after the last W beat
  auto& aw = t.add();
  aw.s_awvalid = true;
  aw.s_awid = 4;
  aw.s_awlen = 1;
  auto& w0 = t.add();
  w0.s_wvalid = true;
  w0.s_wready = false;
  t.add().s_wvalid = true;
  t.add().s_wvalid = true;
  t.add(Trace::bresp(4, false));
  t.add(Trace::bresp(4, false));
  t.add(Trace::bresp(4));

  // downstream: AR held three cycles, its ID and line used again the cycle its last beat ends
  t.add(Trace::dn_ar(3, 0x400, false));
  t.add(Trace::dn_ar(3, 0x400, false));
  t.add(Trace::dn_ar(3, 0x400));
  t.add(Trace::dn_r(3, false));
  auto& reuse = t.add(Trace::dn_ar(3, 0x400));
  reuse.m_rvalid = true;
  reuse.m_rid = 3;
  t.add(Trace::dn_r(3, false));
  auto& then_write = t.add(Trace::dn_r(3, true));
  then_write.m_awvalid = true;
  then_write.m_awid = 7;
  then_write.m_awaddr = 0x400 << 6;
  then_write.m_awlen = 1;
  then_write.m_awsize = 5;
  then_write.m_awburst = BURST_INCR;
  then_write.m_awready = true;

  // W beats held, then a write whose data leads its address
  t.add(Trace::dn_w(false, false));
  t.add(Trace::dn_w(false));
  t.add(Trace::dn_w(true));
  t.add(Trace::dn_w(false));
  auto& late = t.add(Trace::dn_aw(6, 0x401, false));
  late.m_wvalid = true;
  late.m_wlast = true;
  late.m_wstrb = 0xFFFFFFFFu;
  late.m_wready = true;
  t.add(Trace::dn_aw(6, 0x401));
  t.add(Trace::dn_b(7));
  t.add(Trace::dn_b(6));
  t.dn_write(7, 0x400);
  t.add(Trace::dn_b(7));

  // an APB access with no wait state
  auto& setup = t.add();
  setup.psel = true;
  auto& access = t.add();
  access.psel = access.penable = true;
  access.pslverr = true;
}

}  // namespace

// every rule fires once on a trace that breaks it, at the bad cycle, and never on the legal trace
CHT_TEST(protocol_selfcheck) {
  int errors = 0;
  int run = 0;
  for (auto& c : cases()) {
    Trace t;
    c.build(t);
    t.run();
    run++;
    std::string at = fmt("cycle %d,", 100 + t.bad);
    bool ok = t.bad >= 0 && t.monitor.violations(c.rule) == 1 && t.monitor.violations() == 1 &&
              t.messages.size() == 1 && t.messages[0].find(at) != std::string::npos;
    if (!ok) {
      errors++;
      fprintf(stderr, "protocol_selfcheck: %s: expected one \"%s\" at %s saw %zu messages%s%s\n", c.name,
              rule_name(c.rule), at.c_str(), t.messages.size(), t.messages.empty() ? "" : ", first: ",
              t.messages.empty() ? "" : t.messages[0].c_str());
    }
  }
  std::vector<bool> covered(size_t(Rule::COUNT), false);
  for (auto& c : cases()) covered[size_t(c.rule)] = true;
  for (size_t r = 0; r < covered.size(); r++)
    if (!covered[r]) {
      errors++;
      fprintf(stderr, "protocol_selfcheck: no bad trace for \"%s\"\n", rule_name(Rule(r)));
    }

  Trace good;
  legal_trace(good);
  good.run();
  for (auto& m : good.messages) fprintf(stderr, "protocol_selfcheck: legal trace: %s\n", m.c_str());
  if (good.monitor.violations()) errors++;

  fprintf(stderr, "protocol_selfcheck: %d bad traces, %d caught as expected; legal trace of %zu cycles gave %llu\n",
          run, run - errors, good.cycles.size(), (unsigned long long)good.monitor.violations());

  // the monitor on the block itself, through reset, initialization and an idle stretch
  Bench b(ctx);
  b.start();
  b.h.tick(200);
  errors += b.finish();
  return errors;
}

}  // namespace cht
