#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"

namespace tb {

namespace {

constexpr int kTenant = 0;
constexpr int kCut = 11;
constexpr int kOverrun = 10;
constexpr int kRSlots = 8;
constexpr uint32_t kVectorCredits = 64;
constexpr int kQuota = 32;
constexpr uint32_t kLendLimitReset = 512;
constexpr uint32_t kRecordMask = 0x80000FFFu;
constexpr uint64_t kHeldLow = 1500;
constexpr uint64_t kSettle = 4;

struct CutCase {
  const char* name;
  uint32_t layers;
  uint32_t group;
  uint32_t elems;
  uint32_t whole_groups;
  uint32_t vectors;
  bool held_low;
};

uint32_t record_beats(uint32_t layers) { return 1 + layers; }

// A source stops every issue of the tenant, so no vector is read, no credit comes back and no slot
// is freed. It sends job A up to an open group and cuts that group with the record header of job B
// while the front-end ready bit is high. Where B's record finds no room, the bit must then stay low
// until the tenant issues again.
void run_cut(Bench& bench, const CutCase& item, int index) {
  const Options& opt = bench.options();
  const uint32_t page = reg::page(kTenant);
  const std::string what = item.name;

  bench.write(reg::ctx_quota(kTenant), 0);
  bench.write(reg::lend_limit, 0);
  bench.axil_settle();

  JobSpec cut = base_spec(opt, 4);
  cut.desc.layers = item.layers;
  cut.desc.qam = qam_field({4}, int(item.layers));
  cut.desc.group = item.group;
  cut.desc.elems = item.elems;
  const uint32_t per_group = record_beats(item.layers) + item.group;
  cut.frontend.cut_at = int(item.whole_groups * per_group + record_beats(item.layers) + item.vectors);
  JobSpec next = cut;
  next.frontend = Injection();
  next.desc.elems = 2 * item.group;

  Job& first = bench.add_job(kTenant, cut);
  Job& second = bench.add_job(kTenant, next);
  Job* first_job = &first;
  Job* second_job = &second;
  const uint32_t accepted = item.whole_groups * item.group + item.vectors;
  const uint32_t slots = item.whole_groups + 1;
  const uint32_t credits = kVectorCredits - accepted;
  std::printf("%s: job A of %u elements in groups of %u at %u layers, cut after %u vectors with %u of %d R "
              "slots and %u of %u vector credits in use\n",
              what.c_str(), item.elems, item.group, item.layers, accepted, slots, kRSlots, kVectorCredits - credits,
              kVectorCredits);

  // the cut, then the record of B
  bool sent = bench.run_until([second_job] { return second_job->first_beat_cycle != 0 || second_job->refused; },
                              opt.max_cycles / 4, what + ": the record header of job B");
  if (!sent || !first.submitted || !second.submitted) {
    bench.fail(what + ": job A or B was not submitted or B's header was not sent");
    return;
  }
  uint64_t header = second.first_beat_cycle;
  bool high = false;
  bench.run_until(
      [&] {
        if (bench.now() > header + record_beats(item.layers) + kSettle) {
          high = high || ((bench.tenant_ready(Stream::frontend) >> kTenant) & 1u);
        }
        return bench.now() >= header + kHeldLow;
      },
      kHeldLow + 10, what + ": the ready bit held low after B's record");
  if (high && item.held_low) {
    bench.fail(what + ": fe_tenant_ready rose while B's record had no room and the tenant issued nothing");
  }
  if (first.received || second.received) bench.fail(what + ": elements left while the tenant could not issue");

  uint32_t fault = (1u << 31) | (uint32_t(kCut) << 8) | uint32_t(first.outcome.tag);
  bench.read(page + reg::last_fault, [&bench, what, fault, second_job](uint32_t, uint32_t value) {
    if ((value & kRecordMask) == fault) return;
    int code = int((value >> 8) & 0xF);
    int tag = int(value & 0xFF);
    std::string detail = "LAST_FAULT reads tag " + std::to_string(tag) + " code " + std::to_string(code);
    if (code == kOverrun && tag == second_job->outcome.tag) detail += ", the cut taken as an overrun of job B";
    bench.fail(what + ": " + detail + ", expected tag " + std::to_string(fault & 0xFF) + " code " +
               std::to_string(kCut));
  });
  bench.expect_read(page + reg::dropped, 0, what + ": DROPPED after the cut");
  bench.axil_settle();

  // the tenant issues again
  bench.write(reg::ctx_quota(kTenant), kQuota);
  bench.write(reg::lend_limit, kLendLimitReset);
  bench.run_until([first_job, second_job] { return first_job->done && second_job->done; }, opt.max_cycles / 2,
                  what + ": jobs A and B complete");
  bench.axil_settle();
  if (first.received != accepted) {
    bench.fail(what + ": " + std::to_string(first.received) + " elements of job A out, expected " +
               std::to_string(accepted));
  }
  if (second.received != second.spec.desc.elems) {
    bench.fail(what + ": " + std::to_string(second.received) + " elements of job B out, expected " +
               std::to_string(second.spec.desc.elems));
  }
  if (second.done_cycle < first.done_cycle) bench.fail(what + ": job B completed before job A");
  uint32_t done = (1u << 31) | uint32_t(second.outcome.tag);
  bench.expect_read(page + reg::last_done, done, what + ": LAST_DONE after job B", kRecordMask);
  bench.expect_read(page + reg::last_fault, fault, what + ": LAST_FAULT after job B", kRecordMask);
  bench.expect_read(page + reg::faults, uint32_t(index + 1), what + ": FAULTS");
  bench.expect_read(page + reg::dropped, 0, what + ": DROPPED");
  bench.axil_settle();
  std::printf("%s: job A %u elements out, job B %u elements out\n", what.c_str(), first.received, second.received);
}

int run_cases(Bench& bench, const std::vector<CutCase>& cases, const std::string& title) {
  const Options& opt = bench.options();
  if (!bench.reduced()) {
    bench.fail(title + " needs the front-end stream of the reduced build");
    return bench.errors();
  }
  bench.configure(kTenant, 1, kQuota, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << kTenant);
  bench.axil_settle();
  for (size_t index = 0; index < cases.size(); ++index) {
    run_cut(bench, cases[index], int(index));
    if (bench.errors()) break;
  }
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report(title);
  return bench.errors();
}

}  // namespace

// one R slot free, every R slot in use, and every slot in use with one credit left before the last
// vector of a group
int test_cut_slots_full(Bench& bench) {
  std::vector<CutCase> cases = {
      {"seven R slots in use", 1, 8, 64, 6, 3, false},
      {"eight R slots in use", 1, 8, 64, 7, 3, true},
      {"eight R slots in use and one credit left", 1, 8, 64, 7, 7, true},
  };
  return run_cases(bench, cases, "a cut with every R slot in use");
}

// two vector credits left, and one left before the last vector of a group
int test_cut_last_credit(Bench& bench) {
  std::vector<CutCase> cases = {
      {"two credits left", 1, 64, 128, 0, 62, false},
      {"one credit left at 1 layer", 1, 64, 128, 0, 63, true},
      {"one credit left at 4 layers", 4, 64, 128, 0, 63, true},
  };
  return run_cases(bench, cases, "a cut with one vector credit left");
}

}  // namespace tb
