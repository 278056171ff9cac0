#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr int kOwner = 0;
constexpr int kEarlyLast = 8;
constexpr int kZeroElements = 1;
constexpr uint64_t kIdleCycles = 100;
constexpr uint32_t kTags = 256;
constexpr size_t kApri = size_t(Stream::apri);
constexpr size_t kFrontend = size_t(Stream::frontend);

std::vector<Stream> all_streams(const Bench& bench) {
  std::vector<Stream> streams = element_streams(bench);
  streams.push_back(Stream::apri);
  return streams;
}

// 1 layer of QPSK, G = 8, L = 2, K = 0
JobSpec short_spec(const Options& opt, uint32_t elems, uint32_t budget, bool flagged) {
  JobSpec spec = base_spec(opt);
  spec.desc.elems = elems;
  spec.desc.group = 8;
  spec.desc.layers = 1;
  spec.desc.qam = 0;
  spec.desc.list = 2;
  spec.desc.sparse = 0;
  spec.desc.budget = budget;
  spec.desc.flags = flagged ? kDescFlagApri : 0;
  spec.apri_kind = ApriKind::gaussian;
  return spec;
}

// model counters of the tenant against the values that the specification gives for a clean run
void expect_counters(Bench& bench, int tenant, uint32_t elements, uint32_t faults) {
  Counters counters = bench.model_counters(tenant);
  std::string who = "tenant " + std::to_string(tenant) + " ";
  if (counters.dropped != 0) bench.fail(who + "DROPPED " + std::to_string(counters.dropped) + " in the model, expected 0");
  if (counters.faults != faults) {
    bench.fail(who + "FAULTS " + std::to_string(counters.faults) + " in the model, expected " + std::to_string(faults));
  }
  if (counters.elems_in != elements || counters.elems_out != elements) {
    bench.fail(who + "ELEMS_IN " + std::to_string(counters.elems_in) + " and ELEMS_OUT " +
               std::to_string(counters.elems_out) + " in the model, expected " + std::to_string(elements));
  }
}

// idle cycles between a job's close and the next job's first beat on each stream, as sent
uint32_t count_back_to_back(Bench& bench, int tenant, Stream stream) {
  std::map<uint64_t, uint32_t> gaps;
  const Job* previous = nullptr;
  for (const auto& job : bench.jobs(tenant)) {
    size_t index = size_t(stream);
    if (!job->started_at[index] || !job->closed_at[index]) continue;
    if (previous) ++gaps[job->started_at[index] - previous->closed_at[index] - 1];
    previous = job.get();
  }
  std::string line;
  for (const auto& entry : gaps) line += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  std::printf("tenant %d %s stream, idle cycles after a close:%s\n", tenant, stream_name(stream),
              line.empty() ? " none" : line.c_str());
  return gaps[0];
}

// Submit every job while the streams are held, wait 100 cycles, then release every stream with no
// idle cycle after a close, so that each job's first beat follows the close of the job before it.
void run_back_to_back(Bench& bench, uint32_t mask, const std::vector<Job*>& jobs) {
  const Options& opt = bench.options();
  bool open = false;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!bit_of(mask, tenant)) continue;
    for (Stream stream : all_streams(bench)) bench.hold_stream(stream, tenant, [&open](const Job&) { return open; });
  }
  bench.run_until(
      [&] {
        for (const Job* job : jobs) {
          if (!job->submitted && !job->refused) return false;
        }
        return true;
      },
      opt.max_cycles, "every SUBMIT answered");
  uint64_t last = 0;
  for (const Job* job : jobs) last = std::max(last, job->submit_cycle);
  bench.run_until([&] { return bench.now() >= last + kIdleCycles; }, 2 * kIdleCycles, "the idle cycles after the submits");
  open = true;
  bench.run_until([&] { return bench.all_idle(); }, opt.max_cycles, "the back-to-back jobs");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    for (Stream stream : all_streams(bench)) bench.hold_stream(stream, tenant, nullptr);
  }
}

