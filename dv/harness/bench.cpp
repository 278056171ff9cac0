#include "bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <utility>

#include "ready_model.h"
#include "scenario_util.h"
#include "verilated.h"

#if VM_COVERAGE
#include <cstdlib>

#include "verilated_cov.h"
#endif

#if defined(SPT_VARIANT_reduced)
#include "Vspt_top_reduced.h"
using Top = Vspt_top_reduced;
constexpr bool kReducedBuild = true;
#else
#include "Vspt_top_array.h"
using Top = Vspt_top_array;
constexpr bool kReducedBuild = false;
#endif

namespace tb {

uint32_t qam_field(const std::vector<int>& orders, int layers, int empty_order) {
  uint32_t field = 0;
  for (int layer = 0; layer < layers; ++layer) {
    int order = orders.empty() ? empty_order : orders[size_t(std::min<int>(layer, int(orders.size()) - 1))];
    field |= uint32_t(qam_code(order)) << (2 * layer);
  }
  return field;
}

JobSpec base_spec(const Options& opt, int empty_order) {
  JobSpec spec;
  spec.desc.elems = uint32_t(opt.elems);
  spec.desc.group = uint32_t(opt.group);
  spec.desc.layers = uint32_t(opt.layers);
  spec.desc.qam = qam_field(opt.qam, opt.layers, empty_order);
  spec.desc.nvar = noise_code(opt.snr_db);
  spec.desc.list = uint32_t(opt.list);
  spec.desc.sparse = uint32_t(opt.sparse);
  spec.desc.budget = opt.budget;
  spec.channel.snr_db = opt.snr_db;
  if (opt.apri != "none") {
    spec.desc.flags = kDescFlagApri;
    spec.apri_kind = opt.apri == "zero"      ? ApriKind::zero
                     : opt.apri == "uniform" ? ApriKind::uniform
                     : opt.apri == "large"   ? ApriKind::large
                                             : ApriKind::gaussian;
  }
  return spec;
}

struct Dut {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Top> top;
};

namespace {

constexpr int kStreams = 4;
constexpr uint64_t kLearnCycles = 10;

int stream_index(Stream stream) { return int(stream); }


bool flagged(const Descriptor& desc) { return (desc.flags & kDescFlagApri) != 0; }

uint32_t pack(const Cplx16& value) {
  return uint32_t(uint16_t(value[0])) | (uint32_t(uint16_t(value[1])) << 16);
}

}  // namespace

bool Bench::reduced() const { return kReducedBuild; }

Bench::Bench(const Options& options)
    : opt_(options), dut_(std::make_unique<Dut>()), model_(kReducedBuild), gen_(options.seed) {
  dut_->context = std::make_unique<VerilatedContext>();
  dut_->context->randReset(2);
  dut_->context->randSeed(int(options.init_seed.value_or(options.seed) & 0x7FFFFFFF));
  dut_->context->fatalOnError(false);
  dut_->top = std::make_unique<Top>(dut_->context.get(), "spt");
  ready_ = std::make_unique<ReadyModel>(kReducedBuild, [this](const std::string& message) {
    if (opt_.ready_bits) fail(message);
  });
  attach_ready_probe(ready_.get());
  backlog_ = options.backlog;
  for (int stream = 0; stream < kStreams; ++stream) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      sources_[size_t(stream)][size_t(tenant)].stream = Stream(stream);
      sources_[size_t(stream)][size_t(tenant)].tenant = tenant;
    }
  }
  if (!options.record.empty()) {
    recorder_ = std::make_unique<Recorder>(options.record);
    if (!kReducedBuild || !recorder_->open()) fail("--record needs the reduced build and a writable " + options.record);
  }
  if (!options.port_log.empty() || !options.port_compare.empty()) {
    port_log_ = std::make_unique<PortLog>(options.port_log, options.port_compare);
    if (!port_log_->problem().empty()) fail(port_log_->problem());
  }
  auto* top = dut_->top.get();
  // power up with the reset released, then assert it, so the reset edge is seen
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();
  global_reset_state();
  hold_reset(8);
}

Bench::~Bench() {
  if (dut_ && dut_->top) dut_->top->final();
  attach_ready_probe(nullptr);
#if VM_COVERAGE
  const char* coverage_file = std::getenv("SPT_COVERAGE_FILE");
  if (dut_ && dut_->context) dut_->context->coveragep()->write(coverage_file ? coverage_file : "coverage.dat");
#endif
}

void Bench::fail(const std::string& message) {
  ++errors_;
  if (reported_ < 40) {
    std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, message.c_str());
    ++reported_;
  } else if (reported_ == 40) {
    std::printf("ERROR further errors not shown\n");
    ++reported_;
  }
}

void Bench::note(const std::string& message) {
  if (opt_.verbose) std::printf("cycle %llu: %s\n", (unsigned long long)cycle_, message.c_str());
}

void Bench::hold_reset(int cycles) {
  rst_low_ = cycles;
  reset_cycles_ = 0;
  global_reset_state();
}

void Bench::global_reset_state() {
  in_reset_ = true;
  release_count_ = 0;
  axil_queue_.clear();
  axil_active_ = false;
  for (auto& stream : sources_) {
    for (auto& source : stream) {
      source.drop_all();
      source.gate = nullptr;
      source.unit_gate = nullptr;
    }
  }
  for (auto& beat : pending_) beat.valid = false;
  packet_ = Packet();
  packet_pending_start_ = false;
  out_hold_ = false;
  model_.reset();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    size_t t = size_t(tenant);
    for (auto& job : jobs_[t]) job->abandoned = true;
    epoch_start_[t] = jobs_[t].size();
    next_submit_[t] = jobs_[t].size();
    submitting_[t] = false;
    done_seen_[t] = 0;
    servicing_[t] = false;
    enabled_[t] = false;
    resetting_[t] = false;
    staged_[t] = Descriptor();
    config_[t] = Snapshot();
    expected_tag_[t] = 0;
    expected_[t].clear();
    completions_[t].clear();
  }
  faults_expected_.clear();
  faults_logged_.clear();
  log_lost_ = false;
  samples_.clear();
  sampling_ = false;
}

// one clock cycle: drive, settle, sample handshakes, rising edge
void Bench::step() {
  auto* top = dut_->top.get();
  top->clk = 0;
  if (rst_low_ > 0) {
    top->rst_n = 0;
    in_reset_ = true;
    release_count_ = 0;
    ++reset_cycles_;
  } else {
    top->rst_n = 1;
  }

  ready_->begin_cycle(*top, in_reset_);
  drive_axil();
  drive_streams();
  drive_sink();
  top->eval();
  ready_->sample(*top);
  if (port_log_) {
    std::string difference = port_log_->cycle(*top, cycle_);
    if (!difference.empty()) fail(difference);
  }
#if defined(SPT_VARIANT_reduced)
  if (recorder_ && recorder_->open()) recorder_->cycle(*top);
#endif

  // a cycle of grace after the reset edge for outputs driven by synchronously reset flops
  if (in_reset_ && reset_cycles_ > 1) check_reset_outputs();
  sample_axil();
  sample_streams();
  sample_sink();

  dut_->context->timeInc(1);
  top->clk = 1;
  top->eval();
  dut_->context->timeInc(1);
  ready_->clock();
  ++cycle_;

  if (rst_low_ > 0) {
    --rst_low_;
  } else if (in_reset_) {
    if (++release_count_ == kReleaseEdges) {
      in_reset_ = false;
      first_cycle_probe_ = probe_armed_;
      probe_armed_ = false;
    }
  } else {
    first_cycle_probe_ = false;
  }

  // count assertion failures apart, so that they do not hide scoreboard errors
  if (dut_->context->gotError() || dut_->context->gotFinish()) {
    ++errors_;
    if (++assertion_failures_ <= 3) {
      std::printf("ERROR cycle %llu: assertion failure, $error or $stop in the design\n",
                  (unsigned long long)cycle_);
    }
    dut_->context->gotError(false);
    dut_->context->gotFinish(false);
  }

  if (!in_reset_) {
    service_tenants();
    sample_counters();
    for (int tenant = 0; tenant < kTenants; ++tenant) submit_next(tenant);
  }
}

