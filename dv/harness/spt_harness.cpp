#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"
#include "verilated.h"

namespace tb {

namespace {

// per-job variation for the sweeps
JobSpec swept_spec(const Options& opt, int job) {
  JobSpec spec = base_spec(opt);
  for (const auto& sweep : opt.sweeps) {
    if (sweep == "layers") {
      spec.desc.layers = uint32_t(1 + job % 8);
      spec.desc.group = uint32_t(spt::min_group(int(spec.desc.layers)));
      spec.desc.elems = std::max<uint32_t>(spec.desc.group + 5, uint32_t(opt.elems));
    } else if (sweep == "list") {
      spec.desc.list = uint32_t(1 + job % 16);
    } else if (sweep == "sparse") {
      spec.desc.sparse = uint32_t(job % 17);
    } else if (sweep == "qam") {
      spec.desc.qam = 0;
      for (int layer = 0; layer < kMaxLayers; ++layer) spec.desc.qam |= uint32_t((job + layer) % 4) << (2 * layer);
    }
  }
  uint32_t mask = spec.desc.layers >= 8 ? 0xFFFFu : (1u << (2 * spec.desc.layers)) - 1;
  spec.desc.qam &= mask;
  return spec;
}

// the model searches every hog element to its full budget, so large-budget hog jobs stay short
JobSpec hog_spec(const Options& opt) {
  JobSpec spec = base_spec(opt);
  spec.desc.elems = uint32_t(std::min(opt.elems, opt.hog_elems));
  spec.desc.budget = opt.hog_budget ? opt.hog_budget : opt.budget;
  spec.desc.nvar = noise_code(0.0);
  spec.channel.snr_db = 0.0;
  spec.channel.channel = ChannelKind::rank_one;
  return spec;
}

int quota_of(const Options& opt, int tenant) {
  return tenant < int(opt.quotas.size()) ? opt.quotas[size_t(tenant)] : 32;
}

void setup(Bench& bench, uint32_t mask) {
  const Options& opt = bench.options();
  if (opt.quantum >= 0) bench.write(reg::quantum, uint32_t(opt.quantum));
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!((mask >> tenant) & 1u)) continue;
    bench.configure(tenant, weight_for(opt, tenant), quota_of(opt, tenant), opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.axil_settle();
}

bool wait_reset_release(Bench& bench) {
  return bench.run_until([&] { return !bench.in_reset(); }, 100, "reset release");
}

// Keep the hog stalled until its reset is in force, so that none of its elements leave before it.
void reset_stalled_hog(Bench& bench, int hog) {
  bench.reset_tenant(hog, false);
  bench.run_until([&] { return bench.reset_cycle(hog) != ~uint64_t(0); }, 200000, "the hog's reset write");
  std::printf("tenant %d elements out before its reset: %llu\n", hog,
              (unsigned long long)bench.stats(hog).elements);
  bench.set_stall(hog, false);
  bench.axil_settle();
}

}  // namespace

int finish(Bench& bench, const std::string& title) {
  bench.drain(bench.options().max_cycles);
  bench.final_checks();
  bench.report(title);
  return bench.errors();
}

namespace {

// measurement helpers

struct Window {
  uint64_t cycles = 0;
  uint64_t elements = 0;
  uint64_t nodes = 0;
};

Window measure(const std::vector<CounterSample>& samples, uint64_t start, uint64_t stop, uint32_t mask) {
  Window window;
  const CounterSample* first = nullptr;
  const CounterSample* last = nullptr;
  for (const auto& sample : samples) {
    if (sample.cycle < start || sample.cycle > stop) continue;
    if (!first) first = &sample;
    last = &sample;
  }
  if (!first || first == last) return window;
  window.cycles = last->cycle - first->cycle;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!((mask >> tenant) & 1u)) continue;
    window.elements += last->elements[size_t(tenant)] - first->elements[size_t(tenant)];
    window.nodes += uint32_t(last->nodes[size_t(tenant)] - first->nodes[size_t(tenant)]);
  }
  return window;
}

}  // namespace

// span in which every tenant of the mask has output and still has input to send
std::pair<uint64_t, uint64_t> backlogged_span(Bench& bench, uint32_t mask) {
  uint64_t start = 0;
  uint64_t stop = ~uint64_t(0);
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!((mask >> tenant) & 1u)) continue;
    const auto& stats = bench.stats(tenant);
    uint64_t span = stats.last_out > stats.first_out ? stats.last_out - stats.first_out : 0;
    start = std::max(start, stats.first_out + span / 10);
    stop = std::min(stop, bench.sources_done_cycle(tenant));
  }
  return {start, stop};
}

