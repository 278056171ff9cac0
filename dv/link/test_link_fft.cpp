#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "link_fft.h"

using tb::Cplx16;
using tb::FixedFft;

namespace {

constexpr double kRoundingMargin = 1.0;
constexpr double kRmsMargin = 1.2;
constexpr double kMeanError = 0.05;

int failures = 0;

// error model of the stated arithmetic at one size: every twiddle product that is not by 1 or -j
// rounds once, every twiddle carries its own rounding error, and the output rounds once
struct ErrorModel {
  int size = 0;
  int shift = 0;
  double products = 0.0;
  double twiddled_stages = 0.0;

  ErrorModel(int log2_size, int output_shift) : size(1 << log2_size), shift(output_shift) {
    for (int half = 1; half < size; half *= 2) {
      int trivial = 0;
      for (int offset = 0; offset < half; ++offset) {
        int exponent = offset * (size / (2 * half));
        if (exponent == 0 || exponent == size / 4) ++trivial;
      }
      double fraction = double(half - trivial) / half;
      products += fraction * double(size / (2 * half));
      twiddled_stages += fraction;
    }
  }

  double rounding_power() const {
    return products / (12.0 * std::ldexp(1.0, 2 * shift)) + (shift ? 1.0 / 12.0 : 0.0);
  }
  double twiddle_power(double output_power) const {
    return twiddled_stages / 6.0 * std::ldexp(1.0, -2 * (FixedFft::kTwiddleBits + 1)) * output_power;
  }
  double rms_bound(double output_power) const {
    return kRmsMargin * std::sqrt(rounding_power() + twiddle_power(output_power));
  }
  // the final rounding, a margin for the product roundings, and the whole expected twiddle
  // error energy of the transform in one component
  double max_bound(double output_power) const {
    return 0.5 + kRoundingMargin + std::sqrt(2.0 * size * twiddle_power(output_power));
  }
};

struct Tally {
  double worst = 0.0;
  double worst_bound = 0.0;
  bool over = false;
  double squares = 0.0;
  double sum = 0.0;
  double power = 0.0;
  uint64_t count = 0;
  uint64_t saturations = 0;
  uint64_t clear_over = 0;
  uint64_t near_over = 0;
};

// direct DFT in long double, scaled by 2^-shift
void reference(const std::vector<Cplx16>& input, int shift, std::vector<long double>& out) {
  size_t size = input.size();
  const long double pi = std::acos(-1.0L);
  std::vector<long double> cosine(size);
  std::vector<long double> sine(size);
  for (size_t m = 0; m < size; ++m) {
    cosine[m] = std::cos(-2.0L * pi * (long double)m / (long double)size);
    sine[m] = std::sin(-2.0L * pi * (long double)m / (long double)size);
  }
  out.assign(2 * size, 0.0L);
  for (size_t k = 0; k < size; ++k) {
    long double re = 0.0L;
    long double im = 0.0L;
    for (size_t n = 0; n < size; ++n) {
      size_t m = (k * n) % size;
      re += input[n][0] * cosine[m] - input[n][1] * sine[m];
      im += input[n][0] * sine[m] + input[n][1] * cosine[m];
    }
    out[2 * k] = std::ldexp(re, -shift);
    out[2 * k + 1] = std::ldexp(im, -shift);
  }
}

void compare(const FixedFft& fft, const ErrorModel& model, const std::vector<Cplx16>& input, Tally& tally) {
  std::vector<Cplx16> output(input.size());
  tally.saturations += uint64_t(fft.transform(input.data(), output.data()));
  std::vector<long double> expected;
  reference(input, fft.output_shift(), expected);

  double power = 0.0;
  for (long double exact : expected) power += double(exact * exact);
  power /= double(expected.size());
  double bound = model.max_bound(power);
  tally.power += power * double(expected.size());

  for (size_t index = 0; index < expected.size(); ++index) {
    long double exact = expected[index];
    long double held = std::clamp(exact, -32768.0L, 32767.0L);
    double error = double(output[index / 2][index % 2] - held);
    if (std::fabs(error) > bound) tally.over = true;
    if (std::fabs(error) >= tally.worst) {
      tally.worst = std::fabs(error);
      tally.worst_bound = bound;
    }
    tally.squares += error * error;
    tally.sum += error;
    ++tally.count;
    if (exact > 32767.0L + bound || exact < -32768.0L - bound) ++tally.clear_over;
    if (exact > 32767.0L - bound || exact < -32768.0L + bound) ++tally.near_over;
  }
}

void judge(const ErrorModel& model, const std::string& name, const Tally& tally) {
  double rms = std::sqrt(tally.squares / double(tally.count));
  double rms_bound = model.rms_bound(tally.power / double(tally.count));
  double mean = tally.sum / double(tally.count);
  bool saturations_ok = tally.saturations >= tally.clear_over && tally.saturations <= tally.near_over;
  bool ok = !tally.over && rms <= rms_bound && std::fabs(mean) <= kMeanError && saturations_ok;
  std::printf("%s N=%-5d %-18s max %.3f of %.3f  rms %.3f of %.3f  mean %+.4f  saturated %llu (%llu to %llu)\n",
              ok ? "ok  " : "FAIL", model.size, name.c_str(), tally.worst, tally.worst_bound, rms, rms_bound,
              mean, (unsigned long long)tally.saturations, (unsigned long long)tally.clear_over,
              (unsigned long long)tally.near_over);
  if (!ok) ++failures;
}

int16_t code(double value) { return int16_t(std::clamp(std::lround(value), -32768L, 32767L)); }

}  // namespace