void Bench::check_reset_outputs() {
  auto* top = dut_->top.get();
  if (top->s_axil_awready || top->s_axil_wready || top->s_axil_arready) {
    fail("AXI4-Lite ready high in reset");
  }
  if (top->s_axil_bvalid || top->s_axil_rvalid) fail("AXI4-Lite response valid in reset");
  if (top->m_axis_llr_tvalid) fail("m_axis_llr_tvalid high in reset");
  if (top->irq) fail("irq high in reset");
  if (top->s_axis_apri_tready || top->apri_tenant_ready) fail("a-priori ready high in reset");
#if defined(SPT_VARIANT_reduced)
  if (top->s_axis_fe_tready || top->fe_tenant_ready) fail("front-end ready high in reset");
#else
  if (top->s_axis_ant_tready || top->ant_tenant_ready) fail("antenna ready high in reset");
  if (top->s_axis_chan_tready || top->chan_tenant_ready) fail("channel ready high in reset");
#endif
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t stop = cycle_ + limit;
  last_progress_ = cycle_;
  while (!done()) {
    if (cycle_ >= stop || cycle_ >= opt_.max_cycles) {
      fail("watchdog: " + what + " not reached after " + std::to_string(limit) + " cycles");
      return false;
    }
    uint64_t quiet = cycle_ - last_progress_;
    if (quiet > opt_.watchdog && quiet % 1024 == 0 && !all_idle() && quiet > opt_.watchdog + search_allowance()) {
      fail("watchdog: no stream or output progress for " + std::to_string(quiet) + " cycles while waiting for " +
           what);
      return false;
    }
    if (errors_ - assertion_failures_ > 200) return false;
    step();
  }
  return true;
}

// register access

void Bench::write(uint32_t addr, uint32_t data, std::function<void(uint32_t)> done) {
  AxilOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  if (done) op.done = [done](uint32_t resp, uint32_t) { done(resp); };
  axil_queue_.push_back(std::move(op));
}

void Bench::read(uint32_t addr, std::function<void(uint32_t, uint32_t)> done) {
  AxilOp op;
  op.addr = addr;
  op.done = std::move(done);
  axil_queue_.push_back(std::move(op));
}

void Bench::expect_read(uint32_t addr, uint32_t value, const std::string& what, uint32_t mask) {
  read(addr, [this, addr, value, what, mask](uint32_t resp, uint32_t data) {
    if (resp != kOkay) fail(what + ": read of " + hex(addr) + " answered " + std::to_string(resp));
    if ((data & mask) != (value & mask)) {
      fail(what + ": " + hex(addr) + " reads " + hex(data) + ", expected " + hex(value) +
           (mask != 0xFFFFFFFFu ? " under mask " + hex(mask) : ""));
    }
  });
}

void Bench::expect_write(uint32_t addr, uint32_t data, uint32_t resp, const std::string& what) {
  write(addr, data, [this, addr, resp, what](uint32_t got) {
    if (got != resp) {
      fail(what + ": write to " + hex(addr) + " answered " + std::to_string(got) + ", expected " +
           std::to_string(resp));
    }
  });
}

void Bench::push_front_write(uint32_t addr, uint32_t data, std::function<void(uint32_t)> done) {
  AxilOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  if (done) op.done = [done](uint32_t resp, uint32_t) { done(resp); };
  axil_queue_.push_front(std::move(op));
}

bool Bench::axil_idle() const { return !axil_active_ && axil_queue_.empty(); }

bool Bench::axil_settle(uint64_t limit) {
  return run_until([this] { return axil_idle(); }, limit, "register accesses");
}

void Bench::drive_axil() {
  auto* top = dut_->top.get();
  if (in_reset_) {
    axil_active_ = false;
    top->s_axil_awvalid = 0;
    top->s_axil_wvalid = 0;
    top->s_axil_arvalid = 0;
    top->s_axil_bready = 0;
    top->s_axil_rready = 0;
    return;
  }
  if (axil_driver_ && !axil_active_) {
    axil_driver_(axil_pins_, false);
    top->s_axil_awvalid = axil_pins_.awvalid;
    top->s_axil_awaddr = axil_pins_.awaddr & 0xFFFF;
    top->s_axil_wvalid = axil_pins_.wvalid;
    top->s_axil_wdata = axil_pins_.wdata;
    top->s_axil_arvalid = axil_pins_.arvalid;
    top->s_axil_araddr = axil_pins_.araddr & 0xFFFF;
    top->s_axil_bready = axil_pins_.bready;
    top->s_axil_rready = axil_pins_.rready;
    return;
  }
  if (!axil_active_ && !axil_queue_.empty()) {
    axil_op_ = std::move(axil_queue_.front());
    axil_queue_.pop_front();
    axil_active_ = true;
    aw_done_ = !axil_op_.write;
    w_done_ = !axil_op_.write;
    ar_done_ = axil_op_.write;
    // address and data in either order
    uint32_t order = gen_.below(4);
    aw_delay_ = order == 1 ? int(gen_.below(3)) + 1 : 0;
    w_delay_ = order == 2 ? int(gen_.below(3)) + 1 : 0;
    axil_start_ = cycle_;
  }
  bool active = axil_active_;
  top->s_axil_awvalid = active && !aw_done_ && aw_delay_ == 0;
  top->s_axil_awaddr = axil_op_.addr & 0xFFFF;
  top->s_axil_wvalid = active && !w_done_ && w_delay_ == 0;
  top->s_axil_wdata = axil_op_.data;
  top->s_axil_arvalid = active && !ar_done_;
  top->s_axil_araddr = axil_op_.addr & 0xFFFF;
  top->s_axil_bready = gen_.uniform() >= opt_.backpressure / 2;
  top->s_axil_rready = gen_.uniform() >= opt_.backpressure / 2;
  if (aw_delay_ > 0) --aw_delay_;
  if (w_delay_ > 0) --w_delay_;
}

void Bench::sample_axil() {
  auto* top = dut_->top.get();
  if (in_reset_) return;
  if (first_cycle_probe_ && top->s_axil_arvalid && !top->s_axil_arready) {
    fail("first cycle after reset: ARREADY low");
  }
  if (first_cycle_probe_ && top->s_axil_awvalid && !top->s_axil_awready) {
    fail("first cycle after reset: AWREADY low");
  }
  if (axil_driver_ && !axil_active_) {
    axil_pins_.awready = top->s_axil_awready;
    axil_pins_.wready = top->s_axil_wready;
    axil_pins_.arready = top->s_axil_arready;
    axil_pins_.bvalid = top->s_axil_bvalid;
    axil_pins_.bresp = top->s_axil_bresp;
    axil_pins_.rvalid = top->s_axil_rvalid;
    axil_pins_.rresp = top->s_axil_rresp;
    axil_pins_.rdata = top->s_axil_rdata;
    axil_driver_(axil_pins_, true);
    return;
  }
  if (top->s_axil_bvalid && !axil_active_) fail("BVALID without an access");
  if (top->s_axil_rvalid && !axil_active_) fail("RVALID without an access");
  if (!axil_active_) return;
  if (top->s_axil_awvalid && top->s_axil_awready) aw_done_ = true;
  if (top->s_axil_wvalid && top->s_axil_wready) w_done_ = true;
  if (top->s_axil_arvalid && top->s_axil_arready) ar_done_ = true;

  if (axil_op_.write && axil_op_.addr == reg::tenant_rst && top->s_axil_bvalid) reset_started();

  bool finished = false;
  uint32_t resp = 0;
  uint32_t data = 0;
  if (axil_op_.write && top->s_axil_bvalid && top->s_axil_bready) {
    if (!aw_done_ || !w_done_) fail("BVALID before address and data were taken");
    resp = top->s_axil_bresp;
    finished = true;
  }
  if (!axil_op_.write && top->s_axil_rvalid && top->s_axil_rready) {
    if (!ar_done_) fail("RVALID before the address was taken");
    resp = top->s_axil_rresp;
    data = top->s_axil_rdata;
    if (resp != kOkay && data != 0) fail("read answered with an error returns " + hex(data));
    finished = true;
  }
  if (!axil_op_.write && top->s_axil_bvalid) fail("BVALID during a read");
  if (axil_op_.write && top->s_axil_rvalid) fail("RVALID during a write");
  if (cycle_ - axil_start_ > 5000) {
    fail("register access to " + hex(axil_op_.addr) + " not answered in 5000 cycles");
    axil_active_ = false;
    return;
  }
  if (finished) {
    axil_active_ = false;
    AxilOp op = std::move(axil_op_);
    if (op.write && resp == kOkay) register_written(op.addr, op.data);
    if (op.done) op.done(resp, data);
  }
}

