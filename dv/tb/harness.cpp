#include "harness.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>

#include "Vcht_llc.h"
#include "ready_model.h"
#include "verilated.h"
#include "verilated_syms.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef CHT_R
#define CHT_R 4
#endif
#ifndef CHT_WAYS
#define CHT_WAYS 16
#endif
#ifndef CHT_MSHRS
#define CHT_MSHRS 32
#endif
#ifndef CHT_DOMAINS
#define CHT_DOMAINS 8
#endif
#ifndef CHT_CAPACITY_KIB
#define CHT_CAPACITY_KIB 2048
#endif

namespace cht {

namespace {

int log2i(uint64_t v) {
  int n = 0;
  while ((uint64_t(1) << n) < v) n++;
  return n;
}

uint64_t splitmix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// wide port access
template <typename W>
void put_beat(W& port, const Beat& b) {
  for (int i = 0; i < 8; i++) {
    uint32_t v;
    std::memcpy(&v, &b[4 * i], 4);
    port[i] = v;
  }
}
template <typename W>
Beat get_beat(const W& port) {
  Beat b;
  for (int i = 0; i < 8; i++) {
    uint32_t v = port[i];
    std::memcpy(&b[4 * i], &v, 4);
  }
  return b;
}

}  // namespace

Config Config::from_build() {
  Config c;
  c.r = CHT_R;
  c.ways = CHT_WAYS;
  c.mshrs = CHT_MSHRS;
  c.domains = CHT_DOMAINS;
  c.capacity_kib = CHT_CAPACITY_KIB;
  c.sets = int(uint64_t(c.capacity_kib) * 1024 / (64ull * c.ways * c.r));
  c.index_bits = log2i(c.sets);
  c.tag_bits = 42 - c.index_bits;
  c.log2_r = log2i(c.r);
  return c;
}

bool Txn::legal(const Config& cfg) const {
  if (domain >= cfg.domains) return false;
  if (burst == BURST_INCR && len == 0) return size <= 5;
  if (burst == BURST_INCR && len == 1) return size == 5 && ((addr >> 5) & 1) == 0;
  if (burst == BURST_WRAP && len == 1) return size == 5 && (addr & 31) == 0;
  return false;
}

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> m;
  return m;
}

TestRegistrar::TestRegistrar(const char* name, TestFn fn) {
  if (test_registry().count(name)) {
    fprintf(stderr, "test %s defined twice\n", name);
    std::abort();
  }
  test_registry()[name] = std::move(fn);
}

// requester

Requester::Requester(Harness& h, int index, uint8_t id_lo, uint8_t id_hi, uint8_t domain, int max_outstanding)
    : h_(h), index_(index), id_lo_(id_lo), id_hi_(id_hi), domain_(domain), max_outstanding_(max_outstanding) {}

uint64_t Requester::issue_read(uint64_t addr, uint8_t id, uint8_t domain, uint8_t len, uint8_t size, uint8_t burst,
                               bool lock, TxnCallback cb) {
  auto t = std::make_shared<Txn>();
  t->write = false;
  t->addr = addr;
  t->id = id;
  t->domain = domain;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->lock = lock;
  t->serial = ++h_.serial_;
  t->requester = index_;
  t->issue_cycle = h_.cycle_;
  if (cb) callbacks_[t->serial] = std::move(cb);
  pending_.push_back(t);
  return t->serial;
}

uint64_t Requester::issue_write(uint64_t addr, uint8_t id, uint8_t domain, const std::vector<Beat>& data,
                                const std::vector<uint32_t>& strb, uint8_t len, uint8_t size, uint8_t burst,
                                bool lock, TxnCallback cb) {
  auto t = std::make_shared<Txn>();
  t->write = true;
  t->addr = addr;
  t->id = id;
  t->domain = domain;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->lock = lock;
  t->wdata = data;
  t->wstrb = strb;
  t->wdata.resize(size_t(len) + 1);
  t->wstrb.resize(size_t(len) + 1, 0);
  t->serial = ++h_.serial_;
  t->requester = index_;
  t->issue_cycle = h_.cycle_;
  if (cb) callbacks_[t->serial] = std::move(cb);
  pending_.push_back(t);
  return t->serial;
}

uint64_t Requester::read_line(uint64_t line, uint8_t id, uint8_t domain, TxnCallback cb) {
  return issue_read(line << 6, id, domain, 1, 5, BURST_INCR, false, std::move(cb));
}

uint64_t Requester::write_line(uint64_t line, uint8_t id, uint8_t domain, const Line& data, TxnCallback cb) {
  std::vector<Beat> beats(2);
  std::memcpy(beats[0].data(), data.data(), 32);
  std::memcpy(beats[1].data(), data.data() + 32, 32);
  return issue_write(line << 6, id, domain, beats, {0xFFFFFFFFu, 0xFFFFFFFFu}, 1, 5, BURST_INCR, false,
                     std::move(cb));
}

// dram

Dram::Dram(Harness& h) : h_(h) {}

Line Dram::peek(uint64_t line) const {
  auto it = mem_.find(line);
  if (it != mem_.end()) return it->second;
  Line l;
  for (int i = 0; i < 8; i++) {
    uint64_t v = splitmix(seed_ * 0x1000193ull + line * 8 + uint64_t(i));
    std::memcpy(&l[8 * i], &v, 8);
  }
  return l;
}

void Dram::poke(uint64_t line, const Line& data) { mem_[line] = data; }

void Dram::inject_read_error(uint64_t line, uint8_t resp, int beat) { read_err_[line] = {resp, beat}; }

void Dram::inject_write_error(uint64_t line, uint8_t resp) { write_err_[line] = resp; }

int Dram::writes_outstanding() const { return int(writes_.size()); }

uint64_t Dram::due_after(bool write, uint8_t id, uint64_t line) {
  auto& once = write ? write_lat_ : read_lat_;
  auto it = once.find(line);
  if (it != once.end()) {
    int cycles = it->second;
    once.erase(it);
    if (cycles >= 0) return uint64_t(cycles);
  }
  if (latency) {
    int cycles = latency(write, id, line);
    if (cycles >= 0) return uint64_t(cycles);
  }
  if (write) return h_.rand_range(uint64_t(knobs.write_lat_min), uint64_t(knobs.write_lat_max));
  return h_.rand_range(uint64_t(knobs.read_lat_min), uint64_t(knobs.read_lat_max));
}

