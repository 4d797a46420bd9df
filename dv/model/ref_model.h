#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "cht_hash_model.h"
#include "harness.h"

namespace cht {

// bytes of a line touched by one upstream write
struct LineWrite {
  Line data{};
  uint64_t mask = 0;  // bit i: byte i written
};

// Bytes a legal upstream transaction covers, beat by beat (line half of each beat).
std::vector<int> beat_halves(const Txn& t);
LineWrite write_bytes(const Txn& t);
Line apply_write(const Line& base, const LineWrite& w);

// set of pending writes of one line, by position
class WriteSet {
 public:
  explicit WriteSet(size_t n = 0) : words_((n + 63) / 64, 0) {}
  bool has(size_t i) const { return (words_[i / 64] >> (i % 64)) & 1; }
  void set(size_t i) { words_[i / 64] |= uint64_t(1) << (i % 64); }
  void add(const WriteSet& o) {
    for (size_t k = 0; k < words_.size(); k++) words_[k] |= o.words_[k];
  }
  bool any_of(const WriteSet& o) const {
    for (size_t k = 0; k < words_.size(); k++)
      if (words_[k] & o.words_[k]) return true;
    return false;
  }

 private:
  std::vector<uint64_t> words_;
};

// Transaction-level reference model of the interface: a flat memory of line values, the
// salts from the TRNG log and per-line bookkeeping of outstanding requests.
class RefModel : public Observer {
 public:
  explicit RefModel(Harness& h);

  // scan of the tag and state rows; returns the number of violations found
  int scan_arrays(bool quiet = false);
  // quiescent end-of-test checks: failed fills, scan, occupancy registers against the scan
  int final_check();
  uint64_t failed_fills() const { return failed_fills_; }
  uint64_t fill_error_responses() const { return fill_error_responses_; }
  // quiescent check of the data array against the model's line values (after a scan)
  int check_data();
  // coherent value of a line when nothing is outstanding on it (fails if ambiguous)
  Line value(uint64_t line);
  bool known(uint64_t line) const;
  const SaltModel& salts() const { return salts_; }
  // where a line sits in the arrays (backdoor), false when not cached
  bool locate(uint64_t line, int& bank, int& set, int& way);
  const Geometry& geometry() const { return geo_; }
  bool touched(uint64_t line) const { return touched_.count(line) != 0; }
  uint64_t reads_checked() const { return reads_checked_; }
  uint64_t writebacks_checked() const { return writebacks_checked_; }
  // writebacks that match only a value the line held before writes answered since
  uint64_t writebacks_earlier() const { return writebacks_earlier_; }
  // reads and writebacks of lines whose data a failed writeback lost
  uint64_t reads_unchecked() const { return reads_unchecked_; }
  uint64_t writebacks_unchecked() const { return writebacks_unchecked_; }
  uint64_t unchecked() const { return reads_unchecked_ + writebacks_unchecked_; }
  uint64_t reads_with_choice() const { return reads_with_choice_; }  // a byte had more than one allowed value
  // lines with a write accepted and no writeback since (any dirty copy must be one of these)
  size_t touched_lines() const { return touched_.size(); }
  // the first failed writeback address since the error bit was last cleared (byte address)
  bool wb_error_seen() const { return wb_error_seen_; }
  uint64_t wb_error_addr() const { return wb_error_addr_; }
  void clear_wb_error() { wb_error_seen_ = false; }
  int occupancy_scan(int domain) const { return domain < int(occ_.size()) ? occ_[size_t(domain)] : 0; }

  // Observer
  void on_reset() override;
  void on_up_accept(const Txn&) override;
  void on_up_done(const Txn&) override;
  void on_dn_ar(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) override;
  void on_dn_read_done(uint8_t id, uint64_t line, const Line& data, uint8_t resp) override;
  void on_dn_aw(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) override;
  void on_dn_write(uint8_t id, uint64_t line, const Line& data, bool full) override;
  void on_dn_b(uint8_t id, uint64_t line, uint8_t resp) override;
  void on_trng(uint32_t word) override;
  void on_apb(uint32_t addr, bool write, uint32_t wdata, uint32_t rdata, bool slverr) override;

