#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "bench.h"
#include "ldpc.h"
#include "link_decoders.h"
#include "link_float.h"
#include "link_source.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

// the float detector enumerates at most this many hypotheses an element (4-layer 16-QAM, 2-layer 256-QAM)
constexpr uint64_t kFloatHypotheses = 1u << 16;
constexpr double kDecoderBurst = 2.0;
constexpr double kHogSnrDb = 0.0;

}  // namespace

Decoders::Decoders(const Options& opt, const LdpcCode& code)
    : opt_(opt), code_(code), decoder_(code, opt.decoder_iterations) {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    auto& link = tenants_[size_t(tenant)];
    link.profile.layers = opt.layers;
    link.profile.qam = opt.qam.empty() ? 4 : opt.qam.front();
    link.profile.snr_db = opt.snr_db;
    link.profile.group = uint32_t(opt.group);
    std::seed_seq sequence{uint32_t(opt.seed), uint32_t(opt.seed >> 32), uint32_t(tenant), 1u};
    link.bits.seed(sequence);
  }
}

bool Decoders::ready(int tenant, uint64_t) {
  auto& link = tenants_[size_t(tenant)];
  if (link.stalled) return false;
  link.credit = std::min(kDecoderBurst, link.credit + opt_.decoder_rate);
  return link.credit >= 1.0;
}

DecodeResult Decoders::decode(const LinkBlock& block, const std::vector<int8_t>& llrs) const {
  std::vector<int8_t> word(llrs.begin() + long(block.first), llrs.begin() + long(block.first) + code_.n());
  return decoder_.decode(word);
}

// true when the decoded information bits differ from the block's
bool Decoders::wrong(const LinkBlock& block, const DecodeResult& result) const {
  return !std::equal(block.info.begin(), block.info.end(), result.bits.begin());
}

const LinkJob* Decoders::find(const Job& job) const {
  auto found = jobs_.find(&job);
  return found == jobs_.end() ? nullptr : &found->second;
}

// Blocks follow one another through the job's coded bits, element by element, and may cross
// channel groups. The bits after the last whole block are random filler that no decoder reads.
Job& Decoders::add_job(Bench& bench, int tenant, JobSpec spec, bool with_float) {
  auto& link = tenants_[size_t(tenant)];
  if (!link.source) link.source = std::make_unique<LinkSource>(link.profile, opt_.seed * 4 + uint64_t(tenant));
  const Descriptor& desc = spec.desc;
  int bits_per_element = coded_bits(desc);
  size_t total = size_t(desc.elems) * size_t(bits_per_element);
  size_t blocks = total / size_t(code_.n());
  if (!blocks) bench.fail("a job of " + std::to_string(total) + " coded bits holds no block of " + code_.name());

  LinkJob record;
  record.bits_per_element = bits_per_element;
  record.with_float = with_float && max_log_hypotheses(desc) <= kFloatHypotheses;
  record.extrinsic.assign(total, 0);
  std::vector<uint8_t> coded;
  for (size_t index = 0; index < blocks; ++index) {
    LinkBlock block;
    block.first = coded.size();
    block.info.resize(size_t(code_.k()));
    for (auto& bit : block.info) bit = uint8_t(link.bits() & 1u);
    auto word = code_.encode(block.info);
    coded.insert(coded.end(), word.begin(), word.end());
    record.blocks.push_back(std::move(block));
  }
  while (coded.size() < total) coded.push_back(uint8_t(link.bits() & 1u));

  std::vector<std::vector<uint8_t>> bits(desc.elems);
  for (uint32_t element = 0; element < desc.elems; ++element) {
    auto first = coded.begin() + long(element) * bits_per_element;
    bits[element].assign(first, first + bits_per_element);
  }
  spec.desc.nvar = link.source->noise(spec.desc);
  spec.channel.snr_db = link.profile.snr_db;
  JobData data = link.source->make(spec.desc, bits);
  uint32_t group = desc.group ? desc.group : desc.elems;
  if (data.received.size() != desc.elems || data.channel.size() != (desc.elems + group - 1) / group) {
    bench.fail("the link source gave " + std::to_string(data.received.size()) + " elements and " +
               std::to_string(data.channel.size()) + " channel groups for a job of " + std::to_string(desc.elems));
  }
  data.bits = bits;

  // exhaustive max-log on the same codes, quantized as the output quantizes, through the same decoder
  if (record.with_float && data.received.size() == desc.elems) {
    std::vector<int8_t> llrs;
    for (uint32_t element = 0; element < desc.elems; ++element) {
      auto values = max_log_llrs(spec.desc, data.channel[element / group], data.received[element]);
      for (double value : values) llrs.push_back(llr_byte(value, opt_.clip));
    }
    for (auto& block : record.blocks) {
      block.float_error = wrong(block, decode(block, llrs));
      ++link.counts.float_blocks;
      link.counts.float_errors += block.float_error;
    }
  }
  link.counts.blocks_sent += blocks;

  Job& job = bench.add_job(tenant, spec, std::move(data));
  jobs_[&job] = std::move(record);
  return job;
}

