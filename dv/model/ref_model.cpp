#include "ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace cht {

std::vector<int> beat_halves(const Txn& t) {
  int h0 = int((t.addr >> 5) & 1);
  if (t.len == 0) return {h0};
  if (t.burst == BURST_INCR) return {0, 1};
  return {h0, 1 - h0};
}

LineWrite write_bytes(const Txn& t) {
  LineWrite w;
  auto halves = beat_halves(t);
  for (size_t k = 0; k < halves.size() && k < t.wdata.size(); k++) {
    for (int i = 0; i < 32; i++)
      if ((t.wstrb[k] >> i) & 1) {
        int byte = halves[k] * 32 + i;
        w.data[size_t(byte)] = t.wdata[k][size_t(i)];
        w.mask |= uint64_t(1) << byte;
      }
  }
  return w;
}

Line apply_write(const Line& base, const LineWrite& w) {
  Line out = base;
  for (int i = 0; i < 64; i++)
    if ((w.mask >> i) & 1) out[size_t(i)] = w.data[size_t(i)];
  return out;
}

namespace {
std::string hex_half(const Line& l, int half) {
  std::string s;
  char b[4];
  for (int i = 31; i >= 0; i--) {
    snprintf(b, sizeof b, "%02x", l[size_t(half * 32 + i)]);
    s += b;
  }
  return s;
}
std::string hex_beat(const Beat& l) {
  std::string s;
  char b[4];
  for (int i = 31; i >= 0; i--) {
    snprintf(b, sizeof b, "%02x", l[size_t(i)]);
    s += b;
  }
  return s;
}
constexpr uint64_t NEVER = UINT64_MAX;
// most racing writes whose values on the way are kept for writebacks
constexpr size_t MAX_ORDERED_WRITES = 10;
}  // namespace

RefModel::RefModel(Harness& h)
    : h_(h),
      geo_(Geometry::from_build(unsigned(h.cfg.capacity_kib), unsigned(h.cfg.r), unsigned(h.cfg.ways))),
      salts_(geo_) {
  h.add_observer(this);
  occ_.assign(size_t(h.cfg.domains), 0);
  legal_by_domain_.assign(size_t(h.cfg.domains), 0);
  erroneous_by_domain_.assign(size_t(h.cfg.domains), 0);
  reset_domains();
}

void RefModel::reset_domains() {
  size_t n = size_t(h_.cfg.domains);
  mask_.assign(n, h_.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h_.cfg.ways) - 1);
  cap_.assign(n, uint32_t(h_.cfg.r * h_.cfg.sets * h_.cfg.ways));
  mask_union_.assign(n, 0);
  mask_any_.assign(n, 0);
  cap_bound_.assign(n, 0);
  out_by_domain_.assign(n, 0);
}

std::string RefModel::where(const Txn& t) const {
  char buf[200];
  snprintf(buf, sizeof buf, "%s serial %llu id %02x dom %u addr %012llx len %u size %u burst %u (req %d, accepted @%llu)",
           t.write ? "write" : "read", (unsigned long long)t.serial, t.id, t.domain, (unsigned long long)t.addr, t.len,
           t.size, t.burst, t.requester, (unsigned long long)t.accept_cycle);
  return buf;
}

RefModel::LineState& RefModel::line_state(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineState& ls = lines_[line];
  ls.base.push_back(h_.dram.peek(line));
  return ls;
}

bool RefModel::known(uint64_t line) const {
  auto it = lines_.find(line);
  return it == lines_.end() || (!it->second.unknown && it->second.base.size() == 1 && it->second.writes.empty());
}

Line RefModel::value(uint64_t line) {
  LineState& ls = line_state(line);
  if (ls.unknown || ls.base.size() != 1 || !ls.writes.empty()) {
    char buf[120];
    snprintf(buf, sizeof buf, "model: value of line %011llx asked while ambiguous", (unsigned long long)line);
    h_.fail(buf);
  }
  return ls.base.front();
}

// Write j follows an earlier write of its own ID and every write whose B came before j was
// accepted. Writes are kept in AW order, so only earlier positions can precede.
std::vector<WriteSet> RefModel::performed_before(const std::vector<const PendingWrite*>& writes) const {
  size_t n = writes.size();
  std::vector<WriteSet> before(n, WriteSet(n));
  for (size_t j = 0; j < n; j++)
    for (size_t i = 0; i < j; i++)
      if (!before[j].has(i) && (writes[i]->id == writes[j]->id || writes[i]->b_cycle < writes[j]->accept)) {
        before[j].set(i);
        before[j].add(before[i]);
      }
  return before;
}

