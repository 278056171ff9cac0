#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr uint64_t kKnownAfter = 8;
constexpr int kQueueDepth = 64;
constexpr int kCut = 11;
constexpr uint64_t kAloneRun = 8;
constexpr uint64_t kSharedRun = 16;

// what a job sends on one stream: every beat, nothing (the next job's first beat cuts it), or its
// first beat alone with TLAST
enum class Send { whole, nothing, first_last };

struct Step {
  Job* job = nullptr;
  bool whole = true;
  bool cuts = false;
  bool may_overrun = false;
};

// a beat that closed one or two jobs
struct Close {
  uint64_t cycle;
  int tenant;
  int jobs;
};

// One input stream driven by the scenario, each tenant's steps in submission order. A job's first
// beat goes from 8 cycles after its SUBMIT answer, and a unit starts only while the tenant's bit is
// high, except a first beat with TLAST that may overrun. Among the tenants that can send, one whose
// step is a first beat with TLAST goes first, and ties go round-robin.
class CloseFeed {
 public:
  CloseFeed(Bench& bench, Stream stream) : bench_(bench), stream_(stream) {}

  Stream stream() const { return stream_; }
  void add(int tenant, const Step& step) { lanes_[size_t(tenant)].push_back(step); }
  void set_hold(std::function<bool(int, const Step&)> hold) { hold_ = std::move(hold); }
  const std::vector<Close>& closes() const { return closes_; }
  uint32_t first_lasts(int tenant) const { return first_lasts_[size_t(tenant)]; }
  uint32_t overruns() const { return overruns_; }

  void drive(StreamBeat& beat) {
    const uint64_t now = bench_.now();
    const uint32_t ready = bench_.tenant_ready(stream_);

    int chosen = -1;
    bool chosen_first_last = false;
    for (int offset = 0; offset < kTenants; ++offset) {
      int tenant = (rotate_ + offset) % kTenants;
      const auto& lane = lanes_[size_t(tenant)];
      if (next_[size_t(tenant)] >= lane.size()) continue;
      const Step& step = lane[next_[size_t(tenant)]];
      const uint32_t sent = beats_[size_t(tenant)];
      if (!step.job->submitted || now < step.job->submit_cycle + kKnownAfter) continue;
      if (hold_ && hold_(tenant, step)) continue;
      bool first_last = !step.whole;
      if (unit_start(*step.job, stream_, sent) && !bit_of(ready, tenant) && !(first_last && step.may_overrun)) continue;
      if (chosen < 0 || (first_last && !chosen_first_last)) {
        chosen = tenant;
        chosen_first_last = first_last;
      }
    }
    if (chosen < 0) return;

    const Step& step = lanes_[size_t(chosen)][next_[size_t(chosen)]];
    uint32_t& sent = beats_[size_t(chosen)];
    bench_.job_beat(*step.job, stream_, sent, beat);
    int closed = sent == 0 && step.cuts ? 1 : 0;
    if (!step.whole) {
      beat.last = true;
      overruns_ += !bit_of(ready, chosen);
      ++first_lasts_[size_t(chosen)];
      ++closed;
      sent = 0;
      ++next_[size_t(chosen)];
    } else if (++sent == bench_.stream_beats(*step.job, stream_)) {
      ++closed;
      sent = 0;
      ++next_[size_t(chosen)];
    }
    if (closed) closes_.push_back({now, chosen, closed});
    rotate_ = (chosen + 1) % kTenants;
  }

 private:
  Bench& bench_;
  Stream stream_;
  std::array<std::vector<Step>, kTenants> lanes_;
  std::array<size_t, kTenants> next_{};
  std::array<uint32_t, kTenants> beats_{};
  std::array<uint32_t, kTenants> first_lasts_{};
  uint32_t overruns_ = 0;
  std::function<bool(int, const Step&)> hold_;
  std::vector<Close> closes_;
  int rotate_ = 0;
};

// A lane starts with a run of pairs (nothing, then a first beat with TLAST) and goes on with a random
// mix of whole jobs, runs of pairs, a cut before a whole job and a first beat with TLAST alone. The
// lane never ends on a job that sends nothing.
std::vector<Send> plan_sends(Generator& gen, size_t jobs, size_t lead) {
  std::vector<Send> sends;
  auto pairs = [&](size_t count) {
    for (size_t index = 0; index < count && sends.size() + 2 <= jobs; ++index) {
      sends.push_back(Send::nothing);
      sends.push_back(Send::first_last);
    }
  };
  pairs(lead);
  while (sends.size() < jobs) {
    const size_t left = jobs - sends.size();
    const uint32_t pick = gen.below(8);
    if (left >= 2 && pick < 3) {
      pairs(1 + gen.below(6));
    } else if (left >= 2 && pick == 3) {
      sends.push_back(Send::nothing);
      sends.push_back(Send::whole);
    } else if (pick == 4) {
      sends.push_back(Send::first_last);
    } else {
      sends.push_back(Send::whole);
    }
  }
  return sends;
}

