#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <thread>
#include <vector>

#include "lao_codes.h"
#include "lao_loop_model.h"
#include "lao_model.h"
#include "lao_siggen.h"

namespace {

double sample_rate = 120e6;
constexpr uint32_t CODE_LEN = 10230;
constexpr uint64_t START = 1000;
constexpr double MAIN_PEAK = 1.0 / 6.0;  // chips, half the distance to the nearest side peak
constexpr int CORRECTION_LIMIT = 300;    // dumps within which a side-peak correction is counted

enum Scenario { SIGNAL, NOISE, SIDE_PEAK, PHASE };

struct Run {
  Scenario scenario;
  double cn0;
  uint64_t seed;
  int dumps;
  int lock_dump = 0;           // dump of the first lock report, from 1, 0 if none
  int losses = 0;              // loss reports after the first lock
  int windows = 0;
  int locked_windows = 0;      // windows that closed with lock set
  int false_locks = 0;         // windows that closed with lock set off the main peak
  int side_reports = 0;
  int corrected_at = 0;        // dump of the first window back on the main peak after a correction
  int side_locks = 0;          // lock reports while off the main peak
  double mean_sum[2] = {}, mean_squares[2] = {};  // side-peak window means on the main and side peak
  int mean_count[2] = {};
};

double wrap_error(double error) {
  if (error > CODE_LEN / 2.0) return error - CODE_LEN;
  if (error < -(CODE_LEN / 2.0)) return error + CODE_LEN;
  return error;
}

// Joint pilot tracking with the reset loop settings, started on the true NCO words of the signal.
// A phase run starts 0.4 cycle off the carrier phase, a side-peak run one third of a chip early or
// late, and noise alone has no signal at all.
void run_one(Run& run) {
  const uint8_t sec_len[4] = {20, 100, 4, 100};
  lao::ChannelCodes codes = lao::make_channel_codes(run.seed * 1000 + 17, CODE_LEN, sec_len);

  lao::SignalConfig config;
  config.sample_rate = sample_rate;
  config.doppler = 1000.0 + 37.0 * run.seed;
  config.cn0 = run.scenario == NOISE ? -100.0 : run.cn0;
  config.gain = 20.0;
  config.code_phase = 100.0 * CODE_LEN + 777.7 * run.seed;
  config.carrier_phase = 0.1 * run.seed;
  config.seed = run.seed;
  lao::SignalGenerator generator(config, codes);
  lao::NcoStart words = generator.nco_start(START);

  lao::ChannelSettings s;
  s.code_len = CODE_LEN;
  for (int k = 0; k < 4; ++k) s.sec_len[k] = sec_len[k];
  s.mode = 0;
  s.sync_en = false;
  s.start = START;
  s.carr_phase = words.carr_phase;
  s.carr_freq = words.carr_freq;
  s.code_chip = words.code_chip;
  s.code_frac = words.code_frac;
  s.code_rate = words.code_rate;
  s.sec_valid = true;
  for (int k = 0; k < 4; ++k) s.sec_phase[k] = words.sec_phase[k];
  if (run.scenario == PHASE) s.carr_phase += uint32_t(0.4 * 4294967296.0);
  if (run.scenario == SIDE_PEAK) {
    double chip = words.code_chip + words.code_frac / 4294967296.0 + (run.seed % 2 ? 1.0 : -1.0) / 3.0;
    if (chip < 0.0) chip += CODE_LEN;
    if (chip >= CODE_LEN) chip -= CODE_LEN;
    s.code_chip = uint16_t(std::floor(chip));
    s.code_frac = uint32_t((chip - std::floor(chip)) * 4294967296.0);
  }

  const int chan = 0;
  lao::Model model(1, true, true, true);
  lao::LoopModel loop(true);
  loop.attach(model);
  model.set_intake(0, 3, 12);
  model.load_codes(chan, codes.primary, codes.secondary);
  model.start(chan, s);

  const uint64_t samples_per_epoch = uint64_t(std::llround(sample_rate / 1000.0));
  const uint64_t limit = START + samples_per_epoch * uint64_t(run.dumps + 1);
  int dumps = 0;
  double error = run.scenario == SIDE_PEAK ? 1.0 / 3.0 : 0.0;
  for (uint64_t n = 0; n < limit; ++n) {
    bool meas = n > START && (n - START) % samples_per_epoch == samples_per_epoch / 2;
    lao::IqSample x = generator.next();
    model.sample(x.i, x.q, meas);
    if (!meas) continue;

    lao::Truth truth = generator.truth(n);
    for (const lao::Meas& m : model.take_meas()) {
      if (m.chan == chan && m.running) error = wrap_error(m.chip + m.frac / 4294967296.0 - truth.chip - truth.chip_fraction);
    }
    for (const lao::Dump& d : model.take_dumps()) dumps += d.chan == chan;

    // The code error of the middle of the last dump stands for the window that it closed.
    for (const lao::Report& r : loop.take_reports()) {
      if (r.chan != chan) continue;
      if (r.kind == lao::REPORT_SIDE) ++run.side_reports;
      if (r.kind == lao::REPORT_LOCK && run.lock_dump == 0) run.lock_dump = dumps;
      if (r.kind == lao::REPORT_LOCK && run.scenario == SIDE_PEAK && std::fabs(error) > MAIN_PEAK) ++run.side_locks;
      if (r.kind == lao::REPORT_LOSS && run.lock_dump != 0) ++run.losses;
      if (r.kind == lao::REPORT_CN0) {
        ++run.windows;
        bool locked = loop.state(chan).locked;
        if (std::getenv("LOCK_TRACE")) {
          const lao::LoopState& st = loop.state(chan);
          std::printf("TRACE %d %.0f %llu dump %d error %+.3f margin %d code %u side %d flags p%d f%d c%d s%d locked %d\n",
                      int(run.scenario), run.cn0, (unsigned long long)run.seed, dumps, error, st.phase_margin,
                      st.code_mean, st.side_mean, st.plock, st.flock, st.clock, st.side, locked);
        }
        run.locked_windows += locked;
        if (run.scenario != NOISE) {
          int where = std::fabs(error) > MAIN_PEAK ? 1 : 0;
          double mean = loop.state(chan).side_mean / 65536.0;
          run.mean_sum[where] += mean;
          run.mean_squares[where] += mean * mean;
          ++run.mean_count[where];
        }
        run.false_locks += locked && (run.scenario == NOISE || std::fabs(error) > MAIN_PEAK);
        if (run.scenario == SIDE_PEAK && run.side_reports > 0 && run.corrected_at == 0 && std::fabs(error) <= MAIN_PEAK) {
          run.corrected_at = dumps;
        }
      }
    }
  }
}

}  // namespace