// Checks the seen bytes for an observer that sees every write answered before must_before and
// none accepted from exclude_from on. A byte that only one write explains pins that write in,
// after the byte's other writes, and the pass repeats until nothing changes, so a line whose
// bytes need two contradicting orders fails as well.
RefModel::Verdict RefModel::decide(const LineState& ls, const std::vector<Line>& bases, const Line& data,
                                   uint64_t seen, uint64_t must_before, uint64_t exclude_from) const {
  std::vector<const PendingWrite*> el;
  for (auto& w : ls.writes)
    if (w.accept < exclude_from) el.push_back(&w);
  size_t n = el.size();
  std::vector<WriteSet> before = performed_before(el);
  std::vector<WriteSet> sets(64, WriteSet(n));
  for (size_t i = 0; i < n; i++)
    for (int k = 0; k < 64; k++)
      if ((el[i]->w.mask >> k) & 1) sets[size_t(k)].set(i);

  // writes every such observer sees
  WriteSet in(n);
  for (size_t i = 0; i < n; i++)
    if (el[i]->b_cycle < must_before) {
      in.set(i);
      in.add(before[i]);
    }

  Verdict v;
  bool changed = true;
  while (changed && v.ok) {
    changed = false;
    for (int k = 0; k < 64 && v.ok; k++) {
      if (!((seen >> k) & 1)) continue;
      const WriteSet& setters = sets[size_t(k)];

      // included setters and the writes they follow
      std::vector<size_t> included;
      WriteSet followed(n);
      for (size_t i = 0; i < n; i++)
        if (in.has(i) && setters.has(i)) {
          included.push_back(i);
          followed.add(before[i]);
        }

      // candidates for the byte's value
      std::set<uint8_t> values;
      bool base_fits = false;
      if (included.empty())
        for (auto& b : bases) {
          values.insert(b[size_t(k)]);
          if (b[size_t(k)] == data[size_t(k)]) base_fits = true;
        }
      std::vector<size_t> last;
      for (size_t i = 0; i < n; i++) {
        if (!setters.has(i) || followed.has(i)) continue;
        values.insert(el[i]->w.data[size_t(k)]);
        if (el[i]->w.data[size_t(k)] == data[size_t(k)]) last.push_back(i);
      }
      if (values.size() > 1) v.choice = true;
      if (!base_fits && last.empty()) {
        v.ok = false;
        v.byte = k;
        v.allowed.assign(values.begin(), values.end());
        break;
      }
      if (base_fits || last.size() != 1) continue;

      // one write explains the byte
      size_t w = last.front();
      if (!in.has(w)) {
        in.set(w);
        in.add(before[w]);
        changed = true;
      }
      for (size_t x : included) {
        if (x == w || before[w].has(x)) continue;
        if (before[x].has(w)) {
          v.ok = false;
          v.byte = k;
          v.allowed.assign(values.begin(), values.end());
          break;
        }
        WriteSet ahead = before[x];
        ahead.set(x);
        for (size_t y = 0; y < n; y++)
          if (y == w || before[y].has(w)) before[y].add(ahead);
        changed = true;
      }
    }
  }
  return v;
}

std::string RefModel::describe(const Verdict& v, const Line& data) const {
  std::string s;
  char b[16];
  snprintf(b, sizeof b, "byte %d: ", v.byte);
  s += b;
  snprintf(b, sizeof b, "%02x seen, ", data[size_t(v.byte)]);
  s += b;
  s += v.allowed.empty() ? "no value allowed" : "allowed";
  for (size_t i = 0; i < v.allowed.size() && i < 8; i++) {
    snprintf(b, sizeof b, " %02x", v.allowed[i]);
    s += b;
  }
  if (v.allowed.size() > 8) s += " ...";
  return s;
}

