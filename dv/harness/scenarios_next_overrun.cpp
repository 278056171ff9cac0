#include <algorithm>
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

namespace {

constexpr int kOwner = 0;
constexpr int kEarlyLast = 8;
constexpr int kOverrun = 10;
constexpr int kCut = 11;
constexpr uint32_t kAntennaElements = 32;
constexpr uint32_t kChannelMatrices = 2;
// longer than the QR takes for a 64x8 matrix, so a count that holds this long has settled
constexpr uint64_t kSettle = 1000;
constexpr uint64_t kLearnCycles = 10;
constexpr uint64_t kCaseLimit = 400000;

// a count that has not changed for the given cycles
class Settled {
 public:
  explicit Settled(uint64_t cycles) : cycles_(cycles) {}
  bool check(uint64_t value, uint64_t now) {
    if (!seen_ || value != value_) {
      seen_ = true;
      value_ = value;
      since_ = now;
    }
    return now >= since_ + cycles_;
  }

 private:
  uint64_t cycles_;
  bool seen_ = false;
  uint64_t value_ = 0;
  uint64_t since_ = 0;
};

void setup_owner_and_traffic(Bench& bench, std::vector<Job*>& others) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  }
  bench.set_enables((1u << opt.tenants) - 1);
  bench.axil_settle();
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 1; tenant < opt.tenants; ++tenant) others.push_back(&bench.add_job(tenant, base_spec(opt)));
  }
}

Injection& injection_of(Job& job, Stream stream) {
  switch (stream) {
    case Stream::antenna: return job.spec.antenna;
    case Stream::channel: return job.spec.chan;
    default: return job.spec.frontend;
  }
}

// vectors among the first beats of a job's front-end stream; a record is its header and n rows
uint32_t vectors_before(const Job& job, uint32_t beats) {
  const auto& starts = job.frontend_unit_start;
  uint32_t vectors = 0;
  for (uint32_t beat = 0; beat < beats && beat < starts.size(); ++beat) {
    bool header = starts[beat] && beat + 1 < starts.size() && !starts[beat + 1];
    if (header) {
      beat += job.spec.desc.layers;
      continue;
    }
    if (starts[beat]) ++vectors;
  }
  return vectors;
}

struct Case {
  enum Stop { partial_full, boundary_full, pending_record, stalled_output, room } stop;
  bool full;
  const char* what;
};

struct Snapshot {
  Counters counters;
  uint64_t cuts = 0;
  uint64_t overruns = 0;
  uint64_t first_lasts = 0;
};

Snapshot take_snapshot(Bench& bench, Stream stream) {
  ReadyModel& ready = bench.ready_model();
  Snapshot snapshot;
  snapshot.counters = bench.model_counters(kOwner);
  snapshot.cuts = ready.cases(stream, ReadyCase::cut);
  snapshot.overruns = ready.cases(stream, ReadyCase::overrun);
  snapshot.first_lasts = ready.cases(stream, ReadyCase::first_last);
  return snapshot;
}

// Send beat 0 of the next job directly, with TLAST as given, in the first cycle in which the
// owner's bit is low (full) or high. It returns the bit seen with the beat.
bool send_next_beat(Bench& bench, Stream stream, const Job& next, bool full, bool last, bool& sent,
                    uint64_t& sent_cycle) {
  StreamBeat cut;
  bench.job_beat(next, stream, 0, cut);
  cut.last = last;
  bool bit_at_beat = false;
  bench.drive_stream_directly(stream, [&](StreamBeat& beat) {
    if (sent || bench.now() <= next.ready_cycle) return;
    bool high = bit_of(bench.tenant_ready(stream), kOwner);
    if (high == full) return;
    beat = cut;
    bit_at_beat = high;
    sent = true;
    sent_cycle = bench.now();
  });
  bench.run_until([&] { return sent; }, 20000, "the next job's beat");
  bench.drive_stream_directly(stream, nullptr);
  return bit_at_beat;
}

