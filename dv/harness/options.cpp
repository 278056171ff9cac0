#include "options.h"

#include <cstdlib>
#include <sstream>

namespace tb {

namespace {

std::vector<int> int_list(const std::string& text) {
  std::vector<int> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(std::stoi(item));
  return values;
}

bool stall_pattern(const std::string& text, StallPattern& stall) {
  std::stringstream stream(text);
  std::string tenant, period, low;
  if (!std::getline(stream, tenant, ':') || !std::getline(stream, period, ':') ||
      !std::getline(stream, low)) {
    return false;
  }
  stall.tenant = std::stoi(tenant);
  stall.period = std::stoull(period);
  stall.low = std::stoull(low);
  return stall.period > 0 && stall.low <= stall.period;
}

// a seed may be a readable name, hashed with 64-bit FNV-1a
uint64_t seed_value(const std::string& text) {
  bool digits = !text.empty() && text.find_first_not_of("0123456789") == std::string::npos;
  if (digits) return std::stoull(text);
  uint64_t hash = 14695981039346656037ull;
  for (unsigned char symbol : text) {
    hash ^= symbol;
    hash *= 1099511628211ull;
  }
  return hash;
}

std::vector<double> real_list(const std::string& text) {
  std::vector<double> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(std::stod(item));
  return values;
}

std::vector<std::string> word_list(const std::string& text) {
  std::vector<std::string> words;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) words.push_back(item);
  return words;
}

}  // namespace

std::string usage() {
  return "usage: spt_harness [--variant=array|reduced] [--test=NAME] [--tenants=N] [--layers=N]\n"
         "  [--hog-elems=N] [--hog-jobs=N] [--hog-budget=N] [--victim-elems=N]\n"
         "  [--qam=Q,...] [--snr-db=X] [--budget=N] [--seed=N] [--init-seed=N] [--hog=T] [--list=L] [--sparse=K]\n"
         "  [--group=G] [--elems=N] [--jobs=N] [--backlog=N] [--weights=W,...] [--quotas=Q,...]\n"
         "  [--clip=C] [--threshold=T] [--quantum=Q] [--backpressure=P] [--source-gap=P]\n"
         "  [--stall=T:PERIOD:LOW] [--max-cycles=N] [--watchdog=N] [--sample-period=N] [--window=N]\n"
         "  [--require-rate=X] [--require-util=X] [--require-share=X] [--require-latency=X]\n"
         "  [--require-rob-full=X] [--shapes=LAYERS:GROUP,...] [--judge=qr,rotation]\n"
         "  [--expect-exhausted=0|1] [--sweep=layers,qam,list,sparse] [--dump=PREFIX] [--record=PREFIX]\n"
         "  [--port-log=FILE] [--port-compare=FILE]\n"
         "  [--code=short|long] [--decoder-rate=X] [--decoder-iterations=N] [--require-float-bler=LOW,HIGH]\n"
         "  [--compare-budget=N] [--apri=none|gaussian|zero|uniform|large] [--ready-cases]\n"
         "  [--ready-bits=on|off] [--channel-code=N] [--snr-range=LOW,HIGH] [--verbose]\n";
}

