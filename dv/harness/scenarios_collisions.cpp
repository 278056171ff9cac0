#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"
#include "timed_access.h"

namespace {

// same-cycle collisions seen by the collision checkers, by kind
constexpr int kKinds = 11;
std::array<long, kKinds> collisions_seen{};

}  // namespace

extern "C" void spt_collision_seen(int kind) {
  if (kind >= 0 && kind < kKinds) ++collisions_seen[size_t(kind)];
}

namespace tb {

namespace {

enum Kind { elems_out_kind = 1, dropped_kind = 5, irq_done_kind = 7, reset_end_kind = 9, fault_pop_kind = 10 };

const char* kind_name(int kind) {
  switch (kind) {
    case 0: return "ELEMS_IN and its clearing write";
    case 1: return "ELEMS_OUT and its clearing write";
    case 2: return "NODES and its clearing write";
    case 3: return "EXHAUSTED and its clearing write";
    case 4: return "FAULTS and its clearing write";
    case 5: return "DROPPED and its clearing write";
    case 6: return "REFUSED and its clearing write";
    case 7: return "job completion and IRQ_STATUS[0] written with 1";
    case 8: return "job fault and IRQ_STATUS[1] written with 1";
    case 9: return "end of a tenant reset and a write of its page";
    default: return "fault and a pop of the full fault log";
  }
}

std::array<long, kKinds> seen_since(const std::array<long, kKinds>& start) {
  std::array<long, kKinds> delta{};
  for (int kind = 0; kind < kKinds; ++kind) delta[size_t(kind)] = collisions_seen[size_t(kind)] - start[size_t(kind)];
  return delta;
}

void require_seen(Bench& bench, const std::array<long, kKinds>& start, int kind) {
  long count = seen_since(start)[size_t(kind)];
  std::printf("  same-cycle %s: %ld\n", kind_name(kind), count);
  if (!count) bench.fail("never aimed into one cycle: " + std::string(kind_name(kind)));
}

JobSpec tiny_spec(const Options& opt) {
  JobSpec spec = base_spec(opt);
  spec.desc.elems = 1;
  spec.desc.group = 8;
  spec.desc.layers = 1;
  spec.desc.qam = 0;
  return spec;
}

constexpr int kOffsetLow = -10;
constexpr int kOffsetHigh = 10;

// a dropped beat of a disabled tenant against a clearing write of DROPPED
void dropped_against_clear(Bench& bench) {
  const int tenant = 2;
  const uint32_t addr = reg::page(tenant) + reg::dropped;
  auto start = collisions_seen;
  std::vector<Trial> trials;
  for (int offset = kOffsetLow; offset <= kOffsetHigh; ++offset) {
    long seen = collisions_seen[dropped_kind];
    Access clear;
    clear.write = true;
    clear.addr = addr;
    clear.not_before = bench.now() + 24;
    uint64_t beat_at = uint64_t(int64_t(clear.not_before) + 2 + offset);
    run_access(
        bench, clear, [&] {
          if (bench.now() == beat_at) bench.send_raw(element_stream(bench), tenant, 0x55, 1);
        },
        beat_at);
    steps(bench, 40);
    uint32_t value = read_now(bench, addr);
    if (value > 1) bench.fail("DROPPED reads " + std::to_string(value) + " after its clear and one beat");
    trials.push_back({int64_t(beat_at) - clear.response, value == 1, collisions_seen[dropped_kind] != seen});
  }
  check_step(bench, trials, "DROPPED clear and a dropped beat (new: the beat counted)", true);
  require_seen(bench, start, dropped_kind);
}

// the output of a one-element job against a clearing write of ELEMS_OUT or a 1 written to IRQ_STATUS[0]
void element_against_write(Bench& bench, uint32_t offset_register, int kind) {
  const Options& opt = bench.options();
  const int tenant = 1;
  const uint32_t addr = reg::page(tenant) + offset_register;
  auto start = collisions_seen;
  std::vector<Trial> trials;
  bool counter = offset_register == reg::elems_out;
  for (int offset = kOffsetLow; offset <= kOffsetHigh; ++offset) {
    bench.hold_output(true);
    bench.add_job(tenant, tiny_spec(opt));
    bench.run_until([&] { return bench.output_waiting(tenant); }, 20000, "the element on the port");
    long seen = collisions_seen[size_t(kind)];
    Access write;
    write.write = true;
    write.addr = addr;
    write.data = counter ? 0 : 1;
    write.not_before = bench.now() + 24;
    uint64_t release_at = uint64_t(int64_t(write.not_before) + 2 + offset);
    run_access(
        bench, write, [&] {
          if (bench.now() == release_at) bench.hold_output(false);
        },
        release_at);
    bench.hold_output(false);
    steps(bench, 60);
    uint32_t value = read_now(bench, addr);
    if (counter && value > 1) {
      bench.fail("ELEMS_OUT reads " + std::to_string(value) + " after its clear and one element");
    }
    trials.push_back({int64_t(release_at) - write.response, counter ? value == 1 : (value & 1u) == 1,
                      collisions_seen[size_t(kind)] != seen});
  }
  check_step(bench, trials,
             counter ? "ELEMS_OUT clear and an element sent (new: the element counted)"
                     : "IRQ_STATUS[0] written with 1 and a job completed (new: the bit set)",
             true);
  require_seen(bench, start, kind);
}

// a write of the tenant's page or of its CLIP against the end of its reset
void write_against_reset_end(Bench& bench, uint32_t addr, uint32_t data, uint32_t reset_value, bool witness) {
  const int tenant = 3;
  auto start = collisions_seen;
  std::vector<Trial> trials;
  for (int gap = 0; gap <= 12; ++gap) {
    long seen = collisions_seen[reset_end_kind];
    Access reset;
    reset.write = true;
    reset.addr = reg::tenant_rst;
    reset.data = 1u << tenant;
    reset.not_before = bench.now() + 4;
    run_access(bench, reset);
    Access write;
    write.write = true;
    write.addr = addr;
    write.data = data;
    write.not_before = bench.now() + uint64_t(gap);
    run_access(bench, write);
    while ((read_now(bench, reg::tenant_rst) >> tenant) & 1u) {
      if (bench.errors() > 20) return;
    }
    uint32_t value = read_now(bench, addr);
    if (value != data && value != reset_value) {
      bench.fail("register " + hex(addr) + " reads " + hex(value) + " after a write of " + hex(data) +
                 " at the end of a tenant reset");
    }
    trials.push_back({write.response - reset.response, value == data, witness && collisions_seen[reset_end_kind] != seen});
    Access restore;
    restore.write = true;
    restore.addr = addr;
    restore.data = reset_value;
    run_access(bench, restore);
  }
  check_step(bench, trials, "write of " + hex(addr) + " and the end of a tenant reset, against the start (new: the write kept)",
             false);
  if (witness) require_seen(bench, start, reset_end_kind);
}

// a fault of an early TLAST against a read that pops the full fault log
void fault_against_pop(Bench& bench) {
  const Options& opt = bench.options();
  const int tenant = 0;
  auto start = collisions_seen;
  std::vector<Trial> trials;
  for (int offset = kOffsetLow; offset <= kOffsetHigh + 6; ++offset) {
    bench.hold_reset(4);
    bench.run_until([&bench] { return !bench.in_reset(); }, 100, "reset release");
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
    bench.write(reg::page(tenant) + reg::irq_enable, 0);
    bench.set_enables(1u << tenant);
    bench.axil_settle();

    JobSpec bad = tiny_spec(opt);
    bad.desc.list = 0;
    for (int job = 0; job < 16; ++job) bench.add_job(tenant, bad);
    bench.set_backlog(64);
    bench.run_until([&] { return bench.jobs(tenant).back()->submitted; }, 20000, "sixteen malformed jobs");
    bench.axil_settle();
    if (read_now(bench, reg::fault_log_status) != 16) bench.fail("the fault log does not hold 16 entries");

    bool open = false;
    JobSpec late = tiny_spec(opt);
    late.antenna.early_last = 0;
    late.frontend.early_last = 0;
    Job& job = bench.add_job(tenant, late);
    bench.hold_stream(element_stream(bench), tenant, [&open](const Job&) { return open; });
    bench.run_until([&] { return job.submitted; }, 20000, "the job with an early TLAST");
    steps(bench, 40);

    long seen = collisions_seen[fault_pop_kind];
    Access pop;
    pop.addr = reg::fault_log;
    pop.not_before = bench.now() + 24;
    uint64_t beat_at = uint64_t(int64_t(pop.not_before) + 2 + offset);
    run_access(
        bench, pop, [&] {
          if (bench.now() == beat_at) open = true;
        },
        beat_at);
    open = true;
    steps(bench, 60);
    uint32_t status = read_now(bench, reg::fault_log_status);
    bool logged = !((status >> 8) & 1u);
    if ((status & 0x1F) != (logged ? 16u : 15u)) {
      bench.fail("FAULT_LOG_STATUS " + hex(status) + " after a pop of the full log and one fault");
    }
    if (!(pop.rdata >> 31) || ((pop.rdata >> 24) & 0xF) != 5 || (pop.rdata & 0xFF) != 0) {
      bench.fail("the pop of the full log returned " + hex(pop.rdata) + ", not the first fault");
    }
    trials.push_back({int64_t(beat_at) - pop.response, logged, collisions_seen[fault_pop_kind] != seen});
  }
  check_step(bench, trials, "pop of the full fault log and a fault (new: the fault logged)", true);
  require_seen(bench, start, fault_pop_kind);
  bench.hold_reset(4);
  bench.run_until([&bench] { return !bench.in_reset(); }, 100, "reset release");
}

}  // namespace

// Events aimed at the cycle in which a register access takes effect. Each pair is swept over a
// range of offsets around the response, the outcome must change once and only once, and the
// collision checkers must have seen both in one cycle. The checkers assert the outcome there.
int test_collisions(Bench& bench) {
  const Options& opt = bench.options();
  bench.set_backlog(64);

  fault_against_pop(bench);

  bench.configure(1, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.write(reg::page(1) + reg::irq_enable, 0);
  bench.set_enables(1u << 1);
  bench.axil_settle();
  dropped_against_clear(bench);
  element_against_write(bench, reg::elems_out, elems_out_kind);
  element_against_write(bench, reg::irq_status, irq_done_kind);
  write_against_reset_end(bench, reg::page(3) + reg::desc_elems, 0x1234, 0, true);
  write_against_reset_end(bench, reg::clip(3), 0x11, 64, false);

  // the model counts what the clearing writes removed, so both tenants are reset before the checks
  for (int tenant : {1, 2}) {
    bench.reset_tenant(tenant, false);
    bench.axil_settle();
  }
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("same-cycle collisions");
  return bench.errors();
}

}  // namespace tb
