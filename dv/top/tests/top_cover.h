// kh_nvme tests that close coverage
#pragma once

#include "top_tests.h"

namespace kh {

const TopTest* find_cover_test(const std::string& name);
void list_cover_tests();

}  // namespace kh
