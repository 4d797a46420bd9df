#pragma once

#include <cstddef>
#include <cstdint>
#include <optional>
#include <vector>

namespace cht {

constexpr unsigned LINE_ADDR_BITS = 42;
constexpr unsigned LINE_OFFSET_BITS = 6;
constexpr unsigned CHOICE_STEPS = 8;
constexpr uint32_t CHOICE_FEEDBACK = 0x80200003u;

struct Geometry {
  unsigned r = 4;
  unsigned ways = 16;
  unsigned sets = 512;
  unsigned index_bits = 9;
  unsigned tag_bits = 33;
  unsigned bank_bits = 2;

  static Geometry from_build(unsigned capacity_kib, unsigned r, unsigned ways);
  static Geometry from_sets(unsigned r, unsigned ways, unsigned sets);

  unsigned ks_bits() const { return index_bits + tag_bits - 1; }
  uint32_t index_mask() const { return (1u << index_bits) - 1u; }
  uint64_t tag_mask() const { return (uint64_t{1} << tag_bits) - 1u; }
  uint64_t tag_of(uint64_t line) const { return (line >> index_bits) & tag_mask(); }
  uint32_t index_of(uint64_t line) const { return static_cast<uint32_t>(line) & index_mask(); }
  uint64_t line_of(uint64_t tag, uint32_t index) const {
    return ((tag & tag_mask()) << index_bits) | (index & index_mask());
  }
};

// salt hash
uint64_t salt_lfsr_step(uint64_t state);
uint64_t key_stream(uint64_t salt_left, const Geometry &geometry);
uint32_t toeplitz(uint64_t tag, uint64_t ks, const Geometry &geometry);
uint32_t toeplitz_by_columns(uint64_t tag, uint64_t salt_left, const Geometry &geometry);

struct BankSalt {
  uint64_t left = 0;
  uint32_t right = 0;
  uint64_t ks = 0;
};

struct SaltSet {
  std::vector<BankSalt> bank;
  uint32_t choice_seed = 0;
};

struct SaltDraw {
  SaltSet salts;
  size_t first_word = 0;
  size_t next_word = 0;
};

// One draw starting at words[start]. Empty when the log ends before the draw is complete.
std::optional<SaltDraw> derive_salts(const std::vector<uint32_t> &words, size_t start,
                                     const Geometry &geometry);

// placement
uint32_t candidate_set(uint64_t line, unsigned bank, const SaltSet &salts,
                       const Geometry &geometry);
std::vector<uint32_t> candidate_sets(uint64_t line, const SaltSet &salts,
                                     const Geometry &geometry);
uint64_t restore_line(unsigned bank, uint32_t set, uint64_t tag, const SaltSet &salts,
                      const Geometry &geometry);

// candidate choice
class ChoiceLfsr {
 public:
  explicit ChoiceLfsr(uint32_t seed = 1) : state_(seed) {}
  static uint32_t step(uint32_t state);
  void load(uint32_t seed) { state_ = seed; }
  uint32_t state() const { return state_; }
  unsigned draw(const Geometry &geometry);

 private:
  uint32_t state_;
};

// Salts of both epochs as the block holds them. The block's epoch bit is taken as 0 after reset.
class SaltModel {
 public:
  explicit SaltModel(const Geometry &geometry) : geometry_(geometry) {}

  const Geometry &geometry() const { return geometry_; }
  void reset();
  void push_word(uint32_t word) { log_.push_back(word); }
  const std::vector<uint32_t> &log() const { return log_; }

  // Consume the initial draw after reset. False while the log holds too few words.
  bool load_initial();
  // Consume a re-key draw, flip the epoch and keep the old salts as previous.
  bool load_rekey();
  void end_walk() { previous_valid_ = false; }

  unsigned epoch() const { return epoch_; }
  bool loaded() const { return loaded_; }
  bool previous_valid() const { return previous_valid_; }
  const SaltSet &salts(unsigned epoch) const { return salts_[epoch & 1u]; }
  const SaltSet &current() const { return salts_[epoch_]; }
  const SaltSet &previous() const { return salts_[epoch_ ^ 1u]; }
  size_t words_used() const { return cursor_; }

  ChoiceLfsr &choice() { return choice_; }
  const ChoiceLfsr &choice() const { return choice_; }

 private:
  Geometry geometry_;
  std::vector<uint32_t> log_;
  size_t cursor_ = 0;
  SaltSet salts_[2];
  unsigned epoch_ = 0;
  bool loaded_ = false;
  bool previous_valid_ = false;
  ChoiceLfsr choice_;
};

}  // namespace cht
