#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <vector>

namespace tb {

constexpr int kPorts = 64;
constexpr int kMaxLayers = 8;

using Cplx16 = std::array<int16_t, 2>;

struct Descriptor {
  uint32_t elems = 0;
  uint32_t group = 0;
  uint32_t layers = 0;
  uint32_t qam = 0;
  uint32_t nvar = 0;
  uint32_t list = 0;
  uint32_t sparse = 0;
  uint32_t budget = 0;
};

enum class ChannelKind { rayleigh, identical_columns, rank_one, zero };
enum class VectorKind { noisy, zero, boundary };

struct ChannelSpec {
  ChannelKind channel = ChannelKind::rayleigh;
  VectorKind vector = VectorKind::noisy;
  double snr_db = 20.0;
};

int qam_code(int order);
int qam_bits(int code);
int layer_qam(uint32_t qam_field, int layer);
int coded_bits(const Descriptor& desc);
int load_beats(int layers);
uint32_t noise_code(double snr_db);
int16_t sample_code(double value);

// one job's generated data, channel codes per group and received codes per element
struct JobData {
  std::vector<std::vector<Cplx16>> channel;
  std::vector<std::vector<Cplx16>> received;
  std::vector<std::vector<uint8_t>> bits;
};

class Generator {
 public:
  explicit Generator(uint64_t seed) : rng_(seed) {}

  JobData make(const Descriptor& desc, const ChannelSpec& spec);
  std::mt19937_64& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint32_t below(uint32_t limit) { return limit ? uint32_t(rng_() % limit) : 0; }

 private:
  double gauss(double variance);
  std::vector<std::array<double, 2>> draw_channel(int layers, ChannelKind kind);

  std::mt19937_64 rng_;
};

std::array<double, 2> qam_symbol(int order, const uint8_t* bits);

}  // namespace tb
