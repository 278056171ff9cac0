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
  uint32_t flags = 0;
};

constexpr uint32_t kDescFlagApri = 1;

enum class ChannelKind { rayleigh, identical_columns, rank_one, zero };

// a-priori bytes of a flagged job: the consistent Gaussian model of the measurement conditions,
// every byte zero, uniform over the byte range, or large magnitudes of either sign
enum class ApriKind { gaussian, zero, uniform, large };

// sigma_A of the consistent Gaussian model at a mutual information of 0.5 per bit
constexpr double kApriSigma = 2.0435;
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
  std::vector<std::vector<int8_t>> apri;
};

class Generator {
 public:
  explicit Generator(uint64_t seed) : rng_(seed) {}

  JobData make(const Descriptor& desc, const ChannelSpec& spec);
  // one a-priori byte per coded bit of every element, in output order
  void make_apri(const Descriptor& desc, ApriKind kind, JobData& data);
  std::mt19937_64& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint32_t below(uint32_t limit) { return limit ? uint32_t(rng_() % limit) : 0; }

 private:
  double gauss(double variance);
  std::vector<std::array<double, 2>> draw_channel(int layers, ChannelKind kind);

  std::mt19937_64 rng_;
};

std::array<double, 2> qam_symbol(int order, const uint8_t* bits);
int8_t apri_code(double llr);

}  // namespace tb