int check_throughput(Bench& bench, uint32_t mask) {
  const Options& opt = bench.options();
  auto span = backlogged_span(bench, mask);
  Window window = measure(bench.samples(), span.first, span.second, mask);
  if (window.cycles < 10 * opt.sample_period) {
    bench.fail("throughput window of " + std::to_string(window.cycles) + " cycles is too short to measure");
    return bench.errors();
  }
  double rate = double(window.elements) / double(window.cycles) * kClockHz;
  double utilization = double(window.nodes) / (double(kEngines) * double(window.cycles));
  double mean = window.elements ? double(window.nodes) / double(window.elements) : 0.0;
  std::printf("throughput window %llu cycles: %.4g elements/s, engine utilization %.1f%%, mean nodes %.1f\n",
              (unsigned long long)window.cycles, rate, 100.0 * utilization, mean);
  if (opt.require_rate > 0 && rate < opt.require_rate) {
    bench.fail("aggregate rate " + std::to_string(rate) + " below " + std::to_string(opt.require_rate));
  }
  if (opt.require_util > 0 && utilization < opt.require_util) {
    bench.fail("engine utilization " + std::to_string(utilization) + " below " + std::to_string(opt.require_util));
  }
  return bench.errors();
}

namespace {

// tests

int test_random(Bench& bench) {
  const Options& opt = bench.options();
  uint32_t mask = tenant_mask(opt.tenants);
  setup(bench, mask);
  bench.set_checking(opt.require_rate > 0 || opt.require_util > 0 || opt.hog >= 0);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      if (tenant != opt.hog) bench.add_job(tenant, swept_spec(opt, job * opt.tenants + tenant));
    }
  }
  if (opt.hog >= 0) {
    for (int job = 0; job < opt.hog_jobs; ++job) bench.add_job(opt.hog, hog_spec(opt));
  }
  if (opt.hog >= 0) {
    bench.set_stall(opt.hog, true);
    uint32_t others = mask & ~(1u << opt.hog);
    bench.run_until(
        [&] {
          for (int tenant = 0; tenant < kTenants; ++tenant) {
            if (((others >> tenant) & 1u) && !bench.tenant_idle(tenant)) return false;
          }
          return true;
        },
        opt.max_cycles, "the other tenants' jobs");
    bench.report("while tenant " + std::to_string(opt.hog) + " hogs");
    reset_stalled_hog(bench, opt.hog);
  }
  finish(bench, "random run");
  if (opt.require_rate > 0 || opt.require_util > 0) check_throughput(bench, mask);
  if (opt.expect_exhausted) {
    uint64_t exhausted = 0;
    for (int tenant = 0; tenant < kTenants; ++tenant) exhausted += bench.stats(tenant).exhausted;
    if (!exhausted) bench.fail("no element ran out of budget, so the budget cut was not exercised");
  }
  return bench.errors();
}