bool Dram::line_busy(uint64_t line) const {
  for (auto& r : reads_)
    if (r.line == line) return true;
  for (auto& w : writes_)
    if (w.have_aw && w.line == line) return true;
  return false;
}

void Dram::reset() {
  reads_.clear();
  writes_.clear();
  early_w_.clear();
  cur_read_ = -1;
  r_sel_ = -1;
  b_sel_ = -1;
  ar_ready_ = aw_ready_ = w_ready_ = false;
}

void Dram::pre_edge() {
  Vcht_llc* t = h_.top_;
  uint64_t now = h_.cycle_;
  bool ar = t->o_m_arvalid && ar_ready_;
  bool aw = t->o_m_awvalid && aw_ready_;
  bool w = t->o_m_wvalid && w_ready_;
  bool r = r_sel_ >= 0 && t->o_m_rready;
  bool b = b_sel_ >= 0 && t->o_m_bready;

  // read response beat
  if (r) {
    Read& rd = reads_[size_t(r_sel_)];
    rd.beat++;
    if (rd.beat == 2) {
      for (auto* o : h_.observers_) o->on_dn_read_done(rd.id, rd.line, rd.data, rd.err_resp);
      reads_.erase(reads_.begin() + r_sel_);
      cur_read_ = -1;
    } else if (!knobs.interleave) {
      cur_read_ = r_sel_;
    }
    r_sel_ = -1;
  }

  // write response
  if (b) {
    auto it = writes_.begin() + b_sel_;
    for (auto* o : h_.observers_) o->on_dn_b(it->id, it->line, it->resp);
    writes_.erase(it);
    b_sel_ = -1;
  }

  // new read
  if (ar) {
    uint8_t id = t->o_m_arid;
    uint64_t addr = t->o_m_araddr;
    uint8_t len = t->o_m_arlen, size = t->o_m_arsize, burst = t->o_m_arburst;
    for (auto* o : h_.observers_) o->on_dn_ar(id, addr, len, size, burst);
    uint64_t line = line_of(addr);
    Read rd;
    rd.id = id;
    rd.line = line;
    rd.due = now + due_after(false, id, line);
    rd.data = peek(line);
    auto e = read_err_.find(line);
    if (e != read_err_.end()) {
      rd.err_resp = e->second.first;
      rd.err_beat = e->second.second;
      read_err_.erase(e);
    } else if (knobs.read_error_prob > 0 && h_.urand() < knobs.read_error_prob) {
      rd.err_resp = h_.urand() < 0.5 ? RESP_SLVERR : RESP_DECERR;
      rd.err_beat = int(h_.rand_range(0, 1));
    }
    if (rd.err_resp != RESP_OKAY) {
      stats_.read_errors++;
      stats_.read_error_kinds[rd.err_resp == RESP_DECERR][rd.err_beat & 1]++;
    }
    stats_.reads++;
    reads_.push_back(rd);
  }

  // write data beats (may lead the address)
  auto take_beat = [&](Write& wr, const Beat& d, uint32_t strb) {
    std::memcpy(&wr.data[size_t(wr.beats) * 32], d.data(), 32);
    if (strb != 0xFFFFFFFFu) wr.strb_ok = 0;
    wr.beats++;
  };
  auto complete_write = [&](Write& wr) {
    auto e = write_err_.find(wr.line);
    if (e != write_err_.end()) {
      wr.resp = e->second;
      write_err_.erase(e);
    } else if (knobs.write_error_prob > 0 && h_.urand() < knobs.write_error_prob) {
      wr.resp = RESP_SLVERR;
    }
    for (auto* o : h_.observers_) o->on_dn_write(wr.id, wr.line, wr.data, wr.strb_ok != 0);
    if (wr.resp == RESP_OKAY) {
      mem_[wr.line] = wr.data;
    } else {
      stats_.write_errors++;
      stats_.write_error_kinds[wr.resp == RESP_DECERR]++;
    }
    stats_.writes++;
    wr.ready = true;
    wr.due = now + due_after(true, wr.id, wr.line);
  };
  if (w) {
    Beat d = get_beat(t->o_m_wdata);
    uint32_t strb = t->o_m_wstrb;
    Write* target = nullptr;
    for (auto& wr : writes_)
      if (wr.beats < 2) {
        target = &wr;
        break;
      }
    if (target) {
      take_beat(*target, d, strb);
      if (target->beats == 2) complete_write(*target);
    } else {
      early_w_.push_back({d, strb});
      if (early_w_.size() > 64) h_.fail("downstream W beats run far ahead of AW");
    }
  }

  // new write
  if (aw) {
    uint8_t id = t->o_m_awid;
    uint64_t addr = t->o_m_awaddr;
    uint8_t len = t->o_m_awlen, size = t->o_m_awsize, burst = t->o_m_awburst;
    for (auto* o : h_.observers_) o->on_dn_aw(id, addr, len, size, burst);
    uint64_t line = line_of(addr);
    Write wr;
    wr.id = id;
    wr.line = line;
    wr.have_aw = true;
    while (!early_w_.empty() && wr.beats < 2) {
      take_beat(wr, early_w_.front().first, early_w_.front().second);
      early_w_.pop_front();
    }
    writes_.push_back(wr);
    if (writes_.back().beats == 2) complete_write(writes_.back());
  }
}

void Dram::post_edge() {}