// tenants

void Bench::configure(int tenant, int weight, int quota, int clip, int threshold, uint32_t cap) {
  write(reg::weight(tenant), uint32_t(weight));
  write(reg::ctx_quota(tenant), uint32_t(quota));
  write(reg::budget_cap(tenant), cap);
  write(reg::clip(tenant), uint32_t(clip));
  write(reg::rts_thr(tenant), uint32_t(threshold));
  write(reg::page(tenant) + reg::irq_enable, 3);
}

// shadow of the registers that a submit snapshots
void Bench::register_written(uint32_t addr, uint32_t data) {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    Snapshot& config = config_[size_t(tenant)];
    if (addr == reg::budget_cap(tenant)) config.cap = data & 0xFFFFF;
    if (addr == reg::clip(tenant)) config.clip = (data & 0x7F) ? int(data & 0x7F) : 1;
    if (addr == reg::rts_thr(tenant)) config.threshold = int(data & 0x7F);
  }
}

void Bench::set_enables(uint32_t mask) {
  write(reg::tenant_en, mask, [this, mask](uint32_t resp) {
    if (resp != kOkay) fail("TENANT_EN write refused");
    enable_change_cycle_ = cycle_;
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      bool on = (mask >> tenant) & 1u;
      enabled_[size_t(tenant)] = on;
      model_.set_enabled(tenant, on);
    }
  });
}

void Bench::reset_tenant(int tenant, bool probe_after) {
  size_t t = size_t(tenant);
  resetting_[t] = true;
  reset_cycle_[t] = ~uint64_t(0);
  reset_stall_cycles_ = 0;
  write(reg::tenant_rst, 1u << tenant, [this, tenant, probe_after](uint32_t resp) {
    if (resp != kOkay) fail("TENANT_RST write refused");
    reset_poll(tenant, probe_after);
  });
}

// The reset is in force from the first cycle of BVALID. An element of the tenant whose first beat
// is on the port in that cycle or earlier is still sent, so its prediction is kept. This runs ahead
// of the output sample of the cycle, so a first beat on the port now is not yet in packet_.
void Bench::reset_started() {
  auto* top = dut_->top.get();
  bool valid = top->m_axis_llr_tvalid;
  int dest = int(top->m_axis_llr_tdest);
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    size_t t = size_t(tenant);
    if (!((axil_op_.data >> tenant) & 1u) || !resetting_[t] || reset_cycle_[t] != ~uint64_t(0)) continue;
    reset_cycle_[t] = cycle_;

    bool first_beat = valid && dest == tenant && !packet_.active && !packet_pending_start_;
    bool inside = packet_.active && packet_.tenant == tenant;
    bool waiting = !packet_.active && packet_pending_start_ && int(out_dest_) == tenant;
    ResetStart& start = reset_starts_[t];
    ++start.resets;
    start.first_beat += first_beat;
    start.held += valid && dest == tenant && out_hold_;
    start.inside += inside;
    start.none += !valid || dest != tenant;

    // the model keeps the started element and pops it uncounted when it leaves during the reset
    bool started = first_beat || inside || waiting;
    if (started) {
      while (expected_[t].size() > 1) expected_[t].pop_back();
    } else {
      expected_[t].clear();
    }
    model_.begin_reset(tenant, started && expected_[t].empty());
    model_.set_enabled(tenant, false);
    take_model_events();
    completions_[t].clear();
    enabled_[t] = false;
    for (auto& stream : sources_) stream[t].drop_all();
  }
}

void Bench::reset_poll(int tenant, bool probe_after) {
  size_t t = size_t(tenant);
  read(reg::tenant_rst, [this, tenant, t, probe_after](uint32_t, uint32_t data) {
    uint64_t limit = 2048 + 64 + reset_stall_cycles_;
    if ((data >> tenant) & 1u) {
      if (cycle_ - reset_cycle_[t] > opt_.watchdog) {
        fail("tenant reset still in progress after " + std::to_string(cycle_ - reset_cycle_[t]) +
             " cycles");
        return;
      }
      reset_poll(tenant, probe_after);
      return;
    }
    uint64_t took = cycle_ - reset_cycle_[t];
    note("tenant " + std::to_string(tenant) + " reset ended after " + std::to_string(took) + " cycles");
    if (took > limit) fail("tenant reset took " + std::to_string(took) + " cycles");
    resetting_[t] = false;
    epoch_start_[t] = jobs_[t].size();
    next_submit_[t] = jobs_[t].size();
    done_seen_[t] = 0;
    staged_[t] = Descriptor();
    config_[t] = Snapshot();
    completions_[t].clear();
    model_.end_reset(tenant);

    // probe accesses go ahead of everything queued
    if (probe_after) {
      push_front_write(reg::page(tenant) + reg::desc_elems, 5, [this](uint32_t resp) {
        if (resp != kOkay) fail("staging write right after a tenant reset refused");
      });
      push_front_write(reg::page(tenant) + reg::submit, 0, [this, tenant, t](uint32_t resp) {
        SubmitOutcome outcome = model_.submit(tenant, staged_[t], config_[t]);
        if (outcome.ok || resp != kSlverr) fail("submit to a tenant right after its reset was taken");
      });
      expect_read(reg::page(tenant) + reg::desc_elems, 5, "staging register after tenant reset");
      staged_[t].elems = 5;
    }
    uint32_t page = reg::page(tenant);
    expect_read(reg::tenant_en, 0, "TENANT_EN bit after tenant reset", 1u << tenant);
    if (!probe_after) expect_read(page + reg::desc_elems, 0, "DESC_ELEMS after tenant reset");
    expect_read(page + reg::desc_group, 0, "DESC_GROUP after tenant reset");
    expect_read(page + reg::desc_budget, 0, "DESC_BUDGET after tenant reset");
    expect_read(page + reg::queue, 0, "QUEUE after tenant reset");
    expect_read(page + reg::done_count, 0, "DONE_COUNT after tenant reset");
    expect_read(page + reg::last_done, 0, "LAST_DONE after tenant reset");
    expect_read(page + reg::last_fault, 0, "LAST_FAULT after tenant reset");
    expect_read(page + reg::irq_status, 0, "IRQ_STATUS after tenant reset");
    expect_read(page + reg::irq_enable, 0, "IRQ_ENABLE after tenant reset");
    expect_read(page + reg::elems_out, 0, "ELEMS_OUT after tenant reset");
    expect_read(page + reg::nodes, 0, "NODES after tenant reset");
    expect_read(page + reg::desc_flags, 0, "DESC_FLAGS after tenant reset");
    // a beat that arrives after the end is counted again, and the model has it by the time these are read
    read(page + reg::apri_in, [this, tenant](uint32_t, uint32_t value) {
      uint32_t expected = model_.counters(tenant).apri_in;
      if (value != expected) {
        fail("APRI_IN after tenant reset reads " + std::to_string(value) + ", expected " + std::to_string(expected));
      }
    });
    read(page + reg::apri_dropped, [this, tenant](uint32_t, uint32_t value) {
      uint32_t expected = model_.counters(tenant).apri_dropped;
      if (value != expected) {
        fail("APRI_DROPPED after tenant reset reads " + std::to_string(value) + ", expected " +
             std::to_string(expected));
      }
    });
    expect_read(page + reg::next_tag, expected_tag_[t], "NEXT_TAG kept over tenant reset");
    expect_read(reg::weight(tenant), 1, "WEIGHT after tenant reset");
    expect_read(reg::ctx_quota(tenant), 32, "CTX_QUOTA after tenant reset");
    expect_read(reg::budget_cap(tenant), 0xFFFFF, "BUDGET_CAP after tenant reset");
    expect_read(reg::clip(tenant), 64, "CLIP after tenant reset");
    expect_read(reg::rts_thr(tenant), 8, "RTS_THR after tenant reset");
  });
}

Job& Bench::add_job(int tenant, const JobSpec& spec) {
  return add_job(tenant, spec, gen_.make(spec.desc, spec.channel));
}

