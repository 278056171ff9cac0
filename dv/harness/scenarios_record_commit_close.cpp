#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "ready_model.h"
#include "scenario_util.h"

namespace tb {

void watch_record_done(const Bench* bench, int tenant);
uint64_t record_done_cycle(uint64_t cycle);

namespace {

constexpr int kTenant = 0;
constexpr int kOtherTenant = 2;
constexpr int kOverrun = 10;
constexpr int kCut = 11;
constexpr uint32_t kRSlots = 8;
constexpr uint32_t kCloses = kRSlots + 2;
constexpr uint32_t kAttempts = 2 * kCloses;
constexpr uint32_t kSharedAttempts = 20 * kCloses;
constexpr uint64_t kSweepOffsets = 9;
constexpr uint32_t kFirstVector = 1;
constexpr uint32_t kGroups = kRSlots + 2;
constexpr uint64_t kRiseLimit = 2000;
constexpr size_t kFrontend = size_t(Stream::frontend);
constexpr uint32_t kRecordMask = 0x80000FFFu;
constexpr uint32_t kTrafficJobs = 2;

// The ready model holds the tenant's bit low for a pending record until the record-done event that
// the release probe reports, so the last of those cycles is the cycle of the event.
class RecordWatch {
 public:
  explicit RecordWatch(Bench& bench) : bench_(bench) { restart(); }

  void restart() {
    counted_ = pending_cycles();
    first_ = 0;
    last_ = 0;
    rise_ = 0;
  }

  void sample() {
    uint64_t count = pending_cycles();
    if (count != counted_) {
      counted_ = count;
      if (!first_) first_ = bench_.now() - 1;
      last_ = bench_.now() - 1;
    }
    if (last_ && !rise_ && bench_.now() > last_ && bit_of(bench_.tenant_ready(Stream::frontend), kTenant)) {
      rise_ = bench_.now();
    }
  }

  uint64_t pending_from() const { return first_; }
  uint64_t done() const { return last_; }
  uint64_t rise() const { return rise_; }

 private:
  uint64_t pending_cycles() const {
    return bench_.ready_model().cases(Stream::frontend, ReadyCase::record_pending);
  }

