#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "context_watch.h"
#include "options.h"
#include "scenario_util.h"
#include "spt_model.h"

namespace tb {

namespace {

constexpr uint64_t kWatchPeriod = 256;
constexpr uint64_t kSettleCycles = 10000;
constexpr uint32_t kTotalContexts = 128;
constexpr uint32_t kQuotaReset = 32;
constexpr uint32_t kQuotaChanged = 64;
constexpr uint32_t kLendLimitReset = 512;
constexpr int kProbeElements = 64;

// refills at which an enabled tenant was not contending, from the scheduler checker
struct IdleRefill {
  uint64_t cycle;
  uint32_t reasons;
};

std::vector<IdleRefill> idle_refills;
const Bench* refill_bench = nullptr;

uint32_t tenant_reasons(uint32_t reasons, int tenant) { return (reasons >> (4 * tenant)) & 0xFu; }

struct TenantConfig {
  int weight;
  uint32_t quota;
  int clip;
  int threshold;
  uint32_t cap;
};

JobSpec at_snr(JobSpec spec, double snr_db) {
  spec.desc.nvar = noise_code(snr_db);
  spec.channel.snr_db = snr_db;
  return spec;
}

void apply(Bench& bench, int tenant, const TenantConfig& config) {
  bench.configure(tenant, config.weight, int(config.quota), config.clip, config.threshold, config.cap);
}

spt::Cplx code_pair(uint32_t word) { return spt::Cplx{int16_t(word & 0xFFFF), int16_t(word >> 16)}; }

spt::ElementResult search(const spt::SlotRecord& slot, const std::array<spt::Cplx, spt::kMaxLayers>& ybar) {
  spt::LoadRecord load;
  load.slot = slot;
  load.ybar = ybar;
  return spt::search_element(spt::parse_load(spt::pack_load(load)));
}

// Elements of a job whose predicted output (LLRs, exhausted flag or node count) differs between two
// snapshots. The job data go through the model's own qr and rotation, or the front-end records.
uint64_t elements_changed(const Job& job, bool reduced, const Snapshot& first, const Snapshot& second) {
  const Descriptor& desc = job.spec.desc;
  spt::Descriptor model = model_descriptor(desc);
  spt::JobConst constants[2] = {spt::job_constants(model, first.clip, first.threshold, first.cap),
                                spt::job_constants(model, second.clip, second.threshold, second.cap)};
  int layers = int(desc.layers);
  uint32_t group = desc.group;
  uint64_t changed = 0;
  size_t beat = 0;
  for (uint32_t first_element = 0, index = 0; first_element < desc.elems; first_element += group, ++index) {
    uint32_t count = std::min(group, desc.elems - first_element);
    spt::SlotRecord slots[2];
    std::vector<std::array<spt::Cplx, spt::kMaxLayers>> vectors;
    if (reduced) {
      const Words8& header = job.frontend_beats[beat];
      std::array<int, spt::kMaxLayers> perm{};
      for (int k = 0; k < layers; ++k) perm[size_t(k)] = int((header[0] >> (3 * k)) & 7u);
      uint64_t variance = header[1] & 0x0FFFFFFFu;
      std::array<std::array<spt::Cplx, spt::kMaxLayers>, spt::kMaxLayers> r{};
      for (int k = 0; k < layers; ++k) {
        for (int m = k; m < layers; ++m) {
          spt::Cplx code = code_pair(job.frontend_beats[beat + 1 + size_t(k)][size_t(m)]);
          r[size_t(k)][size_t(m)] = spt::Cplx{code.re * 16, m == k ? 0 : code.im * 16};
        }
      }
      for (int which = 0; which < 2; ++which) slots[which] = spt::slot_record(constants[which], 0, perm, r, variance);
      beat += 1 + size_t(layers);
      for (uint32_t element = 0; element < count; ++element, ++beat) {
        std::array<spt::Cplx, spt::kMaxLayers> ybar{};
        for (int k = 0; k < layers; ++k) {
          spt::Cplx code = code_pair(job.frontend_beats[beat][size_t(k)]);
          ybar[size_t(k)] = spt::Cplx{code.re * 16, code.im * 16};
        }
        vectors.push_back(ybar);
      }
    } else {
      spt::Channel h{};
      const auto& channel = job.data.channel[index];
      for (int column = 0; column < layers; ++column) {
        for (int row = 0; row < spt::kPorts; ++row) {
          const Cplx16& entry = channel[size_t(column) * spt::kPorts + size_t(row)];
          h[size_t(row)][size_t(column)] = spt::Cplx{entry[0], entry[1]};
        }
      }
      spt::QrdResult qr = spt::qrd_group(h, layers, constants[0].sigma);
      for (int which = 0; which < 2; ++which) slots[which] = spt::slot_record(constants[which], 0, qr);
      for (uint32_t element = first_element; element < first_element + count; ++element) {
        spt::Received y{};
        for (int port = 0; port < spt::kPorts; ++port) {
          const Cplx16& sample = job.data.received[element][size_t(port)];
          y[size_t(port)] = spt::Cplx{sample[0], sample[1]};
        }
        vectors.push_back(spt::rotate(qr, y));
      }
    }
    for (const auto& ybar : vectors) {
      spt::ElementResult a = search(slots[0], ybar);
      spt::ElementResult b = search(slots[1], ybar);
      changed += a.llr != b.llr || a.exhausted != b.exhausted || a.nodes != b.nodes;
    }
  }
  return changed;
}

// engine cycles as the scheduler charges them between two NODES samples
struct ShareWindows {
  std::array<int, kTenants> weight{};
  std::array<uint64_t, kTenants> overhead{};
  std::array<uint64_t, kTenants> charged{};
  size_t windows = 0;
  double worst = 1e9;
  int worst_tenant = -1;
  uint64_t worst_cycle = 0;

