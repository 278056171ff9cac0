#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "ready_model.h"
#include "scenario_util.h"
#include "timed_access.h"

namespace tb {

namespace {

constexpr int kEarlyLast = 8;
constexpr int kLateLast = 9;
constexpr int kOverrun = 10;
constexpr int kCut = 11;
constexpr int kListFault = 5;
constexpr uint32_t kApriUnits = 32;
constexpr int kOffsetLow = -10;
constexpr int kOffsetHigh = 10;

JobSpec flagged_spec(const Options& opt, ApriKind kind = ApriKind::gaussian) {
  JobSpec spec = base_spec(opt);
  spec.desc.flags = kDescFlagApri;
  spec.apri_kind = kind;
  return spec;
}

uint32_t groups_of(const Descriptor& desc) { return (desc.elems + desc.group - 1) / desc.group; }

// the model's completion of a job, against the code and the accepted count worked out by the test
void expect_done(Bench& bench, const Job& job, int code, int64_t accepted, const std::string& what) {
  JobDone done;
  if (!job.submitted) {
    bench.fail(what + ": the job was not submitted");
    return;
  }
  if (!bench.completion(job.tenant, job.outcome.tag, done)) {
    bench.fail(what + ": the model never completed the job");
    return;
  }
  if (!job.done) bench.fail(what + ": the block never completed the job");
  if (done.fault != code) {
    bench.fail(what + ": the job closed with fault " + std::to_string(done.fault) + ", expected " +
               std::to_string(code));
  }
  if (accepted >= 0 && int64_t(done.accepted) != accepted) {
    bench.fail(what + ": " + std::to_string(done.accepted) + " elements accepted, expected " +
               std::to_string(accepted));
  }
  std::printf("%s: tag %d fault %d, %u of %u elements out\n", what.c_str(), job.outcome.tag, done.fault,
              job.received, job.spec.desc.elems);
}

// vectors among the first beats of a job on the front-end stream
uint32_t vectors_within(const Descriptor& desc, uint32_t beats) {
  uint32_t vectors = 0;
  uint32_t beat = 0;
  for (uint32_t group = 0; group < groups_of(desc) && beat < beats; ++group) {
    uint32_t size = std::min(desc.group, desc.elems - group * desc.group);
    beat += 1 + desc.layers;
    uint32_t taken = beat >= beats ? 0 : std::min(size, beats - beat);
    vectors += taken;
    beat += size;
  }
  return vectors;
}

// elements with whole units among the first beats of a job on a stream
int64_t accepted_within(const Descriptor& desc, Stream stream, uint32_t beats) {
  switch (stream) {
    case Stream::apri: return std::min<int64_t>(desc.elems, beats / apri_beats(desc));
    case Stream::antenna: return std::min<int64_t>(desc.elems, beats / 4);
    case Stream::channel: return std::min<int64_t>(desc.elems, int64_t(beats / (8 * desc.layers)) * desc.group);
    default: return vectors_within(desc, beats);
  }
}

uint32_t stream_total(const Descriptor& desc, Stream stream) {
  switch (stream) {
    case Stream::apri: return desc.elems * apri_beats(desc);
    case Stream::antenna: return 4 * desc.elems;
    case Stream::channel: return 8 * desc.layers * groups_of(desc);
    default: return desc.elems + (1 + desc.layers) * groups_of(desc);
  }
}

uint32_t stream_unit(const Descriptor& desc, Stream stream) {
  switch (stream) {
    case Stream::apri: return apri_beats(desc);
    case Stream::antenna: return 4;
    case Stream::channel: return 8 * desc.layers;
    default: return 1;
  }
}

// the bytes of every element as they left the block, by job
class OutputLog : public OutputConsumer {
 public:
  bool ready(int, uint64_t) override { return true; }
  void take(int, const Job& job, uint32_t element, const std::vector<uint8_t>& bytes, uint64_t) override {
    auto& elements = bytes_[&job];
    if (elements.size() <= element) elements.resize(element + 1);
    elements[element] = bytes;
  }
  const std::vector<std::vector<uint8_t>>& of(const Job& job) { return bytes_[&job]; }

