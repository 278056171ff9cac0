#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "context_watch.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr uint32_t kLargeBudget = 65536;
constexpr uint32_t kLendLimitReset = 512;
constexpr int kLenderElements = 128;
constexpr int kProbeElements = 64;
constexpr double kLowSnrDb = 0.0;
constexpr uint64_t kSettleCycles = 10000;
constexpr uint32_t kQuota = 32;
constexpr uint64_t kWatchPeriod = 256;

JobSpec low_snr(JobSpec spec) {
  spec.desc.nvar = noise_code(kLowSnrDb);
  spec.channel.snr_db = kLowSnrDb;
  return spec;
}

void enable_tenants(Bench& bench, uint32_t mask) {
  const Options& opt = bench.options();
  if (opt.quantum >= 0) bench.write(reg::quantum, uint32_t(opt.quantum));
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if ((mask >> tenant) & 1u) bench.configure(tenant, weight_for(opt, tenant), 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
}

// front-end grants and charges reported by the share checkers of the qr and the rotation
constexpr int kUnitQrd = 0;
constexpr int kUnitRotation = 1;
constexpr int kUnitIngress = 2;
constexpr int kKindGrant = 0;
constexpr int kKindCharge = 1;
constexpr int kKindRelease = 2;
constexpr int kKindRefill = 3;

struct FrontendEvent {
  uint64_t cycle;
  int unit;
  int kind;
  int tenant;
  int ready;
  int cycles;
};

std::vector<FrontendEvent> frontend_events;
const Bench* frontend_bench = nullptr;

// counter windows

struct Span {
  uint64_t start = 0;
  uint64_t stop = 0;
};

// from the last tenant's first output, after the pipelines fill, to the first tenant whose input ends
Span busy_span(Bench& bench, uint32_t mask) {
  Span span{0, ~uint64_t(0)};
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!bit_of(mask, tenant)) continue;
    span.start = std::max(span.start, bench.stats(tenant).first_out + kSettleCycles);
    span.stop = std::min(span.stop, bench.sources_done_cycle(tenant));
  }
  return span;
}

struct Totals {
  uint64_t cycles = 0;
  std::array<uint64_t, kTenants> elements{};
  std::array<uint64_t, kTenants> nodes{};
};

Totals difference(const CounterSample& first, const CounterSample& last) {
  Totals totals;
  totals.cycles = last.cycle - first.cycle;
  for (size_t tenant = 0; tenant < size_t(kTenants); ++tenant) {
    totals.elements[tenant] = last.elements[tenant] - first.elements[tenant];
    totals.nodes[tenant] = uint32_t(last.nodes[tenant] - first.nodes[tenant]);
  }
  return totals;
}

Totals whole_span(Bench& bench, const Span& span) {
  const CounterSample* first = nullptr;
  const CounterSample* last = nullptr;
  for (const auto& sample : bench.samples()) {
    if (sample.cycle < span.start || sample.cycle > span.stop) continue;
    if (!first) first = &sample;
    last = &sample;
  }
  if (!first || first == last) return Totals();
  return difference(*first, *last);
}

// every window of the given length that starts on a sample inside the span
template <typename Visit>
size_t each_window(Bench& bench, const Span& span, uint64_t length, Visit visit) {
  const auto& samples = bench.samples();
  size_t windows = 0;
  for (size_t first = 0; first < samples.size(); ++first) {
    if (samples[first].cycle < span.start) continue;
    size_t last = first;
    while (last < samples.size() && samples[last].cycle < samples[first].cycle + length) ++last;
    if (last >= samples.size() || samples[last].cycle > span.stop) break;
    ++windows;
    visit(samples[first].cycle, difference(samples[first], samples[last]));
  }
  return windows;
}

// engine cycles as the scheduler charges them, nodes plus the overhead of every element
struct ShareRecord {
  std::array<uint64_t, kTenants> overhead{};
  size_t windows = 0;
  double worst = 1e9;
  int worst_tenant = -1;
  uint64_t worst_cycle = 0;

  uint64_t charged(const Totals& totals, int tenant) const {
    return totals.nodes[size_t(tenant)] + totals.elements[size_t(tenant)] * overhead[size_t(tenant)];
  }