  Bench& bench_;
  uint64_t counted_ = 0;
  uint64_t first_ = 0;
  uint64_t last_ = 0;
  uint64_t rise_ = 0;
};

bool run_watched(Bench& bench, RecordWatch& watch, const std::function<bool()>& until, uint64_t limit,
                 const std::string& what) {
  return bench.run_until(
      [&] {
        watch.sample();
        return until();
      },
      limit, what);
}

unsigned long long wide(uint64_t value) { return (unsigned long long)value; }

bool can_aim(Bench& bench, const std::string& test) {
  if (!bench.reduced()) {
    bench.fail("the " + test + " test needs the front-end stream of the reduced build");
    return false;
  }
  if (!bench.options().ready_bits) {
    bench.fail("the " + test + " test judges its beats through the tenant-ready model");
    return false;
  }
  return true;
}

// A group record is committed to the store before its record-done event. An overrun vector in the
// cycle before that event closes the job while the record is still pending, so the record is
// cancelled and its R slot must come back without a release entry.
int test_record_commit_close(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t page = reg::page(kTenant);
  if (!can_aim(bench, "record commit close")) return bench.errors();
  ReadyModel& ready = bench.ready_model();
  enable(bench, 1u << kTenant);

  JobSpec one_group = plain_spec(opt);
  one_group.desc.elems = one_group.desc.group;
  JobSpec long_job = plain_spec(opt);
  long_job.desc.elems = kGroups * long_job.desc.group;

  // first vector of the target job, held until one cycle before the record-done event
  const Job* target = nullptr;
  bool aiming = false;
  uint64_t lead = 0;
  uint64_t offered = 0;
  bench.hold_units(Stream::frontend, kTenant, [&](const Job& job, uint32_t unit) {
    if (&job != target || unit != kFirstVector) return true;
    if (!offered) offered = bench.now();
    return !aiming || bench.now() + 1 >= offered + lead;
  });
  auto release = [&] {
    target = nullptr;
    bench.hold_units(Stream::frontend, kTenant, nullptr);
  };

  // cycles from the first offer of the vector to the record-done event, from a clean group
  RecordWatch watch(bench);
  Job& probe = bench.add_job(kTenant, one_group);
  target = &probe;
  run_watched(bench, watch, [&] { return probe.done; }, opt.max_cycles / 8, "the clean job");
  expect_whole(bench, probe, "the clean job");
  if (!offered || !watch.done() || watch.done() <= offered) {
    bench.fail("no record-done event after the first vector of the clean job was offered");
    release();
    return bench.errors();
  }
  lead = watch.done() - offered;
  std::printf("clean job: record pending from cycle %llu, first vector offered in cycle %llu, record done in "
              "cycle %llu\n",
              wide(watch.pending_from()), wide(offered), wide(watch.done()));

  // overrun vectors one cycle before the record-done event, more times than the tenant has R slots
  aiming = true;
  uint32_t hits = 0;
  uint32_t attempts = 0;
  bool risen = true;
  while (hits < kCloses && attempts < kAttempts && risen && !bench.errors()) {
    ++attempts;
    JobSpec spec = one_group;
    spec.frontend.overrun_from_unit = int(kFirstVector);
    const uint64_t cancelled = ready.cases(Stream::frontend, ReadyCase::record_cancelled);
    Job& job = bench.add_job(kTenant, spec);
    target = &job;
    offered = 0;
    watch.restart();
    std::string what = "close " + std::to_string(attempts);
    if (!run_watched(bench, watch, [&] { return job.done; }, opt.max_cycles / 8, what + ": the job completes")) {
      break;
    }
    risen = run_watched(bench, watch, [&] { return watch.rise() != 0; }, kRiseLimit,
                        what + ": the front-end bit of tenant " + std::to_string(kTenant) + " rises again");

    const uint64_t close = job.closed_at[kFrontend];
    const uint64_t done = watch.done();
    const bool cancel = ready.cases(Stream::frontend, ReadyCase::record_cancelled) == cancelled + 1;
    const bool hit = job.overran && done && close + 1 == done && cancel;
    if (hit) {
      ++hits;
    } else if (done > offered && offered) {
      lead = done - offered;
    }
    const std::string rise = risen ? "bit high again in cycle " + std::to_string(watch.rise()) : "bit still low";
    std::printf("%s: record pending from cycle %llu, job closed in cycle %llu, record done in cycle %llu "
                "(close %+lld), %s, %s, %s\n",
                what.c_str(), wide(watch.pending_from()), wide(close), wide(done),
                (long long)close - (long long)done, cancel ? "record cancelled" : "group left open", rise.c_str(),
                hit ? "hit" : "missed");
    if (!risen) {
      bench.fail(what + ": the front-end bit of tenant " + std::to_string(kTenant) + " stayed low for " +
                 std::to_string(kRiseLimit) + " cycles after the record-done event, after " + std::to_string(hits) +
                 " closes one cycle before it");
      break;
    }
    if (job.overran) expect_close(bench, job, kOverrun, 0, what);
    bench.expect_read(page + reg::queue, 0, what + ": QUEUE after the job");
    bench.axil_settle();
  }
  release();
  std::printf("closed one cycle before the record-done event in %u of %u jobs, %u required\n", hits, attempts,
              kCloses);
  if (hits < kCloses) {
    bench.fail("closed one cycle before the record-done event " + std::to_string(hits) + " times, fewer than " +
               std::to_string(kCloses));
  }
  if (!risen) return bench.errors();

  // more groups than R slots, so every slot must have come back
  Job& last = bench.add_job(kTenant, long_job);
  run_watched(bench, watch, [&] { return last.done; }, opt.max_cycles / 4,
              "the job of " + std::to_string(kGroups) + " groups after the closes");
  expect_whole(bench, last, "the job of " + std::to_string(kGroups) + " groups after the closes");
  return finish(bench, "groups closed one cycle before their record is done");
}

// the beat aimed at a pending record: the open job's first vector, or the next job's record header
enum class Form { vector, header };

const char* form_name(Form form) { return form == Form::vector ? "first vector" : "next record header"; }

// A job's front-end beats from a given one, driven straight onto the port. The first goes in the
// chosen cycle whatever the bit, so it is an overrun when the bit is low, and the run ends there.
// Later units start only while the bit is high. The sources send nothing while the run is driven.
class DirectBeats {
 public:
  explicit DirectBeats(Bench& bench) : bench_(bench) {}