void RefModel::try_collapse(uint64_t line, LineState& ls) {
  (void)line;
  // Fold the oldest writes into the base while their place in the line's order is certain:
  // the B came before every outstanding read was accepted, and before every later write of
  // another ID was accepted.
  uint64_t first_read = NEVER;
  for (auto& r : ls.reads) first_read = std::min(first_read, r.accept);
  size_t n = 0;
  while (n < ls.writes.size()) {
    const PendingWrite& w = ls.writes[n];
    if (w.b_cycle == NEVER || w.b_cycle >= first_read) break;
    bool certain = true;
    for (size_t j = n + 1; j < ls.writes.size(); j++)
      if (ls.writes[j].id != w.id && ls.writes[j].accept <= w.b_cycle) certain = false;
    if (!certain) break;
    n++;
  }
  if (n == 0) {
    // writes of different IDs that overlapped in time fold once all are done, when every byte
    // ends the same whichever of its last setters comes last
    bool all_done = !ls.writes.empty();
    uint64_t last_b = 0;
    for (auto& w : ls.writes) {
      if (w.b_cycle == NEVER) all_done = false;
      else last_b = std::max(last_b, w.b_cycle);
    }
    if (!all_done || first_read <= last_b) return;
    std::vector<const PendingWrite*> el;
    for (auto& w : ls.writes) el.push_back(&w);
    std::vector<WriteSet> before = performed_before(el);
    std::vector<Line> finals = ls.base;
    for (int k = 0; k < 64; k++) {
      WriteSet followed(el.size());
      for (size_t i = 0; i < el.size(); i++)
        if ((el[i]->w.mask >> k) & 1) followed.add(before[i]);
      int value = -1;
      for (size_t i = 0; i < el.size(); i++) {
        if (!((el[i]->w.mask >> k) & 1) || followed.has(i)) continue;
        int d = el[i]->w.data[size_t(k)];
        if (value >= 0 && value != d) return;
        value = d;
      }
      if (value >= 0)
        for (auto& f : finals) f[size_t(k)] = uint8_t(value);
    }

    // The line passed through the values of every order on the way, and a victim may carry any of them.
    // A set of writes is reached by adding a write whose predecessors it holds and that none of it follows.
    if (el.size() <= MAX_ORDERED_WRITES) {
      size_t n = el.size();
      std::vector<std::vector<Line>> reached(size_t(1) << n);
      reached[0] = ls.base;
      for (size_t done = 1; done + 1 < reached.size(); done++) {
        for (size_t w = 0; w < n; w++) {
          size_t rest = done & ~(size_t(1) << w);
          if (rest == done || reached[rest].empty()) continue;
          bool fits = true;
          for (size_t x = 0; x < n && fits; x++) {
            bool in_rest = (rest >> x) & 1;
            if ((before[w].has(x) && !in_rest) || (in_rest && before[x].has(w))) fits = false;
          }
          if (!fits) continue;
          for (auto& v : reached[rest]) reached[done].push_back(apply_write(v, el[w]->w));
        }
        std::sort(reached[done].begin(), reached[done].end());
        reached[done].erase(std::unique(reached[done].begin(), reached[done].end()), reached[done].end());
        ls.held.insert(ls.held.end(), reached[done].begin(), reached[done].end());
      }
    }
    ls.held.insert(ls.held.end(), ls.base.begin(), ls.base.end());
    std::sort(finals.begin(), finals.end());
    finals.erase(std::unique(finals.begin(), finals.end()), finals.end());
    ls.base = finals;
    ls.writes.clear();
    return;
  }
  // the values passed on the way stay possible for a writeback
  ls.held.insert(ls.held.end(), ls.base.begin(), ls.base.end());
  for (auto& v : ls.base)
    for (size_t k = 0; k < n; k++) {
      v = apply_write(v, ls.writes[k].w);
      if (k + 1 < n) ls.held.push_back(v);
    }
  std::sort(ls.base.begin(), ls.base.end());
  ls.base.erase(std::unique(ls.base.begin(), ls.base.end()), ls.base.end());
  ls.writes.erase(ls.writes.begin(), ls.writes.begin() + long(n));
}

// A legal request answered SLVERR belongs to the last failed fill of its line whose read had
// ended before the response, with at most four requests to one fill. Returns false when no such
// fill explains the response.
bool RefModel::fill_error_response(uint64_t line, LineState& ls, const Txn& t) {
  char buf[400];
  FailedFill* f = nullptr;
  for (auto& x : ls.fails)
    if (x.end <= t.first_cycle) f = &x;
  if (!f) {
    const char* why = ls.fails.empty() ? "no memory read of the line failed"
                                       : "the response left before the failed read's last beat";
    snprintf(buf, sizeof buf, "%s: answered SLVERR, expected OKAY (%s)", where(t).c_str(), why);
    h_.fail(buf);
    return false;
  }
  if (f->closed || f->members.size() >= 4) {
    snprintf(buf, sizeof buf, "%s: answered SLVERR as request %zu of the fill that failed at cycle %llu, at most four",
             where(t).c_str(), f->members.size() + 1, (unsigned long long)f->end);
    h_.fail(buf);
    return false;
  }
  f->members.push_back({t.serial, t.accept_cycle, t.done_cycle});
  fill_error_responses_++;
  (void)line;
  return true;
}

// One of the requests open when the failed read was sent is the one whose miss sent it, so once
// all of them have answered one must have answered SLVERR.
void RefModel::check_heads(uint64_t line, LineState& ls) {
  char buf[300];
  for (auto& f : ls.fails) {
    if (f.head_checked) continue;
    bool open = false;
    for (auto s : f.heads)
      if (ls.open.count(s)) open = true;
    if (open) continue;
    f.head_checked = true;
    bool head = false;
    for (auto& m : f.members)
      if (f.heads.count(m.serial)) head = true;
    if (!head) {
      snprintf(buf, sizeof buf,
               "line %011llx: memory read sent at cycle %llu failed, and none of the %zu requests open when it was sent "
               "answered SLVERR",
               (unsigned long long)line, (unsigned long long)f.ar, f.heads.size());
      h_.fail(buf);
    }
  }
}

// A request merges only while its fill still has a request to answer, so every request of a failed
// fill other than the one that sent the read was accepted before another one's response.
void RefModel::close_fill(uint64_t line, FailedFill& f) {
  if (f.closed) return;
  f.closed = true;
  char buf[300];
  for (auto& m : f.members) {
    if (f.heads.count(m.serial)) continue;
    bool waiting = false;
    for (auto& o : f.members)
      if (o.serial != m.serial && o.done >= m.accept) waiting = true;
    if (!waiting) {
      snprintf(buf, sizeof buf,
               "line %011llx: serial %llu, accepted at cycle %llu after the last SLVERR response of the fill that failed "
               "at cycle %llu, was answered SLVERR",
               (unsigned long long)line, (unsigned long long)m.serial, (unsigned long long)m.accept,
               (unsigned long long)f.end);
      h_.fail(buf);
    }
  }
}