Job& Bench::add_job(int tenant, const JobSpec& spec, JobData data) {
  auto job = std::make_unique<Job>();
  job->tenant = tenant;
  job->index = int(jobs_[size_t(tenant)].size());
  job->spec = spec;
  job->data = std::move(data);
  if (flagged(spec.desc) && job->data.apri.size() != job->data.bits.size()) {
    gen_.make_apri(spec.desc, spec.apri_kind, job->data);
  }
  if (kReducedBuild && !job->data.channel.empty()) {
    uint32_t group = spec.desc.group ? spec.desc.group : spec.desc.elems;
    for (size_t index = 0; index < job->data.channel.size(); ++index) {
      uint32_t first = uint32_t(index) * group;
      uint32_t count = std::min(group, spec.desc.elems - first);
      auto beats = frontend_group(spec.desc, job->data.channel[index], job->data.received, first, count);
      for (size_t beat = 0; beat < beats.size(); ++beat) {
        job->frontend_unit_start.push_back(beat <= spec.desc.layers ? beat == 0 : 1);
        job->frontend_beats.push_back(beats[beat]);
      }
    }
  }
  jobs_[size_t(tenant)].push_back(std::move(job));
  return *jobs_[size_t(tenant)].back();
}

void Bench::job_beat(const Job& job, Stream stream, uint32_t beat, StreamBeat& out) const {
  out.valid = true;
  out.tenant = job.tenant;
  out.tag = job.outcome.tag;
  out.last = beat + 1 == job_beats(job, stream);
  beat_words(job, stream, beat, out.words, &out.keep);
}

bool Bench::completion(int tenant, int tag, JobDone& done) const {
  for (const JobDone& entry : completions_[size_t(tenant)]) {
    if (entry.tag != tag) continue;
    done = entry;
    return true;
  }
  return false;
}

void Bench::send_raw(Stream stream, int tenant, int tag, int beats) {
  source(stream, tenant).raw.push_back({tag, beats});
}

void Bench::hold_stream(Stream stream, int tenant, std::function<bool(const Job&)> gate) {
  source(stream, tenant).gate = std::move(gate);
}

void Bench::hold_units(Stream stream, int tenant, std::function<bool(const Job&, uint32_t)> gate) {
  source(stream, tenant).unit_gate = std::move(gate);
}

void Bench::drive_stream_directly(Stream stream, std::function<void(StreamBeat&)> driver) {
  stream_drivers_[size_t(stream_index(stream))] = std::move(driver);
}

void Bench::model_beat(Stream stream, const StreamBeat& beat, bool ready) {
  model_.beat(stream, beat.tenant & 3, beat.tag & 0xFF, beat.last, beat.words.data(), ready);
  take_model_events();
}

void Bench::submit_next(int tenant) {
  size_t t = size_t(tenant);
  if (submitting_[t] || resetting_[t] || next_submit_[t] >= jobs_[t].size()) return;
  uint32_t accepted = 0;
  for (size_t index = epoch_start_[t]; index < next_submit_[t]; ++index) {
    if (jobs_[t][index]->submitted) ++accepted;
  }
  if (int(accepted - done_seen_[t]) >= backlog_) return;
  Job& job = *jobs_[t][next_submit_[t]];
  if (!job.force_submit && !enabled_[t]) return;
  submitting_[t] = true;

  uint32_t page = reg::page(tenant);
  const Descriptor& desc = job.spec.desc;
  Descriptor& staged = staged_[t];
  auto stage = [&](uint32_t offset, uint32_t value, uint32_t& shadow) {
    if (shadow != value) write(page + offset, value);
    shadow = value;
  };
  stage(reg::desc_elems, desc.elems, staged.elems);
  stage(reg::desc_group, desc.group, staged.group);
  stage(reg::desc_layers, desc.layers, staged.layers);
  stage(reg::desc_qam, desc.qam, staged.qam);
  stage(reg::desc_nvar, desc.nvar, staged.nvar);
  stage(reg::desc_list, desc.list, staged.list);
  stage(reg::desc_sparse, desc.sparse, staged.sparse);
  stage(reg::desc_budget, desc.budget, staged.budget);
  stage(reg::desc_flags, desc.flags, staged.flags);
  Job* pointer = &job;
  write(page + reg::submit, 1, [this, pointer](uint32_t resp) { on_submit(*pointer, resp); });
}

void Bench::on_submit(Job& job, uint32_t resp) {
  size_t t = size_t(job.tenant);
  submitting_[t] = false;
  ++next_submit_[t];
  if (job.abandoned) return;
  job.submit_cycle = cycle_;
  job.snapshot = config_[t];
  job.outcome = model_.submit(job.tenant, job.spec.desc, job.snapshot);
  take_model_events();
  std::string who = "submit of tenant " + std::to_string(job.tenant) + " job " + std::to_string(job.index);
  if (job.outcome.ok && resp != kOkay) fail(who + " refused with " + std::to_string(resp));
  if (!job.outcome.ok && resp != kSlverr) fail(who + " answered " + std::to_string(resp) + ", expected SLVERR");
  if (job.expect_refused && job.outcome.ok) fail(who + " should be refused, and the model took it");
  if (!job.outcome.ok) {
    job.refused = true;
    return;
  }
  if (uint32_t(job.outcome.tag) != expected_tag_[t]) {
    fail("model tag " + std::to_string(job.outcome.tag) + " differs from the expected " +
         std::to_string(expected_tag_[t]));
  }
  expected_tag_[t] = (expected_tag_[t] + 1) & 0xFF;
  ready_->submit(job.tenant, job.outcome.tag, job.spec.desc, job.outcome.fault != 0);
  job.submitted = true;
  job.ready_cycle = cycle_ + kLearnCycles;
  note(who + " tag " + std::to_string(job.outcome.tag) + " fault " + std::to_string(job.outcome.fault));
  if (job.spec.scenario_driven) return;
  if (job.outcome.fault != 0 && (!job.spec.send_when_malformed || job.data.received.empty())) return;
  if (kReducedBuild) {
    source(Stream::frontend, job.tenant).queue.push_back(&job);
  } else {
    source(Stream::antenna, job.tenant).queue.push_back(&job);
    source(Stream::channel, job.tenant).queue.push_back(&job);
  }
  if (flagged(job.spec.desc) && !job.spec.apri_direct && !job.data.apri.empty()) {
    source(Stream::apri, job.tenant).queue.push_back(&job);
  }
}

void Bench::take_model_events() {
  for (const auto& fault : model_.take_faults()) faults_expected_.push_back(fault);
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    for (const auto& done : model_.take_completions(tenant)) completions_[size_t(tenant)].push_back(done);
  }
}

// input streams

Bench::Source& Bench::source(Stream stream, int tenant) {
  return sources_[size_t(stream_index(stream))][size_t(tenant)];
}

const Injection& Bench::injection(const Job& job, Stream stream) const {
  switch (stream) {
    case Stream::antenna: return job.spec.antenna;
    case Stream::channel: return job.spec.chan;
    case Stream::apri: return job.spec.apri;
    default: return job.spec.frontend;
  }
}

uint32_t Bench::job_beats(const Job& job, Stream stream) const {
  const Descriptor& desc = job.spec.desc;
  switch (stream) {
    case Stream::antenna: return 4 * desc.elems;
    case Stream::channel: return 8 * desc.layers * uint32_t(job.data.channel.size());
    case Stream::apri: return apri_beats(desc) * uint32_t(job.data.apri.size());
    default: return uint32_t(job.frontend_beats.size());
  }
}

uint32_t Bench::unit_length(const Job& job, Stream stream, uint32_t beat) const {
  switch (stream) {
    case Stream::antenna: return 4;
    case Stream::channel: return 8 * job.spec.desc.layers;
    case Stream::apri: return apri_beats(job.spec.desc);
    default: return beat < job.frontend_unit_start.size() && job.frontend_unit_start[beat] &&
                            beat + 1 < job.frontend_unit_start.size() && !job.frontend_unit_start[beat + 1]
                        ? job.spec.desc.layers + 1
                        : 1;
  }
}