// A signal or phase run must lock within the bound and hold it, noise alone must never lock, and a
// side-peak run must see its correction and never show lock off the main peak.
// Below 40 dB-Hz lock waits for a main-peak confirmation run, so those runs have their own length
// and lock bound, and the 35 dB-Hz side-peak runs their own seeds and length.
// Arguments: seeds, dumps per signal run, dumps per noise run, dumps per side-peak run, threads,
// the lock bound in dumps, dumps per 35 dB-Hz run, the lock bound at 35 dB-Hz, the seeds of the
// 35 dB-Hz side-peak runs, the sample rate, and the cases to run (all, or a comma-separated list of
// signal45, signal35, phase35, noise, side45, side40 and side35).
int main(int argc, char** argv) {
  int seeds = argc > 1 ? std::atoi(argv[1]) : 8;
  int signal_dumps = argc > 2 ? std::atoi(argv[2]) : 300;
  int noise_dumps = argc > 3 ? std::atoi(argv[3]) : 300;
  int side_dumps = argc > 4 ? std::atoi(argv[4]) : 100;
  unsigned threads = argc > 5 ? unsigned(std::max(1, std::atoi(argv[5]))) : 2u;
  int bound = argc > 6 ? std::atoi(argv[6]) : 64;
  int weak_dumps = argc > 7 ? std::atoi(argv[7]) : 1100;
  int weak_bound = argc > 8 ? std::atoi(argv[8]) : 1024;
  int weak_side_seeds = argc > 9 ? std::atoi(argv[9]) : 20;
  if (argc > 10) sample_rate = std::atof(argv[10]);
  std::string cases = argc > 11 ? argv[11] : "all";
  auto wanted = [&](const char* name) {
    return cases == "all" || ("," + cases + ",").find(std::string(",") + name + ",") != std::string::npos;
  };

  std::vector<Run> runs;
  for (int seed = 1; seed <= weak_side_seeds && wanted("side35"); ++seed) {
    runs.push_back({SIDE_PEAK, 35.0, uint64_t(seed), weak_dumps});
  }
  for (int seed = 1; seed <= seeds && wanted("signal35"); ++seed) runs.push_back({SIGNAL, 35.0, uint64_t(seed), weak_dumps});
  for (int seed = 1; seed <= seeds && wanted("phase35"); ++seed) runs.push_back({PHASE, 35.0, uint64_t(seed), weak_dumps});
  for (int seed = 1; seed <= seeds && wanted("signal45"); ++seed) runs.push_back({SIGNAL, 45.0, uint64_t(seed), signal_dumps});
  for (int seed = 1; seed <= seeds && wanted("noise"); ++seed) runs.push_back({NOISE, 0.0, uint64_t(seed), noise_dumps});
  for (int seed = 1; seed <= seeds && wanted("side45"); ++seed) runs.push_back({SIDE_PEAK, 45.0, uint64_t(seed), side_dumps});
  for (int seed = 1; seed <= seeds && wanted("side40"); ++seed) runs.push_back({SIDE_PEAK, 40.0, uint64_t(seed), side_dumps});
  if (runs.empty()) {
    std::printf("no case selected by '%s'\nFAILED\n", cases.c_str());
    return 1;
  }
  std::printf("sample rate %.0f Msps, cases %s\n", sample_rate / 1e6, cases.c_str());

  std::atomic<size_t> next(0);
  std::vector<std::thread> workers;
  for (unsigned t = 0; t < threads; ++t) {
    workers.emplace_back([&]() {
      for (size_t i = next++; i < runs.size(); i = next++) run_one(runs[i]);
    });
  }
  for (auto& worker : workers) worker.join();

  const char* names[4] = {"signal", "noise", "side peak", "phase"};
  bool pass = true;
  std::printf("%-10s %6s %5s %6s %8s %7s %8s %6s %6s %9s\n", "scenario", "C/N0", "seed", "dumps", "lock at", "losses",
              "windows", "locked", "false", "corrected");
  auto bound_of = [&](const Run& run) { return run.cn0 < 40.0 ? weak_bound : bound; };
  for (const Run& run : runs) {
    bool ok = run.false_locks == 0 && run.side_locks == 0;
    if (run.scenario == SIGNAL || run.scenario == PHASE) {
      ok = ok && run.lock_dump > 0 && run.lock_dump <= bound_of(run) && run.losses == 0;
    }
    // At 35 dB-Hz a side peak need not be corrected, only never reported locked.
    if (run.scenario == SIDE_PEAK && run.cn0 >= 40.0) ok = ok && run.side_reports > 0;
    pass = pass && ok;
    std::printf("%-10s %6.1f %5llu %6d %8d %7d %8d %6d %6d %9d %s\n", names[run.scenario],
                run.scenario == NOISE ? 0.0 : run.cn0, (unsigned long long)run.seed, run.dumps, run.lock_dump,
                run.losses, run.windows, run.locked_windows, run.false_locks, run.corrected_at, ok ? "" : "FAIL");
  }

  for (Scenario scenario : {SIGNAL, PHASE, NOISE, SIDE_PEAK}) {
    for (double cn0 : {45.0, 40.0, 35.0, 0.0}) {
      int count = 0, detected = 0, locked = 0, slowest = 0, losses = 0, windows = 0, false_locks = 0;
      int corrected = 0, side_locks = 0, limit = cn0 < 40.0 ? weak_bound : bound;
      for (const Run& run : runs) {
        if (run.scenario != scenario || (scenario != NOISE && run.cn0 != cn0) || (scenario == NOISE && cn0 != 0.0)) continue;
        ++count;
        detected += run.lock_dump > 0 && run.lock_dump <= limit;
        corrected += run.corrected_at > 0 && run.corrected_at <= CORRECTION_LIMIT;
        side_locks += run.side_locks;
        locked += run.lock_dump > 0;
        slowest = std::max(slowest, run.lock_dump);
        losses += run.losses;
        windows += run.windows;
        false_locks += run.false_locks;
      }
      if (count == 0) continue;
      std::printf("SUMMARY %s %.0f: %d of %d locked within %d dumps, %d within the run (slowest %d), "
                  "%d losses, %d false lock windows of %d\n",
                  names[scenario], cn0, detected, count, limit, locked, slowest, losses, false_locks, windows);
      double sums[2] = {}, squares[2] = {};
      int means[2] = {};
      for (const Run& run : runs) {
        if (run.scenario != scenario || run.cn0 != cn0 || scenario == NOISE) continue;
        for (int where = 0; where < 2; ++where) {
          // the sign of the side-peak difference follows the side of the peak
          double sign = where == 1 && run.seed % 2 ? -1.0 : 1.0;
          sums[where] += sign * run.mean_sum[where];
          squares[where] += run.mean_squares[where];
          means[where] += run.mean_count[where];
        }
      }
      for (int where = 0; where < 2; ++where) {
        if (means[where] < 2) continue;
        double mean = sums[where] / means[where];
        std::printf("SUMMARY %s %.0f: side-peak window mean on the %s peak %.4f chip, deviation %.4f chip, %d windows\n",
                    names[scenario], cn0, where ? "side" : "main", mean,
                    std::sqrt(std::max(0.0, squares[where] / means[where] - mean * mean)), means[where]);
      }
      if (scenario == SIDE_PEAK) {
        std::printf("SUMMARY side peak %.0f: %d of %d corrected within %d dumps, %d lock reports off the main peak\n",
                    cn0, corrected, count, CORRECTION_LIMIT, side_locks);
      }
    }
  }
  std::printf(pass ? "PASSED\n" : "FAILED\n");
  return pass ? 0 : 1;
}
