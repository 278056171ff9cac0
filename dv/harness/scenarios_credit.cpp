#include <algorithm>
#include <array>
#include <cstdio>
#include <string>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"
#include "svdpi.h"

namespace tb {

namespace {

constexpr int kFeeder = 0;
constexpr int kVictim = 1;
constexpr uint32_t kVictimGroup = 16;
constexpr uint64_t kMinimumHeld = 32;
constexpr int kQuotaReset = 32;

struct Rewrites {
  uint64_t count = 0;
  uint64_t held = 0;
  uint64_t held_at_bound = 0;
  uint64_t exposed = 0;
  int longest_wait = 0;
  int shortest_gap = -1;
  std::array<std::array<uint64_t, 2>, 16> waits{};
};

std::array<Rewrites, kTenants> rewrites;

int delayed_read_wait() { return load_beats(kMaxLayers); }

}  // namespace

}  // namespace tb

// called by the store checker each time a place that the load has read is written again
extern "C" void spt_vec_entry_rewritten(int tenant, int read_wait, int rewrite_gap, svBit writer_starved) {
  if (tenant < 0 || tenant >= tb::kTenants) return;
  auto& seen = tb::rewrites[size_t(tenant)];
  ++seen.count;
  seen.longest_wait = std::max(seen.longest_wait, read_wait);
  ++seen.waits[size_t(std::clamp(read_wait, 0, 15))][writer_starved ? 1 : 0];
  if (!writer_starved || read_wait < tb::delayed_read_wait()) return;
  ++seen.held;
  if (read_wait == tb::read_wait_bound()) ++seen.held_at_bound;
  if (rewrite_gap < read_wait) ++seen.exposed;
  if (seen.shortest_gap < 0 || rewrite_gap < seen.shortest_gap) seen.shortest_gap = rewrite_gap;
}

namespace tb {

// reads of a tenant's issued entries after one issue-to-read wait, with the writer holding a credit
// and out of credit, as counted when their places are written again
std::array<uint64_t, 2> vector_reads(int tenant, int wait) {
  return rewrites[size_t(tenant)].waits[size_t(std::clamp(wait, 0, 15))];
}

// an 8-layer tenant keeps the load bus busy while a 1-layer tenant with a full vector queue issues
// behind it, so that each of the victim's reads comes as late as the store allows
int test_vector_credit(Bench& bench) {
  const Options& opt = bench.options();
  rewrites.fill(Rewrites());

  JobSpec feeder = base_spec(opt, 64);
  JobSpec victim = base_spec(opt, 64);
  victim.desc.layers = 1;
  victim.desc.qam = qam_field(opt.qam, 1, 64);
  victim.desc.group = kVictimGroup;
  if (opt.victim_elems > 0) {
    uint32_t elems = uint32_t(opt.victim_elems);
    victim.desc.elems = (elems + kVictimGroup - 1) / kVictimGroup * kVictimGroup;
  }
  if (feeder.desc.layers != uint32_t(kMaxLayers)) bench.fail("the credit test needs --layers=8 for its feeder");
  if (bench.errors()) return bench.errors();

  if (opt.quantum >= 0) bench.write(reg::quantum, uint32_t(opt.quantum));
  for (int tenant : {kFeeder, kVictim}) {
    int weight = tenant < int(opt.weights.size()) ? opt.weights[size_t(tenant)] : 1;
    int quota = tenant < int(opt.quotas.size()) ? opt.quotas[size_t(tenant)] : kQuotaReset;
    bench.configure(tenant, weight, quota, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables((1u << kFeeder) | (1u << kVictim));
  bench.axil_settle();

  for (int job = 0; job < opt.jobs; ++job) {
    bench.add_job(kFeeder, feeder);
    bench.add_job(kVictim, victim);
  }
  bench.run_until([&] { return bench.tenant_idle(kFeeder) && bench.tenant_idle(kVictim); }, opt.max_cycles,
                  "the feeder and victim jobs");
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("vector credits behind a busy load bus");

  const int bound = read_wait_bound();
  const int delayed = delayed_read_wait();
  for (int tenant : {kFeeder, kVictim}) {
    const auto& seen = rewrites[size_t(tenant)];
    std::printf("tenant %d: %llu entries rewritten after their read, longest issue-to-read wait %d cycles "
                "(bound %d), %llu read after %d or more cycles with the writer out of credit (%llu after %d), "
                "%llu of them rewritten sooner after the read than the read came after the issue, shortest "
                "read-to-rewrite gap %d cycles\n",
                tenant, (unsigned long long)seen.count, seen.longest_wait, bound, (unsigned long long)seen.held,
                delayed, (unsigned long long)seen.held_at_bound, bound, (unsigned long long)seen.exposed,
                seen.shortest_gap);
    std::printf("tenant %d reads by issue-to-read wait (writer with credit / out of credit):", tenant);
    for (size_t wait = 0; wait < seen.waits.size(); ++wait) {
      if (seen.waits[wait][0] || seen.waits[wait][1]) {
        std::printf(" %zu: %llu/%llu", wait, (unsigned long long)seen.waits[wait][0],
                    (unsigned long long)seen.waits[wait][1]);
      }
    }
    std::printf("\n");
    if (seen.longest_wait > bound) {
      bench.fail("tenant " + std::to_string(tenant) + " waited " + std::to_string(seen.longest_wait) +
                 " cycles for a read, beyond " + std::to_string(bound));
    }
  }

  // the writer is still out of credit at a late read only if the issue handed nothing back
  const auto& victim_seen = rewrites[size_t(kVictim)];
  if (victim_seen.held < kMinimumHeld) {
    bench.fail("only " + std::to_string(victim_seen.held) + " victim entries were read " + std::to_string(delayed) +
               " or more cycles after issue with the writer out of credit, fewer than " +
               std::to_string(kMinimumHeld));
  }
  return bench.errors();
}

}  // namespace tb
