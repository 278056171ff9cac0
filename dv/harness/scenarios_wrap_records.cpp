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
constexpr uint32_t kQueueDepth = 64;
constexpr uint32_t kQueueFull = 0x100;
constexpr uint64_t kHeldCycles = 100;
constexpr size_t kFaultLogDepth = 16;
constexpr uint32_t kLogLost = 0x100;
// three layers of 64-QAM, so an a-priori unit is two beats and a TLAST on its first is early
constexpr uint32_t kWideLayers = 3;
constexpr uint32_t kWideQam = 2u | (2u << 2) | (2u << 4);

// record-less jobs among tags 2 to 63, the first ones of each list taken
constexpr uint32_t kMalformedTags[] = {10, 33, 50};
constexpr uint32_t kUnflaggedTags[] = {5, 24, 41, 58};

enum class Faulted { older, younger };

// FAULT_LOG fields
uint32_t log_entry(int tag, int code) {
  return (1u << 31) | (uint32_t(code) << 24) | (uint32_t(kOwner) << 16) | uint32_t(tag);
}

// pops the fault log until it reads empty
void read_fault_log(Bench& bench, std::vector<uint32_t>& entries) {
  bench.read(reg::fault_log, [&bench, &entries](uint32_t, uint32_t value) {
    if (!(value >> 31)) return;
    entries.push_back(value);
    read_fault_log(bench, entries);
  });
}

struct WrapCase {
  std::vector<Stream> lead;
  Faulted faulted;
  uint32_t malformed;
  uint32_t unflagged;
};

bool listed(const uint32_t* tags, uint32_t count, uint32_t tag) {
  return std::find(tags, tags + count, tag) != tags + count;
}

bool leads(const WrapCase& item, Stream stream) {
  return std::find(item.lead.begin(), item.lead.end(), stream) != item.lead.end();
}

