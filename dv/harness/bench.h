#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <array>
#include <set>
#include <tuple>
#include <memory>
#include <string>
#include <vector>

#include "model_port.h"
#include "options.h"
#include "port_log.h"
#include "record.h"
#include "stimulus.h"

namespace tb {

constexpr int kTenants = 4;
constexpr int kEngines = 16;
constexpr int kContextsPerEngine = 8;
constexpr double kClockHz = 384e6;
// rising edges after rst_n rises until every unit has left reset: two synchronizer flops and the
// unit's reset copy
constexpr int kReleaseEdges = 3;

// register map
namespace reg {
constexpr uint32_t id = 0x000;
constexpr uint32_t build = 0x004;
constexpr uint32_t tenant_en = 0x008;
constexpr uint32_t tenant_rst = 0x00C;
constexpr uint32_t quantum = 0x010;
constexpr uint32_t lend_limit = 0x014;
constexpr uint32_t cycles = 0x018;
constexpr uint32_t fault_log = 0x01C;
constexpr uint32_t fault_log_status = 0x020;
constexpr uint32_t weight(int t) { return 0x030 + 4 * uint32_t(t); }
constexpr uint32_t ctx_quota(int t) { return 0x040 + 4 * uint32_t(t); }
constexpr uint32_t budget_cap(int t) { return 0x050 + 4 * uint32_t(t); }
constexpr uint32_t clip(int t) { return 0x060 + 4 * uint32_t(t); }
constexpr uint32_t rts_thr(int t) { return 0x070 + 4 * uint32_t(t); }

constexpr uint32_t page(int t) { return 0x1000 * uint32_t(t + 1); }
constexpr uint32_t desc_elems = 0x000;
constexpr uint32_t desc_group = 0x004;
constexpr uint32_t desc_layers = 0x008;
constexpr uint32_t desc_qam = 0x00C;
constexpr uint32_t desc_nvar = 0x010;
constexpr uint32_t desc_list = 0x014;
constexpr uint32_t desc_sparse = 0x018;
constexpr uint32_t desc_budget = 0x01C;
constexpr uint32_t submit = 0x020;
constexpr uint32_t next_tag = 0x024;
constexpr uint32_t queue = 0x028;
constexpr uint32_t done_count = 0x02C;
constexpr uint32_t last_done = 0x030;
constexpr uint32_t last_fault = 0x034;
constexpr uint32_t ctx_held = 0x038;
constexpr uint32_t desc_flags = 0x03C;
constexpr uint32_t irq_status = 0x040;
constexpr uint32_t irq_enable = 0x044;
constexpr uint32_t elems_in = 0x050;
constexpr uint32_t elems_out = 0x054;
constexpr uint32_t nodes = 0x058;
constexpr uint32_t exhausted = 0x05C;
constexpr uint32_t faults = 0x060;
constexpr uint32_t dropped = 0x064;
constexpr uint32_t refused = 0x068;
constexpr uint32_t apri_in = 0x06C;
constexpr uint32_t apri_dropped = 0x070;
}  // namespace reg

constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;

// deliberate stream errors of one job on one stream
struct Injection {
  int early_last = -1;
  bool late_last = false;
  int cut_at = -1;
  int wrong_tag_at = -1;
  int overrun_from_unit = -1;
};

struct JobSpec {
  Descriptor desc;
  ChannelSpec channel;
  Injection antenna;
  Injection chan;
  Injection frontend;
  Injection apri;
  ApriKind apri_kind = ApriKind::gaussian;
  // the scenario drives the job's a-priori beats itself
  bool apri_direct = false;
  bool send_when_malformed = false;
  bool scenario_driven = false;
};

// one input beat of a stream driven by a scenario
struct StreamBeat {
  bool valid = false;
  int tenant = 0;
  int tag = 0;
  bool last = false;
  std::array<uint32_t, 16> words{};
  uint16_t keep = 0xFFFF;
  // false keeps the beat from the job model until the scenario hands it over with model_beat
  bool to_model = true;
};

// descriptor fields from the command line; layers take empty_order when no QAM order is given
uint32_t qam_field(const std::vector<int>& orders, int layers, int empty_order = 4);
JobSpec base_spec(const Options& opt, int empty_order = 4);

// control port pins, for a scenario that drives the port cycle by cycle
struct AxilPins {
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool bready = false;
  bool rready = false;
  bool awready = false;
  bool wready = false;
  bool arready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool rvalid = false;
  uint32_t rresp = 0;
  uint32_t rdata = 0;
};

// an element as it left the block, kept for --dump or when a scenario asks
struct ElementOut {
  uint32_t user = 0;
  std::vector<uint8_t> bytes;
};

struct Job {
  int tenant = 0;
  int index = 0;
  JobSpec spec;
  JobData data;
  std::vector<Words8> frontend_beats;
  std::vector<uint8_t> frontend_unit_start;
  Snapshot snapshot;
  SubmitOutcome outcome;
  bool submitted = false;
  bool refused = false;
  uint64_t ready_cycle = 0;
  uint64_t submit_cycle = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t last_out_cycle = 0;
  uint64_t done_cycle = 0;
  uint32_t received = 0;
  bool done = false;
  bool abandoned = false;
  bool force_submit = false;
  bool expect_refused = false;
  bool overran = false;
  std::array<bool, 4> closed{};
  std::array<uint32_t, 4> sent{};
  // cycles of the job's first beat and of its close on each stream, sent by its source
  std::array<uint64_t, 4> started_at{};
  std::array<uint64_t, 4> closed_at{};
  std::vector<ElementOut> outputs;
};

// index of the record header of a group in the job's front-end beats
size_t record_header_beat(const Job& job, uint32_t group);

struct TenantStats {
  uint64_t elements = 0;
  uint64_t nodes = 0;
  uint64_t exhausted = 0;
  uint64_t mismatches = 0;
  uint64_t first_out = 0;
  uint64_t last_out = 0;
  uint64_t bit_errors = 0;
  uint64_t bits = 0;
  uint64_t long_elements = 0;
  uint64_t stalled_long = 0;
  std::vector<double> latencies;
};

// what the output held of a tenant in the first cycle of each of its resets
struct ResetStart {
  int resets = 0;
  int first_beat = 0;
  int held = 0;
  int inside = 0;
  int none = 0;
};

struct CounterSample {
  uint64_t cycle = 0;
  std::array<uint32_t, kTenants> nodes{};
  std::array<uint64_t, kTenants> elements{};
};

// model of a tenant's consumer of the output: it drives the tenant's llr_tenant_ready bit each
// cycle and takes each of the tenant's elements as it leaves
class OutputConsumer {
 public:
  virtual ~OutputConsumer() = default;
  virtual bool ready(int tenant, uint64_t cycle) = 0;
  virtual void take(int tenant, const Job& job, uint32_t element, const std::vector<uint8_t>& bytes,
                    uint64_t cycle) = 0;
};

struct Dut;
class ReadyModel;

class Bench {
 public:
  explicit Bench(const Options& options);
  ~Bench();