int test_csr(Bench& bench) {
  bool reduced = bench.reduced();
  bench.expect_read(reg::id, 0x5350544D, "ID");
  bench.expect_read(reg::build, (reduced ? 1u : 0u) | (16u << 8) | (8u << 16), "BUILD");
  bench.expect_read(reg::tenant_en, 0, "TENANT_EN reset");
  bench.expect_read(reg::tenant_rst, 0, "TENANT_RST reset");
  bench.expect_read(reg::quantum, 1024, "QUANTUM reset");
  bench.expect_read(reg::lend_limit, 512, "LEND_LIMIT reset");
  bench.expect_read(reg::fault_log, 0, "FAULT_LOG empty");
  bench.expect_read(reg::fault_log_status, 0, "FAULT_LOG_STATUS reset");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    std::string who = " of tenant " + std::to_string(tenant);
    bench.expect_read(reg::weight(tenant), 1, "WEIGHT reset" + who);
    bench.expect_read(reg::ctx_quota(tenant), 32, "CTX_QUOTA reset" + who);
    bench.expect_read(reg::budget_cap(tenant), 0xFFFFF, "BUDGET_CAP reset" + who);
    bench.expect_read(reg::clip(tenant), 64, "CLIP reset" + who);
    bench.expect_read(reg::rts_thr(tenant), 8, "RTS_THR reset" + who);
    uint32_t page = reg::page(tenant);
    for (uint32_t offset = 0; offset <= reg::desc_flags; offset += 4) {
      bench.expect_read(page + offset, 0, "tenant page reset" + who);
    }
    for (uint32_t offset = reg::irq_status; offset <= reg::apri_dropped; offset += 4) {
      if (offset == 0x048 || offset == 0x04C) continue;
      bench.expect_read(page + offset, 0, "tenant page reset" + who);
    }
  }

  // field widths and write rules
  bench.expect_write(reg::quantum, 0, kOkay, "QUANTUM write");
  bench.expect_read(reg::quantum, 1, "QUANTUM write of 0 stores 1");
  bench.expect_write(reg::quantum, 0xFFFF1234, kOkay, "QUANTUM write");
  bench.expect_read(reg::quantum, 0x1234, "QUANTUM width");
  bench.expect_write(reg::lend_limit, 0xFFFFFFFF, kOkay, "LEND_LIMIT write");
  bench.expect_read(reg::lend_limit, 0xFFFFF, "LEND_LIMIT width");
  bench.expect_write(reg::weight(2), 0, kOkay, "WEIGHT write");
  bench.expect_read(reg::weight(2), 1, "WEIGHT write of 0 stores 1");
  bench.expect_write(reg::weight(3), 0xFF, kOkay, "WEIGHT write");
  bench.expect_read(reg::weight(3), 0xF, "WEIGHT width");
  bench.expect_write(reg::clip(1), 0, kOkay, "CLIP write");
  bench.expect_read(reg::clip(1), 1, "CLIP write of 0 stores 1");
  bench.expect_write(reg::clip(0), 0xFFF, kOkay, "CLIP write");
  bench.expect_read(reg::clip(0), 0x7F, "CLIP width");
  bench.expect_write(reg::rts_thr(0), 0x1FF, kOkay, "RTS_THR write");
  bench.expect_read(reg::rts_thr(0), 0x7F, "RTS_THR width");
  bench.expect_write(reg::ctx_quota(1), 0x1FF, kOkay, "CTX_QUOTA write");
  bench.expect_read(reg::ctx_quota(1), 0xFF, "CTX_QUOTA width");
  bench.expect_write(reg::budget_cap(2), 0xFFFFFFFF, kOkay, "BUDGET_CAP write");
  bench.expect_read(reg::budget_cap(2), 0xFFFFF, "BUDGET_CAP width");
  uint32_t page = reg::page(1);
  uint32_t widths[] = {0xFFFF, 0xFFFF, 0xF, 0xFFFF, 0x0FFFFFFF, 0x1F, 0x1F, 0xFFFFF};
  for (uint32_t index = 0; index < 8; ++index) {
    bench.expect_write(page + 4 * index, 0xFFFFFFFF, kOkay, "staging write");
    bench.expect_read(page + 4 * index, widths[index], "staging register width");
  }
  bench.expect_write(page + reg::irq_enable, 0xFF, kOkay, "IRQ_ENABLE write");
  bench.expect_read(page + reg::irq_enable, 3, "IRQ_ENABLE width");
  bench.expect_read(page + reg::submit, 0, "SUBMIT reads 0");
  bench.expect_write(page + reg::elems_in, 0, kOkay, "counter clear");
  bench.expect_write(reg::id, 0, kOkay, "write to a read-only register");
  bench.expect_read(reg::id, 0x5350544D, "ID after a write");
  bench.expect_write(page + reg::ctx_held, 0xFF, kOkay, "write to CTX_HELD");
  bench.expect_read(page + reg::ctx_held, 0, "CTX_HELD after a write");

  // unmapped addresses
  uint32_t holes[] = {0x0024, 0x002C, 0x0080, 0x0FFC, 0x1048, 0x1074, 0x1FFC, 0x5000, 0x8000, 0xFFFC};
  for (uint32_t addr : holes) {
    bench.read(addr, [&bench, addr](uint32_t resp, uint32_t data) {
      if (resp != kSlverr) bench.fail("read of unmapped " + std::to_string(addr) + " not answered SLVERR");
      if (data != 0) bench.fail("read of unmapped address returns data");
    });
    bench.expect_write(addr, 0x12345678, kSlverr, "write to an unmapped address");
  }

  // submit to a disabled tenant
  bench.expect_write(reg::page(0) + reg::submit, 1, kSlverr, "submit to a disabled tenant");
  bench.expect_read(reg::page(0) + reg::refused, 1, "REFUSED after a refused submit");
  bench.expect_read(reg::page(0) + reg::next_tag, 0, "NEXT_TAG after a refused submit");
  bench.axil_settle();
  uint32_t before = 0;
  bench.read(reg::cycles, [&](uint32_t, uint32_t value) { before = value; });
  bench.axil_settle();
  for (int cycle = 0; cycle < 100; ++cycle) bench.step();
  bench.read(reg::cycles, [&](uint32_t, uint32_t value) {
    if (value - before < 100 || value - before > 130) {
      bench.fail("CYCLES advanced by " + std::to_string(value - before) + " over about 100 cycles");
    }
  });
  bench.axil_settle();
  bench.report("register test");
  return bench.errors();
}