 private:
  std::map<const Job*, std::vector<std::vector<uint8_t>>> bytes_;
};

// a flagged job with a fault on one of its streams, then good flagged jobs, on each stream in turn
int test_apri_stream_error(Bench& bench, const std::string& kind) {
  const Options& opt = bench.options();
  enable(bench, tenant_mask(opt.tenants));
  const JobSpec good = flagged_spec(opt);
  const Descriptor& desc = good.desc;
  std::vector<Stream> streams = {Stream::apri};
  if (bench.reduced()) {
    streams.push_back(Stream::frontend);
  } else {
    streams.push_back(Stream::antenna);
    streams.push_back(Stream::channel);
  }

  // the other tenants run flagged and unflagged jobs beside it
  for (int tenant = 1; tenant < opt.tenants; ++tenant) {
    bench.add_job(tenant, good);
    bench.add_job(tenant, plain_spec(opt));
    bench.add_job(tenant, good);
  }
  // the tenant's a-priori buffer is empty when each faulty job starts
  Job& lead = bench.add_job(0, good);
  bench.run_until([&] { return bench.tenant_idle(0); }, opt.max_cycles, "the job ahead of the faults");

  struct Case {
    Job* job;
    Stream stream;
    int code;
    int64_t accepted;
  };
  std::vector<Case> cases;
  std::vector<Job*> followers;
  for (Stream stream : streams) {
    JobSpec bad = good;
    Injection inject;
    uint32_t unit = stream_unit(desc, stream);
    uint32_t total = stream_total(desc, stream);
    int code = 0;
    int64_t accepted = -1;
    if (kind == "early_last") {
      inject.early_last = int(total / 2 + unit / 2);
      code = kEarlyLast;
      accepted = accepted_within(desc, stream, uint32_t(inject.early_last) + 1);
    } else if (kind == "cut") {
      inject.cut_at = int(total / 2 + (unit > 1 ? 1 : 0));
      code = kCut;
      accepted = accepted_within(desc, stream, uint32_t(inject.cut_at));
    } else if (kind == "late_last") {
      inject.late_last = true;
      code = kLateLast;
      accepted = desc.elems;
    } else if (kind == "wrong_tag") {
      // the beat must start a unit, so on the front-end stream it is the third vector's
      inject.wrong_tag_at = int(stream == Stream::frontend ? 1 + desc.layers + 2 : unit * 2);
      accepted = desc.elems;
    } else if (kind == "overrun") {
      inject.overrun_from_unit = 2;
      code = kOverrun;
      // the a-priori bit falls once the tenant holds 32 units, the antenna bit at 32 elements
      if (stream == Stream::apri || stream == Stream::antenna) bad.desc.elems = std::max<uint32_t>(desc.elems, 64);
      if (stream == Stream::apri || stream == Stream::antenna) accepted = kApriUnits;
      if (stream == Stream::channel) bad.desc.elems = 6 * desc.group;
      if (stream == Stream::frontend) bad.desc.elems = 512;
    }
    switch (stream) {
      case Stream::apri: bad.apri = inject; break;
      case Stream::antenna: bad.antenna = inject; break;
      case Stream::channel: bad.chan = inject; break;
      default: bad.frontend = inject; break;
    }

    Job& job = bench.add_job(0, bad);
    Job* pointer = &job;
    if (kind == "overrun") {
      // hold the streams that would drain the full one, until the overrun beat is sent
      auto gate = [pointer](const Job& next) { return &next != pointer || pointer->overran; };
      if (stream == Stream::apri) {
        bench.hold_stream(element_stream(bench), 0, gate);
        if (!bench.reduced()) bench.hold_stream(Stream::channel, 0, gate);
      } else if (stream == Stream::antenna) {
        bench.hold_stream(Stream::channel, 0, gate);
      } else if (stream == Stream::channel) {
        bench.hold_stream(Stream::antenna, 0, gate);
      } else {
        bench.set_stall(0, true);
      }
    }
    cases.push_back({pointer, stream, code, accepted});
    followers.push_back(&bench.add_job(0, good));
    followers.push_back(&bench.add_job(0, good));
    if (kind == "overrun") {
      bench.run_until([&] { return pointer->overran || pointer->refused; }, opt.max_cycles / 2,
                      std::string("the ") + stream_name(stream) + " ready bit to fall for an overrun");
      bench.set_stall(0, false);
    }
    bench.run_until([&] { return bench.tenant_idle(0); }, opt.max_cycles, "the jobs around the fault");
  }
  finish(bench, kind + " of a flagged job on every input stream");

  expect_done(bench, lead, 0, desc.elems, "flagged job ahead of the faults");
  for (const Case& item : cases) {
    expect_done(bench, *item.job, item.code, item.accepted, kind + " on the " + stream_name(item.stream) + " stream");
    if (kind == "overrun" && !item.job->overran) bench.fail(std::string("no overrun on the ") + stream_name(item.stream) + " stream");
  }
  for (const Job* job : followers) expect_done(bench, *job, 0, desc.elems, "good flagged job after the fault");
  if (kind == "wrong_tag") {
    Counters counters = bench.model_counters(0);
    if (counters.dropped != streams.size() || counters.apri_dropped != 1) {
      bench.fail("the model dropped " + std::to_string(counters.dropped) + " beats, " +
                 std::to_string(counters.apri_dropped) + " of them a-priori, after one beat with another tag on each of " +
                 std::to_string(streams.size()) + " streams");
    }
  }

  // the event of the a-priori bit's rule that the fault makes
  const ReadyModel& ready = bench.ready_model();
  ReadyCase event = kind == "cut"         ? ReadyCase::cut
                    : kind == "overrun"   ? ReadyCase::overrun
                    : kind == "wrong_tag" ? ReadyCase::wrong_tag
                                          : ReadyCase::partial;
  if (bench.options().ready_bits && !ready.cases(Stream::apri, event)) {
    bench.fail(std::string("the a-priori ready model never saw the case: ") + ready_case_name(event));
  }
  if (kind == "overrun" && bench.options().ready_bits && !ready.cases(Stream::apri, ReadyCase::full)) {
    bench.fail("the a-priori ready model never saw its buffer full");
  }
  return bench.errors();
}

// Flagged and unflagged jobs of two tenants, each job's element stream held until the next flagged
// job has closed on the a-priori stream, and a-priori beats carrying an unflagged job's tag.
int test_apri_mixed(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = tenant_mask(opt.tenants);
  enable(bench, mask);
  constexpr int kLookAhead = 3;
  bench.set_backlog(2 * kLookAhead + 2);
  const std::vector<bool> pattern = {false, true, true, false, true, false, false, true, true, true, false, true};
  if (uint32_t(opt.elems) * 2 > kApriUnits) {
    bench.fail("the a-priori stream can run a whole job ahead only when two jobs fit in the 32-unit buffer");
    return bench.errors();
  }
  // a malformed flagged job whose beats are sent all the same, to be dropped on every stream
  constexpr size_t kMalformedAt = 6;
  JobSpec malformed = flagged_spec(opt);
  malformed.desc.list = 0;
  malformed.send_when_malformed = true;
  int dropped_sent = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (size_t index = 0; index < pattern.size(); ++index) {
      if (index == kMalformedAt) {
        bench.add_job(tenant, malformed);
        dropped_sent += int(stream_total(malformed.desc, Stream::apri));
      }
      bool flag = pattern[(index + size_t(tenant) * 5) % pattern.size()];
      bench.add_job(tenant, flag ? flagged_spec(opt) : plain_spec(opt));
    }
  }

