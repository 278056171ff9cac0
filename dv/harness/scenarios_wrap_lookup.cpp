#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr int kOwner = 0;
constexpr int kOther = 1;
constexpr int kEarlyLast = 8;
constexpr int kZeroElements = 1;
constexpr uint32_t kQueueDepth = 64;
constexpr uint32_t kOtherJobs = 96;
constexpr uint64_t kHeldCycles = 100;
constexpr uint64_t kQuietCycles = 16;
constexpr size_t kAntenna = size_t(Stream::antenna);
constexpr size_t kChannel = size_t(Stream::channel);

enum class Element { after_close, before_close };

struct LookupCase {
  std::vector<uint32_t> malformed;
  Element element;
  uint64_t gap;
  bool other;
};

bool is_malformed(const LookupCase& item, uint32_t tag) {
  return std::find(item.malformed.begin(), item.malformed.end(), tag) != item.malformed.end();
}

// Tag 0 completes alone, then tags 1 to 64 fill the queue, so tag 64 takes slot 0 while tag 1 in
// slot 1 is still open. The channel stream sends tag 1's matrix and closes every later job with
// TLAST on its first beat, while the antenna stream holds tag 1's element. The element goes either
// 100 cycles after tag 64's channel close, or 100 cycles after the channel close of the job before
// it, with tag 64's beat then following the element's last beat after gap idle cycles.
int run_wrap_lookup(Bench& bench, const LookupCase& item) {
  const Options& opt = bench.options();
  if (bench.reduced()) {
    bench.fail("the antenna and channel streams are ports of the array build only");
    return bench.errors();
  }
  enable(bench, (1u << kOwner) | (item.other ? 1u << kOther : 0u));
  bench.set_backlog(int(kQueueDepth));

  JobSpec plain = short_spec(opt, 1, 1, 0, false);
  plain.scenario_driven = false;
  Job& first = bench.add_job(kOwner, plain);
  bench.run_until([&] { return first.done; }, opt.max_cycles, "job tag 0 alone");
  expect_whole(bench, first, "job tag 0");
  Counters before = bench.model_counters(kOwner);

  std::vector<Job*> jobs;
  for (uint32_t tag = 1; tag <= kQueueDepth; ++tag) {
    JobSpec spec = plain;
    if (is_malformed(item, tag)) spec.desc.elems = 0;
    if (tag != 1) stream_injection(spec, Stream::channel).early_last = 0;
    jobs.push_back(&bench.add_job(kOwner, spec));
  }
  Job& older = *jobs.front();
  Job& younger = *jobs.back();
  Job* ahead = nullptr;
  for (uint32_t tag = kQueueDepth - 1; tag >= 1 && !ahead; --tag) {
    if (!is_malformed(item, tag)) ahead = jobs[tag - 1];
  }

  // the other tenant wraps its own queue meanwhile, every job sent whole
  std::vector<Job*> other_jobs;
  if (item.other) {
    JobSpec spec = plain;
    spec.desc.elems = 2;
    for (uint32_t job = 0; job < kOtherJobs; ++job) other_jobs.push_back(&bench.add_job(kOther, spec));
  }

  bool released = false;
  const bool element_first = item.element == Element::before_close;
  bench.hold_stream(Stream::antenna, kOwner, [&](const Job& job) { return &job != &older || released; });
  if (element_first) {
    bench.hold_stream(Stream::channel, kOwner, [&](const Job& job) {
      return &job != &younger ||
             (older.closed[kAntenna] && bench.now() >= older.closed_at[kAntenna] + 1 + item.gap);
    });
  }
  const Job& lead = element_first ? *ahead : younger;
  bench.run_until([&] { return lead.closed[kChannel] && younger.submitted && bench.now() >= younger.ready_cycle; },
                  opt.max_cycles, "tag " + std::to_string(lead.outcome.tag) + " closed on the channel stream");
  const uint64_t hold_end = bench.now() + kHeldCycles;

  // the other tenant starts no matrix near tag 1's element, so tag 64's beat can take its cycle
  auto quiet = [&] { return element_first && bench.now() + kQuietCycles >= hold_end && !younger.closed[kChannel]; };
  if (item.other) {
    bench.hold_stream(Stream::channel, kOther, [quiet](const Job&) { return !quiet(); });
    bench.hold_units(Stream::channel, kOther, [quiet](const Job&, uint32_t) { return !quiet(); });
  }
  bench.run_until([&] { return bench.now() >= hold_end; }, 2 * kHeldCycles, "the cycles before tag 1's element");
  released = true;

  uint32_t other_open = 0;
  for (const Job* job : other_jobs) other_open += job->submitted && !job->done;
  std::printf("tag 1's element released in cycle %llu\n", (unsigned long long)bench.now());
  if (item.other) {
    std::printf("%u jobs of tenant 1 open at the release\n", other_open);
    if (!other_open) bench.fail("tenant 1 had no job open when tag 1's element was released");
  }

  finish(bench, "channel-count lookup at the wrap of the queue slots");
  bench.hold_stream(Stream::antenna, kOwner, nullptr);
  bench.hold_stream(Stream::channel, kOwner, nullptr);
  bench.hold_stream(Stream::channel, kOther, nullptr);
  bench.hold_units(Stream::channel, kOther, nullptr);

  // the order of the closes that the case needs, as sent
  auto placed = [](const Job* job) { return job->submitted && job->outcome.tag == job->index; };
  if (!std::all_of(jobs.begin(), jobs.end(), placed)) {
    bench.fail("tags 1 to 64 did not go to the jobs submitted after tag 0, in order");
    return bench.errors();
  }
  const uint64_t element_end = older.closed_at[kAntenna];
  const uint64_t younger_close = younger.closed_at[kChannel];
  std::printf("tag %d closed on the channel stream in cycle %llu, tag 1's last antenna beat in %llu, tag 64 "
              "closed on the channel stream in %llu, tag 1's element out in %llu\n",
              ahead->outcome.tag, (unsigned long long)ahead->closed_at[kChannel], (unsigned long long)element_end,
              (unsigned long long)younger_close, (unsigned long long)older.last_out_cycle);
  if (older.started_at[kAntenna] <= ahead->closed_at[kChannel]) {
    bench.fail("tag 1's element started before tag " + std::to_string(ahead->outcome.tag) +
               " closed on the channel stream");
  }
  if (element_first && younger_close != element_end + 1 + item.gap) {
    bench.fail("tag 64's channel beat missed its cycle, " + std::to_string(item.gap) +
               " idle cycles after tag 1's element");
  }
  if (!element_first && older.started_at[kAntenna] <= younger_close) {
    bench.fail("tag 1's element started before tag 64 closed on the channel stream");
  }

  for (size_t index = 0; index < jobs.size(); ++index) {
    const Job& job = *jobs[index];
    const std::string what = "tag " + std::to_string(index + 1);
    if (is_malformed(item, uint32_t(index + 1))) {
      expect_close(bench, job, kZeroElements, 0, what + ", malformed");
    } else if (&job == &older) {
      expect_whole(bench, job, what + ", element after its matrix");
    } else {
      expect_close(bench, job, kEarlyLast, 0, what + ", TLAST on its first channel beat");
    }
  }
  for (const Job* job : other_jobs) expect_whole(bench, *job, "tenant 1 job");
  Counters after = bench.model_counters(kOwner);
  expect_change(bench, before.faults, after.faults, kQueueDepth - 1, "FAULTS");
  expect_change(bench, before.elems_in, after.elems_in, older.spec.desc.elems, "ELEMS_IN");
  expect_change(bench, before.dropped, after.dropped, 0, "DROPPED");

  // Stream faults are reported in tag order once every older job has closed, and a malformed job's
  // at its submit, so tag 64 is both the last completion and the last fault.
  expect_last_reports(bench, younger, &younger);
  if (item.other) expect_last_reports(bench, *other_jobs.back(), nullptr);
  std::printf("tag 1 %u of %u elements out, %llu LLR mismatches\n", older.received, older.spec.desc.elems,
              (unsigned long long)bench.stats(kOwner).mismatches);
  return bench.errors();
}

}  // namespace

void add_wrap_lookup_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  const std::vector<uint32_t> one = {2};
  const std::vector<uint32_t> two = {2, 33};
  const std::vector<uint32_t> three = {2, 33, 63};
  const std::vector<std::pair<std::string, LookupCase>> cases = {
      {"one_after", {one, Element::after_close, 0, false}},
      {"three_after", {three, Element::after_close, 0, false}},
      {"two_after", {two, Element::after_close, 0, false}},
      {"one_before_0", {one, Element::before_close, 0, false}},
      {"one_before_1", {one, Element::before_close, 1, false}},
      {"one_before_16", {one, Element::before_close, 16, false}},
      {"three_before_0", {three, Element::before_close, 0, false}},
      {"one_after_tenants", {one, Element::after_close, 0, true}},
      {"three_before_tenants", {three, Element::before_close, 0, true}},
  };
  for (const auto& entry : cases) {
    LookupCase item = entry.second;
    tests["wrap_lookup_" + entry.first] = [item](Bench& bench) { return run_wrap_lookup(bench, item); };
  }
}

}  // namespace tb
