#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"

namespace tb {

namespace {

constexpr int kEarlyLast = 8;
constexpr int kFormatFault = 12;
constexpr uint32_t kRecordMask = 0x80000FFFu;

enum class Spoil { none, zero_diagonal, repeated_order };

struct RecordCase {
  const char* name;
  uint32_t group;
  bool header;
  Spoil spoil;
  int code;
};

}  // namespace

// TLAST inside a group record: on its last R row alone, and on a beat that also carries a format fault
int test_record_last(Bench& bench) {
  const Options& opt = bench.options();
  const int tenant = 0;
  const uint32_t page = reg::page(tenant);
  JobSpec spec = base_spec(opt, 16);
  const uint32_t n = spec.desc.layers;
  const uint32_t groups = spec.desc.group ? (spec.desc.elems + spec.desc.group - 1) / spec.desc.group : 0;
  if (!bench.reduced()) bench.fail("the record test needs the front-end stream of the reduced build");
  if (n < 2) bench.fail("the record test needs at least two layers for a repeated order entry");
  if (groups < 2) bench.fail("the record test needs at least two groups a job");
  if (bench.errors()) return bench.errors();

  bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << tenant);
  bench.axil_settle();

  const RecordCase cases[] = {
      {"TLAST on the last R row of the first record", 0, false, Spoil::none, kEarlyLast},
      {"TLAST on the last R row of the second record", 1, false, Spoil::none, kEarlyLast},
      {"TLAST on a zero diagonal of the second record", 1, false, Spoil::zero_diagonal, kFormatFault},
      {"TLAST on a header with a repeated order entry", 1, true, Spoil::repeated_order, kFormatFault},
  };
  for (const auto& item : cases) {
    std::string what = item.name;
    Job& bad = bench.add_job(tenant, spec);
    size_t header = record_header_beat(bad, item.group);
    size_t last = item.header ? header : header + n;
    if (item.spoil == Spoil::zero_diagonal) {
      bad.frontend_beats[last][n - 1] &= 0xFFFF0000u;
    } else if (item.spoil == Spoil::repeated_order) {
      auto& order = bad.frontend_beats[header][0];
      uint32_t first = order & 7u;
      order = (order & ~(7u << (3 * (n - 1)))) | (first << (3 * (n - 1)));
    }
    bad.spec.frontend.early_last = int(last);
    Job& valid = bench.add_job(tenant, spec);

    bench.run_until([&] { return bench.tenant_idle(tenant); }, opt.max_cycles, "the job with " + what);
    bench.axil_settle();
    if (!bad.submitted || !valid.submitted) {
      bench.fail(what + ": a job was not submitted");
      continue;
    }
    uint32_t kept = item.group * spec.desc.group;
    if (bad.received != kept) {
      bench.fail(what + ": " + std::to_string(bad.received) + " elements out of the faulted job, expected " +
                 std::to_string(kept));
    }
    if (valid.received != spec.desc.elems) {
      bench.fail(what + ": " + std::to_string(valid.received) + " elements out of the job after it, expected " +
                 std::to_string(spec.desc.elems));
    }
    uint32_t fault = (1u << 31) | (uint32_t(item.code) << 8) | uint32_t(bad.outcome.tag);
    bench.expect_read(page + reg::last_fault, fault, what + ": LAST_FAULT", kRecordMask);
    bench.axil_settle();
  }

  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("TLAST inside group records");
  return bench.errors();
}

}  // namespace tb
