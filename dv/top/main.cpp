// Top-level test runner

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"

namespace {

void list_tests() {
  for (const auto& [name, entry] : krk::test_registry()) {
    std::printf("%s%s\n", name.c_str(), entry.full_only ? " (full build)" : "");
  }
}

}  // namespace

int main(int argc, char** argv) {
  krk::Options options;

  // Plusargs and options
  for (int n = 1; n < argc; ++n) {
    std::string argument = argv[n];
    if (argument.rfind("+test=", 0) == 0) {
      options.test = argument.substr(6);
    } else if (argument == "--test" && n + 1 < argc) {
      options.test = argv[++n];
    } else if (argument.rfind("+seed=", 0) == 0) {
      options.seed = std::strtoull(argument.c_str() + 6, nullptr, 0);
    } else if (argument.rfind("+cycles=", 0) == 0) {
      options.max_cycles = std::strtoull(argument.c_str() + 8, nullptr, 0);
    } else if (argument == "+verbose") {
      options.verbose = true;
    } else if (argument == "+loopback") {
      options.loopback = true;
    } else if (argument == "--list") {
      list_tests();
      return 0;
    }
  }

  auto found = krk::test_registry().find(options.test);
  if (found == krk::test_registry().end()) {
    std::printf("FAIL unknown test '%s'; tests in this build:\n", options.test.c_str());
    list_tests();
    return 2;
  }
  if (found->second.full_only && !krk::kFullBuild) {
    std::printf("FAIL %s needs the full build\n", options.test.c_str());
    return 2;
  }

  std::printf("%s: seed %llu, %s build\n", options.test.c_str(), static_cast<unsigned long long>(options.seed),
              krk::kFullBuild ? "full" : "drive-only");
  krk::Harness harness(options, argc, argv);
  harness.reset();
  found->second.function(harness);
  return harness.finish();
}
