#pragma once

#include <cstdint>
#include <optional>
#include <string>
#include <vector>

namespace tb {

struct StallPattern {
  int tenant = -1;
  uint64_t period = 0;
  uint64_t low = 0;
};

struct Options {
  std::string variant = "array";
  std::string test = "random";
  int tenants = 1;
  int layers = 4;
  std::vector<int> qam{4};
  double snr_db = 20.0;
  uint32_t budget = 128;
  uint64_t seed = 1;
  std::optional<uint64_t> init_seed;
  int hog = -1;
  int hog_elems = 16;
  int hog_jobs = 2;
  uint32_t hog_budget = 0;
  int victim_elems = 0;
  int list = 8;
  int sparse = 15;
  int group = 64;
  int elems = 64;
  int jobs = 2;
  int backlog = 4;
  std::vector<int> weights;
  std::vector<int> quotas;
  int clip = 64;
  int threshold = 8;
  int quantum = -1;
  double backpressure = 0.0;
  double source_gap = 0.0;
  std::vector<StallPattern> stalls;
  uint64_t max_cycles = 4000000;
  uint64_t watchdog = 50000;
  uint64_t sample_period = 1000;
  uint64_t window = 100000;
  double require_rate = 0.0;
  double require_util = 0.0;
  double require_share = 0.0;
  double require_latency = 0.0;
  double require_rob_full = 0.0;
  bool expect_exhausted = false;
  std::vector<std::string> sweeps;
  std::vector<std::string> shapes;
  std::vector<std::string> judge;
  std::string code = "short";
  double decoder_rate = 0.05;
  int decoder_iterations = 20;
  std::vector<double> require_float_bler;
  uint32_t compare_budget = 0;
  std::string apri = "none";
  int channel_code = 2;
  std::vector<double> snr_range{10.0, 30.0};
  std::string dump;
  std::string record;
  std::string port_log;
  std::string port_compare;
  bool ready_cases = false;
  bool ready_bits = true;
  bool verbose = false;
};

bool parse_options(int argc, char** argv, Options& options, std::string& error);
std::string usage();

}  // namespace tb
