#include <array>
#include <cstdio>
#include <string>

#include "bench.h"
#include "context_watch.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr int kFeeder = 0;
constexpr int kVictim = 1;
constexpr int kWall = 2;
constexpr int kWallQuota = kEngines * kContextsPerEngine;
constexpr uint32_t kWallHeld = uint32_t((kEngines - 1) * kContextsPerEngine);
constexpr uint32_t kWallGroup = 96;
constexpr uint32_t kShortBudget = 2048;
constexpr uint32_t kLongBudget = 8192;
constexpr uint32_t kShortBudgetArray = 4096;
constexpr uint32_t kLongBudgetArray = 12288;
constexpr double kWallSnrDb = 0.0;
constexpr uint32_t kFeederQuota = 2;
constexpr uint32_t kVictimQuota = kContextsPerEngine - kFeederQuota;
constexpr uint32_t kFeederGroup = 96;
constexpr uint32_t kFeederJobs = 2;
constexpr uint32_t kFlaggedFeederElems = 32;
constexpr uint32_t kFlaggedFeederJobs = 6;
constexpr uint32_t kVictimGroup = 8;
constexpr uint32_t kVectorPlaces = 64;
constexpr uint32_t kQuantum = 65535;
constexpr uint64_t kRefillCycles = 200;
constexpr uint64_t kRefillCyclesArray = 2000;
constexpr uint64_t kWatchPeriod = 64;
constexpr uint64_t kPollCycles = 32;
constexpr uint64_t kWallLimit = 200000;
constexpr int kBursts = 8;

uint32_t read_held(Bench& bench, int tenant) {
  uint32_t value = 0;
  bench.read(reg::page(tenant) + reg::ctx_held, [&value](uint32_t, uint32_t data) { value = data & 0xFF; });
  bench.axil_settle();
  return value;
}

void run_for(ContextWatch& watch, Bench& bench, uint64_t cycles, const std::string& what) {
  const uint64_t stop = bench.now() + cycles;
  watch.run_until([&] { return bench.now() >= stop; }, cycles + 1, what);
}

// the count is read between stretches of cycles, and a count past the limit fails
bool wait_held(ContextWatch& watch, Bench& bench, int tenant, uint32_t count, uint64_t limit,
               const std::string& what) {
  const uint64_t stop = bench.now() + limit;
  while (!bench.errors()) {
    if (read_held(bench, tenant) <= count) return true;
    if (bench.now() >= stop) break;
    run_for(watch, bench, kPollCycles, what);
  }
  bench.fail("watchdog: " + what + " not reached after " + std::to_string(limit) + " cycles");
  return false;
}

// the feeder's quota goes first, so that its second element is pending on the load bus when the
// victim's first issue lands
void set_quotas(Bench& bench, ContextWatch& watch, uint32_t feeder, uint32_t victim) {
  bench.write(reg::ctx_quota(kFeeder), feeder);
  bench.write(reg::ctx_quota(kVictim), victim);
  if (feeder) watch.set_limit(kFeeder, feeder);
  if (victim) watch.set_limit(kVictim, victim);
  bench.axil_settle();
}

