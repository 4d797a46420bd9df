#pragma once

#include <algorithm>
#include <cstdint>
#include <set>
#include <vector>

#include "cht_hash_model.h"

namespace cht {

// lines that share their candidate sets in banks 0 .. banks-1
struct LineGroup {
  int banks = 0;
  std::vector<uint32_t> sets;   // the shared sets, one per bank
  std::vector<uint64_t> lines;  // the anchor first
};

// tag differences that keep banks 1 .. banks-1 on bank 0's set, a basis of the null space of the
// stacked H_i ^ H_0 (H is linear in the tag)
inline std::vector<uint64_t> shared_set_basis(const SaltSet& ss, const Geometry& g, int banks) {
  const unsigned tags = g.tag_bits;
  std::vector<uint64_t> rows;
  for (int i = 1; i < banks; i++)
    for (unsigned bit = 0; bit < g.index_bits; bit++) {
      uint64_t row = 0;
      for (unsigned j = 0; j < tags; j++) {
        const uint64_t unit = uint64_t(1) << j;
        uint32_t column = toeplitz(unit, ss.bank[size_t(i)].ks, g) ^ toeplitz(unit, ss.bank[0].ks, g);
        if ((column >> bit) & 1) row |= uint64_t(1) << j;
      }
      rows.push_back(row);
    }

  // row echelon form
  std::vector<unsigned> pivot;
  size_t rank = 0;
  for (unsigned c = 0; c < tags && rank < rows.size(); c++) {
    size_t p = rank;
    while (p < rows.size() && !((rows[p] >> c) & 1)) p++;
    if (p == rows.size()) continue;
    std::swap(rows[p], rows[rank]);
    for (size_t q = 0; q < rows.size(); q++)
      if (q != rank && ((rows[q] >> c) & 1)) rows[q] ^= rows[rank];
    pivot.push_back(c);
    rank++;
  }
  rows.resize(rank);

  // one basis vector per free column
  std::set<unsigned> pivots(pivot.begin(), pivot.end());
  std::vector<uint64_t> basis;
  for (unsigned f = 0; f < tags; f++) {
    if (pivots.count(f)) continue;
    uint64_t v = uint64_t(1) << f;
    for (size_t i = 0; i < rows.size(); i++)
      if ((rows[i] >> f) & 1) v |= uint64_t(1) << pivot[i];
    basis.push_back(v);
  }
  return basis;
}

// the anchor's group over as many banks as leave 2^min_dims lines, bank 0's set fixing each index
inline LineGroup line_group(uint64_t anchor, const SaltSet& ss, const Geometry& g, unsigned min_dims, size_t want) {
  LineGroup out;
  std::vector<uint64_t> basis;
  for (int k = int(g.r); k >= 1; k--) {
    basis = shared_set_basis(ss, g, k);
    if (basis.size() >= min_dims || k == 1) {
      out.banks = k;
      break;
    }
  }
  out.sets = candidate_sets(anchor, ss, g);
  out.sets.resize(size_t(out.banks));
  const uint64_t anchor_tag = g.tag_of(anchor);
  const size_t used = std::min<size_t>(basis.size(), 20);
  for (uint64_t m = 0; m < (uint64_t(1) << used) && out.lines.size() < want; m++) {
    uint64_t tag = anchor_tag;
    for (size_t bit = 0; bit < used; bit++)
      if ((m >> bit) & 1) tag ^= basis[bit];
    uint32_t index = (toeplitz(tag, ss.bank[0].ks, g) ^ ss.bank[0].right ^ out.sets[0]) & g.index_mask();
    out.lines.push_back(g.line_of(tag, index));
  }
  return out;
}

// every line of the group sits at the group's set in each shared bank
inline bool group_consistent(const LineGroup& group, const SaltSet& ss, const Geometry& g) {
  for (uint64_t line : group.lines)
    for (int i = 0; i < group.banks; i++)
      if (candidate_set(line, unsigned(i), ss, g) != group.sets[size_t(i)]) return false;
  return true;
}

}  // namespace cht