void RefModel::on_reset() {
  lines_.clear();
  touched_.clear();
  order_[0].clear();
  order_[1].clear();
  dn_read_ar_.clear();
  dn_write_line_.clear();
  salts_.reset();
  rekey_pending_ = false;
  rekeyed_ = false;
  wb_error_seen_ = false;
  legal_by_domain_.assign(size_t(h_.cfg.domains), 0);
  erroneous_by_domain_.assign(size_t(h_.cfg.domains), 0);
  reset_domains();
}

void RefModel::on_up_accept(const Txn& t) {
  order_[t.write][t.id].push_back(t.serial);
  if (!t.legal(h_.cfg)) {
    if (t.domain < h_.cfg.domains) erroneous_by_domain_[t.domain]++;
    return;
  }
  legal_by_domain_[t.domain]++;
  out_by_domain_[t.domain]++;
  for (size_t d = 0; d < mask_.size(); d++) mask_any_[d] |= mask_[d];
  mask_union_[t.domain] |= mask_[t.domain];
  cap_bound_[t.domain] = std::max(cap_bound_[t.domain], cap_[t.domain]);
  uint64_t line = line_of(t.addr);
  touched_.insert(line);
  LineState& ls = line_state(line);
  ls.open[t.serial] = t.accept_cycle;
  if (t.write) {
    PendingWrite w;
    w.serial = t.serial;
    w.id = t.id;
    w.w = write_bytes(t);
    w.accept = t.accept_cycle;
    ls.writes.push_back(w);
    ls.written = true;
    ls.last_write_accept = t.accept_cycle;
  } else {
    ls.reads.push_back({t.serial, t.accept_cycle});
  }
}

