#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "bench.h"
#include "options.h"
#include "ready_model.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr int kTenant = 0;
constexpr int kOverrun = 10;
constexpr uint32_t kRSlots = 8;
constexpr uint32_t kCloses = kRSlots + 2;
constexpr uint32_t kAttempts = 2 * kCloses;
constexpr uint32_t kFirstVector = 1;
constexpr uint32_t kGroups = kRSlots + 2;
constexpr uint64_t kRiseLimit = 2000;
constexpr size_t kFrontend = size_t(Stream::frontend);

// The ready model holds the tenant's bit low for a pending record until the record-done event that
// the release probe reports, so the last of those cycles is the cycle of the event.
class RecordWatch {
 public:
  explicit RecordWatch(Bench& bench) : bench_(bench) { restart(); }

  void restart() {
    counted_ = pending_cycles();
    first_ = 0;
    last_ = 0;
    rise_ = 0;
  }

  void sample() {
    uint64_t count = pending_cycles();
    if (count != counted_) {
      counted_ = count;
      if (!first_) first_ = bench_.now() - 1;
      last_ = bench_.now() - 1;
    }
    if (last_ && !rise_ && bench_.now() > last_ && bit_of(bench_.tenant_ready(Stream::frontend), kTenant)) {
      rise_ = bench_.now();
    }
  }

  uint64_t pending_from() const { return first_; }
  uint64_t done() const { return last_; }
  uint64_t rise() const { return rise_; }

 private:
  uint64_t pending_cycles() const {
    return bench_.ready_model().cases(Stream::frontend, ReadyCase::record_pending);
  }

  Bench& bench_;
  uint64_t counted_ = 0;
  uint64_t first_ = 0;
  uint64_t last_ = 0;
  uint64_t rise_ = 0;
};

bool run_watched(Bench& bench, RecordWatch& watch, const std::function<bool()>& until, uint64_t limit,
                 const std::string& what) {
  return bench.run_until(
      [&] {
        watch.sample();
        return until();
      },
      limit, what);
}

unsigned long long wide(uint64_t value) { return (unsigned long long)value; }

// A group record is committed to the store before its record-done event. An overrun vector in the
// cycle before that event closes the job while the record is still pending, so the record is
// cancelled and its R slot must come back without a release entry.
int test_record_commit_close(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t page = reg::page(kTenant);
  if (!bench.reduced()) {
    bench.fail("the record commit close test needs the front-end stream of the reduced build");
    return bench.errors();
  }
  if (!opt.ready_bits) {
    bench.fail("the record commit close test finds the record-done cycle through the tenant-ready model");
    return bench.errors();
  }
  ReadyModel& ready = bench.ready_model();
  enable(bench, 1u << kTenant);

  JobSpec one_group = plain_spec(opt);
  one_group.desc.elems = one_group.desc.group;
  JobSpec long_job = plain_spec(opt);
  long_job.desc.elems = kGroups * long_job.desc.group;

  // first vector of the target job, held until one cycle before the record-done event
  const Job* target = nullptr;
  bool aiming = false;
  uint64_t lead = 0;
  uint64_t offered = 0;
  bench.hold_units(Stream::frontend, kTenant, [&](const Job& job, uint32_t unit) {
    if (&job != target || unit != kFirstVector) return true;
    if (!offered) offered = bench.now();
    return !aiming || bench.now() + 1 >= offered + lead;
  });
  auto release = [&] {
    target = nullptr;
    bench.hold_units(Stream::frontend, kTenant, nullptr);
  };

  // cycles from the first offer of the vector to the record-done event, from a clean group
  RecordWatch watch(bench);
  Job& probe = bench.add_job(kTenant, one_group);
  target = &probe;
  run_watched(bench, watch, [&] { return probe.done; }, opt.max_cycles / 8, "the clean job");
  expect_whole(bench, probe, "the clean job");
  if (!offered || !watch.done() || watch.done() <= offered) {
    bench.fail("no record-done event after the first vector of the clean job was offered");
    release();
    return bench.errors();
  }
  lead = watch.done() - offered;
  std::printf("clean job: record pending from cycle %llu, first vector offered in cycle %llu, record done in "
              "cycle %llu\n",
              wide(watch.pending_from()), wide(offered), wide(watch.done()));

  // overrun vectors one cycle before the record-done event, more times than the tenant has R slots
  aiming = true;
  uint32_t hits = 0;
  uint32_t attempts = 0;
  bool risen = true;
  while (hits < kCloses && attempts < kAttempts && risen && !bench.errors()) {
    ++attempts;
    JobSpec spec = one_group;
    spec.frontend.overrun_from_unit = int(kFirstVector);
    const uint64_t cancelled = ready.cases(Stream::frontend, ReadyCase::record_cancelled);
    Job& job = bench.add_job(kTenant, spec);
    target = &job;
    offered = 0;
    watch.restart();
    std::string what = "close " + std::to_string(attempts);
    if (!run_watched(bench, watch, [&] { return job.done; }, opt.max_cycles / 8, what + ": the job completes")) {
      break;
    }
    risen = run_watched(bench, watch, [&] { return watch.rise() != 0; }, kRiseLimit,
                        what + ": the front-end bit of tenant " + std::to_string(kTenant) + " rises again");

    const uint64_t close = job.closed_at[kFrontend];
    const uint64_t done = watch.done();
    const bool cancel = ready.cases(Stream::frontend, ReadyCase::record_cancelled) == cancelled + 1;
    const bool hit = job.overran && done && close + 1 == done && cancel;
    if (hit) {
      ++hits;
    } else if (done > offered && offered) {
      lead = done - offered;
    }
    const std::string rise = risen ? "bit high again in cycle " + std::to_string(watch.rise()) : "bit still low";
    std::printf("%s: record pending from cycle %llu, job closed in cycle %llu, record done in cycle %llu "
                "(close %+lld), %s, %s, %s\n",
                what.c_str(), wide(watch.pending_from()), wide(close), wide(done),
                (long long)close - (long long)done, cancel ? "record cancelled" : "group left open", rise.c_str(),
                hit ? "hit" : "missed");
    if (!risen) {
      bench.fail(what + ": the front-end bit of tenant " + std::to_string(kTenant) + " stayed low for " +
                 std::to_string(kRiseLimit) + " cycles after the record-done event, after " + std::to_string(hits) +
                 " closes one cycle before it");
      break;
    }
    if (job.overran) expect_close(bench, job, kOverrun, 0, what);
    bench.expect_read(page + reg::queue, 0, what + ": QUEUE after the job");
    bench.axil_settle();
  }
  release();
  std::printf("closed one cycle before the record-done event in %u of %u jobs, %u required\n", hits, attempts,
              kCloses);
  if (hits < kCloses) {
    bench.fail("closed one cycle before the record-done event " + std::to_string(hits) + " times, fewer than " +
               std::to_string(kCloses));
  }
  if (!risen) return bench.errors();

  // more groups than R slots, so every slot must have come back
  Job& last = bench.add_job(kTenant, long_job);
  run_watched(bench, watch, [&] { return last.done; }, opt.max_cycles / 4,
              "the job of " + std::to_string(kGroups) + " groups after the closes");
  expect_whole(bench, last, "the job of " + std::to_string(kGroups) + " groups after the closes");
  return finish(bench, "groups closed one cycle before their record is done");
}

}  // namespace

void add_record_commit_close_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["record_commit_close"] = test_record_commit_close;
}

}  // namespace tb
