#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "ready_model.h"

namespace tb {

namespace {

constexpr int kTenant = 0;
constexpr int kOther = 1;
constexpr uint32_t kAntennaElements = 32;
constexpr uint32_t kChannelMatrices = 2;
constexpr uint32_t kQBuffers = 4;
constexpr uint32_t kGroup = 8;
// a job of one matrix more than the channel buffer and the Q buffers hold, and of more elements
// than the antenna buffer
constexpr uint32_t kFillElements = kGroup * (kChannelMatrices + kQBuffers + 1);
constexpr uint64_t kSettle = 12;
constexpr uint64_t kQrSettle = 400;
constexpr uint64_t kFlushLimit = 20000;

uint32_t pack_code(const Cplx16& value) {
  return uint32_t(uint16_t(value[0])) | (uint32_t(uint16_t(value[1])) << 16);
}

// beats that a scenario drives itself, one a cycle per stream, in the order given; a gated beat
// waits for the tenant's ready bit on the port, as a source waits before it starts a unit
class Feeder {
 public:
  explicit Feeder(Bench& bench) : bench_(bench) {
    for (Stream stream : {Stream::antenna, Stream::channel, Stream::frontend}) {
      bench.drive_stream_directly(stream, [this, stream](StreamBeat& beat) { next(stream, beat); });
    }
  }

  ~Feeder() {
    for (Stream stream : {Stream::antenna, Stream::channel, Stream::frontend}) {
      bench_.drive_stream_directly(stream, nullptr);
    }
  }

  uint32_t total(const Job& job, Stream stream) const {
    const Descriptor& desc = job.spec.desc;
    switch (stream) {
      case Stream::antenna: return 4 * desc.elems;
      case Stream::channel: return 8 * desc.layers * uint32_t(job.data.channel.size());
      default: return uint32_t(job.frontend_beats.size());
    }
  }

  uint32_t unit(const Job& job, Stream stream) const {
    return stream == Stream::antenna ? 4 : 8 * job.spec.desc.layers;
  }

  bool starts_unit(const Job& job, Stream stream, uint32_t index) const {
    if (stream == Stream::frontend) return job.frontend_unit_start[index] != 0;
    return index % unit(job, stream) == 0;
  }

  uint32_t position(const Job& job, Stream stream) const {
    auto found = cursor_.find(&job);
    return found == cursor_.end() ? 0 : found->second[size_t(stream)];
  }

  StreamBeat beat_of(const Job& job, Stream stream, uint32_t index) const {
    StreamBeat beat;
    beat.valid = true;
    beat.tenant = job.tenant;
    beat.tag = job.outcome.tag;
    beat.last = index + 1 == total(job, stream);
    if (stream == Stream::antenna) {
      const auto& received = job.data.received[index / 4];
      for (uint32_t port = 0; port < 16; ++port) beat.words[port] = pack_code(received[16 * (index % 4) + port]);
    } else if (stream == Stream::channel) {
      uint32_t per_matrix = 8 * job.spec.desc.layers;
      const auto& channel = job.data.channel[index / per_matrix];
      uint32_t within = index % per_matrix;
      for (uint32_t row = 0; row < 8; ++row) {
        beat.words[row] = pack_code(channel[(within / 8) * kPorts + 8 * (within % 8) + row]);
      }
    } else {
      const auto& words = job.frontend_beats[index];
      std::copy(words.begin(), words.end(), beat.words.begin());
    }
    return beat;
  }

  // the next count beats of the job, the last of them with TLAST when early_last is set; with
  // gated cleared the first of them goes out whatever the ready bit is
  void beats(const Job& job, Stream stream, uint32_t count, bool early_last = false, bool gated = true) {
    uint32_t& next = cursor_[&job][size_t(stream)];
    for (uint32_t item = 0; item < count && next < total(job, stream); ++item) {
      bool start = starts_unit(job, stream, next) && (gated || item > 0);
      StreamBeat beat = beat_of(job, stream, next++);
      if (early_last && item + 1 == count) beat.last = true;
      queues_[size_t(stream)].push_back({beat, start, nullptr});
    }
  }