void Dram::drive() {
  Vcht_llc* t = h_.top_;
  uint64_t now = h_.cycle_;
  ar_ready_ = h_.urand() < knobs.ar_ready;
  aw_ready_ = h_.urand() < knobs.aw_ready;
  w_ready_ = h_.urand() < knobs.w_ready;

  // read beats: keep a presented beat until it is taken
  if (r_sel_ < 0) {
    int pick = -1;
    if (!knobs.interleave && cur_read_ >= 0) {
      pick = cur_read_;
    } else {
      std::vector<int> due;
      for (size_t i = 0; i < reads_.size(); i++)
        if (reads_[i].due <= now) due.push_back(int(i));
      if (!due.empty()) pick = knobs.out_of_order ? due[h_.rand_range(0, due.size() - 1)] : due.front();
    }
    if (pick >= 0 && h_.urand() < knobs.r_valid) r_sel_ = pick;
  }
  if (r_sel_ >= 0) {
    Read& rd = reads_[size_t(r_sel_)];
    Beat b;
    std::memcpy(b.data(), &rd.data[size_t(rd.beat) * 32], 32);
    t->i_m_rvalid = 1;
    t->i_m_rid = rd.id;
    put_beat(t->i_m_rdata, b);
    t->i_m_rresp = (rd.err_resp != RESP_OKAY && rd.err_beat == rd.beat) ? rd.err_resp : RESP_OKAY;
    t->i_m_rlast = rd.beat == 1;
  } else {
    t->i_m_rvalid = 0;
  }

  // write responses
  if (b_sel_ < 0) {
    std::vector<int> due;
    for (size_t i = 0; i < writes_.size(); i++)
      if (writes_[i].ready && writes_[i].due <= now) due.push_back(int(i));
    if (!due.empty() && h_.urand() < knobs.b_valid)
      b_sel_ = knobs.out_of_order ? due[h_.rand_range(0, due.size() - 1)] : due.front();
  }
  if (b_sel_ >= 0) {
    t->i_m_bvalid = 1;
    t->i_m_bid = writes_[size_t(b_sel_)].id;
    t->i_m_bresp = writes_[size_t(b_sel_)].resp;
  } else {
    t->i_m_bvalid = 0;
  }
  t->i_m_arready = ar_ready_;
  t->i_m_awready = aw_ready_;
  t->i_m_wready = w_ready_;
}

// trng

Trng::Trng(Harness& h) : h_(h), gen_(1) {}

void Trng::set_seed(uint64_t seed) {
  gen_.seed(seed);
  valid_ = false;
}

uint32_t Trng::next_word() {
  if (zero_at_.count(log_.size())) return 0;
  if (zero_words_ > 0) {
    zero_words_--;
    return 0;
  }
  return uint32_t(gen_());
}

void Trng::reset() {
  valid_ = false;
  log_.clear();
}

void Trng::post_edge(bool taken) {
  if (taken) {
    log_.push_back(word_);
    all_log_.push_back(word_);
    for (auto* o : h_.observers_) o->on_trng(word_);
    valid_ = false;
  }
}

void Trng::drive() {
  if (!valid_ && h_.urand() < valid_prob) {
    valid_ = true;
    word_ = next_word();
  }
  h_.top_->i_trng_valid = valid_;
  h_.top_->i_trng_data = word_;
}

// backdoor

Backdoor::Backdoor(Harness& h) : h_(h) {}

std::string RowLayout::describe() const {
  static const char* tag_names[6] = {"tag,epoch,owner", "tag,owner,epoch", "epoch,tag,owner",
                                     "epoch,owner,tag", "owner,tag,epoch", "owner,epoch,tag"};
  static const char* state_names[6] = {"valid,dirty,plru", "valid,plru,dirty", "dirty,valid,plru",
                                       "dirty,plru,valid", "plru,valid,dirty", "plru,dirty,valid"};
  return std::string("tag_entry_t {") + tag_names[tag_order] + "} state_row_t {" + state_names[state_order] + "}";
}

bool Backdoor::find() {
  searched_ = true;
  tag_.assign(size_t(h_.cfg.r), Array());
  state_.assign(size_t(h_.cfg.r), Array());
  const VerilatedScopeNameMap* scopes = h_.ctx_->scopeNameMap();
  if (!scopes) return false;
  int n = 0;
  for (auto& kv : *scopes) {
    std::string name = kv.first;
    if (name.size() >= 16 && name.compare(name.size() - 16, 16, ".u_dp.u_data_ram") == 0) {
      VerilatedVar* v = kv.second->varFind("mem");
      if (v && v->udims() >= 1) {
        data_.data = v->datap();
        data_.bits = int(v->entBits());
        data_.elem_bytes = int(v->entSize());
        data_.rows = v->unpackedRanges()[0].elements();
        data_.lo = v->unpackedRanges()[0].low();
      }
      continue;
    }
    // scope names look like TOP.cht_llc.u_tag.g_bank__BRA__2__KET__.u_tag_ram
    size_t g = name.find("g_bank");
    if (g == std::string::npos || name.find("u_tag.") == std::string::npos) continue;
    bool is_tag = name.size() >= 10 && name.compare(name.size() - 10, 10, ".u_tag_ram") == 0;
    bool is_state = name.size() >= 12 && name.compare(name.size() - 12, 12, ".u_state_ram") == 0;
    if (!is_tag && !is_state) continue;
    size_t d = name.find_first_of("0123456789", g);
    if (d == std::string::npos) continue;
    int bank = std::atoi(name.c_str() + d);
    if (bank < 0 || bank >= h_.cfg.r) continue;
    VerilatedVar* v = kv.second->varFind("mem");
    if (!v) continue;
    Array a;
    a.data = v->datap();
    a.bits = int(v->entBits());
    a.elem_bytes = int(v->entSize());
    if (v->udims() < 1) continue;
    a.rows = v->unpackedRanges()[0].elements();
    a.lo = v->unpackedRanges()[0].low();
    (is_tag ? tag_ : state_)[size_t(bank)] = a;
    n++;
  }
  found_ = n == 2 * h_.cfg.r;
  if (found_) {
    tag_bits_ = tag_[0].bits;
    state_bits_ = state_[0].bits;
    for (int i = 0; i < h_.cfg.r; i++)
      if (tag_[size_t(i)].rows != h_.cfg.sets || state_[size_t(i)].rows != h_.cfg.sets) found_ = false;
  }
  return found_;
}

bool Backdoor::available() {
  if (!searched_ && !find()) h_.fail("backdoor: tag and state RAM arrays (mem) not found or wrong size");
  return found_;
}

