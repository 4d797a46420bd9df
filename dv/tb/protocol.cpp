#include "protocol.h"

#include <algorithm>
#include <cstdio>

namespace cht {

namespace {

constexpr const char* RULE_NAMES[] = {
    "RVALID dropped before the beat was taken",
    "R fields changed before the beat was taken",
    "R beat with no read outstanding on its ID",
    "BVALID dropped before the response was taken",
    "B fields changed before the response was taken",
    "B with no write outstanding on its ID",
    "B before the last W beat of its write",
    "ARVALID dropped before the handshake",
    "AR fields changed before the handshake",
    "AWVALID dropped before the handshake",
    "AW fields changed before the handshake",
    "WVALID dropped before the handshake",
    "W fields changed before the handshake",
    "AR is not one whole line",
    "AW is not one whole line",
    "ARID not below MSHRS",
    "AWID not below 8",
    "ARID reused while outstanding",
    "AWID reused while outstanding",
    "second transaction on a line that is read or written",
    "WLAST wrong for AxLEN 1",
    "W strobes not all set",
    "PREADY does not follow i_rst_n",
};
static_assert(sizeof(RULE_NAMES) / sizeof(RULE_NAMES[0]) == size_t(Rule::COUNT), "one name per rule");

bool whole_line(uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) {
  return len == 1 && size == 5 && burst == 1 && (addr & 63) == 0;
}

}  // namespace

const char* rule_name(Rule r) { return RULE_NAMES[size_t(r)]; }

uint64_t ProtocolMonitor::violations() const {
  uint64_t n = 0;
  for (auto c : counts_) n += c;
  return n;
}

void ProtocolMonitor::report(Rule r, uint64_t cycle, const char* channel, const std::string& what) {
  counts_[size_t(r)]++;
  char buf[320];
  snprintf(buf, sizeof buf, "protocol: cycle %llu, %s: %s (%s)", (unsigned long long)cycle, channel, rule_name(r),
           what.c_str());
  fail_(buf);
}

void ProtocolMonitor::reset() {
  have_prev_ = false;
  up_reads_.clear();
  up_writes_.clear();
  up_w_order_.clear();
  up_early_w_ = 0;
  dn_reads_.clear();
  dn_writes_.clear();
  dn_early_w_.clear();
}

void ProtocolMonitor::sample(uint64_t cycle, const PortSample& s) {
  cycles_++;
  check_apb(cycle, s);
  if (!s.rst_n) {
    reset();
    return;
  }
  check_upstream(cycle, s);
  check_downstream(cycle, s);
  prev_ = s;
  have_prev_ = true;
}

void ProtocolMonitor::check_apb(uint64_t cycle, const PortSample& s) {
  // PRDATA and PSLVERR mean something only in an access phase with PREADY, so they are not checked here
  if (s.pready != s.rst_n) report(Rule::APB_PREADY, cycle, "APB", s.rst_n ? "PREADY low" : "PREADY high in reset");
}

void ProtocolMonitor::check_upstream(uint64_t cycle, const PortSample& s) {
  char what[160];

  // a presented R beat stays until taken
  bool r_held = have_prev_ && prev_.s_rvalid && !prev_.s_rready;
  if (r_held && !s.s_rvalid) {
    snprintf(what, sizeof what, "RID %02x", prev_.s_rid);
    report(Rule::R_VALID_DROP, cycle, "upstream R", what);
  } else if (r_held && (s.s_rid != prev_.s_rid || s.s_rresp != prev_.s_rresp || s.s_rlast != prev_.s_rlast ||
                        s.s_rdata != prev_.s_rdata)) {
    snprintf(what, sizeof what, "RID %02x to %02x, RRESP %u to %u, RLAST %d to %d%s", prev_.s_rid, s.s_rid,
             prev_.s_rresp, s.s_rresp, int(prev_.s_rlast), int(s.s_rlast),
             s.s_rdata != prev_.s_rdata ? ", RDATA changed" : "");
    report(Rule::R_CHANGE, cycle, "upstream R", what);
  }
  if (s.s_rvalid && !r_held) {
    auto it = up_reads_.find(s.s_rid);
    if (it == up_reads_.end() || it->second.empty()) {
      snprintf(what, sizeof what, "RID %02x", s.s_rid);
      report(Rule::R_NOT_OUTSTANDING, cycle, "upstream R", what);
    }
  }

  // the same for B, which also waits for the last W beat of its write
  bool b_held = have_prev_ && prev_.s_bvalid && !prev_.s_bready;
  if (b_held && !s.s_bvalid) {
    snprintf(what, sizeof what, "BID %02x", prev_.s_bid);
    report(Rule::B_VALID_DROP, cycle, "upstream B", what);
  } else if (b_held && (s.s_bid != prev_.s_bid || s.s_bresp != prev_.s_bresp)) {
    snprintf(what, sizeof what, "BID %02x to %02x, BRESP %u to %u", prev_.s_bid, s.s_bid, prev_.s_bresp, s.s_bresp);
    report(Rule::B_CHANGE, cycle, "upstream B", what);
  }
  if (s.s_bvalid && !b_held) {
    auto it = up_writes_.find(s.s_bid);
    snprintf(what, sizeof what, "BID %02x", s.s_bid);
    if (it == up_writes_.end() || it->second.empty())
      report(Rule::B_NOT_OUTSTANDING, cycle, "upstream B", what);
    else if (it->second.front()->w_left > 0)
      report(Rule::B_BEFORE_WLAST, cycle, "upstream B", what);
  }

  // handshakes of this cycle count from the next one
  if (s.s_arvalid && s.s_arready) up_reads_[s.s_arid].push_back(int(s.s_arlen) + 1);
  if (s.s_awvalid && s.s_awready) {
    auto w = std::make_shared<UpWrite>();
    w->id = s.s_awid;
    w->w_left = int(s.s_awlen) + 1;
    int early = std::min(up_early_w_, w->w_left);
    w->w_left -= early;
    up_early_w_ -= early;
    up_writes_[w->id].push_back(w);
    if (w->w_left > 0) up_w_order_.push_back(w);
  }
  if (s.s_wvalid && s.s_wready) {
    if (up_w_order_.empty()) {
      up_early_w_++;
    } else {
      up_w_order_.front()->w_left--;
      if (up_w_order_.front()->w_left == 0) up_w_order_.pop_front();
    }
  }
  if (s.s_rvalid && s.s_rready) {
    auto it = up_reads_.find(s.s_rid);
    if (it != up_reads_.end() && !it->second.empty()) {
      int& left = it->second.front();
      left--;
      if (left <= 0 || s.s_rlast) it->second.pop_front();
    }
  }
  if (s.s_bvalid && s.s_bready) {
    auto it = up_writes_.find(s.s_bid);
    if (it != up_writes_.end() && !it->second.empty()) {
      auto w = it->second.front();
      it->second.pop_front();
      for (auto o = up_w_order_.begin(); o != up_w_order_.end(); ++o)
        if (*o == w) {
          up_w_order_.erase(o);
          break;
        }
    }
  }
}

bool ProtocolMonitor::line_busy(uint64_t line) const {
  for (auto& r : dn_reads_)
    if (r.second.first == line) return true;
  for (auto& w : dn_writes_)
    if (w.line == line) return true;
  return false;
}

void ProtocolMonitor::downstream_w_beat(uint64_t cycle, DnWrite& w, bool last, uint32_t strb) {
  char what[96];
  if (last != (w.beats == 1)) {
    snprintf(what, sizeof what, "WLAST %d on beat %d of AWID %u", int(last), w.beats, w.id);
    report(Rule::DN_WLAST, cycle, "downstream W", what);
  }
  if (strb != 0xFFFFFFFFu) {
    snprintf(what, sizeof what, "WSTRB %08x on beat %d of AWID %u", strb, w.beats, w.id);
    report(Rule::DN_WSTRB, cycle, "downstream W", what);
  }
  w.beats++;
}

void ProtocolMonitor::check_downstream(uint64_t cycle, const PortSample& s) {
  char what[192];

  // requests hold valid and fields until the handshake; the readiness of memory may change freely
  if (have_prev_ && prev_.m_arvalid && !prev_.m_arready) {
    if (!s.m_arvalid) {
      snprintf(what, sizeof what, "ARID %u", prev_.m_arid);
      report(Rule::DN_AR_VALID_DROP, cycle, "downstream AR", what);
    } else if (s.m_arid != prev_.m_arid || s.m_araddr != prev_.m_araddr || s.m_arlen != prev_.m_arlen ||
               s.m_arsize != prev_.m_arsize || s.m_arburst != prev_.m_arburst) {
      snprintf(what, sizeof what, "ARID %u addr %012llx to ARID %u addr %012llx", prev_.m_arid,
               (unsigned long long)prev_.m_araddr, s.m_arid, (unsigned long long)s.m_araddr);
      report(Rule::DN_AR_CHANGE, cycle, "downstream AR", what);
    }
  }
  if (have_prev_ && prev_.m_awvalid && !prev_.m_awready) {
    if (!s.m_awvalid) {
      snprintf(what, sizeof what, "AWID %u", prev_.m_awid);
      report(Rule::DN_AW_VALID_DROP, cycle, "downstream AW", what);
    } else if (s.m_awid != prev_.m_awid || s.m_awaddr != prev_.m_awaddr || s.m_awlen != prev_.m_awlen ||
               s.m_awsize != prev_.m_awsize || s.m_awburst != prev_.m_awburst) {
      snprintf(what, sizeof what, "AWID %u addr %012llx to AWID %u addr %012llx", prev_.m_awid,
               (unsigned long long)prev_.m_awaddr, s.m_awid, (unsigned long long)s.m_awaddr);
      report(Rule::DN_AW_CHANGE, cycle, "downstream AW", what);
    }
  }
  if (have_prev_ && prev_.m_wvalid && !prev_.m_wready) {
    if (!s.m_wvalid) {
      report(Rule::DN_W_VALID_DROP, cycle, "downstream W", "beat withdrawn");
    } else if (s.m_wdata != prev_.m_wdata || s.m_wstrb != prev_.m_wstrb || s.m_wlast != prev_.m_wlast) {
      snprintf(what, sizeof what, "WSTRB %08x to %08x, WLAST %d to %d%s", prev_.m_wstrb, s.m_wstrb, int(prev_.m_wlast),
               int(s.m_wlast), s.m_wdata != prev_.m_wdata ? ", WDATA changed" : "");
      report(Rule::DN_W_CHANGE, cycle, "downstream W", what);
    }
  }

  // completions first, so an ID or line may be used again in the cycle its transaction ends
  if (s.m_rvalid && s.m_rready) {
    auto it = dn_reads_.find(s.m_rid);
    if (it != dn_reads_.end() && ++it->second.second == 2) dn_reads_.erase(it);
  }
  if (s.m_bvalid && s.m_bready) {
    for (auto it = dn_writes_.begin(); it != dn_writes_.end(); ++it)
      if (it->id == s.m_bid) {
        dn_writes_.erase(it);
        break;
      }
  }

  // new read
  if (s.m_arvalid && s.m_arready) {
    uint64_t line = s.m_araddr >> 6;
    if (!whole_line(s.m_araddr, s.m_arlen, s.m_arsize, s.m_arburst)) {
      snprintf(what, sizeof what, "ARID %u addr %012llx len %u size %u burst %u", s.m_arid,
               (unsigned long long)s.m_araddr, s.m_arlen, s.m_arsize, s.m_arburst);
      report(Rule::DN_AR_SHAPE, cycle, "downstream AR", what);
    }
    if (s.m_arid >= mshrs_) {
      snprintf(what, sizeof what, "ARID %u, MSHRS %d", s.m_arid, mshrs_);
      report(Rule::DN_ARID_RANGE, cycle, "downstream AR", what);
    }
    if (dn_reads_.count(s.m_arid)) {
      snprintf(what, sizeof what, "ARID %u", s.m_arid);
      report(Rule::DN_ARID_REUSE, cycle, "downstream AR", what);
    }
    if (line_busy(line)) {
      snprintf(what, sizeof what, "read of line %011llx", (unsigned long long)line);
      report(Rule::DN_LINE_OVERLAP, cycle, "downstream AR", what);
    }
    dn_reads_[s.m_arid] = {line, 0};
  }

  // write data may lead its address
  if (s.m_wvalid && s.m_wready) {
    DnWrite* target = nullptr;
    for (auto& w : dn_writes_)
      if (w.beats < 2) {
        target = &w;
        break;
      }
    if (target)
      downstream_w_beat(cycle, *target, s.m_wlast, s.m_wstrb);
    else
      dn_early_w_.push_back({s.m_wlast, s.m_wstrb});
  }

  // new write
  if (s.m_awvalid && s.m_awready) {
    uint64_t line = s.m_awaddr >> 6;
    if (!whole_line(s.m_awaddr, s.m_awlen, s.m_awsize, s.m_awburst)) {
      snprintf(what, sizeof what, "AWID %u addr %012llx len %u size %u burst %u", s.m_awid,
               (unsigned long long)s.m_awaddr, s.m_awlen, s.m_awsize, s.m_awburst);
      report(Rule::DN_AW_SHAPE, cycle, "downstream AW", what);
    }
    if (s.m_awid >= 8) {
      snprintf(what, sizeof what, "AWID %u", s.m_awid);
      report(Rule::DN_AWID_RANGE, cycle, "downstream AW", what);
    }
    for (auto& w : dn_writes_)
      if (w.id == s.m_awid) {
        snprintf(what, sizeof what, "AWID %u", s.m_awid);
        report(Rule::DN_AWID_REUSE, cycle, "downstream AW", what);
        break;
      }
    if (line_busy(line)) {
      snprintf(what, sizeof what, "write of line %011llx", (unsigned long long)line);
      report(Rule::DN_LINE_OVERLAP, cycle, "downstream AW", what);
    }
    DnWrite w;
    w.id = s.m_awid;
    w.line = line;
    while (!dn_early_w_.empty() && w.beats < 2) {
      downstream_w_beat(cycle, w, dn_early_w_.front().first, dn_early_w_.front().second);
      dn_early_w_.pop_front();
    }
    dn_writes_.push_back(w);
  }
}

}  // namespace cht
