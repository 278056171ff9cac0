#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"

namespace tb {

namespace {

// registers as they behave with every tenant disabled and idle
class RegisterModel {
 public:
  enum class Kind { constant, cycles, control, field, status, counter, submit };

  struct Register {
    Kind kind = Kind::constant;
    uint32_t mask = 0;
    uint32_t reset = 0;
    bool floor_one = false;
    uint32_t value = 0;
  };

  explicit RegisterModel(bool reduced) {
    add(reg::id, Kind::constant, 0, 0x5350544D);
    add(reg::build, Kind::constant, 0, uint32_t(reduced) | (uint32_t(kEngines) << 8) | (8u << 16));
    add(reg::tenant_en, Kind::control, 0, 0);
    add(reg::tenant_rst, Kind::control, 0, 0);
    add(reg::quantum, Kind::field, 0xFFFF, 1024, true);
    add(reg::lend_limit, Kind::field, 0xFFFFF, 512);
    add(reg::cycles, Kind::cycles, 0, 0);
    add(reg::fault_log, Kind::constant, 0, 0);
    add(reg::fault_log_status, Kind::constant, 0, 0);
    for (int tenant = 0; tenant < kTenants; ++tenant) {
      add(reg::weight(tenant), Kind::field, 0xF, 1, true);
      add(reg::ctx_quota(tenant), Kind::field, 0xFF, 32);
      add(reg::budget_cap(tenant), Kind::field, 0xFFFFF, 0xFFFFF);
      add(reg::clip(tenant), Kind::field, 0x7F, 64, true);
      add(reg::rts_thr(tenant), Kind::field, 0x7F, 8);

      uint32_t page = reg::page(tenant);
      add(page + reg::desc_elems, Kind::field, 0xFFFF, 0);
      add(page + reg::desc_group, Kind::field, 0xFFFF, 0);
      add(page + reg::desc_layers, Kind::field, 0xF, 0);
      add(page + reg::desc_qam, Kind::field, 0xFFFF, 0);
      add(page + reg::desc_nvar, Kind::field, 0xFFFFFFF, 0);
      add(page + reg::desc_list, Kind::field, 0x1F, 0);
      add(page + reg::desc_sparse, Kind::field, 0x1F, 0);
      add(page + reg::desc_budget, Kind::field, 0xFFFFF, 0);
      add(page + reg::desc_flags, Kind::field, 0x1, 0);
      add(page + reg::submit, Kind::submit, 0, 0);
      for (uint32_t offset : {reg::next_tag, reg::queue, reg::done_count, reg::last_done, reg::last_fault,
                              reg::ctx_held}) {
        add(page + offset, Kind::constant, 0, 0);
      }
      add(page + reg::irq_status, Kind::status, 0, 0);
      add(page + reg::irq_enable, Kind::field, 0x3, 0);
      for (uint32_t offset = reg::elems_in; offset <= reg::apri_dropped; offset += 4) {
        add(page + offset, Kind::counter, 0, 0);
      }
    }
  }

  bool mapped(uint32_t addr) const { return registers_.count(addr & 0xFFFC) != 0; }

  // tenant enables and resets are left to the bench, so the accesses here never write them
  bool writable(uint32_t addr) const {
    auto found = registers_.find(addr & 0xFFFC);
    return found == registers_.end() || found->second.kind != Kind::control;
  }

  const Register* find(uint32_t addr) const {
    auto found = registers_.find(addr & 0xFFFC);
    return found == registers_.end() ? nullptr : &found->second;
  }

  uint32_t read(uint32_t addr) const {
    const Register* target = find(addr);
    return target ? target->value : 0;
  }

  uint32_t write(uint32_t addr, uint32_t data) {
    auto found = registers_.find(addr & 0xFFFC);
    if (found == registers_.end()) return kSlverr;
    Register& target = found->second;
    switch (target.kind) {
      case Kind::field:
        target.value = data & target.mask;
        if (target.floor_one && target.value == 0) target.value = 1;
        return kOkay;
      case Kind::counter:
        target.value = 0;
        return kOkay;
      case Kind::submit:
        ++registers_[(addr & 0xF000) + reg::refused].value;
        return kSlverr;
      default:
        return kOkay;
    }
  }

  std::vector<uint32_t> addresses() const {
    std::vector<uint32_t> list;
    for (const auto& entry : registers_) list.push_back(entry.first);
    return list;
  }

 private:
  void add(uint32_t addr, Kind kind, uint32_t mask, uint32_t reset, bool floor_one = false) {
    Register entry;
    entry.kind = kind;
    entry.mask = mask;
    entry.reset = reset;
    entry.floor_one = floor_one;
    entry.value = reset;
    registers_[addr] = entry;
  }

