// NCO channel capture for the SFDR test
//
// usage: Vkrk_nco_channel [+verilator+...] --out DIR [--samples N]
//        [--offset WORD] --freq WORD [--freq WORD ...]
//        Vkrk_nco_channel --bound

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vkrk_nco_channel.h"
#include "nco_model.h"
#include "tb_bits.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

constexpr int kLanes = 6;
constexpr int kPhaseWidth = 32;
constexpr int kSincosWidth = nco_model::kSincosWidth;
constexpr int kChannelLatency = 4;
constexpr uint64_t kWatchdogCycles = 2000000;

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vkrk_nco_channel> top;
  uint64_t cycle = 0;

  // Run one cycle: settle the inputs, then the rising edge
  void step() {
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
    if (++cycle > kWatchdogCycles) {
      std::printf("FAIL watchdog expired after %llu cycles\n",
                  static_cast<unsigned long long>(cycle));
      std::exit(1);
    }
  }

  void set_frequency(uint32_t frequency) {
    for (int multiple = 1; multiple <= kLanes; ++multiple) {
      uint32_t step = static_cast<uint32_t>(multiple) * frequency;
      set_bits(top->step_i.data(), (multiple - 1) * kPhaseWidth, kPhaseWidth, step);
    }
  }

  int32_t lane_value(const uint32_t* words, int lane) const {
    return static_cast<int32_t>(
        sign_extend(get_bits(words, lane * kSincosWidth, kSincosWidth), kSincosWidth));
  }
};

