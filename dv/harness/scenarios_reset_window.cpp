#include <cstdio>
#include <string>

#include "bench.h"
#include "options.h"
#include "timed_access.h"

namespace tb {

namespace {

constexpr int kVictim = 0;
constexpr int kRounds = 48;
constexpr uint64_t kRoundLimit = 400000;

enum class Mode { release, held, long_elements };

JobSpec victim_spec(const Options& opt, Mode mode) {
  JobSpec spec = base_spec(opt);
  spec.desc.elems = 64;
  if (mode == Mode::long_elements) {
    spec.desc.layers = 8;
    spec.desc.group = 96;
    spec.desc.elems = 96;
    spec.desc.qam = qam_field({256}, 8);
  }
  return spec;
}

bool streamed(const Bench& bench, const Job& job) {
  if (!job.submitted) return false;
  if (bench.reduced()) return job.closed[size_t(Stream::frontend)];
  return job.closed[size_t(Stream::antenna)] && job.closed[size_t(Stream::channel)];
}

void enable_all(Bench& bench, uint32_t mask) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if ((mask >> tenant) & 1u) bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
}

void set_others_stalled(Bench& bench, bool stalled) {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (tenant != kVictim) bench.set_stall(tenant, stalled);
  }
}

}  // namespace

// The output is released a few cycles before each reset, so that the reset starts close to an
// element being picked. Short waits leave elements in the engines as well as in the reorder buffer.
int test_reset_window(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = (1u << kTenants) - 1;
  enable_all(bench, mask);
  bench.axil_settle();

  int searching = 0;
  for (int round = 0; round < kRounds && !bench.errors(); ++round) {
    Mode mode = Mode(round % 3);
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (tenant != kVictim) bench.add_job(tenant, base_spec(opt));
    }

    // fill the reorder buffer with the output stalled
    bench.set_stall(kVictim, true);
    Job& job = bench.add_job(kVictim, victim_spec(opt, mode));
    if (!bench.run_until([&] { return streamed(bench, job); }, kRoundLimit, "the reset tenant's input")) break;
    int wait = (round / 3) % 2 ? 3000 : 100 + 40 * (round % 5);
    steps(bench, mode == Mode::held ? wait + 1000 : wait);

    // release the output and write TENANT_RST a few cycles later
    if (mode == Mode::held) {
      set_others_stalled(bench, true);
      steps(bench, 16);
      bench.hold_output(true);
      bench.set_stall(kVictim, false);
      bench.run_until([&] { return bench.output_waiting(kVictim); }, 2000, "an element held by TREADY");
    } else {
      set_others_stalled(bench, mode == Mode::release);
      bench.set_stall(kVictim, false);
    }
    steps(bench, (round / 3) % 7);
    int resets = bench.reset_start(kVictim).resets;
    bench.read(reg::page(kVictim) + reg::ctx_held, [&searching](uint32_t, uint32_t held) {
      searching += (held & 0xFF) != 0;
    });
    bench.reset_tenant(kVictim, false);
    bench.run_until([&] { return bench.reset_start(kVictim).resets > resets; }, 5000,
                    "the first cycle of the reset");
    if (mode == Mode::held) {
      steps(bench, 4 + round % 5);
      bench.hold_output(false);
    }
    set_others_stalled(bench, false);
    bench.axil_settle();
    enable_all(bench, mask);
    bench.axil_settle();
  }

  // a whole job of the tenant after its last reset
  bench.add_job(kVictim, base_spec(opt));
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("resets around the output");

  const ResetStart& start = bench.reset_start(kVictim);
  std::printf("tenant %d resets %d: first beat in the reset's first cycle %d, held by TREADY %d, "
              "inside an element %d, none on the port %d, contexts held just before the write %d\n",
              kVictim, start.resets, start.first_beat, start.held, start.inside, start.none, searching);
  if (start.resets != kRounds) {
    bench.fail(std::to_string(start.resets) + " resets started, expected " + std::to_string(kRounds));
  }
  if (!start.first_beat || !start.held || !start.inside || !start.none || !searching) {
    bench.fail("a reset window was not reached");
  }
  return bench.errors();
}

}  // namespace tb
