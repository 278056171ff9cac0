#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "context_watch.h"
#include "options.h"

namespace tb {

std::array<uint64_t, 2> vector_reads(int tenant, int wait);

namespace {

constexpr uint32_t kApriUnits = 32;

bool is_flagged(const Job& job) { return (job.spec.desc.flags & kDescFlagApri) != 0; }

uint32_t apri_beats(const Descriptor& desc) { return uint32_t(coded_bits(desc) + 15) / 16; }

Stream element_stream(const Bench& bench) { return bench.reduced() ? Stream::frontend : Stream::antenna; }

void enable_all(Bench& bench) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables((1u << opt.tenants) - 1);
  bench.axil_settle();
}

int finish(Bench& bench, const std::string& title) {
  bench.drain(bench.options().max_cycles);
  bench.final_checks();
  bench.report(title);
  return bench.errors();
}

// every element of a job out, its completion clean, as the model has it
void expect_whole(Bench& bench, const Job& job, const std::string& what) {
  JobDone done;
  std::string where = what + " (tenant " + std::to_string(job.tenant) + " tag " + std::to_string(job.outcome.tag) + ")";
  if (!job.submitted || !bench.completion(job.tenant, job.outcome.tag, done)) {
    bench.fail(where + ": no completion");
    return;
  }
  if (!job.done) bench.fail(where + ": the block never completed the job");
  if (done.fault != 0) bench.fail(where + ": fault " + std::to_string(done.fault));
  if (done.accepted != job.spec.desc.elems || job.received != job.spec.desc.elems) {
    bench.fail(where + ": " + std::to_string(job.received) + " of " + std::to_string(job.spec.desc.elems) +
               " elements out, " + std::to_string(done.accepted) + " accepted");
  }
}

// QAM orders of one layer each, rotated per job so that every order sits on every layer
uint32_t mixed_qam(int layers, int shift) {
  const int orders[] = {256, 16, 64, 4, 256, 64, 16, 4};
  std::vector<int> list;
  for (int layer = 0; layer < layers; ++layer) list.push_back(orders[(layer + shift) % 8]);
  return qam_field(list, layers);
}

// 8-layer jobs, flagged and unflagged, all 256-QAM or mixed per layer. Tenant 1 sends each flagged
// job's a-priori units in full before any of its other beats, and the job of 32 units fills the
// tenant's a-priori buffer exactly.
int test_apri_wide(Bench& bench) {
  const Options& opt = bench.options();
  enable_all(bench);
  constexpr int kApriFirst = 1;
  if (opt.layers != kMaxLayers) {
    bench.fail("the wide test needs --layers=8");
    return bench.errors();
  }
  if (uint32_t(opt.elems) > kApriUnits) {
    bench.fail("a job must fit in the a-priori buffer so that its units can all arrive first");
    return bench.errors();
  }

  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      JobSpec spec = base_spec(opt);
      bool flagged = (job + tenant) % 3 != 2;
      spec.desc.flags = flagged ? kDescFlagApri : 0;
      spec.apri_kind = job % 2 ? ApriKind::gaussian : ApriKind::uniform;
      spec.desc.qam = job % 3 == 0 ? qam_field({256}, kMaxLayers) : mixed_qam(kMaxLayers, job + tenant);
      bench.add_job(tenant, spec);
    }
  }

  auto gate = [](const Job& job) { return !is_flagged(job) || job.closed[size_t(Stream::apri)]; };
  bench.hold_stream(element_stream(bench), kApriFirst, gate);
  if (!bench.reduced()) bench.hold_stream(Stream::channel, kApriFirst, gate);
  finish(bench, "8-layer flagged and unflagged jobs under output back-pressure");

  int flagged = 0;
  int first_count = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (const auto& job : bench.jobs(tenant)) {
      expect_whole(bench, *job, is_flagged(*job) ? "flagged 8-layer job" : "unflagged 8-layer job");
      flagged += is_flagged(*job);
      if (tenant == kApriFirst && is_flagged(*job) && job->closed[size_t(Stream::apri)]) ++first_count;
    }
  }
  std::printf("%d flagged jobs, %d of them sent with the a-priori stream closed first\n", flagged, first_count);
  if (first_count < 2) bench.fail("too few flagged jobs closed on the a-priori stream before their other streams");
  return bench.errors();
}

