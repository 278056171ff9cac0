#pragma once

#include <cstdint>
#include <vector>

#include "link_channel.h"
#include "stimulus.h"

namespace tb {

// least squares on the pilots, then the mean over the elements of each group
class GroupEstimator {
 public:
  GroupEstimator(int layers, uint32_t group, uint32_t elements);

  // bins holds one OFDM symbol's demodulated codes, port by port over the used subcarriers
  void add_symbol(int symbol, const std::vector<Cplx16>& bins);

  int nearest_pilot(int layer, int position) const {
    return nearest_[size_t(layer) * kDataPerSymbol + size_t(position)];
  }
  Complex estimate(uint32_t group, int port, int layer) const;
  std::vector<std::vector<Cplx16>> codes() const;

 private:
  int layers_;
  uint32_t group_;
  uint32_t elements_;
  std::vector<int> nearest_;
  std::vector<Complex> sum_;
  std::vector<uint32_t> count_;
};

}  // namespace tb
