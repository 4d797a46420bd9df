#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "harness.h"

namespace cht {

// ARREADY, AWREADY and WREADY predicted from the requests accepted, admitted (admission probe) and
// answered and the W beats taken, each from the state at the start of its cycle. The write data
// slots are freed at an unseen point between admission and the B response, so AWREADY is only
// checked when every other condition decides it or the slots are known to be all taken or not.
//
// The harness reports an admission a cycle after it, so a cycle's readies are checked when its
// admissions are known and before its own handshakes, responses and W beats are applied.
class ReadyModel : public Observer {
 public:
  static constexpr int QUEUE_DEPTH = 4;
  static constexpr int ERROR_QUEUE_DEPTH = 2;
  static constexpr int W_WRITES = 4;

  explicit ReadyModel(Harness& h);
  // checking starts once STATUS has been read with INIT_DONE set, or at enable(), and stops at every reset
  void enable() { enabled_ = true; }
  bool enabled() const { return enabled_; }

  uint64_t ar_checked() const { return ar_checked_; }
  uint64_t aw_checked() const { return aw_checked_; }
  uint64_t aw_unknown() const { return aw_unknown_; }
  uint64_t w_checked() const { return w_checked_; }
  uint64_t mismatches() const { return mismatches_; }
  // cycles in which each condition alone held a ready low, for the tests' coverage notes
  std::map<std::string, uint64_t> low_causes;

  void on_reset() override;
  void on_up_accept(const Txn& t) override;
  void on_up_done(const Txn& t) override;
  void on_apb(uint32_t addr, bool write, uint32_t wdata, uint32_t rdata, bool slverr) override;
  void on_cycle() override;

 private:
  struct Waiting {
    uint64_t serial;
    uint8_t id;
  };
  struct State {
    std::map<int, std::vector<Waiting>> queue[2];  // [write][queue] requests not admitted
    int w_expect = 0;                              // writes still expecting W beats
    int slots_low = 0, slots_high = 0;             // write data slots held, bounds
  };
  int queue_of(uint8_t domain, bool erroneous) const { return erroneous ? h_.cfg.domains : int(domain); }
  int depth(int queue) const { return queue == h_.cfg.domains ? ERROR_QUEUE_DEPTH : QUEUE_DEPTH; }
  bool id_elsewhere(const State& s, bool write, int queue, uint8_t id) const;
  void accept(const Txn& t);
  void done(const Txn& t);
  void admitted(const AdmissionEvent& e, const Txn* t);
  void mismatch(const std::string& what);
  State snapshot() const;

  Harness& h_;
  bool enabled_ = false;
  std::map<uint64_t, std::pair<bool, int>> queued_;  // serial -> (write, queue)
  std::map<uint64_t, uint8_t> ids_;
  std::map<uint64_t, uint64_t> lines_;
  std::deque<std::pair<uint64_t, int>> w_order_;     // writes in AW order, W beats still expected
  std::set<uint64_t> slot_unadmitted_, slot_unanswered_;
  std::vector<Txn> accepted_now_, done_now_;  // applied after the cycle's check
  uint64_t ar_checked_ = 0, aw_checked_ = 0, aw_unknown_ = 0, w_checked_ = 0, mismatches_ = 0;
  uint64_t unmatched_ = 0;
};

}  // namespace cht
