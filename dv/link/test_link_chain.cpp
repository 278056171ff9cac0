#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "link_source.h"

using tb::Complex;
using tb::Descriptor;
using tb::JobData;
using tb::LinkProfile;
using tb::LinkSource;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  std::printf("%s %s\n", ok ? "ok  " : "FAIL", what.c_str());
  if (!ok) ++failures;
}

std::string format(const char* pattern, double a, double b = 0.0, double c = 0.0) {
  char text[256];
  std::snprintf(text, sizeof text, pattern, a, b, c);
  return text;
}

Descriptor descriptor(int layers, const std::vector<int>& orders, uint32_t elems, uint32_t group) {
  Descriptor desc;
  desc.elems = elems;
  desc.group = group;
  desc.layers = uint32_t(layers);
  for (int layer = 0; layer < layers; ++layer) {
    desc.qam |= uint32_t(tb::qam_code(orders[size_t(layer) % orders.size()])) << (2 * layer);
  }
  return desc;
}

std::vector<std::vector<uint8_t>> random_bits(const Descriptor& desc, std::mt19937_64& rng) {
  std::vector<std::vector<uint8_t>> bits(desc.elems, std::vector<uint8_t>(size_t(tb::coded_bits(desc))));
  for (auto& element : bits) {
    for (auto& bit : element) bit = uint8_t(rng() & 1u);
  }
  return bits;
}

Complex value(const tb::Cplx16& code) { return Complex(code[0], code[1]) / 2048.0; }

Complex estimate(const JobData& data, const Descriptor& desc, uint32_t element, int port, int layer) {
  uint32_t group = desc.group ? desc.group : desc.elems;
  return value(data.channel[element / group][size_t(layer) * tb::kPorts + size_t(port)]);
}

int layer_order(const Descriptor& desc, int layer) { return 1 << tb::qam_bits(tb::layer_qam(desc.qam, layer)); }

Complex transmitted(const Descriptor& desc, const std::vector<uint8_t>& bits, int layer) {
  size_t offset = 0;
  for (int before = 0; before < layer; ++before) offset += size_t(tb::qam_bits(tb::layer_qam(desc.qam, before)));
  auto point = tb::qam_symbol(layer_order(desc, layer), &bits[offset]);
  return {point[0], point[1]};
}

// zero forcing by the normal equations, then the nearest point of each layer's constellation
std::vector<Complex> zero_forcing(const std::vector<Complex>& channel, const std::vector<Complex>& received, int layers) {
  int ports = tb::kPorts;
  std::vector<Complex> gram(size_t(layers * layers));
  std::vector<Complex> matched(static_cast<size_t>(layers));
  for (int row = 0; row < layers; ++row) {
    for (int column = 0; column < layers; ++column) {
      Complex sum = 0.0;
      for (int port = 0; port < ports; ++port) {
        sum += std::conj(channel[size_t(row * ports + port)]) * channel[size_t(column * ports + port)];
      }
      gram[size_t(row * layers + column)] = sum;
    }
    Complex sum = 0.0;
    for (int port = 0; port < ports; ++port) sum += std::conj(channel[size_t(row * ports + port)]) * received[size_t(port)];
    matched[size_t(row)] = sum;
  }

  for (int pivot = 0; pivot < layers; ++pivot) {
    int best = pivot;
    for (int row = pivot + 1; row < layers; ++row) {
      if (std::abs(gram[size_t(row * layers + pivot)]) > std::abs(gram[size_t(best * layers + pivot)])) best = row;
    }
    for (int column = 0; column < layers; ++column) std::swap(gram[size_t(pivot * layers + column)], gram[size_t(best * layers + column)]);
    std::swap(matched[size_t(pivot)], matched[size_t(best)]);
    for (int row = pivot + 1; row < layers; ++row) {
      Complex factor = gram[size_t(row * layers + pivot)] / gram[size_t(pivot * layers + pivot)];
      for (int column = pivot; column < layers; ++column) gram[size_t(row * layers + column)] -= factor * gram[size_t(pivot * layers + column)];
      matched[size_t(row)] -= factor * matched[size_t(pivot)];
    }
  }
  std::vector<Complex> symbols(static_cast<size_t>(layers));
  for (int row = layers - 1; row >= 0; --row) {
    Complex sum = matched[size_t(row)];
    for (int column = row + 1; column < layers; ++column) sum -= gram[size_t(row * layers + column)] * symbols[size_t(column)];
    symbols[size_t(row)] = sum / gram[size_t(row * layers + row)];
  }
  return symbols;
}

