#pragma once

#include <cstdint>
#include <memory>
#include <random>
#include <vector>

#include "link_channel.h"
#include "stimulus.h"

namespace tb {

struct LinkProfile {
  int layers = 4;
  int qam = 16;
  double snr_db = 10.0;
  uint32_t group = 64;
  bool rank_deficient = false;
};

class LinkSource {
 public:
  // the rank-deficient channel runs at the hog's SNR of 0 dB or below
  static constexpr double kRankDeficientSnrDb = 0.0;

  LinkSource(const LinkProfile& profile, uint64_t seed);

  // bits[e] holds the coded bits of element e in LLR byte order, layer 0 b0 first
  JobData make(const Descriptor& desc, const std::vector<std::vector<uint8_t>>& bits);
  uint32_t noise(const Descriptor& desc) const;

  double snr_db() const;
  // channel of the last job that element e saw, before any quantization
  Complex true_channel(uint32_t element, int port, int layer) const;
  uint64_t input_saturations() const { return input_saturations_; }
  uint64_t output_saturations() const { return output_saturations_; }

 private:
  LinkProfile profile_;
  std::mt19937_64 rng_;
  std::unique_ptr<TapChannel> channel_;
  uint64_t input_saturations_ = 0;
  uint64_t output_saturations_ = 0;
};

}  // namespace tb