Job& Decoders::add_soft_job(Bench& bench, const Decoders& earlier, const Job& job) {
  const LinkJob* before = earlier.find(job);
  if (!before) throw std::logic_error("a soft pass needs a job of an earlier link pass");
  int tenant = job.tenant;
  auto& link = tenants_[size_t(tenant)];
  for (const auto& block : before->blocks) {
    if (!block.decoded) bench.fail("tenant " + std::to_string(tenant) + " soft pass of a block never decoded");
  }

  LinkJob record;
  record.bits_per_element = before->bits_per_element;
  record.extrinsic.assign(before->extrinsic.size(), 0);
  for (const auto& block : before->blocks) {
    LinkBlock copy;
    copy.first = block.first;
    copy.info = block.info;
    record.blocks.push_back(std::move(copy));
  }

  JobSpec spec = job.spec;
  spec.desc.flags |= kDescFlagApri;
  JobData data = job.data;
  size_t bits = size_t(record.bits_per_element);
  data.apri.assign(data.bits.size(), std::vector<int8_t>(bits, 0));
  for (size_t element = 0; element < data.apri.size(); ++element) {
    for (size_t bit = 0; bit < bits && element * bits + bit < before->extrinsic.size(); ++bit) {
      data.apri[element][bit] = before->extrinsic[element * bits + bit];
    }
  }
  link.counts.blocks_sent += record.blocks.size();

  Job& soft = bench.add_job(tenant, spec, std::move(data));
  jobs_[&soft] = std::move(record);
  return soft;
}

void Decoders::take(int tenant, const Job& job, uint32_t, const std::vector<uint8_t>& bytes, uint64_t cycle) {
  auto& link = tenants_[size_t(tenant)];
  link.credit -= 1.0;
  auto found = jobs_.find(&job);
  if (found == jobs_.end()) return;
  LinkJob& record = found->second;
  if (!link.counts.first_in) link.counts.first_in = cycle;
  for (int bit = 0; bit < record.bits_per_element && bit < int(bytes.size()); ++bit) {
    record.llrs.push_back(int8_t(bytes[size_t(bit)]));
  }
  while (record.next_block < record.blocks.size() &&
         record.llrs.size() >= record.blocks[record.next_block].first + size_t(code_.n())) {
    LinkBlock& block = record.blocks[record.next_block++];
    std::vector<int8_t> word(record.llrs.begin() + long(block.first),
                             record.llrs.begin() + long(block.first) + code_.n());
    DecodeResult result = decoder_.decode(word);
    auto extrinsic = extrinsic_bytes(result, word);
    std::copy(extrinsic.begin(), extrinsic.end(), record.extrinsic.begin() + long(block.first));
    block.decoded = true;
    block.error = wrong(block, result);
    link.counts.errors += block.error;
    link.counts.iterations += uint64_t(result.iterations);
    link.counts.info_bits += uint64_t(code_.k());
    ++link.counts.blocks;
    link.counts.last_decoded = cycle;
  }
}

void Decoders::report(const Bench& bench, const std::string& title) const {
  std::printf("%s: code %s (n %d, k %d), at most %d iterations, %.3f elements a cycle a decoder\n", title.c_str(),
              code_.name().c_str(), code_.n(), code_.k(), opt_.decoder_iterations, opt_.decoder_rate);
  std::printf("  %-6s %7s %7s %11s %13s %10s %10s %11s %9s %9s\n", "tenant", "sent", "blocks", "RTL errors",
              "float errors", "RTL BLER", "float BLER", "iterations", "Mbit/s", "mismatch");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    const LinkCounts& counts = tenants_[size_t(tenant)].counts;
    if (!counts.blocks_sent) continue;
    double span = double(counts.last_decoded - counts.first_in);
    double rate = span > 0 ? double(counts.info_bits) / span * kClockHz / 1e6 : 0.0;
    char floats[32] = "-";
    char float_bler[32] = "-";
    if (counts.float_blocks) {
      std::snprintf(floats, sizeof floats, "%llu", (unsigned long long)counts.float_errors);
      std::snprintf(float_bler, sizeof float_bler, "%.4f", double(counts.float_errors) / double(counts.float_blocks));
    }
    std::printf("  %-6d %7llu %7llu %11llu %13s %10.4f %10s %11.2f %9.1f %9llu\n", tenant,
                (unsigned long long)counts.blocks_sent, (unsigned long long)counts.blocks,
                (unsigned long long)counts.errors, floats,
                counts.blocks ? double(counts.errors) / double(counts.blocks) : 0.0, float_bler,
                counts.blocks ? double(counts.iterations) / double(counts.blocks) : 0.0, rate,
                (unsigned long long)bench.stats(tenant).mismatches);
  }
}

