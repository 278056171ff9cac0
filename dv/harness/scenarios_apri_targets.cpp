#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "ldpc.h"
#include "link_decoders.h"
#include "link_source.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

// the soft pass is judged only where the first pass leaves errors to correct and the code still works
constexpr double kFirstBlerLow = 0.10;
constexpr double kFirstBlerHigh = 0.50;
constexpr uint64_t kHeldPeriod = 1000;

using PassJobs = std::array<std::vector<const Job*>, kTenants>;

PassJobs first_pass(Bench& bench, Decoders& decoders, bool with_float) {
  const Options& opt = bench.options();
  PassJobs jobs;
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      jobs[size_t(tenant)].push_back(&decoders.add_job(bench, tenant, base_spec(opt), with_float));
    }
  }
  return jobs;
}

PassJobs soft_pass(Bench& bench, Decoders& decoders, const Decoders& earlier, const PassJobs& first) {
  PassJobs jobs;
  size_t count = 0;
  for (const auto& tenant : first) count = std::max(count, tenant.size());
  for (size_t job = 0; job < count; ++job) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      const auto& mine = first[size_t(tenant)];
      if (job < mine.size()) jobs[size_t(tenant)].push_back(&decoders.add_soft_job(bench, earlier, *mine[job]));
    }
  }
  return jobs;
}

void require_decoded(Bench& bench, const Decoders& decoders, uint32_t mask, const std::string& pass) {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!((mask >> tenant) & 1u)) continue;
    const LinkCounts& counts = decoders.counts(tenant);
    if (counts.blocks != counts.blocks_sent) {
      bench.fail("tenant " + std::to_string(tenant) + " decoded " + std::to_string(counts.blocks) + " of " +
                 std::to_string(counts.blocks_sent) + " blocks in the " + pass);
    }
  }
}

// what the decoder handed the detector, against the bits sent
void print_apri(const PassJobs& jobs) {
  uint64_t bytes = 0;
  uint64_t agree = 0;
  uint64_t zero = 0;
  uint64_t saturated = 0;
  uint64_t magnitude = 0;
  for (const auto& tenant : jobs) {
    for (const Job* job : tenant) {
      for (size_t element = 0; element < job->data.apri.size(); ++element) {
        const auto& apri = job->data.apri[element];
        const auto& bits = job->data.bits[element];
        for (size_t bit = 0; bit < apri.size() && bit < bits.size(); ++bit) {
          int value = apri[bit];
          ++bytes;
          zero += value == 0;
          agree += value != 0 && (value < 0) == (bits[bit] != 0);
          saturated += value == kApriByteMin || value == kApriByteMax;
          magnitude += uint64_t(std::abs(value));
        }
      }
    }
  }
  if (!bytes) return;
  std::printf("a-priori bytes of the soft pass: %llu, sign of the sent bit %.4f, zero %.4f, saturated %.4f, mean "
              "magnitude %.1f\n",
              (unsigned long long)bytes, double(agree) / double(bytes), double(zero) / double(bytes),
              double(saturated) / double(bytes), double(magnitude) / double(bytes));
}