int test_malformed(Bench& bench) {
  const Options& opt = bench.options();
  setup(bench, 1);
  JobSpec good = base_spec(opt);
  int n = int(good.desc.layers);
  std::vector<std::function<void(Descriptor&)>> rows = {
      [](Descriptor& d) { d.elems = 0; },
      [](Descriptor& d) { d.layers = 0; },
      [](Descriptor& d) { d.layers = 9; },
      [n](Descriptor& d) { d.group = uint32_t(spt::min_group(n) - 1); },
      [](Descriptor& d) { d.nvar = 0; },
      [](Descriptor& d) { d.list = 0; },
      [](Descriptor& d) { d.list = 17; },
      [](Descriptor& d) { d.sparse = 17; },
      [n](Descriptor& d) { d.budget = uint32_t(2 * n - 1); },
      [](Descriptor& d) {
        d.elems = 0;
        d.list = 0;
      },
      [](Descriptor& d) {
        d.nvar = 0;
        d.sparse = 31;
      },
  };
  bench.add_job(0, good);
  for (size_t index = 0; index < rows.size(); ++index) {
    JobSpec bad = good;
    bad.desc.elems = 8;
    rows[index](bad.desc);
    bad.send_when_malformed = index == 0 ? false : index % 3 == 0;
    bench.add_job(0, bad);
    if (index % 4 == 3) bench.add_job(0, bad);
    JobSpec valid = good;
    valid.desc.elems = uint32_t(spt::min_group(n) + 3);
    valid.desc.group = uint32_t(spt::min_group(n));
    if (index == 8) valid.desc.budget = uint32_t(2 * n);
    bench.add_job(0, valid);
  }
  bench.run_until([&] { return bench.tenant_idle(0); }, opt.max_cycles, "malformed jobs");

  // budget cap below 2n through the snapshot
  bench.write(reg::budget_cap(0), uint32_t(2 * n - 1));
  JobSpec capped = good;
  capped.desc.elems = 4;
  bench.add_job(0, capped);
  bench.run_until([&] { return bench.tenant_idle(0); }, opt.max_cycles, "capped job");
  bench.write(reg::budget_cap(0), 0xFFFFF);
  bench.add_job(0, good);
  return finish(bench, "malformed descriptors");
}

int test_stream_error(Bench& bench, const std::string& kind) {
  const Options& opt = bench.options();
  uint32_t mask = tenant_mask(opt.tenants);
  setup(bench, mask);
  JobSpec good = base_spec(opt);
  uint32_t n = good.desc.layers;
  std::vector<Stream> streams;
  if (bench.reduced()) {
    streams = {Stream::frontend};
  } else {
    streams = {Stream::antenna, Stream::channel};
  }
  for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.add_job(tenant, good);
  for (Stream stream : streams) {
    JobSpec bad = good;
    Injection inject;
    uint32_t unit = stream == Stream::antenna ? 4 : stream == Stream::channel ? 8 * n : 1;
    uint32_t total = stream == Stream::antenna ? 4 * good.desc.elems
                     : stream == Stream::channel
                         ? 8 * n * ((good.desc.elems + good.desc.group - 1) / good.desc.group)
                         : good.desc.elems + (1 + n) * ((good.desc.elems + good.desc.group - 1) / good.desc.group);
    if (kind == "early_last") {
      inject.early_last = int(total / 2 + unit / 2);
    } else if (kind == "early_last_boundary") {
      inject.early_last = int(unit * 3 - 1);
    } else if (kind == "late_last") {
      inject.late_last = true;
    } else if (kind == "cut") {
      inject.cut_at = int(total / 2 + (unit > 1 ? 1 : 0));
    } else if (kind == "wrong_tag") {
      // the beat must start a unit, so on the front-end stream it is a vector after the first record
      inject.wrong_tag_at = int(stream == Stream::frontend ? 1 + n + 2 : unit * 2);
    } else if (kind == "overrun") {
      inject.overrun_from_unit = 2;
    }
    if (stream == Stream::antenna) bad.antenna = inject;
    if (stream == Stream::channel) bad.chan = inject;
    if (stream == Stream::frontend) bad.frontend = inject;
    if (kind == "overrun") {
      // Make the ready bit fall by holding the other stream or stalling the output. The antenna
      // job must be larger than the tenant's antenna buffer of 32 elements.
      if (stream == Stream::antenna) bad.desc.elems = std::max<uint32_t>(bad.desc.elems, 64);
      if (stream == Stream::channel) bad.desc.elems = 6 * bad.desc.group;
      if (stream == Stream::frontend) {
        bad.desc.elems = 512;
        bench.set_stall(0, true);
      }
    }
    Job& job = bench.add_job(0, bad);
    Job* pointer = &job;
    if (kind == "overrun" && stream != Stream::frontend) {
      Stream other = stream == Stream::antenna ? Stream::channel : Stream::antenna;
      bench.hold_stream(other, 0, [pointer](const Job& next) { return &next != pointer || pointer->overran; });
    }
    bench.add_job(0, good);
    bench.add_job(0, good);
    if (kind == "overrun") {
      bench.run_until([&] { return pointer->overran || pointer->refused; }, opt.max_cycles / 2,
                      "the ready bit to fall for an overrun");
      bench.set_stall(0, false);
    }
    bench.run_until([&] { return bench.tenant_idle(0); }, opt.max_cycles, "the jobs around the fault");
  }
  if (kind == "wrong_tag" && bench.model_counters(0).dropped != streams.size()) {
    bench.fail("the model dropped " + std::to_string(bench.model_counters(0).dropped) +
               " beats after one beat with another tag on each of " + std::to_string(streams.size()) +
               " streams");
  }
  return finish(bench, kind + " on every input stream");
}


