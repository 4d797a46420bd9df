#pragma once

// Verilator harness for cht_llc.
//
// The harness owns the Verilated model and the clock. Everything runs from tick(): one
// call is one clock cycle. Blocking helpers (apb_read, run_until, drain) call tick() in a
// loop, so traffic keeps running while a test waits.
//
// Cycle order inside tick(): inputs of the previous cycle are on the ports, the model is
// evaluated with the clock low, every valid/ready pair is sampled, the clock rises, every
// component consumes its handshakes and drives the inputs of the next cycle, observers see
// the handshakes, per-cycle hooks run, the watchdog is checked.
//
// Components
//   Requester  one upstream AXI master with its own ID range and default domain, a bounded
//              number of outstanding transactions and its own R/B backpressure. Requesters
//              share the single upstream port through arbiters inside the harness. Each
//              completion calls the request's callback and the requester's default callback.
//              Requests that several requesters release in one cycle join the AR and AW
//              queues in rotating order: the requester served first moves on by one every
//              cycle, so no requester is always first or always last.
//   Dram       downstream AXI slave: flat memory, random latency, out-of-order responses
//              across IDs, optional read beat interleaving, ready/valid throttles and error
//              injection.
//   Trng       seeded word source with random valid gaps; every word handed out is logged.
//   Apb        APB3 driver, blocking read and write returning PSLVERR.
//   Backdoor   reads tag and state rows of the behavioral RAMs (u_tag.g_bank[i].u_*_ram.mem) and
//              data array rows (u_dp.u_data_ram.mem) through Verilator's public scope table.
//   protocol   ProtocolMonitor (protocol.h): the channel rules of every port, sampled each cycle.
//   ready      ReadyModel (ready_model.h): ARREADY, AWREADY and WREADY against the interface's
//              table in every cycle from the first STATUS read with INIT_DONE set after a reset.
//   on_issue   reports every request that issues into the tag pipeline (new_valid, new_req and
//              new_issue of TOP.cht_llc, read through the same scope table) and matches it to
//              its upstream transaction, which gets its tag_issue_cycle.
//   on_admission  reports every admission, the cycle a request leaves its queue for the offer
//              register, from the same three signals a cycle later, and matches it likewise
//              (admission_cycle).
//
// bench.h adds the reference model and the usual start and finish of a test, traffic.h a
// random traffic generator; ref_model.h checks every response (register it as an observer).
// A test is a CHT_TEST(name) { ... return errors; } in dv/tests/, run as Vtb [--seed N]
// [--scale X] [--verbose] name...
//
// Errors: fail(msg) records an error and prints it; a test passes only when errors() is 0
// at its end. The watchdog fails the test when no upstream response arrives for
// stall_limit cycles while transactions are outstanding, or after max_cycles.

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "protocol.h"

class Vcht_llc;
class VerilatedContext;

namespace cht {

class ReadyModel;

// build configuration (from the CHT_* macros of the build)
struct Config {
  int r = 4;
  int ways = 16;
  int mshrs = 32;
  int domains = 8;
  int capacity_kib = 2048;
  int sets = 0;
  int index_bits = 0;
  int tag_bits = 0;
  int log2_r = 0;
  static Config from_build();
};

constexpr int LINE_BYTES = 64;
constexpr int BEAT_BYTES = 32;
using Line = std::array<uint8_t, LINE_BYTES>;
using Beat = std::array<uint8_t, BEAT_BYTES>;

enum Burst : uint8_t { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2, BURST_RSVD = 3 };
enum Resp : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };

inline uint64_t line_of(uint64_t addr) { return addr >> 6; }