// the checks shared by every case, from the rules of a cut, an overrun and an early TLAST
bool judge_case(Bench& bench, Stream stream, const Case& item, const Snapshot& before, const Job& job,
                const Job& next, const Job& later, uint32_t accepted, bool sent, bool bit_at_beat) {
  ReadyModel& ready = bench.ready_model();
  std::string what = std::string("next job's beat, ") + item.what;
  std::printf("%s: the tenant's bit %d at the beat, the current job stopped after %u beats\n", what.c_str(),
              int(bit_at_beat), job.sent[size_t(stream)]);
  expect_close(bench, job, kCut, accepted, "job cut, " + std::string(item.what));
  expect_close(bench, next, item.full ? kOverrun : kEarlyLast, 0, "next job, " + std::string(item.what));
  expect_whole(bench, later, "job after them");

  Counters now = bench.model_counters(kOwner);
  uint32_t dropped = item.full ? 1 : 0;
  expect_change(bench, before.counters.dropped, now.dropped, dropped, "DROPPED");
  expect_change(bench, before.counters.elems_in, now.elems_in, accepted + later.spec.desc.elems, "ELEMS_IN");
  expect_change(bench, before.counters.faults, now.faults, 2, "FAULTS");

  bool events = ready.cases(stream, ReadyCase::cut) - before.cuts == 1 &&
                ready.cases(stream, ReadyCase::overrun) - before.overruns == dropped &&
                ready.cases(stream, ReadyCase::first_last) - before.first_lasts == 1 - dropped;
  if (!events) {
    bench.fail(what + ": the ready model did not see the cut and the " + (item.full ? "overrun" : "early TLAST"));
  }
  return events && sent && bit_at_beat != item.full;
}

