#include "ldpc.h"

#include <algorithm>
#include <cstdlib>
#include <map>
#include <memory>
#include <stdexcept>

namespace tb {

namespace {

struct BaseMatrix {
  const char* name;
  int lift;
  int rows;
  int columns;
  std::vector<int> shifts;
};

const BaseMatrix kBaseMatrices[] = {
#include "ldpc_base.inc"
};

int saturate(int value, int limit) { return std::clamp(value, -limit, limit); }

// bits of the product of a shifted identity with a block of lift bits, added into target
void add_shifted(const uint8_t* block, int shift, int lift, uint8_t* target) {
  for (int row = 0; row < lift; ++row) target[row] ^= block[(row + shift) % lift];
}

}  // namespace

LdpcCode::LdpcCode(std::string name, int lift, int rows, int columns, std::vector<int> shifts)
    : name_(std::move(name)), lift_(lift), rows_(rows), columns_(columns), shifts_(std::move(shifts)) {
  if (int(shifts_.size()) != rows_ * columns_) throw std::logic_error("base matrix of " + name_ + " has a bad size");
  for (int row = 0; row < rows_; ++row) {
    for (int within = 0; within < lift_; ++within) {
      std::vector<int> bits;
      for (int column = 0; column < columns_; ++column) {
        int value = shift(row, column);
        if (value >= 0) bits.push_back(column * lift_ + (within + value) % lift_);
      }
      checks_.push_back(std::move(bits));
    }
  }
}

const LdpcCode& LdpcCode::get(const std::string& name) {
  static std::map<std::string, std::unique_ptr<LdpcCode>> codes;
  auto found = codes.find(name);
  if (found != codes.end()) return *found->second;
  for (const auto& base : kBaseMatrices) {
    if (name != base.name) continue;
    auto code = std::unique_ptr<LdpcCode>(new LdpcCode(base.name, base.lift, base.rows, base.columns, base.shifts));
    return *codes.emplace(name, std::move(code)).first->second;
  }
  throw std::invalid_argument("no LDPC code named " + name);
}

// The parity part is a column of shifts 1, 0 and 1 at rows 0, rows/2 and rows-1, then a staircase
// of identities. The sum of all rows leaves the first parity block alone, and the staircase then
// follows row by row.
std::vector<uint8_t> LdpcCode::encode(const std::vector<uint8_t>& info) const {
  if (int(info.size()) != k()) throw std::invalid_argument("encode needs k information bits");
  int info_columns = columns_ - rows_;
  std::vector<uint8_t> word(info);
  word.resize(size_t(n()), 0);

  // information part of each block row
  std::vector<std::vector<uint8_t>> lambda(size_t(rows_), std::vector<uint8_t>(size_t(lift_), 0));
  for (int row = 0; row < rows_; ++row) {
    for (int column = 0; column < info_columns; ++column) {
      int value = shift(row, column);
      if (value >= 0) add_shifted(&info[size_t(column * lift_)], value, lift_, lambda[size_t(row)].data());
    }
  }

  uint8_t* parity = &word[size_t(k())];
  for (const auto& row : lambda) {
    for (int bit = 0; bit < lift_; ++bit) parity[bit] ^= row[size_t(bit)];
  }
  std::vector<uint8_t> carry(size_t(lift_), 0);
  add_shifted(parity, shift(0, info_columns), lift_, carry.data());
  for (int row = 0; row + 1 < rows_; ++row) {
    uint8_t* next = parity + size_t((row + 1) * lift_);
    for (int bit = 0; bit < lift_; ++bit) carry[size_t(bit)] ^= lambda[size_t(row)][size_t(bit)];
    int middle = shift(row, info_columns);
    if (row > 0 && middle >= 0) add_shifted(parity, middle, lift_, carry.data());
    std::copy(carry.begin(), carry.end(), next);
  }
  return word;
}

bool LdpcCode::satisfied(const std::vector<uint8_t>& word) const {
  if (int(word.size()) != n()) return false;
  for (const auto& check : checks_) {
    uint8_t sum = 0;
    for (int bit : check) sum ^= word[size_t(bit)];
    if (sum) return false;
  }
  return true;
}

void min_sum_row(const int* in, int count, int* out) {
  int least = kLdpcMessageMax + 1;
  int second = kLdpcMessageMax + 1;
  int at = -1;
  bool negative = false;
  for (int index = 0; index < count; ++index) {
    int magnitude = std::abs(in[index]);
    negative ^= in[index] < 0;
    if (magnitude < least) {
      second = least;
      least = magnitude;
      at = index;
    } else if (magnitude < second) {
      second = magnitude;
    }
  }

  // normalization by 0.75, rounded half up
  int scaled_least = (3 * least + 2) >> 2;
  int scaled_second = (3 * second + 2) >> 2;
  for (int index = 0; index < count; ++index) {
    int magnitude = index == at ? scaled_second : scaled_least;
    bool sign = negative ^ (in[index] < 0);
    out[index] = sign ? -magnitude : magnitude;
  }
}

LdpcDecoder::LdpcDecoder(const LdpcCode& code, int max_iterations) : code_(code), max_iterations_(max_iterations) {}

DecodeResult LdpcDecoder::decode(const std::vector<int8_t>& llr) const {
  const auto& checks = code_.checks();
  if (int(llr.size()) != code_.n()) throw std::invalid_argument("decode needs n LLRs");
  std::vector<int> posterior(llr.begin(), llr.end());
  std::vector<std::vector<int>> messages(checks.size());
  for (size_t row = 0; row < checks.size(); ++row) messages[row].assign(checks[row].size(), 0);

  DecodeResult result;
  result.bits.assign(llr.size(), 0);
  std::vector<int> in;
  std::vector<int> out;
  for (int iteration = 1; iteration <= max_iterations_; ++iteration) {
    for (size_t row = 0; row < checks.size(); ++row) {
      const auto& bits = checks[row];
      auto& message = messages[row];
      int count = int(bits.size());
      in.resize(size_t(count));
      out.resize(size_t(count));
      for (int index = 0; index < count; ++index) {
        in[size_t(index)] = saturate(posterior[size_t(bits[size_t(index)])] - message[size_t(index)], kLdpcMessageMax);
      }
      min_sum_row(in.data(), count, out.data());
      for (int index = 0; index < count; ++index) {
        message[size_t(index)] = out[size_t(index)];
        posterior[size_t(bits[size_t(index)])] = saturate(in[size_t(index)] + out[size_t(index)], kLdpcPosteriorMax);
      }
    }

    for (size_t bit = 0; bit < posterior.size(); ++bit) result.bits[bit] = posterior[bit] < 0;
    result.iterations = iteration;
    result.parity_ok = code_.satisfied(result.bits);
    if (result.parity_ok) break;
  }
  result.posterior = std::move(posterior);
  return result;
}

std::vector<int8_t> extrinsic_bytes(const DecodeResult& result, const std::vector<int8_t>& llr) {
  if (result.posterior.size() != llr.size()) throw std::invalid_argument("extrinsic needs one LLR a posterior");
  std::vector<int8_t> bytes(llr.size());
  for (size_t bit = 0; bit < llr.size(); ++bit) {
    bytes[bit] = int8_t(std::clamp(result.posterior[bit] - int(llr[bit]), kApriByteMin, kApriByteMax));
  }
  return bytes;
}

}  // namespace tb
