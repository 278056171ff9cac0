#include <algorithm>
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
constexpr int kEarlyLast = 8;
constexpr int kCut = 11;
constexpr int kQueueDepth = 64;
constexpr uint32_t kFaultLogDepth = 16;
constexpr uint64_t kFollowGap = 60;
constexpr uint32_t kRecordMask = 0x80000FFFu;

// One input stream of the owner driven from a fixed list of runs, each a job's beats from beat 0.
// A run may end early with TLAST on its last beat. A unit starts only while the owner's bit is high.
class Sequence {
 public:
  Sequence(Bench& bench, Stream stream) : bench_(bench), stream_(stream) {}

  Stream stream() const { return stream_; }
  void add(Job& job, uint32_t beats, bool last) { runs_.push_back({&job, beats, last}); }
  void open(uint64_t from) { from_ = from; }
  bool done() const { return next_ == runs_.size(); }
  const std::vector<uint64_t>& cycles() const { return cycles_; }

  void drive(StreamBeat& beat) {
    const uint64_t now = bench_.now();
    if (!from_ || now < from_ || done()) return;
    const Run& run = runs_[next_];
    const bool high = bit_of(bench_.tenant_ready(stream_), kOwner);
    if (unit_start(*run.job, stream_, position_) && !high) return;
    bench_.job_beat(*run.job, stream_, position_, beat);
    cycles_.push_back(now);
    if (++position_ < run.beats) return;
    beat.last = beat.last || run.last;
    position_ = 0;
    ++next_;
  }

 private:
  struct Run {
    Job* job;
    uint32_t beats;
    bool last;
  };

  Bench& bench_;
  Stream stream_;
  std::vector<Run> runs_;
  size_t next_ = 0;
  uint32_t position_ = 0;
  uint64_t from_ = 0;
  std::vector<uint64_t> cycles_;
};

bool on_build(const Bench& bench, Stream stream) {
  switch (stream) {
    case Stream::frontend: return bench.reduced();
    case Stream::apri: return true;
    default: return !bench.reduced();
  }
}