// index of the nearest point, by the constellation's own labels
std::vector<uint8_t> slice(int order, Complex symbol) {
  int bits = 0;
  while ((1 << bits) < order) ++bits;
  std::vector<uint8_t> best_label(static_cast<size_t>(bits));
  std::vector<uint8_t> label(static_cast<size_t>(bits));
  double best = 1e300;
  for (int index = 0; index < order; ++index) {
    for (int bit = 0; bit < bits; ++bit) label[size_t(bit)] = uint8_t((index >> bit) & 1);
    auto point = tb::qam_symbol(order, label.data());
    double distance = std::norm(symbol - Complex(point[0], point[1]));
    if (distance < best) {
      best = distance;
      best_label = label;
    }
  }
  return best_label;
}

struct ErrorRate {
  double estimated = 0.0;
  double genie = 0.0;
};

// raw symbol error rate over every layer of every element, from the codes and from the true channel
ErrorRate symbol_errors(const LinkSource& source, const JobData& data, const Descriptor& desc) {
  int layers = int(desc.layers);
  uint64_t errors = 0;
  uint64_t genie_errors = 0;
  std::vector<Complex> channel(size_t(layers) * tb::kPorts);
  std::vector<Complex> truth(size_t(layers) * tb::kPorts);
  std::vector<Complex> received(tb::kPorts);
  for (uint32_t element = 0; element < desc.elems; ++element) {
    for (int port = 0; port < tb::kPorts; ++port) {
      received[size_t(port)] = value(data.received[element][size_t(port)]);
      for (int layer = 0; layer < layers; ++layer) {
        channel[size_t(layer * tb::kPorts + port)] = estimate(data, desc, element, port, layer);
        truth[size_t(layer * tb::kPorts + port)] = source.true_channel(element, port, layer);
      }
    }
    auto detected = zero_forcing(channel, received, layers);
    auto genie = zero_forcing(truth, received, layers);
    size_t offset = 0;
    for (int layer = 0; layer < layers; ++layer) {
      int order = layer_order(desc, layer);
      size_t width = size_t(tb::qam_bits(tb::layer_qam(desc.qam, layer)));
      std::vector<uint8_t> sent(data.bits[element].begin() + long(offset), data.bits[element].begin() + long(offset + width));
      if (slice(order, detected[size_t(layer)]) != sent) ++errors;
      if (slice(order, genie[size_t(layer)]) != sent) ++genie_errors;
      offset += width;
    }
  }
  double symbols = double(desc.elems) * layers;
  return {double(errors) / symbols, double(genie_errors) / symbols};
}

void shape_and_repeat() {
  std::mt19937_64 rng(1);
  Descriptor desc = descriptor(4, {16}, 1000, 96);
  auto bits = random_bits(desc, rng);
  LinkProfile profile;
  LinkSource first(profile, 7);
  LinkSource second(profile, 7);
  LinkSource other(profile, 8);
  JobData data = first.make(desc, bits);
  bool shape = data.channel.size() == 11 && data.received.size() == 1000 && data.bits == bits;
  for (const auto& matrix : data.channel) shape = shape && matrix.size() == size_t(4 * tb::kPorts);
  for (const auto& element : data.received) shape = shape && element.size() == size_t(tb::kPorts);
  check(shape, "1,000 elements in groups of 96: 11 matrices of 64 x 4, 1,000 vectors of 64, bits as given");
  JobData again = second.make(desc, bits);
  check(again.received == data.received && again.channel == data.channel, "the same seed gives the same codes");
  check(other.make(desc, bits).received != data.received, "another seed gives other codes");
  check(first.noise(desc) == tb::noise_code(profile.snr_db), "noise code at the profile's SNR");
}

