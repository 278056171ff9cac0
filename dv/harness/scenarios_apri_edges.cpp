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
#include "timed_access.h"

namespace tb {

// the completion that the model gives a job against the code and accepted count of the specification
void expect_close(Bench& bench, const Job& job, int code, uint32_t accepted, const std::string& what) {
  JobDone done;
  std::string where = what + " (tenant " + std::to_string(job.tenant) + " tag " + std::to_string(job.outcome.tag) + ")";
  if (!job.submitted || !bench.completion(job.tenant, job.outcome.tag, done)) {
    bench.fail(where + ": no completion");
    return;
  }
  if (!job.done) bench.fail(where + ": the block never completed the job");
  if (done.fault != code) {
    bench.fail(where + ": fault " + std::to_string(done.fault) + ", expected " + std::to_string(code));
  }
  if (done.accepted != accepted || job.received != accepted) {
    bench.fail(where + ": " + std::to_string(job.received) + " elements out and " + std::to_string(done.accepted) +
               " accepted, expected " + std::to_string(accepted));
  }
  std::printf("%s: fault %d, %u of %u elements out\n", where.c_str(), done.fault, job.received, job.spec.desc.elems);
}

// a model counter against the change that the specification gives for a case
void expect_change(Bench& bench, uint32_t before, uint32_t after, uint32_t change, const std::string& what) {
  if (after - before != change) {
    bench.fail("the model moved " + what + " by " + std::to_string(after - before) + ", expected " +
               std::to_string(change));
  }
}

namespace {

constexpr int kEarlyLast = 8;
constexpr int kOverrun = 10;
constexpr int kCut = 11;
constexpr uint32_t kApriUnits = 32;
constexpr uint64_t kNever = ~uint64_t(0);
constexpr size_t kApri = size_t(Stream::apri);

JobSpec flagged_spec(const Options& opt) {
  JobSpec spec = base_spec(opt);
  spec.desc.flags = kDescFlagApri;
  spec.apri_kind = ApriKind::gaussian;
  return spec;
}

// flagged and unflagged jobs of every tenant but one, to run beside the cases
std::vector<Job*> add_traffic(Bench& bench, int skipped, int jobs) {
  const Options& opt = bench.options();
  std::vector<Job*> added;
  for (int job = 0; job < jobs; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      if (tenant == skipped) continue;
      added.push_back(&bench.add_job(tenant, (job + tenant) % 3 == 2 ? plain_spec(opt) : flagged_spec(opt)));
    }
  }
  return added;
}

bool in_flight(Bench& bench, int tenant) {
  for (const auto& job : bench.jobs(tenant)) {
    if (job->submitted && !job->done && !job->abandoned) return true;
  }
  return false;
}

void hold_elements(Bench& bench, int tenant, const std::function<bool(const Job&)>& gate) {
  if (bench.reduced()) {
    bench.hold_stream(Stream::frontend, tenant, gate);
    return;
  }
  bench.hold_stream(Stream::antenna, tenant, gate);
  bench.hold_stream(Stream::channel, tenant, gate);
}

void random_words(Bench& bench, StreamBeat& beat) {
  for (auto& word : beat.words) word = uint32_t(bench.gen().rng()());
}


bool stream_in_build(Bench& bench, Stream stream) {
  if (stream == Stream::apri) return true;
  return bench.reduced() == (stream == Stream::frontend);
}

// the tenant's counters after one dropped beat on the stream and nothing taken
void expect_one_dropped(Bench& bench, Stream stream, uint32_t page, const std::string& when) {
  const bool apri = stream == Stream::apri;
  bench.expect_read(page + reg::dropped, 1, "DROPPED after a beat in the first cycle after " + when);
  bench.expect_read(page + reg::apri_dropped, apri ? 1 : 0,
                    "APRI_DROPPED after a beat in the first cycle after " + when);
  bench.expect_read(page + reg::apri_in, 0, "APRI_IN after a beat in the first cycle after " + when);
  bench.expect_read(page + reg::elems_in, 0, "ELEMS_IN after a beat in the first cycle after " + when);
  bench.axil_settle();
}

// A beat of a disabled tenant on one input stream in the first cycle after rst_n is released and in
// the first cycle after a reset of the tenant ends, beside the other tenants' jobs.
//
// The end of the tenant reset is taken from irq. The tenant's interrupts are masked while a
// malformed job sets its IRQ_STATUS, and IRQ_ENABLE is written just before TENANT_RST, so irq is
// high through the reset until both registers return to 0 at its end. irq is a flop and is first
// low in the cycle after the reset's last cycle, so a beat in every cycle until then puts the last
// one in that last cycle, the only one counted after the clear. TREADY of every
// stream is checked by the bench in every cycle out of reset.
int reset_end_beats(Bench& bench, Stream stream) {
  const Options& opt = bench.options();
  const std::string name = stream_name(stream);
  if (!stream_in_build(bench, stream)) {
    bench.fail("the " + name + " stream is not a port of this build");
    return bench.errors();
  }
  if (opt.tenants < 2) {
    bench.fail("the reset test needs --tenants=2 or more");
    return bench.errors();
  }
  const uint32_t mask = tenant_mask(opt.tenants);
  const int victim = 1;
  const uint32_t page = reg::page(victim);

  // global reset in mid-traffic
  enable(bench, mask);
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    bench.add_job(tenant, flagged_spec(opt));
    bench.add_job(tenant, plain_spec(opt));
  }
  bench.run_until([&] { return bench.stats(victim).elements >= 4; }, opt.max_cycles, "traffic before the global reset");
  bench.hold_reset(3 + int(bench.gen().below(6)));
  uint64_t beat_cycle = kNever;
  int first_beats = 0;
  bench.drive_stream_directly(stream, [&](StreamBeat& beat) {
    if (first_beats) return;
    beat.valid = true;
    beat.tenant = victim;
    beat.tag = 0;
    random_words(bench, beat);
    beat_cycle = bench.now();
    ++first_beats;
  });
  bench.run_until([&] { return !bench.in_reset(); }, 100, "release of the global reset");
  const uint64_t release_cycle = bench.now();
  bench.step();
  bench.drive_stream_directly(stream, nullptr);
  std::printf("global reset released for cycle %llu, %s beat of tenant %d in cycle %llu\n",
              (unsigned long long)release_cycle, name.c_str(), victim, (unsigned long long)beat_cycle);
  if (first_beats != 1 || beat_cycle != release_cycle) {
    bench.fail("no " + name + " beat in the first cycle after the global reset");
  }
  expect_one_dropped(bench, stream, page, "rst_n");