// one upstream transaction as issued and as completed
struct Txn {
  uint64_t serial = 0;  // harness-wide issue number
  int requester = -1;
  bool write = false;
  uint64_t addr = 0;
  uint8_t id = 0;
  uint8_t domain = 0;
  uint8_t len = 1;
  uint8_t size = 5;
  uint8_t burst = BURST_INCR;
  bool lock = false;
  std::vector<Beat> wdata;       // len + 1 beats (writes)
  std::vector<uint32_t> wstrb;   // len + 1 strobes (writes)
  // filled in by the harness
  uint64_t issue_cycle = 0;      // when issue_*() was called
  uint64_t valid_cycle = 0;      // first cycle with ARVALID or AWVALID high for it
  uint64_t accept_cycle = 0;     // AR or AW handshake
  uint64_t tag_issue_cycle = 0;  // issued into the tag pipeline (only while on_issue is in use)
  bool tag_issued = false;
  uint64_t admission_cycle = 0;  // left its queue (only while on_admission is in use)
  bool admission_seen = false;
  uint64_t first_cycle = 0;      // first R beat or B
  uint64_t done_cycle = 0;       // last R beat or B
  std::vector<Beat> rdata;       // R beats as received
  std::vector<uint8_t> resp;     // RRESP per beat, or BRESP
  std::vector<uint8_t> rlast;    // RLAST per beat
  uint64_t latency() const { return first_cycle - accept_cycle; }
  uint64_t tag_issue_wait() const { return tag_issue_cycle - valid_cycle; }  // first AxVALID cycle to issue
  bool legal(const Config& cfg) const;  // the interface's accepted-transaction table
};

using TxnCallback = std::function<void(const Txn&)>;

class Harness;

class Requester {
 public:
  Requester(Harness& h, int index, uint8_t id_lo, uint8_t id_hi, uint8_t domain, int max_outstanding);

  // Queue a request; it goes on the channel once fewer than max_outstanding are in flight.
  // Returns the serial number. data/strb: one entry per beat (len + 1).
  uint64_t issue_read(uint64_t addr, uint8_t id, uint8_t domain, uint8_t len = 1, uint8_t size = 5,
                      uint8_t burst = BURST_INCR, bool lock = false, TxnCallback cb = nullptr);
  uint64_t issue_write(uint64_t addr, uint8_t id, uint8_t domain, const std::vector<Beat>& data,
                       const std::vector<uint32_t>& strb, uint8_t len = 1, uint8_t size = 5,
                       uint8_t burst = BURST_INCR, bool lock = false, TxnCallback cb = nullptr);
  // whole-line helpers (INCR, len 1, size 5, line-aligned)
  uint64_t read_line(uint64_t line, uint8_t id, uint8_t domain, TxnCallback cb = nullptr);
  uint64_t write_line(uint64_t line, uint8_t id, uint8_t domain, const Line& data, TxnCallback cb = nullptr);

  // knobs
  void set_max_outstanding(int n) { max_outstanding_ = n; }
  void set_ready(double r_ready_prob, double b_ready_prob) { r_ready_prob_ = r_ready_prob; b_ready_prob_ = b_ready_prob; }
  void set_callback(TxnCallback cb) { default_cb_ = std::move(cb); }

  // state
  int outstanding() const { return in_flight_; }  // accepted or waiting on the channel, not done
  size_t queued() const { return pending_.size(); }  // not yet on the channel
  bool idle() const { return in_flight_ == 0 && pending_.empty(); }
  uint64_t completed() const { return completed_; }
  uint8_t id_lo() const { return id_lo_; }
  uint8_t id_hi() const { return id_hi_; }
  uint8_t domain() const { return domain_; }
  int index() const { return index_; }

 private:
  friend class Harness;
  Harness& h_;
  int index_;
  uint8_t id_lo_, id_hi_, domain_;
  int max_outstanding_;
  double r_ready_prob_ = 1.0, b_ready_prob_ = 1.0;
  TxnCallback default_cb_;
  std::deque<std::shared_ptr<Txn>> pending_;
  int in_flight_ = 0;
  uint64_t completed_ = 0;
  std::map<uint64_t, TxnCallback> callbacks_;
};

// downstream memory
struct DramKnobs {
  int read_lat_min = 20, read_lat_max = 60;   // AR handshake to first R beat
  int write_lat_min = 10, write_lat_max = 40; // last W beat to B
  double ar_ready = 1.0, aw_ready = 1.0, w_ready = 1.0;  // ready probability per cycle
  double r_valid = 1.0, b_valid = 1.0;                  // valid probability when a response is due
  bool out_of_order = true;   // pick any due response, otherwise oldest first
  bool interleave = false;    // read beats of different IDs may interleave
  double read_error_prob = 0.0, write_error_prob = 0.0;  // random error injection
};