int test_global_reset(Bench& bench) {
  const Options& opt = bench.options();
  uint32_t mask = tenant_mask(opt.tenants);
  setup(bench, mask);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.add_job(tenant, base_spec(opt));
  }
  uint64_t outputs = uint64_t(opt.elems) * uint64_t(opt.tenants) / 2 + 1;
  bench.run_until(
      [&] {
        uint64_t total = 0;
        for (int tenant = 0; tenant < kTenants; ++tenant) total += bench.stats(tenant).elements;
        return total >= outputs;
      },
      opt.max_cycles, "traffic before the reset");
  for (int cycle = int(bench.gen().below(16)); cycle > 0; --cycle) bench.step();

  // reset in mid-traffic, then an access and a beat in the first cycle after the release
  bench.hold_reset(3 + int(bench.gen().below(6)));
  bench.probe_first_cycle();
  bench.expect_read(reg::id, 0x5350544D, "ID in the first cycle after reset");
  bench.send_raw(bench.reduced() ? Stream::frontend : Stream::antenna, 0, 0, 1);
  wait_reset_release(bench);
  bench.expect_read(reg::page(0) + reg::done_count, 0, "DONE_COUNT after reset");
  bench.expect_read(reg::page(0) + reg::next_tag, 0, "NEXT_TAG after reset");
  bench.expect_read(reg::tenant_en, 0, "TENANT_EN after reset");
  bench.axil_settle();

  setup(bench, mask);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.add_job(tenant, base_spec(opt));
  }
  return finish(bench, "global reset in mid-traffic");
}

int test_tenant_reset(Bench& bench) {
  const Options& opt = bench.options();
  uint32_t mask = tenant_mask(opt.tenants);
  int victim = opt.tenants > 1 ? 1 : 0;
  setup(bench, mask);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.add_job(tenant, base_spec(opt));
  }
  uint64_t outputs = uint64_t(opt.elems) / 2 + 1;
  bench.run_until([&] { return bench.stats(victim).elements >= outputs; }, opt.max_cycles,
                  "traffic of the tenant to reset");
  for (int cycle = int(bench.gen().below(8)); cycle > 0; --cycle) bench.step();
  bench.reset_tenant(victim, true);
  bench.axil_settle();

  // reconfigure, replay stale beats of an old job, then new jobs
  int stale = int((bench.next_tag(victim) + 255) & 0xFF);
  bench.configure(victim, weight_for(opt, victim), quota_of(opt, victim), opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(mask);
  bench.axil_settle();
  bench.send_raw(bench.reduced() ? Stream::frontend : Stream::antenna, victim, stale, 4);
  if (!bench.reduced()) bench.send_raw(Stream::channel, victim, stale, 2);
  for (int job = 0; job < 2; ++job) bench.add_job(victim, base_spec(opt));
  return finish(bench, "tenant reset in mid-traffic");
}

int test_chan_ahead(Bench& bench) {
  const Options& opt = bench.options();
  if (bench.reduced()) {
    bench.fail("chan_ahead needs the channel stream of the array build");
    return bench.errors();
  }
  setup(bench, 1);
  JobSpec spec = base_spec(opt);
  spec.desc.group = spec.desc.elems;
  for (int job = 0; job < opt.jobs; ++job) bench.add_job(0, spec);
  auto& jobs = bench.jobs(0);
  bench.hold_stream(Stream::antenna, 0, [&jobs](const Job& job) {
    size_t later = size_t(job.index) + 1;
    if (later < jobs.size()) return jobs[later]->closed[size_t(Stream::channel)];
    return job.closed[size_t(Stream::channel)];
  });
  return finish(bench, "channel stream a job ahead");
}

