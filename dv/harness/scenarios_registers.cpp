#include <algorithm>
#include <cstdio>
#include <functional>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "context_watch.h"
#include "options.h"

namespace tb {

namespace {

constexpr int kLogDepth = 16;
constexpr uint32_t kLogValid = 1u << 31;
constexpr uint32_t kLogLost = 1u << 8;
constexpr uint32_t kDoneBit = 1;
constexpr uint32_t kFaultBit = 2;
constexpr int kFirstFaults = kLogDepth + 2;
constexpr int kLaterFaults = 2;
constexpr int kSettleCycles = 64;
constexpr int kTenantsUsed[] = {1, 2};

uint32_t log_entry(const Job& job) {
  return kLogValid | (uint32_t(job.outcome.fault) << 24) | (uint32_t(job.tenant) << 16) | uint32_t(job.outcome.tag);
}

// faulted jobs in the order their submits were answered, which is the order of the log
std::vector<const Job*> faulted_jobs(Bench& bench) {
  std::vector<const Job*> jobs;
  for (int tenant : kTenantsUsed) {
    for (const auto& job : bench.jobs(tenant)) {
      if (job->submitted && job->outcome.fault != 0) jobs.push_back(job.get());
    }
  }
  std::sort(jobs.begin(), jobs.end(), [](const Job* a, const Job* b) { return a->submit_cycle < b->submit_cycle; });
  return jobs;
}

void idle_cycles(Bench& bench, int cycles) {
  bench.axil_settle();
  for (int cycle = 0; cycle < cycles; ++cycle) bench.step();
  bench.axil_settle();
}

}  // namespace

// two tenants with their interrupts masked fill the fault log past its depth, then the masks open
int test_fault_log(Bench& bench) {
  const Options& opt = bench.options();
  uint32_t mask = 0;
  for (int tenant : kTenantsUsed) {
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
    bench.write(reg::page(tenant) + reg::irq_enable, 0);
    mask |= 1u << tenant;
  }
  bench.set_enables(mask);
  bench.axil_settle();

  JobSpec good = base_spec(opt);
  int n = int(good.desc.layers);
  std::vector<std::function<void(Descriptor&)>> flaws = {
      [](Descriptor& d) { d.elems = 0; },
      [](Descriptor& d) { d.layers = 9; },
      [](Descriptor& d) { d.nvar = 0; },
      [](Descriptor& d) { d.list = 17; },
      [](Descriptor& d) { d.sparse = 17; },
      [n](Descriptor& d) { d.budget = uint32_t(2 * n - 1); },
  };
  auto add_bad = [&](int tenant, int index) {
    JobSpec bad = good;
    bad.desc.elems = 8;
    flaws[size_t(index) % flaws.size()](bad.desc);
    bench.add_job(tenant, bad);
  };

  // a clean job of each tenant among more faults than the log holds
  for (int tenant : kTenantsUsed) bench.add_job(tenant, good);
  for (int index = 0; index < kFirstFaults; ++index) add_bad(kTenantsUsed[index % 2], index);
  bench.drain(opt.max_cycles);

  auto faulted = faulted_jobs(bench);
  if (int(faulted.size()) != kFirstFaults) {
    bench.fail(std::to_string(faulted.size()) + " jobs faulted at submit, expected " + std::to_string(kFirstFaults));
    return bench.errors();
  }
  bench.expect_read(reg::fault_log_status, uint32_t(kLogDepth) | kLogLost, "FAULT_LOG_STATUS with the log full");
  for (int index = 0; index < kLogDepth; ++index) {
    bench.expect_read(reg::fault_log, log_entry(*faulted[size_t(index)]),
                      "FAULT_LOG entry " + std::to_string(index));
  }
  bench.expect_read(reg::fault_log, 0, "FAULT_LOG once emptied");
  bench.expect_read(reg::fault_log_status, kLogLost, "FAULT_LOG_STATUS once emptied");

  // the bench clears IRQ_STATUS only when irq is high, so a status that stays set shows irq stayed low
  for (int tenant : kTenantsUsed) {
    bench.expect_read(reg::page(tenant) + reg::irq_status, kDoneBit | kFaultBit,
                      "IRQ_STATUS of tenant " + std::to_string(tenant) + " with its interrupts masked");
  }
  bench.axil_settle();

  // bit 1 alone under enable bit 0 keeps irq low
  const int tenant = kTenantsUsed[0];
  const uint32_t page = reg::page(tenant);
  bench.expect_write(page + reg::irq_status, kDoneBit, kOkay, "IRQ_STATUS clear of bit 0");
  bench.expect_read(page + reg::irq_status, kFaultBit, "IRQ_STATUS after clearing bit 0");
  bench.expect_write(page + reg::irq_enable, kDoneBit, kOkay, "IRQ_ENABLE of bit 0");
  idle_cycles(bench, kSettleCycles);
  bench.expect_read(page + reg::irq_status, kFaultBit, "IRQ_STATUS under an enable of the other bit");
  bench.axil_settle();

  // enable bit 1: irq rises and the bench's handler clears the status
  bench.expect_write(page + reg::irq_enable, kFaultBit, kOkay, "IRQ_ENABLE of bit 1");
  idle_cycles(bench, kSettleCycles);
  bench.read(page + reg::irq_status, [&bench, tenant](uint32_t, uint32_t status) {
    if (status & kFaultBit) {
      bench.fail("IRQ_STATUS of tenant " + std::to_string(tenant) + " still holds its fault bit once enabled, so "
                 "irq did not rise");
    }
  });
  bench.axil_settle();

  // the log takes entries again after it was popped, and the lost flag stays; the tenant whose faults
  // now raise irq would have the handler pop them, so the masked tenant submits these
  for (int index = 0; index < kLaterFaults; ++index) add_bad(kTenantsUsed[1], index);
  bench.drain(opt.max_cycles);
  bench.expect_read(reg::fault_log_status, uint32_t(kLaterFaults) | kLogLost, "FAULT_LOG_STATUS after later faults");
  bench.axil_settle();

  bench.final_checks();
  bench.report("fault log past its depth and masked interrupts");

  // the lost flag survives a tenant reset and is cleared by a global reset
  bench.reset_tenant(kTenantsUsed[1], false);
  bench.axil_settle();
  bench.expect_read(reg::fault_log_status, kLogLost, "FAULT_LOG_STATUS after a tenant reset");
  bench.axil_settle();
  bench.hold_reset(4);
  bench.run_until([&bench] { return !bench.in_reset(); }, 100, "reset release");
  bench.expect_read(reg::fault_log_status, 0, "FAULT_LOG_STATUS after a global reset");
  bench.axil_settle();
  return bench.errors();
}

// unaligned addresses, then a clearing write to every counter after traffic has set it
int test_register_rules(Bench& bench) {
  const Options& opt = bench.options();
  const int busy = 0;
  const int disabled = 3;
  const uint32_t id = 0x5350544D;

  bench.expect_read(reg::id | 1, id, "ID at address bit 0 set");
  bench.expect_read(reg::id | 3, id, "ID at address bits 1:0 set");
  bench.expect_write(reg::weight(1) | 2, 5, kOkay, "WEIGHT write at address bit 1 set");
  bench.expect_read(reg::weight(1), 5, "WEIGHT after the unaligned write");
  bench.expect_write(reg::weight(1), 1, kOkay, "WEIGHT restore");
  bench.axil_settle();

  bench.configure(busy, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << busy);
  bench.axil_settle();

  // every counter of one tenant moves: elements, exhausted budgets, a fault, a dropped beat
  JobSpec spec = base_spec(opt);
  spec.desc.budget = uint32_t(2 * spec.desc.layers);
  bench.add_job(busy, spec);
  JobSpec bad = spec;
  bad.desc.list = 0;
  bench.add_job(busy, bad);
  bench.drain(opt.max_cycles);
  int stale = int((bench.next_tag(busy) + 100) & 0xFF);
  bench.send_raw(bench.reduced() ? Stream::frontend : Stream::antenna, busy, stale, 1);
  Job& refused = bench.add_job(disabled, spec);
  refused.force_submit = true;
  refused.expect_refused = true;
  Job* pointer = &refused;
  bench.run_until([pointer] { return pointer->refused || pointer->submitted; }, opt.max_cycles,
                  "submit to a disabled tenant");
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.axil_settle();

  const uint32_t counters[] = {reg::elems_in, reg::elems_out, reg::nodes, reg::exhausted, reg::faults, reg::dropped};
  const char* names[] = {"ELEMS_IN", "ELEMS_OUT", "NODES", "EXHAUSTED", "FAULTS", "DROPPED"};
  auto clear = [&bench](int tenant, uint32_t offset, const std::string& name) {
    uint32_t addr = reg::page(tenant) + offset;
    std::string who = name + " of tenant " + std::to_string(tenant);
    bench.read(addr, [&bench, who](uint32_t, uint32_t value) {
      if (!value) bench.fail(who + " is 0 before its clearing write, so the clear cannot be seen");
    });
    bench.expect_write(addr, 0xFFFFFFFF, kOkay, who + " clearing write");
    bench.expect_read(addr, 0, who + " after its clearing write");
  };
  for (size_t index = 0; index < std::size(counters); ++index) clear(busy, counters[index], names[index]);
  clear(disabled, reg::refused, "REFUSED");
  bench.axil_settle();
  bench.report("register address and counter rules");
  return bench.errors();
}


// one tenant alone at budgets above LEND_LIMIT, so only its own quota bounds the contexts it holds
int test_quota_cap(Bench& bench) {
  const Options& opt = bench.options();
  const int tenant = 0;
  const uint32_t lend_limit = 512;
  const uint64_t watch_period = 256;
  struct Phase {
    uint32_t quota;
    uint32_t held;
  };
  const Phase phases[] = {{100, 100}, {200, 128}, {255, 128}};
  ContextWatch watch(bench, watch_period);

  JobSpec spec = base_spec(opt, 64);
  if (spec.desc.budget <= lend_limit) bench.fail("the quota test needs --budget above LEND_LIMIT (512)");
  if (bench.errors()) return bench.errors();

  for (const auto& phase : phases) {
    std::string what = "CTX_QUOTA " + std::to_string(phase.quota);
    bench.configure(tenant, 1, int(phase.quota), opt.clip, opt.threshold, 0xFFFFF);
    bench.set_enables(1u << tenant);
    bench.expect_read(reg::ctx_quota(tenant), phase.quota, what + " stored as written");
    bench.axil_settle();
    watch.clear();
    watch.set_limit(tenant, phase.held);
    for (int job = 0; job < opt.jobs; ++job) bench.add_job(tenant, spec);
    watch.run_until([&] { return bench.tenant_idle(tenant); }, opt.max_cycles, "the jobs at " + what);
    watch.print(what);
    if (watch.peak(tenant) != phase.held) {
      bench.fail(what + ": CTX_HELD peaked at " + std::to_string(watch.peak(tenant)) + ", expected " +
                 std::to_string(phase.held));
    }
  }

  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("context quotas above the 128 contexts");
  return bench.errors();
}


// a second TENANT_RST write while the reset runs, then the tenant reconfigured and given new jobs
int test_reset_repeat(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = (1u << opt.tenants) - 1;
  const int victim = opt.tenants > 1 ? 1 : 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.add_job(tenant, base_spec(opt));
  }
  uint64_t half = uint64_t(opt.elems) / 2 + 1;
  bench.run_until([&] { return bench.stats(victim).elements >= half; }, opt.max_cycles,
                  "traffic of the tenant to reset");

  bench.reset_tenant(victim, false);
  bench.expect_write(reg::tenant_rst, 1u << victim, kOkay, "second TENANT_RST write");
  bench.read(reg::tenant_rst, [&bench, victim](uint32_t, uint32_t value) {
    if (!((value >> victim) & 1u)) bench.fail("the reset had ended before the second TENANT_RST write");
  });
  bench.axil_settle();

  // a reset left pending by the second write would now disable the tenant and refuse its submits
  bench.configure(victim, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(mask);
  bench.axil_settle();
  for (int job = 0; job < 2; ++job) bench.add_job(victim, base_spec(opt));
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("second tenant reset write during a reset");
  return bench.errors();
}

int test_record_last(Bench& bench);
int test_fault_order(Bench& bench);
int test_cut_close(Bench& bench);

void add_feature_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["fault_log"] = test_fault_log;
  tests["register_rules"] = test_register_rules;
  tests["quota_cap"] = test_quota_cap;
  tests["reset_repeat"] = test_reset_repeat;
  tests["record_last"] = test_record_last;
  tests["fault_order"] = test_fault_order;
  tests["cut_close"] = test_cut_close;
}

}  // namespace tb
