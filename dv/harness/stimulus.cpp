#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace tb {

int qam_code(int order) {
  switch (order) {
    case 4: return 0;
    case 16: return 1;
    case 64: return 2;
    case 256: return 3;
    default: throw std::invalid_argument("QAM order must be 4, 16, 64 or 256");
  }
}

int qam_bits(int code) { return 2 * (code + 1); }

int layer_qam(uint32_t qam_field, int layer) { return int((qam_field >> (2 * layer)) & 3u); }

int coded_bits(const Descriptor& desc) {
  int bits = 0;
  for (uint32_t layer = 0; layer < desc.layers && layer < kMaxLayers; ++layer) {
    bits += qam_bits(layer_qam(desc.qam, int(layer)));
  }
  return bits;
}

// beats of one element on the 512-bit load bus, two 256-bit words a beat
int load_beats(int layers) {
  static constexpr std::array<int, kMaxLayers + 1> beats = {0, 2, 2, 3, 3, 4, 5, 6, 7};
  return beats[size_t(std::clamp(layers, 0, kMaxLayers))];
}

uint32_t noise_code(double snr_db) {
  double variance = std::pow(10.0, -snr_db / 10.0);
  double code = std::floor(variance * 4194304.0 + 0.5);
  if (code < 1.0) code = 1.0;
  if (code > 268435455.0) code = 268435455.0;
  return uint32_t(code);
}

// round half away from zero, then saturate to 16 bits
int16_t sample_code(double value) {
  double scaled = value * 2048.0;
  double rounded = scaled < 0 ? -std::floor(-scaled + 0.5) : std::floor(scaled + 0.5);
  if (rounded > 32767.0) rounded = 32767.0;
  if (rounded < -32768.0) rounded = -32768.0;
  return int16_t(rounded);
}

// four codes a natural-log unit, ties away from zero, saturated to the byte
int8_t apri_code(double llr) {
  double scaled = 4.0 * llr;
  double rounded = scaled < 0 ? -std::floor(-scaled + 0.5) : std::floor(scaled + 0.5);
  return int8_t(std::clamp(rounded, -128.0, 127.0));
}

// 38.211 5.1 mapping of one layer, bits b0 first
std::array<double, 2> qam_symbol(int order, const uint8_t* bits) {
  auto sign = [&](int index) { return 1.0 - 2.0 * bits[index]; };
  switch (order) {
    case 4: {
      double norm = 1.0 / std::sqrt(2.0);
      return {sign(0) * norm, sign(1) * norm};
    }
    case 16: {
      double norm = 1.0 / std::sqrt(10.0);
      return {sign(0) * (2 - sign(2)) * norm, sign(1) * (2 - sign(3)) * norm};
    }
    case 64: {
      double norm = 1.0 / std::sqrt(42.0);
      return {sign(0) * (4 - sign(2) * (2 - sign(4))) * norm,
              sign(1) * (4 - sign(3) * (2 - sign(5))) * norm};
    }
    default: {
      double norm = 1.0 / std::sqrt(170.0);
      return {sign(0) * (8 - sign(2) * (4 - sign(4) * (2 - sign(6)))) * norm,
              sign(1) * (8 - sign(3) * (4 - sign(5) * (2 - sign(7)))) * norm};
    }
  }
}

double Generator::gauss(double variance) {
  return std::normal_distribution<double>(0.0, std::sqrt(variance))(rng_);
}

std::vector<std::array<double, 2>> Generator::draw_channel(int layers, ChannelKind kind) {
  std::vector<std::array<double, 2>> column_major(static_cast<size_t>(kPorts * layers));
  for (int column = 0; column < layers; ++column) {
    for (int row = 0; row < kPorts; ++row) {
      auto& entry = column_major[size_t(column) * kPorts + row];
      bool copy = (kind == ChannelKind::rank_one && column > 0) ||
                  (kind == ChannelKind::identical_columns && column == 1);
      if (kind == ChannelKind::zero) {
        entry = {0.0, 0.0};
      } else if (copy) {
        entry = column_major[row];
      } else {
        entry = {gauss(0.5), gauss(0.5)};
      }
    }
  }
  return column_major;
}