  // the tenant's interrupts stay masked, so the bench leaves the malformed job's status bits set
  enable(bench, mask);
  bench.write(page + reg::irq_enable, 0);
  bench.axil_settle();
  std::vector<Job*> others = add_traffic(bench, victim, opt.jobs);
  JobSpec malformed = flagged_spec(opt);
  malformed.desc.list = 0;
  bench.add_job(victim, malformed);
  JobSpec longer = flagged_spec(opt);
  longer.desc.elems = 2 * uint32_t(opt.elems);
  Job& before = bench.add_job(victim, longer);
  const uint64_t out_before = bench.stats(victim).elements;
  bench.run_until([&] { return bench.stats(victim).elements >= out_before + 8; }, opt.max_cycles,
                  "elements of the flagged job before the tenant reset");

  // an element of the tenant held on the port keeps the reset from ending before the beats start
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    if (tenant != victim) bench.set_stall(tenant, true);
  }
  steps(bench, 64);
  bench.hold_output(true);
  bench.run_until([&] { return bench.output_waiting(victim); }, 20000, "an element of the tenant held on the port");
  int busy = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) busy += tenant != victim && in_flight(bench, tenant);
  if (busy != opt.tenants - 1) {
    bench.fail("only " + std::to_string(busy) + " other tenants had jobs in flight at the reset");
  }
  if (!in_flight(bench, victim)) bench.fail("the flagged job of the tenant was not in flight at its reset");

  bench.write(page + reg::irq_enable, 3);
  bench.reset_tenant(victim, false);
  bench.run_until([&] { return bench.reset_cycle(victim) != kNever && bit_of(bench.irq(), victim); }, 20000,
                  "the tenant reset begun with the tenant's irq high");
  for (int tenant = 0; tenant < opt.tenants; ++tenant) bench.set_stall(tenant, false);

  struct Train {
    uint64_t first = 0;
    uint64_t last = 0;
    uint64_t beats = 0;
    uint64_t fall = 0;
    StreamBeat beat;
  } train;
  const int tag = int(bench.next_tag(victim));
  bench.drive_stream_directly(stream, [&](StreamBeat& beat) {
    if (train.fall) return;
    if (!bit_of(bench.irq(), victim)) {
      train.fall = bench.now();
      return;
    }
    beat.valid = true;
    beat.tenant = victim;
    beat.tag = tag;
    beat.last = train.beats % 2 == 1;
    random_words(bench, beat);
    beat.to_model = false;
    if (!train.beats) train.first = bench.now();
    train.last = bench.now();
    ++train.beats;
    train.beat = beat;
  });
  steps(bench, 32);
  if (train.fall || !bench.resetting(victim)) {
    bench.fail("irq fell or the reset ended while the tenant's element was held on the port");
  }
  bench.hold_output(false);

  // the beat of the reset's last cycle goes to the model once the model has ended the reset
  bool replayed = false;
  bench.run_until(
      [&] {
        if (!replayed && train.fall && !bench.resetting(victim)) {
          bench.model_beat(stream, train.beat, false);
          replayed = true;
        }
        return replayed;
      },
      20000, "the end of the tenant reset");
  bench.drive_stream_directly(stream, nullptr);

  const uint64_t reset_at = bench.reset_cycle(victim);
  bool reached = train.fall && train.beats >= 2 && train.first > reset_at && train.last + 1 == train.fall &&
                 train.last - train.first + 1 == train.beats;
  std::printf("tenant %d reset from cycle %llu, %s beats in cycles %llu to %llu, irq low from cycle %llu\n",
              victim, (unsigned long long)reset_at, name.c_str(), (unsigned long long)train.first,
              (unsigned long long)train.last, (unsigned long long)train.fall);
  if (!reached) {
    bench.fail("no " + name + " beat in the first cycle after the tenant reset, with beats of the reset before it");
  }
  Counters model = bench.model_counters(victim);
  const uint32_t apri_dropped = stream == Stream::apri ? 1 : 0;
  if (model.apri_dropped != apri_dropped || model.dropped != 1 || model.apri_in != 0 || model.elems_in != 0) {
    bench.fail("the model counts " + std::to_string(model.dropped) + " dropped, " +
               std::to_string(model.apri_dropped) + " a-priori dropped, " + std::to_string(model.apri_in) +
               " a-priori taken and " + std::to_string(model.elems_in) + " elements in after the reset, expected 1, " +
               std::to_string(apri_dropped) + ", 0 and 0");
  }
  expect_one_dropped(bench, stream, page, "the tenant reset");

  // the tenant starts again, its first job taking the tag that the dropped beats carried
  bench.configure(victim, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(mask);
  bench.axil_settle();
  Job& after = bench.add_job(victim, flagged_spec(opt));
  Job& plain = bench.add_job(victim, plain_spec(opt));
  Job& again = bench.add_job(victim, flagged_spec(opt));
  finish(bench, name + " beats in the first cycle after a global and a tenant reset");

  if (before.done) bench.fail("the flagged job in flight at the tenant reset completed");
  if (after.outcome.tag != tag) bench.fail("the first job after the reset did not take the tag of the dropped beats");
  expect_whole(bench, after, "flagged job after the tenant reset");
  expect_whole(bench, plain, "unflagged job after the tenant reset");
  expect_whole(bench, again, "second flagged job after the tenant reset");
  for (const Job* job : others) expect_whole(bench, *job, "job of another tenant");
  return bench.errors();
}