  void units(const Job& job, Stream stream, uint32_t count) { beats(job, stream, count * unit(job, stream)); }
  void rest(const Job& job, Stream stream) { beats(job, stream, total(job, stream)); }

  // a beat that does not move the job on: a copy of its next beat, or one with another tag
  void copy(const Job& job, Stream stream, std::function<bool()> when = nullptr) {
    queues_[size_t(stream)].push_back({beat_of(job, stream, position(job, stream)), false, std::move(when)});
  }
  void stray(const Job& job, Stream stream, int tag) {
    StreamBeat beat = beat_of(job, stream, position(job, stream));
    beat.tag = tag & 0xFF;
    beat.last = false;
    queues_[size_t(stream)].push_back({beat, true, nullptr});
  }

  bool idle() const { return queues_[0].empty() && queues_[1].empty() && queues_[2].empty(); }
  bool flush(const std::string& what, uint64_t limit = kFlushLimit) {
    return bench_.run_until([this] { return idle(); }, limit, what);
  }

 private:
  struct Entry {
    StreamBeat beat;
    bool gated;
    std::function<bool()> when;
  };

  void next(Stream stream, StreamBeat& beat) {
    auto& queue = queues_[size_t(stream)];
    if (queue.empty()) return;
    const Entry& entry = queue.front();
    if (entry.gated && !((bench_.tenant_ready(stream) >> entry.beat.tenant) & 1u)) return;
    if (entry.when && !entry.when()) return;
    beat = entry.beat;
    queue.pop_front();
  }

  Bench& bench_;
  std::array<std::deque<Entry>, 3> queues_;
  std::map<const Job*, std::array<uint32_t, 3>> cursor_;
};

class ReadyBits {
 public:
  ReadyBits(Bench& bench) : bench_(bench), feed_(bench), model_(bench.ready_model()) {}

  int run();

 private:
  JobSpec spec(uint32_t elems) const {
    JobSpec job = base_spec(bench_.options(), 4);
    job.desc.layers = 1;
    job.desc.qam = qam_field({4}, 1);
    job.desc.group = kGroup;
    job.desc.elems = elems;
    job.desc.list = 4;
    job.desc.sparse = 2;
    job.desc.budget = 32;
    job.scenario_driven = true;
    return job;
  }

  Job& submit(uint32_t elems, int tenant = kTenant) {
    Job& job = bench_.add_job(tenant, spec(elems));
    Job* pointer = &job;
    bench_.run_until([pointer] { return pointer->submitted || pointer->refused; }, 20000, "a submit");
    uint64_t ready = job.ready_cycle;
    bench_.run_until([this, ready] { return bench_.now() >= ready; }, 100, "the ingress to learn of a job");
    return job;
  }

  void settle(uint64_t cycles) {
    uint64_t stop = bench_.now() + cycles;
    bench_.run_until([this, stop] { return bench_.now() >= stop; }, cycles + 1, "a pause");
  }

  void flush(const std::string& what) {
    feed_.flush(what);
    settle(kSettle);
  }

  bool expect_used(Stream stream, uint32_t used, const std::string& what) {
    uint32_t held = model_.units_used(stream, kTenant);
    if (held == used) return true;
    bench_.fail(what + ": the model holds " + std::to_string(held) + " units, the step needs " + std::to_string(used));
    return false;
  }

  void wait_done(std::vector<Job*> jobs, const std::string& what) {
    bench_.run_until(
        [&jobs] {
          for (Job* job : jobs) {
            if (!job->done) return false;
          }
          return true;
        },
        bench_.options().max_cycles, what);
  }

  // the other stream holds the units back: elements wait for their matrix, and a matrix waits
  // for a free Q buffer once the QR holds all four for elements that have not come
  uint32_t capacity(Stream stream) const { return stream == Stream::antenna ? kAntennaElements : kChannelMatrices; }
  Stream other(Stream stream) const { return stream == Stream::antenna ? Stream::channel : Stream::antenna; }