  // clock and reset
  void step();
  uint64_t now() const { return cycle_; }
  void hold_reset(int cycles);
  void probe_first_cycle() { probe_armed_ = true; }
  bool in_reset() const { return in_reset_; }
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  // register access, one access at a time in issue order
  void write(uint32_t addr, uint32_t data, std::function<void(uint32_t)> done = nullptr);
  void read(uint32_t addr, std::function<void(uint32_t, uint32_t)> done);
  void expect_read(uint32_t addr, uint32_t value, const std::string& what, uint32_t mask = 0xFFFFFFFFu);
  void expect_write(uint32_t addr, uint32_t data, uint32_t resp, const std::string& what);
  bool axil_idle() const;
  bool axil_settle(uint64_t limit = 200000);
  // the driver is called to drive the pins and again with the responses sampled; queued accesses
  // wait until it is removed
  void drive_axil_directly(std::function<void(AxilPins&, bool)> driver) { axil_driver_ = std::move(driver); }

  // tenants
  void configure(int tenant, int weight, int quota, int clip, int threshold, uint32_t cap);
  void set_enables(uint32_t mask);
  void reset_tenant(int tenant, bool probe_after);
  void set_stall(int tenant, bool stalled) { stalled_[size_t(tenant)] = stalled; }
  void set_backlog(int jobs) { backlog_ = jobs; }
  // idle cycles that a source leaves after a job's close before the next job's first beat
  void set_close_gap(uint64_t cycles) { close_gap_ = cycles; }
  void hold_output(bool hold) { hold_output_ = hold; }
  bool output_waiting(int tenant) const { return out_hold_ && int(out_dest_) == tenant; }
  Job& add_job(int tenant, const JobSpec& spec);
  Job& add_job(int tenant, const JobSpec& spec, JobData data);
  void set_consumer(OutputConsumer* consumer) { consumer_ = consumer; }
  void send_raw(Stream stream, int tenant, int tag, int beats);
  void hold_stream(Stream stream, int tenant, std::function<bool(const Job&)> gate);
  // called before each later unit of a job that has started on the stream, with the unit's index
  void hold_units(Stream stream, int tenant, std::function<bool(const Job&, uint32_t)> gate);
  // the driver is called once a cycle and may fill the beat; the stream's sources then send nothing
  void drive_stream_directly(Stream stream, std::function<void(StreamBeat&)> driver);
  // a beat held back from the job model, judged now against the tenant-ready bit given
  void model_beat(Stream stream, const StreamBeat& beat, bool ready);
  void set_checking(bool on) { sample_counters_ = on; }
  void keep_outputs(bool keep) { keep_outputs_ = keep; }
  void clear_stats() { stats_.fill(TenantStats()); }

