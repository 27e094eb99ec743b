// NCO channel capture for the SFDR test
//
// usage: Vkrk_nco_channel [+verilator+...] --out DIR [--samples N]
//        [--offset WORD] --freq WORD [--freq WORD ...]

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vkrk_nco_channel.h"
#include "tb_bits.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

constexpr int kLanes = 6;
constexpr int kPhaseWidth = 32;
constexpr int kSincosWidth = 16;
constexpr int kChannelLatency = 4;
constexpr int kAmplitude = 32767;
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

  int lane_value(const uint32_t* words, int lane) const {
    return static_cast<int>(
        sign_extend(get_bits(words, lane * kSincosWidth, kSincosWidth), kSincosWidth));
  }
};

int ideal(double turns, bool sine) {
  double angle = 2.0 * M_PI * turns;
  return static_cast<int>(std::lround(kAmplitude * (sine ? std::sin(angle) : std::cos(angle))));
}

}  // namespace

int main(int argc, char** argv) {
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

    // Capture lanes in time order and compare with the rounded ideal
    std::vector<int16_t> sine(samples);
    std::vector<int16_t> cosine(samples);
    int worst = 0;
    long misses = 0;
    for (long index = 0; index < samples;) {
      top->clk_i = 0;
      top->eval();
      long cycle_index = index / kLanes;
      for (int lane = 0; lane < kLanes && index < samples; ++lane, ++index) {
        uint32_t phase = offset + static_cast<uint32_t>(cycle_index * kLanes + lane) * frequency;
        double turns = static_cast<double>(phase) / 4294967296.0;
        int sin_value = bench.lane_value(top->sin_o.data(), lane);
        int cos_value = bench.lane_value(top->cos_o.data(), lane);
        int error = std::max(std::abs(sin_value - ideal(turns, true)),
                             std::abs(cos_value - ideal(turns, false)));
        worst = std::max(worst, error);
        if (error > 1 && misses++ < 5) {
          std::printf("FAIL frequency 0x%08x sample %ld phase 0x%08x: sin %d cos %d, ideal %d %d\n",
                      frequency, index, phase, sin_value, cos_value, ideal(turns, true),
                      ideal(turns, false));
        }
        sine[index] = static_cast<int16_t>(sin_value);
        cosine[index] = static_cast<int16_t>(cos_value);
      }
      bench.step();
    }
    failures += misses;

    // Write sine then cosine as little-endian 16-bit words
    char name[64];
    std::snprintf(name, sizeof(name), "/nco_%08x.bin", frequency);
    std::string path = out_dir + name;
    FILE* file = std::fopen(path.c_str(), "wb");
    if (file == nullptr) {
      std::printf("FAIL cannot write %s\n", path.c_str());
      return 1;
    }
    std::fwrite(sine.data(), sizeof(int16_t), sine.size(), file);
    std::fwrite(cosine.data(), sizeof(int16_t), cosine.size(), file);
    std::fclose(file);
    std::printf("captured frequency 0x%08x: %ld samples, largest error %d LSB, %ld beyond 1 LSB\n",
                frequency, samples, worst, misses);
  }

  top->final();

  // Write coverage only when the run names a file, as the test rules do
  if (std::strlen(bench.context->commandArgsPlusMatch("verilator+coverage+file+")) > 0) {
    bench.context->coveragep()->write();
  }

  if (failures != 0) {
    std::printf("FAIL %ld samples beyond 1 LSB of the rounded ideal\n", failures);
    return 1;
  }
  std::printf("capture done after %llu cycles\n", static_cast<unsigned long long>(bench.cycle));
  return 0;
}