  void add(const Options& opt, uint32_t mask, uint64_t cycle, const Totals& totals) {
    double weights = 0;
    uint64_t all = 0;
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (!bit_of(mask, tenant)) continue;
      weights += weight_for(opt, tenant);
      all += charged(totals, tenant);
    }
    ++windows;
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (!bit_of(mask, tenant)) continue;
      double share = all ? double(charged(totals, tenant)) / double(all) : 0.0;
      double ratio = share / (weight_for(opt, tenant) / weights);
      if (ratio < worst) {
        worst = ratio;
        worst_tenant = tenant;
        worst_cycle = cycle;
      }
    }
  }
};

void print_share(const char* label, const ShareRecord& record, uint64_t length) {
  if (!record.windows) {
    std::printf("%s: no complete %llu-cycle window\n", label, (unsigned long long)length);
    return;
  }
  std::printf("%s: %zu windows of %llu cycles, worst engine-cycle share %.3f of the weighted share "
              "(tenant %d, window from cycle %llu)\n",
              label, record.windows, (unsigned long long)length, record.worst, record.worst_tenant,
              (unsigned long long)record.worst_cycle);
}

double mean_of(const std::vector<double>& values) {
  double sum = 0;
  for (double value : values) sum += value;
  return values.empty() ? 0.0 : sum / double(values.size());
}

}  // namespace

// four tenants at the throughput condition, tenant 1 first at a large budget and then at the condition's
int test_charge_spent(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 0xF;
  const int large = 1;
  enable_tenants(bench, mask);
  bench.set_checking(true);

  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      JobSpec spec = base_spec(opt, 64);
      if (tenant == large) spec.desc.budget = kLargeBudget;
      bench.add_job(tenant, spec);
    }
  }
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < kTenants; ++tenant) bench.add_job(tenant, base_spec(opt, 64));
  }
  finish(bench, "four tenants, tenant 1 at budget " + std::to_string(kLargeBudget) + " then " +
                    std::to_string(opt.budget));

  // the switch is the last output of tenant 1's last large-budget job
  auto& jobs = bench.jobs(large);
  uint64_t switch_cycle = jobs[size_t(opt.jobs - 1)]->last_out_cycle;
  Span span = busy_span(bench, mask);
  ShareRecord before, across, after;
  uint64_t overhead = element_overhead(base_spec(opt, 64).desc);
  for (ShareRecord* record : {&before, &across, &after}) record->overhead.fill(overhead);
  each_window(bench, span, opt.window, [&](uint64_t start, const Totals& totals) {
    if (start + opt.window <= switch_cycle) {
      before.add(opt, mask, start, totals);
    } else if (start >= switch_cycle) {
      after.add(opt, mask, start, totals);
    } else {
      across.add(opt, mask, start, totals);
    }
  });
  Totals overall = whole_span(bench, span);
  std::printf("budget switch of tenant %d at cycle %llu, measured span %llu to %llu\n", large,
              (unsigned long long)switch_cycle, (unsigned long long)span.start, (unsigned long long)span.stop);
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    uint64_t elements = overall.elements[size_t(tenant)];
    std::printf("tenant %d: %llu elements, mean nodes %.1f over the span\n", tenant, (unsigned long long)elements,
                elements ? double(overall.nodes[size_t(tenant)]) / double(elements) : 0.0);
  }
  print_share("large budget", before, opt.window);
  print_share("across the switch", across, opt.window);
  print_share("after the switch", after, opt.window);

  if (!before.windows || !after.windows) {
    bench.fail("a complete window on each side of the budget switch is needed to measure the shares");
  }
  for (const ShareRecord* record : {&before, &across, &after}) {
    if (record->windows && record->worst < opt.require_share) {
      bench.fail("tenant " + std::to_string(record->worst_tenant) + " got " + std::to_string(record->worst) +
                 " of its weighted engine share in the window from cycle " + std::to_string(record->worst_cycle));
    }
  }
  return bench.errors();
}

