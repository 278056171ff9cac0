#pragma once

#include <cstdint>
#include <random>
#include <vector>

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
  LinkSource(const LinkProfile& profile, uint64_t seed);

  // bits[e] holds the coded bits of element e in LLR byte order, layer 0 b0 first
  JobData make(const Descriptor& desc, const std::vector<std::vector<uint8_t>>& bits);
  uint32_t noise(const Descriptor& desc) const;

 private:
  LinkProfile profile_;
  std::mt19937_64 rng_;
};

}  // namespace tb