std::vector<uint32_t> Backdoor::read_row(const Array& a, int row) const {
  std::vector<uint32_t> out(size_t((a.bits + 31) / 32), 0);
  const uint8_t* p = static_cast<const uint8_t*>(a.data) + size_t(row - a.lo) * size_t(a.elem_bytes);
  if (a.bits <= 8) {
    out[0] = *p;
  } else if (a.bits <= 16) {
    uint16_t v;
    std::memcpy(&v, p, 2);
    out[0] = v;
  } else if (a.bits <= 32) {
    std::memcpy(&out[0], p, 4);
  } else if (a.bits <= 64) {
    uint64_t v;
    std::memcpy(&v, p, 8);
    out[0] = uint32_t(v);
    out[1] = uint32_t(v >> 32);
  } else {
    std::memcpy(out.data(), p, out.size() * 4);
  }
  if (a.bits % 32) out.back() &= (1u << (a.bits % 32)) - 1;
  return out;
}

int Backdoor::data_rows() {
  if (!searched_) find();
  return data_.data && data_.bits == 512 ? data_.rows : 0;
}

bool Backdoor::data_row(int row, Line& out) {
  if (data_rows() == 0 || row < 0 || row >= data_.rows) return false;
  auto words = read_row(data_, row + data_.lo);
  std::memcpy(out.data(), words.data(), 64);
  return true;
}

std::vector<uint32_t> Backdoor::tag_row(int bank, int set) {
  if (!available()) return {};
  return read_row(tag_[size_t(bank)], set);
}

std::vector<uint32_t> Backdoor::state_row(int bank, int set) {
  if (!available()) return {};
  return read_row(state_[size_t(bank)], set);
}

namespace {
uint64_t bits_at(const std::vector<uint32_t>& row, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((row[size_t(b / 32)] >> (b % 32)) & 1) v |= uint64_t(1) << i;
  }
  return v;
}
// field widths in most-significant-first order for each permutation
const int kPerm[6][3] = {{0, 1, 2}, {0, 2, 1}, {1, 0, 2}, {1, 2, 0}, {2, 0, 1}, {2, 1, 0}};
}  // namespace

std::vector<WayInfo> Backdoor::ways(int bank, int set) {
  std::vector<WayInfo> out(size_t(h_.cfg.ways));
  if (!available()) return out;
  auto trow = tag_row(bank, set);
  auto srow = state_row(bank, set);
  int ways = h_.cfg.ways;
  int entry = tag_bits_ / ways;
  int owner_bits = entry - h_.cfg.tag_bits - 1;
  // tag_entry_t fields {tag, epoch, owner}; lsb offsets from the order
  int tw[3] = {h_.cfg.tag_bits, 1, owner_bits};
  int tlsb[3];
  {
    int pos = entry;
    for (int k = 0; k < 3; k++) {
      int f = kPerm[layout.tag_order][k];
      pos -= tw[f];
      tlsb[f] = pos;
    }
  }
  int sw[3] = {ways, ways, ways - 1};
  int slsb[3];
  {
    int pos = state_bits_;
    for (int k = 0; k < 3; k++) {
      int f = kPerm[layout.state_order][k];
      pos -= sw[f];
      slsb[f] = pos;
    }
  }
  for (int w = 0; w < ways; w++) {
    WayInfo& wi = out[size_t(w)];
    int base = w * entry;
    wi.tag = bits_at(trow, base + tlsb[0], tw[0]);
    wi.epoch = int(bits_at(trow, base + tlsb[1], 1));
    wi.owner = owner_bits > 0 ? int(bits_at(trow, base + tlsb[2], owner_bits)) : 0;
    wi.valid = bits_at(srow, slsb[0] + w, 1) != 0;
    wi.dirty = bits_at(srow, slsb[1] + w, 1) != 0;
  }
  return out;
}

// harness

Harness::Harness(const HarnessOptions& o)
    : cfg(Config::from_build()),
      opt(o),
      rng(o.seed),
      dram(*this),
      trng(*this),
      backdoor(*this),
      protocol(cfg.mshrs, [this](const std::string& msg) { fail(msg); }) {
  ctx_ = new VerilatedContext;
  ctx_->fatalOnError(false);
  // state that reset does not clear starts random
  ctx_->randReset(2);
  ctx_->randSeed(int(o.seed & 0x7FFFFFFF));
  ctx_->assertOn(o.assertions);
  top_ = new Vcht_llc(ctx_);
  dram.seed_ = o.seed * 7 + 3;
  trng.set_seed(o.seed * 131 + 17);
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->eval();
  ready_ = std::make_unique<ReadyModel>(*this);
}

Harness::~Harness() {
  fprintf(stderr, "ready model: %llu AR, %llu AW (%llu left to the data slots) and %llu W cycles checked\n",
          (unsigned long long)ready_->ar_checked(), (unsigned long long)ready_->aw_checked(),
          (unsigned long long)ready_->aw_unknown(), (unsigned long long)ready_->w_checked());
  top_->final();
#if VM_COVERAGE
  // one file per harness in the folder that make test names, merged by make coverage
  static int harness_count = 0;
  if (const char* dir = std::getenv("CHT_COVERAGE_DIR")) {
    ctx_->coveragep()->write(std::string(dir) + "/harness_" + std::to_string(harness_count++) + ".dat");
  }
#endif
  delete top_;
  delete ctx_;
}

Requester& Harness::add_requester(uint8_t id_lo, uint8_t id_hi, uint8_t domain, int max_outstanding) {
  requesters_.emplace_back(new Requester(*this, int(requesters_.size()), id_lo, id_hi, domain, max_outstanding));
  return *requesters_.back();
}

void Harness::fail(const std::string& msg) {
  if (errors_ == 0) first_error_ = msg;
  errors_++;
  if (errors_ <= 30) fprintf(stderr, "[%llu] ERROR: %s\n", (unsigned long long)cycle_, msg.c_str());
  if (errors_ == 30) fprintf(stderr, "further errors suppressed\n");
}

void Harness::note(const std::string& msg) {
  if (opt.verbose) fprintf(stderr, "[%llu] %s\n", (unsigned long long)cycle_, msg.c_str());
}

bool Harness::irq() const { return top_->o_irq; }
bool Harness::s_arready() const { return top_->o_s_arready; }
bool Harness::s_awready() const { return top_->o_s_awready; }
bool Harness::s_wready() const { return top_->o_s_wready; }