// tenants 1 to 3 enabled and idle while tenant 0 runs elements within the lending limit
int test_no_lending(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 0xF;
  const int lender = 0;
  const int probe = 1;
  JobSpec probe_spec = base_spec(opt, 64);
  probe_spec.desc.elems = kProbeElements;
  probe_spec.desc.group = uint32_t(std::min(opt.group, kProbeElements));

  // the probe job with tenant 0 idle
  enable_tenants(bench, mask);
  bench.gen().rng().seed(opt.seed + 1);
  bench.add_job(probe, probe_spec);
  bench.run_until([&] { return bench.tenant_idle(probe); }, opt.max_cycles, "the probe job with tenant 0 idle");
  double idle = mean_of(bench.stats(probe).latencies);
  bench.report("probe job, tenant 0 idle");

  // the same job while tenant 0 spends its budget on every element
  bench.hold_reset(4);
  bench.run_until([&] { return !bench.in_reset(); }, 100, "reset release");
  bench.clear_stats();
  enable_tenants(bench, mask);
  bench.set_checking(true);
  ContextWatch watch(bench, kWatchPeriod);
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    watch.set_limit(tenant, tenant == lender || tenant == probe ? kQuota : 0);
  }
  JobSpec lender_spec = low_snr(base_spec(opt, 64));
  lender_spec.desc.elems = kLenderElements;
  lender_spec.desc.budget = kLendLimitReset;
  Job& lender_job = bench.add_job(lender, lender_spec);
  Job* lent = &lender_job;
  bool reduced = bench.reduced();
  watch.run_until(
      [lent, reduced] {
        if (reduced) return lent->closed[size_t(Stream::frontend)];
        return lent->closed[size_t(Stream::antenna)] && lent->closed[size_t(Stream::channel)];
      },
      opt.max_cycles, "tenant 0's input");
  uint64_t probe_start = bench.now();
  if (bench.stats(lender).elements >= uint64_t(kLenderElements)) {
    bench.fail("tenant 0's elements were all out before the probe job started");
  }
  bench.gen().rng().seed(opt.seed + 1);
  bench.add_job(probe, probe_spec);
  watch.run_until([&] { return bench.tenant_idle(probe); }, opt.max_cycles, "the probe job beside tenant 0");
  double busy = mean_of(bench.stats(probe).latencies);
  uint64_t lender_left = uint64_t(kLenderElements) - bench.stats(lender).elements;
  finish(bench, "probe job beside tenant 0");

  // peak node rate of tenant 0 while the others were enabled
  uint32_t peak = 0;
  const auto& samples = bench.samples();
  for (size_t index = 1; index < samples.size(); ++index) {
    uint64_t cycles = samples[index].cycle - samples[index - 1].cycle;
    uint32_t nodes = samples[index].nodes[size_t(lender)] - samples[index - 1].nodes[size_t(lender)];
    if (cycles) peak = std::max(peak, uint32_t(uint64_t(nodes) * 1000 / cycles));
  }
  std::printf("tenant 0: %llu elements at budget %u, %llu exhausted, %llu not yet sent when the probe job ended\n",
              (unsigned long long)bench.stats(lender).elements, kLendLimitReset,
              (unsigned long long)bench.stats(lender).exhausted, (unsigned long long)lender_left);
  watch.print("contexts held beside tenant 0");
  std::printf("tenant 0 peak node rate %u per 1000 cycles, CTX_HELD at its quota of %u in %llu of %llu reads\n",
              peak, kQuota, (unsigned long long)watch.reads_at(lender, kQuota),
              (unsigned long long)watch.reads(lender));
  double ratio = idle > 0 ? busy / idle : 0.0;
  std::printf("probe job latency %.0f cycles with tenant 0 idle, %.0f beside tenant 0 (from cycle %llu), "
              "ratio %.3f\n",
              idle, busy, (unsigned long long)probe_start, ratio);

  if (!bench.stats(lender).exhausted) bench.fail("no element of tenant 0 spent its budget");
  if (watch.peak(lender) != kQuota) {
    bench.fail("tenant 0 held at most " + std::to_string(watch.peak(lender)) + " contexts, never its quota of " +
               std::to_string(kQuota));
  }
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!watch.reads(tenant)) bench.fail("CTX_HELD of tenant " + std::to_string(tenant) + " was never read");
  }
  if (lender_left == 0) bench.fail("tenant 0 had finished before the probe job did, so nothing overlapped");
  if (idle <= 0 || busy <= 0) bench.fail("a probe job latency was not measured");
  if (opt.require_latency > 0 && ratio > opt.require_latency) {
    bench.fail("probe job latency ratio " + std::to_string(ratio) + " above " + std::to_string(opt.require_latency));
  }
  return bench.errors();
}