// A beat of the next job on the antenna or channel stream while the current job is open there, as
// top_apri_next_overrun does on the a-priori stream. The other stream of the current job is held,
// so its units stay in the buffer. With the buffer full the beat is also an overrun, so both jobs
// close in its cycle: the current one cut with its complete units, the next one overrun with
// none, and the beat is dropped and counted. With room, a cut beat that carries TLAST is taken
// and closes the next job with an early TLAST. The next job sends nothing else, so the job after
// it cuts it on the other stream.
int array_next_overrun(Bench& bench, Stream stream) {
  const Options& opt = bench.options();
  const bool antenna = stream == Stream::antenna;
  const char* name = antenna ? "antenna" : "channel";
  if (bench.reduced()) {
    bench.fail(std::string("the ") + name + " stream is not a port of the reduced build");
    return bench.errors();
  }
  const Stream other = antenna ? Stream::channel : Stream::antenna;
  JobSpec spec = base_spec(opt);
  spec.desc.flags = 0;
  const uint32_t group = spec.desc.group;
  const uint32_t unit = antenna ? 4 : 8 * spec.desc.layers;
  const uint32_t capacity = antenna ? kAntennaElements : kChannelMatrices;
  JobSpec current_spec = spec;
  current_spec.desc.elems = antenna ? std::max<uint32_t>(spec.desc.elems, 2 * kAntennaElements)
                                    : std::max<uint32_t>(spec.desc.elems, 8 * group);
  std::vector<Job*> others;
  setup_owner_and_traffic(bench, others);

  const std::vector<Case> cases = {
      {Case::partial_full, true, "buffer full with a partial unit"},
      {Case::boundary_full, true, "buffer full at a unit boundary"},
      {Case::room, false, "room, the cut beat carrying TLAST"},
  };

  ReadyModel& ready = bench.ready_model();
  int reached = 0;
  for (const Case& item : cases) {
    bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "the tenant idle before the case");
    Snapshot before = take_snapshot(bench, stream);

    JobSpec following = spec;
    following.scenario_driven = true;
    bool open = false;
    bool sent = false;
    Job& job = bench.add_job(kOwner, current_spec);
    Job& next = bench.add_job(kOwner, following);
    Job& later = bench.add_job(kOwner, spec);
    Job* job_pointer = &job;
    Job* later_pointer = &later;
    bench.hold_stream(other, kOwner, [&open, job_pointer](const Job& held) { return &held != job_pointer || open; });
    // The job starts once the block knows of the next one, and the job after them once the block
    // has learned of it as the ingest job.
    uint64_t sent_cycle = 0;
    Job* next_pointer = &next;
    bench.hold_stream(stream, kOwner, [&, job_pointer, next_pointer, later_pointer](const Job& held) {
      if (&held == job_pointer) return next_pointer->submitted && bench.now() > next_pointer->ready_cycle;
      return &held != later_pointer || (sent && bench.now() >= sent_cycle + kLearnCycles);
    });

    // Each later unit of the job waits until the count has settled. A room case stops a beat into
    // unit 2 (channel, after the QR has taken the first two) or unit 5 (antenna).
    Settled units(antenna ? 16 : kSettle);
    if (item.stop == Case::room) injection_of(job, stream).cut_at = int((antenna ? 5 : 2) * unit + 1);
    bench.hold_units(stream, kOwner, [&](const Job& held, uint32_t) {
      if (&held != job_pointer) return true;
      uint32_t used = ready.units_used(stream, kOwner);
      if (!units.check(used, bench.now())) return false;
      if (item.stop == Case::partial_full && used + 1 == capacity && bit_of(bench.tenant_ready(stream), kOwner)) {
        injection_of(*job_pointer, stream).cut_at = int(held.sent[size_t(stream)] + 1);
      }
      return true;
    });

    Settled stopped(antenna ? 16 : kSettle);
    bench.run_until(
        [&] {
          uint32_t beats = job.sent[size_t(stream)];
          bool steady = stopped.check(beats, bench.now());
          if (!next.submitted || !steady || beats == 0) return false;
          if (item.stop == Case::room) return job.closed[size_t(stream)];
          bool low = !bit_of(bench.tenant_ready(stream), kOwner);
          if (!low || ready.units_used(stream, kOwner) != capacity) return false;
          if (item.stop == Case::partial_full) return job.closed[size_t(stream)];
          return beats % unit == 0;
        },
        kCaseLimit, std::string("the current job's ") + name + " beats, " + item.what);
    if (item.stop == Case::boundary_full) injection_of(job, stream).cut_at = int(job.sent[size_t(stream)]);
    bench.hold_units(stream, kOwner, nullptr);

    uint32_t complete = job.sent[size_t(stream)] / unit;
    bool bit_at_beat = send_next_beat(bench, stream, next, item.full, !item.full, sent, sent_cycle);
    open = true;
    bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "the jobs around the cut");
    bench.hold_stream(other, kOwner, nullptr);
    bench.hold_stream(stream, kOwner, nullptr);

    uint32_t accepted = antenna ? complete : std::min(job.spec.desc.elems, complete * group);
    reached += judge_case(bench, stream, item, before, job, next, later, accepted, sent, bit_at_beat);
  }
  finish(bench, std::string("a beat of the next job on the ") + name + " stream");
  for (const Job* job : others) expect_whole(bench, *job, "job of another tenant");
  if (reached != int(cases.size())) {
    bench.fail(std::to_string(reached) + " of " + std::to_string(cases.size()) +
               " cases of the next job's beat reached");
  }
  return bench.errors();
}