  // units of the stream needed to leave `used` units in its buffer
  uint32_t fill_units(Stream stream, uint32_t used) const { return stream == Stream::antenna ? used : used + kQBuffers; }

  void fill(const Job& job, Stream stream, uint32_t used, const std::string& what) {
    feed_.units(job, stream, fill_units(stream, used));
    flush(what);
    if (stream == Stream::channel) settle(kQrSettle);
    expect_used(stream, used, what);
  }

  void full_and_freed(Stream stream);
  void first_last(Stream stream);
  void cut_while_low(Stream stream);
  void cut_with_last(Stream stream);
  void overrun(Stream stream);
  void disable(Stream stream);
  void reset(Stream stream);
  bool check_cases();

  Bench& bench_;
  Feeder feed_;
  ReadyModel& model_;
};

// the last room taken by a unit, a first beat with another tag one unit short of full, and the
// room given back as the other stream lets the units go
void ReadyBits::full_and_freed(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " buffer full and freed";
  Job& job = submit(kFillElements);
  fill(job, stream, capacity(stream) - 1, what);
  feed_.stray(job, stream, job.outcome.tag + 128);
  flush(what + ": a first beat with another tag");
  feed_.units(job, stream, 1);
  flush(what + ": the last unit");
  expect_used(stream, capacity(stream), what);
  feed_.rest(job, other(stream));
  feed_.rest(job, stream);
  flush(what + ": the rest of the job");
  wait_done({&job}, what);
}

// an early TLAST on the first beat of a unit one unit short of full starts no unit
void ReadyBits::first_last(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " TLAST on a first beat";
  Job& job = submit(kFillElements);
  fill(job, stream, capacity(stream) - 1, what);
  feed_.beats(job, stream, 1, true);
  flush(what);
  expect_used(stream, capacity(stream) - 1, what);
  feed_.rest(job, other(stream));
  flush(what + ": the other stream");
  wait_done({&job}, what);
}

// the next job's first beat cuts a partial unit of a full buffer, and is an overrun
void ReadyBits::cut_while_low(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " cut while full";
  Job& job = submit(kFillElements);
  Job& next = submit(8);
  fill(job, stream, capacity(stream) - 1, what);
  feed_.beats(job, stream, 2);
  flush(what + ": a partial unit");
  expect_used(stream, capacity(stream), what);
  feed_.beats(next, stream, 1, false, false);
  flush(what + ": the next job's first beat");
  feed_.rest(job, other(stream));
  feed_.rest(next, other(stream));
  flush(what + ": the other stream");
  wait_done({&job, &next}, what);
}

// the next job's first beat cuts a partial unit and carries TLAST, so it starts no unit
void ReadyBits::cut_with_last(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " cut with TLAST";
  Job& job = submit(40);
  Job& next = submit(8);
  Job& after = submit(16);
  feed_.units(job, stream, 1);
  feed_.beats(job, stream, 2);
  feed_.beats(next, stream, 1, true);
  flush(what);
  feed_.rest(job, other(stream));
  feed_.rest(next, other(stream));
  flush(what + ": the other stream");

  // and a cut by a first beat that goes on as a unit of the next job
  Job& last = submit(8);
  feed_.units(after, stream, 1);
  feed_.beats(after, stream, 1);
  feed_.rest(last, stream);
  feed_.rest(after, other(stream));
  feed_.rest(last, other(stream));
  flush(what + ": a cut that starts a unit");
  wait_done({&job, &next, &after, &last}, what);
}

// a first beat while the buffer is full
void ReadyBits::overrun(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " overrun";
  Job& job = submit(kFillElements);
  fill(job, stream, capacity(stream), what);
  feed_.beats(job, stream, 1, false, false);
  flush(what);
  feed_.rest(job, other(stream));
  flush(what + ": the other stream");
  wait_done({&job}, what);
}

// the tenant disabled in mid-unit, a beat dropped, and enabled again
void ReadyBits::disable(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " disable in mid-unit";
  Job& job = submit(16);
  feed_.units(job, stream, 1);
  feed_.beats(job, stream, 2);
  flush(what);
  bench_.set_enables(1u << kOther);
  bench_.axil_settle();
  feed_.copy(job, stream);
  flush(what + ": a beat while disabled");
  bench_.set_enables((1u << kTenant) | (1u << kOther));
  bench_.axil_settle();
  feed_.rest(job, stream);
  feed_.rest(job, other(stream));
  flush(what + ": the rest of the job");
  wait_done({&job}, what);
}

// a tenant reset in mid-unit, with the register accesses of the first cycles after it ends
void ReadyBits::reset(Stream stream) {
  std::string what = std::string(stream == Stream::antenna ? "antenna" : "channel") + " tenant reset in mid-unit";
  Job& job = submit(16);
  feed_.units(job, stream, 1);
  feed_.beats(job, stream, 2);
  feed_.units(job, other(stream), 1);
  flush(what);
  // a beat in the first cycle of the reset, which is dropped and counted
  bench_.reset_tenant(kTenant, true);
  feed_.copy(job, stream, [this] { return model_.resetting(kTenant); });
  flush(what + ": a beat during the reset");
  bench_.run_until([this] { return !model_.resetting(kTenant); }, 20000, what + ": the end of the reset");
  bench_.axil_settle();
  bench_.configure(kTenant, 1, 32, bench_.options().clip, bench_.options().threshold, 0xFFFFF);
  bench_.set_enables((1u << kTenant) | (1u << kOther));
  bench_.axil_settle();

  Job& after = submit(16);
  feed_.rest(after, stream);
  feed_.rest(after, other(stream));
  flush(what + ": a job after the reset");
  wait_done({&after}, what);
}

bool ReadyBits::check_cases() {
  std::vector<ReadyCase> needed = {
      ReadyCase::full,      ReadyCase::freed,   ReadyCase::started,        ReadyCase::first_last,
      ReadyCase::partial,   ReadyCase::wrong_tag, ReadyCase::cut,          ReadyCase::overrun,
      ReadyCase::disabled,  ReadyCase::tenant_reset, ReadyCase::reset_mid_unit, ReadyCase::enabled_after_reset,
      ReadyCase::held_tag,  ReadyCase::held_cut,
  };
  bool all = true;
  model_.print_cases();
  for (Stream stream : {Stream::antenna, Stream::channel}) {
    for (ReadyCase item : needed) {
      if (model_.cases(stream, item)) continue;
      bench_.fail(std::string(stream == Stream::antenna ? "antenna" : "channel") + " case never reached: " +
                  ready_case_name(item));
      all = false;
    }
  }
  return all;
}

int ReadyBits::run() {
  const Options& opt = bench_.options();
  for (int tenant : {kTenant, kOther}) bench_.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench_.set_enables((1u << kTenant) | (1u << kOther));
  bench_.axil_settle();

  for (Stream stream : {Stream::antenna, Stream::channel}) {
    full_and_freed(stream);
    first_last(stream);
    cut_while_low(stream);
    cut_with_last(stream);
    overrun(stream);
    disable(stream);
    reset(stream);
    if (bench_.errors()) break;
  }

  bench_.drain(opt.max_cycles);
  bench_.final_checks();
  bench_.report("tenant-ready bits");
  check_cases();
  return bench_.errors();
}

// The front-end bit, with the tenant's issue stopped (CTX_QUOTA and LEND_LIMIT 0) so that the store
// reads no vector and gives back no place or slot until the step lets it go.
class FrontendReadyBits {
 public:
  FrontendReadyBits(Bench& bench) : bench_(bench), feed_(bench), model_(bench.ready_model()) {}