void link_setup(Bench& bench, uint32_t mask) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if ((mask >> tenant) & 1u) bench.configure(tenant, 1, int(kLinkQuota), opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
}

namespace {

// every tenant's blocks at one budget, each job decoded as it leaves
std::array<LinkCounts, kTenants> link_pass(Bench& bench, uint32_t budget, bool with_float, const std::string& title) {
  const Options& opt = bench.options();
  const LdpcCode& code = LdpcCode::get(opt.code);
  Decoders decoders(opt, code);
  bench.set_consumer(&decoders);
  link_setup(bench, tenant_mask(opt.tenants));
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      JobSpec spec = base_spec(opt);
      spec.desc.budget = budget;
      decoders.add_job(bench, tenant, spec, with_float);
    }
  }
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report(title);
  decoders.report(bench, title);
  bench.set_consumer(nullptr);

  std::array<LinkCounts, kTenants> counts;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    counts[size_t(tenant)] = decoders.counts(tenant);
    const LinkCounts& mine = counts[size_t(tenant)];
    if (mine.blocks != mine.blocks_sent) {
      bench.fail("tenant " + std::to_string(tenant) + " decoded " + std::to_string(mine.blocks) + " of " +
                 std::to_string(mine.blocks_sent) + " blocks");
    }
  }
  return counts;
}

int test_link(Bench& bench) {
  const Options& opt = bench.options();
  auto counts = link_pass(bench, opt.budget, true, "link at budget " + std::to_string(opt.budget));

  uint64_t float_blocks = 0;
  uint64_t float_errors = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    const LinkCounts& mine = counts[size_t(tenant)];
    std::string who = "tenant " + std::to_string(tenant);
    if (!mine.float_blocks) {
      bench.fail(who + " has no block from the floating-point detector to compare with");
      continue;
    }
    float_blocks += mine.float_blocks;
    float_errors += mine.float_errors;
    if (double(mine.errors) > 1.1 * double(mine.float_errors) + 2.0) {
      bench.fail(who + ": " + std::to_string(mine.errors) + " block errors from the RTL's LLRs against " +
                 std::to_string(mine.float_errors) + " from the floating-point detector, more than 10 % plus two");
    }
  }
  if (opt.require_float_bler.size() == 2 && float_blocks) {
    double rate = double(float_errors) / double(float_blocks);
    std::printf("floating-point detector: %llu block errors in %llu blocks, BLER %.4f\n",
                (unsigned long long)float_errors, (unsigned long long)float_blocks, rate);
    if (rate < opt.require_float_bler[0] || rate > opt.require_float_bler[1]) {
      bench.fail("the floating-point detector's BLER " + std::to_string(rate) + " is outside " +
                 std::to_string(opt.require_float_bler[0]) + " to " + std::to_string(opt.require_float_bler[1]) +
                 ", so the condition does not test the detector");
    }
  }

  // the same blocks again at another budget, reported beside the first pass
  if (opt.compare_budget) {
    bench.hold_reset(4);
    bench.run_until([&] { return !bench.in_reset(); }, 100, "reset release");
    bench.clear_stats();
    auto other = link_pass(bench, opt.compare_budget, false, "link at budget " + std::to_string(opt.compare_budget));
    std::printf("block errors by budget, the same blocks:\n  %-6s %7s %12s %12s %12s\n", "tenant", "blocks",
                ("budget " + std::to_string(opt.budget)).c_str(), ("budget " + std::to_string(opt.compare_budget)).c_str(),
                "float");
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      const LinkCounts& first = counts[size_t(tenant)];
      const LinkCounts& second = other[size_t(tenant)];
      std::printf("  %-6d %7llu %12llu %12llu %12llu\n", tenant, (unsigned long long)first.blocks,
                  (unsigned long long)first.errors, (unsigned long long)second.errors,
                  (unsigned long long)first.float_errors);
    }
  }
  return bench.errors();
}

