#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "ldpc.h"
#include "link_float.h"

namespace {

constexpr int kIterations = 20;
constexpr int kClip = 64;

int failures = 0;

void check(bool condition, const std::string& what) {
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::vector<uint8_t> random_bits(std::mt19937_64& rng, int count) {
  std::vector<uint8_t> bits(static_cast<size_t>(count));
  for (auto& bit : bits) bit = uint8_t(rng() & 1u);
  return bits;
}

void test_code(const tb::LdpcCode& code, int n, int k, std::mt19937_64& rng) {
  std::string who = "code " + code.name();
  check(code.n() == n && code.k() == k,
        who + ": n " + std::to_string(code.n()) + " and k " + std::to_string(code.k()) + ", expected " +
            std::to_string(n) + " and " + std::to_string(k));

  // every bit in some check
  std::vector<int> degree(size_t(code.n()), 0);
  for (const auto& row : code.checks()) {
    for (int bit : row) ++degree[size_t(bit)];
  }
  int unchecked = 0;
  for (int count : degree) unchecked += count == 0;
  check(unchecked == 0, who + ": " + std::to_string(unchecked) + " bits in no check");

  int bad = 0;
  int changed = 0;
  int still = 0;
  for (int trial = 0; trial < 200; ++trial) {
    auto info = random_bits(rng, code.k());
    auto word = code.encode(info);
    bad += !code.satisfied(word);
    changed += !std::equal(info.begin(), info.end(), word.begin());
    word[size_t(rng() % size_t(code.n()))] ^= 1u;
    still += code.satisfied(word);
  }
  check(bad == 0, who + ": " + std::to_string(bad) + " of 200 codewords fail a check");
  check(changed == 0, who + ": " + std::to_string(changed) + " codewords not systematic");
  check(still == 0, who + ": " + std::to_string(still) + " words with one bit flipped pass every check");
  std::printf("%s: n %d, k %d, rate %.3f, %zu checks, 200 codewords encoded and checked\n", who.c_str(), code.n(),
              code.k(), double(code.k()) / code.n(), code.checks().size());
}

// the 8-bit row update against the same row in double
void test_rows(std::mt19937_64& rng) {
  int worst = 0;
  double largest = 0.0;
  for (int trial = 0; trial < 200000; ++trial) {
    int count = 2 + int(rng() % 24);
    std::vector<int> in(static_cast<size_t>(count));
    std::vector<double> real(static_cast<size_t>(count));
    for (int index = 0; index < count; ++index) {
      in[size_t(index)] = int(rng() % 255) - tb::kLdpcMessageMax;
      real[size_t(index)] = in[size_t(index)];
    }
    std::vector<int> out(static_cast<size_t>(count));
    std::vector<double> expected(static_cast<size_t>(count));
    tb::min_sum_row(in.data(), count, out.data());
    tb::min_sum_row(real.data(), count, expected.data());
    for (int index = 0; index < count; ++index) {
      double error = expected[size_t(index)] - out[size_t(index)];
      largest = std::max(largest, std::fabs(error));
      bool sign_ok = out[size_t(index)] == 0 || (out[size_t(index)] < 0) == (expected[size_t(index)] < 0);
      if (std::fabs(error) > 0.5 || !sign_ok) ++worst;
    }
  }
  std::printf("row update: 200,000 rows, largest difference from double %.2f LSB\n", largest);
  check(worst == 0, "row update: " + std::to_string(worst) + " messages more than half an LSB from double or of the wrong sign");
}

struct Point {
  int blocks = 0;
  int fixed_errors = 0;
  int float_errors = 0;
  int agree = 0;
  long iterations = 0;
  int unchecked = 0;
  // channel bytes and extrinsic bytes of the 8-bit decoder, with the bits sent
  std::vector<std::pair<int, int>> channel;
  std::vector<std::pair<int, int>> extrinsic;
  int off_rule = 0;
};

// mutual information of LLR bytes (0.25 nat a step) with their bits, in bits per bit
double mutual_information(const std::vector<std::pair<int, int>>& bytes) {
  double sum = 0.0;
  for (const auto& [byte, bit] : bytes) sum += std::log2(1.0 + std::exp(-0.25 * byte * (bit ? -1.0 : 1.0)));
  return bytes.empty() ? 0.0 : 1.0 - sum / double(bytes.size());
}

// BPSK over AWGN at one Eb/N0, the same quantized LLRs to both decoders
Point run_point(const tb::LdpcCode& code, double ebn0_db, int blocks, std::mt19937_64& rng) {
  tb::LdpcDecoder fixed(code, kIterations);
  tb::FloatLdpcDecoder real(code, kIterations);
  double rate = double(code.k()) / code.n();
  double variance = 1.0 / (2.0 * rate * std::pow(10.0, ebn0_db / 10.0));
  std::normal_distribution<double> noise(0.0, std::sqrt(variance));
  Point point;
  point.blocks = blocks;
  for (int block = 0; block < blocks; ++block) {
    auto info = random_bits(rng, code.k());
    auto word = code.encode(info);
    std::vector<int8_t> bytes(word.size());
    std::vector<double> nats(word.size());
    for (size_t bit = 0; bit < word.size(); ++bit) {
      double received = (word[bit] ? -1.0 : 1.0) + noise(rng);
      bytes[bit] = tb::llr_byte(2.0 * received / variance, kClip);
      nats[bit] = 0.25 * bytes[bit];
    }
    auto mine = fixed.decode(bytes);
    auto theirs = real.decode(nats);
    bool mine_wrong = !std::equal(info.begin(), info.end(), mine.bits.begin());
    bool theirs_wrong = !std::equal(info.begin(), info.end(), theirs.bits.begin());
    point.fixed_errors += mine_wrong;
    point.float_errors += theirs_wrong;
    point.agree += mine_wrong == theirs_wrong;
    point.iterations += mine.iterations;
    point.unchecked += mine.iterations < 1 || mine.iterations > kIterations || (mine.parity_ok != code.satisfied(mine.bits));

    auto extrinsic = tb::extrinsic_bytes(mine, bytes);
    for (size_t bit = 0; bit < word.size(); ++bit) {
      int expected = std::clamp(mine.posterior[bit] - bytes[bit], -128, 127);
      point.off_rule += extrinsic[bit] != expected || (mine.posterior[bit] < 0) != (mine.bits[bit] != 0);
      point.channel.emplace_back(bytes[bit], word[bit]);
      point.extrinsic.emplace_back(extrinsic[bit], word[bit]);
    }
  }
  return point;
}

void test_decoder(const tb::LdpcCode& code, const std::vector<double>& points, int blocks, std::mt19937_64& rng) {
  std::string who = "decoder " + code.name();
  std::printf("%s, %d iterations at most, BPSK over AWGN, LLRs clipped at %d:\n", who.c_str(), kIterations, kClip);
  std::printf("  %8s %7s %12s %12s %9s %10s %11s %13s\n", "Eb/N0 dB", "blocks", "8-bit errors", "float errors",
              "agreement", "iterations", "channel MI", "extrinsic MI");
  bool meaningful = false;
  for (size_t index = 0; index < points.size(); ++index) {
    Point point = run_point(code, points[index], blocks, rng);
    double channel_mi = mutual_information(point.channel);
    double extrinsic_mi = mutual_information(point.extrinsic);
    std::printf("  %8.2f %7d %12d %12d %8.1f%% %10.2f %11.3f %13.3f\n", points[index], point.blocks,
                point.fixed_errors, point.float_errors, 100.0 * point.agree / point.blocks,
                double(point.iterations) / point.blocks, channel_mi, extrinsic_mi);
    double rate = double(point.float_errors) / point.blocks;
    meaningful = meaningful || (rate >= 0.01 && rate <= 0.5);
    std::string where = who + " at " + std::to_string(points[index]) + " dB: ";
    check(point.fixed_errors <= 1.1 * point.float_errors + 2,
          where + std::to_string(point.fixed_errors) + " block errors against " +
              std::to_string(point.float_errors) + " in double, more than 10 % plus two");
    check(point.unchecked == 0, where + "iteration count or parity flag wrong in " + std::to_string(point.unchecked) +
                                    " blocks");
    check(point.off_rule == 0, where + std::to_string(point.off_rule) +
                                   " extrinsic bytes other than the saturated posterior less the input");
    // a decoder that mostly succeeds must hand the detector more than the channel gave it
    if (point.fixed_errors <= point.blocks / 10) {
      check(extrinsic_mi > channel_mi, where + "extrinsic mutual information " + std::to_string(extrinsic_mi) +
                                           " not above the channel's " + std::to_string(channel_mi));
    }
    if (index + 1 == points.size()) {
      check(point.fixed_errors == 0, where + "block errors at the highest Eb/N0");
      check(point.iterations < long(point.blocks) * kIterations / 4, where + "early stop does not act");
    }
  }
  check(meaningful, who + ": no point has a block error rate from 1 % to 50 % in double");

  // error-free input stops after one iteration; noise alone runs to the limit
  tb::LdpcDecoder fixed(code, kIterations);
  auto info = random_bits(rng, code.k());
  auto word = code.encode(info);
  std::vector<int8_t> clean(word.size());
  for (size_t bit = 0; bit < word.size(); ++bit) clean[bit] = int8_t(word[bit] ? -kClip : kClip);
  auto result = fixed.decode(clean);
  check(result.parity_ok && result.iterations == 1 && result.bits == word, who + ": error-free block not decoded at once");

  // On error-free input every check message has the bit's sign and at least (3 * 64 + 2) >> 2 = 48, and a
  // variable-to-check message is held to 127, so the extrinsic magnitude is at least 96 for a bit in two
  // checks and at least 127 + 48 - 64 = 111 for a bit in more.
  std::vector<int> degree(word.size(), 0);
  for (const auto& row : code.checks()) {
    for (int bit : row) ++degree[size_t(bit)];
  }
  auto extrinsic = tb::extrinsic_bytes(result, clean);
  int wrong = 0;
  bool low_end = false;
  bool high_end = false;
  for (size_t bit = 0; bit < word.size(); ++bit) {
    int value = extrinsic[bit];
    int least = degree[bit] >= 3 ? 111 : 96;
    wrong += (value < 0) != (word[bit] != 0) || std::abs(value) < least;
    low_end = low_end || value == tb::kApriByteMin;
    high_end = high_end || value == tb::kApriByteMax;
  }
  check(wrong == 0, who + ": " + std::to_string(wrong) + " extrinsic bytes of an error-free block of the wrong sign or too small");
  check(low_end && high_end, who + ": the extrinsic bytes of an error-free block reach neither or only one end of the byte");
  std::vector<int8_t> noise(word.size());
  for (auto& value : noise) value = int8_t(int(rng() % 17) - 8);
  result = fixed.decode(noise);
  check(result.iterations == kIterations && !result.parity_ok, who + ": noise alone did not run to the iteration limit");
}

}  // namespace

int main() {
  std::mt19937_64 rng(0x1d9c);
  const auto& small = tb::LdpcCode::get("short");
  const auto& large = tb::LdpcCode::get("long");
  test_code(small, 512, 256, rng);
  test_code(large, 2048, 1536, rng);
  test_rows(rng);
  test_decoder(small, {1.0, 2.0, 3.0, 4.0}, 2000, rng);
  test_decoder(large, {2.5, 3.0, 3.5, 4.5}, 500, rng);
  std::printf("%s link_ldpc: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