  // queries
  bool tenant_idle(int tenant) const;
  bool all_idle() const;
  const TenantStats& stats(int tenant) const { return stats_[size_t(tenant)]; }
  const std::vector<CounterSample>& samples() const { return samples_; }
  std::vector<std::unique_ptr<Job>>& jobs(int tenant) { return jobs_[size_t(tenant)]; }
  uint32_t tenant_ready(Stream stream) const;
  uint32_t irq() const;
  bool resetting(int tenant) const { return resetting_[size_t(tenant)]; }
  uint32_t stream_beats(const Job& job, Stream stream) const { return job_beats(job, stream); }
  // beat of a job as its source would send it, for a scenario that drives the stream itself
  void job_beat(const Job& job, Stream stream, uint32_t beat, StreamBeat& out) const;
  // the model's completion of a job of the tenant since its last reset
  bool completion(int tenant, int tag, JobDone& done) const;
  uint64_t sources_done_cycle(int tenant) const { return sources_done_[size_t(tenant)]; }
  const ResetStart& reset_start(int tenant) const { return reset_starts_[size_t(tenant)]; }
  uint64_t reset_cycle(int tenant) const { return reset_cycle_[size_t(tenant)]; }
  Counters model_counters(int tenant) const { return model_.counters(tenant); }
  int errors() const { return errors_; }
  int assertion_failures() const { return assertion_failures_; }
  uint32_t next_tag(int tenant) const { return expected_tag_[size_t(tenant)]; }
  std::vector<uint32_t> pending_nodes(int tenant) const;
  uint64_t search_allowance() const;
  void fail(const std::string& message);
  void note(const std::string& message);
  bool reduced() const;
  Generator& gen() { return gen_; }
  const Options& options() const { return opt_; }
  ReadyModel& ready_model() { return *ready_; }
  void finish_ready();
  void finish_ports();

  // end of run: drain, then counters, completions and the fault log
  bool drain(uint64_t limit);
  void final_checks();
  void report(const std::string& title);

 private:
  struct AxilOp {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    std::function<void(uint32_t, uint32_t)> done;
  };

  struct Source {
    Stream stream = Stream::antenna;
    int tenant = 0;
    std::deque<Job*> queue;
    Job* job = nullptr;
    uint32_t beat = 0;
    uint32_t unit_left = 0;
    uint32_t unit_index = 0;
    uint64_t not_before = 0;
    bool extra_pending = false;
    bool wrong_sent = false;
    std::function<bool(const Job&)> gate;
    std::function<bool(const Job&, uint32_t)> unit_gate;
    struct Raw {
      int tag;
      int beats;
    };
    std::deque<Raw> raw;

    void close_job() {
      job = nullptr;
      beat = 0;
      unit_left = 0;
      unit_index = 0;
      extra_pending = false;
      wrong_sent = false;
    }
    void drop_all() {
      close_job();
      queue.clear();
      raw.clear();
    }
  };

  struct Beat {
    bool valid = false;
    Source* source = nullptr;
    std::array<uint32_t, 16> words{};
    int tag = 0;
    bool last = false;
    uint16_t keep = 0xFFFF;
    bool unit_start = false;
    bool ready_bit = false;
    enum Kind { normal, extra, wrong, raw, direct } kind = normal;
    bool closes = false;
    bool overrun = false;
    bool to_model = true;
  };

  struct Packet {
    bool active = false;
    int tenant = 0;
    uint32_t user = 0;
    uint64_t start = 0;
    std::vector<uint8_t> bytes;
    std::vector<uint16_t> keeps;
    int beats = 0;
    int stalls = 0;
  };

  void drive_axil();
  void sample_axil();
  void drive_streams();
  void sample_streams();
  void drive_sink();
  void sample_sink();
  void check_reset_outputs();
  void service_tenants();
  void sample_counters();