// tenant 0 alone, first with elements that spend their budget, then at the condition itself
int test_lone_tenant(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 1;
  enable_tenants(bench, mask);
  bench.set_checking(true);

  struct Phase {
    const char* name;
    bool exhausting;
    double rate = 0;
  };
  Phase phases[] = {{"budget-exhausting elements", true}, {"throughput condition", false}};
  for (auto& phase : phases) {
    bench.clear_stats();
    for (int job = 0; job < opt.jobs; ++job) {
      JobSpec spec = base_spec(opt, 64);
      bench.add_job(0, phase.exhausting ? low_snr(spec) : spec);
    }
    bench.run_until([&] { return bench.tenant_idle(0); }, opt.max_cycles, phase.name);
    bench.report(std::string("tenant 0 alone, ") + phase.name);
    Span span = busy_span(bench, mask);
    Totals totals = whole_span(bench, span);
    if (totals.cycles < 10 * opt.sample_period) {
      bench.fail(std::string(phase.name) + ": measured span of " + std::to_string(totals.cycles) +
                 " cycles is too short");
      continue;
    }
    const auto& stats = bench.stats(0);
    phase.rate = double(totals.elements[0]) / double(totals.cycles) * kClockHz;
    double utilization = double(totals.nodes[0]) / (double(kEngines) * double(totals.cycles));
    std::printf("%s: %.4g elements/s over %llu cycles, engine utilization %.1f%%, mean nodes %.1f, "
                "%llu of %llu exhausted\n",
                phase.name, phase.rate, (unsigned long long)totals.cycles, 100.0 * utilization,
                totals.elements[0] ? double(totals.nodes[0]) / double(totals.elements[0]) : 0.0,
                (unsigned long long)stats.exhausted, (unsigned long long)stats.elements);
    if (phase.exhausting && stats.exhausted * 2 < stats.elements) {
      bench.fail("fewer than half of the low-SNR elements spent their budget");
    }
  }
  finish(bench, "tenant 0 alone");
  if (opt.require_rate > 0 && phases[1].rate < opt.require_rate) {
    bench.fail("lone tenant rate " + std::to_string(phases[1].rate) + " below " + std::to_string(opt.require_rate));
  }
  return bench.errors();
}