  int run();

 private:
  JobSpec spec(uint32_t elems, uint32_t group) const {
    JobSpec job = base_spec(bench_.options(), 4);
    job.desc.layers = 1;
    job.desc.qam = qam_field({4}, 1);
    job.desc.group = group;
    job.desc.elems = elems;
    job.desc.list = 4;
    job.desc.sparse = 2;
    job.desc.budget = 32;
    job.scenario_driven = true;
    return job;
  }

  Job& submit(uint32_t elems, uint32_t group = 8) {
    Job& job = bench_.add_job(kTenant, spec(elems, group));
    Job* pointer = &job;
    bench_.run_until([pointer] { return pointer->submitted || pointer->refused; }, 20000, "a submit");
    uint64_t ready = job.ready_cycle;
    bench_.run_until([this, ready] { return bench_.now() >= ready; }, 100, "the ingress to learn of a job");
    return job;
  }

  void settle(uint64_t cycles) {
    uint64_t stop = bench_.now() + cycles;
    bench_.run_until([this, stop] { return bench_.now() >= stop; }, cycles + 1, "a pause");
  }

  void hold_issue(bool held) {
    bench_.write(reg::ctx_quota(kTenant), held ? 0 : 32);
    bench_.write(reg::lend_limit, held ? 0 : 512);
    bench_.axil_settle();
  }