int test_clip_change(Bench& bench) {
  const Options& opt = bench.options();
  setup(bench, tenant_mask(opt.tenants));
  struct Setting {
    int clip;
    int threshold;
    uint32_t cap;
  };
  Setting settings[] = {{64, 8, 0xFFFFF}, {12, 3, 0xFFFFF}, {127, 40, 0xFFFFF}, {1, 0, 0xFFFFF},
                        {30, 127, uint32_t(opt.budget / 2)}, {0, 8, 0xFFFFF}};
  for (const auto& setting : settings) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      bench.configure(tenant, 1, 32, setting.clip, setting.threshold, setting.cap);
      Job& job = bench.add_job(tenant, base_spec(opt));
      Job* pointer = &job;
      bench.run_until([pointer] { return pointer->first_beat_cycle != 0 || pointer->refused; }, opt.max_cycles,
                      "a job in flight before the next clip change");
    }
  }
  return finish(bench, "clip and threshold changes with jobs in flight");
}

int test_corner(Bench& bench) {
  const Options& opt = bench.options();
  setup(bench, 1);
  JobSpec base = base_spec(opt);
  std::vector<JobSpec> specs;
  JobSpec spec = base;
  spec.channel.channel = ChannelKind::identical_columns;
  specs.push_back(spec);
  spec = base;
  spec.channel.vector = VectorKind::zero;
  specs.push_back(spec);
  spec = base;
  spec.channel.vector = VectorKind::boundary;
  specs.push_back(spec);
  spec = base;
  spec.channel.channel = ChannelKind::rank_one;
  specs.push_back(spec);
  spec = base;
  spec.channel.channel = ChannelKind::zero;
  specs.push_back(spec);
  spec = base;
  spec.channel.channel = ChannelKind::identical_columns;
  spec.channel.vector = VectorKind::boundary;
  spec.desc.budget = 0xFFFFF;
  specs.push_back(spec);
  spec = base;
  spec.desc.nvar = 1;
  specs.push_back(spec);
  spec = base;
  spec.desc.nvar = 0x0FFFFFFF;
  specs.push_back(spec);
  for (const auto& job : specs) bench.add_job(0, job);
  return finish(bench, "corner cases");
}

int test_refusals(Bench& bench) {
  const Options& opt = bench.options();
  setup(bench, 1 | 4);
  JobSpec tiny = base_spec(opt);
  tiny.desc.layers = 1;
  tiny.desc.qam = 0;
  tiny.desc.elems = 1;
  tiny.desc.group = 8;
  tiny.desc.budget = 64;

  // 64 jobs fill the queue while no beat is sent, the 65th is refused
  bool hold = true;
  bench.set_backlog(100);
  for (Stream stream : {Stream::antenna, Stream::channel, Stream::frontend}) {
    bench.hold_stream(stream, 0, [&hold](const Job&) { return !hold; });
  }
  for (int job = 0; job < 64; ++job) bench.add_job(0, tiny);
  Job& refused = bench.add_job(0, tiny);
  refused.expect_refused = true;
  Job* pointer = &refused;
  bench.run_until([pointer] { return pointer->refused || pointer->submitted; }, opt.max_cycles, "the 65th submit");
  bench.expect_read(reg::page(0) + reg::queue, 64 | (1u << 8), "QUEUE with 64 jobs");
  bench.axil_settle();
  hold = false;
  auto& queued = bench.jobs(0);
  bench.run_until([&queued] { return queued.front()->done; }, opt.max_cycles, "the first queued job");
  bench.add_job(0, tiny);

  // a disabled tenant and one in reset
  JobSpec disabled = tiny;
  Job& off = bench.add_job(1, disabled);
  off.force_submit = true;
  off.expect_refused = true;
  bench.send_raw(bench.reduced() ? Stream::frontend : Stream::antenna, 1, 0, 3);
  bench.run_until([&off] { return off.refused || off.submitted; }, opt.max_cycles, "submit to a disabled tenant");

  // an element of tenant 2 held on the output by TREADY keeps its reset going
  bench.run_until([&bench] { return bench.tenant_idle(0); }, opt.max_cycles, "tenant 0 idle");
  bench.hold_output(true);
  Job& held = bench.add_job(2, tiny);
  bench.run_until([&bench] { return bench.output_waiting(2); }, opt.max_cycles, "an element of tenant 2 on the output");
  bench.reset_tenant(2, false);
  bench.write(reg::page(2) + reg::submit, 1, [&bench](uint32_t resp) {
    if (resp != kSlverr) bench.fail("submit to a tenant in reset was taken");
    bench.hold_output(false);
  });
  bench.axil_settle();
  if (held.received != 1) bench.fail("the element of tenant 2 started before its reset did not finish");
  return finish(bench, "refused submits and dropped beats");
}

}  // namespace

