#include "link_fft.h"

#include <cmath>
#include <stdexcept>

namespace tb {

namespace {

// round half away from zero
int64_t round_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  int64_t half = int64_t(1) << (shift - 1);
  return value < 0 ? -((half - value) >> shift) : (value + half) >> shift;
}

int16_t saturate(int64_t value, int& saturations) {
  if (value > 32767) {
    ++saturations;
    return 32767;
  }
  if (value < -32768) {
    ++saturations;
    return -32768;
  }
  return int16_t(value);
}

}  // namespace

FixedFft::FixedFft(int log2_size, int output_shift)
    : log2_size_(log2_size), output_shift_(output_shift) {
  if (log2_size < 1 || log2_size > 16 || output_shift < 0 || output_shift > 16) {
    throw std::invalid_argument("FFT size or output shift out of range");
  }
  int size = 1 << log2_size;
  double scale = double(1 << kTwiddleBits);
  const double pi = std::acos(-1.0);
  for (int k = 0; k < size / 2; ++k) {
    double angle = -2.0 * pi * k / size;
    twiddle_.push_back({int32_t(std::lround(std::cos(angle) * scale)),
                        int32_t(std::lround(std::sin(angle) * scale))});
  }
  reversed_.resize(size_t(size));
  for (int index = 0; index < size; ++index) {
    uint32_t reversed = 0;
    for (int bit = 0; bit < log2_size; ++bit) reversed |= ((uint32_t(index) >> bit) & 1u) << (log2_size - 1 - bit);
    reversed_[size_t(index)] = reversed;
  }
}

int FixedFft::transform(const Cplx16* input, Cplx16* output) const {
  int size = 1 << log2_size_;
  std::vector<std::array<int64_t, 2>> data(static_cast<size_t>(size));
  for (int index = 0; index < size; ++index) {
    const Cplx16& sample = input[reversed_[size_t(index)]];
    data[size_t(index)] = {sample[0], sample[1]};
  }

  for (int half = 1; half < size; half *= 2) {
    int stride = size / (2 * half);
    for (int start = 0; start < size; start += 2 * half) {
      for (int offset = 0; offset < half; ++offset) {
        const auto& w = twiddle_[size_t(offset * stride)];
        auto& a = data[size_t(start + offset)];
        auto& b = data[size_t(start + offset + half)];
        int64_t product_re = round_shift(b[0] * w[0] - b[1] * w[1], kTwiddleBits);
        int64_t product_im = round_shift(b[0] * w[1] + b[1] * w[0], kTwiddleBits);
        b = {a[0] - product_re, a[1] - product_im};
        a = {a[0] + product_re, a[1] + product_im};
      }
    }
  }

  int saturations = 0;
  for (int index = 0; index < size; ++index) {
    output[index] = {saturate(round_shift(data[size_t(index)][0], output_shift_), saturations),
                     saturate(round_shift(data[size_t(index)][1], output_shift_), saturations)};
  }
  return saturations;
}

}  // namespace tb