// Tag 0 completes alone. Tags 1 to 64 then fill the queue, so tag 64 takes slot 0 next to tag 1 in
// slot 1. The leading streams close every one of them while the other streams hold tag 1, then the
// held streams send everything 100 cycles later. Between tag 1 and tag 64, every job that is not
// malformed, and on the a-priori stream not unflagged, closes with TLAST on its first beat.
int run_wrap_record(Bench& bench, const WrapCase& item) {
  const Options& opt = bench.options();
  std::vector<Stream> streams = element_streams(bench);
  streams.push_back(Stream::apri);
  for (Stream stream : item.lead) {
    if (std::find(streams.begin(), streams.end(), stream) == streams.end()) {
      bench.fail(std::string("the ") + stream_name(stream) + " stream is not a port of the " +
                 (bench.reduced() ? "reduced" : "array") + " build");
      return bench.errors();
    }
  }
  const bool apri_leads = leads(item, Stream::apri);
  enable(bench, 1u << kOwner);
  bench.set_backlog(int(kQueueDepth));
  const uint32_t page = reg::page(kOwner);

  JobSpec plain = apri_leads ? short_spec(opt, 1, kWideLayers, kWideQam, false) : short_spec(opt, 1, 1, 0, false);
  plain.scenario_driven = false;
  Job& first = bench.add_job(kOwner, plain);
  bench.run_until([&] { return bench.tenant_idle(kOwner); }, opt.max_cycles, "job tag 0");
  expect_whole(bench, first, "job tag 0");
  Counters before = bench.model_counters(kOwner);

  std::vector<Job*> jobs;
  for (uint32_t tag = 1; tag <= kQueueDepth; ++tag) {
    JobSpec spec = plain;
    const bool malformed = listed(kMalformedTags, item.malformed, tag);
    const bool unflagged = listed(kUnflaggedTags, item.unflagged, tag);
    const bool end = tag == 1 || tag == kQueueDepth;
    const bool whole = (tag == 1) == (item.faulted == Faulted::younger);
    if (malformed) spec.desc.elems = 0;
    if (tag == 1 || (apri_leads && !unflagged)) spec.desc.flags = kDescFlagApri;
    for (Stream stream : streams) {
      const bool early = leads(item, stream) ? !(end && whole) : !end;
      if (early) stream_injection(spec, stream).early_last = 0;
    }
    jobs.push_back(&bench.add_job(kOwner, spec));
  }
  Job& older = *jobs.front();
  Job& younger = *jobs.back();

  bool released = false;
  std::vector<Stream> held;
  for (Stream stream : streams) {
    if (leads(item, stream)) continue;
    held.push_back(stream);
    bench.hold_stream(stream, kOwner, [&released](const Job&) { return released; });
  }
  bench.run_until(
      [&] {
        return std::all_of(item.lead.begin(), item.lead.end(),
                           [&](Stream stream) { return younger.closed[size_t(stream)]; });
      },
      opt.max_cycles, "tag 64 closed on the leading streams");

  // queue full with tag 1 open on the held streams
  uint32_t open = 0;
  for (const auto& job : bench.jobs(kOwner)) {
    JobDone done;
    open += job->submitted && !bench.completion(kOwner, job->outcome.tag, done);
  }
  for (size_t index = 0; index < jobs.size(); ++index) {
    if (!jobs[index]->submitted || jobs[index]->outcome.tag != int(index + 1)) {
      bench.fail("job " + std::to_string(index + 1) + " did not take the tag of its place");
      break;
    }
  }
  for (Stream stream : held) {
    if (older.started_at[size_t(stream)]) {
      bench.fail(std::string("tag 1 started on the held ") + stream_name(stream) + " stream");
    }
  }
  if (open != kQueueDepth) {
    bench.fail(std::to_string(open) + " jobs open when tag 64 closed on the leading streams, expected " +
               std::to_string(kQueueDepth));
  }
  bench.expect_read(page + reg::queue, open | (open >= kQueueDepth ? kQueueFull : 0), "QUEUE with tag 1 held");

  // With the interrupt off nothing drains the log, so it keeps the first 16 faults reported after
  // the release. Until then only the malformed jobs may have reported theirs.
  bench.write(page + reg::irq_enable, 0);
  std::vector<uint32_t> early;
  read_fault_log(bench, early);
  bench.axil_settle();
  for (uint32_t entry : early) {
    const uint32_t tag = entry & 0xFF;
    if (entry != log_entry(int(tag), kZeroElements) || !listed(kMalformedTags, item.malformed, tag)) {
      bench.fail("fault log entry " + hex(entry) + " before tag 1 closed on every stream");
    }
  }
  const uint64_t hold_end = bench.now() + kHeldCycles;
  bench.run_until([&] { return bench.now() >= hold_end; }, 2 * kHeldCycles, "the cycles before the held streams");
  released = true;
  std::printf("tag 64 closed on the leading streams, %u jobs open, held streams released in cycle %llu\n", open,
              (unsigned long long)bench.now());

  bench.drain(opt.max_cycles);
  std::vector<uint32_t> logged;
  uint32_t status = 0;
  bench.read(reg::fault_log_status, [&status](uint32_t, uint32_t value) { status = value; });
  read_fault_log(bench, logged);
  bench.expect_read(page + reg::irq_status, 3, "IRQ_STATUS after the release", 3);
  bench.axil_settle();
  finish(bench, "close records at the wrap of the queue slots");
  for (Stream stream : held) bench.hold_stream(stream, kOwner, nullptr);

  // each job against the model, and the model against the case
  uint32_t faults = 0;
  uint32_t elements = 0;
  const Job* last_faulted = nullptr;
  std::vector<uint32_t> reported;
  for (size_t index = 0; index < jobs.size(); ++index) {
    const Job& job = *jobs[index];
    const uint32_t tag = uint32_t(index + 1);
    const std::string what = "tag " + std::to_string(tag);
    if (listed(kMalformedTags, item.malformed, tag)) {
      expect_close(bench, job, kZeroElements, 0, what + ", malformed");
      ++faults;
      continue;
    }
    const bool clean = (tag == 1 || tag == kQueueDepth) && (tag == 1) == (item.faulted == Faulted::younger);
    if (clean) {
      expect_whole(bench, job, what + ", sent whole on the leading streams");
      elements += job.spec.desc.elems;
    } else {
      expect_close(bench, job, kEarlyLast, 0, what + ", TLAST on the first beat");
      ++faults;
    }
    JobDone done;
    if (bench.completion(kOwner, job.outcome.tag, done) && done.fault) {
      last_faulted = &job;
      reported.push_back(log_entry(done.tag, done.fault));
    }
  }

  // faults in tag order, the first 16 kept by the log and the rest lost
  const size_t kept = std::min<size_t>(reported.size(), kFaultLogDepth);
  const uint32_t expected_status = uint32_t(kept) | (reported.size() > kept ? kLogLost : 0);
  if (status != expected_status) {
    bench.fail("FAULT_LOG_STATUS after the release reads " + hex(status) + ", expected " + hex(expected_status));
  }
  for (size_t index = 0; index < std::max(kept, logged.size()); ++index) {
    const uint32_t seen = index < logged.size() ? logged[index] : 0;
    const uint32_t expected = index < kept ? reported[index] : 0;
    if (seen != expected) {
      bench.fail("fault log entry " + std::to_string(index) + " after the release reads " + hex(seen) +
                 ", expected " + hex(expected));
    }
  }
  for (size_t index = 1; index < jobs.size(); ++index) {
    if (jobs[index]->done_cycle < jobs[index - 1]->done_cycle) {
      bench.fail("tag " + std::to_string(index + 1) + " completed before tag " + std::to_string(index));
    }
  }
  Counters after = bench.model_counters(kOwner);
  expect_change(bench, before.faults, after.faults, faults, "FAULTS");
  expect_change(bench, before.elems_in, after.elems_in, elements, "ELEMS_IN");
  expect_change(bench, before.dropped, after.dropped, 0, "DROPPED");

  // Faults are reported in tag order as jobs close on every stream, and a malformed job at its
  // submit, so the last report is that of the youngest faulted job that was not malformed.
  expect_last_reports(bench, younger, last_faulted);
  std::printf("tag 1 %u of %u elements out, %llu LLR mismatches\n", older.received, older.spec.desc.elems,
              (unsigned long long)bench.stats(kOwner).mismatches);
  return bench.errors();
}

}  // namespace