// Flagged and unflagged jobs at a small budget, drawn per job, so that searches stop in the list
// phase and in the constrained searches. Each element's exhausted flag and bytes are compared with
// the model by the bench.
int test_apri_budget_mix(Bench& bench) {
  const Options& opt = bench.options();
  enable_all(bench);
  std::mt19937_64 draw(opt.seed);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      JobSpec spec = base_spec(opt);
      bool flagged = draw() % 3 != 0;
      spec.desc.flags = flagged ? kDescFlagApri : 0;
      spec.apri_kind = draw() % 2 ? ApriKind::gaussian : ApriKind::large;
      spec.desc.budget = opt.budget + uint32_t(draw() % (opt.budget + 1));
      spec.desc.sparse = uint32_t(8 + draw() % 9);
      bench.add_job(tenant, spec);
    }
  }
  finish(bench, "flagged and unflagged jobs at small budgets");

  std::array<uint64_t, 2> elements{};
  uint64_t total = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (const auto& job : bench.jobs(tenant)) {
      expect_whole(bench, *job, "job at a small budget");
      elements[is_flagged(*job)] += job->received;
    }
    total += bench.stats(tenant).exhausted;
  }
  std::printf("%llu unflagged and %llu flagged elements, %llu exhausted\n", (unsigned long long)elements[0],
              (unsigned long long)elements[1], (unsigned long long)total);
  if (!elements[0] || !elements[1]) bench.fail("the draw gave no mix of flagged and unflagged jobs");
  if (!total || total == elements[0] + elements[1]) {
    bench.fail("the budgets must stop some searches and let others finish");
  }
  return bench.errors();
}

// a-priori units driven directly, with TKEEP at random and the bytes past B filled with noise,
// which the block must ignore
int test_apri_keep(Bench& bench) {
  const Options& opt = bench.options();
  enable_all(bench);
  std::mt19937_64 draw(opt.seed);
  const std::vector<std::vector<int>> shapes = {{4, 16, 64, 4}, {256, 64, 16}, {64}, {16, 4, 256, 4, 64, 16, 4, 16}};
  const uint32_t groups[] = {0, 8, 16, 24, 32, 48, 64, 80, 96};

  for (size_t index = 0; index < shapes.size(); ++index) {
    const auto& orders = shapes[index];
    int layers = int(orders.size());
    JobSpec spec = base_spec(opt);
    spec.desc.layers = uint32_t(layers);
    spec.desc.qam = qam_field(orders, layers);
    spec.desc.group = groups[layers];
    spec.desc.flags = kDescFlagApri;
    spec.apri_kind = ApriKind::uniform;
    spec.apri_direct = true;
    Job& job = bench.add_job(0, spec);
    for (int tenant = 1; tenant < opt.tenants; ++tenant) {
      JobSpec other = spec;
      other.apri_direct = false;
      bench.add_job(tenant, other);
    }
    bench.run_until([&] { return job.submitted && bench.now() > job.ready_cycle; }, opt.max_cycles,
                    "the directly driven job submitted");

    const uint32_t bits = uint32_t(coded_bits(spec.desc));
    const uint32_t per_unit = apri_beats(spec.desc);
    const uint32_t total = per_unit * spec.desc.elems;
    uint32_t beat = 0;
    uint32_t odd_keeps = 0;
    bench.drive_stream_directly(Stream::apri, [&](StreamBeat& out) {
      if (beat >= total || draw() % 4 == 0) return;
      if (beat % per_unit == 0 && !(bench.tenant_ready(Stream::apri) & 1u)) return;
      bench.job_beat(job, Stream::apri, beat, out);
      uint32_t first = 16 * (beat % per_unit);
      uint32_t held = std::min<uint32_t>(16, bits - first);
      for (uint32_t byte = held; byte < 16; ++byte) {
        uint32_t shift = 8 * (byte % 4);
        out.words[byte / 4] = (out.words[byte / 4] & ~(0xFFu << shift)) | (uint32_t(draw() & 0xFF) << shift);
      }
      out.keep = uint16_t(draw());
      odd_keeps += held < 16 || out.keep != 0xFFFF;
      out.last = beat + 1 == total;
      ++beat;
    });
    bench.run_until([&] { return beat >= total; }, opt.max_cycles, "the a-priori beats with noisy padding");
    bench.drive_stream_directly(Stream::apri, nullptr);
    bench.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "the jobs with noisy padding");
    std::printf("%u layers, %u coded bits: %u a-priori beats, %u with padding or a partial TKEEP\n", uint32_t(layers),
                bits, total, odd_keeps);
    if (bits % 16 && !odd_keeps) bench.fail("no beat carried padding");
  }
  finish(bench, "a-priori beats with TKEEP at random and noisy padding");
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (const auto& job : bench.jobs(tenant)) expect_whole(bench, *job, "flagged job");
  }
  return bench.errors();
}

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
constexpr uint32_t kFeederQuota = 2;
constexpr uint32_t kVictimQuota = kContextsPerEngine - kFeederQuota;
constexpr uint32_t kFeederGroup = 96;
constexpr uint32_t kFeederElems = 32;
constexpr uint32_t kFeederJobs = 6;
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