  std::vector<std::set<const Job*>> ahead(static_cast<size_t>(kTenants));
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.hold_stream(element_stream(bench), tenant, [&bench, &ahead, tenant](const Job& job) {
      auto& jobs = bench.jobs(tenant);
      for (size_t later = size_t(job.index) + 1; later < jobs.size() && later <= size_t(job.index) + kLookAhead;
           ++later) {
        const Job& next = *jobs[later];
        if (!is_flagged(next)) continue;
        bool open = next.closed[size_t(Stream::apri)] || next.refused;
        if (open) ahead[size_t(tenant)].insert(&job);
        return open;
      }
      return true;
    });
  }

  // a-priori beats with the tag of a queued unflagged job are dropped and fault nothing
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    Job* target = nullptr;
    for (auto& job : bench.jobs(tenant)) {
      if (!is_flagged(*job) && job->index > 0) {
        target = job.get();
        break;
      }
    }
    if (!target) continue;
    bench.run_until([&] { return target->submitted && bench.now() > target->ready_cycle; }, opt.max_cycles,
                    "an unflagged job queued");
    bench.send_raw(Stream::apri, tenant, target->outcome.tag, 2);
    dropped_sent += 2;
  }
  finish(bench, "flagged and unflagged jobs, a-priori stream a job ahead");

  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (const auto& job : bench.jobs(tenant)) {
      bool bad = job->spec.desc.list == 0;
      expect_done(bench, *job, bad ? kListFault : 0, bad ? 0 : job->spec.desc.elems,
                  std::string(bad ? "malformed flagged" : is_flagged(*job) ? "flagged" : "unflagged") +
                      " job of tenant " + std::to_string(tenant));
    }
    size_t count = ahead[size_t(tenant)].size();
    std::printf("tenant %d: %zu jobs started on the element stream after the next flagged job's a-priori units\n",
                tenant, count);
    if (count < 3) bench.fail("the a-priori stream was a job ahead too rarely to matter");
  }
  uint32_t apri_dropped = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) apri_dropped += bench.model_counters(tenant).apri_dropped;
  if (int(apri_dropped) != dropped_sent) {
    bench.fail("the model dropped " + std::to_string(apri_dropped) + " a-priori beats, " + std::to_string(dropped_sent) +
               " were sent with an unflagged or malformed job's tag");
  }
  return bench.errors();
}

