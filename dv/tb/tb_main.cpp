// =============================================================================
// tb_main.cpp : top-level harness entry
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_env.h"

int main(int argc, char** argv) {
  std::string test;
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = uint32_t(std::strtoul(argv[i] + 6, nullptr, 0));
    if (!std::strcmp(argv[i], "+list")) {
      for (const auto& entry : tb::registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
  }
  auto found = tb::registry().find(test);
  if (found == tb::registry().end()) {
    std::printf("FAIL %s: unknown test\n", test.c_str());
    return 2;
  }

  int errors = 0;
  {
    tb::Env env(argc, argv, seed);
    found->second(env);
    errors = env.errors();
    std::printf("%s %s build %c seed %u, %lld clocks, %d errors\n", errors ? "FAIL" : "PASS", test.c_str(),
                PRT_BUILD ? 'M' : 'W', seed, (long long)env.cycle(), errors);
  }
  return errors ? 1 : 0;
}