void Harness::drop_all() {
  for (auto& r : requesters_) {
    r->pending_.clear();
    r->in_flight_ = 0;
    r->callbacks_.clear();
  }
  ar_q_.clear();
  aw_q_.clear();
  w_q_.clear();
  rd_by_id_.clear();
  wr_by_id_.clear();
  unissued_rd_.clear();
  unissued_wr_.clear();
  unadmitted_rd_.clear();
  unadmitted_wr_.clear();
  offer_known_ = false;
  ar_v_ = aw_v_ = w_v_ = false;
}

void Harness::reset(int cycles) {
  in_reset_ = true;
  drop_all();
  dram.reset();
  trng.reset();
  apb_busy_ = false;
  protocol.reset();
  for (auto* o : observers_) o->on_reset();
  Vcht_llc* t = top_;
  for (int i = 0; i < cycles; i++) {
    t->i_rst_n = 0;
    t->i_s_arvalid = 0;
    t->i_s_awvalid = 0;
    t->i_s_wvalid = 0;
    t->i_s_rready = 0;
    t->i_s_bready = 0;
    t->i_m_arready = 0;
    t->i_m_awready = 0;
    t->i_m_wready = 0;
    t->i_m_rvalid = 0;
    t->i_m_bvalid = 0;
    t->i_trng_valid = 0;
    t->i_apb_psel = 0;
    t->i_apb_penable = 0;
    t->i_clk = 0;
    t->eval();
    sample_ports(false);
    protocol.sample(cycle_, port_sample_);
    if (i > 0) {
      // one edge in reset has passed: every ready and valid output is low
      bool any = t->o_s_awready || t->o_s_wready || t->o_s_arready || t->o_s_bvalid || t->o_s_rvalid ||
                 t->o_m_awvalid || t->o_m_wvalid || t->o_m_arvalid || t->o_m_bready || t->o_m_rready ||
                 t->o_trng_ready;
      if (any) fail("a ready or valid output is high during reset");
    }
    t->i_clk = 1;
    ctx_->time(cycle_);
    t->eval();
    cycle_++;
    t->i_clk = 0;
    t->eval();
    if (ctx_->gotError()) {
      ctx_->gotError(false);
      fail("RTL assertion failed during reset (message above)");
    }
  }
  t->i_rst_n = 1;
  in_reset_ = false;
  last_progress_ = cycle_;
  // first cycle after reset: drive whatever the components want
  dram.drive();
  trng.drive();
  drive_upstream();
  t->i_clk = 0;
  t->eval();
}

void Harness::enqueue(Requester& r, std::shared_ptr<Txn> t) {
  if (t->write) {
    aw_q_.push_back(t);
    for (int b = 0; b <= t->len; b++) w_q_.push_back({t, b});
  } else {
    ar_q_.push_back(t);
  }
  r.in_flight_++;
}

void Harness::drive_upstream() {
  Vcht_llc* t = top_;

  // move eligible requests onto the channels, round robin over requesters
  int n = int(requesters_.size());
  for (int k = 0; k < n; k++) {
    Requester& r = *requesters_[size_t((rr_ar_ + k) % n)];
    while (!r.pending_.empty() && r.in_flight_ < r.max_outstanding_) {
      enqueue(r, r.pending_.front());
      r.pending_.pop_front();
    }
  }
  if (n) rr_ar_ = (rr_ar_ + 1) % n;

  // AR
  if (!ar_v_ && !ar_q_.empty() && urand() < opt.ar_valid) {
    ar_v_ = true;
    ar_q_.front()->valid_cycle = cycle_;
  }
  if (ar_v_) {
    const Txn& x = *ar_q_.front();
    t->i_s_arvalid = 1;
    t->i_s_arid = x.id;
    t->i_s_araddr = x.addr;
    t->i_s_arlen = x.len;
    t->i_s_arsize = x.size;
    t->i_s_arburst = x.burst;
    t->i_s_arlock = x.lock;
    t->i_s_aruser = x.domain;
    t->i_s_arcache = 0xF;
    t->i_s_arprot = 0x2;
    t->i_s_arqos = x.id & 0xF;
  } else {
    t->i_s_arvalid = 0;
    t->i_s_araddr = 0xDEADBEEFC0ull;
  }

  // AW
  if (!aw_v_ && !aw_q_.empty() && urand() < opt.aw_valid) {
    aw_v_ = true;
    aw_q_.front()->valid_cycle = cycle_;
  }
  if (aw_v_) {
    const Txn& x = *aw_q_.front();
    t->i_s_awvalid = 1;
    t->i_s_awid = x.id;
    t->i_s_awaddr = x.addr;
    t->i_s_awlen = x.len;
    t->i_s_awsize = x.size;
    t->i_s_awburst = x.burst;
    t->i_s_awlock = x.lock;
    t->i_s_awuser = x.domain;
    t->i_s_awcache = 0xF;
    t->i_s_awprot = 0x2;
    t->i_s_awqos = x.id & 0xF;
  } else {
    t->i_s_awvalid = 0;
  }

  // W
  if (!w_v_ && !w_q_.empty() && urand() < opt.w_valid) w_v_ = true;
  if (w_v_) {
    const auto& wb = w_q_.front();
    t->i_s_wvalid = 1;
    put_beat(t->i_s_wdata, wb.first->wdata[size_t(wb.second)]);
    t->i_s_wstrb = wb.first->wstrb[size_t(wb.second)];
    t->i_s_wlast = wb.second == wb.first->len;
  } else {
    t->i_s_wvalid = 0;
  }

}

void Harness::complete(std::shared_ptr<Txn> x) {
  up_done_++;
  if (issue_sampled_ && !x->tag_issued) {
    auto& q = (x->write ? unissued_wr_ : unissued_rd_)[x->id];
    for (auto it = q.begin(); it != q.end(); ++it)
      if (*it == x) {
        q.erase(it);
        break;
      }
    done_without_issue_++;
  }
  if (admission_sampled_ && !x->admission_seen) {
    auto& q = (x->write ? unadmitted_wr_ : unadmitted_rd_)[x->id];
    for (auto it = q.begin(); it != q.end(); ++it)
      if (*it == x) {
        q.erase(it);
        break;
      }
    done_without_admission_++;
  }
  last_progress_ = cycle_;
  for (auto* o : observers_) o->on_up_done(*x);
  Requester& r = *requesters_[size_t(x->requester)];
  r.in_flight_--;
  r.completed_++;
  auto it = r.callbacks_.find(x->serial);
  if (it != r.callbacks_.end()) {
    auto cb = std::move(it->second);
    r.callbacks_.erase(it);
    cb(*x);
  }
  if (r.default_cb_) r.default_cb_(*x);
}