void RefModel::on_up_done(const Txn& t) {
  char buf[600];

  // order within the ID
  auto& q = order_[t.write][t.id];
  if (q.empty() || q.front() != t.serial) {
    snprintf(buf, sizeof buf, "order: %s responded ahead of serial %llu of its ID %02x", where(t).c_str(),
             q.empty() ? 0ull : (unsigned long long)q.front(), unsigned(t.id));
    h_.fail(buf);
    auto it = std::find(q.begin(), q.end(), t.serial);
    if (it != q.end()) q.erase(it);
  } else {
    q.pop_front();
  }

  // illegal requests
  if (!t.legal(h_.cfg)) {
    if (t.write) {
      if (t.resp.size() != 1 || t.resp[0] != RESP_SLVERR) {
        snprintf(buf, sizeof buf, "erroneous %s: BRESP %u, expected SLVERR", where(t).c_str(), t.resp[0]);
        h_.fail(buf);
      }
      return;
    }
    if (t.rdata.size() != size_t(t.len) + 1) {
      snprintf(buf, sizeof buf, "erroneous %s: %zu beats, expected %d", where(t).c_str(), t.rdata.size(), t.len + 1);
      h_.fail(buf);
    }
    for (size_t k = 0; k < t.rdata.size(); k++) {
      bool zero = true;
      for (auto b : t.rdata[k])
        if (b) zero = false;
      if (t.resp[k] != RESP_SLVERR || !zero) {
        snprintf(buf, sizeof buf, "erroneous %s: beat %zu RRESP %u data %s, expected SLVERR and zero", where(t).c_str(),
                 k, t.resp[k], zero ? "zero" : "non-zero");
        h_.fail(buf);
      }
    }
    return;
  }

  out_by_domain_[t.domain]--;
  uint64_t line = line_of(t.addr);
  LineState& ls = line_state(line);
  ls.open.erase(t.serial);

  if (t.write) {
    auto it = std::find_if(ls.writes.begin(), ls.writes.end(), [&](const PendingWrite& w) { return w.serial == t.serial; });
    uint8_t resp = t.resp.empty() ? 0xFF : t.resp[0];
    if (resp == RESP_OKAY) {
      if (it != ls.writes.end()) it->b_cycle = t.done_cycle;
    } else {
      if (resp != RESP_SLVERR) {
        snprintf(buf, sizeof buf, "%s: BRESP %u, expected OKAY or SLVERR", where(t).c_str(), resp);
        h_.fail(buf);
      } else {
        fill_error_response(line, ls, t);
      }
      // a write of a failed fill is never performed
      if (it != ls.writes.end()) ls.writes.erase(it);
    }
    check_heads(line, ls);
    try_collapse(line, ls);
    return;
  }

  // read: beats, response codes, data
  auto rit = std::find_if(ls.reads.begin(), ls.reads.end(), [&](const OutRead& r) { return r.serial == t.serial; });
  if (rit != ls.reads.end()) ls.reads.erase(rit);
  auto halves = beat_halves(t);
  if (t.rdata.size() != halves.size()) {
    snprintf(buf, sizeof buf, "%s: %zu beats, expected %zu", where(t).c_str(), t.rdata.size(), halves.size());
    h_.fail(buf);
    try_collapse(line, ls);
    return;
  }
  // every beat carries the response of the read: OKAY, or SLVERR with zero data for a failed fill
  bool any_err = false, mixed = false;
  for (size_t k = 0; k < t.resp.size(); k++) {
    if (t.resp[k] != t.resp[0]) mixed = true;
    if (t.resp[k] == RESP_OKAY) continue;
    any_err = true;
    if (t.resp[k] != RESP_SLVERR) {
      snprintf(buf, sizeof buf, "%s: beat %zu RRESP %u, expected OKAY or SLVERR", where(t).c_str(), k, t.resp[k]);
      h_.fail(buf);
    }
  }
  if (mixed) {
    snprintf(buf, sizeof buf, "%s: RRESP differs between the beats of one read", where(t).c_str());
    h_.fail(buf);
  }
  if (any_err) {
    for (size_t k = 0; k < t.rdata.size(); k++) {
      bool zero = true;
      for (auto x : t.rdata[k])
        if (x) zero = false;
      if (!zero) {
        snprintf(buf, sizeof buf, "%s: beat %zu answered SLVERR with non-zero data", where(t).c_str(), k);
        h_.fail(buf);
      }
    }
    if (!mixed) fill_error_response(line, ls, t);
    check_heads(line, ls);
    try_collapse(line, ls);
    return;
  }
  check_heads(line, ls);
  if (ls.unknown) {
    reads_unchecked_++;
    try_collapse(line, ls);
    return;
  }
  Line seen_data{};
  uint64_t seen = 0;
  for (size_t k = 0; k < halves.size(); k++) {
    std::memcpy(&seen_data[size_t(halves[k]) * 32], t.rdata[k].data(), 32);
    seen |= uint64_t(0xFFFFFFFF) << (32 * halves[k]);
  }
  Verdict v = decide(ls, ls.base, seen_data, seen, t.accept_cycle, t.first_cycle);
  std::vector<Line> match;
  for (auto& b : ls.base) {
    bool ok = true;
    for (int k = 0; k < 64 && ok; k++)
      if (((seen >> k) & 1) && b[size_t(k)] != seen_data[size_t(k)]) ok = false;
    if (ok) match.push_back(b);
  }
  // with nothing pending the read shows one of the base values whole
  if (v.ok && ls.writes.empty() && match.empty()) {
    v.ok = false;
    for (int k = 0; k < 64 && v.byte < 0; k++)
      if ((seen >> k) & 1) v.byte = k;
    for (auto& b : ls.base) v.allowed.push_back(b[size_t(v.byte)]);
  }
  reads_checked_++;
  if (v.choice) reads_with_choice_++;
  if (!v.ok) {
    std::set<int> ids;
    for (auto& w : ls.writes) ids.insert(w.id);
    snprintf(buf, sizeof buf,
             "%s: read data differs from the model (%zu base values, %zu pending writes of %zu IDs, %zu reads)\n  %s\n  beat 0 seen %s",
             where(t).c_str(), ls.base.size(), ls.writes.size(), ids.size(), ls.reads.size(),
             describe(v, seen_data).c_str(), hex_beat(t.rdata[0]).c_str());
    h_.fail(buf);
    try_collapse(line, ls);
    return;
  }
  if (ls.writes.empty() && ls.base.size() > 1) ls.base = match;

  // A whole-line read that every write before its first beat had answered before its AR shows
  // the one value those writes left, whatever their order. The line takes that value unless an
  // older read still outstanding may see an earlier one.
  uint64_t last_b = 0;
  bool settled = seen == ~uint64_t(0);
  size_t shown = 0;
  for (auto& w : ls.writes) {
    if (w.accept >= t.first_cycle) break;
    if (w.b_cycle >= t.accept_cycle) settled = false;
    last_b = std::max(last_b, w.b_cycle);
    shown++;
  }
  for (auto& r : ls.reads)
    if (r.accept <= last_b) settled = false;
  if (settled && shown > 0) {
    ls.held.insert(ls.held.end(), ls.base.begin(), ls.base.end());
    ls.base.assign(1, seen_data);
    ls.writes.erase(ls.writes.begin(), ls.writes.begin() + long(shown));
  }
  try_collapse(line, ls);
}

void RefModel::on_dn_ar(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) {
  (void)addr;
  (void)len;
  (void)size;
  (void)burst;
  dn_read_ar_[id] = h_.cycle();
}

void RefModel::on_dn_read_done(uint8_t id, uint64_t line, const Line& data, uint8_t resp) {
  (void)data;
  if (resp == RESP_OKAY) return;
  LineState& ls = line_state(line);
  for (auto& f : ls.fails) close_fill(line, f);
  FailedFill f;
  auto it = dn_read_ar_.find(id);
  f.ar = it != dn_read_ar_.end() ? it->second : 0;
  f.end = h_.cycle();
  for (auto& o : ls.open)
    if (o.second < f.ar) f.heads.insert(o.first);
  ls.fails.push_back(f);
  failed_fills_++;
  check_heads(line, ls);
}

void RefModel::on_dn_aw(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst) {
  (void)len;
  (void)size;
  (void)burst;
  dn_write_line_[id] = line_of(addr);
}

