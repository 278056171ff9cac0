#include "link_source.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "link_estimate.h"
#include "link_fft.h"

namespace tb {

namespace {

// round half away from zero, then saturate to 16 bits
int16_t time_code(double value, uint64_t& saturations) {
  double scaled = std::round(value * kTimeGain);
  if (scaled > 32767.0 || scaled < -32768.0) {
    ++saturations;
    return int16_t(scaled > 0 ? 32767 : -32768);
  }
  return int16_t(scaled);
}

}  // namespace

LinkSource::LinkSource(const LinkProfile& profile, uint64_t seed) : profile_(profile), rng_(seed) {}

double LinkSource::snr_db() const {
  return profile_.rank_deficient ? std::min(profile_.snr_db, kRankDeficientSnrDb) : profile_.snr_db;
}

uint32_t LinkSource::noise(const Descriptor&) const { return noise_code(snr_db()); }

Complex LinkSource::true_channel(uint32_t element, int port, int layer) const {
  if (!channel_) return {0.0, 0.0};
  return channel_->response(port, layer, data_subcarrier(data_position(element)));
}

JobData LinkSource::make(const Descriptor& desc, const std::vector<std::vector<uint8_t>>& bits) {
  JobData data;
  int layers = int(desc.layers);
  if (layers < 1 || layers > kMaxLayers) throw std::invalid_argument("link source: layers out of range");
  if (desc.elems == 0 || bits.size() != desc.elems) throw std::invalid_argument("link source: one bit vector per element");
  int total_bits = coded_bits(desc);
  for (const auto& element : bits) {
    if (element.size() != size_t(total_bits)) throw std::invalid_argument("link source: wrong coded bit count");
  }
  uint32_t group = desc.group ? desc.group : desc.elems;
  uint32_t symbols = (desc.elems + kDataPerSymbol - 1) / kDataPerSymbol;

  channel_ = std::make_unique<TapChannel>(layers, profile_.rank_deficient, rng_);
  GroupEstimator estimator(layers, group, desc.elems);
  FixedFft fft(kFftLog2, kFftShift);
  double deviation = std::sqrt(std::pow(10.0, -snr_db() / 10.0) / 2.0);
  std::normal_distribution<double> normal(0.0, deviation);
  double pilot_amplitude = std::sqrt(double(layers));

  std::vector<int> orders(static_cast<size_t>(layers));
  for (int layer = 0; layer < layers; ++layer) orders[size_t(layer)] = 1 << qam_bits(layer_qam(desc.qam, layer));

  std::vector<Complex> grid(size_t(layers) * kUsedSubcarriers);
  std::vector<uint8_t> filler(static_cast<size_t>(total_bits));
  // each layer's transmitted samples keep the last samples of the symbol before, so that the
  // taps reach back into it
  int history = longest_delay();
  int extended = kCyclicPrefix + kFftSize;
  const auto& profile = delay_profile();
  std::vector<Complex> transmitted(size_t(layers) * size_t(history + extended), Complex(0.0, 0.0));
  std::vector<Complex> time(kFftSize);
  std::vector<Cplx16> samples(static_cast<size_t>(extended));
  std::vector<Cplx16> spectrum(kFftSize);
  std::vector<Cplx16> bins(size_t(kPorts) * kUsedSubcarriers);

  for (uint32_t symbol = 0; symbol < symbols; ++symbol) {
    // pilots and data per layer
    std::fill(grid.begin(), grid.end(), Complex(0.0, 0.0));
    for (int pilot = 0; pilot < kPilotsPerSymbol; ++pilot) {
      grid[size_t(pilot % layers) * kUsedSubcarriers + size_t(pilot_subcarrier(pilot))] =
          pilot_amplitude * pilot_symbol(int(symbol), pilot);
    }
    for (int index = 0; index < kDataPerSymbol; ++index) {
      uint64_t element = uint64_t(symbol) * kDataPerSymbol + uint64_t(index);
      const uint8_t* source = filler.data();
      if (element < desc.elems) {
        source = bits[size_t(element)].data();
      } else {
        for (auto& bit : filler) bit = uint8_t(rng_() & 1u);
      }
      for (int layer = 0; layer < layers; ++layer) {
        auto value = qam_symbol(orders[size_t(layer)], source);
        grid[size_t(layer) * kUsedSubcarriers + size_t(data_subcarrier(data_position(element)))] = {value[0], value[1]};
        source += qam_bits(layer_qam(desc.qam, layer));
      }
    }

    // OFDM modulation with cyclic prefix per layer
    for (int layer = 0; layer < layers; ++layer) {
      std::fill(time.begin(), time.end(), Complex(0.0, 0.0));
      for (int used = 0; used < kUsedSubcarriers; ++used) {
        time[size_t(used_bin(used))] = grid[size_t(layer) * kUsedSubcarriers + size_t(used)];
      }
      inverse_fft(time);
      Complex* stream = &transmitted[size_t(layer) * size_t(history + extended)];
      std::copy(stream + extended, stream + extended + history, stream);
      for (int index = 0; index < extended; ++index) {
        stream[history + index] = time[size_t((index - kCyclicPrefix + kFftSize) % kFftSize)];
      }
    }

    // tap channel, noise and the receiver's FFT per port
    for (int port = 0; port < kPorts; ++port) {
      for (int index = 0; index < extended; ++index) {
        Complex value = 0.0;
        for (int layer = 0; layer < layers; ++layer) {
          const Complex* stream = &transmitted[size_t(layer) * size_t(history + extended) + size_t(history + index)];
          const Complex* taps = channel_->taps(port, layer);
          for (size_t tap = 0; tap < profile.size(); ++tap) value += taps[tap] * stream[-profile[tap].delay];
        }
        samples[size_t(index)] = {time_code(value.real() + normal(rng_), input_saturations_),
                                  time_code(value.imag() + normal(rng_), input_saturations_)};
      }

      output_saturations_ += uint64_t(fft.transform(&samples[kCyclicPrefix], spectrum.data()));
      for (int used = 0; used < kUsedSubcarriers; ++used) {
        bins[size_t(port) * kUsedSubcarriers + size_t(used)] = spectrum[size_t(used_bin(used))];
      }
    }

    estimator.add_symbol(int(symbol), bins);
    for (int index = 0; index < kDataPerSymbol; ++index) {
      uint64_t element = uint64_t(symbol) * kDataPerSymbol + uint64_t(index);
      if (element >= desc.elems) break;
      std::vector<Cplx16> received(static_cast<size_t>(kPorts));
      for (int port = 0; port < kPorts; ++port) {
        received[size_t(port)] = bins[size_t(port) * kUsedSubcarriers + size_t(data_subcarrier(data_position(element)))];
      }
      data.received.push_back(std::move(received));
    }
  }

  data.channel = estimator.codes();
  data.bits = bits;
  return data;
}

}  // namespace tb
