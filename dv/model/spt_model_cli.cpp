#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "spt_model.h"

namespace {

struct Options {
  std::string cases;
  std::string out;
  uint32_t list = 16;
  uint32_t sparse = 16;
  uint32_t budget = (1u << 20) - 1;
  uint32_t cap = (1u << 20) - 1;
  int threshold = 8;
};

[[noreturn]] void usage(const char* message) {
  std::fprintf(stderr, "spt_model_cli: %s\n", message);
  std::fprintf(stderr,
               "usage: spt_model_cli --cases FILE --out FILE [--list L] [--sparse K] [--budget B]\n"
               "                     [--cap C] [--threshold T]\n");
  std::exit(2);
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string name = argv[i];
    if (i + 1 >= argc) usage(("missing value for " + name).c_str());
    const char* value = argv[++i];
    if (name == "--cases")
      options.cases = value;
    else if (name == "--out")
      options.out = value;
    else if (name == "--list")
      options.list = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    else if (name == "--sparse")
      options.sparse = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    else if (name == "--budget")
      options.budget = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    else if (name == "--cap")
      options.cap = static_cast<uint32_t>(std::strtoul(value, nullptr, 0));
    else if (name == "--threshold")
      options.threshold = std::atoi(value);
    else
      usage(("unknown option " + name).c_str());
  }
  if (options.cases.empty() || options.out.empty()) usage("--cases and --out are required");
  return options;
}

[[noreturn]] void fail(const std::string& where, const std::string& message) {
  std::fprintf(stderr, "%s: %s\n", where.c_str(), message.c_str());
  std::exit(1);
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  std::ifstream source(options.cases);
  if (!source) fail(options.cases, "cannot open");
  std::FILE* out = std::fopen(options.out.c_str(), "w");
  if (!out) fail(options.out, "cannot create");
  std::fprintf(out, "# list %u sparse %u budget %u cap %u threshold %d\n", options.list, options.sparse,
               options.budget, options.cap, options.threshold);

  spt::JobConst job;
  spt::QrdResult qr;
  spt::SlotRecord slot;
  bool have_job = false;
  bool have_chan = false;
  bool have_apri = false;
  spt::ApriBytes apri{};
  long flagged = 0;
  int tag = 0;
  long element = 0;
  long exhausted = 0;
  double node_sum = 0.0;
  uint32_t node_max = 0;
  std::string line;
  long number = 0;

  while (std::getline(source, line)) {
    ++number;
    const std::string where = options.cases + ":" + std::to_string(number);
    std::istringstream tokens(line);
    std::string record;
    if (!(tokens >> record) || record[0] == '#') continue;

    if (record == "job") {
      if (have_apri) fail(where, "apri without its elem");
      int layers = 0;
      int group = 0;
      long nvar = 0;
      int clip = 0;
      if (!(tokens >> layers >> group >> nvar >> clip)) fail(where, "bad job record");
      spt::Descriptor desc;
      desc.elems = 1;
      desc.group = static_cast<uint32_t>(group);
      desc.layers = static_cast<uint32_t>(layers);
      desc.nvar = static_cast<uint32_t>(nvar);
      desc.list = options.list;
      desc.sparse = options.sparse;
      desc.budget = options.budget;
      for (int l = 0; l < layers; ++l) {
        int order = 0;
        if (!(tokens >> order) || spt::qam_from_order(order) < 0 || l >= spt::kMaxLayers)
          fail(where, "bad qam order");
        desc.qam[l] = spt::qam_from_order(order);
      }
      job = spt::job_constants(desc, clip, options.threshold, options.cap);
      if (job.fault != spt::kFaultNone && job.fault != spt::kFaultGroup)
        fail(where, "descriptor faults with code " + std::to_string(job.fault));
      have_job = true;
      have_chan = false;
      ++tag;
    } else if (record == "chan") {
      if (!have_job) fail(where, "chan before job");
      spt::Channel h{};
      for (uint32_t c = 0; c < job.desc.layers; ++c) {
        for (int r = 0; r < spt::kPorts; ++r) {
          if (!(tokens >> h[r][c].re >> h[r][c].im)) fail(where, "short chan record");
        }
      }
      qr = spt::qrd_group(h, static_cast<int>(job.desc.layers), job.sigma);
      slot = spt::slot_record(job, tag, qr);
      have_chan = true;
    } else if (record == "apri") {
      if (!have_job) fail(where, "apri before job");
      if (have_apri) fail(where, "two apri records for one elem");
      const int bits = spt::coded_bits(job.desc.qam, static_cast<int>(job.desc.layers));
      apri = spt::ApriBytes{};
      for (int i = 0; i < bits; ++i) {
        int value = 0;
        if (!(tokens >> value) || value < -128 || value > 127) fail(where, "bad a-priori byte");
        apri[i] = static_cast<int8_t>(value);
      }
      std::string extra;
      if (tokens >> extra) fail(where, "more a-priori bytes than coded bits");
      have_apri = true;
    } else if (record == "elem") {
      if (!have_chan) fail(where, "elem before chan");
      spt::Received y{};
      for (int r = 0; r < spt::kPorts; ++r) {
        if (!(tokens >> y[r].re >> y[r].im)) fail(where, "short elem record");
      }
      spt::LoadRecord load;
      load.elem_tag = tag & 0xff;
      load.index = static_cast<int>(element & 0xffff);
      load.slot = slot;
      load.ybar = spt::rotate(qr, y);
      if (have_apri) spt::set_apri(load, apri);
      const spt::ElementResult result = spt::search_element(spt::parse_load(spt::pack_load(load)));

      std::string hard;
      for (int bit : result.ml_bits) hard += bit ? '1' : '0';
      const int flags = (result.exhausted ? 1 : 0) | (have_apri ? 2 : 0);
      std::fprintf(out, "res %ld %d %u %s", element, flags, result.nodes, hard.c_str());
      for (int code : result.llr) std::fprintf(out, " %d", code);
      std::fputc('\n', out);

      exhausted += result.exhausted ? 1 : 0;
      node_sum += result.nodes;
      node_max = std::max(node_max, result.nodes);
      flagged += have_apri ? 1 : 0;
      have_apri = false;
      ++element;
    } else {
      fail(where, "unknown record " + record);
    }
  }
  if (have_apri) fail(options.cases, "apri without its elem");
  std::fclose(out);
  std::printf("%s: %ld elements (%ld flagged), nodes mean %.2f max %u, exhausted %ld\n", options.out.c_str(),
              element, flagged, element ? node_sum / element : 0.0, node_max, exhausted);
  return 0;
}
