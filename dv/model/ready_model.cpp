#include "ready_model.h"

#include <cstdio>

#include "Vcht_llc.h"

namespace cht {

ReadyModel::ReadyModel(Harness& h) : h_(h) {
  h.add_observer(this);
  h.on_admission([this](const AdmissionEvent& e, const Txn* t) { admitted(e, t); });
}

void ReadyModel::on_reset() {
  enabled_ = false;
  queued_.clear();
  ids_.clear();
  lines_.clear();
  w_order_.clear();
  slot_unadmitted_.clear();
  slot_unanswered_.clear();
  accepted_now_.clear();
  done_now_.clear();
}

void ReadyModel::on_up_accept(const Txn& t) { accepted_now_.push_back(t); }

void ReadyModel::on_up_done(const Txn& t) { done_now_.push_back(t); }

void ReadyModel::on_apb(uint32_t addr, bool write, uint32_t, uint32_t rdata, bool slverr) {
  if (addr == reg::STATUS && !write && !slverr && (rdata & 1)) enabled_ = true;
}

void ReadyModel::accept(const Txn& t) {
  bool erroneous = !t.legal(h_.cfg);
  queued_[t.serial] = {t.write, queue_of(t.domain, erroneous)};
  ids_[t.serial] = t.id;
  lines_[t.serial] = line_of(t.addr);
  if (!t.write) return;
  w_order_.push_back({t.serial, int(t.len) + 1});
  if (!erroneous) {
    slot_unadmitted_.insert(t.serial);
    slot_unanswered_.insert(t.serial);
  }
}

void ReadyModel::done(const Txn& t) {
  slot_unanswered_.erase(t.serial);
  slot_unadmitted_.erase(t.serial);
  queued_.erase(t.serial);
  ids_.erase(t.serial);
  lines_.erase(t.serial);
}

// The harness matches an admission to a request by its domain bits, which an erroneous request of
// a domain at or above DOMAINS does not keep, so those are matched here: the oldest queued erroneous
// request of the direction, ID and line.
void ReadyModel::admitted(const AdmissionEvent& e, const Txn* t) {
  uint64_t serial = 0;
  bool found = false;
  if (t) {
    serial = t->serial;
    found = true;
  } else if (e.is_error) {
    for (auto& q : queued_)
      if (q.second.first == e.is_write && q.second.second == h_.cfg.domains && ids_[q.first] == e.id &&
          lines_[q.first] == e.line) {
        serial = q.first;
        found = true;
        break;
      }
  }
  if (!found) {
    if (enabled_) unmatched_++;
    return;
  }
  queued_.erase(serial);
  slot_unadmitted_.erase(serial);
}

ReadyModel::State ReadyModel::snapshot() const {
  State s;
  for (auto& q : queued_) s.queue[q.second.first][q.second.second].push_back({q.first, ids_.at(q.first)});
  s.w_expect = int(w_order_.size());
  s.slots_low = int(slot_unadmitted_.size());
  s.slots_high = int(slot_unanswered_.size());
  return s;
}

bool ReadyModel::id_elsewhere(const State& s, bool write, int queue, uint8_t id) const {
  for (auto& q : s.queue[write]) {
    if (q.first == queue) continue;
    for (auto& w : q.second)
      if (w.id == id) return true;
  }
  return false;
}

void ReadyModel::mismatch(const std::string& what) {
  mismatches_++;
  if (mismatches_ <= 10) h_.fail("ready model: " + what);
}

void ReadyModel::on_cycle() {
  const PortSample& p = h_.last_sample();
  Vcht_llc* top = h_.top();
  char buf[300];

  if (enabled_ && p.rst_n) {
    const State s = snapshot();
    auto cause = [&](const char* c) { low_causes[c]++; };

    // AR: the request on the channel, whose fields the inputs still hold
    if (p.s_arvalid) {
      Txn r;
      r.addr = top->i_s_araddr;
      r.len = top->i_s_arlen;
      r.size = top->i_s_arsize;
      r.burst = top->i_s_arburst;
      r.domain = top->i_s_aruser;
      int q = queue_of(r.domain, !r.legal(h_.cfg));
      auto it = s.queue[0].find(q);
      bool room = it == s.queue[0].end() || int(it->second.size()) < depth(q);
      bool alone = !id_elsewhere(s, false, q, p.s_arid);
      bool expect = room && alone;
      if (!room) cause("AR queue full");
      if (!alone) cause("AR ID waits in another queue");
      ar_checked_++;
      if (expect != p.s_arready) {
        snprintf(buf, sizeof buf, "cycle %llu: ARREADY %d for ID %02x of queue %d, expected %d (queue %s, ID %s elsewhere)",
                 (unsigned long long)(h_.cycle() - 1), int(p.s_arready), p.s_arid, q, int(expect),
                 room ? "has room" : "full", alone ? "not waiting" : "waiting");
        mismatch(buf);
      }
    }

    // AW
    if (p.s_awvalid) {
      Txn w;
      w.write = true;
      w.addr = top->i_s_awaddr;
      w.len = top->i_s_awlen;
      w.size = top->i_s_awsize;
      w.burst = top->i_s_awburst;
      w.domain = top->i_s_awuser;
      bool erroneous = !w.legal(h_.cfg);
      int q = queue_of(w.domain, erroneous);
      auto it = s.queue[1].find(q);
      bool room = it == s.queue[1].end() || int(it->second.size()) < depth(q);
      bool alone = !id_elsewhere(s, true, q, p.s_awid);
      bool w_room = s.w_expect < W_WRITES;
      int slots = h_.cfg.mshrs;
      bool slot_known = erroneous || s.slots_high < slots || s.slots_low >= slots;
      bool slot = erroneous || s.slots_high < slots;
      if (!room) cause("AW queue full");
      if (!alone) cause("AW ID waits in another queue");
      if (!w_room) cause("four writes expect W beats");
      if (slot_known && !slot) cause("no write data slot");
      bool others = room && alone && w_room;
      if (!others || slot_known) {
        bool expect = others && slot;
        aw_checked_++;
        if (expect != p.s_awready) {
          snprintf(buf, sizeof buf,
                   "cycle %llu: AWREADY %d for ID %02x of queue %d, expected %d (queue %s, ID %s elsewhere, %d writes "
                   "expect W beats, %d to %d data slots held)",
                   (unsigned long long)(h_.cycle() - 1), int(p.s_awready), p.s_awid, q, int(expect),
                   room ? "has room" : "full", alone ? "not waiting" : "waiting", s.w_expect, s.slots_low, s.slots_high);
          mismatch(buf);
        }
      } else {
        aw_unknown_++;
      }
    }

    // W
    bool expect_w = s.w_expect > 0;
    w_checked_++;
    if (expect_w != p.s_wready) {
      snprintf(buf, sizeof buf, "cycle %llu: WREADY %d with %d accepted writes expecting W beats",
               (unsigned long long)(h_.cycle() - 1), int(p.s_wready), s.w_expect);
      mismatch(buf);
    }
  }

  // W beats, handshakes and responses of this cycle
  if (p.rst_n && p.s_wvalid && p.s_wready && !w_order_.empty()) {
    if (--w_order_.front().second == 0) w_order_.pop_front();
  }
  for (auto& t : accepted_now_) accept(t);
  for (auto& t : done_now_) done(t);
  accepted_now_.clear();
  done_now_.clear();
  if (enabled_ && unmatched_) {
    h_.fail("ready model: an admission event matched no accepted request, so the queues are not known");
    unmatched_ = 0;
    enabled_ = false;
  }
}

}  // namespace cht