// Six short jobs of one tenant, submitted ahead and then sent back to back.
int test_short_jobs_close(Bench& bench) {
  const Options& opt = bench.options();
  bool flagged = opt.apri != "none";
  enable(bench, 1u << kOwner);
  bench.set_backlog(64);
  bench.set_close_gap(0);
  std::vector<Job*> jobs;
  uint32_t elements = 0;
  for (uint32_t elems : {1u, 1u, 2u, 1u, 3u, 2u}) {
    jobs.push_back(&bench.add_job(kOwner, short_spec(opt, elems, 16, flagged)));
    elements += elems;
  }
  run_back_to_back(bench, 1u << kOwner, jobs);
  finish(bench, "short jobs back to back");
  for (const Job* job : jobs) expect_whole(bench, *job, "short job");
  expect_counters(bench, kOwner, elements, 0);
  Stream first = bench.reduced() ? Stream::frontend : Stream::antenna;
  if (!count_back_to_back(bench, kOwner, first)) {
    bench.fail("no job started in the cycle after the close of the job before it");
  }
  if (!bench.reduced()) count_back_to_back(bench, kOwner, Stream::channel);
  if (flagged) count_back_to_back(bench, kOwner, Stream::apri);
  return bench.errors();
}

// Short jobs of random length, layers and QAM orders on every tenant, sent back to back.
int test_short_jobs_random(Bench& bench) {
  const Options& opt = bench.options();
  uint32_t mask = (1u << opt.tenants) - 1;
  enable(bench, mask);
  bench.set_backlog(64);
  bench.set_close_gap(0);
  std::vector<Job*> jobs;
  std::vector<uint32_t> elements(kTenants, 0);
  int count = std::min(opt.jobs, 64);
  for (int job = 0; job < count; ++job) {
    for (int tenant = 0; tenant < opt.tenants; ++tenant) {
      JobSpec spec = base_spec(opt);
      spec.desc.layers = 1 + bench.gen().below(uint32_t(std::max(1, opt.layers)));
      spec.desc.qam = 0;
      for (uint32_t layer = 0; layer < spec.desc.layers; ++layer) spec.desc.qam |= bench.gen().below(4) << (2 * layer);
      spec.desc.group = uint32_t(spt::min_group(int(spec.desc.layers)));
      spec.desc.elems = 1 + bench.gen().below(3);
      spec.desc.budget = std::max<uint32_t>(spec.desc.budget, 2 * spec.desc.layers);
      jobs.push_back(&bench.add_job(tenant, spec));
      elements[size_t(tenant)] += spec.desc.elems;
    }
  }
  run_back_to_back(bench, mask, jobs);
  finish(bench, "random short jobs back to back");
  for (const Job* job : jobs) expect_whole(bench, *job, "short job");
  uint32_t back_to_back = 0;
  for (int tenant = 0; tenant < opt.tenants; ++tenant) {
    expect_counters(bench, tenant, elements[size_t(tenant)], 0);
    for (Stream stream : all_streams(bench)) back_to_back += count_back_to_back(bench, tenant, stream);
  }
  if (!back_to_back) bench.fail("no job started in the cycle after the close of the job before it");
  return bench.errors();
}

// Job A (3 layers of 64-QAM, N = 25, G = 24) and job B (1 layer of QPSK, N = 13, G = 8), both
// flagged. B's SUBMIT is answered 4 cycles before A's last a-priori beat, and B's first a-priori
// beat follows 5 cycles after A's last. The a-priori stream is driven here, the others by the
// sources.
int test_apri_close_next(Bench& bench) {
  const Options& opt = bench.options();
  enable(bench, 1u << kOwner);
  JobSpec first = base_spec(opt);
  first.desc.layers = 3;
  first.desc.qam = 2u | (2u << 2) | (2u << 4);
  first.desc.elems = 25;
  first.desc.group = 24;
  first.desc.flags = kDescFlagApri;
  first.apri_kind = ApriKind::gaussian;
  first.apri_direct = true;
  JobSpec second = short_spec(opt, 13, opt.budget, true);
  second.desc.list = uint32_t(opt.list);
  second.desc.sparse = uint32_t(opt.sparse);
  second.apri_direct = true;

  Job& job_a = bench.add_job(kOwner, first);
  Job* job_b = nullptr;
  const uint32_t beats_a = bench.stream_beats(job_a, Stream::apri);
  const uint32_t unit_a = apri_beats(first.desc);
  uint32_t sent_a = 0;
  uint32_t sent_b = 0;
  uint64_t last_a_at = 0;
  uint64_t first_b_at = 0;
  bool missed = false;
  bench.drive_stream_directly(Stream::apri, [&](StreamBeat& beat) {
    const uint64_t now = bench.now();
    const bool high = bit_of(bench.tenant_ready(Stream::apri), kOwner);
    if (sent_a + 1 < beats_a) {
      if (!job_a.submitted || now <= job_a.ready_cycle || (sent_a % unit_a == 0 && !high)) return;
      bench.job_beat(job_a, Stream::apri, sent_a++, beat);
      return;
    }
    if (sent_a + 1 == beats_a) {
      if (!job_b || !job_b->submitted) return;
      if (now < job_b->submit_cycle + 4) return;
      missed = missed || now != job_b->submit_cycle + 4;
      bench.job_beat(job_a, Stream::apri, sent_a++, beat);
      last_a_at = now;
      return;
    }
    if (!job_b || sent_b >= bench.stream_beats(*job_b, Stream::apri)) return;
    if (now < last_a_at + 5 || !high) return;
    if (sent_b == 0) {
      missed = missed || now != last_a_at + 5;
      first_b_at = now;
    }
    bench.job_beat(*job_b, Stream::apri, sent_b++, beat);
  });
  bench.run_until([&] { return sent_a + 1 == beats_a; }, opt.max_cycles, "job A's a-priori beats but its last");
  job_b = &bench.add_job(kOwner, second);
  bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "jobs A and B");
  bench.drive_stream_directly(Stream::apri, nullptr);
  finish(bench, "a-priori stream, the next job close after a close");

  std::printf("job B's SUBMIT answered in cycle %llu, A's last a-priori beat in %llu, B's first in %llu\n",
              (unsigned long long)job_b->submit_cycle, (unsigned long long)last_a_at, (unsigned long long)first_b_at);
  if (missed || !first_b_at) {
    bench.fail("the a-priori beats did not meet the timing of the case (B's first beat 9 cycles after its SUBMIT)");
  }
  expect_whole(bench, job_a, "job A");
  expect_whole(bench, *job_b, "job B");
  expect_counters(bench, kOwner, first.desc.elems + second.desc.elems, 0);
  return bench.errors();
}

