#include "link_float.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <limits>
#include <stdexcept>

namespace tb {

namespace {

using Complex = std::complex<double>;

constexpr double kNormalization = 0.75;
constexpr double kSampleScale = 2048.0;
constexpr double kNoiseScale = 4194304.0;

struct LayerPoints {
  int bits = 0;
  std::vector<Complex> points;
  std::vector<std::vector<uint8_t>> labels;
};

LayerPoints layer_points(int order_bits) {
  LayerPoints layer;
  layer.bits = order_bits;
  int order = 1 << order_bits;
  for (int index = 0; index < order; ++index) {
    std::vector<uint8_t> label(static_cast<size_t>(order_bits));
    for (int bit = 0; bit < order_bits; ++bit) label[size_t(bit)] = uint8_t((index >> (order_bits - 1 - bit)) & 1);
    auto symbol = qam_symbol(order, label.data());
    layer.points.emplace_back(symbol[0], symbol[1]);
    layer.labels.push_back(std::move(label));
  }
  return layer;
}

Complex code_value(const Cplx16& code) { return {code[0] / kSampleScale, code[1] / kSampleScale}; }

// depth-first over every hypothesis, the metric less |y|^2 built up one layer at a time
struct Search {
  int layers = 0;
  std::vector<LayerPoints> table;
  std::vector<std::vector<Complex>> gram;
  std::vector<std::vector<Complex>> pending;
  std::vector<int> chosen;
  std::vector<std::vector<double>> best;