struct DramStats {
  uint64_t reads = 0, writes = 0, read_errors = 0, write_errors = 0;
  // errors by kind: [DECERR][erroneous beat] for reads, [DECERR] for writes
  uint64_t read_error_kinds[2][2] = {}, write_error_kinds[2] = {};
};

class Dram {
 public:
  explicit Dram(Harness& h);
  DramKnobs knobs;
  // backing store; lines never written read as a seeded pattern
  Line peek(uint64_t line) const;
  void poke(uint64_t line, const Line& data);
  // error injection for the next read or write of a line (resp SLVERR or DECERR)
  void inject_read_error(uint64_t line, uint8_t resp = RESP_SLVERR, int beat = 0);
  void inject_write_error(uint64_t line, uint8_t resp = RESP_SLVERR);
  // Latency of single transactions in place of the knobs' random range. A latency set for a
  // line applies to its next read (AR handshake to first R beat) or next write (last W beat
  // to B) only. Otherwise latency(write, id, line) is asked for every transaction; a negative
  // answer keeps the random range.
  void set_read_latency(uint64_t line, int cycles) { read_lat_[line] = cycles; }
  void set_write_latency(uint64_t line, int cycles) { write_lat_[line] = cycles; }
  std::function<int(bool write, uint8_t id, uint64_t line)> latency;
  int reads_outstanding() const { return int(reads_.size()); }
  int writes_outstanding() const;
  bool idle() const { return reads_.empty() && writes_outstanding() == 0 && early_w_.empty(); }
  const DramStats& stats() const { return stats_; }
  // lines currently read or written downstream
  bool line_busy(uint64_t line) const;

 private:
  friend class Harness;
  struct Read {
    uint8_t id;
    uint64_t line;
    uint64_t due;
    int beat = 0;
    uint8_t err_resp = RESP_OKAY;
    int err_beat = 0;
    Line data;
  };
  struct Write {
    uint8_t id;
    uint64_t line = 0;
    bool have_aw = false;
    int beats = 0;
    Line data{};
    uint32_t strb_ok = 1;
    uint64_t due = 0;
    bool ready = false;  // all beats in, B due at "due"
    uint8_t resp = RESP_OKAY;
  };
  void reset();
  void pre_edge();
  void post_edge();
  void drive();
  Harness& h_;
  uint64_t seed_ = 1;
  std::map<uint64_t, Line> mem_;
  std::vector<Read> reads_;
  std::deque<Write> writes_;  // AW order
  std::deque<std::pair<Beat, uint32_t>> early_w_;  // W beats ahead of their AW (data, strobes)
  std::map<uint64_t, std::pair<uint8_t, int>> read_err_;
  std::map<uint64_t, uint8_t> write_err_;
  std::map<uint64_t, int> read_lat_, write_lat_;
  uint64_t due_after(bool write, uint8_t id, uint64_t line);
  int cur_read_ = -1;  // read whose burst is in progress when not interleaving
  int r_sel_ = -1, b_sel_ = -1;
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  DramStats stats_;
};

class Trng {
 public:
  explicit Trng(Harness& h);
  double valid_prob = 1.0;
  void set_seed(uint64_t seed);
  // the next n words handed out are zero (exercises the zero salt_left and seed rules)
  void force_zero(int n) { zero_words_ = n; }
  // words at these positions of the log since reset are zero
  void force_zero_at(const std::set<size_t>& positions) { zero_at_ = positions; }
  const std::vector<uint32_t>& log() const { return log_; }  // words handed out since reset
  const std::vector<uint32_t>& all_log() const { return all_log_; }  // every word ever