void Harness::sample_and_edge() {
  Vcht_llc* t = top_;
  char buf[256];
  uint64_t now = cycle_;

  // response readiness of the requester that owns the presented ID
  {
    double rp = 1.0, bp = 1.0;
    auto ri = rd_by_id_.find(uint8_t(t->o_s_rid));
    if (ri != rd_by_id_.end() && !ri->second.empty())
      rp = requesters_[size_t(ri->second.front().txn->requester)]->r_ready_prob_;
    auto bi = wr_by_id_.find(uint8_t(t->o_s_bid));
    if (bi != wr_by_id_.end() && !bi->second.empty())
      bp = requesters_[size_t(bi->second.front().txn->requester)]->b_ready_prob_;
    t->i_s_rready = urand() < rp;
    t->i_s_bready = urand() < bp;
    t->eval();
  }

  // sample handshakes before the edge
  bool ar_hs = ar_v_ && t->o_s_arready;
  bool aw_hs = aw_v_ && t->o_s_awready;
  bool w_hs = w_v_ && t->o_s_wready;
  bool r_hs = t->o_s_rvalid && t->i_s_rready;
  bool b_hs = t->o_s_bvalid && t->i_s_bready;
  uint8_t rid = t->o_s_rid, rresp = t->o_s_rresp, bid = t->o_s_bid, bresp = t->o_s_bresp;
  bool rlast = t->o_s_rlast;
  Beat rdata = get_beat(t->o_s_rdata);
  bool trng_taken = t->i_trng_valid && t->o_trng_ready;
  bool apb_done = apb_busy_ && t->i_apb_psel && t->i_apb_penable && t->o_apb_pready;
  uint32_t prdata = t->o_apb_prdata;
  bool pslverr = t->o_apb_pslverr;
  bool issued = false, admitted = false;
  IssueEvent offer;
  if (issue_sampled_ || admission_sampled_) {
    bool offer_valid = *static_cast<const uint8_t*>(issue_tap_.valid) & 1;
    bool offer_issue = offer_valid && (*static_cast<const uint8_t*>(issue_tap_.issue) & 1);
    if (offer_valid) read_request(offer);
    issued = issue_sampled_ && offer_issue;
    admitted = admission_sampled_ && offer_valid && offer_known_ && offer_free_;
    offer_known_ = true;
    offer_free_ = !offer_valid || offer_issue;
  }
  sample_ports(true);
  protocol.sample(now, port_sample_);
  dram.pre_edge();

  // edge
  t->i_clk = 1;
  ctx_->time(cycle_);
  t->eval();
  cycle_++;
  if (ctx_->gotError()) {
    ctx_->gotError(false);
    fail("RTL assertion failed (message above)");
    throw std::runtime_error("RTL assertion");
  }

  // the admission is of the previous cycle, so it cannot be of a request accepted in this one
  if (admitted) {
    AdmissionEvent admission = offer;
    admission.cycle = now - 1;
    match_admission(admission);
  }

  // upstream requests
  if (ar_hs) {
    auto x = ar_q_.front();
    ar_q_.pop_front();
    ar_v_ = false;
    x->accept_cycle = now;
    rd_by_id_[x->id].push_back({x, 0});
    if (issue_sampled_) unissued_rd_[x->id].push_back(x);
    if (admission_sampled_) unadmitted_rd_[x->id].push_back(x);
    for (auto* o : observers_) o->on_up_accept(*x);
  }
  if (aw_hs) {
    auto x = aw_q_.front();
    aw_q_.pop_front();
    aw_v_ = false;
    x->accept_cycle = now;
    wr_by_id_[x->id].push_back({x, 0});
    if (issue_sampled_) unissued_wr_[x->id].push_back(x);
    if (admission_sampled_) unadmitted_wr_[x->id].push_back(x);
    for (auto* o : observers_) o->on_up_accept(*x);
  }
  // a request may issue in the cycle of its own handshake, so handshakes are taken first
  if (issued) {
    offer.cycle = now;
    match_issue(offer);
  }

  if (w_hs) {
    // WREADY stays low until the AW of the beat's write has been accepted
    auto x = w_q_.front().first;
    if (x->accept_cycle == 0 || x->accept_cycle >= now) {
      snprintf(buf, sizeof buf, "W beat of serial %llu taken before its AW was accepted", (unsigned long long)x->serial);
      fail(buf);
    }
    w_q_.pop_front();
    w_v_ = false;
  }

  // read data
  if (r_hs) {
    r_beats_++;
    // a beat on an ID with nothing outstanding is reported by the protocol monitor
    auto& q = rd_by_id_[rid];
    if (!q.empty()) {
      Inflight& f = q.front();
      auto x = f.txn;
      if (f.beats_seen == 0) x->first_cycle = now;
      x->rdata.push_back(rdata);
      x->resp.push_back(rresp);
      x->rlast.push_back(rlast);
      f.beats_seen++;
      for (auto* o : observers_) o->on_up_rbeat(*x, f.beats_seen - 1);
      bool expect_last = f.beats_seen == x->len + 1;
      if (rlast != expect_last) {
        snprintf(buf, sizeof buf, "RID %02x serial %llu: RLAST %d on beat %d of %d", rid,
                 (unsigned long long)x->serial, int(rlast), f.beats_seen - 1, x->len + 1);
        fail(buf);
      }
      if (rlast || expect_last) {
        x->done_cycle = now;
        q.pop_front();
        complete(x);
      }
    }
  }

  // write responses
  if (b_hs) {
    auto& q = wr_by_id_[bid];
    if (!q.empty()) {
      auto x = q.front().txn;
      x->first_cycle = x->done_cycle = now;
      x->resp.push_back(bresp);
      q.pop_front();
      complete(x);
    }
  }

  dram.post_edge();
  trng.post_edge(trng_taken);

  // apb
  if (apb_done) {
    apb_busy_ = false;
    apb_rdata_ = prdata;
    apb_err_ = pslverr;
    apb_complete_ = true;
    for (auto* o : observers_) o->on_apb(apb_addr_, apb_write_, apb_wdata_, prdata, pslverr);
  }
  if (apb_busy_ && t->i_apb_psel && !t->i_apb_penable) apb_phase_access_ = true;

  for (auto* o : observers_) o->on_cycle();
  for (auto& f : hooks_) f();

  // watchdog
  bool busy = false;
  for (auto& r : requesters_)
    if (r->in_flight_ > 0) busy = true;
  if (!busy) last_progress_ = cycle_;
  if (cycle_ - last_progress_ > opt.stall_limit) {
    snprintf(buf, sizeof buf, "watchdog: no upstream response for %llu cycles with transactions outstanding",
             (unsigned long long)opt.stall_limit);
    fail(buf);
    throw std::runtime_error("watchdog");
  }
  if (cycle_ > opt.max_cycles) {
    fail("watchdog: cycle limit reached");
    throw std::runtime_error("watchdog");
  }
}