void Bench::beat_words(const Job& job, Stream stream, uint32_t beat, std::array<uint32_t, 16>& words,
                       uint16_t* keep) const {
  words.fill(0);
  if (keep) *keep = 0xFFFF;
  if (stream == Stream::apri) {
    uint32_t per_unit = apri_beats(job.spec.desc);
    const auto& bytes = job.data.apri[beat / per_unit];
    size_t first = 16 * size_t(beat % per_unit);
    size_t held = std::min<size_t>(16, bytes.size() - first);
    for (size_t byte = 0; byte < held; ++byte) {
      words[byte / 4] |= uint32_t(uint8_t(bytes[first + byte])) << (8 * (byte % 4));
    }
    // TKEEP as the output drives it; the block ignores it and the bytes past B
    if (keep && held < 16) *keep = uint16_t((1u << held) - 1);
  } else if (stream == Stream::antenna) {
    const auto& received = job.data.received[beat / 4];
    uint32_t quarter = beat % 4;
    for (uint32_t port = 0; port < 16; ++port) words[port] = pack(received[16 * quarter + port]);
  } else if (stream == Stream::channel) {
    uint32_t per_matrix = 8 * job.spec.desc.layers;
    const auto& channel = job.data.channel[beat / per_matrix];
    uint32_t within = beat % per_matrix;
    uint32_t column = within / 8;
    uint32_t rows = within % 8;
    for (uint32_t row = 0; row < 8; ++row) words[row] = pack(channel[column * kPorts + 8 * rows + row]);
  } else {
    const auto& source = job.frontend_beats[beat];
    std::copy(source.begin(), source.end(), words.begin());
  }
}

uint32_t Bench::tenant_ready(Stream stream) const {
  auto* top = dut_->top.get();
#if defined(SPT_VARIANT_reduced)
  if (stream == Stream::frontend) return top->fe_tenant_ready;
#else
  if (stream == Stream::antenna) return top->ant_tenant_ready;
  if (stream == Stream::channel) return top->chan_tenant_ready;
#endif
  if (stream == Stream::apri) return top->apri_tenant_ready;
  return 0;
}

uint32_t Bench::irq() const { return dut_->top->irq; }

bool Bench::pick_beat(Source& source, Beat& beat) {
  int tenant = source.tenant;
  size_t t = size_t(tenant);
  bool ready = (ready_now_[size_t(stream_index(source.stream))] >> tenant) & 1u;
  beat = Beat();
  beat.source = &source;
  beat.ready_bit = ready;
  if (resetting_[t] && source.raw.empty()) return false;

  if (!source.raw.empty()) {
    if (!ready && enabled_[t]) return false;
    beat.kind = Beat::raw;
    beat.tag = source.raw.front().tag;
    for (auto& word : beat.words) word = uint32_t(gen_.rng()());
    beat.unit_start = true;
    return true;
  }

  while (true) {
    Job* job = source.job;
    if (!job) {
      if (source.queue.empty()) return false;
      job = source.queue.front();
      if (job->ready_cycle > cycle_ || source.not_before > cycle_) return false;
      if (source.gate && !source.gate(*job)) return false;
    }
    const Injection& inject = injection(*job, source.stream);
    uint32_t total = job_beats(*job, source.stream);
    beat.tag = job->outcome.tag;

    if (source.extra_pending) {
      if (!ready) return false;
      beat.kind = Beat::extra;
      beat_words(*job, source.stream, 0, beat.words, &beat.keep);
      beat.last = true;
      beat.unit_start = true;
      return true;
    }

    if (source.job && inject.cut_at >= 0 && source.beat == uint32_t(inject.cut_at)) {
      // abandon the job here, the next job's first beat closes it
      source.job->closed[size_t(stream_index(source.stream))] = true;
      source.job = nullptr;
      source.beat = 0;
      source.unit_left = 0;
      source.unit_index = 0;
      continue;
    }

    bool unit_start = source.unit_left == 0;
    if (unit_start && source.job && source.unit_gate && !source.unit_gate(*job, source.unit_index)) return false;
    if (unit_start && inject.wrong_tag_at >= 0 && source.beat == uint32_t(inject.wrong_tag_at) &&
        !source.wrong_sent) {
      if (!ready) return false;
      beat.kind = Beat::wrong;
      beat.tag = (job->outcome.tag + 128) & 0xFF;
      beat_words(*job, source.stream, source.beat, beat.words, &beat.keep);
      beat.unit_start = true;
      return true;
    }

    if (unit_start && !ready) {
      bool overrun = inject.overrun_from_unit >= 0 && source.job &&
                     source.unit_index >= uint32_t(inject.overrun_from_unit);
      if (!overrun) return false;
      beat.overrun = true;
      beat.closes = true;
    }
    if (source.beat >= total) return false;
    beat.kind = Beat::normal;
    beat.unit_start = unit_start;
    beat_words(*job, source.stream, source.beat, beat.words, &beat.keep);
    bool final_beat = source.beat + 1 == total;
    bool early = inject.early_last >= 0 && source.beat == uint32_t(inject.early_last);
    beat.last = early || (final_beat && !inject.late_last);
    beat.closes = beat.closes || early || final_beat;
    return true;
  }
}

void Bench::beat_sent(const Beat& beat) {
  Source& source = *beat.source;
  int tenant = source.tenant;
  if (beat.to_model) {
    model_.beat(source.stream, tenant, beat.tag, beat.last, beat.words.data(), beat.ready_bit);
    take_model_events();
  }
  last_progress_ = cycle_;

  switch (beat.kind) {
    case Beat::raw:
      if (--source.raw.front().beats == 0) source.raw.pop_front();
      return;
    case Beat::wrong:
      source.wrong_sent = true;
      return;
    case Beat::extra:
      close_on_stream(source, true);
      return;
    case Beat::direct:
      return;
    case Beat::normal:
      break;
  }

  if (!source.job) {
    source.job = source.queue.front();
    source.queue.pop_front();
    source.beat = 0;
    source.unit_left = 0;
    source.unit_index = 0;
    source.wrong_sent = false;
    if (!source.job->first_beat_cycle) source.job->first_beat_cycle = cycle_;
    source.job->started_at[size_t(stream_index(source.stream))] = cycle_;
  }
  Job& job = *source.job;
  if (source.unit_left == 0) source.unit_left = unit_length(job, source.stream, source.beat);
  ++source.beat;
  job.sent[size_t(stream_index(source.stream))] = source.beat;
  if (--source.unit_left == 0) ++source.unit_index;

  if (beat.overrun) {
    job.overran = true;
    close_on_stream(source, true);
    return;
  }
  if (beat.closes) {
    if (injection(job, source.stream).late_last && source.beat == job_beats(job, source.stream)) {
      source.extra_pending = true;
      return;
    }
    close_on_stream(source, true);
  }
}

void Bench::close_on_stream(Source& source, bool gap) {
  if (source.job) {
    source.job->closed[size_t(stream_index(source.stream))] = true;
    source.job->closed_at[size_t(stream_index(source.stream))] = cycle_;
  }
  source.close_job();
  if (gap) source.not_before = cycle_ + close_gap_;
  size_t t = size_t(source.tenant);
  bool idle = true;
  for (auto& stream : sources_) idle = idle && stream[t].queue.empty() && !stream[t].job;
  if (idle) sources_done_[t] = cycle_;
}

void Bench::drive_streams() {
  auto* top = dut_->top.get();
  for (int stream = 0; stream < kStreams; ++stream) {
    ready_now_[size_t(stream)] = tenant_ready(Stream(stream));
  }
  for (int stream = 0; stream < kStreams; ++stream) {
    Beat& beat = pending_[size_t(stream)];
    if (in_reset_) beat.valid = false;
    auto& driver = stream_drivers_[size_t(stream)];
    if (!in_reset_ && !beat.valid && driver) {
      StreamBeat direct;
      driver(direct);
      if (direct.valid) {
        beat = Beat();
        beat.valid = true;
        beat.kind = Beat::direct;
        beat.source = &sources_[size_t(stream)][size_t(direct.tenant & 3)];
        beat.tag = direct.tag & 0xFF;
        beat.last = direct.last;
        beat.words = direct.words;
        beat.keep = direct.keep;
        beat.to_model = direct.to_model;
      }
    }
    if (!in_reset_ && !beat.valid && !driver && gen_.uniform() >= opt_.source_gap) {
      int start = int(gen_.below(kTenants));
      for (int offset = 0; offset < kTenants && !beat.valid; ++offset) {
        Source& candidate = sources_[size_t(stream)][size_t((start + offset) % kTenants)];
        Beat picked;
        if (pick_beat(candidate, picked)) {
          beat = picked;
          beat.valid = true;
        }
      }
    }
    uint32_t user = (uint32_t(beat.source ? beat.source->tenant : 0) << 8) | uint32_t(beat.tag & 0xFF);
    if (Stream(stream) == Stream::apri) {
      for (int word = 0; word < 4; ++word) top->s_axis_apri_tdata[word] = beat.words[size_t(word)];
      top->s_axis_apri_tkeep = beat.keep;
      top->s_axis_apri_tuser = user;
      top->s_axis_apri_tlast = beat.last;
      top->s_axis_apri_tvalid = beat.valid;
      continue;
    }
#if defined(SPT_VARIANT_reduced)
    if (Stream(stream) == Stream::frontend) {
      for (int word = 0; word < 8; ++word) top->s_axis_fe_tdata[word] = beat.words[size_t(word)];
      top->s_axis_fe_tuser = user;
      top->s_axis_fe_tlast = beat.last;
      top->s_axis_fe_tvalid = beat.valid;
    }
#else
    if (Stream(stream) == Stream::antenna) {
      for (int word = 0; word < 16; ++word) top->s_axis_ant_tdata[word] = beat.words[size_t(word)];
      top->s_axis_ant_tuser = user;
      top->s_axis_ant_tlast = beat.last;
      top->s_axis_ant_tvalid = beat.valid;
    } else if (Stream(stream) == Stream::channel) {
      for (int word = 0; word < 8; ++word) top->s_axis_chan_tdata[word] = beat.words[size_t(word)];
      top->s_axis_chan_tuser = user;
      top->s_axis_chan_tlast = beat.last;
      top->s_axis_chan_tvalid = beat.valid;
    }
#endif
  }
}

