#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"

namespace tb {

// index of the record header of a group in the job's front-end beats
size_t record_header_beat(const Job& job, uint32_t group) {
  const Descriptor& desc = job.spec.desc;
  size_t index = 0;
  for (uint32_t before = 0; before < group; ++before) {
    index += 1 + desc.layers + std::min(desc.group, desc.elems - before * desc.group);
  }
  return index;
}

namespace {

constexpr int kFormatFault = 12;
constexpr uint32_t kRecordMask = 0x80000FFFu;

enum class Flaw { repeated_order, order_out_of_range, zero_diagonal, negative_diagonal };

struct FormatCase {
  Flaw flaw;
  uint32_t group;
};

std::string flaw_name(Flaw flaw) {
  switch (flaw) {
    case Flaw::repeated_order: return "repeated order entry";
    case Flaw::order_out_of_range: return "out-of-range order entry";
    case Flaw::zero_diagonal: return "zero diagonal";
    default: return "negative diagonal";
  }
}

// index of the front-end beat that carries the flaw
size_t spoil_record(Job& job, const FormatCase& item) {
  const uint32_t n = job.spec.desc.layers;
  size_t header = record_header_beat(job, item.group);

  auto& order = job.frontend_beats[header][0];
  auto entry = [&](uint32_t k) { return (order >> (3 * k)) & 7u; };
  auto set_entry = [&](uint32_t k, uint32_t value) { order = (order & ~(7u << (3 * k))) | (value << (3 * k)); };
  switch (item.flaw) {
    case Flaw::repeated_order:
      set_entry(n - 1, entry(0));
      return header;
    case Flaw::order_out_of_range:
      set_entry(item.group % n, n + item.group % (8 - n));
      return header;
    case Flaw::zero_diagonal: {
      uint32_t row = item.group == 0 ? 0 : n - 1;
      auto& word = job.frontend_beats[header + 1 + row][row];
      word &= 0xFFFF0000u;
      return header + 1 + row;
    }
    default: {
      uint32_t row = item.group == 0 ? n - 1 : item.group % n;
      auto& word = job.frontend_beats[header + 1 + row][row];
      word = (word & 0xFFFF0000u) | uint32_t(uint16_t(int16_t(-(1 + int(row)))));
      return header + 1 + row;
    }
  }
}

}  // namespace

int test_format(Bench& bench) {
  const Options& opt = bench.options();
  const int tenant = 0;
  const uint32_t page = reg::page(tenant);
  JobSpec spec = base_spec(opt, 16);
  const uint32_t n = spec.desc.layers;
  const uint32_t groups = spec.desc.group ? (spec.desc.elems + spec.desc.group - 1) / spec.desc.group : 0;
  if (!bench.reduced()) bench.fail("the format test needs the reduced build");
  if (n < 2 || n > 7) bench.fail("the format test needs 2 to 7 layers for an out-of-range order entry");
  if (groups < 2) bench.fail("the format test needs at least two groups a job");
  if (bench.errors()) return bench.errors();

  if (opt.quantum >= 0) bench.write(reg::quantum, uint32_t(opt.quantum));
  bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << tenant);
  bench.axil_settle();

  std::vector<FormatCase> cases;
  const Flaw flaws[] = {Flaw::repeated_order, Flaw::order_out_of_range, Flaw::zero_diagonal, Flaw::negative_diagonal};
  for (uint32_t index = 0; index < 4; ++index) {
    cases.push_back({flaws[index], 0});
    cases.push_back({flaws[index], 1 + index % (groups - 1)});
  }

  uint32_t dropped = 0;
  for (size_t index = 0; index < cases.size(); ++index) {
    const FormatCase& item = cases[index];
    std::string what = flaw_name(item.flaw) + " in group " + std::to_string(item.group);
    Job& bad = bench.add_job(tenant, spec);
    size_t flawed = spoil_record(bad, item);
    uint32_t kept = item.group * spec.desc.group;
    dropped += uint32_t(bad.frontend_beats.size() - flawed - 1);
    Job& valid = bench.add_job(tenant, spec);

    bench.run_until([&] { return bench.tenant_idle(tenant); }, opt.max_cycles, "the job with a " + what);
    bench.axil_settle();
    if (!bad.submitted || !valid.submitted) {
      bench.fail(what + ": a job was not submitted");
      continue;
    }
    if (!bad.done || !valid.done) bench.fail(what + ": a job did not complete");
    if (bad.received != kept) {
      bench.fail(what + ": " + std::to_string(bad.received) + " elements out of the faulted job, expected " +
                 std::to_string(kept));
    }
    if (valid.received != spec.desc.elems) {
      bench.fail(what + ": " + std::to_string(valid.received) + " elements out of the job after it, expected " +
                 std::to_string(spec.desc.elems));
    }
    if (bad.done && valid.done && bad.done_cycle > valid.done_cycle) {
      bench.fail(what + ": the job after it completed first");
    }

    uint32_t fault = (1u << 31) | (uint32_t(kFormatFault) << 8) | uint32_t(bad.outcome.tag);
    bench.expect_read(page + reg::last_fault, fault, what + ": LAST_FAULT", kRecordMask);
    uint32_t done = (1u << 31) | uint32_t(valid.outcome.tag);
    bench.expect_read(page + reg::last_done, done, what + ": LAST_DONE of the job after it", kRecordMask);
    bench.expect_read(page + reg::dropped, dropped, what + ": DROPPED");
    bench.expect_read(page + reg::faults, uint32_t(index + 1), what + ": FAULTS");
    bench.axil_settle();
  }

  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("front-end format faults");
  return bench.errors();
}

}  // namespace tb