// The same on the front-end stream. The bit is low while the record of the group just sent is
// pending, and again once the owner's output has been stalled long enough to fill its reorder
// buffer and vector queue. The beat of the next job is judged as a record header in every case.
int test_frontend_next_overrun(Bench& bench) {
  const Options& opt = bench.options();
  const Stream stream = Stream::frontend;
  if (!bench.reduced()) {
    bench.fail("the front-end stream is not a port of the array build");
    return bench.errors();
  }
  JobSpec spec = base_spec(opt);
  spec.desc.flags = 0;
  const uint32_t layers = spec.desc.layers;
  const uint32_t group = spec.desc.group;
  JobSpec current_spec = spec;
  current_spec.desc.elems = std::max<uint32_t>(spec.desc.elems, 16 * group);
  std::vector<Job*> others;
  setup_owner_and_traffic(bench, others);

  const std::vector<Case> cases = {
      {Case::pending_record, true, "record of group 1 pending"},
      {Case::stalled_output, true, "the output stalled"},
      {Case::room, false, "room, the cut beat carrying TLAST"},
  };

  int reached = 0;
  for (const Case& item : cases) {
    bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "the tenant idle before the case");
    Snapshot before = take_snapshot(bench, stream);

    JobSpec following = spec;
    following.scenario_driven = true;
    bool sent = false;
    Job& job = bench.add_job(kOwner, current_spec);
    Job& next = bench.add_job(kOwner, following);
    Job& later = bench.add_job(kOwner, spec);
    Job* job_pointer = &job;
    Job* later_pointer = &later;
    // The job starts once the block knows of the next one, and the job after them once the block
    // has learned of it as the ingest job.
    uint64_t sent_cycle = 0;
    Job* next_pointer = &next;
    bench.hold_stream(stream, kOwner, [&, job_pointer, next_pointer, later_pointer](const Job& held) {
      if (&held == job_pointer) return next_pointer->submitted && bench.now() > next_pointer->ready_cycle;
      return &held != later_pointer || (sent && bench.now() >= sent_cycle + kLearnCycles);
    });

    const uint32_t rows_end = uint32_t(record_header_beat(job, 1)) + 1 + layers;
    if (item.stop == Case::pending_record) job.spec.frontend.cut_at = int(rows_end);
    if (item.stop == Case::room) job.spec.frontend.cut_at = int(rows_end + 3);
    if (item.stop == Case::stalled_output) bench.set_stall(kOwner, true);

    Settled stopped(kSettle);
    bench.run_until(
        [&] {
          uint32_t beats = job.sent[size_t(stream)];
          if (!next.submitted) return false;
          if (item.stop != Case::stalled_output) return beats == uint32_t(job.spec.frontend.cut_at);
          bool steady = stopped.check(beats, bench.now());
          return steady && beats > 0 && !bit_of(bench.tenant_ready(stream), kOwner);
        },
        kCaseLimit, std::string("the current job's front-end beats, ") + item.what);
    const uint32_t stop = job.sent[size_t(stream)];
    if (item.stop == Case::stalled_output) {
      job.spec.frontend.cut_at = int(stop);
      bool header = stop < job.frontend_unit_start.size() && stop + 1 < job.frontend_unit_start.size() &&
                    !job.frontend_unit_start[stop + 1];
      std::printf("the current job waits at beat %u, %s\n", stop, header ? "a record header" : "a vector");
      if (stop >= job.frontend_beats.size()) bench.fail("the stalled output never stopped the current job");
    }

    bool bit_at_beat = send_next_beat(bench, stream, next, item.full, !item.full, sent, sent_cycle);
    bench.set_stall(kOwner, false);
    bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "the jobs around the cut");
    bench.hold_stream(stream, kOwner, nullptr);

    reached += judge_case(bench, stream, item, before, job, next, later, vectors_before(job, stop), sent, bit_at_beat);
  }
  finish(bench, "a beat of the next job on the front-end stream");
  for (const Job* job : others) expect_whole(bench, *job, "job of another tenant");
  if (reached != int(cases.size())) {
    bench.fail(std::to_string(reached) + " of " + std::to_string(cases.size()) +
               " cases of the next job's beat reached");
  }
  return bench.errors();
}

}  // namespace

void add_next_overrun_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["antenna_next_overrun"] = [](Bench& bench) { return array_next_overrun(bench, Stream::antenna); };
  tests["channel_next_overrun"] = [](Bench& bench) { return array_next_overrun(bench, Stream::channel); };
  tests["frontend_next_overrun"] = test_frontend_next_overrun;
}

}  // namespace tb