// large a-priori bytes of both signs under clip levels from 1 to 127, every byte within the clip
int test_apri_large(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = tenant_mask(opt.tenants);
  enable(bench, mask);
  OutputLog log;
  bench.set_consumer(&log);
  struct Setting {
    int clip;
    int threshold;
    ApriKind kind;
  };
  const Setting settings[] = {{8, 8, ApriKind::large},     {127, 40, ApriKind::large},  {1, 0, ApriKind::large},
                              {64, 127, ApriKind::uniform}, {20, 2, ApriKind::large},    {127, 8, ApriKind::uniform}};
  for (const Setting& setting : settings) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      bench.configure(tenant, 1, 32, setting.clip, setting.threshold, 0xFFFFF);
      Job& job = bench.add_job(tenant, flagged_spec(opt, setting.kind));
      Job* pointer = &job;
      bench.run_until([pointer] { return pointer->first_beat_cycle != 0 || pointer->refused; }, opt.max_cycles,
                      "a job in flight before the next clip change");
    }
  }
  finish(bench, "large a-priori values at clip levels from 1 to 127");

  uint64_t bytes = 0;
  uint64_t at_clip = 0;
  uint64_t inside = 0;
  uint64_t against = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    for (const auto& job : bench.jobs(tenant)) {
      expect_done(bench, *job, 0, job->spec.desc.elems, "clip " + std::to_string(job->snapshot.clip));
      size_t bits = size_t(coded_bits(job->spec.desc));
      const auto& elements = log.of(*job);
      for (size_t element = 0; element < elements.size() && element < job->data.apri.size(); ++element) {
        for (size_t bit = 0; bit < bits && bit < elements[element].size(); ++bit) {
          int value = int8_t(elements[element][bit]);
          int apri = job->data.apri[element][bit];
          ++bytes;
          if (std::abs(value) > job->snapshot.clip) {
            bench.fail("tenant " + std::to_string(tenant) + " tag " + std::to_string(job->outcome.tag) + " byte " +
                       std::to_string(value) + " beyond the clip of " + std::to_string(job->snapshot.clip));
          }
          at_clip += std::abs(value) == job->snapshot.clip;
          inside += std::abs(value) < job->snapshot.clip;
          against += (value < 0) != (apri < 0) && value != 0;
        }
      }
    }
  }
  std::printf("extrinsic bytes %llu: %llu at the clip, %llu inside it, %llu against the a-priori sign\n",
              (unsigned long long)bytes, (unsigned long long)at_clip, (unsigned long long)inside,
              (unsigned long long)against);
  if (!bytes || !at_clip || !inside || !against) {
    bench.fail("the run did not reach extrinsic values at and inside the clip of both signs");
  }
  return bench.errors();
}