// two tenants with the front end as the busy unit, a 4-layer and an 8-layer one unless --shapes
// gives each tenant's layers and group size
int test_frontend_share(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 3;
  struct Shape {
    int layers;
    int group;
    int jobs;
  };
  Shape shapes[] = {{4, 32, opt.jobs}, {8, 96, (opt.jobs + 1) / 2}};
  if (!opt.shapes.empty() && opt.shapes.size() != 2) bench.fail("--shapes needs one layers:group pair a tenant");
  for (size_t tenant = 0; tenant < opt.shapes.size() && tenant < 2; ++tenant) {
    const std::string& pair = opt.shapes[tenant];
    size_t colon = pair.find(':');
    if (colon == std::string::npos) {
      bench.fail("bad shape " + pair);
      continue;
    }
    shapes[tenant].layers = std::stoi(pair.substr(0, colon));
    shapes[tenant].group = std::stoi(pair.substr(colon + 1));
  }
  bool judged[2] = {opt.judge.empty(), opt.judge.empty()};
  for (const auto& unit : opt.judge) {
    if (unit == "qr") judged[kUnitQrd] = true;
    else if (unit == "rotation") judged[kUnitRotation] = true;
    else bench.fail("--judge takes qr and rotation, not " + unit);
  }
  if (bench.errors()) return bench.errors();
  frontend_events.clear();
  frontend_bench = &bench;
  enable_tenants(bench, mask);
  bench.set_checking(true);

  JobSpec specs[2];
  for (int tenant = 0; tenant < 2; ++tenant) {
    const Shape& shape = shapes[tenant];
    JobSpec& spec = specs[tenant];
    spec = base_spec(opt, 64);
    spec.desc.layers = uint32_t(shape.layers);
    spec.desc.group = uint32_t(shape.group);
    spec.desc.qam = qam_field(opt.qam, shape.layers, 64);
    spec.desc.elems = uint32_t((opt.elems + shape.group - 1) / shape.group * shape.group);
  }
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < 2; ++tenant) {
      if (job < shapes[tenant].jobs) bench.add_job(tenant, specs[tenant]);
    }
  }
  finish(bench, "4-layer and 8-layer tenants");
  frontend_bench = nullptr;

  // The rotation charges an element max(4, n) cycles and a release entry one. A tenant is ready at a
  // rotation grant or refill when it has an accepted element not yet granted, a complete Q buffer and
  // a vector credit. Its head may show that element a cycle later than it is accepted.
  std::array<int64_t, 2> waiting{};
  std::array<uint64_t, 2> head_missing{};
  std::array<uint64_t, 2> passed_over{};
  for (auto& event : frontend_events) {
    if (event.tenant > 1) continue;
    if (event.unit == kUnitIngress) {
      waiting[size_t(event.tenant)] += event.cycles;
      continue;
    }
    if (event.unit != kUnitRotation) continue;
    uint32_t bits = uint32_t(event.ready);
    int ready = 0;
    for (int tenant = 0; tenant < 2; ++tenant) {
      bool accepted = waiting[size_t(tenant)] > 0;
      bool complete = (bits >> (4 + tenant)) & 1u;
      bool credited = (bits >> (8 + tenant)) & 1u;
      bool head = (bits >> tenant) & 1u;
      if (accepted && complete && credited) {
        ready |= 1 << tenant;
        if (!head && event.kind != kKindRefill) ++head_missing[size_t(tenant)];
        if (tenant != event.tenant && event.kind == kKindGrant) ++passed_over[size_t(tenant)];
      }
    }
    event.ready = ready | int((bits >> 12) & 0xFu) << 4;
    if (event.kind == kKindGrant) --waiting[size_t(event.tenant)];
    event.cycles = event.kind == kKindRelease ? 1 : std::max(4, shapes[event.tenant].layers);
  }
  for (int tenant = 0; tenant < 2; ++tenant) {
    std::printf("rotation tenant %d: ready at %llu grants of the other tenant, with no element at its head at %llu "
                "grants\n",
                tenant, (unsigned long long)passed_over[size_t(tenant)], (unsigned long long)head_missing[size_t(tenant)]);
  }

  Span span = busy_span(bench, mask);
  Totals overall = whole_span(bench, span);
  if (overall.cycles) {
    double load = 0;
    for (int tenant = 0; tenant < 2; ++tenant) {
      double elements = double(overall.elements[size_t(tenant)]);
      load += elements * load_beats(shapes[tenant].layers);
      std::printf("tenant %d (%d layers, G = %d) over the span: %.4g elements/s\n", tenant, shapes[tenant].layers,
                  shapes[tenant].group, elements / double(overall.cycles) * kClockHz);
    }
    std::printf("span of %llu cycles: load bus busy %.1f%% (estimated, load_beats(n) beats an element)\n",
                (unsigned long long)overall.cycles, 100.0 * load / double(overall.cycles));
  }

  // Each unit shares its own cycles, so each is judged alone, in the windows in which both tenants
  // had their work ready and their downstream resource free at every refill of that unit.
  auto is_decision = [](const FrontendEvent& event) {
    return event.unit == kUnitQrd ? event.kind == kKindGrant : event.kind == kKindGrant || event.kind == kKindRelease;
  };
  auto is_service = [&](const FrontendEvent& event) {
    return event.unit == kUnitQrd ? event.kind == kKindCharge : is_decision(event);
  };
  for (int unit : {kUnitQrd, kUnitRotation}) {
    const char* name = unit == kUnitQrd ? "qr" : "rotation";
    std::array<double, 2> busy{};
    std::array<uint64_t, 2> grants{};
    std::array<uint64_t, 2> ready_at_refill{};
    std::array<std::array<uint64_t, 3>, 2> missing{};
    std::array<uint64_t, 2> busy_at_refill{};
    uint64_t decisions = 0;
    uint64_t both_ready = 0;
    uint64_t refills = 0;
    uint64_t both_at_refill = 0;
    for (const auto& event : frontend_events) {
      if (event.unit != unit || event.tenant > 1 || event.cycle < span.start || event.cycle > span.stop) continue;
      if (is_service(event)) busy[size_t(event.tenant)] += event.cycles;
      if (is_decision(event)) {
        ++decisions;
        ++grants[size_t(event.tenant)];
        both_ready += (event.ready & 3) == 3;
      }
      if (event.kind != kKindRefill) continue;
      ++refills;
      both_at_refill += (event.ready & 3) == 3;
      for (int tenant = 0; tenant < 2; ++tenant) {
        if (unit == kUnitQrd) busy_at_refill[size_t(tenant)] += (event.ready >> (16 + tenant)) & 1;
        if ((event.ready >> tenant) & 1) {
          ++ready_at_refill[size_t(tenant)];
        } else if (unit == kUnitQrd) {
          // the qr checker gives the matrix, the slot, the q buffer room and busy_i a nibble each
          for (int reason = 0; reason < 3; ++reason) {
            missing[size_t(tenant)][size_t(reason)] += !((event.ready >> (4 * (reason + 1) + tenant)) & 1);
          }
        }
      }
    }
    if (span.stop > span.start && span.stop != ~uint64_t(0)) {
      double length = double(span.stop - span.start);
      std::printf("%s over the span: busy %.1f%%, tenant 0 %.1f%% and tenant 1 %.1f%% of its cycles, %llu and %llu "
                  "grants, both tenants ready at %.1f%% of the grants\n",
                  name, 100.0 * (busy[0] + busy[1]) / length, 100.0 * busy[0] / std::max(1.0, busy[0] + busy[1]),
                  100.0 * busy[1] / std::max(1.0, busy[0] + busy[1]), (unsigned long long)grants[0],
                  (unsigned long long)grants[1], decisions ? 100.0 * double(both_ready) / double(decisions) : 0.0);
      std::printf("%s: %llu refills, both tenants ready at %llu, tenant 0 at %llu and tenant 1 at %llu\n", name,
                  (unsigned long long)refills, (unsigned long long)both_at_refill,
                  (unsigned long long)ready_at_refill[0], (unsigned long long)ready_at_refill[1]);
      if (unit == kUnitQrd) {
        for (int tenant = 0; tenant < 2; ++tenant) {
          std::printf("qr tenant %d: %.1f compute cycles a group, against the bound of %d; not ready at a refill for "
                      "want of a matrix %llu, an R slot %llu, a Q buffer %llu times; busy_i high at %llu refills\n",
                      tenant, grants[size_t(tenant)] ? busy[size_t(tenant)] / double(grants[size_t(tenant)]) : 0.0,
                      shapes[tenant].layers == 4 ? 200 : 640, (unsigned long long)missing[size_t(tenant)][0],
                      (unsigned long long)missing[size_t(tenant)][1], (unsigned long long)missing[size_t(tenant)][2],
                      (unsigned long long)busy_at_refill[size_t(tenant)]);
        }
      }
    }

    size_t windows = 0;
    size_t counted = 0;
    double worst = 1e9;
    int worst_tenant = -1;
    uint64_t worst_cycle = 0;
    for (const auto& sample : bench.samples()) {
      uint64_t start = sample.cycle;
      uint64_t stop = start + opt.window;
      if (start < span.start) continue;
      if (stop > span.stop) break;
      ++windows;
      std::array<double, 2> cycles{};
      bool backlogged = true;
      for (const auto& event : frontend_events) {
        if (event.unit != unit || event.tenant > 1 || event.cycle < start || event.cycle >= stop) continue;
        if (is_service(event)) cycles[size_t(event.tenant)] += event.cycles;
        if (event.kind == kKindRefill && (event.ready & 3) != 3) backlogged = false;
      }
      if (!backlogged || cycles[0] + cycles[1] <= 0) continue;
      ++counted;
      double weights = weight_for(opt, 0) + weight_for(opt, 1);
      for (int tenant = 0; tenant < 2; ++tenant) {
        double ratio = cycles[size_t(tenant)] / (cycles[0] + cycles[1]) / (weight_for(opt, tenant) / weights);
        if (ratio < worst) {
          worst = ratio;
          worst_tenant = tenant;
          worst_cycle = start;
        }
      }
    }
    if (!counted) {
      std::printf("%s share: %zu windows of %llu cycles, none with both tenants ready at every refill%s\n", name,
                  windows, (unsigned long long)opt.window, judged[unit] ? "" : ", not judged in this run");
      if (!judged[unit]) continue;
      bench.fail(std::string("no ") + std::to_string(opt.window) + "-cycle window in which both tenants were ready at " +
                 "every refill of the " + name + ", so its share is not judged");
      continue;
    }
    std::printf("%s share: %zu windows of %llu cycles, %zu with both tenants ready at every refill, worst %.3f of the "
                "weighted share (tenant %d, window from cycle %llu)%s\n",
                name, windows, (unsigned long long)opt.window, counted, worst, worst_tenant,
                (unsigned long long)worst_cycle, judged[unit] ? "" : ", not judged in this run");
    if (judged[unit] && opt.require_share > 0 && worst < opt.require_share) {
      bench.fail(std::string(name) + ": tenant " + std::to_string(worst_tenant) + " got " + std::to_string(worst) +
                 " of its weighted share of the " + name + " cycles in the window from cycle " +
                 std::to_string(worst_cycle));
    }
  }
  return bench.errors();
}

