#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"

namespace tb {

namespace {

constexpr uint32_t kLayerChoices[] = {1, 4};
constexpr int kClosedEarlyEvery = 4;
constexpr uint64_t kStuckCycles = 1200;

// jobs whose channel stream closed while their antenna stream is open, as the antenna ingress's
// table of channel counts can hold them: one matrix each in the channel buffer and the Q buffers,
// and the antenna stream's own job
constexpr int kChannelMatrices = 2;
constexpr int kQBuffers = 4;
constexpr int kAheadBound = kChannelMatrices + kQBuffers + 1;

struct Point {
  int job = 0;
  uint32_t unit = 0;
};

struct Plan {
  std::vector<Point> points;
  std::vector<int> start_point;
  std::vector<int> middle_point;
  std::vector<uint32_t> middle_unit;
  size_t released = 0;
  size_t waiting = ~size_t(0);
  uint64_t waiting_cycle = 0;
  uint64_t low_run = 0;
  int peak = 0;
  uint64_t peak_cycle = 0;
  int peak_first = -1;
  int closed_early = 0;
};

bool let_through(Bench& bench, Plan& plan, int point) {
  if (size_t(point) < plan.released) return true;
  plan.waiting = size_t(point);
  plan.waiting_cycle = bench.now();
  return false;
}

}  // namespace

// Every tenant sends short jobs of the minimum group size and holds its antenna stream back until
// its channel stream can go no further, so the channel stream runs as many jobs ahead as its ready
// bit allows. One job in four closes its channel stream early after its first group and pauses its
// antenna stream after that group, which leaves the antenna's own job without a matrix.
int test_chan_far_ahead(Bench& bench) {
  const Options& opt = bench.options();
  if (bench.reduced()) {
    bench.fail("chan_far_ahead needs the channel stream of the array build");
    return bench.errors();
  }
  const uint32_t mask = (1u << opt.tenants) - 1;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables(mask);
  bench.set_backlog(64);
  bench.axil_settle();

  // jobs and release points
  std::array<Plan, kTenants> plans;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    Plan& plan = plans[size_t(tenant)];
    for (int index = 0; index < opt.jobs; ++index) {
      JobSpec spec = base_spec(opt);
      uint32_t layers = kLayerChoices[bench.gen().below(2)];
      uint32_t group = uint32_t(spt::min_group(int(layers)));
      spec.desc.layers = layers;
      spec.desc.qam = qam_field(opt.qam, int(layers));
      spec.desc.group = group;
      bool early = index % kClosedEarlyEvery == kClosedEarlyEvery / 2;
      if (early) {
        spec.desc.elems = 2 * group;
        spec.chan.early_last = int(8 * layers - 1);
      } else {
        spec.desc.elems = index % kClosedEarlyEvery == 0 ? group : 1 + bench.gen().below(group);
      }
      Job& job = bench.add_job(tenant, spec);
      plan.start_point.push_back(int(plan.points.size()));
      plan.points.push_back({job.index, 0});
      plan.middle_point.push_back(-1);
      plan.middle_unit.push_back(0);
      if (early) {
        plan.middle_point.back() = int(plan.points.size());
        plan.middle_unit.back() = group;
        plan.points.push_back({job.index, group});
        ++plan.closed_early;
      }
    }
    bench.hold_stream(Stream::antenna, tenant, [&bench, &plan](const Job& job) {
      return let_through(bench, plan, plan.start_point[size_t(job.index)]);
    });
    bench.hold_units(Stream::antenna, tenant, [&bench, &plan](const Job& job, uint32_t unit) {
      size_t index = size_t(job.index);
      if (plan.middle_point[index] < 0 || unit != plan.middle_unit[index]) return true;
      return let_through(bench, plan, plan.middle_point[index]);
    });
  }

  // release the antenna stream one point at a time, each once the channel stream is stuck
  auto step = [&]() {
    uint32_t ready = bench.tenant_ready(Stream::channel);
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      Plan& plan = plans[size_t(tenant)];
      int ahead = 0;
      int first = -1;
      bool pending = false;
      bool all_closed = true;
      for (const auto& job : bench.jobs(tenant)) {
        bool channel = job->closed[size_t(Stream::channel)];
        bool antenna = job->closed[size_t(Stream::antenna)];
        all_closed = all_closed && (channel || job->refused);
        if (!job->submitted) continue;
        pending = pending || !channel;
        if (channel && !antenna) {
          ++ahead;
          if (first < 0) first = job->index;
        }
      }
      if (ahead > plan.peak) {
        plan.peak = ahead;
        plan.peak_cycle = bench.now();
        plan.peak_first = first;
      }
      if (all_closed) {
        plan.released = plan.points.size();
        continue;
      }
      plan.low_run = ((ready >> tenant) & 1u) || !pending ? 0 : plan.low_run + 1;
      bool waiting = plan.waiting == plan.released && plan.waiting_cycle + 2 >= bench.now();
      if (plan.low_run >= kStuckCycles && waiting) {
        ++plan.released;
        plan.low_run = 0;
      }
    }
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      if (!bench.tenant_idle(tenant)) return false;
    }
    return true;
  };
  bench.run_until(step, opt.max_cycles, "jobs with the channel stream far ahead");
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("channel stream far ahead of the antenna stream");

  int peak = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    const Plan& plan = plans[size_t(tenant)];
    std::printf("tenant %d: %d jobs, %d closed early on the channel stream, peak %d jobs with the channel stream "
                "closed and the antenna stream open (from job %d, cycle %llu)\n",
                tenant, opt.jobs, plan.closed_early, plan.peak, plan.peak_first,
                (unsigned long long)plan.peak_cycle);
    peak = std::max(peak, plan.peak);
    if (plan.peak > kAheadBound) {
      bench.fail("tenant " + std::to_string(tenant) + " had " + std::to_string(plan.peak) +
                 " jobs closed on the channel stream and open on the antenna stream, more than the " +
                 std::to_string(kAheadBound) + " that the table of channel counts may hold");
    }
  }
  std::printf("channel stream ahead of the antenna stream: peak %d jobs of bound %d\n", peak, kAheadBound);
  if (peak < kAheadBound) {
    bench.fail("no tenant reached " + std::to_string(kAheadBound) +
               " jobs closed on the channel stream and open on the antenna stream");
  }
  return bench.errors();
}

}  // namespace tb