JobData Generator::make(const Descriptor& desc, const ChannelSpec& spec) {
  JobData data;
  int layers = int(desc.layers);
  if (layers < 1 || layers > kMaxLayers || desc.elems == 0) return data;
  uint32_t group = desc.group ? desc.group : desc.elems;
  uint32_t groups = (desc.elems + group - 1) / group;
  double variance = std::pow(10.0, -spec.snr_db / 10.0);

  std::vector<std::vector<std::array<double, 2>>> quantized(groups);
  for (uint32_t index = 0; index < groups; ++index) {
    auto values = draw_channel(layers, spec.channel);
    std::vector<Cplx16> codes(values.size());
    quantized[index].resize(values.size());
    for (size_t entry = 0; entry < values.size(); ++entry) {
      codes[entry] = {sample_code(values[entry][0]), sample_code(values[entry][1])};
      quantized[index][entry] = {codes[entry][0] / 2048.0, codes[entry][1] / 2048.0};
    }
    data.channel.push_back(std::move(codes));
  }

  int total_bits = coded_bits(desc);
  for (uint32_t element = 0; element < desc.elems; ++element) {
    const auto& channel = quantized[element / group];
    std::vector<uint8_t> bits(static_cast<size_t>(total_bits));
    for (auto& bit : bits) bit = uint8_t(rng_() & 1u);

    std::vector<std::array<double, 2>> symbols(static_cast<size_t>(layers));
    int offset = 0;
    for (int layer = 0; layer < layers; ++layer) {
      int code = layer_qam(desc.qam, layer);
      int order = 1 << qam_bits(code);
      if (spec.vector == VectorKind::boundary) {
        // midpoint between two neighbouring amplitudes in each dimension
        std::array<double, 2> upper = qam_symbol(order, &bits[size_t(offset)]);
        std::vector<uint8_t> flipped(bits.begin() + offset, bits.begin() + offset + qam_bits(code));
        flipped[flipped.size() - 2] ^= 1u;
        flipped[flipped.size() - 1] ^= 1u;
        std::array<double, 2> lower = qam_symbol(order, flipped.data());
        symbols[size_t(layer)] = {(upper[0] + lower[0]) / 2, (upper[1] + lower[1]) / 2};
      } else {
        symbols[size_t(layer)] = qam_symbol(order, &bits[size_t(offset)]);
      }
      offset += qam_bits(code);
    }

    std::vector<Cplx16> received(static_cast<size_t>(kPorts));
    for (int row = 0; row < kPorts; ++row) {
      double re = 0.0;
      double im = 0.0;
      if (spec.vector != VectorKind::zero) {
        for (int layer = 0; layer < layers; ++layer) {
          const auto& h = channel[size_t(layer) * kPorts + row];
          const auto& x = symbols[size_t(layer)];
          re += h[0] * x[0] - h[1] * x[1];
          im += h[0] * x[1] + h[1] * x[0];
        }
        if (spec.vector == VectorKind::noisy) {
          re += gauss(variance / 2);
          im += gauss(variance / 2);
        }
      }
      received[size_t(row)] = {sample_code(re), sample_code(im)};
    }
    data.received.push_back(std::move(received));
    data.bits.push_back(std::move(bits));
  }
  return data;
}

void Generator::make_apri(const Descriptor& desc, ApriKind kind, JobData& data) {
  size_t bits = size_t(coded_bits(desc));
  double mu = kApriSigma * kApriSigma / 2.0;
  data.apri.assign(data.bits.size(), std::vector<int8_t>(bits, 0));
  for (size_t element = 0; element < data.bits.size(); ++element) {
    for (size_t bit = 0; bit < bits; ++bit) {
      int8_t& code = data.apri[element][bit];
      switch (kind) {
        case ApriKind::zero: break;
        case ApriKind::gaussian: {
          double sign = data.bits[element][bit] ? -1.0 : 1.0;
          code = apri_code(mu * sign + gauss(2.0 * mu));
          break;
        }
        case ApriKind::uniform: code = int8_t(int(below(256)) - 128); break;
        case ApriKind::large: {
          int magnitude = 96 + int(below(33));
          code = int8_t(below(2) ? -magnitude : std::min(magnitude, 127));
          break;
        }
      }
    }
  }
}

}  // namespace tb