  void descend(int depth, double metric) {
    if (depth == layers) {
      for (int layer = 0; layer < layers; ++layer) {
        double& entry = best[size_t(layer)][size_t(chosen[size_t(layer)])];
        entry = std::min(entry, metric);
      }
      return;
    }
    const auto& points = table[size_t(depth)].points;
    const Complex offset = pending[size_t(depth)][size_t(depth)];
    double self = gram[size_t(depth)][size_t(depth)].real();
    for (size_t index = 0; index < points.size(); ++index) {
      const Complex& symbol = points[index];
      double increment = self * std::norm(symbol) + 2.0 * (std::conj(symbol) * offset).real();
      chosen[size_t(depth)] = int(index);
      if (depth + 1 < layers) {
        auto& next = pending[size_t(depth + 1)];
        const auto& now = pending[size_t(depth)];
        for (int layer = depth + 1; layer < layers; ++layer) {
          next[size_t(layer)] = now[size_t(layer)] + gram[size_t(layer)][size_t(depth)] * symbol;
        }
      }
      descend(depth + 1, metric + increment);
    }
  }
};

}  // namespace

void min_sum_row(const double* in, int count, double* out) {
  double least = std::numeric_limits<double>::infinity();
  double second = least;
  int at = -1;
  bool negative = false;
  for (int index = 0; index < count; ++index) {
    double magnitude = std::fabs(in[index]);
    negative ^= in[index] < 0;
    if (magnitude < least) {
      second = least;
      least = magnitude;
      at = index;
    } else if (magnitude < second) {
      second = magnitude;
    }
  }
  for (int index = 0; index < count; ++index) {
    double magnitude = kNormalization * (index == at ? second : least);
    bool sign = negative ^ (in[index] < 0);
    out[index] = sign ? -magnitude : magnitude;
  }
}

FloatLdpcDecoder::FloatLdpcDecoder(const LdpcCode& code, int max_iterations)
    : code_(code), max_iterations_(max_iterations) {}

DecodeResult FloatLdpcDecoder::decode(const std::vector<double>& llr) const {
  const auto& checks = code_.checks();
  if (int(llr.size()) != code_.n()) throw std::invalid_argument("decode needs n LLRs");
  std::vector<double> posterior(llr);
  std::vector<std::vector<double>> messages(checks.size());
  for (size_t row = 0; row < checks.size(); ++row) messages[row].assign(checks[row].size(), 0.0);

  DecodeResult result;
  result.bits.assign(llr.size(), 0);
  std::vector<double> in;
  std::vector<double> out;
  for (int iteration = 1; iteration <= max_iterations_; ++iteration) {
    for (size_t row = 0; row < checks.size(); ++row) {
      const auto& bits = checks[row];
      auto& message = messages[row];
      size_t count = bits.size();
      in.resize(count);
      out.resize(count);
      for (size_t index = 0; index < count; ++index) in[index] = posterior[size_t(bits[index])] - message[index];
      min_sum_row(in.data(), int(count), out.data());
      for (size_t index = 0; index < count; ++index) {
        message[index] = out[index];
        posterior[size_t(bits[index])] = in[index] + out[index];
      }
    }
    for (size_t bit = 0; bit < posterior.size(); ++bit) result.bits[bit] = posterior[bit] < 0;
    result.iterations = iteration;
    result.parity_ok = code_.satisfied(result.bits);
    if (result.parity_ok) break;
  }
  return result;
}

uint64_t max_log_hypotheses(const Descriptor& desc) {
  uint64_t count = 1;
  for (uint32_t layer = 0; layer < desc.layers && layer < uint32_t(kMaxLayers); ++layer) {
    count <<= qam_bits(layer_qam(desc.qam, int(layer)));
  }
  return count;
}

std::vector<double> max_log_llrs(const Descriptor& desc, const std::vector<Cplx16>& channel,
                                 const std::vector<Cplx16>& received) {
  int layers = int(desc.layers);
  if (layers < 1 || layers > kMaxLayers || channel.size() < size_t(layers * kPorts) || received.size() < size_t(kPorts)) {
    throw std::invalid_argument("max_log_llrs: bad element shape");
  }
  Search search;
  search.layers = layers;
  for (int layer = 0; layer < layers; ++layer) search.table.push_back(layer_points(qam_bits(layer_qam(desc.qam, layer))));

  // Gram matrix and matched filter of the channel codes
  search.gram.assign(size_t(layers), std::vector<Complex>(size_t(layers)));
  std::vector<Complex> matched(static_cast<size_t>(layers));
  for (int row = 0; row < kPorts; ++row) {
    Complex y = code_value(received[size_t(row)]);
    for (int first = 0; first < layers; ++first) {
      Complex h = code_value(channel[size_t(first * kPorts + row)]);
      matched[size_t(first)] += std::conj(h) * y;
      for (int second = 0; second < layers; ++second) {
        search.gram[size_t(first)][size_t(second)] += std::conj(h) * code_value(channel[size_t(second * kPorts + row)]);
      }
    }
  }

  search.pending.assign(size_t(layers), std::vector<Complex>(size_t(layers)));
  for (int layer = 0; layer < layers; ++layer) search.pending[0][size_t(layer)] = -matched[size_t(layer)];
  search.chosen.assign(size_t(layers), 0);
  for (const auto& layer : search.table) {
    search.best.emplace_back(layer.points.size(), std::numeric_limits<double>::infinity());
  }
  search.descend(0, 0.0);

  double variance = std::max(1u, desc.nvar) / kNoiseScale;
  std::vector<double> llr;
  for (int layer = 0; layer < layers; ++layer) {
    const auto& table = search.table[size_t(layer)];
    const auto& best = search.best[size_t(layer)];
    for (int bit = 0; bit < table.bits; ++bit) {
      double zero = std::numeric_limits<double>::infinity();
      double one = zero;
      for (size_t index = 0; index < best.size(); ++index) {
        double& side = table.labels[index][size_t(bit)] ? one : zero;
        side = std::min(side, best[index]);
      }
      llr.push_back((one - zero) / variance);
    }
  }
  return llr;
}

int8_t llr_byte(double llr, int clip) {
  double magnitude = std::min(double(clip), std::floor(std::fabs(llr) * 4.0 + 0.5));
  return int8_t(llr < 0 ? -magnitude : magnitude);
}

}  // namespace tb
