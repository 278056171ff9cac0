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
#include "scenario_util.h"

namespace tb {

int test_apri_read_held(Bench& bench);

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

namespace {

constexpr uint32_t kApriUnits = 32;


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
  enable(bench, tenant_mask(opt.tenants));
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
  enable(bench, tenant_mask(opt.tenants));
  std::mt19937_64 draw(opt.seed);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      JobSpec spec = base_spec(opt);
      bool flagged = draw() % 3 != 0;
      spec.desc.flags = flagged ? kDescFlagApri : 0;
      spec.apri_kind = draw() % 2 ? ApriKind::gaussian : ApriKind::large;
      spec.desc.budget = opt.budget + uint32_t(draw() % (opt.budget + 1));
      spec.desc.sparse = uint32_t(8 + draw() % 9);
      // the drawn budgets can stop every search, so the last job gets the cap and always finishes
      if (job == opt.jobs - 1 && tenant == opt.tenants - 1) spec.desc.budget = 0xFFFFF;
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
  enable(bench, tenant_mask(opt.tenants));
  std::mt19937_64 draw(opt.seed);
  const std::vector<std::vector<int>> shapes = {{4, 16, 64, 4}, {256, 64, 16}, {64}, {16, 4, 256, 4, 64, 16, 4, 16}};

  for (size_t index = 0; index < shapes.size(); ++index) {
    const auto& orders = shapes[index];
    int layers = int(orders.size());
    JobSpec spec = base_spec(opt);
    spec.desc.layers = uint32_t(layers);
    spec.desc.qam = qam_field(orders, layers);
    spec.desc.group = uint32_t(spt::min_group(layers));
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

}  // namespace

void add_apri_wide_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["apri_wide"] = test_apri_wide;
  tests["apri_budget_mix"] = test_apri_budget_mix;
  tests["apri_keep"] = test_apri_keep;
  tests["apri_read_held"] = test_apri_read_held;
}

}  // namespace tb
