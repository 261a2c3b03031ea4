#include <cstdio>
#include <memory>

#include "lao_ifm_tb.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  itb::set_arguments(argc, argv);

  const std::string name = itb::plusarg("test", "");
  const uint64_t seed = itb::plusarg_u64("seed", 1);
  auto& registry = itb::test_registry();
  auto found = registry.find(name);
  if (found == registry.end()) {
    std::printf("FAIL %s: no such test; built in:", name.c_str());
    for (const auto& entry : registry) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 1;
  }

  // build parameters as given to the build, checked against BUILD by the tests
  const int num_notch = int(itb::plusarg_u64("num_notch", 4));
  const int lookahead = int(itb::plusarg_u64("lookahead", 128));

  bool aborted = false;
  unsigned errors = 0;
  uint64_t cycles = 0;
  {
    itb::Bench bench(context.get(), seed, num_notch, lookahead);
    bench.cycle_limit = itb::plusarg_u64("cycle_limit", bench.cycle_limit);
    bench.error_print_limit = unsigned(itb::plusarg_u64("error_limit", 50));
    try {
      found->second.run(bench);
    } catch (const itb::Abort&) {
      aborted = true;
    }
    errors = bench.errors();
    cycles = bench.cycle;
    std::printf("%llu samples taken, %llu dropped, %llu outputs and %llu marks compared, %llu reads "
                "checked (%llu only in part), %llu applies (%llu refused), %llu commands (%llu refused)\n",
                (unsigned long long)bench.score.samples_taken, (unsigned long long)bench.score.samples_dropped,
                (unsigned long long)bench.score.outputs_checked, (unsigned long long)bench.score.marks_checked,
                (unsigned long long)bench.score.reads_checked, (unsigned long long)bench.score.reads_loose,
                (unsigned long long)bench.score.applies, (unsigned long long)bench.score.applies_refused,
                (unsigned long long)bench.score.commands, (unsigned long long)bench.score.commands_refused);
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  }

  if (errors == 0 && !aborted) {
    std::printf("PASS %s seed %llu, %llu cycles\n", name.c_str(), (unsigned long long)seed,
                (unsigned long long)cycles);
    return 0;
  }
  std::printf("FAIL %s seed %llu, %u errors%s, %llu cycles\n", name.c_str(), (unsigned long long)seed,
              errors, aborted ? ", aborted" : "", (unsigned long long)cycles);
  return 1;
}