  void arm(const Job& job, uint32_t from, uint64_t cycle) {
    job_ = &job;
    next_ = from;
    cycle_ = cycle;
    sent_at_ = 0;
    high_ = false;
    finished_ = false;
  }

  // before each cycle
  void tick() {
    const bool active = job_ && !finished_ && bench_.now() >= cycle_;
    if (active == installed_) return;
    installed_ = active;
    if (active) {
      bench_.drive_stream_directly(Stream::frontend, [this](StreamBeat& beat) { drive(beat); });
    } else {
      bench_.drive_stream_directly(Stream::frontend, nullptr);
    }
  }

  bool finished() const { return finished_; }
  uint64_t sent_at() const { return sent_at_; }
  bool high() const { return high_; }

 private:
  void drive(StreamBeat& beat) {
    if (finished_) return;
    const bool high = bit_of(bench_.tenant_ready(Stream::frontend), job_->tenant);
    if (sent_at_ && unit_start(*job_, Stream::frontend, next_) && !high) return;
    bench_.job_beat(*job_, Stream::frontend, next_, beat);
    if (!sent_at_) {
      sent_at_ = bench_.now();
      high_ = high;
    }
    ++next_;
    finished_ = !high_ || next_ == bench_.stream_beats(*job_, Stream::frontend);
  }

  Bench& bench_;
  const Job* job_ = nullptr;
  uint32_t next_ = 0;
  uint64_t cycle_ = 0;
  uint64_t sent_at_ = 0;
  bool high_ = false;
  bool finished_ = false;
  bool installed_ = false;
};

// where an aimed beat landed against its record
struct Landing {
  uint64_t last_row = 0;
  uint64_t sent = 0;
  uint64_t done = 0;
  bool high = false;
  bool cancelled = false;
  bool risen = false;
};

// One-group jobs of the target tenant. Its source sends each record, and the aimed beat is driven
// a chosen number of cycles after the last R row. The other tenants of the mask run whole jobs
// meanwhile, topped up to kTrafficJobs each.
class Aimer {
 public:
  Aimer(Bench& bench, int tenant, uint32_t traffic)
      : bench_(bench), tenant_(tenant), traffic_(traffic), direct_(bench) {
    const Options& opt = bench.options();
    one_group_ = plain_spec(opt);
    one_group_.desc.elems = one_group_.desc.group;
    record_beats_ = 1 + one_group_.desc.layers;
    watch_record_done(&bench, tenant);
    enable(bench, traffic | (1u << tenant));
  }
  ~Aimer() {
    bench_.hold_stream(Stream::frontend, tenant_, nullptr);
    bench_.drive_stream_directly(Stream::frontend, nullptr);
    watch_record_done(nullptr, -1);
  }

  // cycles from the last R row of a clean job to its record-done event
  bool measure(uint64_t& latency) {
    Job& job = bench_.add_job(tenant_, one_group_);
    uint64_t last_row = 0;
    run(
        [&] {
          if (!last_row && job.sent[kFrontend] == record_beats_) last_row = bench_.now() - 1;
          return job.done;
        },
        bench_.options().max_cycles / 8, "the clean job");
    expect_whole(bench_, job, "the clean job");
    const uint64_t done = last_row ? record_done_cycle(last_row + 1) : 0;
    if (!done) {
      bench_.fail("no record-done event after the last R row of the clean job");
      return false;
    }
    latency = done - last_row;
    std::printf("clean job of tenant %d: last R row in cycle %llu, record done in cycle %llu, %llu cycles later\n",
                tenant_, wide(last_row), wide(done), wide(latency));
    return true;
  }

