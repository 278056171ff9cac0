#ifndef SPT_JOB_MODEL_H
#define SPT_JOB_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "spt_model.h"

namespace spt {

// Job-level prediction for the top-level scoreboard.
//
// The harness reports every submit with the CSR values it wrote (clip, threshold and budget cap
// of the tenant at that moment) and its APRI flag in the descriptor, every input beat it drives with its TUSER tag and
// TLAST, and the tenant-ready bit it sampled in the cycle of the beat. The model answers with the submit outcome,
// the ordered elements each tenant must output, the job completions and the job faults.
//
// Calls that the model cannot time are the harness's duty: a job's beats must be sent at least
// 8 cycles after its SUBMIT write was answered, and a tenant reset is reported by begin_reset()
// in the first cycle of BVALID of the TENANT_RST write and by end_reset() when it reads 0 again.
// begin_reset() drops every expected element of the tenant except, with keep_head, the oldest one,
// which the block still sends when its first beat is on the output in that cycle or earlier. That
// element is popped during the reset and is not counted in elems_out or exhausted. The counters
// keep counting during the reset and are cleared by end_reset().
//
// A flagged job has the a-priori stream as a third input stream, and an unflagged job is closed on
// it at submit. The accepted count of a flagged job is also limited by its complete a-priori units.
//
// Elements are expected in order per tenant. pop_expected() must be called as each output element
// is checked, because a job completes only when its accepted elements have left.

struct SubmitResult {
  bool ok = false;
  int tag = 0;
  int fault = kFaultNone;
};

struct ExpectedElement {
  int tag = 0;
  int index = 0;
  bool last_of_job = false;
  bool exhausted = false;
  uint32_t nodes = 0;
  std::vector<int> bytes;
  bool flagged = false;
};

struct Completion {
  int tag = 0;
  int fault = kFaultNone;
  uint32_t accepted = 0;
};

struct FaultEvent {
  int tag = 0;
  int code = kFaultNone;
};

struct TenantCounters {
  uint32_t elems_in = 0;
  uint32_t elems_out = 0;
  uint64_t nodes = 0;
  uint32_t exhausted = 0;
  uint32_t faults = 0;
  uint32_t dropped = 0;
  uint32_t refused = 0;
  uint32_t apri_in = 0;
  uint32_t apri_dropped = 0;
};

class JobModel {
 public:
  static constexpr int kTenants = 4;
  static constexpr int kQueueDepth = 64;

  explicit JobModel(bool reduced = false);

  void set_enabled(int tenant, bool enabled);
  void begin_reset(int tenant, bool keep_head = false);
  void end_reset(int tenant);

  SubmitResult submit(int tenant, const Descriptor& desc, int clip, int threshold, uint32_t budget_cap);

  // ant: 16 words (512 bits); chan and fe: 8 words (256 bits); apri: 4 words (128 bits); word w
  // holds bits [32w+31:32w]
  void ant_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready = true);
  void chan_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready = true);
  void fe_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready = true);
  void apri_beat(int tenant, int tag, bool last, const uint32_t* data, bool ready = true);

  const std::deque<ExpectedElement>& expected(int tenant) const { return tenants_[tenant].expected; }
  ExpectedElement pop_expected(int tenant);
  std::deque<Completion>& completions(int tenant) { return tenants_[tenant].completions; }
  std::deque<FaultEvent>& faults(int tenant) { return tenants_[tenant].faults; }
  const TenantCounters& counters(int tenant) const { return tenants_[tenant].counters; }
  int next_tag(int tenant) const { return tenants_[tenant].next_tag; }
  int queue_count(int tenant) const { return static_cast<int>(tenants_[tenant].jobs.size()); }

 private:
  enum Stream { kAnt = 0, kChan = 1, kFe = 2, kApri = 3, kStreams = 4 };

  struct StreamState {
    bool closed = false;
    uint32_t beats = 0;
  };

  struct Group {
    QrdResult qr;
    SlotRecord slot;
  };

  struct Job {
    JobConst job;
    int tag = 0;
    bool malformed = false;
    bool flagged = false;
    int fault = kFaultNone;
    std::array<StreamState, kStreams> streams;
    std::vector<Received> elements;
    std::vector<Group> groups;
    std::vector<Word> record;
    std::vector<std::array<Cplx, kMaxLayers>> vectors;
    std::vector<int> vector_group;
    Channel channel{};
    std::vector<ApriBytes> apri_units;
    std::array<uint32_t, kMaxBits / 4> apri_words{};
    int fe_group = 0;
    int fe_position = 0;
    bool fe_discarding = false;
    uint32_t appended = 0;
    uint32_t sent = 0;
  };

  struct Tenant {
    bool enabled = false;
    bool in_reset = false;
    int next_tag = 0;
    std::deque<Job> jobs;
    std::deque<ExpectedElement> expected;
    std::deque<Completion> completions;
    std::deque<FaultEvent> faults;
    TenantCounters counters;
  };

  void beat(int tenant, Stream stream, int tag, bool last, const uint32_t* data, bool ready);
  void drop(int tenant, Stream stream);
  bool take(int tenant, Job& job, Stream stream, bool last, const uint32_t* data, bool ready);
  uint32_t expected_beats(const Job& job, Stream stream) const;
  bool unit_start(const Job& job, Stream stream) const;
  void close(int tenant, Job& job, Stream stream, int code);
  void fault(int tenant, Job& job, int code);
  bool ingest_complete(const Job& job) const;
  void accept(int tenant, Job& job);
  void advance(int tenant);
  ExpectedElement detect(int tenant, const Job& job, const SlotRecord& slot, const std::array<Cplx, kMaxLayers>& ybar,
                         uint32_t index) const;
  uint32_t apri_unit_beats(const Job& job) const;

  bool reduced_;
  std::array<Tenant, kTenants> tenants_;
};

}  // namespace spt

#endif