// A flagged job whose a-priori stream closes after 15 of its 18 units, so its front-end stream
// runs in discard mode up to its TLAST, then the next flagged job's record header 0 to 4 cycles
// after that close. The next job is submitted while the first waits at its last beat, which then
// closes it 8 - gap cycles after the SUBMIT answer, so the header comes 9 cycles after that answer.
int test_frontend_close_next(Bench& bench) {
  const Options& opt = bench.options();
  if (!bench.reduced()) {
    bench.fail("the front-end stream is not a port of the array build");
    return bench.errors();
  }
  enable(bench, 1u << kOwner);
  bench.set_close_gap(0);
  const uint32_t kept = 15;
  const uint64_t header_after = 9;
  JobSpec first = short_spec(opt, 18, opt.budget, true);
  first.desc.list = uint32_t(opt.list);
  first.desc.sparse = uint32_t(opt.sparse);
  first.apri.early_last = int(kept * apri_beats(first.desc)) - 1;
  JobSpec second = first;
  second.desc.elems = 22;
  second.apri = Injection();

  int reached = 0;
  for (uint64_t gap = 0; gap <= 4; ++gap) {
    Counters before = bench.model_counters(kOwner);
    Job& job_a = bench.add_job(kOwner, first);
    Job* pointer_a = &job_a;
    Job* pointer_b = nullptr;

    // A's last beat waits for B's SUBMIT answer and for the bit to stay high
    const uint32_t beats_a = bench.stream_beats(job_a, Stream::frontend);
    uint64_t high_from = 0;
    bool waiting = false;
    bench.hold_units(Stream::frontend, kOwner, [&, pointer_a, beats_a, gap](const Job& held, uint32_t) {
      if (&held != pointer_a || held.sent[kFrontend] + 1 != beats_a) return true;
      waiting = held.closed[kApri];
      if (!waiting) return false;
      if (!bit_of(bench.tenant_ready(Stream::frontend), kOwner) || !high_from) high_from = bench.now();
      if (!pointer_b || !pointer_b->submitted) return false;
      pointer_b->ready_cycle = pointer_b->submit_cycle + header_after;
      return bench.now() + gap >= pointer_b->submit_cycle + header_after - 1;
    });
    bench.hold_stream(Stream::frontend, kOwner, [&, pointer_a, gap](const Job& held) {
      if (&held != pointer_b) return true;
      return pointer_a->closed[kFrontend] && bench.now() >= pointer_a->closed_at[kFrontend] + 1 + gap;
    });
    bench.run_until([&] { return waiting && high_from && bench.now() >= high_from + 16; }, opt.max_cycles,
                    "job A at its last front-end beat");
    Job& job_b = bench.add_job(kOwner, second);
    pointer_b = &job_b;
    bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "the two flagged jobs");
    bench.hold_units(Stream::frontend, kOwner, nullptr);
    bench.hold_stream(Stream::frontend, kOwner, nullptr);

    const uint64_t close = job_a.closed_at[kFrontend];
    const uint64_t header = job_b.started_at[kFrontend];
    std::printf("gap %llu: B's SUBMIT answered in cycle %llu, A closed on the front-end stream in %llu, B's "
                "record header in %llu\n",
                (unsigned long long)gap, (unsigned long long)job_b.submit_cycle, (unsigned long long)close,
                (unsigned long long)header);
    if (close && header == close + 1 + gap && header == job_b.submit_cycle + header_after) {
      ++reached;
    } else {
      bench.fail("gap " + std::to_string(gap) + " not reached");
    }
    std::string what = "gap " + std::to_string(gap);
    expect_close(bench, job_a, kEarlyLast, kept, "job A, " + what);
    expect_whole(bench, job_b, "job B, " + what);
    Counters after = bench.model_counters(kOwner);
    expect_change(bench, before.dropped, after.dropped, 0, "DROPPED, " + what);
    expect_change(bench, before.faults, after.faults, 1, "FAULTS, " + what);
    expect_change(bench, before.elems_in, after.elems_in, kept + second.desc.elems, "ELEMS_IN, " + what);
  }
  finish(bench, "front-end stream, the next job after a discarding close");
  if (reached != 5) bench.fail(std::to_string(reached) + " of 5 gaps reached");
  return bench.errors();
}