// Error of every output phase, from the model over the first quadrant. Each
// resolved phase stands for eight phases, whose exact values are monotonic, so
// the outer two bound the error of all eight.
int bound() {
  using namespace nco_model;
  const double unit = 2.0 * M_PI / 4294967296.0;
  const int residuals = 1 << kResidualBits;
  const int segment_shift = 32 - 2 - kSegmentBits;
  const int half_drop = 1 << (kDroppedBits - 1);

  // Tabulate the segment starts and the residual offsets
  std::vector<double> segment_sin(kSegments);
  std::vector<double> segment_cos(kSegments);
  std::vector<double> residual_sin(residuals);
  std::vector<double> residual_cos(residuals);
  for (int index = 0; index < kSegments; ++index) {
    double angle = static_cast<double>(static_cast<uint32_t>(index) << segment_shift) * unit;
    segment_sin[index] = std::sin(angle);
    segment_cos[index] = std::cos(angle);
  }
  for (int residual = 0; residual < residuals; ++residual) {
    double angle = static_cast<double>((residual << kDroppedBits) + half_drop) * unit;
    residual_sin[residual] = std::sin(angle);
    residual_cos[residual] = std::cos(angle);
  }
  const double low_cos = std::cos(half_drop * unit);
  const double low_sin = std::sin(half_drop * unit);
  const double high_cos = std::cos((half_drop - 1) * unit);
  const double high_sin = std::sin((half_drop - 1) * unit);

  std::printf("bound: %d segments x %d residuals\n", kSegments, residuals);
  std::fflush(stdout);
  double table_error = 0.0;
  double truncation_error = 0.0;
  double output_error = 0.0;
  uint32_t worst_phase = 0;
  for (int index = 0; index < kSegments; ++index) {
    for (int residual = 0; residual < residuals; ++residual) {
      uint32_t phase = (static_cast<uint32_t>(index) << segment_shift) |
                       (static_cast<uint32_t>(residual) << kDroppedBits) |
                       static_cast<uint32_t>(half_drop);
      double sine = segment_sin[index] * residual_cos[residual] +
                    segment_cos[index] * residual_sin[residual];
      double cosine = segment_cos[index] * residual_cos[residual] -
                      segment_sin[index] * residual_sin[residual];

      // Error before the final rounding, at the resolved phase
      Fine fine = first_quadrant(phase);
      double scale = 1.0 / (1 << (kOutputShift + kGuardBits));
      table_error = std::max({table_error, std::fabs(fine.sine * scale - kFullScale * sine),
                              std::fabs(fine.cosine * scale - kFullScale * cosine)});

      // Error of the output at the outer phases of the group
      Value value = sincos(phase);
      double sine_low = kFullScale * (sine * low_cos - cosine * low_sin);
      double sine_high = kFullScale * (sine * high_cos + cosine * high_sin);
      double cosine_low = kFullScale * (cosine * low_cos + sine * low_sin);
      double cosine_high = kFullScale * (cosine * high_cos - sine * high_sin);
      truncation_error = std::max({truncation_error, std::fabs(sine_low - kFullScale * sine),
                                   std::fabs(sine_high - kFullScale * sine),
                                   std::fabs(cosine_low - kFullScale * cosine),
                                   std::fabs(cosine_high - kFullScale * cosine)});
      double error = std::max({std::fabs(value.sin - sine_low), std::fabs(value.sin - sine_high),
                               std::fabs(value.cos - cosine_low),
                               std::fabs(value.cos - cosine_high)});
      if (error > output_error) {
        output_error = error;
        worst_phase = phase;
      }
    }
  }

  std::printf("bound: table and correction %.4f LSB before rounding, phase truncation %.4f LSB, "
              "output %.4f LSB (near phase 0x%08x)\n",
              table_error, truncation_error, output_error, worst_phase);
  if (output_error > kErrorLimit) {
    std::printf("FAIL bound: output error %.4f LSB beyond %.2f LSB\n", output_error, kErrorLimit);
    return 1;
  }
  std::printf("PASS bound: every phase within %.2f LSB\n", kErrorLimit);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--bound") == 0) return bound();
  }

  Bench bench;
  bench.context = std::make_unique<VerilatedContext>();
  bench.context->commandArgs(argc, argv);
  bench.top = std::make_unique<Vkrk_nco_channel>(bench.context.get());

  std::string out_dir;
  long samples = 65536;
  uint32_t offset = 0x1234567u;
  std::vector<uint32_t> frequencies;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--out" && i + 1 < argc) {
      out_dir = argv[++i];
    } else if (arg == "--samples" && i + 1 < argc) {
      samples = std::strtol(argv[++i], nullptr, 0);
    } else if (arg == "--offset" && i + 1 < argc) {
      offset = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    } else if (arg == "--freq" && i + 1 < argc) {
      frequencies.push_back(static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0)));
    }
  }
  if (out_dir.empty() || frequencies.empty() || samples <= 0) {
    std::printf("FAIL usage: --out DIR --freq WORD [--freq WORD ...]\n");
    return 1;
  }

  // Reset from random state
  auto& top = bench.top;
  top->rst_ni = 0;
  top->load_i = 0;
  top->offset_i = offset;
  bench.set_frequency(0);
  for (int i = 0; i < 5; ++i) bench.step();
  top->rst_ni = 1;
  bench.step();

  long failures = 0;
  for (uint32_t frequency : frequencies) {
    // Program the frequency, then load in one cycle
    bench.set_frequency(frequency);
    bench.step();
    top->load_i = 1;
    bench.step();
    top->load_i = 0;
    for (int i = 1; i < kChannelLatency; ++i) bench.step();

    // Capture lanes in time order, compare with the exact value and the model
    std::vector<int32_t> sine(samples);
    std::vector<int32_t> cosine(samples);
    double worst_sin = 0.0;
    double worst_cos = 0.0;
    long misses = 0;
    long mismatches = 0;
    for (long index = 0; index < samples;) {
      top->clk_i = 0;
      top->eval();
      long cycle_index = index / kLanes;
      for (int lane = 0; lane < kLanes && index < samples; ++lane, ++index) {
        uint32_t phase = offset + static_cast<uint32_t>(cycle_index * kLanes + lane) * frequency;
        int32_t sin_value = bench.lane_value(top->sin_o.data(), lane);
        int32_t cos_value = bench.lane_value(top->cos_o.data(), lane);
        double sin_error = std::fabs(sin_value - nco_model::exact_sin(phase));
        double cos_error = std::fabs(cos_value - nco_model::exact_cos(phase));
        worst_sin = std::max(worst_sin, sin_error);
        worst_cos = std::max(worst_cos, cos_error);
        if (std::max(sin_error, cos_error) > nco_model::kErrorLimit && misses++ < 5) {
          std::printf("FAIL frequency 0x%08x sample %ld phase 0x%08x: sin %d cos %d, exact %.3f %.3f\n",
                      frequency, index, phase, sin_value, cos_value, nco_model::exact_sin(phase),
                      nco_model::exact_cos(phase));
        }
        nco_model::Value model = nco_model::sincos(phase);
        if ((sin_value != model.sin || cos_value != model.cos) && mismatches++ < 5) {
          std::printf("FAIL frequency 0x%08x sample %ld phase 0x%08x: sin %d cos %d, model %d %d\n",
                      frequency, index, phase, sin_value, cos_value, model.sin, model.cos);
        }
        sine[index] = sin_value;
        cosine[index] = cos_value;
      }
      bench.step();
    }
    failures += misses + mismatches;

    // Write sine then cosine as little-endian 32-bit words
    char name[64];
    std::snprintf(name, sizeof(name), "/nco_%08x.bin", frequency);
    std::string path = out_dir + name;
    FILE* file = std::fopen(path.c_str(), "wb");
    if (file == nullptr) {
      std::printf("FAIL cannot write %s\n", path.c_str());
      return 1;
    }
    std::fwrite(sine.data(), sizeof(int32_t), sine.size(), file);
    std::fwrite(cosine.data(), sizeof(int32_t), cosine.size(), file);
    std::fclose(file);
    std::printf("captured frequency 0x%08x: %ld samples, largest error sin %.3f cos %.3f LSB, "
                "%ld beyond %.2f LSB, %ld unlike the model\n",
                frequency, samples, worst_sin, worst_cos, misses, nco_model::kErrorLimit,
                mismatches);
    std::fflush(stdout);
  }

  top->final();

  // Write coverage only when the run names a file, as the test rules do
  if (std::strlen(bench.context->commandArgsPlusMatch("verilator+coverage+file+")) > 0) {
    bench.context->coveragep()->write();
  }

  if (failures != 0) {
    std::printf("FAIL %ld samples beyond %.2f LSB of the exact value or unlike the model\n",
                failures, nco_model::kErrorLimit);
    return 1;
  }
  std::printf("capture done after %llu cycles\n", static_cast<unsigned long long>(bench.cycle));
  return 0;
}
