#include <cstdio>
#include <map>
#include <memory>
#include <string>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

constexpr int kVictim = 0;
constexpr int kOther = 1;

struct CounterRead {
  uint32_t offset;
  const char* name;
};

const CounterRead kCounters[] = {
    {reg::elems_in, "ELEMS_IN"}, {reg::elems_out, "ELEMS_OUT"}, {reg::nodes, "NODES"},       {reg::exhausted, "EXHAUSTED"},
    {reg::faults, "FAULTS"},     {reg::dropped, "DROPPED"},     {reg::refused, "REFUSED"},
};

uint32_t counter_of(const Counters& counters, uint32_t offset) {
  switch (offset) {
    case reg::elems_in: return counters.elems_in;
    case reg::elems_out: return counters.elems_out;
    case reg::nodes: return counters.nodes;
    case reg::exhausted: return counters.exhausted;
    case reg::faults: return counters.faults;
    case reg::dropped: return counters.dropped;
    default: return counters.refused;
  }
}

}  // namespace

// Per-tenant counters read while the tenant is in reset and right after it. The tenant's element is
// held on the port by TREADY, so the reset cannot end before the reads are done. During the reset the
// counters keep their values and keep counting, the held element is not counted when it leaves, and
// every counter reads 0 once TENANT_RST reads 0. Without settle, the reset comes while elements whose
// input has all arrived still wait in the front end.
int reset_counters(Bench& bench, bool settle) {
  const Options& opt = bench.options();
  const uint32_t page = reg::page(kVictim);
  const std::string who = "tenant " + std::to_string(kVictim) + " ";

  for (int tenant : {kVictim, kOther}) bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.axil_settle();

  // every counter of the victim moves before the reset
  JobSpec spec = base_spec(opt);
  Job& refused = bench.add_job(kVictim, spec);
  refused.force_submit = true;
  refused.expect_refused = true;
  Job* pointer = &refused;
  bench.run_until([pointer] { return pointer->refused || pointer->submitted; }, opt.max_cycles,
                  "submit to the disabled tenant");
  bench.set_enables((1u << kVictim) | (1u << kOther));
  bench.axil_settle();
  JobSpec bad = spec;
  bad.desc.list = 0;
  bench.add_job(kVictim, spec);
  bench.add_job(kVictim, bad);
  bench.add_job(kOther, spec);
  bench.drain(opt.max_cycles);
  int stale = int((bench.next_tag(kVictim) + 100) & 0xFF);
  bench.send_raw(element_streams(bench).front(), kVictim, stale, 1);
  bench.run_until([&bench] { return bench.tenant_idle(kVictim); }, 1000, "the stale beat");

  // traffic at the reset, with only the victim's elements let out
  JobSpec busy = spec;
  busy.desc.elems = uint32_t((settle ? 2 : 4) * opt.elems);
  bench.add_job(kVictim, busy);
  bench.add_job(kOther, busy);
  bench.set_stall(kOther, true);
  uint64_t out_before = bench.stats(kVictim).elements;
  bench.run_until([&] { return bench.stats(kVictim).elements >= out_before + 8; }, opt.max_cycles,
                  "elements of the tenant before its reset");
  bench.hold_output(true);
  bench.run_until([&] { return bench.output_waiting(kVictim); }, 20000, "an element of the tenant held on the port");
  bench.axil_settle();

  // every element whose input has arrived is counted in ELEMS_IN before the reset
  if (settle) {
    auto counted = std::make_shared<bool>(false);
    auto polled = std::make_shared<bool>(true);
    bench.run_until(
        [&] {
          bool sent = true;
          for (Stream stream : element_streams(bench)) {
            sent = sent && bench.jobs(kVictim).back()->closed[size_t(stream)];
          }
          if (*polled && sent) {
            *polled = false;
            bench.read(page + reg::elems_in, [&bench, counted, polled](uint32_t, uint32_t value) {
              *polled = true;
              *counted = value == bench.model_counters(kVictim).elems_in;
            });
          }
          return *counted;
        },
        40000, "ELEMS_IN of the held tenant equal to the model");
    bench.axil_settle();
  }

  Counters before = bench.model_counters(kVictim);
  std::printf("before the reset: ELEMS_IN %u ELEMS_OUT %u EXHAUSTED %u FAULTS %u DROPPED %u REFUSED %u\n",
              before.elems_in, before.elems_out, before.exhausted, before.faults, before.dropped, before.refused);
  if (!before.elems_out || !before.exhausted || !before.faults || !before.dropped || !before.refused) {
    bench.fail("a counter of the tenant is 0 before its reset, so the test cannot see it kept");
  }

  // the ready bits are low from the first cycle of the reset, the cycle of BVALID
  std::map<uint64_t, uint32_t> ready_history;
  auto record_ready = [&] {
    uint32_t ready = 0;
    for (Stream stream : element_streams(bench)) ready |= (bench.tenant_ready(stream) >> kVictim) & 1u;
    ready_history[bench.now()] = ready;
  };
  bench.reset_tenant(kVictim, false);

  auto during = std::make_shared<int>(0);
  for (const auto& counter : kCounters) {
    if (counter.offset == reg::nodes) continue;
    bench.read(page + counter.offset, [&bench, &before, counter, who](uint32_t, uint32_t value) {
      uint32_t expected = counter_of(bench.model_counters(kVictim), counter.offset);
      if (value != expected) {
        bench.fail(who + counter.name + " reads " + std::to_string(value) + " during the reset, expected " +
                   std::to_string(expected));
      }
      if (expected != counter_of(before, counter.offset)) {
        bench.fail(who + counter.name + " of the model moved at the start of the reset");
      }
    });
  }
  bench.expect_write(page + reg::submit, 1, kSlverr, "submit during the reset");
  bench.expect_read(page + reg::refused, before.refused + 1, "REFUSED after a submit refused during the reset");
  // the bench polls TENANT_RST all through the reset, so the port never goes idle here
  auto marker = std::make_shared<bool>(false);
  auto in_reset = [&bench, during, marker](uint32_t, uint32_t value) {
    *marker = true;
    if ((value >> kVictim) & 1u) {
      ++*during;
    } else {
      bench.fail("the reset ended while the tenant's element was held on the port");
    }
  };
  bench.read(reg::tenant_rst, in_reset);
  uint64_t limit = bench.now() + 20000;
  while (!*marker && bench.now() < limit && bench.errors() < 20) {
    record_ready();
    bench.step();
  }

  // beats sent during the reset are dropped and counted
  uint64_t reset_at = bench.reset_cycle(kVictim);
  bench.send_raw(element_streams(bench).front(), kVictim, stale, 2);
  for (int cycle = 0; cycle < 20; ++cycle) bench.step();
  Counters inside = bench.model_counters(kVictim);
  if (inside.dropped != before.dropped + 2) {
    bench.fail("the model counted " + std::to_string(inside.dropped - before.dropped) +
               " beats dropped during the reset, 2 were sent");
  }
  bench.expect_read(page + reg::dropped, before.dropped + 2, "DROPPED after two beats during the reset");
  bench.expect_read(page + reg::elems_out, before.elems_out, "ELEMS_OUT during the reset");
  *marker = false;
  bench.read(reg::tenant_rst, in_reset);
  bench.run_until([marker] { return *marker; }, 20000, "the reads during the reset");

  // the ready bit fell exactly at the first cycle of the reset
  auto last = ready_history.find(reset_at - 1);
  auto first = ready_history.find(reset_at);
  if (last == ready_history.end() || first == ready_history.end()) {
    bench.fail("ready bits not recorded around the first cycle of the reset");
  } else {
    std::printf("reset of tenant %d from cycle %llu, ready bit %u before and %u in the first cycle\n", kVictim,
                (unsigned long long)reset_at, last->second, first->second);
    // with input in flight the buffer can be full, so only the settled run needs the bit high before
    if (settle && !last->second) bench.fail("the tenant's ready bit was already low before its reset, so the check is empty");
    if (first->second) bench.fail("the tenant's ready bit is high in the first cycle of its reset");
  }

  // the held element leaves uncounted, and every counter reads 0 once the reset is over
  uint64_t out_at_release = bench.stats(kVictim).elements;
  bench.hold_output(false);
  struct Poll {
    bool over = false;
    int after_element = 0;
  };
  auto poll = std::make_shared<Poll>();
  auto next = std::make_shared<std::function<void()>>();
  *next = [&bench, &before, poll, next, page, who, out_at_release] {
    auto out = std::make_shared<uint32_t>(0);
    auto exhausted = std::make_shared<uint32_t>(0);
    auto left = std::make_shared<bool>(false);
    bench.read(page + reg::elems_out, [out, left, &bench, out_at_release](uint32_t, uint32_t value) {
      *out = value;
      *left = bench.stats(kVictim).elements > out_at_release;
    });
    bench.read(page + reg::exhausted, [exhausted](uint32_t, uint32_t value) { *exhausted = value; });
    bench.read(reg::tenant_rst, [&bench, &before, poll, next, out, exhausted, left, page, who](uint32_t,
                                                                                             uint32_t value) {
      if (!((value >> kVictim) & 1u)) {
        for (const auto& counter : kCounters) {
          bench.expect_read(page + counter.offset, 0, who + counter.name + " right after the reset");
        }
        poll->over = true;
        return;
      }
      if (*out != before.elems_out || *exhausted != before.exhausted) {
        bench.fail(who + "ELEMS_OUT " + std::to_string(*out) + " and EXHAUSTED " + std::to_string(*exhausted) +
                   " during the reset, expected " + std::to_string(before.elems_out) + " and " +
                   std::to_string(before.exhausted) + (*left ? ", read after the held element left" : ""));
      }
      poll->after_element += *left;
      (*next)();
    });
  };
  (*next)();
  bench.run_until([poll] { return poll->over; }, 20000, "the end of the reset");
  *next = [] {};
  bench.axil_settle();
  if (bench.stats(kVictim).elements != out_at_release + 1) {
    bench.fail("the element held on the port at the reset did not leave exactly once");
  }
  std::printf("%d reads of TENANT_RST saw the reset with the element held, %d after it left\n", *during,
              poll->after_element);

  // the tenant starts again and its counters follow the model from 0
  bench.configure(kVictim, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_stall(kOther, false);
  bench.set_enables((1u << kVictim) | (1u << kOther));
  bench.axil_settle();
  bench.add_job(kVictim, spec);
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("counters during a tenant reset");
  return bench.errors();
}

int test_reset_counters(Bench& bench) { return reset_counters(bench, true); }

int test_reset_counters_inflight(Bench& bench) { return reset_counters(bench, false); }

}  // namespace tb