void scaling_and_estimate() {
  std::mt19937_64 rng(2);
  LinkProfile profile;
  profile.snr_db = 20.0;
  Descriptor desc = descriptor(4, {16}, 4500, 64);
  LinkSource source(profile, 20);
  auto bits = random_bits(desc, rng);
  JobData data = source.make(desc, bits);
  int layers = 4;
  double variance = std::pow(10.0, -profile.snr_db / 10.0);

  double noise = 0.0;
  double signal = 0.0;
  double estimate_error = 0.0;
  double smoothing_error = 0.0;
  double variation = 0.0;
  uint32_t groups = (desc.elems + desc.group - 1) / desc.group;
  std::vector<Complex> mean(size_t(groups) * layers * tb::kPorts);
  for (uint32_t element = 0; element < desc.elems; ++element) {
    for (int port = 0; port < tb::kPorts; ++port) {
      for (int layer = 0; layer < layers; ++layer) {
        mean[(size_t(element / desc.group) * layers + size_t(layer)) * tb::kPorts + size_t(port)] +=
            source.true_channel(element, port, layer);
      }
    }
  }
  for (uint32_t group = 0; group < groups; ++group) {
    double count = double(std::min(desc.group, desc.elems - group * desc.group));
    for (int index = 0; index < layers * tb::kPorts; ++index) mean[size_t(group) * layers * tb::kPorts + size_t(index)] /= count;
  }

  for (uint32_t element = 0; element < desc.elems; ++element) {
    for (int port = 0; port < tb::kPorts; ++port) {
      Complex clean = 0.0;
      for (int layer = 0; layer < layers; ++layer) {
        Complex truth = source.true_channel(element, port, layer);
        Complex group_mean = mean[(size_t(element / desc.group) * layers + size_t(layer)) * tb::kPorts + size_t(port)];
        Complex estimated = estimate(data, desc, element, port, layer);
        clean += truth * transmitted(desc, bits[element], layer);
        estimate_error += std::norm(estimated - truth);
        smoothing_error += std::norm(estimated - group_mean);
        variation += std::norm(truth - group_mean);
      }
      noise += std::norm(value(data.received[element][size_t(port)]) - clean);
      signal += std::norm(clean);
    }
  }
  double samples = double(desc.elems) * tb::kPorts;
  double entries = samples * layers;
  noise /= samples;
  signal /= samples;
  estimate_error /= entries;
  smoothing_error /= entries;
  variation /= entries;

  check(std::fabs(noise / variance - 1.0) <= 0.1,
        format("noise at the FFT output %.5f against 10^(-20/10) = %.5f, within 10 %%", noise, variance));
  check(std::fabs(signal / layers - 1.0) <= 0.15, format("signal power a port %.3f against 4 layers of unit power, within 15 %%", signal));
  check(variation >= 0.001 && variation <= 0.05,
        format("true channel about its group mean %.4f (%.1f dB), between 0.001 and 0.05", variation, 10 * std::log10(variation)));
  check(smoothing_error <= 0.003,
        format("estimate about the group's mean true channel %.5f (%.1f dB), at most 0.003", smoothing_error,
               10 * std::log10(smoothing_error)));
  check(estimate_error <= variation + 0.003,
        format("estimate about each element's true channel %.4f (%.1f dB), at most the variation plus 0.003", estimate_error,
               10 * std::log10(estimate_error)));
  check(source.input_saturations() == 0 && source.output_saturations() == 0, "no input or output code saturated");
}

void error_rate_sweep() {
  std::vector<double> snrs = {-10.0, -5.0, 0.0, 5.0, 10.0, 20.0};
  std::vector<double> rates;
  for (double snr : snrs) {
    std::mt19937_64 rng(3);
    LinkProfile profile;
    profile.snr_db = snr;
    Descriptor desc = descriptor(4, {16}, 4500, 64);
    LinkSource source(profile, 30);
    auto bits = random_bits(desc, rng);
    JobData data = source.make(desc, bits);
    ErrorRate rate = symbol_errors(source, data, desc);
    std::printf("     4-layer 16-QAM at %+5.1f dB: symbol error rate %.5f from the estimate, %.5f from the true channel\n", snr,
                rate.estimated, rate.genie);
    rates.push_back(rate.estimated);
  }
  check(rates.front() >= 0.01, format("symbol error rate at -10 dB %.4f, at least 0.01", rates.front()));
  bool falls = true;
  for (size_t index = 1; index < rates.size(); ++index) {
    if (rates[index - 1] > 0.0 ? rates[index] >= rates[index - 1] : rates[index] > 0.0) falls = false;
  }
  check(falls, "symbol error rate falls with every step of SNR until it reaches zero");
  check(rates.back() <= 1e-3, format("symbol error rate at 20 dB %.5f, at most 0.001", rates.back()));
}