  std::map<uint32_t, Register> registers_;
};

struct Access {
  int id = 0;
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint64_t start = 0;
  int aw_delay = 0;
  int w_delay = 0;
  int ready_hold = 0;
  int64_t aw_valid = -1;
  int64_t w_valid = -1;
  int64_t ar_valid = -1;
  int64_t aw_taken = -1;
  int64_t w_taken = -1;
  int64_t ar_taken = -1;
  int64_t served = -1;
  int held = 0;

  // a write can be served once address and data are both offered
  int64_t pending_from() const { return aw_valid < 0 || w_valid < 0 ? -1 : std::max(aw_valid, w_valid); }
  bool taken() const { return write ? aw_taken >= 0 && w_taken >= 0 : ar_taken >= 0; }
};

enum Cover {
  read_ahead_of_write,
  write_ahead_of_read,
  same_cycle,
  address_first,
  data_first,
  response_held_read_waiting,
  response_held_write_waiting,
  back_to_back,
  order_seen_in_data,
  refused_submit,
  unmapped,
  cover_count
};

const char* const kCoverNames[cover_count] = {
    "read served while a write waited",
    "write served while a read waited",
    "AR, AW and W first offered in one cycle",
    "AW ahead of W",
    "W ahead of AW",
    "BVALID held by BREADY while ARVALID high",
    "RVALID held by RREADY while AWVALID or WVALID high",
    "access offered in the cycle after a response was taken",
    "read of a register written by an overlapping write, with a new value",
    "overlapping refused submit",
    "overlapping access to an unmapped address",
};

// An AXI4-Lite master with separate read and write channels. Each channel offers its next access
// as soon as the previous one has been taken, so reads and writes overlap and queue at the port.
class Master {
 public:
  Master(Bench& bench, RegisterModel& model) : bench_(bench), model_(model) {}

  void queue(const Access& access) {
    Access copy = access;
    copy.id = next_id_++;
    (copy.write ? writes_ : reads_).push_back(copy);
  }

  bool idle() const { return writes_.empty() && reads_.empty(); }
  size_t queued() const { return writes_.size() + reads_.size(); }
  const std::array<int, cover_count>& cover() const { return cover_; }
  int served() const { return served_count_; }

  void drive(AxilPins& pins) {
    uint64_t now = bench_.now();
    pins = AxilPins();
    Access* write = offered(writes_);
    if (write) {
      bool aw = write->aw_taken < 0 && now >= write->start + uint64_t(write->aw_delay);
      bool w = write->w_taken < 0 && now >= write->start + uint64_t(write->w_delay);
      if (aw && write->aw_valid < 0) write->aw_valid = int64_t(now);
      if (w && write->w_valid < 0) write->w_valid = int64_t(now);
      pins.awvalid = aw;
      pins.awaddr = write->addr;
      pins.wvalid = w;
      pins.wdata = write->data;
    }
    Access* read = offered(reads_);
    if (read && now >= read->start) {
      if (read->ar_valid < 0) read->ar_valid = int64_t(now);
      pins.arvalid = true;
      pins.araddr = read->addr;
    }
    Access* head_write = oldest(writes_);
    Access* head_read = oldest(reads_);
    pins.bready = !head_write || !head_write->taken() || head_write->held >= head_write->ready_hold;
    pins.rready = !head_read || !head_read->taken() || head_read->held >= head_read->ready_hold;
  }

  void sample(const AxilPins& pins) {
    uint64_t now = bench_.now();
    Access* write = offered(writes_);
    if (write && pins.awvalid && pins.awready) write->aw_taken = int64_t(now);
    if (write && pins.wvalid && pins.wready) write->w_taken = int64_t(now);
    Access* read = offered(reads_);
    if (read && pins.arvalid && pins.arready) read->ar_taken = int64_t(now);

    if (pins.bvalid && pins.rvalid) bench_.fail("BVALID and RVALID high in one cycle");
    if ((pins.awvalid || pins.wvalid || pins.arvalid) &&
        (int64_t(now) == last_response_ + 1 || int64_t(now) == last_response_)) {
      bool fresh = (write && (write->aw_valid == int64_t(now) || write->w_valid == int64_t(now))) ||
                   (read && read->ar_valid == int64_t(now));
      if (fresh) ++cover_[back_to_back];
    }
    if (pins.bvalid && !pins.bready && pins.arvalid) ++cover_[response_held_read_waiting];
    if (pins.rvalid && !pins.rready && (pins.awvalid || pins.wvalid)) ++cover_[response_held_write_waiting];

    if (pins.bvalid) respond(writes_, true, pins);
    if (pins.rvalid) respond(reads_, false, pins);
  }

 private:
  // the access of a channel that is offering its address or data, once every older one is taken
  Access* offered(std::deque<Access>& list) {
    for (auto& access : list) {
      if (!access.taken()) return &access;
    }
    return nullptr;
  }