 private:
  struct PendingWrite {
    uint64_t serial;
    int id;
    LineWrite w;
    uint64_t accept = 0;
    uint64_t b_cycle = UINT64_MAX;  // OKAY B seen
  };
  struct OutRead {
    uint64_t serial;
    uint64_t accept;
  };
  // a memory read answered with an error and the requests answered SLVERR for it
  struct FillMember {
    uint64_t serial, accept, done;
  };
  struct FailedFill {
    uint64_t ar = 0;                   // cycle of the read's AR
    uint64_t end = 0;                  // cycle after its last beat
    std::set<uint64_t> heads;          // requests open at the AR, one of which issued the read
    std::vector<FillMember> members;
    bool head_checked = false, closed = false;
  };
  struct LineState {
    std::vector<Line> base;            // possible values with every resolved write
    std::vector<PendingWrite> writes;  // accepted, not resolved, AW order
    std::vector<OutRead> reads;
    bool unknown = false;              // data lost on a failed writeback
    uint64_t last_write_accept = 0;    // upstream write accepted at
    uint64_t last_writeback = 0;       // downstream write seen at
    bool written = false;              // an upstream write accepted since the last writeback
    std::map<uint64_t, uint64_t> open;  // legal requests accepted and not answered (serial, accept)
    std::vector<FailedFill> fails;
    int wb_in_flight = 0;
    std::vector<Line> held;            // base values replaced since the last writeback
  };
  struct Verdict {
    bool ok = true;
    int byte = -1;                 // first byte that no order explains
    std::vector<uint8_t> allowed;  // values that byte may hold
    bool choice = false;           // an observed byte may hold more than one value
  };
  LineState& line_state(uint64_t line);
  std::vector<WriteSet> performed_before(const std::vector<const PendingWrite*>& writes) const;
  Verdict decide(const LineState& ls, const std::vector<Line>& bases, const Line& data, uint64_t seen,
                 uint64_t must_before, uint64_t exclude_from) const;
  std::string describe(const Verdict& v, const Line& data) const;
  void try_collapse(uint64_t line, LineState& ls);
  bool fill_error_response(uint64_t line, LineState& ls, const Txn& t);
  void check_heads(uint64_t line, LineState& ls);
  void close_fill(uint64_t line, FailedFill& f);
  std::string where(const Txn& t) const;

  Harness& h_;
  Geometry geo_;
  SaltModel salts_;
  bool rekey_pending_ = false, rekeyed_ = false;
  std::unordered_map<uint64_t, LineState> lines_;
  std::unordered_set<uint64_t> touched_;  // lines of legal requests since reset
  // response order per direction and full AXI ID (serials in accept order)
  std::map<int, std::deque<uint64_t>> order_[2];
  std::map<uint8_t, uint64_t> dn_read_ar_;  // ARID -> cycle of its AR
  std::map<uint8_t, uint64_t> dn_write_line_; // AWID -> line
  std::map<uint8_t, std::deque<uint64_t>> pending_aw_;
  uint64_t reads_checked_ = 0, writebacks_checked_ = 0, reads_unchecked_ = 0, writebacks_unchecked_ = 0;
  uint64_t reads_with_choice_ = 0, writebacks_earlier_ = 0;
  uint64_t failed_fills_ = 0, fill_error_responses_ = 0;
  bool wb_error_seen_ = false;
  uint64_t wb_error_addr_ = 0;
  std::vector<int> occ_;
  std::vector<uint64_t> legal_by_domain_, erroneous_by_domain_;
  // per-domain way masks and caps in effect while the domain had requests outstanding
  std::vector<uint32_t> mask_, mask_union_, cap_, cap_bound_;
  // per-domain way masks in effect while any domain had requests outstanding
  std::vector<uint32_t> mask_any_;
  std::vector<int> out_by_domain_;
  void reset_domains();
  bool layout_fixed_ = false;
  struct Placed {
    int bank, set, way;
    uint64_t line;
  };
  std::vector<Placed> placed_;
  int slot_formula_ = -1;
};

}  // namespace cht
