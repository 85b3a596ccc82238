// Small check helpers for the model's self-tests
#pragma once

#include <cstdio>
#include <cstdlib>
#include <string>

struct Checker {
  std::string name;
  int fails = 0;
  int checks = 0;
  explicit Checker(const char* n) : name(n) {}
  void expect(bool ok, const std::string& what) {
    checks++;
    if (!ok) {
      if (fails < 20) fprintf(stderr, "  mismatch: %s\n", what.c_str());
      fails++;
    }
  }
  int finish() {
    if (checks == 0) {
      printf("FAIL %s: no checks ran\n", name.c_str());
      return 1;
    }
    if (fails) {
      printf("FAIL %s: %d of %d checks failed\n", name.c_str(), fails, checks);
      return 1;
    }
    printf("PASS %s (%d checks)\n", name.c_str(), checks);
    return 0;
  }
};
