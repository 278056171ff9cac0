#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "stimulus.h"

namespace tb {

// radix-2 decimation-in-time FFT on 16-bit codes with 18-bit twiddles and unscaled stages
class FixedFft {
 public:
  static constexpr int kTwiddleBits = 16;

  FixedFft(int log2_size, int output_shift);

  int size() const { return 1 << log2_size_; }
  int output_shift() const { return output_shift_; }
  const std::vector<std::array<int32_t, 2>>& twiddles() const { return twiddle_; }

  // returns the number of output components that saturated
  int transform(const Cplx16* input, Cplx16* output) const;

 private:
  int log2_size_;
  int output_shift_;
  std::vector<std::array<int32_t, 2>> twiddle_;
  std::vector<uint32_t> reversed_;
};

}  // namespace tb