void headroom() {
  std::mt19937_64 rng(4);
  LinkProfile profile;
  profile.layers = 8;
  profile.qam = 256;
  profile.snr_db = 20.0;
  profile.group = 96;
  LinkSource source(profile, 40);
  int peak_received = 0;
  int peak_channel = 0;
  for (int job = 0; job < 2; ++job) {
    Descriptor desc = descriptor(8, {256}, 4500, 96);
    JobData data = source.make(desc, random_bits(desc, rng));
    for (const auto& element : data.received) {
      for (const auto& code : element) peak_received = std::max({peak_received, std::abs(int(code[0])), std::abs(int(code[1]))});
    }
    for (const auto& matrix : data.channel) {
      for (const auto& code : matrix) peak_channel = std::max({peak_channel, std::abs(int(code[0])), std::abs(int(code[1]))});
    }
  }
  std::printf("     8-layer 256-QAM at 20 dB: peak sample code %d, peak channel code %d\n", peak_received, peak_channel);
  check(source.input_saturations() == 0 && source.output_saturations() == 0 && peak_received < 32767,
        "8-layer 256-QAM at 20 dB over 9,000 elements: no input or output code saturated");
}

// the wider group is measured only, because its error floor comes from the channel's change across it
void mixed_orders() {
  for (uint32_t group : {32u, 64u}) {
    std::mt19937_64 rng(5);
    LinkProfile profile;
    profile.snr_db = 30.0;
    Descriptor desc = descriptor(4, {4, 16, 64, 256}, 2000, group);
    LinkSource source(profile, 50);
    JobData data = source.make(desc, random_bits(desc, rng));
    ErrorRate rate = symbol_errors(source, data, desc);
    std::string text = format("mixed QPSK to 256-QAM at 30 dB in groups of %.0f: symbol error rate %.5f from the estimate, %.5f from the true channel",
                              group, rate.estimated, rate.genie);
    if (group == 32) {
      check(rate.estimated <= 1e-3, text + ", at most 0.001");
    } else {
      std::printf("     %s\n", text.c_str());
    }
  }
}

double column_correlation(const JobData& data, int layers) {
  double total = 0.0;
  int count = 0;
  for (const auto& matrix : data.channel) {
    for (int layer = 1; layer < layers; ++layer) {
      Complex inner = 0.0;
      double first = 0.0;
      double other = 0.0;
      for (int port = 0; port < tb::kPorts; ++port) {
        Complex a = value(matrix[size_t(port)]);
        Complex b = value(matrix[size_t(layer * tb::kPorts + port)]);
        inner += std::conj(a) * b;
        first += std::norm(a);
        other += std::norm(b);
      }
      total += std::abs(inner) / std::sqrt(first * other);
      ++count;
    }
  }
  return total / count;
}

void rank_deficient() {
  std::mt19937_64 rng(6);
  LinkProfile profile;
  profile.snr_db = 10.0;
  profile.rank_deficient = true;
  Descriptor desc = descriptor(4, {16}, 900, 64);
  LinkSource source(profile, 60);
  JobData data = source.make(desc, random_bits(desc, rng));
  check(source.snr_db() == 0.0 && source.noise(desc) == tb::noise_code(0.0), "rank-deficient profile at 10 dB runs at 0 dB");
  bool identical = true;
  for (uint32_t element = 0; element < desc.elems; element += 37) {
    for (int port = 0; port < tb::kPorts; ++port) {
      for (int layer = 1; layer < 4; ++layer) identical = identical && source.true_channel(element, port, layer) == source.true_channel(element, port, 0);
    }
  }
  check(identical, "rank-deficient true channel has identical columns");
  double correlation = column_correlation(data, 4);
  check(correlation >= 0.9, format("rank-deficient estimates: mean column correlation %.3f, at least 0.9", correlation));

  LinkProfile plain;
  plain.snr_db = 0.0;
  LinkSource rayleigh(plain, 61);
  double independent = column_correlation(rayleigh.make(desc, random_bits(desc, rng)), 4);
  check(independent <= 0.3, format("Rayleigh estimates at 0 dB: mean column correlation %.3f, at most 0.3", independent));
}

}  // namespace

int main() {
  shape_and_repeat();
  scaling_and_estimate();
  error_rate_sweep();
  headroom();
  mixed_orders();
  rank_deficient();
  std::printf("%s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