// the reviewed case of mixed layer counts at the throughput condition, judged by engine share
int test_mixed_layers(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = 3;
  const int layers[] = {8, opt.layers};
  const int groups[] = {96, opt.group};
  const int jobs[] = {(2 * opt.jobs + 2) / 3, opt.jobs};
  enable_tenants(bench, mask);
  bench.set_checking(true);

  JobSpec specs[2];
  for (int tenant = 0; tenant < 2; ++tenant) {
    JobSpec& spec = specs[tenant];
    spec = base_spec(opt, 64);
    spec.desc.layers = uint32_t(layers[tenant]);
    spec.desc.group = uint32_t(groups[tenant]);
    spec.desc.qam = qam_field(opt.qam, layers[tenant], 64);
    spec.desc.elems = uint32_t((opt.elems + groups[tenant] - 1) / groups[tenant] * groups[tenant]);
  }
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < 2; ++tenant) {
      if (job < jobs[tenant]) bench.add_job(tenant, specs[tenant]);
    }
  }
  finish(bench, "8-layer and 4-layer tenants");

  Span span = busy_span(bench, mask);
  ShareRecord record;
  for (int tenant = 0; tenant < 2; ++tenant) record.overhead[size_t(tenant)] = element_overhead(specs[tenant].desc);
  each_window(bench, span, opt.window,
              [&](uint64_t start, const Totals& totals) { record.add(opt, mask, start, totals); });
  Totals overall = whole_span(bench, span);
  uint64_t load = 0;
  uint64_t nodes = std::max<uint64_t>(1, overall.nodes[0] + overall.nodes[1]);
  uint64_t cycles = std::max<uint64_t>(1, record.charged(overall, 0) + record.charged(overall, 1));
  for (int tenant = 0; tenant < 2; ++tenant) {
    uint64_t elements = overall.elements[size_t(tenant)];
    load += elements * uint64_t(load_beats(layers[tenant]));
    std::printf("tenant %d (%d layers, G = %d): %.4g elements/s, mean nodes %.1f, overhead %llu, %.1f%% of the "
                "nodes and %.1f%% of the engine cycles over the span\n",
                tenant, layers[tenant], groups[tenant],
                overall.cycles ? double(elements) / double(overall.cycles) * kClockHz : 0.0,
                elements ? double(overall.nodes[size_t(tenant)]) / double(elements) : 0.0,
                (unsigned long long)record.overhead[size_t(tenant)],
                100.0 * double(overall.nodes[size_t(tenant)]) / double(nodes),
                100.0 * double(record.charged(overall, tenant)) / double(cycles));
  }
  if (overall.cycles) {
    std::printf("engine utilization %.1f%%, load bus busy %.1f%% (estimated)\n",
                100.0 * double(overall.nodes[0] + overall.nodes[1]) / (double(kEngines) * double(overall.cycles)),
                100.0 * double(load) / double(overall.cycles));
  }
  print_share("mixed layer counts", record, opt.window);
  if (!record.windows) {
    bench.fail("no complete " + std::to_string(opt.window) + "-cycle window while both tenants were backlogged");
  } else if (opt.require_share > 0 && record.worst < opt.require_share) {
    bench.fail("tenant " + std::to_string(record.worst_tenant) + " got " + std::to_string(record.worst) +
               " of its weighted engine share in the window from cycle " + std::to_string(record.worst_cycle));
  }
  return bench.errors();
}

}  // namespace tb

extern "C" void spt_frontend_event(int unit, int kind, int tenant, int ready, int cycles) {
  if (!tb::frontend_bench) return;
  tb::frontend_events.push_back(tb::FrontendEvent{tb::frontend_bench->now(), unit, kind, tenant, ready, cycles});
}
