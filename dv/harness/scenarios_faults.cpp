#include <cstdio>
#include <string>

#include "bench.h"
#include "options.h"

namespace tb {

namespace {

constexpr int kEarlyLast = 8;
constexpr int kLateLast = 9;
constexpr uint32_t kRecordMask = 0x80000FFFu;
constexpr int kTenant = 0;
constexpr uint32_t kEarlyElements = 2;

void start_tenant(Bench& bench) {
  const Options& opt = bench.options();
  bench.configure(kTenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << kTenant);
  bench.axil_settle();
}

void expect_done(Bench& bench, Job& job, int code, const std::string& what) {
  Job* pointer = &job;
  bench.run_until([pointer] { return pointer->done; }, bench.options().max_cycles, what);
  uint32_t done = (1u << 31) | (uint32_t(code) << 8) | uint32_t(job.outcome.tag);
  bench.expect_read(reg::page(kTenant) + reg::last_done, done, what + ": LAST_DONE", kRecordMask);
  bench.axil_settle();
}

}  // namespace

// both input streams fault one job, the first fault found by the timing of the streams alone: a
// missing TLAST on the last channel beat comes before an early TLAST on the antenna stream's
// second-to-last beat, and after one on its tenth beat
int test_fault_order(Bench& bench) {
  const Options& opt = bench.options();
  if (bench.reduced()) {
    bench.fail("the fault order test needs the two input streams of the array build");
    return bench.errors();
  }
  start_tenant(bench);
  JobSpec spec = base_spec(opt);
  const uint32_t elements = spec.desc.elems;

  struct Order {
    int early_last;
    int code;
    uint32_t kept;
    const char* name;
  };
  const Order orders[] = {
      {int(4 * elements - 2), kLateLast, elements - 1, "missing TLAST on the channel stream first"},
      {int(4 * kEarlyElements + 1), kEarlyLast, kEarlyElements, "early TLAST on the antenna stream first"},
  };
  for (const auto& order : orders) {
    JobSpec bad = spec;
    bad.antenna.early_last = order.early_last;
    bad.chan.late_last = true;
    Job& job = bench.add_job(kTenant, bad);
    Job* pointer = &job;
    bool release = false;

    // the next job waits on both streams, so that LAST_DONE shows the faulted one
    auto gate = [pointer, &release](const Job& next) { return &next == pointer || release; };
    bench.hold_stream(Stream::antenna, kTenant, gate);
    bench.hold_stream(Stream::channel, kTenant, gate);
    Job& after = bench.add_job(kTenant, spec);
    expect_done(bench, job, order.code, order.name);
    if (job.received != order.kept) {
      bench.fail(std::string(order.name) + ": " + std::to_string(job.received) + " elements out, expected " +
                 std::to_string(order.kept));
    }
    release = true;
    expect_done(bench, after, 0, std::string("the clean job after ") + order.name);
    bench.hold_stream(Stream::antenna, kTenant, nullptr);
    bench.hold_stream(Stream::channel, kTenant, nullptr);
  }

  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("two streams faulting one job");
  return bench.errors();
}

// the first beat of the next job carries TLAST, so it closes the cut job (code 11) and its own job
// (code 8) in one cycle
int test_cut_close(Bench& bench) {
  const Options& opt = bench.options();
  const bool reduced = bench.reduced();
  const Stream stream = reduced ? Stream::frontend : Stream::antenna;
  start_tenant(bench);
  JobSpec spec = base_spec(opt);

  JobSpec cut = spec;
  JobSpec closing = spec;
  if (reduced) {
    cut.frontend.cut_at = int(spec.desc.elems / 2 + 1);
    closing.frontend.early_last = 0;
  } else {
    cut.antenna.cut_at = int(2 * spec.desc.elems + 1);
    closing.antenna.early_last = 0;
  }
  Job& first = bench.add_job(kTenant, cut);
  Job& second = bench.add_job(kTenant, closing);
  Job& third = bench.add_job(kTenant, spec);
  Job* third_job = &third;
  bool release = false;

  // the job after them waits, so that LAST_DONE shows the closing job
  auto gate = [third_job, &release](const Job& next) { return &next != third_job || release; };
  bench.hold_stream(stream, kTenant, gate);
  if (!reduced) bench.hold_stream(Stream::channel, kTenant, gate);
  expect_done(bench, second, kEarlyLast, "the job whose first beat carries TLAST");
  if (!first.done) bench.fail("the cut job did not complete before the job after it");
  if (second.received != 0) bench.fail("the job closed on its first beat gave elements");
  release = true;
  expect_done(bench, third, 0, "the clean job after them");
  bench.hold_stream(stream, kTenant, nullptr);
  bench.hold_stream(Stream::channel, kTenant, nullptr);

  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("a next-job beat with TLAST closing two jobs");
  return bench.errors();
}

}  // namespace tb
