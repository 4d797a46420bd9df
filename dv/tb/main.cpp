#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>
#include <string>
#include <vector>

#include "harness.h"
#include "verilated.h"

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  cht::TestContext base;
  std::vector<std::string> names;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a == "--seed" && i + 1 < argc)
      base.seed = std::strtoull(argv[++i], nullptr, 0);
    else if (a == "--scale" && i + 1 < argc)
      base.scale = std::atof(argv[++i]);
    else if (a == "--verbose" || a == "-v")
      base.verbose = true;
    else if (a == "--no-assert")
      base.assertions = false;
    else if (a == "--list")
      list = true;
    else if (a.rfind("+", 0) == 0)
      continue;
    else
      names.push_back(a);
  }
  auto& reg = cht::test_registry();
  if (list) {
    for (auto& kv : reg) printf("%s\n", kv.first.c_str());
    return 0;
  }
  if (names.empty()) {
    fprintf(stderr, "usage: %s [--seed N] [--scale X] [--verbose] [--list] test...\n", argv[0]);
    return 2;
  }
  int failed = 0;
  for (auto& n : names) {
    auto it = reg.find(n);
    int errors;
    if (it == reg.end()) {
      fprintf(stderr, "unknown test %s\n", n.c_str());
      errors = 1;
    } else {
      try {
        errors = it->second(base);
      } catch (const std::exception& e) {
        fprintf(stderr, "%s: stopped: %s\n", n.c_str(), e.what());
        errors = 1;
      }
    }
    printf("%s %s\n", errors ? "FAIL" : "PASS", n.c_str());
    fflush(stdout);
    if (errors) failed++;
  }
  return failed ? 1 : 0;
}
