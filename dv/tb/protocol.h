#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>

namespace cht {

struct PortSample {
  bool rst_n = true;

  // upstream requests (inputs of the block)
  bool s_arvalid = false, s_arready = false;
  uint8_t s_arid = 0, s_arlen = 0, s_aruser = 0;
  bool s_awvalid = false, s_awready = false;
  uint8_t s_awid = 0, s_awlen = 0, s_awuser = 0;
  bool s_wvalid = false, s_wready = false;

  // upstream responses
  bool s_rvalid = false, s_rready = false;
  uint8_t s_rid = 0, s_rresp = 0;
  bool s_rlast = false;
  std::array<uint8_t, 32> s_rdata{};
  bool s_bvalid = false, s_bready = false;
  uint8_t s_bid = 0, s_bresp = 0;

  // downstream requests
  bool m_arvalid = false, m_arready = false;
  uint8_t m_arid = 0, m_arlen = 0, m_arsize = 0, m_arburst = 0;
  uint64_t m_araddr = 0;
  bool m_awvalid = false, m_awready = false;
  uint8_t m_awid = 0, m_awlen = 0, m_awsize = 0, m_awburst = 0;
  uint64_t m_awaddr = 0;
  bool m_wvalid = false, m_wready = false;
  std::array<uint8_t, 32> m_wdata{};
  uint32_t m_wstrb = 0;
  bool m_wlast = false;

  // downstream responses
  bool m_rvalid = false, m_rready = false;
  uint8_t m_rid = 0;
  bool m_rlast = false;
  bool m_bvalid = false, m_bready = false;
  uint8_t m_bid = 0;

  // apb
  bool psel = false, penable = false, pready = false, pslverr = false;
  uint32_t prdata = 0;
};

enum class Rule {
  R_VALID_DROP,
  R_CHANGE,
  R_NOT_OUTSTANDING,
  B_VALID_DROP,
  B_CHANGE,
  B_NOT_OUTSTANDING,
  B_BEFORE_WLAST,
  DN_AR_VALID_DROP,
  DN_AR_CHANGE,
  DN_AW_VALID_DROP,
  DN_AW_CHANGE,
  DN_W_VALID_DROP,
  DN_W_CHANGE,
  DN_AR_SHAPE,
  DN_AW_SHAPE,
  DN_ARID_RANGE,
  DN_AWID_RANGE,
  DN_ARID_REUSE,
  DN_AWID_REUSE,
  DN_LINE_OVERLAP,
  DN_WLAST,
  DN_WSTRB,
  APB_PREADY,
  COUNT
};

const char* rule_name(Rule r);

// fed one sample per cycle, taken before the rising edge; it counts outstanding transactions
// itself rather than using the harness's queues, so a hand-written trace can drive it alone
class ProtocolMonitor {
 public:
  using FailFn = std::function<void(const std::string&)>;
  ProtocolMonitor(int mshrs, FailFn fail) : mshrs_(mshrs), fail_(std::move(fail)) {}

  void reset();
  void sample(uint64_t cycle, const PortSample& s);

  uint64_t violations(Rule r) const { return counts_[size_t(r)]; }
  uint64_t violations() const;
  uint64_t cycles() const { return cycles_; }

 private:
  struct UpWrite {
    uint8_t id = 0;
    int w_left = 0;
  };
  struct DnWrite {
    uint8_t id = 0;
    uint64_t line = 0;
    int beats = 0;
  };
  void report(Rule r, uint64_t cycle, const char* channel, const std::string& what);
  void check_upstream(uint64_t cycle, const PortSample& s);
  void check_downstream(uint64_t cycle, const PortSample& s);
  void check_apb(uint64_t cycle, const PortSample& s);
  void downstream_w_beat(uint64_t cycle, DnWrite& w, bool last, uint32_t strb);
  bool line_busy(uint64_t line) const;

  int mshrs_;
  FailFn fail_;
  std::array<uint64_t, size_t(Rule::COUNT)> counts_{};
  uint64_t cycles_ = 0;
  PortSample prev_;
  bool have_prev_ = false;

  // upstream, per ID in request order: R beats still due, and writes with W beats still due
  std::map<uint8_t, std::deque<int>> up_reads_;
  std::map<uint8_t, std::deque<std::shared_ptr<UpWrite>>> up_writes_;
  std::deque<std::shared_ptr<UpWrite>> up_w_order_;
  int up_early_w_ = 0;

  // downstream outstanding transactions
  std::map<uint8_t, std::pair<uint64_t, int>> dn_reads_;  // ARID to (line, beats taken)
  std::deque<DnWrite> dn_writes_;                         // AW order, until B
  std::deque<std::pair<bool, uint32_t>> dn_early_w_;      // W beats ahead of their AW (last, strobes)
};

}  // namespace cht
