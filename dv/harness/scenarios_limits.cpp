#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr int kRobEntries = 256;
constexpr int kRSlots = 8;
constexpr int kWideLayers = 8;
constexpr int kQuota = 32;
constexpr uint32_t kLendLimitReset = 512;
constexpr int kSmallJobs = 16;
constexpr uint32_t kSmallElements = 4;

void start_tenants(Bench& bench, const std::array<int, kTenants>& quotas) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    bench.configure(tenant, weight_for(opt, tenant), quotas[size_t(tenant)], opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(0xF);
  bench.axil_settle();
}

bool others_idle(Bench& bench, int tenant) {
  for (int other = 0; other < kTenants; ++other) {
    if (other != tenant && !bench.tenant_idle(other)) return false;
  }
  return true;
}

bool input_closed(Bench& bench, const Job& job) {
  if (bench.reduced()) return job.closed[size_t(Stream::frontend)];
  return job.closed[size_t(Stream::antenna)] && job.closed[size_t(Stream::channel)];
}

}  // namespace

// the stalled hog retires nothing, so its NODES counter rests at the model's count for its first 256
// elements exactly when every reorder entry is taken, and a count above that is an issue past them
double hog_rob_full(Bench& bench, int hog, uint64_t start, uint64_t stop) {
  const Options& opt = bench.options();
  std::vector<uint32_t> nodes = bench.pending_nodes(hog);
  std::string who = "tenant " + std::to_string(hog);
  if (nodes.size() < size_t(kRobEntries)) {
    std::printf("%s: %zu elements taken at the input, fewer than its %d reorder entries\n", who.c_str(),
                nodes.size(), kRobEntries);
    if (opt.require_rob_full > 0) bench.fail(who + " never had enough elements to fill its reorder buffer");
    return 0.0;
  }
  uint64_t full = 0;
  for (int index = 0; index < kRobEntries; ++index) full += nodes[size_t(index)];

  const auto& samples = bench.samples();
  uint64_t reached = 0;
  for (const auto& sample : samples) {
    uint64_t spent = sample.nodes[size_t(hog)];
    if (spent > full) {
      bench.fail(who + " spent " + std::to_string(spent) + " nodes by cycle " + std::to_string(sample.cycle) +
                 " with its output stalled, more than the " + std::to_string(full) +
                 " of its first 256 elements, so it issued past its reorder entries");
      break;
    }
    if (!reached && spent == full) reached = sample.cycle;
  }

  size_t windows = 0;
  size_t held = 0;
  for (size_t first = 0; first < samples.size(); ++first) {
    if (samples[first].cycle < start) continue;
    size_t last = first;
    while (last < samples.size() && samples[last].cycle < samples[first].cycle + opt.window) ++last;
    if (last >= samples.size() || samples[last].cycle > stop) break;
    ++windows;
    held += samples[first].nodes[size_t(hog)] == full && samples[last].nodes[size_t(hog)] == full;
  }
  double fraction = windows ? double(held) / double(windows) : 0.0;
  std::printf("%s reorder buffer full (NODES at %llu, the model's count for its first %d elements) from cycle "
              "%llu, through %zu of %zu windows of %llu cycles (%.3f)\n",
              who.c_str(), (unsigned long long)full, kRobEntries, (unsigned long long)reached, held, windows,
              (unsigned long long)opt.window, fraction);
  if (opt.require_rob_full > 0 && fraction < opt.require_rob_full) {
    bench.fail(who + " held its reorder buffer full through " + std::to_string(fraction) + " of the windows, below " +
               std::to_string(opt.require_rob_full));
  }
  return fraction;
}

// tenant 0 sends 8-layer 256-QAM elements of four output beats beside three tenants at the run's shape
int test_long_elements(Bench& bench) {
  const Options& opt = bench.options();
  const int wide_tenant = 0;
  start_tenants(bench, {kQuota, kQuota, kQuota, kQuota});

  JobSpec wide = base_spec(opt, 256);
  wide.desc.layers = kWideLayers;
  wide.desc.group = uint32_t(spt::min_group(kWideLayers));
  wide.desc.qam = qam_field({256}, kWideLayers);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      bench.add_job(tenant, tenant == wide_tenant ? wide : base_spec(opt, 64));
    }
  }
  finish(bench, "8-layer 256-QAM tenant beside three 4-layer tenants");

  const auto& stats = bench.stats(wide_tenant);
  std::printf("tenant %d: %llu elements, %llu of four beats, %llu of those held by TREADY after their first beat\n",
              wide_tenant, (unsigned long long)stats.elements, (unsigned long long)stats.long_elements,
              (unsigned long long)stats.stalled_long);
  uint64_t expected = uint64_t(opt.jobs) * uint64_t(opt.elems);
  if (stats.elements != expected) {
    bench.fail("tenant 0 sent " + std::to_string(stats.elements) + " elements of " + std::to_string(expected));
  }
  if (stats.long_elements != stats.elements) bench.fail("an 8-layer 256-QAM element did not take four beats");
  if (!stats.stalled_long) bench.fail("no four-beat element was held by TREADY after its first beat");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (tenant == wide_tenant) continue;
    const auto& other = bench.stats(tenant);
    if (!other.elements || other.first_out > stats.last_out || stats.first_out > other.last_out) {
      bench.fail("tenant " + std::to_string(tenant) + " did not send elements while tenant 0 did");
    }
  }
  return bench.errors();
}

// tenant 0 holds no context, so its one-group jobs take its R slots while three tenants run, and it
// issues once its quota is back
int test_slots_full(Bench& bench) {
  const Options& opt = bench.options();
  const int blocked = 0;
  const int layers = std::clamp(opt.layers, 1, kWideLayers);
  bench.write(reg::lend_limit, opt.budget - 1);
  start_tenants(bench, {0, kQuota, kQuota, kQuota});
  bench.set_backlog(kSmallJobs);

  JobSpec small = base_spec(opt, 64);
  small.desc.elems = kSmallElements;
  small.desc.group = uint32_t(spt::min_group(layers));
  for (int job = 0; job < kSmallJobs; ++job) bench.add_job(blocked, small);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (tenant != blocked) bench.add_job(tenant, base_spec(opt, 64));
    }
  }
  bench.run_until([&] { return others_idle(bench, blocked); }, opt.max_cycles, "the other tenants' jobs");

  int taken = 0;
  for (const auto& job : bench.jobs(blocked)) taken += input_closed(bench, *job);
  bench.expect_read(reg::page(blocked) + reg::nodes, 0, "NODES of tenant 0 without a context");
  bench.axil_settle();
  std::printf("tenant %d without a context: %d of %d one-group jobs taken at the input, %llu elements out\n",
              blocked, taken, kSmallJobs, (unsigned long long)bench.stats(blocked).elements);
  if (bench.stats(blocked).elements) bench.fail("tenant 0 sent elements while it could hold no context");
  if (taken < kRSlots) {
    bench.fail("only " + std::to_string(taken) + " one-group jobs of tenant 0 were taken, fewer than its " +
               std::to_string(kRSlots) + " R slots");
  }
  bench.report("tenant 0 without a context");

  bench.write(reg::ctx_quota(blocked), kQuota);
  bench.write(reg::lend_limit, kLendLimitReset);
  finish(bench, "tenant 0 with its quota back");
  uint64_t expected = uint64_t(kSmallJobs) * kSmallElements;
  if (bench.stats(blocked).elements != expected) {
    bench.fail("tenant 0 sent " + std::to_string(bench.stats(blocked).elements) + " elements of " +
               std::to_string(expected));
  }
  return bench.errors();
}

}  // namespace tb