 private:
  friend class Harness;
  void reset();
  void post_edge(bool taken);
  void drive();
  uint32_t next_word();
  Harness& h_;
  std::mt19937_64 gen_;
  bool valid_ = false;
  uint32_t word_ = 0;
  int zero_words_ = 0;
  std::set<size_t> zero_at_;
  std::vector<uint32_t> log_, all_log_;
};

// register offsets
namespace reg {
constexpr uint32_t ID = 0x000, CONFIG = 0x004, STATUS = 0x008, CMD = 0x00C, IRQ_STATUS = 0x010,
                   IRQ_ENABLE = 0x014, WB_ERR_ADDR_LO = 0x018, WB_ERR_ADDR_HI = 0x01C;
constexpr uint32_t dom(int d, uint32_t off) { return 0x100 + 0x20 * uint32_t(d) + off; }
constexpr uint32_t WAY_MASK = 0x0, OCC_CAP = 0x4, MSHR_QUOTA = 0x8, WEIGHT = 0xC, OCCUPANCY = 0x10,
                   HIT_COUNT = 0x14, MISS_COUNT = 0x18, MSHR_IN_USE = 0x1C;
}  // namespace reg

// decoded way of a tag and state row
struct WayInfo {
  bool valid = false;
  bool dirty = false;
  uint64_t tag = 0;
  int epoch = 0;
  int owner = 0;
};

// field order inside tag_entry_t and state_row_t (most significant field first)
struct RowLayout {
  int tag_order = 0;    // index into the six orders of {tag, epoch, owner}
  int state_order = 0;  // index into the six orders of {valid, dirty, plru}
  std::string describe() const;
};

class Backdoor {
 public:
  explicit Backdoor(Harness& h);
  bool available();  // arrays found (fails the test if not)
  int tag_row_bits() const { return tag_bits_; }
  int state_row_bits() const { return state_bits_; }
  // raw rows, bit i of the row is bit (i % 32) of word i / 32
  std::vector<uint32_t> tag_row(int bank, int set);
  std::vector<uint32_t> state_row(int bank, int set);
  std::vector<WayInfo> ways(int bank, int set);  // decoded with layout
  RowLayout layout;
  // data array (u_dp.u_data_ram), one line a row, byte 0 in bits 7:0; false if not found
  bool data_row(int row, Line& out);
  int data_rows();

 private:
  bool find();
  Harness& h_;
  bool searched_ = false, found_ = false;
  struct Array {
    void* data = nullptr;
    int bits = 0, elem_bytes = 0, rows = 0, lo = 0;
  };
  std::vector<Array> tag_, state_;
  Array data_;
  int tag_bits_ = 0, state_bits_ = 0;
  std::vector<uint32_t> read_row(const Array& a, int row) const;
};

// one request issuing into the tag pipeline, decoded from new_req (cht_pkg::req_t)
struct IssueEvent {
  uint64_t cycle = 0;
  bool is_write = false;
  bool is_error = false;
  uint64_t line = 0;
  bool first_half = false;
  uint8_t len = 0;
  bool full_line = false;
  uint8_t id = 0;
  uint8_t domain = 0;
  int wdb_slot = 0;
};

// matched: the accepted transaction of the same direction and ID, the oldest one with the
// event's domain and line that has not issued yet; null when there is none
using IssueCallback = std::function<void(const IssueEvent&, const Txn* matched)>;

// An admission has the fields of new_req in the cycle after it. The offer register loads the
// request admitted in cycle c at the end of c when it is empty or its request issues in c, so c
// is an admission exactly when new_valid is high in c + 1 and new_valid was low or new_issue high
// in c. Matched like an issue, against the transactions not yet admitted.
using AdmissionEvent = IssueEvent;
using AdmissionCallback = std::function<void(const AdmissionEvent&, const Txn* matched)>;