// windows of the NODES counters in which every other tenant gets its weighted share
double worst_share(Bench& bench, uint32_t others, uint32_t enabled, uint64_t start, uint64_t stop) {
  const Options& opt = bench.options();
  const auto& samples = bench.samples();
  double total_weight = 0;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if ((enabled >> tenant) & 1u) total_weight += weight_for(opt, tenant);
  }
  double worst = 1e9;
  size_t windows = 0;
  for (size_t first = 0; first < samples.size(); ++first) {
    if (samples[first].cycle < start) continue;
    size_t last = first;
    while (last < samples.size() && samples[last].cycle < samples[first].cycle + opt.window) ++last;
    if (last >= samples.size() || samples[last].cycle > stop) break;
    uint64_t all = 0;
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      all += uint32_t(samples[last].nodes[size_t(tenant)] - samples[first].nodes[size_t(tenant)]);
    }
    if (!all) continue;
    ++windows;
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (!((others >> tenant) & 1u)) continue;
      double share = double(uint32_t(samples[last].nodes[size_t(tenant)] - samples[first].nodes[size_t(tenant)])) /
                     double(all);
      worst = std::min(worst, share / (weight_for(opt, tenant) / total_weight));
    }
  }
  std::printf("share windows of %llu cycles: %zu, worst share against the weighted share %.3f\n",
              (unsigned long long)opt.window, windows, windows ? worst : 0.0);
  if (!windows) {
    bench.fail("no complete " + std::to_string(opt.window) + "-cycle window while every tenant was backlogged");
    return 0.0;
  }
  return worst;
}

// worst share and the latency ratio of every other tenant against the isolation targets
int judge_isolation(Bench& bench, double worst, uint32_t others, const std::array<double, kTenants>& idle,
                    const std::array<double, kTenants>& busy) {
  const Options& opt = bench.options();
  if (opt.require_share > 0 && worst < opt.require_share) {
    bench.fail("a tenant got " + std::to_string(worst) + " of its weighted share in a window");
  }
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!((others >> tenant) & 1u)) continue;
    double ratio = idle[size_t(tenant)] > 0 ? busy[size_t(tenant)] / idle[size_t(tenant)] : 0.0;
    std::printf("tenant %d job latency %.0f cycles idle hog, %.0f beside the hog, ratio %.3f\n", tenant,
                idle[size_t(tenant)], busy[size_t(tenant)], ratio);
    if (opt.require_latency > 0 && (ratio == 0.0 || ratio > opt.require_latency)) {
      bench.fail("tenant " + std::to_string(tenant) + " latency ratio " + std::to_string(ratio) + " above " +
                 std::to_string(opt.require_latency));
    }
  }
  return bench.errors();
}

std::array<double, kTenants> mean_latency(Bench& bench) {
  std::array<double, kTenants> means{};
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    const auto& latencies = bench.stats(tenant).latencies;
    double sum = 0;
    for (double latency : latencies) sum += latency;
    means[size_t(tenant)] = latencies.empty() ? 0.0 : sum / double(latencies.size());
  }
  return means;
}

namespace {

int test_isolation(Bench& bench) {
  const Options& opt = bench.options();
  int hog = opt.hog >= 0 ? opt.hog : 0;
  uint32_t mask = tenant_mask(opt.tenants);
  uint32_t others = mask & ~(1u << hog);
  auto others_done = [&] {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (((others >> tenant) & 1u) && !bench.tenant_idle(tenant)) return false;
    }
    return true;
  };

  // the same load with the hog idle
  setup(bench, mask);
  bench.gen().rng().seed(opt.seed + 1000);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      if (tenant != hog) bench.add_job(tenant, base_spec(opt));
    }
  }
  bench.run_until(others_done, opt.max_cycles, "the load with the hog idle");
  auto idle = mean_latency(bench);
  bench.report("hog idle");

  bench.hold_reset(4);
  wait_reset_release(bench);
  bench.clear_stats();
  setup(bench, mask);
  bench.set_checking(true);
  bench.set_stall(hog, true);
  bench.gen().rng().seed(opt.seed + 1000);
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      if (tenant != hog) bench.add_job(tenant, base_spec(opt));
    }
  }
  for (int job = 0; job < opt.hog_jobs; ++job) bench.add_job(hog, hog_spec(opt));
  bench.run_until(others_done, opt.max_cycles, "the load beside the hog");
  auto busy = mean_latency(bench);
  bench.report("hog stalled");
  auto span = backlogged_span(bench, others);
  double worst = worst_share(bench, others, mask, span.first, span.second);
  hog_rob_full(bench, hog, span.first, span.second);

  reset_stalled_hog(bench, hog);
  finish(bench, "after the hog's reset");

  return judge_isolation(bench, worst, others, idle, busy);
}
}  // namespace

