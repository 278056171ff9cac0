#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// quasi-cyclic code from the generated base matrices; a block (row, column) with shift s connects
// check row r of the block to bit column * lift + (r + s) mod lift
class LdpcCode {
 public:
  static const LdpcCode& get(const std::string& name);

  const std::string& name() const { return name_; }
  int n() const { return lift_ * columns_; }
  int k() const { return lift_ * (columns_ - rows_); }
  int lift() const { return lift_; }
  int base_rows() const { return rows_; }
  int base_columns() const { return columns_; }
  int shift(int row, int column) const { return shifts_[size_t(row * columns_ + column)]; }

  std::vector<uint8_t> encode(const std::vector<uint8_t>& info) const;
  bool satisfied(const std::vector<uint8_t>& word) const;

  // bits of each check row, one list a row, in layer order
  const std::vector<std::vector<int>>& checks() const { return checks_; }

 private:
  LdpcCode(std::string name, int lift, int rows, int columns, std::vector<int> shifts);

  std::string name_;
  int lift_;
  int rows_;
  int columns_;
  std::vector<int> shifts_;
  std::vector<std::vector<int>> checks_;
};

struct DecodeResult {
  std::vector<uint8_t> bits;
  std::vector<int> posterior;
  int iterations = 0;
  bool parity_ok = false;
};

// check-to-variable messages of one row from its variable-to-check messages, 8-bit arithmetic
constexpr int kLdpcMessageMax = 127;
constexpr int kLdpcPosteriorMax = 511;
void min_sum_row(const int* in, int count, int* out);

// layered normalized min-sum on the output's LLR bytes (positive favours bit 0, one LSB 0.25 nat)
// a-priori bytes for the detector's next pass: the posterior less the LLR byte the decoder was
// given, in the output's scale, saturated to the signed byte
constexpr int kApriByteMin = -128;
constexpr int kApriByteMax = 127;
std::vector<int8_t> extrinsic_bytes(const DecodeResult& result, const std::vector<int8_t>& llr);

class LdpcDecoder {
 public:
  LdpcDecoder(const LdpcCode& code, int max_iterations);

  DecodeResult decode(const std::vector<int8_t>& llr) const;

 private:
  const LdpcCode& code_;
  int max_iterations_;
};

}  // namespace tb
