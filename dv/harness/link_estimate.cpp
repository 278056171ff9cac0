#include "link_estimate.h"

#include <cmath>
#include <cstdlib>
#include <stdexcept>

namespace tb {

GroupEstimator::GroupEstimator(int layers, uint32_t group, uint32_t elements)
    : layers_(layers), group_(group), elements_(elements) {
  if (layers < 1 || layers > kMaxLayers || group == 0) throw std::invalid_argument("bad estimator shape");
  uint32_t groups = (elements + group - 1) / group;
  sum_.assign(size_t(groups) * size_t(layers) * kPorts, Complex(0.0, 0.0));
  count_.assign(groups, 0);

  // pilot p carries layer p mod layers, and ties go to the lower subcarrier
  nearest_.assign(size_t(layers) * kDataPerSymbol, 0);
  for (int layer = 0; layer < layers; ++layer) {
    for (int position = 0; position < kDataPerSymbol; ++position) {
      int best = -1;
      int best_distance = 0;
      for (int pilot = layer; pilot < kPilotsPerSymbol; pilot += layers) {
        int distance = std::abs(pilot_subcarrier(pilot) - data_subcarrier(position));
        if (best < 0 || distance < best_distance) {
          best = pilot;
          best_distance = distance;
        }
      }
      nearest_[size_t(layer) * kDataPerSymbol + size_t(position)] = best;
    }
  }
}

void GroupEstimator::add_symbol(int symbol, const std::vector<Cplx16>& bins) {
  double amplitude = std::sqrt(double(layers_));
  std::vector<Complex> least_squares(size_t(kPilotsPerSymbol) * kPorts);
  for (int pilot = 0; pilot < kPilotsPerSymbol; ++pilot) {
    Complex reference = std::conj(pilot_symbol(symbol, pilot)) / amplitude;
    for (int port = 0; port < kPorts; ++port) {
      const Cplx16& code = bins[size_t(port) * kUsedSubcarriers + size_t(pilot_subcarrier(pilot))];
      least_squares[size_t(pilot) * kPorts + size_t(port)] = Complex(code[0], code[1]) / 2048.0 * reference;
    }
  }

  uint64_t first = uint64_t(symbol) * kDataPerSymbol;
  for (uint64_t element = first; element < first + kDataPerSymbol && element < elements_; ++element) {
    uint32_t group = uint32_t(element / group_);
    for (int layer = 0; layer < layers_; ++layer) {
      const Complex* pilot = &least_squares[size_t(nearest_pilot(layer, data_position(element))) * kPorts];
      Complex* sum = &sum_[(size_t(group) * size_t(layers_) + size_t(layer)) * kPorts];
      for (int port = 0; port < kPorts; ++port) sum[port] += pilot[port];
    }
    ++count_[group];
  }
}

Complex GroupEstimator::estimate(uint32_t group, int port, int layer) const {
  if (count_[group] == 0) return {0.0, 0.0};
  return sum_[(size_t(group) * size_t(layers_) + size_t(layer)) * kPorts + size_t(port)] / double(count_[group]);
}

std::vector<std::vector<Cplx16>> GroupEstimator::codes() const {
  std::vector<std::vector<Cplx16>> matrices;
  for (uint32_t group = 0; group < count_.size(); ++group) {
    std::vector<Cplx16> matrix(size_t(layers_) * kPorts);
    for (int layer = 0; layer < layers_; ++layer) {
      for (int port = 0; port < kPorts; ++port) {
        Complex value = estimate(group, port, layer);
        matrix[size_t(layer) * kPorts + size_t(port)] = {sample_code(value.real()), sample_code(value.imag())};
      }
    }
    matrices.push_back(std::move(matrix));
  }
  return matrices;
}

}  // namespace tb
