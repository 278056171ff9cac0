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

constexpr int kOwner = 0;
constexpr uint64_t kKnownAfter = 8;
constexpr int kQueueDepth = 64;
constexpr uint64_t kTrialCycles = 20000;
constexpr uint64_t kBarrierLimit = 256;
// one-element jobs that start each round, one a-priori beat each, as many as the a-priori buffer holds
constexpr int kSingleJobs = 32;

std::vector<Stream> input_streams(const Bench& bench, bool flagged) {
  std::vector<Stream> streams = element_streams(bench);
  if (flagged) streams.push_back(Stream::apri);
  return streams;
}

// One input stream driven by the scenario. Each tenant's jobs are sent in submission order, a job's
// first beat from 8 cycles after its SUBMIT answer and from the cycle after the close of the job
// before it, and a unit only while the tenant's bit is high. Among the tenants with a beat to send,
// the one with the most beats left in its job goes first. With a barrier, a job's last beat also
// waits until every tenant that has a job going on the stream can send its last beat, or until the
// barrier has waited its limit, and the waiting last beats then go one a cycle.
class Feed {
 public:
  struct Close {
    uint64_t cycle;
    int tenant;
  };

  Feed(Bench& bench, Stream stream) : bench_(bench), stream_(stream) {}

  Stream stream() const { return stream_; }
  void add(Job& job) { lanes_[size_t(job.tenant)].push_back(&job); }
  void set_hold(std::function<bool(const Job&, uint32_t)> hold) { hold_ = std::move(hold); }
  void set_barrier(uint64_t limit) { barrier_limit_ = limit; }
  uint32_t position(int tenant) const { return beats_[size_t(tenant)]; }
  const Job* current(int tenant) const {
    return lanes_[size_t(tenant)].empty() ? nullptr : lanes_[size_t(tenant)].front();
  }
  uint64_t started(const Job& job) const { return lookup(started_, job); }
  uint64_t closed(const Job& job) const { return lookup(closed_, job); }
  const std::vector<Close>& closes() const { return closes_; }

  void drive(StreamBeat& beat) {
    const uint64_t now = bench_.now();
    const uint32_t ready = bench_.tenant_ready(stream_);

    // tenants whose job may go on, and those of them at their job's last beat
    uint32_t going = 0;
    uint32_t at_last = 0;
    uint32_t can_send = 0;
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      const auto& lane = lanes_[size_t(tenant)];
      if (lane.empty()) continue;
      const Job& job = *lane.front();
      uint32_t sent = beats_[size_t(tenant)];
      if (sent == 0 && (!job.submitted || now < job.submit_cycle + kKnownAfter)) continue;
      if (hold_ && hold_(job, sent)) continue;
      going |= 1u << tenant;
      if (unit_start(job, stream_, sent) && !bit_of(ready, tenant)) continue;
      can_send |= 1u << tenant;
      if (sent + 1 == bench_.stream_beats(job, stream_)) at_last |= 1u << tenant;
    }
    uint32_t blocked = 0;
    if (barrier_limit_) {
      released_ &= at_last;
      if (!released_ && at_last) {
        if (!waiting_since_) waiting_since_ = now;
        if (at_last == going || now >= waiting_since_ + barrier_limit_) {
          released_ = at_last;
          waiting_since_ = 0;
        }
      }
      blocked = at_last & ~released_;
    }

    int chosen = -1;
    uint32_t most = 0;
    bool first_released = false;
    for (int offset = 0; offset < kTenants; ++offset) {
      int tenant = (rotate_ + offset) % kTenants;
      if (!bit_of(can_send & ~blocked, tenant)) continue;
      const Job& job = *lanes_[size_t(tenant)].front();
      bool released = bit_of(released_, tenant);
      uint32_t left = bench_.stream_beats(job, stream_) - beats_[size_t(tenant)];
      if (chosen < 0 || (released && !first_released) || (released == first_released && left > most)) {
        chosen = tenant;
        most = left;
        first_released = released;
      }
    }
    if (chosen < 0) return;

    auto& lane = lanes_[size_t(chosen)];
    Job& job = *lane.front();
    uint32_t& sent = beats_[size_t(chosen)];
    bench_.job_beat(job, stream_, sent, beat);
    if (sent == 0) started_[&job] = now;
    if (++sent == bench_.stream_beats(job, stream_)) {
      closed_[&job] = now;
      closes_.push_back({now, chosen});
      released_ &= ~(1u << chosen);
      lane.erase(lane.begin());
      sent = 0;
    }
    rotate_ = (chosen + 1) % kTenants;
  }

 private:
  static uint64_t lookup(const std::map<const Job*, uint64_t>& table, const Job& job) {
    auto found = table.find(&job);
    return found == table.end() ? 0 : found->second;
  }

  Bench& bench_;
  Stream stream_;
  std::array<std::vector<Job*>, kTenants> lanes_;
  std::array<uint32_t, kTenants> beats_{};
  std::function<bool(const Job&, uint32_t)> hold_;
  uint64_t barrier_limit_ = 0;
  uint64_t waiting_since_ = 0;
  uint32_t released_ = 0;
  std::map<const Job*, uint64_t> started_;
  std::map<const Job*, uint64_t> closed_;
  std::vector<Close> closes_;
  int rotate_ = 0;
};