int test_charge_spent(Bench& bench);
int test_long_elements(Bench& bench);
int test_slots_full(Bench& bench);
int test_no_lending(Bench& bench);
int test_lone_tenant(Bench& bench);
int test_frontend_share(Bench& bench);
int test_mixed_layers(Bench& bench);
int test_format(Bench& bench);
int test_tenant_reconfig(Bench& bench);
int test_lending(Bench& bench);
int test_accuracy(Bench& bench);
int test_vector_credit(Bench& bench);
int test_read_held(Bench& bench);
void add_feature_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_apri_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_apri_wide_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_apri_edge_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_link_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_next_overrun_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_weak_layer_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_close_wrap_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_ingress_edge_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_record_commit_close_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_double_close_load_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_double_close_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_wrap_record_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
void add_wrap_lookup_tests(std::map<std::string, std::function<int(Bench&)>>& tests);
int test_reset_random(Bench& bench);
int test_reset_window(Bench& bench);
int test_axil_overlap(Bench& bench);
int test_reset_counters(Bench& bench);
int test_reset_counters_inflight(Bench& bench);
int test_collisions(Bench& bench);
int test_chan_far_ahead(Bench& bench);
int test_cut_slots_full(Bench& bench);
int test_cut_last_credit(Bench& bench);
int test_ready_bits(Bench& bench);
int test_record_close(Bench& bench);

}  // namespace tb

int main(int argc, char** argv) {
  using namespace tb;
  Verilated::commandArgs(argc, argv);
  Options opt;
  std::string error;
  if (!parse_options(argc, argv, opt, error)) {
    std::fprintf(stderr, "%s\n%s", error.c_str(), usage().c_str());
    return 2;
  }
  Bench bench(opt);
  std::string built = bench.reduced() ? "reduced" : "array";
  if (opt.variant != built) {
    std::fprintf(stderr, "this harness drives the %s build, not %s\n", built.c_str(), opt.variant.c_str());
    return 2;
  }
  std::printf("spt_harness %s test %s seed %llu\n", built.c_str(), opt.test.c_str(), (unsigned long long)opt.seed);
  wait_reset_release(bench);

  std::map<std::string, std::function<int(Bench&)>> tests = {
      {"random", test_random},
      {"csr", test_csr},
      {"malformed", test_malformed},
      {"global_reset", test_global_reset},
      {"tenant_reset", test_tenant_reset},
      {"chan_ahead", test_chan_ahead},
      {"chan_far_ahead", test_chan_far_ahead},
      {"cut_slots_full", test_cut_slots_full},
      {"cut_last_credit", test_cut_last_credit},
      {"record_close", test_record_close},
      {"clip_change", test_clip_change},
      {"corner", test_corner},
      {"refusals", test_refusals},
      {"isolation", test_isolation},
      {"charge_spent", test_charge_spent},
      {"no_lending", test_no_lending},
      {"lone_tenant", test_lone_tenant},
      {"frontend_share", test_frontend_share},
      {"mixed_layers", test_mixed_layers},
      {"format", test_format},
      {"tenant_reconfig", test_tenant_reconfig},
      {"lending", test_lending},
      {"long_elements", test_long_elements},
      {"slots_full", test_slots_full},
      {"accuracy", test_accuracy},
      {"vector_credit", test_vector_credit},
      {"read_held", test_read_held},
      {"reset_random", test_reset_random},
      {"reset_window", test_reset_window},
      {"axil_overlap", test_axil_overlap},
      {"reset_counters", test_reset_counters},
      {"reset_counters_inflight", test_reset_counters_inflight},
      {"collisions", test_collisions},
      {"ready_bits", test_ready_bits},
  };
  for (const char* kind : {"early_last", "early_last_boundary", "late_last", "cut", "wrong_tag", "overrun"}) {
    std::string name = kind;
    tests[name] = [name](Bench& target) { return test_stream_error(target, name); };
  }
  add_feature_tests(tests);
  add_apri_tests(tests);
  add_apri_wide_tests(tests);
  add_apri_edge_tests(tests);
  add_link_tests(tests);
  add_next_overrun_tests(tests);
  add_weak_layer_tests(tests);
  add_close_wrap_tests(tests);
  add_ingress_edge_tests(tests);
  add_record_commit_close_tests(tests);
  add_double_close_load_tests(tests);
  add_double_close_tests(tests);
  add_wrap_record_tests(tests);
  add_wrap_lookup_tests(tests);
  const std::string& test = opt.test;
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  found->second(bench);
  bench.finish_ready();
  bench.finish_ports();
  int errors = bench.errors();
  std::printf("%s %s: %d errors (%d assertion failures), %llu cycles\n", errors ? "FAIL" : "PASS", test.c_str(),
              errors, bench.assertion_failures(), (unsigned long long)bench.now());
  return errors ? 1 : 0;
}
