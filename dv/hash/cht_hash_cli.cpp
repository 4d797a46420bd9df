#include <cinttypes>
#include <cstdio>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "cht_hash_model.h"

namespace {

uint64_t parse_number(const std::string &text) { return std::stoull(text, nullptr, 0); }

cht::SaltSet one_bank(uint64_t left, uint32_t right, const cht::Geometry &geometry) {
  cht::SaltSet salts;
  salts.bank.push_back({left, right & geometry.index_mask(), cht::key_stream(left, geometry)});
  return salts;
}

// One command a line, numbers in C notation, one answer line each:
//   hash SETS SALT_LEFT TAG                  -> ks H H_by_columns
//   set SETS SALT_LEFT SALT_RIGHT LINE       -> set
//   restore SETS SALT_LEFT SALT_RIGHT SET TAG -> line
//   salts R SETS WORD...                     -> words_used seed (left right ks)...
//   choice R SEED COUNT                      -> bank...
bool run(const std::string &line, std::string &answer) {
  std::istringstream input(line);
  std::vector<std::string> field;
  for (std::string word; input >> word;) field.push_back(word);
  if (field.empty()) return true;

  char text[64];
  std::ostringstream out;
  const std::string &command = field[0];

  if (command == "hash" && field.size() == 4) {
    cht::Geometry geometry = cht::Geometry::from_sets(1, 1, parse_number(field[1]));
    const uint64_t left = parse_number(field[2]);
    const uint64_t tag = parse_number(field[3]);
    const uint64_t ks = cht::key_stream(left, geometry);
    std::snprintf(text, sizeof text, "0x%" PRIx64 " 0x%x 0x%x", ks,
                  cht::toeplitz(tag, ks, geometry), cht::toeplitz_by_columns(tag, left, geometry));
    out << text;
  } else if (command == "set" && field.size() == 5) {
    cht::Geometry geometry = cht::Geometry::from_sets(1, 1, parse_number(field[1]));
    cht::SaltSet salts = one_bank(parse_number(field[2]), parse_number(field[3]), geometry);
    out << "0x" << std::hex << cht::candidate_set(parse_number(field[4]), 0, salts, geometry);
  } else if (command == "restore" && field.size() == 6) {
    cht::Geometry geometry = cht::Geometry::from_sets(1, 1, parse_number(field[1]));
    cht::SaltSet salts = one_bank(parse_number(field[2]), parse_number(field[3]), geometry);
    out << "0x" << std::hex
        << cht::restore_line(0, parse_number(field[4]), parse_number(field[5]), salts, geometry);
  } else if (command == "salts" && field.size() >= 3) {
    cht::Geometry geometry =
        cht::Geometry::from_sets(parse_number(field[1]), 1, parse_number(field[2]));
    std::vector<uint32_t> words;
    for (size_t i = 3; i < field.size(); ++i) words.push_back(parse_number(field[i]));
    std::optional<cht::SaltDraw> draw = cht::derive_salts(words, 0, geometry);
    if (!draw) {
      out << "incomplete";
    } else {
      out << std::dec << draw->next_word << std::hex << " 0x" << draw->salts.choice_seed;
      for (const cht::BankSalt &salt : draw->salts.bank)
        out << " 0x" << salt.left << " 0x" << salt.right << " 0x" << salt.ks;
    }
  } else if (command == "choice" && field.size() == 4) {
    cht::Geometry geometry = cht::Geometry::from_sets(parse_number(field[1]), 1, 2);
    cht::ChoiceLfsr lfsr(parse_number(field[2]));
    const uint64_t count = parse_number(field[3]);
    for (uint64_t i = 0; i < count; ++i) out << (i ? " " : "") << lfsr.draw(geometry);
  } else {
    return false;
  }
  answer = out.str();
  return true;
}

}  // namespace

int main() {
  std::string line;
  while (std::getline(std::cin, line)) {
    std::string answer;
    try {
      if (!run(line, answer)) {
        std::cerr << "bad command: " << line << "\n";
        return 2;
      }
    } catch (const std::exception &error) {
      std::cerr << "error: " << error.what() << " in: " << line << "\n";
      return 2;
    }
    std::cout << answer << "\n";
  }
  return 0;
}