struct RunStats {
  uint64_t doubles = 0;
  uint64_t longest = 0;
  uint32_t longest_tenants = 0;
  bool shared = false;
  std::array<uint64_t, kTenants> alone{};
  std::array<uint64_t, kTenants> in_row{};
};

// Runs of consecutive cycles in which a beat closed two jobs. Within one run no other beat of a
// tenant comes between its double closes, so they count as in a row for the tenant.
RunStats double_close_runs(const std::vector<Close>& closes) {
  RunStats stats;
  uint64_t run = 0;
  uint32_t tenants = 0;
  std::array<uint64_t, kTenants> counts{};
  uint64_t alone = 0;
  const Close* before = nullptr;
  for (const Close& close : closes) {
    const bool follows = before && before->jobs == 2 && close.cycle == before->cycle + 1;
    if (close.jobs != 2) {
      run = 0;
      alone = 0;
      before = &close;
      continue;
    }
    ++stats.doubles;
    if (!follows) {
      run = 0;
      tenants = 0;
      counts.fill(0);
    }
    alone = follows && before->tenant == close.tenant ? alone + 1 : 1;
    ++run;
    tenants |= 1u << close.tenant;
    ++counts[size_t(close.tenant)];
    size_t t = size_t(close.tenant);
    stats.alone[t] = std::max(stats.alone[t], alone);
    stats.in_row[t] = std::max(stats.in_row[t], counts[t]);
    if (run > stats.longest) {
      stats.longest = run;
      stats.longest_tenants = tenants;
    }
    if (run >= kSharedRun && tenants == tenant_mask(kTenants)) stats.shared = true;
    before = &close;
  }
  return stats;
}

std::string tenant_list(uint32_t mask) {
  std::string text;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (bit_of(mask, tenant)) text += (text.empty() ? "" : ",") + std::to_string(tenant);
  }
  return text.empty() ? "none" : text;
}

std::string counts_text(const std::array<uint64_t, kTenants>& counts) {
  std::string text;
  for (uint64_t count : counts) text += " " + std::to_string(count);
  return text;
}