  uint64_t charge(const CounterSample& first, const CounterSample& last, int tenant) const {
    size_t t = size_t(tenant);
    uint64_t nodes = uint32_t(last.nodes[t] - first.nodes[t]);
    return nodes + (last.elements[t] - first.elements[t]) * overhead[t];
  }

  // windows in which a refill found a tenant not contending are not backlogged, and are only counted
  bool backlogged_only = true;
  size_t spoiled = 0;
  std::array<std::array<size_t, 4>, kTenants> spoiled_by{};

  void measure(const std::vector<CounterSample>& samples, uint64_t start, uint64_t stop, uint64_t length) {
    for (size_t first = 0; first < samples.size(); ++first) {
      if (samples[first].cycle < start) continue;
      size_t last = first;
      while (last < samples.size() && samples[last].cycle < samples[first].cycle + length) ++last;
      if (last >= samples.size() || samples[last].cycle > stop) break;
      uint32_t idle = 0;
      for (const auto& refill : idle_refills) {
        if (refill.cycle >= samples[first].cycle && refill.cycle < samples[last].cycle) idle |= refill.reasons;
      }
      if (idle && backlogged_only) {
        ++spoiled;
        for (int tenant = 0; tenant < kTenants; ++tenant) {
          for (int reason = 0; reason < 4; ++reason) {
            if ((tenant_reasons(idle, tenant) >> reason) & 1u) ++spoiled_by[size_t(tenant)][size_t(reason)];
          }
        }
        continue;
      }
      ++windows;
      uint64_t all = 0;
      int weights = 0;
      for (int tenant = 0; tenant < kTenants; ++tenant) {
        all += charge(samples[first], samples[last], tenant);
        weights += weight[size_t(tenant)];
      }
      for (int tenant = 0; tenant < kTenants; ++tenant) {
        uint64_t spent = charge(samples[first], samples[last], tenant);
        charged[size_t(tenant)] += spent;
        double share = all ? double(spent) / double(all) : 0.0;
        double ratio = share * double(weights) / double(weight[size_t(tenant)]);
        if (ratio < worst) {
          worst = ratio;
          worst_tenant = tenant;
          worst_cycle = samples[first].cycle;
        }
      }
    }
  }
};

}  // namespace

// one tenant reset mid-job while three run, then given a new weight, quota, clip, threshold and cap
int test_tenant_reconfig(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 0xF;
  const int victim = 1;
  const TenantConfig initial{1, kQuotaReset, opt.clip, opt.threshold, 0xFFFFF};
  // the victim's entry of --quotas is its quota after the reconfiguration
  const uint32_t new_quota = victim < int(opt.quotas.size()) ? uint32_t(opt.quotas[size_t(victim)]) : kQuotaChanged;
  const TenantConfig changed{3, new_quota, 40, 127, 2000};
  ContextWatch watch(bench, kWatchPeriod);
  idle_refills.clear();
  refill_bench = &bench;

  for (int tenant = 0; tenant < kTenants; ++tenant) {
    apply(bench, tenant, initial);
    watch.set_limit(tenant, initial.quota);
  }
  bench.set_enables(mask);
  bench.axil_settle();
  bench.set_checking(true);

  // at a third of the victim's new weight the others outlast its new jobs with half as many
  JobSpec spec = base_spec(opt, 64);
  int others_jobs = opt.jobs / 2 + 2;
  for (int job = 0; job < others_jobs; ++job) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (tenant != victim || job < 2) bench.add_job(tenant, spec);
    }
  }
  uint64_t half = uint64_t(spec.desc.elems) / 2;
  watch.run_until([&] { return bench.stats(victim).elements >= half; }, opt.max_cycles,
                  "the victim's first job half out");
  for (int cycle = int(bench.gen().below(8)); cycle > 0; --cycle) bench.step();

  // while the victim is disabled after its reset, the others may borrow its 32 contexts
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (tenant != victim) watch.set_limit(tenant, 2 * kQuotaReset);
  }
  uint64_t before = bench.stats(victim).elements;
  bench.reset_tenant(victim, false);
  bench.axil_settle();
  bench.expect_read(reg::page(victim) + reg::ctx_held, 0, "CTX_HELD after the tenant reset");
  bench.axil_settle();
  std::printf("tenant %d reset at output element %llu of its first job, %llu of its elements out before\n",
              victim, (unsigned long long)before, (unsigned long long)before);

  apply(bench, victim, changed);
  watch.set_limit(victim, changed.quota);
  bench.set_enables(mask);
  bench.axil_settle();
  uint64_t reenabled = bench.now();
  uint64_t victim_before = bench.stats(victim).elements;
  uint64_t exhausted_before = bench.stats(victim).exhausted;
  // a short 0 dB job with the largest list and K, where the clip, the threshold and the cap each
  // change the result, then jobs like the others'
  JobSpec probing = at_snr(spec, 0.0);
  probing.desc.elems = uint32_t(kProbeElements);
  probing.desc.list = 16;
  probing.desc.sparse = 16;
  probing.desc.budget = 2 * changed.cap;
  size_t first_new = bench.jobs(victim).size();
  bench.add_job(victim, probing);
  for (int job = 1; job < opt.jobs; ++job) bench.add_job(victim, spec);

  // borrowed contexts drain once the victim is enabled again, and the old quota holds afterwards
  watch.run_until([&] { return bench.now() >= reenabled + kSettleCycles; }, opt.max_cycles,
                  "the others' borrowed contexts to drain");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (tenant != victim) watch.set_limit(tenant, initial.quota);
  }
  watch.clear();
  watch.run_until([&] { return bench.tenant_idle(victim); }, opt.max_cycles, "the victim's new jobs");
  watch.print("after the reconfiguration");
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("tenant reset and reconfiguration while three tenants run");
  refill_bench = nullptr;

  // share windows while all four are backlogged with the victim's new jobs in flight
  ShareWindows share;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    share.weight[size_t(tenant)] = tenant == victim ? changed.weight : initial.weight;
    share.overhead[size_t(tenant)] = element_overhead(spec.desc);
  }

  // The probing job's slowest element holds the victim's oldest reorder entry while the elements
  // behind it finish and take the other 255, and a tenant without a free reorder entry is not
  // contending, so the windows start once that job has left.
  const Job& probe = *bench.jobs(victim)[first_new];
  if (!probe.last_out_cycle) bench.fail("the victim's probing job never completed at the output");
  uint64_t start = std::max(reenabled + kSettleCycles, probe.last_out_cycle);
  std::printf("tenant %d: probing job out by cycle %llu, share windows from cycle %llu\n", victim,
              (unsigned long long)probe.last_out_cycle, (unsigned long long)start);
  uint64_t stop = ~uint64_t(0);
  for (int tenant = 0; tenant < kTenants; ++tenant) stop = std::min(stop, bench.sources_done_cycle(tenant));
  ShareWindows every = share;
  every.backlogged_only = false;
  every.measure(bench.samples(), start, stop, opt.window);
  share.measure(bench.samples(), start, stop, opt.window);
  uint64_t victim_elements = bench.stats(victim).elements - victim_before;
  uint64_t victim_exhausted = bench.stats(victim).exhausted - exhausted_before;
  std::printf("tenant %d after the reset: weight %d, quota %u, clip %d, threshold %d, cap %u; %llu elements, "
              "%llu exhausted at the cap\n",
              victim, changed.weight, changed.quota, changed.clip, changed.threshold, changed.cap,
              (unsigned long long)victim_elements, (unsigned long long)victim_exhausted);
  uint64_t all = 0;
  for (uint64_t spent : share.charged) all += spent;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    std::printf("tenant %d: weight %d, %.1f%% of the engine cycles over the windows\n", tenant,
                share.weight[size_t(tenant)], all ? 100.0 * double(share.charged[size_t(tenant)]) / double(all) : 0.0);
  }
  static const char* const reason_names[] = {"no head element", "no free reorder entry", "no context available",
                                              "every engine context held"};
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    for (int reason = 0; reason < 4; ++reason) {
      if (share.spoiled_by[size_t(tenant)][size_t(reason)]) {
        std::printf("tenant %d not contending at a refill (%s) in %zu windows\n", tenant, reason_names[reason],
                    share.spoiled_by[size_t(tenant)][size_t(reason)]);
      }
    }
  }
  std::printf("every window of %llu cycles from cycle %llu to %llu: %zu, worst %.3f of the weighted share (tenant "
              "%d, window from cycle %llu)\n",
              (unsigned long long)opt.window, (unsigned long long)start, (unsigned long long)stop, every.windows,
              every.windows ? every.worst : 0.0, every.worst_tenant, (unsigned long long)every.worst_cycle);
  std::printf("backlogged windows, with every tenant contending at every refill: %zu of %zu, worst %.3f of the "
              "weighted share (tenant %d, window from cycle %llu)\n",
              share.windows, share.windows + share.spoiled, share.windows ? share.worst : 0.0, share.worst_tenant,
              (unsigned long long)share.worst_cycle);

  if (!share.windows) {
    bench.fail("no complete " + std::to_string(opt.window) + "-cycle window with all four tenants backlogged");
  } else if (opt.require_share > 0 && share.worst < opt.require_share) {
    bench.fail("tenant " + std::to_string(share.worst_tenant) + " got " + std::to_string(share.worst) +
               " of its weighted engine share in the window from cycle " + std::to_string(share.worst_cycle));
  }
  // each new value alone must change the model's prediction, or the comparison could not tell it apart
  const Snapshot updated{changed.clip, changed.threshold, changed.cap};
  struct Revert {
    const char* name;
    Snapshot snapshot;
  };
  const Revert reverts[] = {{"clip", {initial.clip, changed.threshold, changed.cap}},
                            {"threshold", {changed.clip, initial.threshold, changed.cap}},
                            {"budget cap", {changed.clip, changed.threshold, initial.cap}}};
  for (const auto& revert : reverts) {
    uint64_t differing = 0;
    uint64_t checked = 0;
    const auto& jobs = bench.jobs(victim);
    for (size_t index = first_new; index < jobs.size(); ++index) {
      differing += elements_changed(*jobs[index], bench.reduced(), updated, revert.snapshot);
      checked += jobs[index]->spec.desc.elems;
    }
    std::printf("old %s with the other new values: %llu of %llu elements of tenant %d predicted differently\n",
                revert.name, (unsigned long long)differing, (unsigned long long)checked, victim);
    if (!differing) {
      bench.fail(std::string("the new ") + revert.name + " changes no prediction, so the run cannot show it is used");
    }
  }

  if (!victim_elements) bench.fail("no element of the reconfigured tenant came out");
  if (!victim_exhausted) bench.fail("no element of the reconfigured tenant ran into its new budget cap");
  if (watch.peak(victim) <= initial.quota) {
    bench.fail("the reconfigured tenant never held more than its old quota of " + std::to_string(initial.quota) +
               " contexts");
  }
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!watch.reads(tenant)) bench.fail("CTX_HELD of tenant " + std::to_string(tenant) + " was never read");
  }
  return bench.errors();
}

