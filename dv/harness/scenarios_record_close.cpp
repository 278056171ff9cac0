#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "svdpi.h"

namespace {

struct RecordDone {
  uint64_t cycle = 0;
  bool beat = false;
  bool ready = false;
};

// record-done events of the watched tenant, stamped with the harness cycle
const tb::Bench* record_bench = nullptr;
int record_tenant = -1;
std::vector<RecordDone> record_events;

}  // namespace

extern "C" void spt_fe_record_done(int tenant, svBit beat, svBit ready) {
  if (!record_bench || tenant != record_tenant) return;
  record_events.push_back({record_bench->now(), beat != 0, ready != 0});
}

namespace tb {

namespace {

constexpr int kTenant = 0;
constexpr int kOverrun = 10;
constexpr uint32_t kRSlots = 8;
constexpr uint32_t kCloses = kRSlots;
constexpr uint32_t kAttempts = 2 * kCloses;
constexpr uint32_t kRecordMask = 0x80000FFFu;
constexpr uint32_t kFirstVector = 1;

// the first record-done event of the tenant in or after a cycle
const RecordDone* done_from(uint64_t cycle) {
  for (const auto& event : record_events) {
    if (event.cycle >= cycle) return &event;
  }
  return nullptr;
}

}  // namespace

// Another scenario logs the record-done events of one tenant here. A null bench ends the log.
void watch_record_done(const Bench* bench, int tenant) {
  record_bench = bench;
  record_tenant = tenant;
  record_events.clear();
}

// the cycle of the tenant's first logged record-done event in or after a cycle, 0 while none
uint64_t record_done_cycle(uint64_t cycle) {
  const RecordDone* event = done_from(cycle);
  return event ? event->cycle : 0;
}

int test_record_close(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t page = reg::page(kTenant);
  if (!bench.reduced()) {
    bench.fail("the record close test needs the front-end stream of the reduced build");
    return bench.errors();
  }
  watch_record_done(&bench, kTenant);

  bench.configure(kTenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << kTenant);
  bench.axil_settle();

  JobSpec one_group = base_spec(opt, 16);
  one_group.desc.elems = one_group.desc.group;
  JobSpec good = base_spec(opt, 16);
  good.desc.elems = (kRSlots + 2) * good.desc.group;

  // first vector of the target job, offered from the cycle after the last R row
  const Job* target = nullptr;
  bool aiming = false;
  uint64_t latency = 0;
  uint64_t offered = 0;
  uint64_t sent = 0;
  bench.hold_units(Stream::frontend, kTenant, [&](const Job& job, uint32_t unit) {
    if (&job != target || unit != kFirstVector) return true;
    if (!offered) offered = bench.now();
    if (aiming && bench.now() < offered + latency) return false;
    if (!sent) sent = bench.now();
    return true;
  });

  // latency from the first offer of the vector to the record-done event, from a clean group
  Job& probe = bench.add_job(kTenant, one_group);
  target = &probe;
  bench.run_until([&] { return probe.done; }, opt.max_cycles / 8, "the clean job");
  const RecordDone* first = offered ? done_from(offered) : nullptr;
  if (!first || probe.received != one_group.desc.elems) {
    bench.fail("no record-done event or not every element out for the clean job");
    bench.hold_units(Stream::frontend, kTenant, nullptr);
    watch_record_done(nullptr, -1);
    return bench.errors();
  }
  latency = first->cycle - offered;
  aiming = true;
  std::printf("record done %llu cycles after the first vector is offered\n", (unsigned long long)latency);

  // an overrun vector in the record-done cycle, until every R slot would have leaked once
  uint32_t hits = 0;
  uint32_t attempts = 0;
  uint32_t overruns = 0;
  while (hits < kCloses && attempts < kAttempts && !bench.errors()) {
    ++attempts;
    JobSpec spec = one_group;
    spec.frontend.overrun_from_unit = int(kFirstVector);
    Job& job = bench.add_job(kTenant, spec);
    target = &job;
    offered = 0;
    sent = 0;
    std::string what = "close " + std::to_string(attempts);
    bench.run_until([&] { return job.done; }, opt.max_cycles / 8, what + ": the job completes");
    if (!job.done) break;

    const RecordDone* done = offered ? done_from(offered) : nullptr;
    bool hit = done && sent == done->cycle && done->beat && !done->ready && job.overran;
    if (hit) ++hits;
    if (done && !hit) latency = done->cycle - offered;
    std::printf("%s: vector sent in cycle %llu, record done in cycle %llu, %s\n", what.c_str(),
                (unsigned long long)sent, (unsigned long long)(done ? done->cycle : 0),
                hit ? "hit" : "missed");
    if (!job.overran) continue;
    ++overruns;

    if (job.received != 0) {
      bench.fail(what + ": " + std::to_string(job.received) + " elements out of a job closed on its first vector");
    }
    uint32_t fault = (1u << 31) | (uint32_t(kOverrun) << 8) | uint32_t(job.outcome.tag);
    bench.expect_read(page + reg::last_fault, fault, what + ": LAST_FAULT after the overrun vector", kRecordMask);
    bench.axil_settle();
  }
  target = nullptr;
  bench.hold_units(Stream::frontend, kTenant, nullptr);
  std::printf("record-done cycle hit %u times in %u closes, %u required\n", hits, attempts, kCloses);
  if (hits < kCloses) {
    bench.fail("record-done cycle hit " + std::to_string(hits) + " times, fewer than " + std::to_string(kCloses));
  }

  // a job with more groups than R slots needs every slot back
  Job& last = bench.add_job(kTenant, good);
  bench.run_until([&] { return last.done; }, opt.max_cycles / 4, "the job of " + std::to_string(good.desc.elems) +
                                                                     " elements after the closes");
  if (last.received != good.desc.elems) {
    bench.fail("the job after the closes delivered " + std::to_string(last.received) + " of " +
               std::to_string(good.desc.elems) + " elements");
  }
  bench.expect_read(page + reg::last_done, (1u << 31) | uint32_t(last.outcome.tag),
                    "LAST_DONE after the job that follows the closes", kRecordMask);
  bench.expect_read(page + reg::faults, overruns, "FAULTS after the closes");
  bench.expect_read(page + reg::dropped, overruns, "DROPPED after the closes");

  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("groups closed in the cycle their record is done");
  watch_record_done(nullptr, -1);
  return bench.errors();
}

}  // namespace tb