// A wall tenant fills engines 1 to 15 with long searches and leaves engine 0 empty, so the 8-layer
// feeder and the 1-layer victim share one engine. Both wait at a quota of 0 while the victim's queue
// fills, and the victim's first issue of each burst then lands behind the feeder's pending second
// element and waits for its seven beats and the gap cycle. A flagged feeder's element takes one beat
// more, and its jobs of 32 elements each fit in the a-priori buffer.
int run_read_held(Bench& bench, bool flagged) {
  const Options& opt = bench.options();
  const bool reduced = bench.reduced();
  const Stream victim_stream = reduced ? Stream::frontend : Stream::antenna;
  ContextWatch watch(bench, kWatchPeriod);
  bench.set_backlog(2 * kContextsPerEngine);

  bench.write(reg::quantum, kQuantum);
  bench.write(reg::lend_limit, 0);
  bench.configure(kWall, 1, kWallQuota, opt.clip, opt.threshold, 0xFFFFF);
  for (int tenant : {kFeeder, kVictim}) bench.configure(tenant, 1, 0, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables((1u << kFeeder) | (1u << kVictim) | (1u << kWall));
  bench.axil_settle();
  watch.set_limit(kWall, uint32_t(kWallQuota));
  for (int tenant : {kFeeder, kVictim}) watch.set_limit(tenant, 0);

  // Wall rounds of one short element and fifteen long ones. The array build's wall waits for the QR,
  // so its short elements must outlast a longer fill.
  JobSpec wall_short = base_spec(opt);
  wall_short.desc.layers = uint32_t(kMaxLayers);
  wall_short.desc.qam = qam_field({256}, kMaxLayers);
  wall_short.desc.group = kWallGroup;
  wall_short.desc.elems = 1;
  wall_short.desc.nvar = noise_code(kWallSnrDb);
  wall_short.desc.list = 16;
  wall_short.desc.sparse = 16;
  wall_short.desc.budget = reduced ? kShortBudget : kShortBudgetArray;
  wall_short.channel.snr_db = kWallSnrDb;
  JobSpec wall_long = wall_short;
  wall_long.desc.elems = uint32_t(kEngines - 1);
  wall_long.desc.budget = reduced ? kLongBudget : kLongBudgetArray;
  for (int round = 0; round < kContextsPerEngine; ++round) {
    bench.add_job(kWall, wall_short);
    bench.add_job(kWall, wall_long);
  }

  JobSpec feeder = base_spec(opt);
  feeder.desc.layers = uint32_t(kMaxLayers);
  feeder.desc.qam = qam_field(opt.qam, kMaxLayers);
  feeder.desc.group = kFeederGroup;
  feeder.desc.elems = flagged ? kFlaggedFeederElems : kFeederGroup;
  if (flagged) {
    feeder.desc.flags = kDescFlagApri;
    feeder.apri_kind = ApriKind::uniform;
  }
  for (uint32_t job = 0; job < (flagged ? kFlaggedFeederJobs : kFeederJobs); ++job) bench.add_job(kFeeder, feeder);

  // One victim job a burst, as many vectors as the queue has places. The ingress keeps a credit in
  // reserve inside a group, so only the last vector of a group can take the last place.
  JobSpec victim = base_spec(opt);
  victim.desc.layers = 1;
  victim.desc.qam = qam_field(opt.qam, 1);
  victim.desc.group = kVictimGroup;
  victim.desc.elems = kVectorPlaces;
  for (int job = 0; job <= kBursts; ++job) bench.add_job(kVictim, victim);
  int released = 0;
  bench.hold_stream(victim_stream, kVictim, [&released](const Job& job) { return job.index <= released; });

  // The wall's issues go round the engines in index order while none of its elements ends, which a
  // peak of 128 contexts shows. The short elements on engine 0 then end long before the others.
  watch.run_until([&] { return watch.peak(kWall) == uint32_t(kWallQuota); }, kWallLimit,
                  "every context held by the wall");
  wait_held(watch, bench, kWall, kWallHeld, kWallLimit, "the wall's short elements done");
  uint32_t held = read_held(bench, kWall);
  if (held != kWallHeld) {
    bench.fail("the wall holds " + std::to_string(held) + " contexts once its short elements are done, not " +
               std::to_string(kWallHeld));
  }
  std::printf("wall in place at cycle %llu, %u contexts held\n", (unsigned long long)bench.now(), held);
  if (bench.errors()) return bench.errors();

  const int bound = read_wait_bound() + (flagged ? 1 : 0);
  uint64_t hit_bursts = 0;
  for (int burst = 0; burst < kBursts && !bench.errors(); ++burst) {
    const Job& current = *bench.jobs(kVictim)[size_t(burst)];
    const Job& next = *bench.jobs(kVictim)[size_t(burst + 1)];
    uint64_t before = vector_reads(kVictim, bound)[1];
    set_quotas(bench, watch, kFeederQuota, kVictimQuota);
    watch.run_until([&] { return current.done; }, kWallLimit, "the victim's job of the burst");
    set_quotas(bench, watch, 0, 0);

    // the queue fills again once the burst's elements are done
    wait_held(watch, bench, kFeeder, 0, kWallLimit, "the feeder's elements of the burst done");
    wait_held(watch, bench, kVictim, 0, kWallLimit, "the victim's elements of the burst done");
    released = burst + 1;
    watch.run_until([&] { return next.closed[size_t(victim_stream)]; }, kWallLimit, "the victim's next job sent");
    run_for(watch, bench, reduced ? kRefillCycles : kRefillCyclesArray, "the victim's queue filled");
    uint64_t hits = vector_reads(kVictim, bound)[1] - before;
    hit_bursts += hits != 0;
    held = read_held(bench, kWall);
    std::printf("burst %d: %llu victim reads at %d cycles with the writer out of credit, wall holds %u contexts "
                "after it\n",
                burst, (unsigned long long)hits, bound, held);
    if (held != kWallHeld) bench.fail("the wall's long elements ended before burst " + std::to_string(burst + 1));
  }

  bench.hold_stream(victim_stream, kVictim, nullptr);
  set_quotas(bench, watch, 32, 32);
  watch.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "every job");
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report(flagged ? "victim reads behind a flagged 8-layer load on one engine"
                       : "victim reads behind an 8-layer load on one engine");
  watch.print("contexts");

  std::printf("tenant %d reads by issue-to-read wait (writer with credit / out of credit):", kVictim);
  for (int wait = 0; wait <= bound + 1; ++wait) {
    auto reads = vector_reads(kVictim, wait);
    if (reads[0] || reads[1]) {
      std::printf(" %d: %llu/%llu", wait, (unsigned long long)reads[0], (unsigned long long)reads[1]);
    }
  }
  std::printf("\n");
  uint64_t hits = vector_reads(kVictim, bound)[1];
  std::printf("%llu victim reads at the bound of %d cycles with the writer out of credit, in %llu of %d bursts\n",
              (unsigned long long)hits, bound, (unsigned long long)hit_bursts, kBursts);
  if (hit_bursts < uint64_t(kBursts)) {
    bench.fail("only " + std::to_string(hit_bursts) + " of " + std::to_string(kBursts) +
               " bursts read a victim entry " + std::to_string(bound) + " cycles after its issue with the writer "
               "out of credit");
  }
  if (flagged) {
    for (const auto& job : bench.jobs(kFeeder)) expect_whole(bench, *job, "flagged feeder job");
  }
  return bench.errors();
}

}  // namespace

int test_read_held(Bench& bench) { return run_read_held(bench, false); }

int test_apri_read_held(Bench& bench) { return run_read_held(bench, true); }

}  // namespace tb