int test_apri_reset_end(Bench& bench) { return reset_end_beats(bench, Stream::apri); }

int test_antenna_reset_end(Bench& bench) { return reset_end_beats(bench, Stream::antenna); }

int test_channel_reset_end(Bench& bench) { return reset_end_beats(bench, Stream::channel); }

int test_frontend_reset_end(Bench& bench) { return reset_end_beats(bench, Stream::frontend); }

// A flagged 8-layer job whose a-priori stream closes with TLAST after A of its N units, each case
// followed by a good flagged job of the same tenant while the other tenants run 8-layer jobs. The
// job faults with code 8 and keeps A elements. Its elements from A on are taken on the element
// stream and discarded, and ELEMS_IN does not count them. The units go first while they fit in the
// 32-unit buffer, otherwise the unit that carries TLAST waits for the element stream.
int test_apri_short_close(Bench& bench) {
  const Options& opt = bench.options();
  const int owner = 0;
  const JobSpec good = flagged_spec(opt);
  const Descriptor& desc = good.desc;
  const uint32_t unit = apri_beats(desc);
  const uint32_t elems = desc.elems;
  const uint32_t group = desc.group;
  if (desc.layers != kMaxLayers || unit < 2 || elems <= group || elems > 2 * group) {
    bench.fail("the test needs 8-layer jobs with a-priori units of two beats or more and two groups a job");
    return bench.errors();
  }
  enable(bench, tenant_mask(opt.tenants));
  std::vector<Job*> others = add_traffic(bench, owner, opt.jobs);

  struct Case {
    uint32_t accepted;
    int offset;
    bool elements_first;
    const char* what;
  };
  // offset places TLAST on the last beat of unit A-1 (-1), or on beat 0 or 1 of unit A
  const std::vector<Case> cases = {
      {20, -1, false, "TLAST ending unit 19, a-priori units first"},
      {24, 1, false, "TLAST inside unit 24, a-priori units first"},
      {0, 0, false, "TLAST on the first beat of unit 0"},
      {40, 1, true, "TLAST inside unit 40, elements first"},
      {group, -1, true, "TLAST ending the last unit of group 0, elements first"},
      {group, 1, true, "TLAST inside the first unit of group 1, elements first"},
  };

  ReadyModel& ready = bench.ready_model();
  const size_t elements_index = size_t(bench.reduced() ? Stream::frontend : Stream::antenna);
  int reached = 0;
  for (const Case& item : cases) {
    JobSpec spec = good;
    const int last_beat = int(item.accepted * unit) + item.offset;
    spec.apri.early_last = last_beat;
    Counters counters = bench.model_counters(owner);
    uint64_t discards = ready.discards(owner);
    uint64_t vectors_discarded = ready.cases(Stream::frontend, ReadyCase::apri_discard);

    Job& job = bench.add_job(owner, spec);
    Job& next = bench.add_job(owner, good);
    Job* pointer = &job;
    const uint32_t accepted = item.accepted;

    // The unit that carries TLAST waits for the element stream, in the array build until element
    // A+7 is sent and in the reduced build until the vectors have stopped short of that unit.
    const uint32_t gated = uint32_t(last_beat) / unit;
    const uint32_t ahead = bench.reduced() ? 1 + desc.layers + gated : 4 * std::min(elems, gated + 8);
    bool passed = false;
    uint32_t sent_at_release = 0;
    if (item.elements_first) {
      bench.hold_units(Stream::apri, owner, [=, &passed, &sent_at_release](const Job& held, uint32_t index) {
        if (&held != pointer || index < gated) return true;
        if (held.sent[elements_index] < ahead) return false;
        if (!passed) sent_at_release = held.sent[elements_index];
        passed = true;
        return true;
      });
    } else {
      hold_elements(bench, owner, [pointer](const Job& held) { return &held != pointer || held.closed[kApri]; });
    }
    bench.run_until([&] { return bench.tenant_idle(owner); }, opt.max_cycles, item.what);
    hold_elements(bench, owner, nullptr);
    bench.hold_units(Stream::apri, owner, nullptr);

    std::string what = std::string("8-layer flagged job, ") + item.what;
    expect_close(bench, job, kEarlyLast, accepted, what);
    expect_whole(bench, next, "good flagged job after it");
    if (job.sent[kApri] != uint32_t(last_beat + 1)) {
      bench.fail(what + ": " + std::to_string(job.sent[kApri]) + " a-priori beats sent");
    }
    if (item.elements_first) {
      std::printf("  unit %u let go with %u beats of the job sent on the element stream\n", gated, sent_at_release);
      if (!passed) bench.fail(what + ": the last unit never waited for the element stream");
    }

    // the model against the counts that the specification gives
    Counters now = bench.model_counters(owner);
    expect_change(bench, counters.elems_in, now.elems_in, accepted + elems, "ELEMS_IN");
    expect_change(bench, counters.apri_in, now.apri_in, uint32_t(last_beat + 1) + elems * unit, "APRI_IN");
    expect_change(bench, counters.dropped, now.dropped, 0, "DROPPED");
    expect_change(bench, counters.faults, now.faults, 1, "FAULTS");
    if (bench.reduced()) {
      uint64_t seen = ready.cases(Stream::frontend, ReadyCase::apri_discard) - vectors_discarded;
      if (seen != 1) bench.fail(what + ": vector A discarded " + std::to_string(seen) + " times");
      reached += seen == 1;
    } else {
      uint64_t seen = ready.discards(owner) - discards;
      std::printf("  %llu elements discarded at the antenna ingress\n", (unsigned long long)seen);
      if (seen != elems - accepted) {
        bench.fail(what + ": " + std::to_string(seen) + " elements discarded, expected " +
                   std::to_string(elems - accepted));
      }
      reached += seen == elems - accepted;
    }
  }
  finish(bench, "8-layer flagged jobs closed short on the a-priori stream");
  for (const Job* job : others) expect_whole(bench, *job, "8-layer job of another tenant");
  if (reached != int(cases.size())) {
    bench.fail(std::to_string(reached) + " of " + std::to_string(cases.size()) + " short closes reached the discard");
  }
  return bench.errors();
}

