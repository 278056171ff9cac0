#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "options.h"
#include "spt_model.h"

namespace tb {

// run end and job outcomes
int finish(Bench& bench, const std::string& title);
void expect_whole(Bench& bench, const Job& job, const std::string& what);
void expect_close(Bench& bench, const Job& job, int code, uint32_t accepted, const std::string& what);
void expect_change(Bench& bench, uint32_t before, uint32_t after, uint32_t change, const std::string& what);

// LAST_DONE and LAST_FAULT of the job's tenant against the model's completions of the two jobs
inline void expect_last_reports(Bench& bench, const Job& completed, const Job* faulted) {
  const uint32_t page = reg::page(completed.tenant);
  const uint32_t mask = 0x80000FFFu;
  auto report = [&](const Job& job, uint32_t offset, const std::string& name) {
    JobDone done;
    if (!job.submitted || !bench.completion(job.tenant, job.outcome.tag, done)) {
      bench.fail(name + ": tag " + std::to_string(job.outcome.tag) + " has no completion in the model");
      return;
    }
    if (offset == reg::last_fault && !done.fault) {
      bench.fail(name + ": the model completes tag " + std::to_string(job.outcome.tag) + " without a fault");
    }
    bench.expect_read(page + offset, (1u << 31) | (uint32_t(done.fault) << 8) | uint32_t(done.tag), name, mask);
  };
  report(completed, reg::last_done, "LAST_DONE");
  if (faulted) report(*faulted, reg::last_fault, "LAST_FAULT");
  bench.axil_settle();
}

// throughput and isolation
int check_throughput(Bench& bench, uint32_t mask);
std::pair<uint64_t, uint64_t> backlogged_span(Bench& bench, uint32_t mask);
double worst_share(Bench& bench, uint32_t others, uint32_t enabled, uint64_t start, uint64_t stop);
std::array<double, kTenants> mean_latency(Bench& bench);
int judge_isolation(Bench& bench, double worst, uint32_t others, const std::array<double, kTenants>& idle,
                    const std::array<double, kTenants>& busy);
double hog_rob_full(Bench& bench, int hog, uint64_t start, uint64_t stop);

// vector reads that the store checker counts
std::array<uint64_t, 2> vector_reads(int tenant, int wait);

// An entry issued in the first decision after an 8-layer issue is read load_beats(8) cycles after its
// issue, behind the whole 8-layer load, and a cycle later when both go to one engine. The bound adds
// one more cycle for an 8-layer load that itself started a cycle late.
inline int read_wait_bound() { return load_beats(kMaxLayers) + 2; }

// tenant masks and setup
inline uint32_t tenant_mask(int tenants) { return (1u << tenants) - 1; }

inline bool bit_of(uint32_t mask, int tenant) { return (mask >> tenant) & 1u; }

inline bool tenants_idle(Bench& bench, uint32_t mask) {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (bit_of(mask, tenant) && !bench.tenant_idle(tenant)) return false;
  }
  return true;
}

inline int weight_for(const Options& opt, int tenant) {
  return tenant < int(opt.weights.size()) ? opt.weights[size_t(tenant)] : 1;
}

inline void enable(Bench& bench, uint32_t mask) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (bit_of(mask, tenant)) bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
}

// jobs and streams
inline JobSpec plain_spec(const Options& opt) {
  JobSpec spec = base_spec(opt);
  spec.desc.flags = 0;
  return spec;
}

// short job at the minimum group of its layer count, L = 2, K = 0
inline JobSpec short_spec(const Options& opt, uint32_t elems, uint32_t layers, uint32_t qam, bool flagged) {
  JobSpec spec = base_spec(opt);
  spec.desc.elems = elems;
  spec.desc.layers = layers;
  spec.desc.group = uint32_t(spt::min_group(int(layers)));
  spec.desc.qam = qam;
  spec.desc.list = 2;
  spec.desc.sparse = 0;
  spec.desc.budget = std::max<uint32_t>(16, 2 * layers);
  spec.desc.flags = flagged ? kDescFlagApri : 0;
  spec.apri_kind = ApriKind::gaussian;
  spec.scenario_driven = true;
  return spec;
}

inline Injection& stream_injection(JobSpec& spec, Stream stream) {
  switch (stream) {
    case Stream::antenna: return spec.antenna;
    case Stream::channel: return spec.chan;
    case Stream::apri: return spec.apri;
    default: return spec.frontend;
  }
}

inline bool is_flagged(const Job& job) { return (job.spec.desc.flags & kDescFlagApri) != 0; }

inline uint32_t apri_beats(const Descriptor& desc) { return uint32_t(coded_bits(desc) + 15) / 16; }

inline bool unit_start(const Job& job, Stream stream, uint32_t beat) {
  switch (stream) {
    case Stream::antenna: return beat % 4 == 0;
    case Stream::channel: return beat % (8 * job.spec.desc.layers) == 0;
    case Stream::apri: return beat % apri_beats(job.spec.desc) == 0;
    default: return job.frontend_unit_start[beat] != 0;
  }
}

inline uint64_t element_overhead(const Descriptor& desc) {
  return uint64_t(load_beats(int(desc.layers)) + coded_bits(desc));
}

inline Stream element_stream(const Bench& bench) { return bench.reduced() ? Stream::frontend : Stream::antenna; }

inline std::vector<Stream> element_streams(const Bench& bench) {
  if (bench.reduced()) return {Stream::frontend};
  return {Stream::antenna, Stream::channel};
}

inline const char* stream_name(Stream stream) {
  switch (stream) {
    case Stream::antenna: return "antenna";
    case Stream::channel: return "channel";
    case Stream::frontend: return "front-end";
    default: return "a-priori";
  }
}

inline std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%X", value);
  return text;
}

}  // namespace tb