// Four tenants with short jobs (1 layer of QPSK, N = 1 or 2, G = 8). Each tenant submits 64 jobs
// before any beat goes, and the rest of --jobs are submitted as those complete, while their beats go
// as soon as the block knows each job. On every stream one tenant runs its pairs alone first, then
// every tenant runs pairs at once. Every job is flagged when --apri is given, but one in eight.
int test_double_close_load(Bench& bench) {
  const Options& opt = bench.options();
  const bool flagged_run = opt.apri != "none";
  const uint32_t mask = tenant_mask(kTenants);
  enable(bench, mask);
  bench.set_backlog(kQueueDepth);
  const int per_tenant = std::clamp(opt.jobs, kQueueDepth, 256);

  std::array<std::vector<Job*>, kTenants> jobs;
  for (int index = 0; index < per_tenant; ++index) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      const uint32_t elems = 1 + bench.gen().below(2);
      const bool flagged = flagged_run && bench.gen().below(8) != 0;
      jobs[size_t(tenant)].push_back(&bench.add_job(tenant, short_spec(opt, elems, 1, 0, flagged)));
    }
  }

  std::vector<Stream> streams = element_streams(bench);
  if (flagged_run) streams.push_back(Stream::apri);
  std::vector<std::unique_ptr<CloseFeed>> feeds;
  std::map<const Job*, std::vector<Send>> planned;
  bool open = false;
  for (size_t index = 0; index < streams.size(); ++index) {
    const Stream stream = streams[index];
    feeds.push_back(std::make_unique<CloseFeed>(bench, stream));
    CloseFeed* feed = feeds.back().get();
    const int alone = int(index) % kTenants;
    const uint32_t alone_pairs = 10 + bench.gen().below(5);
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      std::vector<Job*> lane;
      for (Job* job : jobs[size_t(tenant)]) {
        if (stream != Stream::apri || is_flagged(*job)) lane.push_back(job);
      }
      size_t lead = 4 + bench.gen().below(5) + (tenant == alone ? alone_pairs : 0);
      std::vector<Send> sends = plan_sends(bench.gen(), lane.size(), lead);
      for (size_t position = 0; position < lane.size(); ++position) {
        planned[lane[position]].push_back(sends[position]);
        if (sends[position] == Send::nothing) continue;
        Step step;
        step.job = lane[position];
        step.whole = sends[position] == Send::whole;
        step.cuts = position > 0 && sends[position - 1] == Send::nothing;
        step.may_overrun = !step.whole && bench.gen().below(4) == 0;
        feed->add(tenant, step);
      }
    }
    feed->set_hold([&open, feed, alone, alone_pairs](int tenant, const Step& step) {
      if (step.job->index < kQueueDepth && !open) return true;
      return tenant != alone && feed->first_lasts(alone) < alone_pairs;
    });
    bench.drive_stream_directly(stream, [feed](StreamBeat& beat) { feed->drive(beat); });
  }

  bench.run_until(
      [&] {
        for (int tenant = 0; tenant < kTenants; ++tenant) {
          for (int index = 0; index < kQueueDepth; ++index) {
            if (!jobs[size_t(tenant)][size_t(index)]->submitted) return false;
          }
        }
        return true;
      },
      opt.max_cycles, "the first 64 submits of every tenant");
  open = true;
  std::printf("%d jobs a tenant submitted, streams opened in cycle %llu\n", kQueueDepth,
              (unsigned long long)bench.now());
  bench.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "every job");
  for (const auto& feed : feeds) bench.drive_stream_directly(feed->stream(), nullptr);
  finish(bench, std::string("double closes of four tenants") + (flagged_run ? ", flagged" : ""));

  // every job against the model, in submission order
  std::map<int, int> codes;
  int cut_missing = 0;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    uint64_t previous = 0;
    for (const Job* job : jobs[size_t(tenant)]) {
      std::string where = "tenant " + std::to_string(tenant) + " job " + std::to_string(job->index) + " tag " +
                          std::to_string(job->outcome.tag);
      JobDone done;
      if (!job->submitted || !bench.completion(tenant, job->outcome.tag, done)) {
        bench.fail(where + ": no completion in the model");
        continue;
      }
      ++codes[done.fault];
      if (!job->done) {
        bench.fail(where + ": never completed, fault " + std::to_string(done.fault) + " and " +
                   std::to_string(done.accepted) + " accepted in the model");
        continue;
      }
      if (job->received != done.accepted) {
        bench.fail(where + ": " + std::to_string(job->received) + " elements out, " +
                   std::to_string(done.accepted) + " accepted in the model");
      }
      if (job->done_cycle < previous) bench.fail(where + ": completed before the job before it");
      previous = job->done_cycle;
      const auto& sends = planned[job];
      bool cut_everywhere = std::all_of(sends.begin(), sends.end(), [](Send send) { return send == Send::nothing; });
      if (cut_everywhere && done.fault != kCut) ++cut_missing;
    }
  }
  if (cut_missing) {
    bench.fail(std::to_string(cut_missing) + " jobs that sent nothing on any stream were not cut in the model");
  }
  std::string tally;
  for (const auto& entry : codes) tally += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  std::printf("model completions by fault code:%s\n", tally.c_str());
  bench.read(reg::fault_log_status, [](uint32_t, uint32_t status) {
    std::printf("fault log %s entries to a full log\n", (status >> 8) & 1u ? "lost" : "lost no");
  });
  bench.axil_settle();

  // how long the double closes ran
  for (const auto& feed : feeds) {
    RunStats stats = double_close_runs(feed->closes());
    const char* name = stream_name(feed->stream());
    std::printf("%s stream: %zu closing beats, %llu closed two jobs (%u as overruns); longest run %llu cycles "
                "(tenants %s); per tenant, in consecutive cycles:%s, in a row within a run:%s\n",
                name, feed->closes().size(), (unsigned long long)stats.doubles, feed->overruns(),
                (unsigned long long)stats.longest, tenant_list(stats.longest_tenants).c_str(),
                counts_text(stats.alone).c_str(), counts_text(stats.in_row).c_str());
    if (*std::max_element(stats.alone.begin(), stats.alone.end()) < kAloneRun) {
      bench.fail(std::string(name) + " stream: no tenant closed two jobs in " + std::to_string(kAloneRun) +
                 " consecutive cycles");
    }
    if (!stats.shared) {
      bench.fail(std::string(name) + " stream: no run of " + std::to_string(kSharedRun) +
                 " consecutive cycles of double closes by all four tenants");
    }
  }
  return bench.errors();
}

}  // namespace

void add_double_close_load_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["double_close_load"] = test_double_close_load;
}

}  // namespace tb