bool wait_held(ContextWatch& watch, Bench& bench, int tenant, uint32_t count, const std::string& what) {
  const uint64_t stop = bench.now() + kWallLimit;
  while (!bench.errors()) {
    if (read_held(bench, tenant) <= count) return true;
    if (bench.now() >= stop) break;
    run_for(watch, bench, kPollCycles, what);
  }
  bench.fail("watchdog: " + what + " not reached");
  return false;
}

void set_quotas(Bench& bench, ContextWatch& watch, uint32_t feeder, uint32_t victim) {
  bench.write(reg::ctx_quota(kFeeder), feeder);
  bench.write(reg::ctx_quota(kVictim), victim);
  if (feeder) watch.set_limit(kFeeder, feeder);
  if (victim) watch.set_limit(kVictim, victim);
  bench.axil_settle();
}

// The longest read wait of the store, behind a flagged 8-layer element whose load takes one more
// beat than an unflagged one. The wall fills engines 1 to 15, so the flagged feeder and the 1-layer
// victim share engine 0, and each burst's first victim read waits for the feeder's eight beats and
// the gap cycle.
int test_apri_read_held(Bench& bench) {
  const Options& opt = bench.options();
  const bool reduced = bench.reduced();
  const Stream victim_stream = element_stream(bench);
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

  JobSpec wall_short = base_spec(opt);
  wall_short.desc.flags = 0;
  wall_short.desc.layers = uint32_t(kMaxLayers);
  wall_short.desc.qam = qam_field({256}, kMaxLayers);
  wall_short.desc.group = kWallGroup;
  wall_short.desc.elems = 1;
  wall_short.desc.nvar = noise_code(0.0);
  wall_short.desc.list = 16;
  wall_short.desc.sparse = 16;
  wall_short.desc.budget = reduced ? kShortBudget : kShortBudgetArray;
  wall_short.channel.snr_db = 0.0;
  JobSpec wall_long = wall_short;
  wall_long.desc.elems = uint32_t(kEngines - 1);
  wall_long.desc.budget = reduced ? kLongBudget : kLongBudgetArray;
  for (int round = 0; round < kContextsPerEngine; ++round) {
    bench.add_job(kWall, wall_short);
    bench.add_job(kWall, wall_long);
  }

  // flagged feeder jobs of 32 elements, so that each fits in the a-priori buffer
  JobSpec feeder = base_spec(opt);
  feeder.desc.flags = kDescFlagApri;
  feeder.apri_kind = ApriKind::uniform;
  feeder.desc.layers = uint32_t(kMaxLayers);
  feeder.desc.qam = qam_field(opt.qam, kMaxLayers);
  feeder.desc.group = kFeederGroup;
  feeder.desc.elems = kFeederElems;
  for (uint32_t job = 0; job < kFeederJobs; ++job) bench.add_job(kFeeder, feeder);

  JobSpec victim = base_spec(opt);
  victim.desc.flags = 0;
  victim.desc.layers = 1;
  victim.desc.qam = qam_field(opt.qam, 1);
  victim.desc.group = kVictimGroup;
  victim.desc.elems = kVectorPlaces;
  for (int job = 0; job <= kBursts; ++job) bench.add_job(kVictim, victim);
  int released = 0;
  bench.hold_stream(victim_stream, kVictim, [&released](const Job& job) { return job.index <= released; });

  watch.run_until([&] { return watch.peak(kWall) == uint32_t(kWallQuota); }, kWallLimit,
                  "every context held by the wall");
  wait_held(watch, bench, kWall, kWallHeld, "the wall's short elements done");
  if (read_held(bench, kWall) != kWallHeld) bench.fail("the wall does not hold engines 1 to 15");
  if (bench.errors()) return bench.errors();

  const int bound = load_beats(kMaxLayers) + 1 + 2;
  uint64_t hit_bursts = 0;
  for (int burst = 0; burst < kBursts && !bench.errors(); ++burst) {
    const Job& current = *bench.jobs(kVictim)[size_t(burst)];
    const Job& next = *bench.jobs(kVictim)[size_t(burst + 1)];
    uint64_t before = vector_reads(kVictim, bound)[0] + vector_reads(kVictim, bound)[1];
    set_quotas(bench, watch, kFeederQuota, kVictimQuota);
    watch.run_until([&] { return current.done; }, kWallLimit, "the victim's job of the burst");
    set_quotas(bench, watch, 0, 0);
    wait_held(watch, bench, kFeeder, 0, "the feeder's elements of the burst done");
    wait_held(watch, bench, kVictim, 0, "the victim's elements of the burst done");
    released = burst + 1;
    watch.run_until([&] { return next.closed[size_t(victim_stream)]; }, kWallLimit, "the victim's next job sent");
    run_for(watch, bench, reduced ? kRefillCycles : kRefillCyclesArray, "the victim's queue filled");
    uint64_t hits = vector_reads(kVictim, bound)[0] + vector_reads(kVictim, bound)[1] - before;
    hit_bursts += hits != 0;
    std::printf("burst %d: %llu victim reads at %d cycles\n", burst, (unsigned long long)hits, bound);
    if (read_held(bench, kWall) != kWallHeld) bench.fail("the wall's long elements ended before the bursts did");
  }

  bench.hold_stream(victim_stream, kVictim, nullptr);
  set_quotas(bench, watch, 32, 32);
  watch.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "every job");
  finish(bench, "victim reads behind a flagged 8-layer load on one engine");

  std::printf("tenant %d reads by issue-to-read wait (writer with credit / out of credit):", kVictim);
  for (int wait = 0; wait <= bound + 1; ++wait) {
    auto reads = vector_reads(kVictim, wait);
    if (reads[0] || reads[1]) std::printf(" %d: %llu/%llu", wait, (unsigned long long)reads[0], (unsigned long long)reads[1]);
  }
  std::printf("\n");
  if (hit_bursts < uint64_t(kBursts)) {
    bench.fail("only " + std::to_string(hit_bursts) + " of " + std::to_string(kBursts) + " bursts read a victim entry " +
               std::to_string(bound) + " cycles after its issue");
  }
  for (const auto& job : bench.jobs(kFeeder)) expect_whole(bench, *job, "flagged feeder job");
  return bench.errors();
}

}  // namespace

void add_apri_wide_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["apri_wide"] = test_apri_wide;
  tests["apri_budget_mix"] = test_apri_budget_mix;
  tests["apri_keep"] = test_apri_keep;
  tests["apri_read_held"] = test_apri_read_held;
}

}  // namespace tb