void Bench::sample_streams() {
  auto* top = dut_->top.get();
  if (in_reset_) return;
  for (int stream = 0; stream < kStreams; ++stream) {
    bool tready = false;
    if (Stream(stream) == Stream::apri) {
      tready = top->s_axis_apri_tready;
    } else {
#if defined(SPT_VARIANT_reduced)
      if (Stream(stream) != Stream::frontend) continue;
      tready = top->s_axis_fe_tready;
#else
      if (Stream(stream) == Stream::frontend) continue;
      tready = Stream(stream) == Stream::antenna ? top->s_axis_ant_tready : top->s_axis_chan_tready;
#endif
    }
    if (!tready) fail(std::string(stream_name(Stream(stream))) + " TREADY low out of reset");
    Beat& beat = pending_[size_t(stream)];
    if (beat.valid && tready) {
      beat.valid = false;
      if (opt_.ready_bits) beat.ready_bit = (ready_->expected(Stream(stream)) >> beat.source->tenant) & 1u;
      beat_sent(beat);
    }
  }
  // A TENANT_EN write acts from the edge that raises BVALID, so while BREADY holds its response the
  // block already runs on the written mask and the harness has not yet seen the write finish.
  uint32_t enables = 0;
  for (int tenant = 0; tenant < kTenants; ++tenant) enables |= uint32_t(enabled_[size_t(tenant)]) << tenant;
  if (axil_active_ && axil_op_.write && (axil_op_.addr & 0xFFFF) == reg::tenant_en && top->s_axil_bvalid &&
      top->s_axil_bresp == kOkay) {
    enables = axil_op_.data;
  }
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    size_t t = size_t(tenant);
    bool disabled = !((enables >> tenant) & 1u);
    bool quiet = resetting_[t] && reset_cycle_[t] != ~uint64_t(0) && cycle_ >= reset_cycle_[t];
    if (quiet || (disabled && !resetting_[t] && cycle_ > enable_change_cycle_ + 2)) {
      for (int stream = 0; stream < kStreams; ++stream) {
        if ((ready_now_[size_t(stream)] >> tenant) & 1u) {
          fail(std::string(stream_name(Stream(stream))) + " ready bit of tenant " + std::to_string(tenant) +
               (quiet ? " high during its reset" : " high while disabled"));
        }
      }
    }
  }
}

// output sink

void Bench::drive_sink() {
  auto* top = dut_->top.get();
  uint32_t ready = 0;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    bool low = stalled_[size_t(tenant)];
    if (consumer_ && !consumer_->ready(tenant, cycle_)) low = true;
    for (const auto& stall : opt_.stalls) {
      if (stall.tenant == tenant && cycle_ % stall.period < stall.low) low = true;
    }
    if (!low) ready |= 1u << tenant;
  }
  llr_ready_prev_ = llr_ready_now_;
  llr_ready_now_ = in_reset_ ? 0 : ready;
  tready_now_ = !in_reset_ && !hold_output_ && gen_.uniform() >= opt_.backpressure;
  top->llr_tenant_ready = llr_ready_now_;
  top->m_axis_llr_tready = tready_now_;
}

void Bench::sample_sink() {
  auto* top = dut_->top.get();
  if (in_reset_) {
    out_hold_ = false;
    return;
  }
  bool valid = top->m_axis_llr_tvalid;
  std::array<uint32_t, 4> data{};
  for (int word = 0; word < 4; ++word) data[size_t(word)] = top->m_axis_llr_tdata[word];
  uint32_t user = top->m_axis_llr_tuser;
  uint32_t dest = top->m_axis_llr_tdest;
  uint32_t keep = top->m_axis_llr_tkeep;
  bool last = top->m_axis_llr_tlast;

  if (out_hold_) {
    if (!valid) fail("m_axis_llr_tvalid dropped before the beat was taken");
    else if (data != out_data_ || user != out_user_ || dest != out_dest_ || keep != out_keep_ || last != out_last_) {
      fail("output beat changed while stalled by TREADY");
    }
  }
  if (valid && !tready_now_) {
    for (bool resetting : resetting_) reset_stall_cycles_ += resetting;
    if (packet_.active) ++packet_.stalls;
  }
  // the pick is made in the cycle before the first beat, against that cycle's ready bits
  if (valid && !packet_.active && !packet_pending_start_ && !((llr_ready_prev_ >> dest) & 1u)) {
    fail("element of tenant " + std::to_string(dest) + " started after a cycle with its llr_tenant_ready low");
  }
  out_hold_ = valid && !tready_now_;
  out_data_ = data;
  out_user_ = user;
  out_dest_ = dest;
  out_keep_ = keep;
  out_last_ = last;
  if (!valid || !tready_now_) {
    if (valid && !packet_.active && !packet_pending_start_) {
      packet_pending_start_ = true;
      pending_start_cycle_ = cycle_;
    }
    return;
  }

  last_progress_ = cycle_;
  if (!packet_.active) {
    packet_ = Packet();
    packet_.active = true;
    packet_.tenant = int(dest);
    packet_.user = user;
    packet_.start = packet_pending_start_ ? pending_start_cycle_ : cycle_;
    packet_pending_start_ = false;
  } else {
    if (int(dest) != packet_.tenant) fail("TDEST changed inside an element");
    if (user != packet_.user) fail("TUSER changed inside an element");
  }
  for (int byte = 0; byte < 16; ++byte) {
    packet_.bytes.push_back(uint8_t(data[size_t(byte / 4)] >> (8 * (byte % 4))));
  }
  packet_.keeps.push_back(uint16_t(keep));
  ++packet_.beats;
  if (last) {
    packet_done(packet_);
    packet_ = Packet();
  } else if (packet_.beats > 4) {
    fail("element longer than four beats");
    packet_ = Packet();
  }
}