// an unflagged pass on the link, then the same blocks again with the decoder's extrinsic bytes as
// a-priori LLRs; the soft pass must leave fewer block errors
int test_link_soft(Bench& bench) {
  const Options& opt = bench.options();
  const LdpcCode& code = LdpcCode::get(opt.code);
  uint32_t mask = tenant_mask(opt.tenants);

  Decoders first(opt, code);
  bench.set_consumer(&first);
  link_setup(bench, mask);
  PassJobs first_jobs = first_pass(bench, first, true);
  bench.drain(opt.max_cycles);
  bench.report("first pass");
  first.report(bench, "first pass");
  require_decoded(bench, first, mask, "first pass");

  bench.clear_stats();
  Decoders second(opt, code);
  bench.set_consumer(&second);
  PassJobs soft_jobs = soft_pass(bench, second, first, first_jobs);
  print_apri(soft_jobs);
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("soft pass");
  second.report(bench, "soft pass");
  bench.set_consumer(nullptr);
  require_decoded(bench, second, mask, "soft pass");

  std::printf("block errors by pass, the same blocks:\n  %-6s %7s %7s %7s %7s %7s %7s\n", "tenant", "blocks", "first",
              "soft", "fixed", "broken", "float");
  uint64_t blocks = 0;
  uint64_t first_errors = 0;
  uint64_t soft_errors = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    uint64_t fixed = 0;
    uint64_t broken = 0;
    const auto& before = first_jobs[size_t(tenant)];
    const auto& after = soft_jobs[size_t(tenant)];
    for (size_t job = 0; job < before.size() && job < after.size(); ++job) {
      const LinkJob* one = first.find(*before[job]);
      const LinkJob* two = second.find(*after[job]);
      if (!one || !two) continue;
      for (size_t block = 0; block < one->blocks.size() && block < two->blocks.size(); ++block) {
        fixed += one->blocks[block].error && !two->blocks[block].error;
        broken += !one->blocks[block].error && two->blocks[block].error;
      }
    }
    const LinkCounts& one = first.counts(tenant);
    const LinkCounts& two = second.counts(tenant);
    std::string floats = one.float_blocks ? std::to_string(one.float_errors) : "-";
    std::printf("  %-6d %7llu %7llu %7llu %7llu %7llu %7s\n", tenant, (unsigned long long)one.blocks,
                (unsigned long long)one.errors, (unsigned long long)two.errors, (unsigned long long)fixed,
                (unsigned long long)broken, floats.c_str());
    blocks += one.blocks;
    first_errors += one.errors;
    soft_errors += two.errors;
  }

  double first_rate = blocks ? double(first_errors) / double(blocks) : 0.0;
  double soft_rate = blocks ? double(soft_errors) / double(blocks) : 0.0;
  std::printf("first pass %llu block errors in %llu (BLER %.4f), soft pass %llu (BLER %.4f)\n",
              (unsigned long long)first_errors, (unsigned long long)blocks, first_rate,
              (unsigned long long)soft_errors, soft_rate);
  if (!blocks) {
    bench.fail("no block was decoded");
  } else if (first_rate < kFirstBlerLow || first_rate > kFirstBlerHigh) {
    bench.fail("the first pass's BLER " + std::to_string(first_rate) + " is outside " + std::to_string(kFirstBlerLow) +
               " to " + std::to_string(kFirstBlerHigh) + ", so the condition does not judge the soft pass");
  }
  if (soft_errors >= first_errors) {
    bench.fail("the soft pass left " + std::to_string(soft_errors) + " block errors against " +
               std::to_string(first_errors) + " in the first pass");
  }
  return bench.errors();
}

// the throughput condition with every job of the measured pass flagged, its a-priori bytes from the
// decoder's pass over the same blocks
int test_link_apri_throughput(Bench& bench) {
  const Options& opt = bench.options();
  const LdpcCode& code = LdpcCode::get(opt.code);
  uint32_t mask = tenant_mask(opt.tenants);

  Decoders first(opt, code);
  bench.set_consumer(&first);
  link_setup(bench, mask);
  bench.set_checking(true);
  PassJobs first_jobs = first_pass(bench, first, false);
  bench.drain(opt.max_cycles);
  bench.report("unflagged pass");
  first.report(bench, "unflagged pass");
  require_decoded(bench, first, mask, "unflagged pass");
  std::printf("unflagged pass:\n");
  check_throughput(bench, mask);

  bench.clear_stats();
  Decoders second(opt, code);
  bench.set_consumer(&second);
  PassJobs soft_jobs = soft_pass(bench, second, first, first_jobs);
  print_apri(soft_jobs);
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("flagged pass");
  second.report(bench, "flagged pass");
  bench.set_consumer(nullptr);
  require_decoded(bench, second, mask, "flagged pass");
  std::printf("flagged pass:\n");
  return check_throughput(bench, mask);
}

// CTX_HELD of one tenant, read at a fixed period, with the cycle each answer came back
class HeldWatch {
 public:
  struct Read {
    uint64_t cycle = 0;
    uint32_t value = 0;
  };

  HeldWatch(Bench& bench, int tenant, uint64_t period) : bench_(bench), tenant_(tenant), period_(period) {}

  void poll() {
    // a global reset drops queued accesses with their callbacks
    if (bench_.in_reset()) {
      outstanding_ = false;
      return;
    }
    if (outstanding_ || bench_.now() < next_) return;
    next_ = bench_.now() + period_;
    outstanding_ = true;
    bench_.read(reg::page(tenant_) + reg::ctx_held, [this](uint32_t resp, uint32_t value) {
      outstanding_ = false;
      if (resp != kOkay) {
        bench_.fail("CTX_HELD of tenant " + std::to_string(tenant_) + " answered " + std::to_string(resp));
        return;
      }
      reads_.push_back({bench_.now(), value});
    });
  }