using Feeds = std::vector<std::unique_ptr<Feed>>;

Feeds attach_feeds(Bench& bench, bool flagged) {
  Feeds feeds;
  for (Stream stream : input_streams(bench, flagged)) {
    feeds.push_back(std::make_unique<Feed>(bench, stream));
    Feed* feed = feeds.back().get();
    bench.drive_stream_directly(stream, [feed](StreamBeat& beat) { feed->drive(beat); });
  }
  return feeds;
}

void detach_feeds(Bench& bench, const Feeds& feeds) {
  for (const auto& feed : feeds) bench.drive_stream_directly(feed->stream(), nullptr);
}

void add_to_feeds(const Feeds& feeds, Job& job) {
  for (const auto& feed : feeds) {
    if (feed->stream() == Stream::apri && !is_flagged(job)) continue;
    feed->add(job);
  }
}

// First beat at the SUBMIT answer plus 8

// the streams held, whether job A is sent, and the cycle of A's close against B's SUBMIT answer
struct EdgeTrial {
  uint32_t streams = 0;
  bool previous = true;
  int offset = 0;
};

std::string stream_set(const Feeds& feeds, uint32_t streams) {
  std::string text;
  for (size_t index = 0; index < feeds.size(); ++index) {
    if (!bit_of(streams, int(index))) continue;
    text += (text.empty() ? "" : " and ") + std::string(stream_name(feeds[index]->stream()));
  }
  return text;
}

// Job A, one element, is sent up to its last beat on the streams of the trial and then waits. Job B,
// one element, is submitted, and A's last beats go in the cycle given by the offset against B's
// SUBMIT answer. An offset of 1 or more is timed from the answer. An earlier one is timed from the
// submit request with the shortest request-to-answer delay seen so far, so it can miss by up to the
// random AW and W delays, and the caller tries again. B's first beat on every stream goes at the
// answer plus 8 when the tenant's bit allows it.
bool run_edge_trial(Bench& bench, const Feeds& feeds, const EdgeTrial& trial, const JobSpec& spec,
                    uint64_t& shortest_answer) {
  Counters before = bench.model_counters(kOwner);
  Job* previous = nullptr;
  Job* next = nullptr;
  uint64_t requested = 0;
  auto release = [&](uint64_t now) {
    bool answered = next && next->submitted;
    if (trial.offset >= 1 || shortest_answer == ~uint64_t(0)) {
      return answered && now >= next->submit_cycle + uint64_t(std::max(trial.offset, 1));
    }
    return requested && now + uint64_t(-trial.offset) >= requested + shortest_answer;
  };
  for (size_t index = 0; index < feeds.size(); ++index) {
    const Stream stream = feeds[index]->stream();
    const bool held = bit_of(trial.streams, int(index));
    feeds[index]->set_hold([&, stream, held](const Job& job, uint32_t beat) {
      if (!held || &job != previous || beat + 1 != bench.stream_beats(job, stream)) return false;
      return !release(bench.now());
    });
  }

  if (trial.previous) {
    previous = &bench.add_job(kOwner, spec);
    add_to_feeds(feeds, *previous);
    bench.run_until(
        [&] {
          for (size_t index = 0; index < feeds.size(); ++index) {
            const Feed& feed = *feeds[index];
            uint32_t beats = bench.stream_beats(*previous, feed.stream());
            bool waiting = feed.current(kOwner) == previous && feed.position(kOwner) + 1 == beats;
            if (bit_of(trial.streams, int(index)) && !waiting) return false;
          }
          return true;
        },
        kTrialCycles, "job A at its last beats");
  }
  // the other streams send what they can meanwhile
  uint64_t settle = bench.now() + 32;
  bench.run_until([&] { return bench.now() >= settle && bench.axil_idle(); }, kTrialCycles, "a quiet control port");

  requested = bench.now();
  next = &bench.add_job(kOwner, spec);
  add_to_feeds(feeds, *next);
  bench.run_until([&] { return bench.tenant_idle(kOwner) && bench.axil_idle(); }, kTrialCycles, "jobs A and B");
  for (const auto& feed : feeds) feed->set_hold(nullptr);
  if (!next->submitted) return false;

  const uint64_t answer = next->submit_cycle;
  shortest_answer = std::min(shortest_answer, answer - requested);
  bool reached = true;
  std::string line = "B's SUBMIT answered in cycle " + std::to_string(answer) + ",";
  for (size_t index = 0; index < feeds.size(); ++index) {
    const Feed& feed = *feeds[index];
    uint64_t first = feed.started(*next);
    bool held = bit_of(trial.streams, int(index));
    line += std::string(" ") + stream_name(feed.stream()) + " first beat " +
            (first ? "at +" + std::to_string(int64_t(first - answer)) : std::string("never"));
    if (held && first != answer + kKnownAfter) reached = false;
    if (!previous) continue;
    int64_t close = int64_t(feed.closed(*previous)) - int64_t(answer);
    line += " after A's close at " + std::string(close >= 0 ? "+" : "") + std::to_string(close);
    if (held && close != trial.offset) reached = false;
  }
  std::printf("%s%s\n", line.c_str(), reached ? "" : " (not the timing aimed at)");

  std::string what = (previous ? "offset " + std::to_string(trial.offset) : std::string("no job before")) + " on " +
                     stream_set(feeds, trial.streams);
  if (previous) expect_whole(bench, *previous, "job A, " + what);
  expect_whole(bench, *next, "job B, " + what);
  Counters after = bench.model_counters(kOwner);
  expect_change(bench, before.dropped, after.dropped, 0, "DROPPED, " + what);
  expect_change(bench, before.faults, after.faults, 0, "FAULTS, " + what);
  expect_change(bench, before.elems_in, after.elems_in, previous ? 2 : 1, "ELEMS_IN, " + what);
  return reached;
}