  Source& source(Stream stream, int tenant);
  uint32_t job_beats(const Job& job, Stream stream) const;
  uint32_t unit_length(const Job& job, Stream stream, uint32_t beat) const;
  void beat_words(const Job& job, Stream stream, uint32_t beat, std::array<uint32_t, 16>& words,
                  uint16_t* keep = nullptr) const;
  bool pick_beat(Source& source, Beat& beat);
  void beat_sent(const Beat& beat);
  void close_on_stream(Source& source, bool gap);
  const Injection& injection(const Job& job, Stream stream) const;

  void submit_next(int tenant);
  void on_submit(Job& job, uint32_t resp);
  void on_done_count(int tenant, uint32_t count);
  void packet_done(Packet& packet);
  void take_model_events();
  void register_written(uint32_t addr, uint32_t data);
  void global_reset_state();
  void reset_started();
  void reset_poll(int tenant, bool probe_after);
  void poll_done(int tenant, std::function<void(bool)> done);
  const Job* accepted_job(int tenant, uint32_t position) const;
  void drain_fault_log();
  void push_front_write(uint32_t addr, uint32_t data, std::function<void(uint32_t)> done);

  Options opt_;
  std::unique_ptr<Dut> dut_;
  std::unique_ptr<Recorder> recorder_;
  std::unique_ptr<PortLog> port_log_;
  std::unique_ptr<ReadyModel> ready_;
  ModelPort model_;
  Generator gen_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int reported_ = 0;
  int assertion_failures_ = 0;
  bool in_reset_ = true;
  int release_count_ = 0;
  int rst_low_ = 0;
  int reset_cycles_ = 0;
  bool probe_armed_ = false;
  bool first_cycle_probe_ = false;
  uint64_t enable_change_cycle_ = 0;
  uint64_t reset_stall_cycles_ = 0;
  bool log_lost_ = false;
  bool packet_pending_start_ = false;
  uint64_t pending_start_cycle_ = 0;

  std::deque<AxilOp> axil_queue_;
  std::function<void(AxilPins&, bool)> axil_driver_;
  AxilPins axil_pins_;
  bool axil_active_ = false;
  AxilOp axil_op_;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool ar_done_ = false;
  int aw_delay_ = 0;
  int w_delay_ = 0;
  uint64_t axil_start_ = 0;

  std::array<std::array<Source, kTenants>, 4> sources_;
  std::array<Beat, 4> pending_;
  std::array<std::function<void(StreamBeat&)>, 4> stream_drivers_;
  std::array<uint32_t, 4> ready_now_{};

  Packet packet_;
  bool out_hold_ = false;
  std::array<uint32_t, 4> out_data_{};
  uint32_t out_user_ = 0;
  uint32_t out_dest_ = 0;
  uint32_t out_keep_ = 0;
  bool out_last_ = false;
  uint32_t llr_ready_prev_ = 0;
  uint32_t llr_ready_now_ = 0;
  bool tready_now_ = false;
  bool hold_output_ = false;
  OutputConsumer* consumer_ = nullptr;

  std::array<std::vector<std::unique_ptr<Job>>, kTenants> jobs_;
  std::array<size_t, kTenants> next_submit_{};
  std::array<bool, kTenants> submitting_{};
  std::array<size_t, kTenants> epoch_start_{};
  std::array<uint32_t, kTenants> done_seen_{};
  std::array<bool, kTenants> servicing_{};
  std::array<bool, kTenants> enabled_{};
  std::array<bool, kTenants> resetting_{};
  std::array<uint64_t, kTenants> reset_cycle_{};
  std::array<ResetStart, kTenants> reset_starts_{};
  std::array<bool, kTenants> stalled_{};
  std::array<Descriptor, kTenants> staged_{};
  std::array<Snapshot, kTenants> config_{};
  std::array<uint32_t, kTenants> expected_tag_{};
  std::array<uint64_t, kTenants> sources_done_{};
  std::array<std::deque<Expected>, kTenants> expected_;
  std::array<TenantStats, kTenants> stats_;
  std::array<std::vector<JobDone>, kTenants> completions_;
  std::vector<JobFault> faults_expected_;
  std::vector<JobFault> faults_logged_;
  int backlog_ = 4;
  uint64_t close_gap_ = 10;

  std::vector<CounterSample> samples_;
  bool sample_counters_ = false;
  bool keep_outputs_ = false;
  bool sampling_ = false;
  uint64_t next_sample_ = 0;
  uint64_t last_progress_ = 0;
};

}  // namespace tb