  const std::vector<Read>& reads() const { return reads_; }

 private:
  Bench& bench_;
  int tenant_;
  uint64_t period_;
  uint64_t next_ = 0;
  bool outstanding_ = false;
  std::vector<Read> reads_;
};

// The windows are those of the share. In each the hog must spend node expansions, and every read
// of its CTX_HELD there must find its whole quota held.
void judge_hog_load(Bench& bench, const HeldWatch& watch, int hog, uint64_t start, uint64_t stop) {
  const Options& opt = bench.options();
  const auto& samples = bench.samples();
  const auto& reads = watch.reads();
  std::string who = "tenant " + std::to_string(hog);
  size_t windows = 0;
  size_t idle = 0;
  size_t unread = 0;
  uint64_t least_nodes = ~uint64_t(0);
  uint32_t least_held = kLinkQuota;
  for (size_t first = 0; first < samples.size(); ++first) {
    if (samples[first].cycle < start) continue;
    size_t last = first;
    while (last < samples.size() && samples[last].cycle < samples[first].cycle + opt.window) ++last;
    if (last >= samples.size() || samples[last].cycle > stop) break;
    ++windows;
    uint64_t spent = uint32_t(samples[last].nodes[size_t(hog)] - samples[first].nodes[size_t(hog)]);
    least_nodes = std::min(least_nodes, spent);
    idle += spent == 0;
    size_t seen = 0;
    for (const auto& read : reads) {
      if (read.cycle < samples[first].cycle || read.cycle > samples[last].cycle) continue;
      ++seen;
      least_held = std::min(least_held, read.value);
    }
    unread += seen == 0;
  }
  std::printf("%s in %zu windows of %llu cycles: least node expansions in a window %llu, least CTX_HELD read %u of "
              "its quota of %u (%zu reads in the run)\n",
              who.c_str(), windows, (unsigned long long)opt.window,
              (unsigned long long)(windows ? least_nodes : 0), least_held, kLinkQuota, reads.size());
  if (!windows) {
    bench.fail(who + " has no measured window to judge its load in");
    return;
  }
  if (idle) bench.fail(who + " spent no node expansion in " + std::to_string(idle) + " measured windows");
  if (unread) bench.fail(who + " has no CTX_HELD read in " + std::to_string(unread) + " measured windows");
  if (least_held < kLinkQuota) {
    bench.fail(who + " held " + std::to_string(least_held) + " contexts in a measured window, below its quota of " +
               std::to_string(kLinkQuota));
  }
}

// The hog submits flagged jobs on the rank-deficient channel. Its a-priori units are drawn once from
// the consistent Gaussian model and sent as fast as its ready bit allows, while its decoder is stalled.
int test_link_apri_isolation(Bench& bench) {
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
  hog_profile.snr_db = LinkSource::kRankDeficientSnrDb;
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
    spec.desc.flags |= kDescFlagApri;
    spec.apri_kind = ApriKind::gaussian;
    decoders.add_job(bench, hog, spec, false);
  }
  HeldWatch watch(bench, hog, kHeldPeriod);
  bench.run_until(
      [&] {
        watch.poll();
        return tenants_idle(bench, others);
      },
      opt.max_cycles, "the load beside the hog");
  auto busy = mean_latency(bench);
  bench.report("hog's decoder stalled");
  decoders.report(bench, "hog's decoder stalled");
  auto span = backlogged_span(bench, others);
  double worst = worst_share(bench, others, mask, span.first, span.second);
  judge_hog_load(bench, watch, hog, span.first, span.second);
  Counters hog_counts = bench.model_counters(hog);
  std::printf("tenant %d a-priori beats taken %u, elements accepted %u\n", hog, hog_counts.apri_in,
              hog_counts.elems_in);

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
  require_decoded(bench, decoders, others, "run beside the hog");
  return judge_isolation(bench, worst, others, idle, busy);
}

}  // namespace

void add_soft_link_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["link_soft"] = test_link_soft;
  tests["link_apri_throughput"] = test_link_apri_throughput;
  tests["link_apri_isolation"] = test_link_apri_isolation;
}

}  // namespace tb
