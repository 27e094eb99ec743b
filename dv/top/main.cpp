// Top-level test runner

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "ports.h"

// The runner is compiled once per executable with KRK_BENCH set to 0 (full
// chip), 1 (drive-only chip) or 2 (full chip and drive-only chip)
#ifndef KRK_BENCH
#error "KRK_BENCH must be defined"
#endif

namespace krk {
extern const bool kFullBuild = KRK_BENCH != 1;
}  // namespace krk

namespace {

constexpr bool kTwoChip = KRK_BENCH == 2;

const char* bench_name() {
  if (kTwoChip) return "two-chip";
  return krk::kFullBuild ? "full" : "drive-only";
}

void list_tests() {
  for (const auto& [name, entry] : krk::test_registry()) {
    if (entry.two_chip != kTwoChip) continue;
    std::printf("%s%s\n", name.c_str(), entry.full_only && !kTwoChip ? " (full build)" : "");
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
  if (found == krk::test_registry().end() || found->second.two_chip != kTwoChip) {
    std::printf("FAIL unknown test '%s'; tests in this build:\n", options.test.c_str());
    list_tests();
    return 2;
  }
  if (found->second.full_only && !krk::kFullBuild) {
    std::printf("FAIL %s needs the full build\n", options.test.c_str());
    return 2;
  }

  std::printf("%s: seed %llu, %s build, %u qubits\n", options.test.c_str(),
              static_cast<unsigned long long>(options.seed), bench_name(), krk::kQubits);
  krk::Bench bench(options, argc, argv);
#if KRK_BENCH == 1
  krk::Harness& harness = bench.add_chip(krk::make_drive_ports(bench.context(), "drive"));
#else
  krk::Harness& harness = bench.add_chip(krk::make_full_ports(bench.context(), "full"));
#endif
#if KRK_BENCH == 2
  bench.add_chip(krk::make_drive_ports(bench.context(), "drive"));
  bench.connect_link();
#endif
  bench.reset();
  for (size_t index = 0; index < bench.chips(); ++index) bench.chip(index).open_default_ring();
  found->second.function(harness);
  return bench.finish();
}