int test_link_throughput(Bench& bench) {
  const Options& opt = bench.options();
  uint32_t mask = tenant_mask(opt.tenants);
  Decoders decoders(opt, LdpcCode::get(opt.code));
  bench.set_consumer(&decoders);
  link_setup(bench, mask);
  bench.set_checking(true);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) decoders.add_job(bench, tenant, base_spec(opt), false);
  }
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("link throughput");
  decoders.report(bench, "link throughput");
  bench.set_consumer(nullptr);
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    if (decoders.counts(tenant).blocks != decoders.counts(tenant).blocks_sent) {
      bench.fail("tenant " + std::to_string(tenant) + " decoded " + std::to_string(decoders.counts(tenant).blocks) +
                 " of " + std::to_string(decoders.counts(tenant).blocks_sent) + " blocks");
    }
  }
  return check_throughput(bench, mask);
}

// the hog submits rank-deficient jobs at low SNR and its decoder never takes an element
int test_link_isolation(Bench& bench) {
  const Options& opt = bench.options();
  const LdpcCode& code = LdpcCode::get(opt.code);
  int hog = opt.hog >= 0 ? opt.hog : 0;
  uint32_t mask = tenant_mask(opt.tenants);
  uint32_t others = mask & ~(1u << hog);
  auto add_others = [&](Decoders& decoders) {
    for (int job = 0; job < opt.jobs; ++job) {
      for (int tenant = 0; tenant < opt.tenants; ++tenant) {
        if (tenant != hog) decoders.add_job(bench, tenant, base_spec(opt), false);
      }
    }
  };

  // the same load with the hog idle
  Decoders quiet(opt, code);
  bench.set_consumer(&quiet);
  link_setup(bench, mask);
  bench.gen().rng().seed(opt.seed + 1000);
  add_others(quiet);
  bench.run_until([&] { return tenants_idle(bench, others); }, opt.max_cycles, "the load with the hog idle");
  auto idle = mean_latency(bench);
  bench.report("hog idle");
  quiet.report(bench, "hog idle");

  bench.hold_reset(4);
  bench.run_until([&] { return !bench.in_reset(); }, 100, "reset release");
  bench.clear_stats();
  Decoders decoders(opt, code);
  bench.set_consumer(&decoders);
  LinkProfile hog_profile;
  hog_profile.layers = opt.layers;
  hog_profile.qam = opt.qam.empty() ? 4 : opt.qam.front();
  hog_profile.snr_db = kHogSnrDb;
  hog_profile.group = uint32_t(opt.group);
  hog_profile.rank_deficient = true;
  decoders.set_profile(hog, hog_profile);
  decoders.stall(hog, true);
  link_setup(bench, mask);
  bench.set_checking(true);
  bench.gen().rng().seed(opt.seed + 1000);
  add_others(decoders);
  for (int job = 0; job < opt.hog_jobs; ++job) {
    JobSpec spec = base_spec(opt);
    spec.desc.elems = uint32_t(std::min(opt.elems, opt.hog_elems));
    spec.desc.budget = opt.hog_budget ? opt.hog_budget : opt.budget;
    decoders.add_job(bench, hog, spec, false);
  }
  bench.run_until([&] { return tenants_idle(bench, others); }, opt.max_cycles, "the load beside the hog");
  auto busy = mean_latency(bench);
  bench.report("hog's decoder stalled");
  decoders.report(bench, "hog's decoder stalled");
  auto span = backlogged_span(bench, others);
  double worst = worst_share(bench, others, mask, span.first, span.second);
  hog_rob_full(bench, hog, span.first, span.second);

  // release the hog's decoder only once its reset is in force, so none of its elements leave
  bench.reset_tenant(hog, false);
  bench.run_until([&] { return bench.reset_cycle(hog) != ~uint64_t(0); }, 200000, "the hog's reset write");
  std::printf("tenant %d elements out before its reset: %llu\n", hog, (unsigned long long)bench.stats(hog).elements);
  if (bench.stats(hog).elements) bench.fail("the hog's stalled decoder took elements");
  decoders.stall(hog, false);
  bench.axil_settle();
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("after the hog's reset");
  bench.set_consumer(nullptr);

  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!((others >> tenant) & 1u)) continue;
    const LinkCounts& counts = decoders.counts(tenant);
    if (counts.blocks != counts.blocks_sent) {
      bench.fail("tenant " + std::to_string(tenant) + " decoded " + std::to_string(counts.blocks) + " of " +
                 std::to_string(counts.blocks_sent) + " blocks beside the hog");
    }
  }
  return judge_isolation(bench, worst, others, idle, busy);
}

}  // namespace

void add_link_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["link"] = test_link;
  tests["link_throughput"] = test_link_throughput;
  tests["link_isolation"] = test_link_isolation;
  add_soft_link_tests(tests);
}

}  // namespace tb