// A beat of the next flagged job on the a-priori stream while the current one is still open there,
// sent directly. With the tenant's a-priori buffer full the beat is also an overrun, so both jobs
// close in its cycle: the current one cut with its complete units, the next one overrun with none,
// and the beat is dropped and counted. With room, a cut beat that carries TLAST is taken and closes
// the next job with an early TLAST.
int test_apri_next_overrun(Bench& bench) {
  const Options& opt = bench.options();
  const int owner = 0;
  const JobSpec spec = flagged_spec(opt);
  const uint32_t elems = spec.desc.elems;
  const uint32_t unit = apri_beats(spec.desc);
  if (elems <= kApriUnits || unit < 2) {
    bench.fail("the test needs jobs of more than 32 elements and a-priori units of two beats or more");
    return bench.errors();
  }
  enable(bench, tenant_mask(opt.tenants));
  std::vector<Job*> others = add_traffic(bench, owner, opt.jobs);

  struct Case {
    uint32_t complete;
    bool partial;
    bool last;
    bool full;
    const char* what;
  };
  const std::vector<Case> cases = {
      {kApriUnits - 1, true, false, true, "buffer full with a partial unit"},
      {kApriUnits, false, false, true, "buffer full at a unit boundary"},
      {5, true, true, false, "room, the cut beat carrying TLAST"},
  };

  ReadyModel& ready = bench.ready_model();
  int reached = 0;
  for (const Case& item : cases) {
    bench.run_until([&] { return bench.tenant_idle(owner); }, opt.max_cycles, "the tenant idle before the case");
    Counters counters = bench.model_counters(owner);
    uint64_t cuts = ready.cases(Stream::apri, ReadyCase::cut);
    uint64_t overruns = ready.cases(Stream::apri, ReadyCase::overrun);
    uint64_t first_lasts = ready.cases(Stream::apri, ReadyCase::first_last);

    JobSpec current = spec;
    const uint32_t sent_beats = item.complete * unit + (item.partial ? 1 : 0);
    current.apri.cut_at = int(sent_beats);
    JobSpec following = spec;
    following.apri_direct = true;
    bool open = false;
    bool sent = false;
    hold_elements(bench, owner, [&open](const Job&) { return open; });
    Job& job = bench.add_job(owner, current);
    Job& next = bench.add_job(owner, following);
    Job& later = bench.add_job(owner, spec);
    Job* later_pointer = &later;
    bench.hold_stream(Stream::apri, owner,
                      [&sent, later_pointer](const Job& held) { return &held != later_pointer || sent; });

    const uint32_t held = item.complete + (item.partial ? 1 : 0);
    bench.run_until(
        [&] {
          return job.closed[kApri] && next.submitted && bench.now() > next.ready_cycle &&
                 ready.units_used(Stream::apri, owner) == held;
        },
        opt.max_cycles, std::string("the current job's a-priori beats, ") + item.what);

    StreamBeat cut;
    bench.job_beat(next, Stream::apri, 0, cut);
    cut.last = item.last;
    bool bit_at_beat = false;
    bench.drive_stream_directly(Stream::apri, [&](StreamBeat& beat) {
      if (sent) return;
      bool high = bit_of(bench.tenant_ready(Stream::apri), owner);
      if (high == item.full) return;
      beat = cut;
      bit_at_beat = high;
      sent = true;
    });
    bench.run_until([&] { return sent; }, 20000, "the next job's beat");
    bench.drive_stream_directly(Stream::apri, nullptr);
    open = true;
    bench.run_until([&] { return bench.tenant_idle(owner); }, opt.max_cycles, "the jobs around the cut");
    hold_elements(bench, owner, nullptr);
    bench.hold_stream(Stream::apri, owner, nullptr);

    std::string what = std::string("next job's beat, ") + item.what;
    std::printf("%s: %u a-priori units held, the tenant's bit %d at the beat\n", what.c_str(), held, int(bit_at_beat));
    expect_close(bench, job, kCut, item.complete, "job cut, " + std::string(item.what));
    expect_close(bench, next, item.full ? kOverrun : kEarlyLast, 0, "next job, " + std::string(item.what));
    expect_whole(bench, later, "good flagged job after them");

    // the model against the counts that the specification gives
    Counters now = bench.model_counters(owner);
    uint32_t dropped = item.full ? 1 : 0;
    expect_change(bench, counters.dropped, now.dropped, dropped, "DROPPED");
    expect_change(bench, counters.apri_dropped, now.apri_dropped, dropped, "APRI_DROPPED");
    expect_change(bench, counters.apri_in, now.apri_in, sent_beats + (1 - dropped) + elems * unit, "APRI_IN");
    expect_change(bench, counters.elems_in, now.elems_in, item.complete + elems, "ELEMS_IN");
    expect_change(bench, counters.faults, now.faults, 2, "FAULTS");

    // the events of the ready model's rule that the beat must have made
    bool events = ready.cases(Stream::apri, ReadyCase::cut) - cuts == 1 &&
                  ready.cases(Stream::apri, ReadyCase::overrun) - overruns == dropped &&
                  ready.cases(Stream::apri, ReadyCase::first_last) - first_lasts == 1 - dropped;
    if (!events) {
      bench.fail(what + ": the ready model did not see the cut and the " + (item.full ? "overrun" : "early TLAST"));
    }
    reached += events && sent && bit_at_beat != item.full;
  }
  finish(bench, "a beat of the next flagged job on the a-priori stream");
  for (const Job* job : others) expect_whole(bench, *job, "job of another tenant");
  if (reached != int(cases.size())) {
    bench.fail(std::to_string(reached) + " of " + std::to_string(cases.size()) +
               " cases of the next job's beat reached");
  }
  return bench.errors();
}

}  // namespace

void add_apri_edge_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["apri_reset_end"] = test_apri_reset_end;
  tests["antenna_reset_end"] = test_antenna_reset_end;
  tests["channel_reset_end"] = test_channel_reset_end;
  tests["frontend_reset_end"] = test_frontend_reset_end;
  tests["apri_short_close"] = test_apri_short_close;
  tests["apri_next_overrun"] = test_apri_next_overrun;
}

}  // namespace tb