void RefModel::on_dn_write(uint8_t id, uint64_t line, const Line& data, bool full) {
  (void)id;
  (void)full;
  char buf[600];
  if (!touched_.count(line)) {
    snprintf(buf, sizeof buf, "writeback of line %011llx that no request touched since reset", (unsigned long long)line);
    h_.fail(buf);
    return;
  }
  LineState& ls = line_state(line);
  if (!ls.written) {
    snprintf(buf, sizeof buf, "writeback of line %011llx with no write since its last writeback (clean line)",
             (unsigned long long)line);
    h_.fail(buf);
  }
  bool stale = false;
  if (ls.unknown) {
    writebacks_unchecked_++;
  } else {
    uint64_t now = h_.cycle();
    Verdict v = decide(ls, ls.base, data, ~uint64_t(0), now, now + 1);
    // A victim leaves the array at its FILL's decision. A later write to the line allocates anew
    // and can be answered before the victim reaches memory, so a writeback may hold any value the
    // line had since its previous writeback, without writes answered shortly before it.
    if (!v.ok) {
      Verdict earlier = decide(ls, ls.base, data, ~uint64_t(0), 0, now + 1);
      for (auto& h : ls.held)
        if (h == data) earlier.ok = true;
      stale = earlier.ok;
      if (stale) writebacks_earlier_++;
    }
    writebacks_checked_++;
    if (!v.ok && !stale) {
      snprintf(buf, sizeof buf,
               "writeback of line %011llx: data differs from the model (%zu base values, %zu pending writes)\n  %s\n  half 0 seen %s\n  half 1 seen %s",
               (unsigned long long)line, ls.base.size(), ls.writes.size(), describe(v, data).c_str(),
               hex_half(data, 0).c_str(), hex_half(data, 1).c_str());
      h_.fail(buf);
    }
  }
  // an older value written back leaves the newer one to a later writeback
  ls.written = !ls.writes.empty() || stale;
  ls.held.clear();
  ls.last_writeback = h_.cycle();
  ls.wb_in_flight++;
}

void RefModel::on_dn_b(uint8_t id, uint64_t line, uint8_t resp) {
  (void)id;
  LineState& ls = line_state(line);
  ls.wb_in_flight--;
  if (resp == RESP_OKAY) return;
  if (!wb_error_seen_) {
    wb_error_seen_ = true;
    wb_error_addr_ = line << 6;
  }
  // The data this writeback carried is lost and memory keeps its old value. A write accepted since
  // the writeback left, or one that the writeback did not carry, was performed after the eviction.
  // No fill can start before this B, so such a write that has already been answered covered the
  // whole line and installed it anew, and the line keeps the model's value.
  if (ls.writes.empty() && ls.reads.empty() && ls.wb_in_flight == 0) {
    if (!ls.written) {
      ls.base.assign(1, h_.dram.peek(line));
      ls.unknown = false;
    }
  } else {
    ls.unknown = true;
  }
}

void RefModel::on_trng(uint32_t word) {
  salts_.push_word(word);
  if (!salts_.loaded()) {
    salts_.load_initial();
  } else if (rekey_pending_ && salts_.load_rekey()) {
    rekey_pending_ = false;
    rekeyed_ = true;
  }
}

void RefModel::on_apb(uint32_t addr, bool write, uint32_t wdata, uint32_t rdata, bool slverr) {
  (void)rdata;
  if (write && !slverr && addr == reg::CMD && (wdata & 1)) rekey_pending_ = true;
  if (write && !slverr && addr == reg::IRQ_STATUS && (wdata & 2)) wb_error_seen_ = false;
  if (write && !slverr && addr >= 0x100 && addr < uint32_t(0x100 + 0x20 * h_.cfg.domains)) {
    size_t d = (addr - 0x100) / 0x20;
    uint32_t off = (addr - 0x100) % 0x20;
    if (off == reg::WAY_MASK) {
      mask_[d] = wdata & (h_.cfg.ways >= 32 ? 0xFFFFFFFFu : (1u << h_.cfg.ways) - 1);
      if (out_by_domain_[d] > 0) mask_union_[d] |= mask_[d];
      for (int o : out_by_domain_)
        if (o > 0) mask_any_[d] |= mask_[d];
    } else if (off == reg::OCC_CAP) {
      cap_[d] = wdata;
      if (out_by_domain_[d] > 0) cap_bound_[d] = std::max(cap_bound_[d], cap_[d]);
    }
  }
  if (!write && !slverr && addr == reg::STATUS && salts_.previous_valid() && !(rdata & 4) && !(rdata & 2))
    salts_.end_walk();
}