void add_wrap_record_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  const std::vector<std::pair<std::string, std::vector<Stream>>> lead_sets = {
      {"fe", {Stream::frontend}},
      {"antenna", {Stream::antenna}},
      {"channel", {Stream::channel}},
      {"antenna_channel", {Stream::antenna, Stream::channel}},
      {"apri", {Stream::apri}},
  };
  for (const auto& lead : lead_sets) {
    const bool apri = lead.second.front() == Stream::apri;
    // malformed and unflagged jobs between the two, an odd number in all but the even runs
    const std::vector<std::pair<std::string, std::pair<uint32_t, uint32_t>>> counts = {
        {"one", {1, apri ? 2u : 0u}},
        {"three", {3, apri ? 2u : 0u}},
        {"even", {apri ? 1u : 2u, apri ? 1u : 0u}},
    };
    for (const auto& side : {std::make_pair(std::string("older"), Faulted::older),
                             std::make_pair(std::string("younger"), Faulted::younger)}) {
      // a flagged vector waits for its a-priori unit, so tag 1 cannot go whole ahead of it
      if (lead.second.front() == Stream::frontend && side.second == Faulted::younger) continue;
      for (const auto& count : counts) {
        WrapCase item{lead.second, side.second, count.second.first, count.second.second};
        tests["wrap_record_" + lead.first + "_" + side.first + "_" + count.first] = [item](Bench& bench) {
          return run_wrap_record(bench, item);
        };
      }
    }
  }
}

}  // namespace tb