// two tenants enabled and two disabled, so the disabled tenants' quotas form the lendable pool
int test_lending(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 0x3;
  const int borrower = 0;
  const int owner = 1;
  const uint32_t quotas[kTenants] = {16, 48, kQuotaReset, kQuotaReset};
  const uint32_t pool = kTotalContexts - quotas[borrower] - quotas[owner];
  ContextWatch watch(bench, kWatchPeriod);

  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if ((mask >> tenant) & 1u) bench.configure(tenant, 1, int(quotas[tenant]), opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
  bench.expect_read(reg::lend_limit, kLendLimitReset, "LEND_LIMIT");
  bench.axil_settle();

  // the borrower's elements fit the lending limit, the owner's are one above it
  JobSpec lendable = at_snr(base_spec(opt, 64), 0.0);
  lendable.desc.budget = kLendLimitReset;
  JobSpec too_large = lendable;
  too_large.desc.budget = kLendLimitReset + 1;
  for (int job = 0; job < opt.jobs; ++job) {
    bench.add_job(borrower, lendable);
    bench.add_job(owner, too_large);
  }
  watch.set_limit(borrower, quotas[borrower] + pool);
  watch.set_limit(owner, quotas[owner]);
  watch.set_limit(2, 0);
  watch.set_limit(3, 0);
  watch.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "the borrower's and the owner's jobs");
  watch.print("lendable pool of " + std::to_string(pool) + " contexts");
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("lending to a tenant within the lending limit");

  std::printf("tenant %d quota %u, peak %u of at most %u; tenant %d quota %u, peak %u\n", borrower, quotas[borrower],
              watch.peak(borrower), quotas[borrower] + pool, owner, quotas[owner], watch.peak(owner));
  if (watch.peak(borrower) <= quotas[borrower]) {
    bench.fail("the borrower never held more than its quota, so no context was lent");
  }
  if (watch.peak(borrower) < quotas[borrower] + pool) {
    bench.fail("the borrower never held its quota plus the whole pool");
  }
  if (watch.peak(owner) < quotas[owner]) bench.fail("the owner never held its whole quota");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!watch.reads(tenant)) bench.fail("CTX_HELD of tenant " + std::to_string(tenant) + " was never read");
  }
  return bench.errors();
}

}  // namespace tb

extern "C" void spt_sched_refill_idle(int reasons) {
  if (!tb::refill_bench) return;
  tb::idle_refills.push_back(tb::IdleRefill{tb::refill_bench->now(), uint32_t(reasons)});
}