int RefModel::scan_arrays(bool quiet) {
  char buf[300];
  if (!h_.backdoor.available()) return 1;
  if (!salts_.loaded()) {
    h_.fail("scan: salts not drawn yet");
    return 1;
  }
  int R = h_.cfg.r, S = h_.cfg.sets;

  // row layout: the specification names the row types but not their field order, so the
  // first scan with valid lines takes the one order under which every line restores to a
  // requested line
  auto count_bad = [&](int& valid) {
    int bad = 0;
    valid = 0;
    std::unordered_set<uint64_t> seen;
    for (int b = 0; b < R; b++)
      for (int s = 0; s < S; s++) {
        auto ws = h_.backdoor.ways(b, s);
        for (auto& w : ws) {
          if (!w.valid) continue;
          valid++;
          const SaltSet& ss = salts_.salts(unsigned(w.epoch));
          if (ss.bank.empty() || w.owner >= h_.cfg.domains) {
            bad++;
            continue;
          }
          uint64_t l = restore_line(unsigned(b), uint32_t(s), w.tag, ss, geo_);
          if (!touched_.count(l) || !seen.insert(l).second) bad++;
        }
      }
    return bad;
  };
  if (!layout_fixed_) {
    int best = -1, best_valid = 0, ties = 0;
    for (int lay = 0; lay < 36; lay++) {
      h_.backdoor.layout.tag_order = lay / 6;
      h_.backdoor.layout.state_order = lay % 6;
      int valid;
      int bad = count_bad(valid);
      if (h_.opt.verbose) fprintf(stderr, "scan: layout %s: %d valid, %d inconsistent\n", h_.backdoor.layout.describe().c_str(), valid, bad);
      if (bad == 0 && valid > 0) {
        if (valid > best_valid) {
          best = lay;
          best_valid = valid;
          ties = 1;
        } else if (valid == best_valid) {
          ties++;
        }
      }
    }
    if (best >= 0) {
      h_.backdoor.layout.tag_order = best / 6;
      h_.backdoor.layout.state_order = best % 6;
      layout_fixed_ = best_valid >= 8;
      if (!quiet)
        fprintf(stderr, "scan: row layout %s (%d valid lines%s)\n", h_.backdoor.layout.describe().c_str(), best_valid,
                ties > 1 ? ", other orders fit as well" : "");
    } else {
      h_.backdoor.layout = RowLayout();
    }
  }

  int bad = 0;
  placed_.clear();
  std::unordered_map<uint64_t, std::pair<int, int>> seen;
  occ_.assign(size_t(h_.cfg.domains), 0);
  for (int b = 0; b < R; b++)
    for (int s = 0; s < S; s++) {
      auto ws = h_.backdoor.ways(b, s);
      for (int w = 0; w < int(ws.size()); w++) {
        const WayInfo& wi = ws[size_t(w)];
        if (!wi.valid) continue;
        if (wi.owner >= h_.cfg.domains) {
          snprintf(buf, sizeof buf, "scan: bank %d set %d way %d owner %d not below DOMAINS", b, s, w, wi.owner);
          h_.fail(buf);
          bad++;
          continue;
        }
        occ_[size_t(wi.owner)]++;
        // a line moved during a walk keeps its owner and is placed within the owner's mask of
        // that time, while another domain's miss was outstanding
        uint32_t allowed = mask_union_[size_t(wi.owner)];
        if (rekeyed_) allowed |= mask_any_[size_t(wi.owner)];
        if (!((allowed >> w) & 1)) {
          snprintf(buf, sizeof buf, "scan: bank %d set %d way %d owned by domain %d, outside every WAY_MASK it had (%x)", b,
                   s, w, wi.owner, mask_union_[size_t(wi.owner)]);
          h_.fail(buf);
          bad++;
        }
        const SaltSet& ss = salts_.salts(unsigned(wi.epoch));
        if (ss.bank.empty() || (wi.epoch != int(salts_.epoch()) && !salts_.previous_valid())) {
          snprintf(buf, sizeof buf, "scan: bank %d set %d way %d in epoch %d, which has no salts", b, s, w, wi.epoch);
          h_.fail(buf);
          bad++;
          continue;
        }
        uint64_t l = restore_line(unsigned(b), uint32_t(s), wi.tag, ss, geo_);
        if (candidate_set(l, unsigned(b), ss, geo_) != uint32_t(s)) {
          snprintf(buf, sizeof buf, "scan: line %011llx not at its candidate set in bank %d", (unsigned long long)l, b);
          h_.fail(buf);
          bad++;
        }
        if (!touched_.count(l)) {
          snprintf(buf, sizeof buf, "scan: bank %d set %d way %d holds line %011llx (epoch %d), never requested", b, s, w,
                   (unsigned long long)l, wi.epoch);
          h_.fail(buf);
          bad++;
        }
        placed_.push_back({b, s, w, l});
        auto ins = seen.insert({l, {b, s}});
        if (!ins.second) {
          snprintf(buf, sizeof buf, "scan: line %011llx twice, bank %d set %d and bank %d set %d", (unsigned long long)l,
                   ins.first->second.first, ins.first->second.second, b, s);
          h_.fail(buf);
          bad++;
        }
      }
    }
  for (int d = 0; d < h_.cfg.domains && !rekeyed_; d++)
    if (uint32_t(occ_[size_t(d)]) > cap_bound_[size_t(d)]) {
      snprintf(buf, sizeof buf, "scan: domain %d owns %d lines, above every OCC_CAP it had (%u)", d, occ_[size_t(d)],
               cap_bound_[size_t(d)]);
      h_.fail(buf);
      bad++;
    }
  if (!quiet && h_.opt.verbose) fprintf(stderr, "scan: %zu valid lines\n", seen.size());
  return bad;
}