bool parse_options(int argc, char** argv, Options& options, std::string& error) {
  for (int index = 1; index < argc; ++index) {
    std::string arg = argv[index];
    if (arg.rfind("+verilator", 0) == 0) continue;
    if (arg == "--verbose") {
      options.verbose = true;
      continue;
    }
    if (arg == "--ready-cases") {
      options.ready_cases = true;
      continue;
    }
    if (arg == "--help") {
      error = usage();
      return false;
    }
    size_t equals = arg.find('=');
    if (arg.rfind("--", 0) != 0 || equals == std::string::npos) {
      error = "unknown argument " + arg;
      return false;
    }
    std::string key = arg.substr(2, equals - 2);
    std::string value = arg.substr(equals + 1);
    try {
      if (key == "variant") options.variant = value;
      else if (key == "test") options.test = value;
      else if (key == "tenants") options.tenants = std::stoi(value);
      else if (key == "layers") options.layers = std::stoi(value);
      else if (key == "qam") options.qam = int_list(value);
      else if (key == "snr-db") options.snr_db = std::stod(value);
      else if (key == "budget") options.budget = uint32_t(std::stoul(value, nullptr, 0));
      else if (key == "seed") options.seed = seed_value(value);
      else if (key == "init-seed") options.init_seed = seed_value(value);
      else if (key == "hog") options.hog = std::stoi(value);
      else if (key == "hog-elems") options.hog_elems = std::stoi(value);
      else if (key == "hog-jobs") options.hog_jobs = std::stoi(value);
      else if (key == "hog-budget") options.hog_budget = uint32_t(std::stoul(value, nullptr, 0));
      else if (key == "victim-elems") options.victim_elems = std::stoi(value);
      else if (key == "list") options.list = std::stoi(value);
      else if (key == "sparse") options.sparse = std::stoi(value);
      else if (key == "group") options.group = std::stoi(value);
      else if (key == "elems") options.elems = std::stoi(value);
      else if (key == "jobs") options.jobs = std::stoi(value);
      else if (key == "backlog") options.backlog = std::stoi(value);
      else if (key == "weights") options.weights = int_list(value);
      else if (key == "quotas") options.quotas = int_list(value);
      else if (key == "clip") options.clip = std::stoi(value);
      else if (key == "threshold") options.threshold = std::stoi(value);
      else if (key == "quantum") options.quantum = std::stoi(value);
      else if (key == "backpressure") options.backpressure = std::stod(value);
      else if (key == "source-gap") options.source_gap = std::stod(value);
      else if (key == "max-cycles") options.max_cycles = std::stoull(value);
      else if (key == "watchdog") options.watchdog = std::stoull(value);
      else if (key == "sample-period") options.sample_period = std::stoull(value);
      else if (key == "window") options.window = std::stoull(value);
      else if (key == "require-rate") options.require_rate = std::stod(value);
      else if (key == "require-util") options.require_util = std::stod(value);
      else if (key == "require-share") options.require_share = std::stod(value);
      else if (key == "require-latency") options.require_latency = std::stod(value);
      else if (key == "require-rob-full") options.require_rob_full = std::stod(value);
      else if (key == "sweep") options.sweeps = word_list(value);
      else if (key == "shapes") options.shapes = word_list(value);
      else if (key == "judge") options.judge = word_list(value);
      else if (key == "code") options.code = value;
      else if (key == "decoder-rate") options.decoder_rate = std::stod(value);
      else if (key == "decoder-iterations") options.decoder_iterations = std::stoi(value);
      else if (key == "require-float-bler") options.require_float_bler = real_list(value);
      else if (key == "compare-budget") options.compare_budget = uint32_t(std::stoul(value, nullptr, 0));
      else if (key == "dump") options.dump = value;
      else if (key == "apri") options.apri = value;
      else if (key == "channel-code") options.channel_code = std::stoi(value);
      else if (key == "snr-range") options.snr_range = real_list(value);
      else if (key == "record") options.record = value;
      else if (key == "port-log") options.port_log = value;
      else if (key == "port-compare") options.port_compare = value;
      else if (key == "ready-bits") {
        if (value != "on" && value != "off") {
          error = "--ready-bits must be on or off";
          return false;
        }
        options.ready_bits = value == "on";
      } else if (key == "expect-exhausted") options.expect_exhausted = std::stoi(value) != 0;
      else if (key == "stall") {
        StallPattern stall;
        if (!stall_pattern(value, stall)) {
          error = "bad stall pattern " + value;
          return false;
        }
        options.stalls.push_back(stall);
      } else {
        error = "unknown option --" + key;
        return false;
      }
    } catch (const std::exception&) {
      error = "bad value in " + arg;
      return false;
    }
  }
  if (options.tenants < 1 || options.tenants > 4) {
    error = "--tenants must be 1 to 4";
    return false;
  }
  if (options.hog >= options.tenants) {
    error = "--hog names a tenant that does not run";
    return false;
  }
  for (const auto& sweep : options.sweeps) {
    if (sweep != "layers" && sweep != "qam" && sweep != "list" && sweep != "sparse") {
      error = "unknown sweep " + sweep;
      return false;
    }
  }
  if (!options.require_float_bler.empty() && options.require_float_bler.size() != 2) {
    error = "--require-float-bler takes a low and a high rate";
    return false;
  }
  if (options.decoder_rate <= 0.0 || options.decoder_iterations < 1) {
    error = "--decoder-rate and --decoder-iterations must be positive";
    return false;
  }
  if (options.apri != "none" && options.apri != "gaussian" && options.apri != "zero" && options.apri != "uniform" &&
      options.apri != "large") {
    error = "--apri must be none, gaussian, zero, uniform or large";
    return false;
  }
  if (options.snr_range.size() != 2 || options.channel_code < 0 || options.channel_code > 32767) {
    error = "--snr-range takes a low and a high SNR, and --channel-code a code magnitude";
    return false;
  }
  if (options.variant != "array" && options.variant != "reduced") {
    error = "--variant must be array or reduced";
    return false;
  }
  return true;
}

}  // namespace tb
