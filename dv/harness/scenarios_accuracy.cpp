#include <cstdio>
#include <cstdlib>
#include <filesystem>
#include <fstream>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"

namespace tb {

namespace {

constexpr uint32_t kExhaustedBit = 1u << 9;

// flags of a results record
constexpr int kResultExhausted = 1;
constexpr int kResultApri = 2;

void write_pairs(std::ofstream& out, const std::vector<Cplx16>& values) {
  for (const auto& value : values) out << ' ' << value[0] << ' ' << value[1];
}

// case file of the float model, with the codes that went into the ports
void write_cases(std::ofstream& out, const Options& opt, const std::vector<const Job*>& jobs) {
  out << "# spt_harness --test=accuracy --layers=" << opt.layers << " --snr-db=" << opt.snr_db
      << " --seed=" << opt.seed << "\n";
  for (const Job* job : jobs) {
    const Descriptor& desc = job->spec.desc;
    uint32_t group = desc.group ? desc.group : desc.elems;
    out << "job " << desc.layers << ' ' << group << ' ' << desc.nvar << ' ' << job->snapshot.clip;
    for (uint32_t layer = 0; layer < desc.layers; ++layer) {
      out << ' ' << (1 << qam_bits(layer_qam(desc.qam, int(layer))));
    }
    out << "\n";
    for (uint32_t element = 0; element < desc.elems; ++element) {
      if (element % group == 0) {
        out << "chan";
        write_pairs(out, job->data.channel[element / group]);
        out << "\n";
      }
      // the a-priori bytes of a flagged job's element, in output order, ahead of its samples
      if (element < job->data.apri.size()) {
        out << "apri";
        for (int8_t value : job->data.apri[element]) out << ' ' << int(value);
        out << "\n";
      }
      out << "elem";
      write_pairs(out, job->data.received[element]);
      out << "\n";
    }
  }
}

// results file with the block's own LLR bytes; the hard bits and node counts are not visible
void write_results(std::ofstream& out, const std::vector<const Job*>& jobs) {
  uint64_t index = 0;
  for (const Job* job : jobs) {
    size_t bits = size_t(coded_bits(job->spec.desc));
    bool flagged = (job->spec.desc.flags & kDescFlagApri) != 0;
    for (const auto& element : job->outputs) {
      int flags = ((element.user & kExhaustedBit) ? kResultExhausted : 0) | (flagged ? kResultApri : 0);
      out << "res " << index++ << ' ' << flags << " - -";
      for (size_t bit = 0; bit < bits; ++bit) out << ' ' << int(int8_t(element.bytes[bit]));
      out << "\n";
    }
  }
}

}  // namespace

int test_accuracy(Bench& bench) {
  const Options& opt = bench.options();
  if (opt.dump.empty()) {
    bench.fail("the accuracy test needs --dump=PREFIX for its case and results files");
    return bench.errors();
  }
  std::string cases_path = opt.dump + ".cases";
  std::string results_path = opt.dump + ".res";
  std::remove(cases_path.c_str());
  std::remove(results_path.c_str());

  uint32_t mask = (1u << opt.tenants) - 1;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.add_job(tenant, base_spec(opt));
  }
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("accuracy run");

  // every element must be out once, whole, before the files are written
  std::vector<const Job*> jobs;
  uint64_t elements = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (const auto& job : bench.jobs(tenant)) {
      std::string who = "tenant " + std::to_string(tenant) + " job " + std::to_string(job->index);
      size_t bytes = size_t(coded_bits(job->spec.desc));
      if (!job->submitted || job->outcome.fault != 0) {
        bench.fail(who + " was not accepted cleanly, so its elements cannot be compared");
        continue;
      }
      if (job->outputs.size() != job->spec.desc.elems) {
        bench.fail(who + " gave " + std::to_string(job->outputs.size()) + " elements of " +
                   std::to_string(job->spec.desc.elems));
        continue;
      }
      bool whole = true;
      for (const auto& element : job->outputs) whole = whole && element.bytes.size() >= bytes;
      if (!whole) {
        bench.fail(who + " has an element shorter than its " + std::to_string(bytes) + " LLR bytes");
        continue;
      }
      jobs.push_back(job.get());
      elements += job->outputs.size();
    }
  }
  if (!elements) {
    bench.fail("no element to write");
    return bench.errors();
  }

  std::error_code ignored;
  std::filesystem::create_directories(std::filesystem::path(cases_path).parent_path(), ignored);
  std::ofstream cases(cases_path);
  std::ofstream results(results_path);
  if (!cases || !results) {
    bench.fail("cannot create " + cases_path + " or " + results_path);
    return bench.errors();
  }
  write_cases(cases, opt, jobs);
  write_results(results, jobs);
  cases.close();
  results.close();
  if (!cases || !results) {
    bench.fail("writing " + cases_path + " or " + results_path + " failed");
    return bench.errors();
  }
  std::printf("accuracy dump: %llu elements in %s and %s\n", (unsigned long long)elements, cases_path.c_str(),
              results_path.c_str());

  // share of the block's bytes inside the clip, the bits that the LLR rule decides
  uint64_t bits = 0;
  uint64_t unclipped = 0;
  for (const Job* job : jobs) {
    size_t count = size_t(coded_bits(job->spec.desc));
    for (const auto& element : job->outputs) {
      for (size_t bit = 0; bit < count; ++bit) {
        ++bits;
        unclipped += std::abs(int(int8_t(element.bytes[bit]))) < job->snapshot.clip;
      }
    }
  }
  std::printf("unclipped share of the block's LLR bytes: %.4f of %llu\n", double(unclipped) / double(bits),
              (unsigned long long)bits);
  if (opt.apri != "none" && unclipped == 0) bench.fail("every extrinsic LLR reached the clip");
  return bench.errors();
}

}  // namespace tb