  // One job, and for a header the next job too, with the beat in cycle last R row + offset. It is
  // false when the jobs did not complete.
  bool land(Form form, uint64_t offset, Landing& landing, const std::string& what) {
    ReadyModel& ready = bench_.ready_model();
    const Counters before = bench_.model_counters(tenant_);
    const uint64_t cancels = ready.cases(Stream::frontend, ReadyCase::record_cancelled);
    const uint64_t opens = ready.cases(Stream::frontend, ReadyCase::group_left_open);

    JobSpec first_spec = one_group_;
    first_spec.frontend.cut_at = int(record_beats_);
    Job& first = bench_.add_job(tenant_, first_spec);
    Job* next = nullptr;
    if (form == Form::header) {
      JobSpec next_spec = one_group_;
      next_spec.scenario_driven = true;
      next = &bench_.add_job(tenant_, next_spec);
    }
    // the open job's record waits until the block knows the next job
    bench_.hold_stream(Stream::frontend, tenant_, [this, next](const Job&) {
      return !next || (next->submitted && bench_.now() > next->ready_cycle);
    });

    bool armed = false;
    const bool complete = run(
        [&] {
          if (!armed && first.sent[kFrontend] == record_beats_) {
            armed = true;
            landing.last_row = bench_.now() - 1;
            if (form == Form::vector) {
              direct_.arm(first, record_beats_, landing.last_row + offset);
            } else {
              direct_.arm(*next, 0, landing.last_row + offset);
            }
          }
          return armed && direct_.finished() && first.done && (!next || next->done) &&
                 record_done_cycle(landing.last_row + 1);
        },
        bench_.options().max_cycles / 8, what + ": the jobs complete");
    bench_.hold_stream(Stream::frontend, tenant_, nullptr);
    if (!complete) return false;

    landing.sent = direct_.sent_at();
    landing.high = direct_.high();
    landing.done = record_done_cycle(landing.last_row + 1);
    const uint64_t after_event = std::max(landing.done, landing.sent);
    landing.risen = landing.done && run([&] { return bench_.now() > after_event && high(); }, kRiseLimit,
                                           what + ": the front-end bit of tenant " + std::to_string(tenant_) +
                                               " rises again");

    // the ready model's reading of the close
    const uint64_t cancelled = ready.cases(Stream::frontend, ReadyCase::record_cancelled) - cancels;
    const uint64_t open = ready.cases(Stream::frontend, ReadyCase::group_left_open) - opens;
    const bool closed = form == Form::header || !landing.high;
    const bool cancel = closed && landing.sent < landing.done;
    landing.cancelled = cancelled == 1;
    if (landing.done && (cancelled != uint64_t(cancel) || open != uint64_t(closed && !cancel))) {
      bench_.fail(what + ": the ready model counted " + std::to_string(cancelled) + " cancelled records and " +
                  std::to_string(open) + " groups left open, expected " + std::to_string(int(cancel)) + " and " +
                  std::to_string(int(closed && !cancel)));
    }

    // codes, counters and the last completion and fault, from the model
    if (form == Form::header) expect_close(bench_, first, kCut, 0, what + ", the open job");
    Job& taker = next ? *next : first;
    if (landing.high) {
      expect_whole(bench_, taker, what + ", the job that takes the beat");
    } else {
      expect_close(bench_, taker, kOverrun, 0, what + ", the overrun job");
    }
    const Counters after = bench_.model_counters(tenant_);
    expect_change(bench_, before.dropped, after.dropped, landing.high ? 0 : 1, what + ": DROPPED");
    expect_change(bench_, before.faults, after.faults, uint32_t(form == Form::header) + uint32_t(!landing.high),
                  what + ": FAULTS");
    const uint32_t page = reg::page(tenant_);
    JobDone model;
    if (bench_.completion(tenant_, taker.outcome.tag, model)) {
      bench_.expect_read(page + reg::last_done, (1u << 31) | (uint32_t(model.fault) << 8) | uint32_t(model.tag),
                         what + ": LAST_DONE", kRecordMask);
    }
    const Job& faulted = landing.high ? first : taker;
    if (closed && bench_.completion(tenant_, faulted.outcome.tag, model)) {
      bench_.expect_read(page + reg::last_fault, (1u << 31) | (uint32_t(model.fault) << 8) | uint32_t(model.tag),
                         what + ": LAST_FAULT", kRecordMask);
    }
    bench_.expect_read(page + reg::queue, 0, what + ": QUEUE after the jobs");
    bench_.axil_settle();

    std::printf("%s: last R row in cycle %llu, %s in cycle %llu (%+lld), record done in cycle %llu (%+lld), bit %s, "
                "%s\n",
                what.c_str(), wide(landing.last_row), form_name(form), wide(landing.sent),
                (long long)(landing.sent - landing.last_row), wide(landing.done),
                (long long)landing.sent - (long long)landing.done, landing.high ? "high" : "low",
                cancelled ? "record cancelled" : open ? "group left open" : "vector taken");
    if (!landing.done) bench_.fail(what + ": no record-done event after the last R row");
    if (landing.done && !landing.risen) {
      bench_.fail(what + ": the front-end bit of tenant " + std::to_string(tenant_) + " stayed low for " +
                  std::to_string(kRiseLimit) + " cycles after the record-done event");
    }
    return true;
  }