void Harness::sample_ports(bool rst_n) {
  Vcht_llc* t = top_;
  PortSample& p = port_sample_;
  p.rst_n = rst_n;
  p.s_arvalid = t->i_s_arvalid;
  p.s_arready = t->o_s_arready;
  p.s_arid = t->i_s_arid;
  p.s_arlen = t->i_s_arlen;
  p.s_aruser = t->i_s_aruser;
  p.s_awvalid = t->i_s_awvalid;
  p.s_awready = t->o_s_awready;
  p.s_awid = t->i_s_awid;
  p.s_awlen = t->i_s_awlen;
  p.s_awuser = t->i_s_awuser;
  p.s_wvalid = t->i_s_wvalid;
  p.s_wready = t->o_s_wready;
  p.s_rvalid = t->o_s_rvalid;
  p.s_rready = t->i_s_rready;
  p.s_rid = t->o_s_rid;
  p.s_rresp = t->o_s_rresp;
  p.s_rlast = t->o_s_rlast;
  p.s_rdata = get_beat(t->o_s_rdata);
  p.s_bvalid = t->o_s_bvalid;
  p.s_bready = t->i_s_bready;
  p.s_bid = t->o_s_bid;
  p.s_bresp = t->o_s_bresp;
  p.m_arvalid = t->o_m_arvalid;
  p.m_arready = t->i_m_arready;
  p.m_arid = t->o_m_arid;
  p.m_araddr = t->o_m_araddr;
  p.m_arlen = t->o_m_arlen;
  p.m_arsize = t->o_m_arsize;
  p.m_arburst = t->o_m_arburst;
  p.m_awvalid = t->o_m_awvalid;
  p.m_awready = t->i_m_awready;
  p.m_awid = t->o_m_awid;
  p.m_awaddr = t->o_m_awaddr;
  p.m_awlen = t->o_m_awlen;
  p.m_awsize = t->o_m_awsize;
  p.m_awburst = t->o_m_awburst;
  p.m_wvalid = t->o_m_wvalid;
  p.m_wready = t->i_m_wready;
  p.m_wdata = get_beat(t->o_m_wdata);
  p.m_wstrb = t->o_m_wstrb;
  p.m_wlast = t->o_m_wlast;
  p.m_rvalid = t->i_m_rvalid;
  p.m_rready = t->o_m_rready;
  p.m_rid = t->i_m_rid;
  p.m_rlast = t->i_m_rlast;
  p.m_bvalid = t->i_m_bvalid;
  p.m_bready = t->o_m_bready;
  p.m_bid = t->i_m_bid;
  p.psel = t->i_apb_psel;
  p.penable = t->i_apb_penable;
  p.pready = t->o_apb_pready;
  p.pslverr = t->o_apb_pslverr;
  p.prdata = t->o_apb_prdata;
}

void Harness::tick(int n) {
  for (int i = 0; i < n; i++) {
    sample_and_edge();
    // next cycle's inputs
    dram.drive();
    trng.drive();
    drive_upstream();
    drive_apb();
    top_->i_clk = 0;
    top_->eval();
  }
}

bool Harness::run_until(const std::function<bool()>& pred, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (pred()) return true;
    tick();
  }
  return pred();
}

bool Harness::quiet() const {
  for (auto& r : requesters_)
    if (!r->idle()) return false;
  if (!dram.idle()) return false;
  return !top_->o_m_arvalid && !top_->o_m_awvalid && !top_->o_m_wvalid;
}

bool Harness::drain(uint64_t limit, int extra) {
  uint64_t start = cycle_;
  int quiet_cycles = 0;
  while (quiet_cycles < extra) {
    if (cycle_ - start >= limit) {
      fail("drain: traffic did not finish");
      return false;
    }
    quiet_cycles = quiet() ? quiet_cycles + 1 : 0;
    tick();
  }
  return true;
}

void Harness::drive_apb() {
  top_->i_apb_psel = apb_busy_;
  top_->i_apb_penable = apb_busy_ && apb_phase_access_;
  top_->i_apb_pwrite = apb_write_;
  top_->i_apb_paddr = apb_addr_;
  top_->i_apb_pwdata = apb_wdata_;
}

bool Harness::apb_wait() {
  for (int guard = 0; !apb_complete_; guard++) {
    if (guard > 16) return false;
    tick();
  }
  return true;
}

bool Harness::apb_read(uint32_t addr, uint32_t& data) {
  if (in_reset_) fail("APB access during reset");
  apb_busy_ = true;
  apb_phase_access_ = false;
  apb_complete_ = false;
  apb_write_ = false;
  apb_addr_ = addr;
  apb_wdata_ = 0;
  drive_apb();
  top_->eval();
  if (!apb_wait()) {
    fail("APB read: PREADY never high");
    apb_busy_ = false;
    drive_apb();
    data = 0;
    return true;
  }
  data = apb_rdata_;
  return apb_err_;
}