int test_first_beat_at_8(Bench& bench) {
  const Options& opt = bench.options();
  enable(bench, 1u << kOwner);
  bench.set_backlog(kQueueDepth);
  Feeds feeds = attach_feeds(bench, true);
  const JobSpec spec = short_spec(opt, 1, 1, 0, true);
  const int first_offset = -2;
  const int last_offset = int(kKnownAfter) - 1;
  const int tries = 12;
  uint64_t shortest_answer = ~uint64_t(0);

  // the tenant's first job, then one after every earlier job has completed
  const uint32_t every = (1u << feeds.size()) - 1;
  if (!run_edge_trial(bench, feeds, {every, false, 0}, spec, shortest_answer)) {
    bench.fail("the first job's first beats were not sent at the SUBMIT answer plus 8");
  }
  if (!run_edge_trial(bench, feeds, {every, false, 0}, spec, shortest_answer)) {
    bench.fail("the first beats after a quiet tenant were not sent at the SUBMIT answer plus 8");
  }

  // each stream alone, then every stream together; the reduced build's front-end stream waits for
  // the a-priori unit of its vector, so its streams are held one at a time only
  std::vector<uint32_t> sets;
  for (size_t index = 0; index < feeds.size(); ++index) sets.push_back(1u << index);
  if (!bench.reduced()) sets.push_back(every);

  // a trial that fails is not repeated, and a run with many errors stops early
  int missed = 0;
  for (uint32_t streams : sets) {
    for (int offset = first_offset; offset <= last_offset && bench.errors() < 40; ++offset) {
      bool reached = false;
      for (int attempt = 0; attempt < tries && !reached; ++attempt) {
        int errors = bench.errors();
        reached = run_edge_trial(bench, feeds, {streams, true, offset}, spec, shortest_answer);
        if (bench.errors() != errors) break;
      }
      if (!reached) {
        ++missed;
        std::printf("offset %d on %s not reached\n", offset, stream_set(feeds, streams).c_str());
      }
    }
  }
  detach_feeds(bench, feeds);
  finish(bench, "first beats at the SUBMIT answer plus 8");
  if (missed) bench.fail(std::to_string(missed) + " timings not reached");
  return bench.errors();
}

// Four tenants closing short jobs back to back

// closes of two tenants in consecutive cycles of one stream, and the longest run of such closes
struct CloseRuns {
  uint64_t pairs = 0;
  uint64_t longest = 0;
};

CloseRuns close_runs(const std::vector<Feed::Close>& closes) {
  CloseRuns runs;
  uint64_t run = 1;
  for (size_t index = 1; index < closes.size(); ++index) {
    const Feed::Close& before = closes[index - 1];
    const Feed::Close& close = closes[index];
    if (close.cycle == before.cycle + 1 && close.tenant != before.tenant) {
      ++runs.pairs;
      ++run;
    } else {
      run = 1;
    }
    runs.longest = std::max(runs.longest, run);
  }
  return runs;
}

// cycles in which jobs of two or more tenants close, each on its own stream
uint64_t shared_close_cycles(const Feeds& feeds) {
  std::map<uint64_t, uint32_t> tenants;
  for (const auto& feed : feeds) {
    for (const auto& close : feed->closes()) tenants[close.cycle] |= 1u << close.tenant;
  }
  uint64_t cycles = 0;
  for (const auto& entry : tenants) cycles += (entry.second & (entry.second - 1)) != 0;
  return cycles;
}