  // a job of more groups than R slots after the closes, and the counters
  void close_out() {
    JobSpec long_spec = one_group_;
    long_spec.desc.elems = kGroups * long_spec.desc.group;
    Job& last = bench_.add_job(tenant_, long_spec);
    const std::string what = "the job of " + std::to_string(kGroups) + " groups of tenant " +
                             std::to_string(tenant_) + " after the closes";
    run([&] { return last.done; }, bench_.options().max_cycles / 4, what);
    traffic_ = 0;
    expect_whole(bench_, last, what);
    const Counters model = bench_.model_counters(tenant_);
    const uint32_t page = reg::page(tenant_);
    bench_.expect_read(page + reg::faults, model.faults, what + ": FAULTS");
    bench_.expect_read(page + reg::dropped, model.dropped, what + ": DROPPED");
    bench_.axil_settle();
    bench_.drain(bench_.options().max_cycles);
    for (const Job* job : others_) expect_whole(bench_, *job, "job of another tenant");
  }

 private:
  bool high() const { return bit_of(bench_.tenant_ready(Stream::frontend), tenant_); }

  bool run(const std::function<bool()>& until, uint64_t limit, const std::string& what) {
    return bench_.run_until(
        [&] {
          const bool stop = until();
          direct_.tick();
          top_up();
          return stop;
        },
        limit, what);
  }

  void top_up() {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      if (!bit_of(traffic_, tenant)) continue;
      uint32_t open = 0;
      for (const Job* job : others_) open += job->tenant == tenant && !job->done;
      for (; open < kTrafficJobs; ++open) others_.push_back(&bench_.add_job(tenant, plain_spec(bench_.options())));
    }
  }