bool RefModel::locate(uint64_t line, int& bank, int& set, int& way) {
  if (!h_.backdoor.available() || !salts_.loaded()) return false;
  for (unsigned e = 0; e < 2; e++) {
    const SaltSet& ss = salts_.salts(e);
    if (ss.bank.empty()) continue;
    for (int b = 0; b < h_.cfg.r; b++) {
      uint32_t s = candidate_set(line, unsigned(b), ss, geo_);
      auto ws = h_.backdoor.ways(b, int(s));
      for (int w = 0; w < int(ws.size()); w++)
        if (ws[size_t(w)].valid && ws[size_t(w)].epoch == int(e) && ws[size_t(w)].tag == geo_.tag_of(line)) {
          bank = b;
          set = int(s);
          way = w;
          return true;
        }
    }
  }
  return false;
}

int RefModel::check_data() {
  char buf[400];
  int rows = h_.backdoor.data_rows();
  int R = h_.cfg.r, S = h_.cfg.sets, W = h_.cfg.ways;
  if (rows != R * S * W) {
    h_.fail("data array u_dp.u_data_ram not found or of the wrong size");
    return 1;
  }
  // the row order of the data array is not specified: take the slot numbering under which
  // the cached lines match the model
  auto slot = [&](int f, const Placed& p) {
    switch (f) {
      case 0: return (p.bank * S + p.set) * W + p.way;
      case 1: return (p.set * R + p.bank) * W + p.way;
      case 2: return (p.way * R + p.bank) * S + p.set;
      case 3: return (p.bank * W + p.way) * S + p.set;
      case 4: return (p.set * W + p.way) * R + p.bank;
      default: return (p.way * S + p.set) * R + p.bank;
    }
  };
  std::vector<const Placed*> known_lines;
  for (auto& p : placed_)
    if (known(p.line)) known_lines.push_back(&p);
  if (known_lines.empty()) return 0;
  auto mismatches = [&](int f, bool report) {
    int n = 0;
    for (auto* p : known_lines) {
      Line d;
      h_.backdoor.data_row(slot(f, *p), d);
      Line v = line_state(p->line).base.front();
      if (d != v) {
        n++;
        if (report && n <= 5) {
          snprintf(buf, sizeof buf, "data array: line %011llx at bank %d set %d way %d holds data that differs from the model",
                   (unsigned long long)p->line, p->bank, p->set, p->way);
          h_.fail(buf);
        }
      }
    }
    return n;
  };
  if (slot_formula_ < 0) {
    int best = 0, best_n = INT32_MAX;
    for (int f = 0; f < 6; f++) {
      int n = mismatches(f, false);
      if (h_.opt.verbose) fprintf(stderr, "data array: slot order %d leaves %d of %zu lines differing\n", f, n, known_lines.size());
      if (n < best_n) {
        best_n = n;
        best = f;
      }
    }
    slot_formula_ = best;
  }
  int n = mismatches(slot_formula_, true);
  if (n) {
    snprintf(buf, sizeof buf, "data array: %d of %zu cached lines differ from the model", n, known_lines.size());
    h_.fail(buf);
  }
  return n;
}

int RefModel::final_check() {
  int before = h_.errors();
  for (auto& kv : lines_) {
    for (auto& f : kv.second.fails) close_fill(kv.first, f);
    check_heads(kv.first, kv.second);
  }
  scan_arrays();
  check_data();
  char buf[200];
  for (int d = 0; d < h_.cfg.domains; d++) {
    uint32_t occ = h_.apb_rd(reg::dom(d, reg::OCCUPANCY));
    uint32_t inuse = h_.apb_rd(reg::dom(d, reg::MSHR_IN_USE));
    if (occ != uint32_t(occ_[size_t(d)])) {
      snprintf(buf, sizeof buf, "OCCUPANCY[%d] reads %u, the arrays hold %d lines of that owner", d, occ, occ_[size_t(d)]);
      h_.fail(buf);
    }
    // every legal request counts once as a hit or a miss, and erroneous ones count in neither
    uint64_t hits = h_.apb_rd(reg::dom(d, reg::HIT_COUNT));
    uint64_t misses = h_.apb_rd(reg::dom(d, reg::MISS_COUNT));
    uint64_t lo = legal_by_domain_[size_t(d)] & 0xFFFFFFFFull;
    if (((hits + misses) & 0xFFFFFFFFull) != lo) {
      snprintf(buf, sizeof buf, "HIT_COUNT[%d] + MISS_COUNT[%d] = %llu, the domain had %llu legal and %llu erroneous requests",
               d, d, (unsigned long long)(hits + misses), (unsigned long long)lo,
               (unsigned long long)erroneous_by_domain_[size_t(d)]);
      h_.fail(buf);
    }
    if (inuse != 0) {
      snprintf(buf, sizeof buf, "MSHR_IN_USE[%d] reads %u with no traffic", d, inuse);
      h_.fail(buf);
    }
  }
  return h_.errors() - before;
}

}  // namespace cht
