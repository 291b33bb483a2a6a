// kh_nvme tests
#pragma once

#include "bench.h"

namespace kh {

struct TopTest {
  const char* name;
  void (*run)(Bench& bench);
};

const TopTest* find_test(const std::string& name);
void list_tests();

}  // namespace kh