int main() {
  std::mt19937_64 rng(20261221);
  const double pi = std::acos(-1.0);

  // unitary sizes, and the link's 2,048 points at a shift of 6
  for (auto [log2_size, shift] : {std::pair{4, 2}, {6, 3}, {8, 4}, {10, 5}, {11, 6}}) {
    int size = 1 << log2_size;
    FixedFft fft(log2_size, shift);
    ErrorModel model(log2_size, shift);
    // at least 4,096 components a class, so the mean error is measured to a few thousandths
    int trials = std::max(2, 4096 / (2 * size));
    std::uniform_int_distribution<int> full(-32768, 32767);
    std::uniform_int_distribution<int> small(-2, 2);
    std::uniform_int_distribution<int> bin(0, size - 1);
    // 8 layers at the link's time-domain gain
    std::normal_distribution<double> normal(0.0, 4433.0);

    using Source = std::function<Cplx16(int)>;
    std::vector<std::pair<std::string, std::function<Source()>>> classes = {
        {"full-scale random", [&] { return Source([&](int) { return Cplx16{int16_t(full(rng)), int16_t(full(rng))}; }); }},
        {"full-scale tone", [&] {
           int frequency = bin(rng);
           return Source([=](int n) {
             double angle = 2.0 * pi * double((frequency * n) % size) / size;
             return Cplx16{code(32767.0 * std::cos(angle)), code(32767.0 * std::sin(angle))};
           });
         }},
        {"alternating", [&] { return Source([](int n) { return Cplx16{int16_t(n % 2 ? -32768 : 32767), int16_t(n % 2 ? 32767 : -32768)}; }); }},
        {"full-scale impulse", [&] {
           int at = bin(rng);
           return Source([=](int n) { return n == at ? Cplx16{-32768, 32767} : Cplx16{0, 0}; });
         }},
        {"link level", [&] { return Source([&](int) { return Cplx16{code(normal(rng)), code(normal(rng))}; }); }},
        {"near zero", [&] { return Source([&](int) { return Cplx16{int16_t(small(rng)), int16_t(small(rng))}; }); }},
        {"zero", [&] { return Source([](int) { return Cplx16{0, 0}; }); }},
    };

    for (auto& [name, make_source] : classes) {
      Tally tally;
      for (int trial = 0; trial < trials; ++trial) {
        Source source = make_source();
        std::vector<Cplx16> input(static_cast<size_t>(size));
        for (int n = 0; n < size; ++n) input[size_t(n)] = source(n);
        compare(fft, model, input, tally);
      }
      judge(model, name, tally);
    }
  }

  std::printf("%s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