void Bench::packet_done(Packet& packet) {
  int tenant = packet.tenant;
  size_t t = size_t(tenant);
  if (tenant >= kTenants) return;
  if (resetting_[t] && packet.start > reset_cycle_[t]) {
    fail("element of tenant " + std::to_string(tenant) + " started during its reset");
    return;
  }
  if (expected_[t].empty()) {
    Expected next;
    if (model_.pop_expected(tenant, next)) expected_[t].push_back(std::move(next));
    take_model_events();
  }
  auto& stats = stats_[t];
  if (expected_[t].empty()) {
    fail("tenant " + std::to_string(tenant) + " element with tag " + std::to_string(packet.user & 0xFF) +
         " not predicted by the model");
    ++stats.mismatches;
    return;
  }
  Expected expected = std::move(expected_[t].front());
  expected_[t].pop_front();

  size_t bytes = expected.bytes.size();
  int beats = int((bytes + 15) / 16);
  uint32_t user = (uint32_t(expected.exhausted) << 9) | (uint32_t(expected.last_of_job) << 8) |
                  uint32_t(expected.tag & 0xFF);
  std::string where = "tenant " + std::to_string(tenant) + " tag " + std::to_string(expected.tag) + ": ";
  const Job* owner = nullptr;
  for (size_t index = epoch_start_[t]; index < jobs_[t].size() && !owner; ++index) {
    const Job& job = *jobs_[t][index];
    if (!job.submitted || job.outcome.tag != expected.tag || job.done) continue;
    owner = &job;
    where = "tenant " + std::to_string(tenant) + " tag " + std::to_string(expected.tag) + " element " +
            std::to_string(job.received) + ": ";
  }
  bool bad = false;
  if (packet.beats != beats) {
    fail(where + std::to_string(packet.beats) + " beats, expected " + std::to_string(beats));
    bad = true;
  }
  for (int beat = 0; beat < std::min(packet.beats, beats); ++beat) {
    size_t held = std::min<size_t>(16, bytes - size_t(beat) * 16);
    uint16_t keep = held == 16 ? 0xFFFF : uint16_t((1u << held) - 1);
    if (packet.keeps[size_t(beat)] != keep) {
      fail(where + "TKEEP " + hex(packet.keeps[size_t(beat)]) + " on beat " + std::to_string(beat) +
           ", expected " + hex(keep));
      bad = true;
    }
  }
  if (recorder_ && recorder_->open()) recorder_->element(tenant, user, expected.bytes);
  if (packet.user != user) {
    fail(where + "TUSER " + hex(packet.user) + ", expected " + hex(user));
    bad = true;
  }
  size_t wrong = 0;
  for (size_t byte = 0; byte < bytes && byte < packet.bytes.size(); ++byte) {
    if (packet.bytes[byte] != expected.bytes[byte]) ++wrong;
  }
  if (wrong) {
    std::string detail;
    for (size_t byte = 0; byte < bytes && byte < packet.bytes.size() && byte < 24; ++byte) {
      detail += " " + std::to_string(int(int8_t(packet.bytes[byte]))) + "/" +
                std::to_string(int(int8_t(expected.bytes[byte])));
    }
    if (owner && owner->received < owner->data.apri.size()) {
      detail += ", a-priori";
      for (int8_t value : owner->data.apri[owner->received]) {
        if (detail.size() > 400) break;
        detail += " " + std::to_string(int(value));
      }
    }
    fail(where + std::to_string(wrong) + " LLR bytes differ (got/expected):" + detail);
    bad = true;
  }
  if (bad) ++stats.mismatches;

  ++stats.elements;
  if (packet.beats == 4) {
    ++stats.long_elements;
    stats.stalled_long += packet.stalls > 0;
  }
  stats.nodes += expected.nodes;
  stats.exhausted += expected.exhausted;
  if (!stats.first_out) stats.first_out = cycle_;
  stats.last_out = cycle_;

  for (size_t index = epoch_start_[t]; index < jobs_[t].size(); ++index) {
    Job& job = *jobs_[t][index];
    if (!job.submitted || job.outcome.tag != expected.tag || job.done) continue;
    if (job.received < job.data.bits.size()) {
      const auto& sent = job.data.bits[job.received];
      for (size_t bit = 0; bit < sent.size() && bit < bytes; ++bit) {
        stats.bit_errors += uint8_t(int8_t(expected.bytes[bit]) < 0) != sent[bit];
      }
      stats.bits += sent.size();
    }
    if (!opt_.dump.empty() || keep_outputs_) job.outputs.push_back({packet.user, packet.bytes});
    if (consumer_) consumer_->take(tenant, job, job.received, packet.bytes, cycle_);
    ++job.received;
    job.last_out_cycle = cycle_;
    if (expected.last_of_job && job.first_beat_cycle) {
      stats.latencies.push_back(double(cycle_ - job.first_beat_cycle));
    }
    break;
  }
}

// An element with a large budget can run past the watchdog on its own, at one expansion in eight
// cycles when its engine's eight contexts all search, so the oldest element of each tenant gets
// eight cycles for every node that the model gives it.
uint64_t Bench::search_allowance() const {
  uint64_t longest = 0;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    std::vector<uint32_t> nodes = pending_nodes(tenant);
    if (!nodes.empty()) longest = std::max<uint64_t>(longest, nodes.front());
  }
  return kContextsPerEngine * longest;
}

std::vector<uint32_t> Bench::pending_nodes(int tenant) const {
  std::vector<uint32_t> nodes;
  for (const auto& element : expected_[size_t(tenant)]) nodes.push_back(element.nodes);
  for (uint32_t count : model_.expected_nodes(tenant)) nodes.push_back(count);
  return nodes;
}

// interrupts, completions and the fault log

void Bench::service_tenants() {
  uint32_t irq = dut_->top->irq;
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    size_t t = size_t(tenant);
    if (!((irq >> tenant) & 1u) || servicing_[t] || resetting_[t]) continue;
    servicing_[t] = true;
    uint32_t page = reg::page(tenant);
    read(page + reg::irq_status, [this, tenant, t, page](uint32_t, uint32_t status) {
      if (!(status & 3u)) {
        servicing_[t] = false;
        return;
      }
      write(page + reg::irq_status, status);
      poll_done(tenant, [this, t](bool) { servicing_[t] = false; });
      if (status & 2u) {
        read(page + reg::last_fault, [this, tenant](uint32_t, uint32_t value) {
          if (!(value >> 31)) fail("LAST_FAULT not valid after a fault interrupt");
          JobFault fault{tenant, int(value & 0xFF), int((value >> 8) & 0xF)};
          bool known = false;
          for (const auto& expected : faults_expected_) {
            known = known || (expected.tenant == fault.tenant && expected.tag == fault.tag &&
                              expected.code == fault.code);
          }
          if (!known) {
            fail("LAST_FAULT of tenant " + std::to_string(tenant) + " holds tag " +
                 std::to_string(fault.tag) + " code " + std::to_string(fault.code) +
                 ", a fault the model did not predict");
          }
        });
        drain_fault_log();
      }
    });
  }
}

void Bench::poll_done(int tenant, std::function<void(bool)> done) {
  uint32_t page = reg::page(tenant);
  size_t t = size_t(tenant);
  auto first = std::make_shared<uint32_t>(0);
  read(page + reg::done_count, [this, tenant, first](uint32_t, uint32_t count) {
    *first = count;
    on_done_count(tenant, count);
  });
  read(page + reg::last_done, [this, tenant, t, page, first, done](uint32_t, uint32_t last) {
    read(page + reg::done_count, [this, tenant, t, first, last, done](uint32_t, uint32_t count) {
      on_done_count(tenant, count);
      if (count == *first && count > 0 && !resetting_[t]) {
        if (count <= completions_[t].size()) {
          const JobDone& job = completions_[t][count - 1];
          uint32_t expected = (1u << 31) | (uint32_t(job.fault) << 8) | uint32_t(job.tag);
          if (last != expected) {
            fail("LAST_DONE of tenant " + std::to_string(tenant) + " reads " + hex(last) + ", expected " +
                 hex(expected));
          }
        }
      }
      if (done) done(true);
    });
  });
}

const Job* Bench::accepted_job(int tenant, uint32_t position) const {
  size_t t = size_t(tenant);
  uint32_t seen = 0;
  for (size_t index = epoch_start_[t]; index < jobs_[t].size(); ++index) {
    const Job& job = *jobs_[t][index];
    if (!job.submitted) continue;
    if (seen++ == position) return &job;
  }
  return nullptr;
}

void Bench::on_done_count(int tenant, uint32_t count) {
  size_t t = size_t(tenant);
  if (resetting_[t]) return;
  if (count < done_seen_[t]) {
    fail("DONE_COUNT of tenant " + std::to_string(tenant) + " went back from " +
         std::to_string(done_seen_[t]) + " to " + std::to_string(count));
    return;
  }
  for (uint32_t position = done_seen_[t]; position < count; ++position) {
    Job* job = const_cast<Job*>(accepted_job(tenant, position));
    if (!job) {
      fail("DONE_COUNT of tenant " + std::to_string(tenant) + " is " + std::to_string(count) +
           ", more than the jobs submitted");
      return;
    }
    if (position >= completions_[t].size()) {
      fail("tenant " + std::to_string(tenant) + " job tag " + std::to_string(job->outcome.tag) +
           " completed before the model completes it (its input open or its elements not all out)");
    } else {
      const JobDone& model = completions_[t][position];
      if (model.tag != job->outcome.tag) {
        fail("tenant " + std::to_string(tenant) + " completion " + std::to_string(position) + " is tag " +
             std::to_string(model.tag) + " in the model, tag " + std::to_string(job->outcome.tag) +
             " in submit order");
      }
      if (job->received != model.accepted) {
        fail("tenant " + std::to_string(tenant) + " job tag " + std::to_string(job->outcome.tag) +
             " completed after " + std::to_string(job->received) + " of " + std::to_string(model.accepted) +
             " elements");
      }
    }
    job->done = true;
    job->done_cycle = cycle_;
  }
  done_seen_[t] = count;
}