  Access* oldest(std::deque<Access>& list) { return list.empty() ? nullptr : &list.front(); }

  void respond(std::deque<Access>& list, bool write, const AxilPins& pins) {
    uint64_t now = bench_.now();
    const char* what = write ? "BVALID" : "RVALID";
    if (list.empty() || !list.front().taken()) {
      bench_.fail(std::string(what) + " with no access taken");
      return;
    }
    Access& access = list.front();
    if (access.served < 0) {
      access.served = int64_t(now);
      serve(access, pins);
    }
    if (write ? pins.bready : pins.rready) {
      last_response_ = int64_t(now);
      list.pop_front();
    } else {
      ++access.held;
    }
  }

  void serve(Access& access, const AxilPins& pins) {
    std::string who = std::string(access.write ? "write" : "read") + " " + std::to_string(access.id) + " of " +
                      hex(access.addr);
    ++served_count_;
    check_order(access, who);

    if (access.write) {
      uint32_t expected = model_.write(access.addr, access.data);
      if (pins.bresp != expected) {
        bench_.fail(who + " answered " + std::to_string(pins.bresp) + ", expected " + std::to_string(expected));
      }
      if (!model_.mapped(access.addr)) ++cover_[unmapped];
      const auto* target = model_.find(access.addr);
      if (target && target->kind == RegisterModel::Kind::submit) ++cover_[refused_submit];
      return;
    }

    uint32_t resp = model_.mapped(access.addr) ? kOkay : kSlverr;
    if (pins.rresp != resp) {
      bench_.fail(who + " answered " + std::to_string(pins.rresp) + ", expected " + std::to_string(resp));
    }
    const auto* target = model_.find(access.addr);
    if (target && target->kind == RegisterModel::Kind::cycles) {
      if (pins.rdata <= last_cycles_ && have_cycles_) {
        bench_.fail(who + " returns CYCLES " + std::to_string(pins.rdata) + ", not above the earlier " +
                    std::to_string(last_cycles_));
      }
      have_cycles_ = true;
      last_cycles_ = pins.rdata;
      return;
    }
    uint32_t expected = model_.read(access.addr);
    if (pins.rdata != expected) {
      bench_.fail(who + " returns " + hex(pins.rdata) + ", expected " + hex(expected) + " after " +
                  std::to_string(served_count_ - 1) + " accesses served");
    }
  }

  // a read taken before a write is offered in full goes first; otherwise the write does
  void check_order(const Access& access, const std::string& who) {
    const auto& others = access.write ? reads_ : writes_;
    for (const auto& other : others) {
      if (other.served >= 0) continue;
      const Access& read = access.write ? other : access;
      const Access& write = access.write ? access : other;
      int64_t pending = write.pending_from();
      bool read_first = read.ar_taken >= 0 && (pending < 0 || read.ar_taken < pending);
      bool waiting = access.write ? other.ar_valid >= 0 : pending >= 0;
      if (!waiting) continue;
      if (access.write && read_first) {
        bench_.fail(who + " served ahead of read " + std::to_string(read.id) + ", taken in cycle " +
                    std::to_string(read.ar_taken) + " before the write was offered in cycle " +
                    std::to_string(pending));
      }
      if (!access.write && !read_first) {
        bench_.fail(who + " served ahead of write " + std::to_string(write.id) + ", offered in cycle " +
                    std::to_string(pending) + (read.ar_taken >= 0 ? " before the read was taken in cycle " +
                                                                        std::to_string(read.ar_taken)
                                                                  : " before the read was taken"));
      }
      ++cover_[access.write ? write_ahead_of_read : read_ahead_of_write];
      if ((read.addr & 0xFFFC) == (write.addr & 0xFFFC)) {
        const auto* target = model_.find(write.addr);
        if (target && target->kind == RegisterModel::Kind::field) {
          RegisterModel probe = model_;
          uint32_t before = probe.read(write.addr);
          probe.write(write.addr, write.data);
          if (probe.read(write.addr) != before) ++cover_[order_seen_in_data];
        }
      }
      if (read.ar_valid >= 0 && read.ar_valid == write.aw_valid && read.ar_valid == write.w_valid) ++cover_[same_cycle];
    }
    if (access.write) {
      if (access.aw_valid < access.w_valid) ++cover_[address_first];
      if (access.w_valid < access.aw_valid) ++cover_[data_first];
    }
  }