bool Harness::apb_write(uint32_t addr, uint32_t data) {
  if (in_reset_) fail("APB access during reset");
  apb_busy_ = true;
  apb_phase_access_ = false;
  apb_complete_ = false;
  apb_write_ = true;
  apb_addr_ = addr;
  apb_wdata_ = data;
  drive_apb();
  top_->eval();
  if (!apb_wait()) {
    fail("APB write: PREADY never high");
    apb_busy_ = false;
    drive_apb();
    return true;
  }
  return apb_err_;
}

uint32_t Harness::apb_rd(uint32_t addr) {
  uint32_t v = 0;
  if (apb_read(addr, v)) {
    char buf[96];
    snprintf(buf, sizeof buf, "APB read of 0x%03x answered PSLVERR", addr);
    fail(buf);
  }
  return v;
}

// issue probe

namespace {
std::vector<uint32_t> read_signal(const void* data, int bits) {
  std::vector<uint32_t> out(size_t((bits + 31) / 32), 0);
  if (bits <= 8) {
    out[0] = *static_cast<const uint8_t*>(data);
  } else if (bits <= 16) {
    out[0] = *static_cast<const uint16_t*>(data);
  } else if (bits <= 32) {
    out[0] = *static_cast<const uint32_t*>(data);
  } else if (bits <= 64) {
    uint64_t v = *static_cast<const uint64_t*>(data);
    out[0] = uint32_t(v);
    out[1] = uint32_t(v >> 32);
  } else {
    std::memcpy(out.data(), data, out.size() * 4);
  }
  if (bits % 32) out.back() &= (1u << (bits % 32)) - 1;
  return out;
}
}  // namespace

bool Harness::find_issue_tap() {
  const VerilatedScopeNameMap* scopes = ctx_->scopeNameMap();
  if (!scopes) return false;
  const VerilatedScope* top = nullptr;
  for (auto& kv : *scopes)
    if (std::strcmp(kv.first, "TOP.cht_llc") == 0) top = kv.second;
  if (!top) return false;
  VerilatedVar* valid = top->varFind("new_valid");
  VerilatedVar* req = top->varFind("new_req");
  VerilatedVar* issue = top->varFind("new_issue");
  if (!valid || !req || !issue) return false;
  if (valid->entBits() != 1 || issue->entBits() != 1) return false;

  // req_t is {is_write, is_error, line[42], first_half, len[8], full_line, id[8], domain[3],
  // wdb_slot, order_slot}; the widths of the two slots depend on the build. The order table
  // has four IDs per domain and two for erroneous requests.
  int order_bits = log2i(uint64_t(cfg.domains) * 4 + 2);
  int slot_bits = int(req->entBits()) - 65 - order_bits;
  if (slot_bits != log2i(uint64_t(cfg.mshrs))) return false;
  issue_tap_.valid = valid->datap();
  issue_tap_.req = req->datap();
  issue_tap_.issue = issue->datap();
  issue_tap_.req_bits = int(req->entBits());
  issue_tap_.slot_bits = slot_bits;
  issue_tap_.order_bits = order_bits;
  return true;
}

void Harness::on_issue(IssueCallback f) {
  if (!issue_sampled_) {
    if (!tap_found_ && !(tap_found_ = find_issue_tap())) {
      fail("issue probe: new_valid, new_req or new_issue of TOP.cht_llc not public or not of the expected width");
      return;
    }
    issue_sampled_ = true;
  }
  issue_callbacks_.push_back(std::move(f));
}

void Harness::on_admission(AdmissionCallback f) {
  if (!admission_sampled_) {
    if (!tap_found_ && !(tap_found_ = find_issue_tap())) {
      fail("admission probe: new_valid, new_req or new_issue of TOP.cht_llc not public or not of the expected width");
      return;
    }
    admission_sampled_ = true;
    offer_known_ = false;
  }
  admission_callbacks_.push_back(std::move(f));
}

void Harness::read_request(IssueEvent& e) {
  auto row = read_signal(issue_tap_.req, issue_tap_.req_bits);
  int pos = 0;
  auto field = [&](int width) {
    uint64_t v = 0;
    for (int i = 0; i < width; i++, pos++)
      if ((row[size_t(pos / 32)] >> (pos % 32)) & 1) v |= uint64_t(1) << i;
    return v;
  };
  field(issue_tap_.order_bits);
  e.wdb_slot = int(field(issue_tap_.slot_bits));
  e.domain = uint8_t(field(3));
  e.id = uint8_t(field(8));
  e.full_line = field(1) != 0;
  e.len = uint8_t(field(8));
  e.first_half = field(1) != 0;
  e.line = field(42);
  e.is_error = field(1) != 0;
  e.is_write = field(1) != 0;
}

void Harness::match_issue(const IssueEvent& e) {
  auto& q = (e.is_write ? unissued_wr_ : unissued_rd_)[e.id];
  const Txn* matched = nullptr;
  for (auto it = q.begin(); it != q.end(); ++it) {
    Txn& x = **it;
    if (line_of(x.addr) != e.line || (x.domain & 7) != e.domain) continue;
    x.tag_issue_cycle = e.cycle;
    x.tag_issued = true;
    matched = &x;
    q.erase(it);
    break;
  }
  if (matched)
    issues_matched_++;
  else
    issues_unmatched_++;
  for (auto& f : issue_callbacks_) f(e, matched);
}

void Harness::match_admission(const AdmissionEvent& e) {
  auto& q = (e.is_write ? unadmitted_wr_ : unadmitted_rd_)[e.id];
  const Txn* matched = nullptr;
  for (auto it = q.begin(); it != q.end(); ++it) {
    Txn& x = **it;
    if (line_of(x.addr) != e.line || (x.domain & 7) != e.domain) continue;
    x.admission_cycle = e.cycle;
    x.admission_seen = true;
    matched = &x;
    q.erase(it);
    break;
  }
  if (matched)
    admissions_matched_++;
  else
    admissions_unmatched_++;
  for (auto& f : admission_callbacks_) f(e, matched);
}

uint64_t Harness::wait_init(uint64_t limit) {
  uint64_t start = cycle_;
  while (cycle_ - start < limit) {
    uint32_t s = apb_rd(reg::STATUS);
    if (s & 1) return cycle_ - start;
  }
  fail("STATUS.INIT_DONE not set in time");
  return cycle_ - start;
}

}  // namespace cht