// a flagged job with every a-priori byte zero and the same job unflagged give the same bytes
int test_apri_zero(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = tenant_mask(opt.tenants);
  enable(bench, mask);
  OutputLog log;
  bench.set_consumer(&log);
  std::vector<std::pair<Job*, Job*>> pairs;
  for (int job = 0; job < opt.jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      JobSpec with = flagged_spec(opt, ApriKind::zero);
      JobSpec without = plain_spec(opt);
      JobData data = bench.gen().make(with.desc, with.channel);
      Job& first = bench.add_job(tenant, with, data);
      Job& second = bench.add_job((tenant + 1) % opt.tenants, without, data);
      pairs.push_back({&first, &second});
    }
  }
  finish(bench, "all-zero a-priori bytes against the unflagged job");

  uint64_t compared = 0;
  for (const auto& [with, without] : pairs) {
    expect_done(bench, *with, 0, with->spec.desc.elems, "flagged job with zero a-priori");
    expect_done(bench, *without, 0, without->spec.desc.elems, "the same job unflagged");
    const auto& a = log.of(*with);
    const auto& b = log.of(*without);
    size_t bits = size_t(coded_bits(with->spec.desc));
    if (a.size() != b.size() || a.size() != with->spec.desc.elems) {
      bench.fail("tenant " + std::to_string(with->tenant) + " tag " + std::to_string(with->outcome.tag) + ": " +
                 std::to_string(a.size()) + " and " + std::to_string(b.size()) + " elements out");
      continue;
    }
    for (size_t element = 0; element < a.size(); ++element) {
      bool same = a[element].size() >= bits && b[element].size() >= bits &&
                  std::equal(a[element].begin(), a[element].begin() + long(bits), b[element].begin());
      if (!same) {
        bench.fail("element " + std::to_string(element) + " of tenant " + std::to_string(with->tenant) + " tag " +
                   std::to_string(with->outcome.tag) + " differs from the unflagged job");
      }
      ++compared;
    }
  }
  std::printf("%llu elements compared with their unflagged twins\n", (unsigned long long)compared);
  if (!compared) bench.fail("no element compared");
  return bench.errors();
}

// A tenant reset while the tenant holds a-priori units, one of them partial, and its elements are
// held back; then stale a-priori beats, a new flagged job and an unflagged one.
int test_apri_reset(Bench& bench) {
  const Options& opt = bench.options();
  const uint32_t mask = tenant_mask(opt.tenants);
  const int victim = opt.tenants > 1 ? 1 : 0;
  constexpr uint32_t kHeld = 20;
  enable(bench, mask);
  JobSpec spec = flagged_spec(opt);
  if (apri_beats(spec.desc) < 2) {
    bench.fail("the reset test needs a-priori units of two beats or more for a partial unit");
    return bench.errors();
  }
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    if (tenant == victim) continue;
    for (int job = 0; job < opt.jobs; ++job) bench.add_job(tenant, job % 2 ? plain_spec(opt) : spec);
  }

  bool hold = true;
  bench.hold_stream(element_stream(bench), victim, [&hold](const Job&) { return !hold; });
  bench.hold_units(Stream::apri, victim, [](const Job&, uint32_t unit) { return unit < kHeld; });
  Job& old = bench.add_job(victim, spec);
  ReadyModel& ready = bench.ready_model();
  bench.run_until([&] { return ready.units_used(Stream::apri, victim) >= kHeld; }, opt.max_cycles,
                  "a-priori units buffered");
  // the source finishes the last unit that it started
  steps(bench, 8);

  // the first beat of the next unit, so that one unit is partial at the reset
  StreamBeat partial;
  bench.job_beat(old, Stream::apri, kHeld * apri_beats(spec.desc), partial);
  partial.last = false;
  bool sent = false;
  bench.drive_stream_directly(Stream::apri, [&](StreamBeat& beat) {
    if (!sent && (bench.tenant_ready(Stream::apri) >> victim) & 1u) {
      beat = partial;
      sent = true;
    }
  });
  bench.run_until([&] { return sent; }, 2000, "the partial a-priori unit");
  bench.step();
  bench.drive_stream_directly(Stream::apri, nullptr);
  uint32_t held = ready.units_used(Stream::apri, victim);
  std::printf("tenant %d holds %u a-priori units at its reset, one of them partial\n", victim, held);
  if (held != kHeld + 1) bench.fail("the tenant holds " + std::to_string(held) + " a-priori units at its reset");

  bench.reset_tenant(victim, true);
  bench.axil_settle();
  hold = false;
  bench.hold_units(Stream::apri, victim, nullptr);
  bench.hold_stream(element_stream(bench), victim, nullptr);

  int stale = old.outcome.tag;
  bench.configure(victim, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(mask);
  bench.axil_settle();
  bench.send_raw(Stream::apri, victim, stale, 3);
  Job& after = bench.add_job(victim, spec);
  Job& plain = bench.add_job(victim, plain_spec(opt));
  Job& last = bench.add_job(victim, spec);
  finish(bench, "tenant reset with a-priori units buffered");

  expect_done(bench, after, 0, after.spec.desc.elems, "flagged job after the reset");
  expect_done(bench, plain, 0, plain.spec.desc.elems, "unflagged job after the reset");
  expect_done(bench, last, 0, last.spec.desc.elems, "second flagged job after the reset");
  if (bench.model_counters(victim).apri_dropped < 3) bench.fail("the stale a-priori beats were not dropped and counted");
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    if (tenant == victim) continue;
    for (const auto& job : bench.jobs(tenant)) expect_done(bench, *job, 0, job->spec.desc.elems, "job of another tenant");
  }
  if (ready.cases(Stream::apri, ReadyCase::reset_mid_unit) == 0) {
    bench.fail("the ready model saw no tenant reset in the middle of an a-priori unit");
  }
  return bench.errors();
}

