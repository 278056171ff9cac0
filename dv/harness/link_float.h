#pragma once

#include <cstdint>
#include <vector>

#include "ldpc.h"
#include "stimulus.h"

namespace tb {

// floating-point counterparts of the 8-bit decoder: the same schedule, normalization and stop rule
void min_sum_row(const double* in, int count, double* out);

class FloatLdpcDecoder {
 public:
  FloatLdpcDecoder(const LdpcCode& code, int max_iterations);

  // LLRs in nats, positive favours bit 0
  DecodeResult decode(const std::vector<double>& llr) const;

 private:
  const LdpcCode& code_;
  int max_iterations_;
};

// exhaustive max-log detection in double from the codes that the block receives
uint64_t max_log_hypotheses(const Descriptor& desc);
std::vector<double> max_log_llrs(const Descriptor& desc, const std::vector<Cplx16>& channel,
                                 const std::vector<Cplx16>& received);

// the output's quantization: 0.25 nat a step, rounded, clipped, negative for bit 1
int8_t llr_byte(double llr, int clip);

}  // namespace tb
