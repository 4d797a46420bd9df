#include "cht_hash_model.h"

#include <stdexcept>

namespace cht {

namespace {

unsigned log2_exact(unsigned value, const char *what) {
  unsigned bits = 0;
  while ((1u << bits) < value) ++bits;
  if (value == 0 || (1u << bits) != value) throw std::invalid_argument(what);
  return bits;
}

}  // namespace

Geometry Geometry::from_sets(unsigned r, unsigned ways, unsigned sets) {
  Geometry geometry;
  geometry.r = r;
  geometry.ways = ways;
  geometry.sets = sets;
  geometry.bank_bits = log2_exact(r, "R must be a power of two");
  log2_exact(ways, "WAYS must be a power of two");
  geometry.index_bits = log2_exact(sets, "SETS must be a power of two");
  if (geometry.index_bits == 0 || geometry.index_bits >= LINE_ADDR_BITS)
    throw std::invalid_argument("INDEX_BITS out of range");
  geometry.tag_bits = LINE_ADDR_BITS - geometry.index_bits;
  return geometry;
}

Geometry Geometry::from_build(unsigned capacity_kib, unsigned r, unsigned ways) {
  const uint64_t line_bytes = uint64_t{1} << LINE_OFFSET_BITS;
  const uint64_t capacity = uint64_t{capacity_kib} * 1024u;
  const uint64_t divisor = line_bytes * ways * r;
  if (divisor == 0 || capacity % divisor != 0)
    throw std::invalid_argument("capacity is not a whole number of sets");
  return from_sets(r, ways, static_cast<unsigned>(capacity / divisor));
}

uint64_t salt_lfsr_step(uint64_t state) {
  const uint64_t feedback = ((state >> 63) ^ (state >> 62) ^ (state >> 60) ^ (state >> 59)) & 1u;
  return (state << 1) | feedback;
}

uint64_t key_stream(uint64_t salt_left, const Geometry &geometry) {
  uint64_t ks = 0;

  // salt bits on the upper-right triangle
  for (unsigned m = 0; m < geometry.index_bits; ++m)
    ks |= ((salt_left >> m) & 1u) << (geometry.index_bits - 1 - m);

  // feedback bits below the diagonal
  uint64_t state = salt_left;
  for (unsigned k = 1; k < geometry.tag_bits; ++k) {
    state = salt_lfsr_step(state);
    ks |= (state & 1u) << (geometry.index_bits - 1 + k);
  }
  return ks;
}

uint32_t toeplitz(uint64_t tag, uint64_t ks, const Geometry &geometry) {
  uint32_t hash = 0;
  for (unsigned b = 0; b < geometry.index_bits; ++b) {
    unsigned bit = 0;
    for (unsigned j = 0; j < geometry.tag_bits; ++j)
      bit ^= static_cast<unsigned>((tag >> j) & (ks >> (j - b + geometry.index_bits - 1)) & 1u);
    hash |= bit << b;
  }
  return hash;
}

uint32_t toeplitz_by_columns(uint64_t tag, uint64_t salt_left, const Geometry &geometry) {
  uint32_t hash = 0;
  uint64_t state = salt_left;
  for (unsigned j = 0; j < geometry.tag_bits; ++j) {
    if ((tag >> j) & 1u) hash ^= static_cast<uint32_t>(state) & geometry.index_mask();
    state = salt_lfsr_step(state);
  }
  return hash;
}

std::optional<SaltDraw> derive_salts(const std::vector<uint32_t> &words, size_t start,
                                     const Geometry &geometry) {
  SaltDraw draw;
  draw.first_word = start;
  size_t next = start;

  // salt pairs per bank
  for (unsigned bank = 0; bank < geometry.r; ++bank) {
    uint64_t left = 0;
    while (left == 0) {
      if (next + 2 > words.size()) return std::nullopt;
      left = uint64_t{words[next]} | (uint64_t{words[next + 1]} << 32);
      next += 2;
    }
    if (next + 1 > words.size()) return std::nullopt;
    BankSalt salt;
    salt.left = left;
    salt.right = words[next] & geometry.index_mask();
    salt.ks = key_stream(left, geometry);
    ++next;
    draw.salts.bank.push_back(salt);
  }

  // choice seed
  uint32_t seed = 0;
  while (seed == 0) {
    if (next + 1 > words.size()) return std::nullopt;
    seed = words[next];
    ++next;
  }
  draw.salts.choice_seed = seed;
  draw.next_word = next;
  return draw;
}

uint32_t candidate_set(uint64_t line, unsigned bank, const SaltSet &salts,
                       const Geometry &geometry) {
  const BankSalt &salt = salts.bank.at(bank);
  return (toeplitz(geometry.tag_of(line), salt.ks, geometry) ^ salt.right ^
          geometry.index_of(line)) &
         geometry.index_mask();
}

std::vector<uint32_t> candidate_sets(uint64_t line, const SaltSet &salts,
                                     const Geometry &geometry) {
  std::vector<uint32_t> sets(geometry.r);
  for (unsigned bank = 0; bank < geometry.r; ++bank)
    sets[bank] = candidate_set(line, bank, salts, geometry);
  return sets;
}

uint64_t restore_line(unsigned bank, uint32_t set, uint64_t tag, const SaltSet &salts,
                      const Geometry &geometry) {
  const BankSalt &salt = salts.bank.at(bank);
  const uint32_t index = set ^ salt.right ^ toeplitz(tag, salt.ks, geometry);
  return geometry.line_of(tag, index);
}

uint32_t ChoiceLfsr::step(uint32_t state) {
  return (state & 1u) ? (state >> 1) ^ CHOICE_FEEDBACK : state >> 1;
}

unsigned ChoiceLfsr::draw(const Geometry &geometry) {
  for (unsigned i = 0; i < CHOICE_STEPS; ++i) state_ = step(state_);
  return state_ & (geometry.r - 1u);
}

void SaltModel::reset() {
  log_.clear();
  cursor_ = 0;
  salts_[0] = SaltSet{};
  salts_[1] = SaltSet{};
  epoch_ = 0;
  loaded_ = false;
  previous_valid_ = false;
  choice_.load(1);
}

bool SaltModel::load_initial() {
  std::optional<SaltDraw> draw = derive_salts(log_, cursor_, geometry_);
  if (!draw) return false;
  cursor_ = draw->next_word;
  epoch_ = 0;
  salts_[0] = draw->salts;
  salts_[1] = SaltSet{};
  choice_.load(draw->salts.choice_seed);
  loaded_ = true;
  previous_valid_ = false;
  return true;
}

bool SaltModel::load_rekey() {
  std::optional<SaltDraw> draw = derive_salts(log_, cursor_, geometry_);
  if (!draw) return false;
  cursor_ = draw->next_word;
  epoch_ ^= 1u;
  salts_[epoch_] = draw->salts;
  choice_.load(draw->salts.choice_seed);
  previous_valid_ = true;
  return true;
}

}  // namespace cht