JobSpec small_spec(const Options& opt, uint32_t elems) {
  JobSpec spec = base_spec(opt);
  spec.desc.elems = elems;
  spec.desc.group = 8;
  spec.desc.layers = 1;
  spec.desc.qam = 0;
  spec.desc.flags = kDescFlagApri;
  return spec;
}

// DESC_FLAGS, APRI_IN and APRI_DROPPED: reset values, field width, counting and clearing writes
// against the events that they count
int test_apri_registers(Bench& bench) {
  const Options& opt = bench.options();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    uint32_t page = reg::page(tenant);
    std::string who = " of tenant " + std::to_string(tenant);
    bench.expect_read(page + reg::desc_flags, 0, "DESC_FLAGS reset" + who);
    bench.expect_read(page + reg::apri_in, 0, "APRI_IN reset" + who);
    bench.expect_read(page + reg::apri_dropped, 0, "APRI_DROPPED reset" + who);
  }
  const int tenant = 2;
  const uint32_t page = reg::page(tenant);
  bench.expect_write(page + reg::desc_flags, 0xFFFFFFFF, kOkay, "DESC_FLAGS write");
  bench.expect_read(page + reg::desc_flags, 1, "DESC_FLAGS width");
  bench.expect_write(page + reg::desc_flags, 0xFFFFFFFE, kOkay, "DESC_FLAGS write");
  bench.expect_read(page + reg::desc_flags, 0, "DESC_FLAGS bit 0 cleared");
  bench.axil_settle();

  // beats of a disabled tenant
  bench.send_raw(Stream::apri, tenant, 0x33, 3);
  bench.run_until([&] { return bench.tenant_idle(tenant); }, 2000, "beats of a disabled tenant");
  steps(bench, 16);
  bench.expect_read(page + reg::apri_dropped, 3, "APRI_DROPPED after beats of a disabled tenant");
  bench.expect_read(page + reg::dropped, 3, "DROPPED after a-priori beats of a disabled tenant");
  bench.expect_read(page + reg::apri_in, 0, "APRI_IN after beats of a disabled tenant");
  bench.expect_write(page + reg::apri_dropped, 0, kOkay, "APRI_DROPPED clear");
  bench.expect_write(page + reg::dropped, 0, kOkay, "DROPPED clear");
  bench.expect_read(page + reg::apri_dropped, 0, "APRI_DROPPED after its clear");
  bench.axil_settle();

  // a flagged job and an unflagged one, and beats with the unflagged job's tag
  enable(bench, 1u << tenant);
  JobSpec flagged = small_spec(opt, 6);
  JobSpec plain = small_spec(opt, 4);
  plain.desc.flags = 0;
  Job& first = bench.add_job(tenant, flagged);
  Job& second = bench.add_job(tenant, plain);
  bool open = false;
  bench.hold_stream(element_stream(bench), tenant, [&open](const Job&) { return open; });
  bench.run_until([&] { return second.submitted && bench.now() > second.ready_cycle && first.closed[3]; },
                  20000, "the flagged job's a-priori units");
  bench.send_raw(Stream::apri, tenant, second.outcome.tag, 2);
  steps(bench, 64);
  open = true;
  bench.run_until([&] { return bench.tenant_idle(tenant); }, 200000, "both jobs");
  bench.hold_stream(element_stream(bench), tenant, nullptr);
  bench.axil_settle();
  bench.expect_read(page + reg::apri_in, 6 * apri_beats(flagged.desc), "APRI_IN after a flagged job");
  bench.expect_read(page + reg::apri_dropped, 2, "APRI_DROPPED after beats with an unflagged job's tag");
  bench.expect_read(page + reg::faults, 0, "FAULTS after beats with an unflagged job's tag");
  bench.axil_settle();
  expect_done(bench, first, 0, 6, "flagged job");
  expect_done(bench, second, 0, 4, "unflagged job");

  // a dropped beat against a clearing write of APRI_DROPPED, the tenant disabled
  bench.set_enables(0);
  bench.axil_settle();
  std::vector<Trial> trials;
  for (int offset = kOffsetLow; offset <= kOffsetHigh; ++offset) {
    uint32_t before = read_now(bench, page + reg::dropped);
    Access clear;
    clear.write = true;
    clear.addr = page + reg::apri_dropped;
    clear.not_before = bench.now() + 24;
    uint64_t beat_at = uint64_t(int64_t(clear.not_before) + 2 + offset);
    run_access(
        bench, clear, [&] {
          if (bench.now() == beat_at) bench.send_raw(Stream::apri, tenant, 0x44, 1);
        },
        beat_at);
    steps(bench, 40);
    uint32_t value = read_now(bench, page + reg::apri_dropped);
    uint32_t after = read_now(bench, page + reg::dropped);
    if (value > 1) bench.fail("APRI_DROPPED reads " + std::to_string(value) + " after its clear and one beat");
    if (after != before + 1) bench.fail("DROPPED did not count the dropped a-priori beat once");
    int64_t at = int64_t(beat_at) - clear.response;
    if (at >= -1 && value != 1) {
      bench.fail("a beat " + std::to_string(at) + " cycles from the first BVALID of the clear was lost to it");
    }
    trials.push_back({at, value == 1, false});
  }
  check_step(bench, trials, "APRI_DROPPED clear and a dropped a-priori beat (new: the beat counted)", true);

  // a taken beat against a clearing write of APRI_IN, one unit a trial
  enable(bench, 1u << tenant);
  const uint32_t units = uint32_t(kOffsetHigh - kOffsetLow + 1);
  JobSpec timed = small_spec(opt, units);
  timed.apri_direct = true;
  Job& job = bench.add_job(tenant, timed);
  bench.run_until([&] { return job.submitted && bench.now() > job.ready_cycle; }, 20000, "the timed job");
  trials.clear();
  uint32_t unit = 0;
  for (int offset = kOffsetLow; offset <= kOffsetHigh; ++offset, ++unit) {
    Access clear;
    clear.write = true;
    clear.addr = page + reg::apri_in;
    clear.not_before = bench.now() + 24;
    uint64_t beat_at = uint64_t(int64_t(clear.not_before) + 2 + offset);
    bool fire = false;
    bench.drive_stream_directly(Stream::apri, [&](StreamBeat& beat) {
      if (!fire) return;
      bench.job_beat(job, Stream::apri, unit, beat);
      fire = false;
    });
    run_access(
        bench, clear, [&] {
          if (bench.now() == beat_at) fire = true;
        },
        beat_at);
    steps(bench, 40);
    bench.drive_stream_directly(Stream::apri, nullptr);
    uint32_t value = read_now(bench, page + reg::apri_in);
    if (value > 1) bench.fail("APRI_IN reads " + std::to_string(value) + " after its clear and one beat");
    int64_t at = int64_t(beat_at) - clear.response;
    if (at >= -1 && value != 1) {
      bench.fail("a beat " + std::to_string(at) + " cycles from the first BVALID of the clear was lost to it");
    }
    trials.push_back({at, value == 1, false});
  }
  check_step(bench, trials, "APRI_IN clear and a taken a-priori beat (new: the beat counted)", true);
  bench.run_until([&] { return bench.tenant_idle(tenant); }, 200000, "the timed job");
  expect_done(bench, job, 0, units, "job whose a-priori beats met clearing writes");

  // the model does not see the clearing writes, so the tenant is reset before the final checks
  bench.reset_tenant(tenant, false);
  bench.axil_settle();
  return finish(bench, "a-priori registers");
}

}  // namespace

void add_apri_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  for (const char* kind : {"early_last", "late_last", "cut", "wrong_tag", "overrun"}) {
    std::string name = kind;
    tests["apri_" + name] = [name](Bench& bench) { return test_apri_stream_error(bench, name); };
  }
  tests["apri_mixed"] = test_apri_mixed;
  tests["apri_large"] = test_apri_large;
  tests["apri_zero"] = test_apri_zero;
  tests["apri_reset"] = test_apri_reset;
  tests["apri_registers"] = test_apri_registers;
}

}  // namespace tb