// Ten jobs of one tenant (--jobs), 1 layer of QPSK, N = 1, G = 8, L = 2, K = 0, budget 32, all
// submitted before any beat. On the stream of the case, each odd job sends only its first beat,
// with TLAST, in consecutive cycles, and each even job sends nothing, so every beat closes the
// even job before it with a cut and is then judged as the odd job's first beat. The other streams
// send every job whole from 60 cycles later.
int run_double_close(Bench& bench, Stream stream) {
  const Options& opt = bench.options();
  const std::string name = stream_name(stream);
  if (!on_build(bench, stream)) {
    bench.fail("the " + name + " stream is not a port of the " + (bench.reduced() ? "reduced" : "array") + " build");
    return bench.errors();
  }
  const int count = opt.jobs;
  if (count < 2 || count > kQueueDepth || count % 2) {
    bench.fail("--jobs must be even and from 2 to " + std::to_string(kQueueDepth));
    return bench.errors();
  }
  const bool flagged = stream == Stream::frontend || stream == Stream::apri;
  enable(bench, 1u << kOwner);
  bench.set_backlog(kQueueDepth);

  JobSpec spec = short_spec(opt, 1, 1, 0, flagged);
  spec.desc.budget = 32;

  Counters before = bench.model_counters(kOwner);
  std::vector<Job*> jobs;
  for (int index = 0; index < count; ++index) jobs.push_back(&bench.add_job(kOwner, spec));

  Sequence closing(bench, stream);
  std::vector<std::unique_ptr<Sequence>> following;
  std::vector<Stream> others = element_streams(bench);
  if (flagged) others.push_back(Stream::apri);
  for (Stream other : others) {
    if (other == stream) continue;
    following.push_back(std::make_unique<Sequence>(bench, other));
    for (Job* job : jobs) following.back()->add(*job, bench.stream_beats(*job, other), false);
  }
  for (size_t index = 1; index < jobs.size(); index += 2) closing.add(*jobs[index], 1, true);

  bool raised = false;
  bench.drive_stream_directly(stream, [&](StreamBeat& beat) {
    raised = raised || bit_of(bench.irq(), kOwner);
    closing.drive(beat);
  });
  for (const auto& sequence : following) {
    Sequence* pointer = sequence.get();
    bench.drive_stream_directly(pointer->stream(), [pointer](StreamBeat& beat) { pointer->drive(beat); });
  }

  bench.run_until(
      [&] {
        return std::all_of(jobs.begin(), jobs.end(), [](const Job* job) { return job->submitted || job->refused; });
      },
      opt.max_cycles, "every SUBMIT answered");
  uint64_t answered = 0;
  uint64_t known = 0;
  for (const Job* job : jobs) {
    answered = std::max(answered, job->submit_cycle);
    known = std::max(known, job->ready_cycle);
  }
  closing.open(known + 1);
  bench.run_until([&] { return closing.done(); }, opt.max_cycles,
                  "the beats of the next jobs on the " + name + " stream");
  const uint64_t follow = bench.now() + kFollowGap;
  for (const auto& sequence : following) sequence->open(follow);
  bench.run_until(
      [&] {
        for (const auto& sequence : following) {
          if (!sequence->done()) return false;
        }
        return bench.tenant_idle(kOwner);
      },
      opt.max_cycles, "every job complete");
  bench.drive_stream_directly(stream, nullptr);
  for (const auto& sequence : following) bench.drive_stream_directly(sequence->stream(), nullptr);
  finish(bench, "beats that close two jobs on the " + name + " stream");

  // beats of the next jobs back to back
  const std::vector<uint64_t>& cycles = closing.cycles();
  bool consecutive = cycles.size() == size_t(count / 2);
  for (size_t index = 1; index < cycles.size(); ++index) {
    consecutive = consecutive && cycles[index] == cycles[0] + index;
  }
  std::printf("%zu beats of the next jobs on the %s stream, cycles %llu to %llu, last SUBMIT answered in %llu\n",
              cycles.size(), name.c_str(), (unsigned long long)(cycles.empty() ? 0 : cycles.front()),
              (unsigned long long)(cycles.empty() ? 0 : cycles.back()), (unsigned long long)answered);
  if (!consecutive) bench.fail("the beats of the next jobs were not sent in consecutive cycles");

  // An even job is cut by the next job's beat and keeps no element. An odd job's beat carries
  // TLAST, which is early except on the a-priori stream, where it completes the job's one unit.
  uint32_t faults = 0;
  uint32_t elements = 0;
  const Job* last_faulted = nullptr;
  int last_code = 0;
  for (size_t index = 0; index < jobs.size(); ++index) {
    const Job& job = *jobs[index];
    const std::string what = "job " + std::to_string(index);
    if (index % 2 == 0) {
      expect_close(bench, job, kCut, 0, what + ", cut");
    } else if (stream == Stream::apri) {
      expect_whole(bench, job, what + ", whole a-priori unit");
      elements += job.spec.desc.elems;
      continue;
    } else {
      expect_close(bench, job, kEarlyLast, 0, what + ", first beat with TLAST");
    }
    ++faults;
    last_faulted = &job;
    last_code = index % 2 == 0 ? kCut : kEarlyLast;
  }
  Counters after = bench.model_counters(kOwner);
  expect_change(bench, before.faults, after.faults, faults, "FAULTS");
  expect_change(bench, before.elems_in, after.elems_in, elements, "ELEMS_IN");
  expect_change(bench, before.dropped, after.dropped, 0, "DROPPED");
  expect_change(bench, before.apri_dropped, after.apri_dropped, 0, "APRI_DROPPED");
  if (flagged) {
    uint32_t units = 0;
    for (const Job* job : jobs) units += apri_beats(job->spec.desc) * job->spec.desc.elems;
    expect_change(bench, before.apri_in, after.apri_in, stream == Stream::apri ? units / 2 : units, "APRI_IN");
  }

  // the last completion and the last fault, in submission order, since each stream closes in order
  const uint32_t page = reg::page(kOwner);
  const Job& last = *jobs.back();
  const uint32_t last_done_code = stream == Stream::apri ? 0 : kEarlyLast;
  bench.expect_read(page + reg::last_done, (1u << 31) | (last_done_code << 8) | uint32_t(last.outcome.tag),
                    "LAST_DONE", kRecordMask);
  if (last_faulted) {
    bench.expect_read(page + reg::last_fault,
                      (1u << 31) | (uint32_t(last_code) << 8) | uint32_t(last_faulted->outcome.tag), "LAST_FAULT",
                      kRecordMask);
  }
  // With no more faults than the log holds, none may be lost, so every predicted entry must have
  // been read from it.
  if (faults <= kFaultLogDepth) bench.expect_read(reg::fault_log_status, 0, "FAULT_LOG_STATUS after the run");
  bench.axil_settle();
  if (faults && !raised) bench.fail("irq of the tenant never rose");
  return bench.errors();
}

}  // namespace

void add_double_close_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["double_close_fe"] = [](Bench& bench) { return run_double_close(bench, Stream::frontend); };
  tests["double_close_apri"] = [](Bench& bench) { return run_double_close(bench, Stream::apri); };
  tests["double_close_antenna"] = [](Bench& bench) { return run_double_close(bench, Stream::antenna); };
  tests["double_close_channel"] = [](Bench& bench) { return run_double_close(bench, Stream::channel); };
}

}  // namespace tb