void Bench::drain_fault_log() {
  read(reg::fault_log, [this](uint32_t, uint32_t value) {
    if (!(value >> 31)) return;
    faults_logged_.push_back({int((value >> 16) & 3), int(value & 0xFF), int((value >> 24) & 0xF)});
    drain_fault_log();
  });
}

void Bench::sample_counters() {
  if (!sample_counters_ || sampling_ || cycle_ < next_sample_) return;
  sampling_ = true;
  next_sample_ = cycle_ + opt_.sample_period;
  auto sample = std::make_shared<CounterSample>();
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    read(reg::page(tenant) + reg::nodes, [this, tenant, sample](uint32_t, uint32_t value) {
      sample->nodes[size_t(tenant)] = value;
      if (tenant == kTenants - 1) {
        sample->cycle = cycle_;
        for (int index = 0; index < kTenants; ++index) {
          sample->elements[size_t(index)] = stats_[size_t(index)].elements;
        }
        samples_.push_back(*sample);
        sampling_ = false;
      }
    });
  }
}

// end of run

void Bench::finish_ready() {
  if (!opt_.ready_bits) {
    std::printf("tenant-ready bits not checked (--ready-bits=off)\n");
    return;
  }
  if (!ready_->probed()) fail("the tenant-ready model saw no release probe, so the ready bits were not checked");
  if (opt_.ready_cases && opt_.test != "ready_bits") ready_->print_cases();
}

void Bench::finish_ports() {
  if (!port_log_) return;
  std::string problem = port_log_->finish(cycle_);
  if (!problem.empty()) fail(problem);
}

bool Bench::tenant_idle(int tenant) const {
  size_t t = size_t(tenant);
  for (const auto& stream : sources_) {
    if (!stream[t].queue.empty() || stream[t].job || !stream[t].raw.empty()) return false;
  }
  if (next_submit_[t] < jobs_[t].size() && (enabled_[t] || resetting_[t])) return false;
  for (size_t index = epoch_start_[t]; index < jobs_[t].size(); ++index) {
    const Job& job = *jobs_[t][index];
    if (job.submitted && !job.done) return false;
  }
  return true;
}

bool Bench::all_idle() const {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    if (!tenant_idle(tenant)) return false;
  }
  return true;
}

bool Bench::drain(uint64_t limit) {
  uint64_t next_poll = cycle_;
  return run_until(
      [this, &next_poll] {
        if (cycle_ >= next_poll && axil_idle()) {
          next_poll = cycle_ + 500;
          for (int tenant = 0; tenant < kTenants; ++tenant) {
            if (!tenant_idle(tenant) && !resetting_[size_t(tenant)]) poll_done(tenant, nullptr);
          }
        }
        return all_idle() && axil_idle() && !packet_.active;
      },
      limit, "all jobs complete");
}

void Bench::final_checks() {
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    size_t t = size_t(tenant);
    if (resetting_[t]) continue;
    uint32_t page = reg::page(tenant);
    std::string who = "tenant " + std::to_string(tenant) + " ";
    uint32_t accepted = 0;
    for (size_t index = epoch_start_[t]; index < jobs_[t].size(); ++index) {
      accepted += jobs_[t][index]->submitted;
    }
    Counters model = model_.counters(tenant);
    expect_read(page + reg::queue, 0, who + "QUEUE at the end");
    expect_read(page + reg::done_count, accepted, who + "DONE_COUNT");
    if (completions_[t].size() != accepted) {
      fail(who + "has " + std::to_string(completions_[t].size()) + " model completions for " +
           std::to_string(accepted) + " jobs");
    }
    expect_read(page + reg::next_tag, expected_tag_[t], who + "NEXT_TAG");
    expect_read(page + reg::elems_in, model.elems_in, who + "ELEMS_IN");
    expect_read(page + reg::elems_out, model.elems_out, who + "ELEMS_OUT");
    expect_read(page + reg::nodes, model.nodes, who + "NODES");
    expect_read(page + reg::exhausted, model.exhausted, who + "EXHAUSTED");
    expect_read(page + reg::faults, model.faults, who + "FAULTS");
    expect_read(page + reg::dropped, model.dropped, who + "DROPPED");
    expect_read(page + reg::refused, model.refused, who + "REFUSED");
    expect_read(page + reg::apri_in, model.apri_in, who + "APRI_IN");
    expect_read(page + reg::apri_dropped, model.apri_dropped, who + "APRI_DROPPED");
    if (!expected_[t].empty()) fail(who + "has predicted elements that never came out");
    Expected extra;
    if (model_.pop_expected(tenant, extra)) {
      fail(who + "element tag " + std::to_string(extra.tag) + " predicted but never sent");
    }
  }
  read(reg::fault_log_status, [this](uint32_t, uint32_t status) { log_lost_ = (status >> 8) & 1u; });
  drain_fault_log();
  axil_settle();

  auto key = [](const JobFault& fault) { return std::make_tuple(fault.tenant, fault.tag, fault.code); };
  std::multiset<std::tuple<int, int, int>> expected;
  std::multiset<std::tuple<int, int, int>> logged;
  for (const auto& fault : faults_expected_) expected.insert(key(fault));
  for (const auto& fault : faults_logged_) logged.insert(key(fault));
  for (const auto& entry : logged) {
    auto found = expected.find(entry);
    if (found == expected.end()) {
      fail("fault log holds tenant " + std::to_string(std::get<0>(entry)) + " tag " +
           std::to_string(std::get<1>(entry)) + " code " + std::to_string(std::get<2>(entry)) +
           ", not predicted");
    } else {
      expected.erase(found);
    }
  }
  if (!expected.empty() && !log_lost_) {
    const auto& entry = *expected.begin();
    fail(std::to_string(expected.size()) + " predicted faults missing from the fault log, first tenant " +
         std::to_string(std::get<0>(entry)) + " tag " + std::to_string(std::get<1>(entry)) + " code " +
         std::to_string(std::get<2>(entry)));
  }
}

void Bench::report(const std::string& title) {
  // engine share from the NODES counters, delivered share from the model's counts of the elements out
  auto engine = std::make_shared<std::array<uint32_t, kTenants>>();
  if (!in_reset_) {
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      read(reg::page(tenant) + reg::nodes,
           [engine, tenant](uint32_t, uint32_t value) { (*engine)[size_t(tenant)] = value; });
    }
    axil_settle();
  }
  uint64_t engine_total = 0;
  for (uint32_t nodes : *engine) engine_total += nodes;
  uint64_t total_nodes = 0;
  for (const auto& stats : stats_) total_nodes += stats.nodes;

  std::printf("%s\n", title.c_str());
  std::printf("  %-6s %9s %12s %12s %15s %10s %11s %10s %10s\n", "tenant", "elements", "elements/s", "engine share",
              "delivered share", "exhausted", "mean nodes", "mismatch", "bit error");
  for (int tenant = 0; tenant < kTenants; ++tenant) {
    const auto& stats = stats_[size_t(tenant)];
    if (!stats.elements && jobs_[size_t(tenant)].empty()) continue;
    double span = double(stats.last_out - stats.first_out);
    double rate = span > 0 ? double(stats.elements - 1) / span * kClockHz : 0.0;
    double share = engine_total ? double((*engine)[size_t(tenant)]) / double(engine_total) : 0.0;
    double delivered = total_nodes ? double(stats.nodes) / double(total_nodes) : 0.0;
    double mean = stats.elements ? double(stats.nodes) / double(stats.elements) : 0.0;
    double ber = stats.bits ? double(stats.bit_errors) / double(stats.bits) : 0.0;
    std::printf("  %-6d %9llu %12.4g %11.1f%% %14.1f%% %10llu %11.1f %10llu %10.2e\n", tenant,
                (unsigned long long)stats.elements, rate, 100.0 * share, 100.0 * delivered,
                (unsigned long long)stats.exhausted, mean, (unsigned long long)stats.mismatches, ber);
  }
}

}  // namespace tb
