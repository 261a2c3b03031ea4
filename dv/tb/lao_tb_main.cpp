#include <cstdio>
#include <memory>

#include "lao_tb.h"

namespace tb {
void set_arguments(int argc, char** argv);
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  tb::set_arguments(argc, argv);

  const std::string name = tb::plusarg("test", "");
  const uint64_t seed = tb::plusarg_u64("seed", 1);
  auto& registry = tb::test_registry();
  auto found = registry.find(name);
  if (found == registry.end()) {
    std::printf("FAIL %s: no such test; built in:", name.c_str());
    for (const auto& entry : registry) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 1;
  }

  // build parameters as given to the build, checked against BUILD by the tests
  tb::BuildInfo build;
  build.engines = static_cast<unsigned>(tb::plusarg_u64("engines", 8));
  build.acq = tb::plusarg_u64("acq", 1) != 0;
  build.data_taps = tb::plusarg_u64("data_taps", 1) != 0;
  build.vevl_taps = tb::plusarg_u64("vevl_taps", 1) != 0;

  bool aborted = false;
  unsigned errors = 0;
  uint64_t cycles = 0;
  {
    tb::Bench bench(context.get(), seed, build);
    bench.cycle_limit = tb::plusarg_u64("cycle_limit", bench.cycle_limit);
    bench.error_print_limit = static_cast<unsigned>(tb::plusarg_u64("error_limit", 50));
    try {
      found->second.run(bench);
    } catch (const tb::Abort&) {
      aborted = true;
    }
    errors = bench.errors();
    cycles = bench.cycle;

    // the counters live in the model, so they are written before it is deleted
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  }

  if (errors == 0 && !aborted) {
    std::printf("PASS %s seed %llu, %llu cycles\n", name.c_str(),
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycles));
    return 0;
  }
  std::printf("FAIL %s seed %llu, %u errors%s, %llu cycles\n", name.c_str(),
              static_cast<unsigned long long>(seed), errors, aborted ? ", aborted" : "",
              static_cast<unsigned long long>(cycles));
  return 1;
}
