#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

#include "stimulus.h"

namespace tb {

using Complex = std::complex<double>;

// OFDM numerology of the link
constexpr int kFftLog2 = 11;
constexpr int kFftSize = 1 << kFftLog2;
constexpr int kFftShift = 6;
constexpr int kCyclicPrefix = 144;
constexpr int kUsedSubcarriers = 1200;
constexpr int kPilotSpacing = 4;
constexpr int kPilotsPerSymbol = kUsedSubcarriers / kPilotSpacing;
constexpr int kDataPerSymbol = kUsedSubcarriers - kPilotsPerSymbol;

// time-domain codes per unit of signal, so that the FFT output is 2^11 codes per unit
const double kTimeGain = std::ldexp(1.0, 11 + kFftShift) / std::sqrt(double(kFftSize));

int used_bin(int used);
int data_position(uint64_t element);
int data_subcarrier(int position);
inline int pilot_subcarrier(int pilot) { return pilot * kPilotSpacing; }
Complex pilot_symbol(int symbol, int pilot);

struct Tap {
  int delay;
  double power;
};

const std::vector<Tap>& delay_profile();
int longest_delay();

// taps and frequency response of every port and layer, drawn once a job
class TapChannel {
 public:
  TapChannel(int layers, bool rank_one, std::mt19937_64& rng);

  int layers() const { return layers_; }
  const Complex* taps(int port, int layer) const {
    return &taps_[(size_t(port) * size_t(layers_) + size_t(layer)) * delay_profile().size()];
  }
  Complex response(int port, int layer, int used) const {
    return response_[(size_t(port) * size_t(layers_) + size_t(layer)) * kUsedSubcarriers + size_t(used)];
  }

 private:
  int layers_;
  std::vector<Complex> taps_;
  std::vector<Complex> response_;
};

// unitary inverse DFT of a power-of-two length, in place
void inverse_fft(std::vector<Complex>& values);

}  // namespace tb
