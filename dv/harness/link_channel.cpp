#include "link_channel.h"

#include <algorithm>
#include <cmath>

namespace tb {

namespace {

const double kPi = std::acos(-1.0);

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

}  // namespace

// the lower half of the used subcarriers sits below DC and the upper half above it, and DC stays empty
int used_bin(int used) {
  int frequency = used < kUsedSubcarriers / 2 ? used - kUsedSubcarriers / 2 : used - kUsedSubcarriers / 2 + 1;
  return (frequency + kFftSize) % kFftSize;
}

// Elements fill the data subcarriers upward in even symbols and downward in odd ones, so that a
// group running into the next symbol stays at the same band edge.
int data_position(uint64_t element) {
  int index = int(element % kDataPerSymbol);
  return (element / kDataPerSymbol) % 2 ? kDataPerSymbol - 1 - index : index;
}

int data_subcarrier(int position) {
  int per_block = kPilotSpacing - 1;
  return (position / per_block) * kPilotSpacing + position % per_block + 1;
}

Complex pilot_symbol(int symbol, int pilot) {
  uint64_t bits = mix((uint64_t(uint32_t(symbol)) << 32) | uint32_t(pilot));
  double norm = 1.0 / std::sqrt(2.0);
  return {(bits & 1u) ? -norm : norm, (bits & 2u) ? -norm : norm};
}

// exponential profile, 5 dB a sample of delay, normalized to unit total power
const std::vector<Tap>& delay_profile() {
  static const std::vector<Tap> profile = [] {
    std::vector<Tap> taps;
    for (int delay : {0, 1, 2, 3, 4, 6}) taps.push_back({delay, std::pow(10.0, -0.5 * delay)});
    double total = 0.0;
    for (const auto& tap : taps) total += tap.power;
    for (auto& tap : taps) tap.power /= total;
    return taps;
  }();
  return profile;
}

int longest_delay() {
  int longest = 0;
  for (const auto& tap : delay_profile()) longest = std::max(longest, tap.delay);
  return longest;
}

TapChannel::TapChannel(int layers, bool rank_one, std::mt19937_64& rng)
    : layers_(layers),
      taps_(size_t(kPorts) * size_t(layers) * delay_profile().size()),
      response_(size_t(kPorts) * size_t(layers) * kUsedSubcarriers) {
  const auto& profile = delay_profile();
  static const std::vector<Complex> phase = [&] {
    std::vector<Complex> table;
    for (int used = 0; used < kUsedSubcarriers; ++used) {
      for (const auto& tap : profile) table.push_back(std::polar(1.0, -2.0 * kPi * used_bin(used) * tap.delay / kFftSize));
    }
    return table;
  }();
  std::normal_distribution<double> normal(0.0, 1.0);
  for (int port = 0; port < kPorts; ++port) {
    for (int layer = 0; layer < layers; ++layer) {
      Complex* taps = &taps_[(size_t(port) * size_t(layers) + size_t(layer)) * profile.size()];
      for (size_t tap = 0; tap < profile.size(); ++tap) {
        if (rank_one && layer > 0) {
          taps[tap] = taps_[size_t(port) * size_t(layers) * profile.size() + tap];
        } else {
          double deviation = std::sqrt(profile[tap].power / 2.0);
          double re = normal(rng) * deviation;
          double im = normal(rng) * deviation;
          taps[tap] = {re, im};
        }
      }
      for (int used = 0; used < kUsedSubcarriers; ++used) {
        Complex value = 0.0;
        for (size_t tap = 0; tap < profile.size(); ++tap) value += taps[tap] * phase[size_t(used) * profile.size() + tap];
        response_[(size_t(port) * size_t(layers) + size_t(layer)) * kUsedSubcarriers + size_t(used)] = value;
      }
    }
  }
}

void inverse_fft(std::vector<Complex>& values) {
  size_t size = values.size();
  for (size_t index = 1, reversed = 0; index < size; ++index) {
    size_t bit = size >> 1;
    for (; reversed & bit; bit >>= 1) reversed ^= bit;
    reversed ^= bit;
    if (index < reversed) std::swap(values[index], values[reversed]);
  }

  std::vector<Complex> twiddle(size / 2);
  for (size_t k = 0; k < size / 2; ++k) twiddle[k] = std::polar(1.0, 2.0 * kPi * double(k) / double(size));
  for (size_t half = 1; half < size; half *= 2) {
    size_t stride = size / (2 * half);
    for (size_t start = 0; start < size; start += 2 * half) {
      for (size_t offset = 0; offset < half; ++offset) {
        Complex a = values[start + offset];
        Complex b = values[start + offset + half] * twiddle[offset * stride];
        values[start + offset] = a + b;
        values[start + offset + half] = a - b;
      }
    }
  }

  double norm = 1.0 / std::sqrt(double(size));
  for (auto& value : values) value *= norm;
}

}  // namespace tb