  // the bit low for a while with beats waiting, then the issue let go
  void held_then_released(const std::string& what) {
    settle(kQrSettle);
    if (feed_.idle()) bench_.fail(what + ": every beat went out while the tenant could not issue");
    hold_issue(false);
    feed_.flush(what + ": the beats after the issue resumed", bench_.options().max_cycles / 4);
  }

  void wait_done(std::vector<Job*> jobs, const std::string& what) {
    bench_.run_until(
        [&jobs] {
          for (Job* job : jobs) {
            if (!job->done) return false;
          }
          return true;
        },
        bench_.options().max_cycles, what);
    hold_issue(true);
  }

  void credits_spent();
  void reserve();
  void slots_full();
  void left_open();
  void cancelled();
  void row_cuts();
  void disable_and_reset();

  Bench& bench_;
  Feeder feed_;
  ReadyModel& model_;
};

// one group of 64 vectors spends every credit, the last vector on one credit
void FrontendReadyBits::credits_spent() {
  Job& job = submit(64, 64);
  feed_.rest(job, Stream::frontend);
  feed_.flush("64 vectors");
  settle(kQrSettle);
  Job& next = submit(8);
  feed_.rest(next, Stream::frontend);
  held_then_released("a record with no credit");
  wait_done({&job, &next}, "every credit spent");
}

// a group larger than the credits stops one credit short of its next vector
void FrontendReadyBits::reserve() {
  Job& job = submit(96, 96);
  feed_.rest(job, Stream::frontend);
  held_then_released("a vector one credit short");
  wait_done({&job}, "the reserve credit");
}

// eight one-vector jobs take every R slot, and the ninth record waits for one
void FrontendReadyBits::slots_full() {
  bench_.set_backlog(16);
  std::vector<Job*> jobs;
  for (int index = 0; index < 9; ++index) {
    Job& job = submit(1);
    jobs.push_back(&job);
    feed_.rest(job, Stream::frontend);
    if (index < 8) feed_.flush("a one-vector job");
  }
  held_then_released("a record with every R slot in use");
  wait_done(jobs, "every R slot in use");
  bench_.set_backlog(bench_.options().backlog);
}

// the next job's header cuts a group whose record is done, so a release entry is written
void FrontendReadyBits::left_open() {
  Job& job = submit(64, 64);
  Job& next = submit(16);
  feed_.beats(job, Stream::frontend, 12);
  feed_.flush("an open group");
  settle(kSettle);
  feed_.rest(next, Stream::frontend);
  feed_.flush("a cut in the vector phase");
  hold_issue(false);
  wait_done({&job, &next}, "a group left open");
}

// a vector right behind the last R row is an overrun while the record is pending, and cancels it
void FrontendReadyBits::cancelled() {
  Job& job = submit(8);
  Job& after = submit(8);
  feed_.beats(job, Stream::frontend, 2);
  feed_.beats(job, Stream::frontend, 1, false, false);
  feed_.flush("a vector behind the record");
  settle(kSettle);
  feed_.rest(after, Stream::frontend);
  feed_.flush("the job after the cancelled record");
  hold_issue(false);
  wait_done({&job, &after}, "a cancelled record");
}

// a cut in the row phase, TLAST on a header, a header with another tag, and an overrun header
void FrontendReadyBits::row_cuts() {
  Job& job = submit(8);
  Job& next = submit(8);
  Job& early = submit(8);
  feed_.beats(job, Stream::frontend, 1);
  feed_.rest(next, Stream::frontend);
  feed_.flush("a cut in the row phase");
  feed_.stray(early, Stream::frontend, early.outcome.tag + 128);
  feed_.beats(early, Stream::frontend, 1, true);
  feed_.flush("TLAST on a record header");
  hold_issue(false);
  wait_done({&job, &next, &early}, "the row-phase cut");

  // an overrun header: the credits spent first
  Job& filler = submit(64, 64);
  Job& after = submit(8);
  feed_.rest(filler, Stream::frontend);
  feed_.flush("64 vectors");
  settle(kQrSettle);
  feed_.beats(after, Stream::frontend, 1, false, false);
  feed_.flush("an overrun header");
  hold_issue(false);
  wait_done({&filler, &after}, "the overrun header");
}

// the tenant disabled in the row phase, then reset in the vector phase
void FrontendReadyBits::disable_and_reset() {
  const Options& opt = bench_.options();
  Job& job = submit(8);
  feed_.beats(job, Stream::frontend, 1);
  feed_.flush("a record header");
  bench_.set_enables(1u << kOther);
  bench_.axil_settle();
  feed_.copy(job, Stream::frontend);
  feed_.flush("a row while disabled");
  bench_.set_enables((1u << kTenant) | (1u << kOther));
  bench_.axil_settle();
  feed_.beats(job, Stream::frontend, 4);
  feed_.flush("the row and three vectors");
  settle(kSettle);

  bench_.reset_tenant(kTenant, true);
  feed_.copy(job, Stream::frontend, [this] { return model_.resetting(kTenant); });
  feed_.flush("a vector during the reset");
  bench_.run_until([this] { return !model_.resetting(kTenant); }, 20000, "the end of the reset");
  bench_.axil_settle();
  bench_.configure(kTenant, 1, 0, opt.clip, opt.threshold, 0xFFFFF);
  bench_.set_enables((1u << kTenant) | (1u << kOther));
  bench_.axil_settle();
  Job& after = submit(16);
  feed_.rest(after, Stream::frontend);
  feed_.flush("a job after the reset");
  hold_issue(false);
  wait_done({&after}, "a job after the reset");
}

int FrontendReadyBits::run() {
  const Options& opt = bench_.options();
  for (int tenant : {kTenant, kOther}) bench_.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench_.set_enables((1u << kTenant) | (1u << kOther));
  bench_.axil_settle();
  hold_issue(true);

  credits_spent();
  reserve();
  slots_full();
  left_open();
  cancelled();
  row_cuts();
  disable_and_reset();

  hold_issue(false);
  bench_.drain(opt.max_cycles);
  bench_.final_checks();
  bench_.report("front-end tenant-ready bit");

  model_.print_cases();
  const ReadyCase needed[] = {
      ReadyCase::header_room,   ReadyCase::header_no_slot,   ReadyCase::header_no_credit, ReadyCase::rows,
      ReadyCase::record_pending, ReadyCase::release_pending, ReadyCase::vector_room,      ReadyCase::vector_reserve,
      ReadyCase::last_vector,   ReadyCase::freed,            ReadyCase::record_cancelled, ReadyCase::group_left_open,
      ReadyCase::first_last,    ReadyCase::wrong_tag,        ReadyCase::cut,              ReadyCase::overrun,
      ReadyCase::disabled,      ReadyCase::tenant_reset,     ReadyCase::reset_mid_unit,   ReadyCase::enabled_after_reset,
  };
  for (ReadyCase item : needed) {
    if (!model_.cases(Stream::frontend, item)) {
      bench_.fail(std::string("front-end case never reached: ") + ready_case_name(item));
    }
  }
  return bench_.errors();
}

}  // namespace

int test_ready_bits(Bench& bench) {
  if (bench.reduced()) {
    FrontendReadyBits test(bench);
    return test.run();
  }
  ReadyBits test(bench);
  return test.run();
}

}  // namespace tb