// callbacks on every handshake; the reference model implements this
class Observer {
 public:
  virtual ~Observer() = default;
  virtual void on_reset() {}
  virtual void on_up_accept(const Txn&) {}       // AR or AW handshake
  virtual void on_up_done(const Txn&) {}         // last R beat or B
  virtual void on_up_rbeat(const Txn&, int) {}   // each R beat (index)
  virtual void on_dn_ar(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) {}
  virtual void on_dn_read_done(uint8_t id, uint64_t line, const Line& data, uint8_t resp) {}
  virtual void on_dn_aw(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) {}
  virtual void on_dn_write(uint8_t id, uint64_t line, const Line& data, bool full_strobes) {}  // all beats in
  virtual void on_dn_b(uint8_t id, uint64_t line, uint8_t resp) {}
  virtual void on_trng(uint32_t word) {}
  virtual void on_apb(uint32_t addr, bool write, uint32_t wdata, uint32_t rdata, bool slverr) {}
  virtual void on_cycle() {}
};

struct HarnessOptions {
  uint64_t seed = 1;
  uint64_t max_cycles = 5'000'000;
  uint64_t stall_limit = 50'000;  // cycles without an upstream response while busy
  double ar_valid = 1.0, aw_valid = 1.0, w_valid = 1.0;  // upstream valid probability
  bool verbose = false;
  bool assertions = true;  // RTL assertions (off only to look past a known assertion failure)
};