// Every tenant holds a backlog of short jobs (1 to 3 elements, minimum group). The jobs are sent in
// rounds of 64 a tenant, so that each round starts with the tenant's window and list full and ends
// with both empty. A round starts with 32 jobs of one element a tenant, which the a-priori stream
// closes in every cycle while the tenants' units fit in their buffers. Every job is flagged when
// --apri is given.
int test_short_jobs_four_tenants(Bench& bench) {
  const Options& opt = bench.options();
  const bool flagged = opt.apri != "none";
  const uint32_t mask = (1u << kTenants) - 1;
  enable(bench, mask);
  bench.set_backlog(kQueueDepth);
  Feeds feeds = attach_feeds(bench, flagged);
  const int rounds = std::max(1, (opt.jobs + kQueueDepth - 1) / kQueueDepth);
  const int per_tenant = rounds * kQueueDepth;

  std::array<std::vector<Job*>, kTenants> jobs;
  std::vector<uint32_t> elements(kTenants, 0);
  for (int index = 0; index < per_tenant; ++index) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      uint32_t layers = 1 + bench.gen().below(uint32_t(std::clamp(opt.layers, 1, 2)));
      uint32_t qam = 0;
      for (uint32_t layer = 0; layer < layers; ++layer) qam |= bench.gen().below(2) << (2 * layer);
      uint32_t elems = index % kQueueDepth < kSingleJobs ? 1 : 1 + bench.gen().below(3);
      Job& job = bench.add_job(tenant, short_spec(opt, elems, layers, qam, flagged));
      add_to_feeds(feeds, job);
      jobs[size_t(tenant)].push_back(&job);
      elements[size_t(tenant)] += elems;
    }
  }

  int open = -1;
  for (const auto& feed : feeds) {
    feed->set_hold([&open](const Job& job, uint32_t beat) { return beat == 0 && job.index / kQueueDepth > open; });
    feed->set_barrier(kBarrierLimit);
  }
  for (int round = 0; round < rounds; ++round) {
    bench.run_until(
        [&] {
          for (int tenant = 0; tenant < kTenants; ++tenant) {
            for (int index = round * kQueueDepth; index < (round + 1) * kQueueDepth; ++index) {
              if (!jobs[size_t(tenant)][size_t(index)]->submitted) return false;
            }
          }
          return true;
        },
        opt.max_cycles, "the submits of round " + std::to_string(round));
    open = round;
    std::printf("round %d: %d jobs a tenant submitted, streams opened in cycle %llu\n", round, kQueueDepth,
                (unsigned long long)bench.now());
  }
  bench.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "every round");
  for (const auto& feed : feeds) feed->set_hold(nullptr);
  detach_feeds(bench, feeds);
  finish(bench, std::string("short jobs of four tenants") + (flagged ? ", flagged" : ""));

  for (int tenant = 0; tenant < kTenants; ++tenant) {
    for (const Job* job : jobs[size_t(tenant)]) expect_whole(bench, *job, "short job");
    Counters counters = bench.model_counters(tenant);
    std::string who = "tenant " + std::to_string(tenant) + " ";
    if (counters.dropped != 0) bench.fail(who + "DROPPED " + std::to_string(counters.dropped) + " in the model");
    if (counters.faults != 0) bench.fail(who + "FAULTS " + std::to_string(counters.faults) + " in the model");
    if (counters.elems_out != elements[size_t(tenant)]) {
      bench.fail(who + "ELEMS_OUT " + std::to_string(counters.elems_out) + " in the model, expected " +
                 std::to_string(elements[size_t(tenant)]));
    }
  }
  for (const auto& feed : feeds) {
    CloseRuns runs = close_runs(feed->closes());
    std::printf("%s stream: %zu closes, %llu in the cycle after a close of another tenant, longest run %llu\n",
                stream_name(feed->stream()), feed->closes().size(), (unsigned long long)runs.pairs,
                (unsigned long long)runs.longest);
    if (2 * runs.pairs < feed->closes().size() || runs.longest < uint64_t(kTenants)) {
      bench.fail(std::string(stream_name(feed->stream())) +
                 " stream: too few closes of different tenants in consecutive cycles");
    }
  }
  if (feeds.size() > 1) {
    uint64_t shared = shared_close_cycles(feeds);
    std::printf("cycles with closes of two or more tenants on different streams: %llu\n", (unsigned long long)shared);
    if (!shared) bench.fail("no cycle with closes of two tenants on different streams");
  }
  return bench.errors();
}

}  // namespace

void add_ingress_edge_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["first_beat_at_8"] = test_first_beat_at_8;
  tests["short_jobs_four_tenants"] = test_short_jobs_four_tenants;
}

}  // namespace tb