// Job tag 0 with one element, 255 malformed jobs that take tags 1 to 255, then job tag 0 again with
// three elements. Every stream of a job is sent side by side from the same cycle.
int test_tag_wrap_malformed(Bench& bench, bool flagged) {
  const Options& opt = bench.options();
  enable(bench, 1u << kOwner);
  bench.set_backlog(64);
  JobSpec spec = short_spec(opt, 1, 8, flagged);

  Job& first = bench.add_job(kOwner, spec);
  bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "job tag 0");
  if (!first.submitted || first.outcome.tag != 0) bench.fail("the first job did not take tag 0");
  std::vector<Job*> malformed;
  JobSpec empty = spec;
  empty.desc.elems = 0;
  for (uint32_t tag = 1; tag < kTags; ++tag) malformed.push_back(&bench.add_job(kOwner, empty));
  bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "the malformed jobs");

  JobSpec longer = spec;
  longer.desc.elems = 3;
  Job& again = bench.add_job(kOwner, longer);
  bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "job tag 0 again");
  finish(bench, std::string("tag wrap over malformed jobs") + (flagged ? ", flagged" : ""));

  if (!again.submitted || again.outcome.tag != 0) bench.fail("the job after the wrap did not take tag 0");
  const size_t lead = size_t(element_streams(bench).front());
  for (const Stream stream : all_streams(bench)) {
    size_t index = size_t(stream);
    if (stream == Stream::apri && !flagged) continue;
    if (first.started_at[index] != first.started_at[lead] || again.started_at[index] != again.started_at[lead]) {
      bench.fail("the streams of a job did not start in the same cycle");
    }
  }
  int wrong = 0;
  for (const Job* job : malformed) {
    JobDone done;
    bool found = job->submitted && bench.completion(kOwner, job->outcome.tag, done);
    if (!found || done.fault != kZeroElements || done.accepted != 0 || !job->done) ++wrong;
  }
  if (wrong) bench.fail(std::to_string(wrong) + " malformed jobs without their completion with code 1");
  // the model's completions are found by tag, which the two jobs share, so the second is judged by
  // its elements out and its place in the completion order
  expect_whole(bench, first, "job tag 0");
  if (!again.done || again.received != longer.desc.elems) {
    bench.fail("job tag 0 after the wrap: " + std::to_string(again.received) + " of " +
               std::to_string(longer.desc.elems) + " elements out" + (again.done ? "" : ", never completed"));
  }
  expect_counters(bench, kOwner, spec.desc.elems + longer.desc.elems, kTags - 1);
  return bench.errors();
}

}  // namespace

void add_close_wrap_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["short_jobs_close"] = test_short_jobs_close;
  tests["short_jobs_random"] = test_short_jobs_random;
  tests["apri_close_next"] = test_apri_close_next;
  tests["frontend_close_next"] = test_frontend_close_next;
  tests["tag_wrap_malformed"] = [](Bench& bench) { return test_tag_wrap_malformed(bench, false); };
  tests["tag_wrap_malformed_apri"] = [](Bench& bench) { return test_tag_wrap_malformed(bench, true); };
}

}  // namespace tb