class Harness {
 public:
  explicit Harness(const HarnessOptions& opt = HarnessOptions());
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  const Config cfg;
  HarnessOptions opt;
  std::mt19937_64 rng;
  double urand() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  uint64_t rand_range(uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng); }

  // clock and reset
  void tick(int n = 1);
  // Hold i_rst_n low for n cycles (ports idle, every component and observer reset) and
  // release it. Outstanding transactions are dropped without callbacks.
  void reset(int cycles = 4);
  // run until STATUS.INIT_DONE reads 1 (APB polling), return cycles taken; fails on timeout
  uint64_t wait_init(uint64_t limit = 200'000);
  uint64_t cycle() const { return cycle_; }
  bool in_reset() const { return in_reset_; }
  // run until pred() is true or limit cycles; returns pred()
  bool run_until(const std::function<bool()>& pred, uint64_t limit);
  // every requester idle, memory idle and no downstream request or write beat offered
  bool quiet() const;
  // Run until quiet() has held for extra cycles in a row. A writeback can reach memory well after
  // the last upstream response, so any downstream activity starts the count again.
  bool drain(uint64_t limit = 500'000, int extra = 50);

  // components
  Requester& add_requester(uint8_t id_lo, uint8_t id_hi, uint8_t domain, int max_outstanding = 8);
  Requester& requester(int i) { return *requesters_.at(i); }
  int num_requesters() const { return int(requesters_.size()); }
  Dram dram;
  Trng trng;
  Backdoor backdoor;
  ProtocolMonitor protocol;  // channel rules of every port, on in every test
  ReadyModel& ready() { return *ready_; }  // upstream readiness, on in every test after initialization

  // APB (blocking; traffic keeps running). Return PSLVERR.
  bool apb_read(uint32_t addr, uint32_t& data);
  bool apb_write(uint32_t addr, uint32_t data);
  uint32_t apb_rd(uint32_t addr);  // read, fails the test on PSLVERR

  // sideband
  bool irq() const;
  // raw port view (ready levels sampled this cycle)
  bool s_arready() const;
  bool s_awready() const;
  bool s_wready() const;
  // every port of the cycle just taken, sampled before its rising edge
  const PortSample& last_sample() const { return port_sample_; }

  // observers and per-cycle hooks
  void add_observer(Observer* o) { observers_.push_back(o); }
  void add_hook(std::function<void()> f) { hooks_.push_back(std::move(f)); }
  // Issue events are sampled only after the first on_issue call; fails the test when the
  // three signals are not in the scope table or new_req has an unexpected width.
  void on_issue(IssueCallback f);
  uint64_t issues_matched() const { return issues_matched_; }
  uint64_t issues_unmatched() const { return issues_unmatched_; }
  uint64_t done_without_issue() const { return done_without_issue_; }  // completed, never issued
  // Admission events, sampled only after the first on_admission call. The cycle after a reset or
  // the first call has no admission reported, since the offer register's previous cycle is unknown.
  void on_admission(AdmissionCallback f);
  uint64_t admissions_matched() const { return admissions_matched_; }
  uint64_t admissions_unmatched() const { return admissions_unmatched_; }
  uint64_t done_without_admission() const { return done_without_admission_; }

  // errors
  void fail(const std::string& msg);
  int errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }  // empty while errors() is 0
  void note(const std::string& msg);  // printed when verbose

  // statistics
  uint64_t r_beats() const { return r_beats_; }
  uint64_t upstream_done() const { return up_done_; }

  Vcht_llc* top() { return top_; }

 private:
  friend class Requester;
  friend class Dram;
  friend class Trng;
  friend class Backdoor;
  struct Inflight {
    std::shared_ptr<Txn> txn;
    int beats_seen = 0;
  };
  void enqueue(Requester& r, std::shared_ptr<Txn> t);
  void sample_and_edge();
  void sample_ports(bool rst_n);
  PortSample port_sample_;
  void drive_upstream();
  void complete(std::shared_ptr<Txn> t);
  void drop_all();

  VerilatedContext* ctx_ = nullptr;
  Vcht_llc* top_ = nullptr;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  std::vector<std::unique_ptr<Requester>> requesters_;
  std::vector<Observer*> observers_;
  std::vector<std::function<void()>> hooks_;
  std::unique_ptr<ReadyModel> ready_;
  int errors_ = 0;
  std::string first_error_;
  // issue probe
  struct IssueTap {
    const void* valid = nullptr;
    const void* req = nullptr;
    const void* issue = nullptr;
    int req_bits = 0;
    int slot_bits = 0;
    int order_bits = 0;
  };
  bool find_issue_tap();
  void read_request(IssueEvent& e);
  void match_issue(const IssueEvent& e);
  void match_admission(const AdmissionEvent& e);
  IssueTap issue_tap_;
  bool tap_found_ = false;
  bool issue_sampled_ = false;
  std::vector<IssueCallback> issue_callbacks_;
  std::map<uint8_t, std::deque<std::shared_ptr<Txn>>> unissued_rd_, unissued_wr_;
  uint64_t issues_matched_ = 0, issues_unmatched_ = 0, done_without_issue_ = 0;
  bool admission_sampled_ = false;
  bool offer_known_ = false;  // offer_free_ holds for the previous cycle
  bool offer_free_ = false;   // the offer register could load in the previous cycle
  std::vector<AdmissionCallback> admission_callbacks_;
  std::map<uint8_t, std::deque<std::shared_ptr<Txn>>> unadmitted_rd_, unadmitted_wr_;
  uint64_t admissions_matched_ = 0, admissions_unmatched_ = 0, done_without_admission_ = 0;
  uint64_t serial_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t r_beats_ = 0, up_done_ = 0;
  int rr_ar_ = 0, rr_aw_ = 0;
  // upstream channels
  std::deque<std::shared_ptr<Txn>> ar_q_, aw_q_;
  std::deque<std::pair<std::shared_ptr<Txn>, int>> w_q_;  // (txn, beat) in AW order
  bool ar_v_ = false, aw_v_ = false, w_v_ = false;
  std::map<uint8_t, std::deque<Inflight>> rd_by_id_, wr_by_id_;  // accepted, in order per ID
  bool r_ready_ = false, b_ready_ = false;
  // apb
  void drive_apb();
  bool apb_wait();
  bool apb_busy_ = false, apb_phase_access_ = false, apb_complete_ = false, apb_write_ = false, apb_err_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_rdata_ = 0;
};

// tests
struct TestContext {
  uint64_t seed = 1;
  double scale = 1.0;  // scales transaction counts
  bool verbose = false;
  bool assertions = true;
};
using TestFn = std::function<int(const TestContext&)>;  // returns error count
struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn);
};
std::map<std::string, TestFn>& test_registry();

}  // namespace cht

#define CHT_TEST(name)                                                   \
  static int cht_test_##name(const cht::TestContext&);                   \
  static cht::TestRegistrar cht_reg_##name(#name, cht_test_##name);      \
  static int cht_test_##name(const cht::TestContext& ctx)