  Bench& bench_;
  int tenant_;
  uint32_t traffic_;
  DirectBeats direct_;
  JobSpec one_group_;
  uint32_t record_beats_ = 0;
  std::vector<const Job*> others_;
};

// Beats one cycle before the record-done event until kCloses hits. Each beat is aimed by the
// latency from the last R row to the record-done event seen most often so far.
int aimed_closes(Bench& bench, Form form, int tenant, uint32_t traffic) {
  const std::string name = form == Form::vector ? "record commit close" : "record commit cut";
  if (!can_aim(bench, name)) return bench.errors();
  Aimer aimer(bench, tenant, traffic);
  uint64_t latency = 0;
  if (!aimer.measure(latency)) return bench.errors();
  std::map<uint64_t, uint32_t> latencies{{latency, 1}};

  // another tenant's traffic moves the record-done event by up to tens of cycles
  const uint32_t limit = traffic ? kSharedAttempts : kAttempts;
  uint32_t hits = 0;
  uint32_t attempts = 0;
  bool going = true;
  while (hits < kCloses && attempts < limit && going && !bench.errors()) {
    ++attempts;
    Landing landing;
    const std::string what = "close " + std::to_string(attempts);
    going = aimer.land(form, latency - 1, landing, what) && landing.risen;
    if (!landing.high && landing.sent + 1 == landing.done && landing.cancelled) ++hits;
    if (!landing.done) continue;
    ++latencies[landing.done - landing.last_row];
    for (const auto& [cycles, count] : latencies) {
      if (count > latencies[latency]) latency = cycles;
    }
  }
  std::printf("%s of tenant %d one cycle before the record-done event in %u of %u attempts, %u required\n",
              form_name(form), tenant, hits, attempts, kCloses);
  if (hits < kCloses) {
    bench.fail(std::string(form_name(form)) + " one cycle before the record-done event " + std::to_string(hits) +
               " times, fewer than " + std::to_string(kCloses));
  }
  if (!going) return bench.errors();
  aimer.close_out();
  return finish(bench, std::string("groups closed by a ") + form_name(form) + " one cycle before their record is done");
}

// The beat at every offset from the last R row through the cycle after the record-done event.
// Tags are 8 bits and a job's completion is found by its tag, so each tenant in turn takes
// kSweepOffsets offsets.
int sweep(Bench& bench, Form form) {
  if (!can_aim(bench, "record commit sweep")) return bench.errors();
  uint64_t offset = 1;
  uint64_t last_offset = 0;
  for (int tenant = 0; tenant < kTenants && (!last_offset || offset <= last_offset); ++tenant) {
    Aimer aimer(bench, tenant, 0);
    uint64_t latency = 0;
    if (!aimer.measure(latency)) return bench.errors();
    if (!last_offset) last_offset = latency + 1;
    for (uint64_t segment = 0; segment < kSweepOffsets && offset <= last_offset; ++segment, ++offset) {
      uint32_t landed = 0;
      uint32_t attempts = 0;
      while (landed < kCloses && attempts < kAttempts) {
        ++attempts;
        Landing landing;
        const std::string what = "offset " + std::to_string(offset) + " job " + std::to_string(attempts);
        const bool going = aimer.land(form, offset, landing, what) && landing.risen;
        landed += landing.sent == landing.last_row + offset && landing.done == landing.last_row + latency;
        if (!going || bench.errors()) return bench.errors();
      }
      std::printf("tenant %d offset %llu (%+lld against the record-done event): %u of %u jobs landed, %u required\n",
                  tenant, wide(offset), (long long)offset - (long long)latency, landed, attempts, kCloses);
      if (landed < kCloses) {
        bench.fail("offset " + std::to_string(offset) + ": " + std::to_string(landed) + " jobs landed, fewer than " +
                   std::to_string(kCloses));
        return bench.errors();
      }
    }
    aimer.close_out();
  }
  return finish(bench, std::string("a ") + form_name(form) + " at every cycle against the record's commit");
}

}  // namespace

void add_record_commit_close_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["record_commit_close"] = test_record_commit_close;
  tests["record_commit_cut"] = [](Bench& bench) { return aimed_closes(bench, Form::header, kTenant, 0); };
  tests["record_commit_close_tenant2"] = [](Bench& bench) {
    return aimed_closes(bench, Form::vector, kOtherTenant, 1u << kTenant);
  };
  tests["record_commit_cut_tenant2"] = [](Bench& bench) {
    return aimed_closes(bench, Form::header, kOtherTenant, 1u << kTenant);
  };
  tests["record_commit_sweep"] = [](Bench& bench) { return sweep(bench, Form::vector); };
  tests["record_commit_sweep_cut"] = [](Bench& bench) { return sweep(bench, Form::header); };
}

}  // namespace tb