  Bench& bench_;
  RegisterModel& model_;
  std::deque<Access> writes_;
  std::deque<Access> reads_;
  std::array<int, cover_count> cover_{};
  int next_id_ = 0;
  int served_count_ = 0;
  int64_t last_response_ = -10;
  uint32_t last_cycles_ = 0;
  bool have_cycles_ = false;
};

// addresses to aim at: most registers, a few unmapped words, and low address bits at random
std::vector<uint32_t> targets(const RegisterModel& model) {
  std::vector<uint32_t> list = model.addresses();
  for (uint32_t addr : {0x024u, 0x02Cu, 0x080u, 0x0FFCu, 0x1074u, 0x1048u, 0x204Cu, 0x5000u, 0xFFFCu}) {
    list.push_back(addr);
  }
  return list;
}

uint32_t write_data(Generator& gen, const RegisterModel& model, uint32_t addr) {
  switch (gen.below(6)) {
    case 0: return 0;
    case 1: return 0xFFFFFFFFu;
    default: {
      uint32_t value = uint32_t(gen.rng()());
      const auto* target = model.find(addr);
      // small values differ from the register more often than not
      if (target && target->kind == RegisterModel::Kind::field && gen.below(2)) value &= target->mask;
      return value;
    }
  }
}

Access make_access(Generator& gen, const RegisterModel& model, const std::vector<uint32_t>& list, bool write,
                   uint64_t start) {
  Access access;
  access.write = write;
  do {
    access.addr = list[gen.below(uint32_t(list.size()))];
  } while (write && !model.writable(access.addr));
  access.addr |= gen.below(4);
  access.data = write ? write_data(gen, model, access.addr) : 0;
  access.start = start;
  uint32_t order = gen.below(4);
  access.aw_delay = order == 1 ? int(gen.below(4)) + 1 : 0;
  access.w_delay = order == 2 ? int(gen.below(4)) + 1 : 0;
  access.ready_hold = gen.below(3) == 0 ? 0 : int(gen.below(9));
  return access;
}

}  // namespace

// Overlapping AXI4-Lite accesses with every tenant idle. Pairs of a read and a write, mostly of one
// register, are offered at small random offsets, then both channels run free with several accesses
// queued. Every response is checked against the register model in the order the port served it.
int test_axil_overlap(Bench& bench) {
  const Options& opt = bench.options();
  RegisterModel model(bench.reduced());
  Master master(bench, model);
  Generator& gen = bench.gen();
  std::vector<uint32_t> list = targets(model);
  const int pairs = std::max(50, opt.jobs);

  bench.axil_settle();
  bench.drive_axil_directly([&master](AxilPins& pins, bool sampled) {
    if (sampled) {
      master.sample(pins);
    } else {
      master.drive(pins);
    }
  });

  // pairs at offsets of -4 to 4 cycles
  for (int pair = 0; pair < pairs && !bench.errors(); ++pair) {
    uint64_t start = bench.now() + gen.below(3);
    int offset = int(gen.below(9)) - 4;
    Access write = make_access(gen, model, list, true, start + uint64_t(std::max(offset, 0)));
    Access read = make_access(gen, model, list, false, start + uint64_t(std::max(-offset, 0)));
    if (gen.below(4) != 0) read.addr = write.addr ^ gen.below(4);
    master.queue(write);
    master.queue(read);
    bench.run_until([&master] { return master.idle(); }, 5000, "an overlapping read and write");
  }

  // both channels free running, up to four accesses queued on each
  const int free_accesses = 4 * pairs;
  int issued = 0;
  uint32_t shared = list[0];
  bench.run_until(
      [&] {
        if (issued < free_accesses && master.queued() < 8) {
          bool write = gen.below(2);
          Access access = make_access(gen, model, list, write, bench.now() + gen.below(2));
          if (gen.below(3) == 0 && model.writable(shared)) access.addr = shared;
          if (gen.below(8) == 0) shared = access.addr;
          master.queue(access);
          ++issued;
        }
        return issued == free_accesses && master.idle();
      },
      uint64_t(free_accesses) * 200, "free-running accesses");
  bench.drive_axil_directly(nullptr);

  std::printf("%d accesses served\n", master.served());
  for (int index = 0; index < cover_count; ++index) {
    std::printf("  %-72s %6d\n", kCoverNames[index], master.cover()[size_t(index)]);
    if (master.cover()[size_t(index)] == 0) bench.fail(std::string("never seen: ") + kCoverNames[index]);
  }

  // back to reset values, then a job shows the block still works
  for (uint32_t addr : model.addresses()) {
    const auto* target = model.find(addr);
    if (target->kind == RegisterModel::Kind::field) {
      bench.write(addr, target->reset);
      bench.expect_read(addr, target->reset, "register restored after the overlapping accesses");
    }
    if (target->kind == RegisterModel::Kind::counter) bench.write(addr, 0);
  }
  bench.axil_settle();
  bench.configure(0, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1);
  bench.axil_settle();
  bench.add_job(0, base_spec(opt));
  bench.drain(opt.max_cycles);
  bench.final_checks();
  bench.report("overlapping register accesses");
  return bench.errors();
}

}  // namespace tb
