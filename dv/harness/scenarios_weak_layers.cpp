#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "scenario_util.h"
#include "spt_model.h"

namespace tb {

namespace {

constexpr uint32_t kExhaustedBit = 1u << 9;
constexpr uint32_t kBudgetUnlimited = (1u << 20) - 1;
constexpr uint64_t kMetricMax = (uint64_t(1) << 36) - 1;
constexpr int64_t kResidualLimit = int64_t(1) << 25;

// the directed case: one 64-QAM layer with R[0][0] = 80 and regularization 4194
constexpr uint32_t kDirectedNvar = 4194;
constexpr int16_t kDirectedDiagonal = 80;
constexpr int16_t kDirectedVector[2] = {-32, 32};
constexpr int kDirectedBits = 0x3d;
constexpr uint64_t kDirectedMetric = 23914;

uint32_t pair(int16_t re, int16_t im) { return uint32_t(uint16_t(re)) | (uint32_t(uint16_t(im)) << 16); }
int16_t low(uint32_t word) { return int16_t(word & 0xFFFFu); }
int16_t high(uint32_t word) { return int16_t(word >> 16); }

// a job's symbols sent over small channel codes, so that every layer is weak
JobData weak_data(Generator& gen, const Descriptor& desc, double snr_db, int largest_code) {
  JobData data;
  const int layers = int(desc.layers);
  const uint32_t group = desc.group ? desc.group : desc.elems;
  const uint32_t groups = (desc.elems + group - 1) / group;
  std::uniform_int_distribution<int> small(-largest_code, largest_code);
  std::normal_distribution<double> noise(0.0, std::sqrt(std::pow(10.0, -snr_db / 10.0) / 2.0));
  for (uint32_t index = 0; index < groups; ++index) {
    std::vector<Cplx16> codes(size_t(kPorts * layers));
    for (auto& code : codes) code = {int16_t(small(gen.rng())), int16_t(small(gen.rng()))};
    data.channel.push_back(std::move(codes));
  }

  const size_t bits_total = size_t(coded_bits(desc));
  for (uint32_t element = 0; element < desc.elems; ++element) {
    const auto& channel = data.channel[element / group];
    std::vector<uint8_t> bits(bits_total);
    for (auto& bit : bits) bit = uint8_t(gen.rng()() & 1u);
    std::vector<std::array<double, 2>> symbols;
    size_t offset = 0;
    for (int layer = 0; layer < layers; ++layer) {
      const int code = layer_qam(desc.qam, layer);
      symbols.push_back(qam_symbol(1 << qam_bits(code), &bits[offset]));
      offset += size_t(qam_bits(code));
    }

    std::vector<Cplx16> received(static_cast<size_t>(kPorts));
    for (int row = 0; row < kPorts; ++row) {
      double re = noise(gen.rng());
      double im = noise(gen.rng());
      for (int layer = 0; layer < layers; ++layer) {
        const Cplx16& h = channel[size_t(layer) * kPorts + size_t(row)];
        const auto& x = symbols[size_t(layer)];
        re += (h[0] * x[0] - h[1] * x[1]) / 2048.0;
        im += (h[0] * x[1] + h[1] * x[0]) / 2048.0;
      }
      received[size_t(row)] = {sample_code(re), sample_code(im)};
    }
    data.received.push_back(std::move(received));
    data.bits.push_back(std::move(bits));
  }
  return data;
}

// the element's load record: the model's QR and rotation in the array build, the record and vector
// as sent in the reduced build
spt::LoadRecord element_record(const Bench& bench, const Job& job, uint32_t element) {
  const Descriptor& desc = job.spec.desc;
  const int n = int(desc.layers);
  const uint32_t group = desc.group ? desc.group : desc.elems;
  const spt::JobConst constants =
      spt::job_constants(model_descriptor(desc), job.snapshot.clip, job.snapshot.threshold, job.snapshot.cap);
  spt::LoadRecord record;

  if (!bench.reduced()) {
    spt::Channel h{};
    spt::Received y{};
    const auto& channel = job.data.channel[element / group];
    for (int column = 0; column < n; ++column) {
      for (int row = 0; row < kPorts; ++row) {
        const Cplx16& entry = channel[size_t(column) * kPorts + size_t(row)];
        h[size_t(row)][size_t(column)] = spt::Cplx{entry[0], entry[1]};
      }
    }
    for (int row = 0; row < kPorts; ++row) {
      const Cplx16& sample = job.data.received[element][size_t(row)];
      y[size_t(row)] = spt::Cplx{sample[0], sample[1]};
    }
    const spt::QrdResult qr = spt::qrd_group(h, n, constants.sigma);
    record.slot = spt::slot_record(constants, 0, qr);
    record.ybar = spt::rotate(qr, y);
    return record;
  }

  const size_t header = record_header_beat(job, element / group);
  const Words8& head = job.frontend_beats[header];
  std::array<int, spt::kMaxLayers> perm{};
  std::array<std::array<spt::Cplx, spt::kMaxLayers>, spt::kMaxLayers> r{};
  for (int k = 0; k < n; ++k) {
    perm[size_t(k)] = int((head[0] >> (3 * k)) & 7u);
    const Words8& row = job.frontend_beats[header + 1 + size_t(k)];
    for (int m = k; m < n; ++m) {
      r[size_t(k)][size_t(m)] = spt::Cplx{16 * int64_t(low(row[size_t(m)])), m == k ? 0 : 16 * int64_t(high(row[size_t(m)]))};
    }
  }
  record.slot = spt::slot_record(constants, 0, perm, r, head[1] & 0x0FFFFFFFu);
  const Words8& vector = job.frontend_beats[header + 1 + size_t(n) + element % group];
  for (int k = 0; k < n; ++k) {
    record.ybar[size_t(k)] = spt::Cplx{16 * int64_t(low(vector[size_t(k)])), 16 * int64_t(high(vector[size_t(k)]))};
  }
  return record;
}

// labels of one real dimension for each odd symbol, from the 38.211 amplitude formula
std::map<int, std::vector<int>> dimension_labels(int depth) {
  std::map<int, std::vector<int>> labels;
  for (int pattern = 0; pattern < (1 << depth); ++pattern) {
    std::vector<int> bits(static_cast<size_t>(depth));
    for (int i = 0; i < depth; ++i) bits[size_t(i)] = (pattern >> i) & 1;
    int inner = 1;
    for (int i = depth - 1; i >= 1; --i) inner = (1 << (depth - i)) - (1 - 2 * bits[size_t(i)]) * inner;
    labels[(1 - 2 * bits[0]) * inner] = bits;
  }
  return labels;
}

struct Minimum {
  uint64_t metric = ~uint64_t(0);
  bool unique = true;
  std::vector<int> bits;
};

// every symbol vector through the tree metric of an unflagged element, without the model's search
Minimum exhaustive_minimum(const spt::LoadRecord& record) {
  const spt::SlotRecord& slot = record.slot;
  const int n = slot.layers;
  const size_t layers = static_cast<size_t>(n);
  std::vector<int> sr(layers), si(layers), sorted(layers);
  std::vector<std::map<int, std::vector<int>>> labels;
  for (int k = 0; k < n; ++k) sorted[size_t(slot.perm[size_t(k)])] = k;
  for (int layer = 0; layer < n; ++layer) labels.push_back(dimension_labels(qam_bits(slot.qam[size_t(layer)]) / 2));
  Minimum best;

  std::function<void(int, uint64_t)> walk = [&](int depth, uint64_t partial) {
    if (depth == 2 * n) {
      if (partial > best.metric) return;
      if (partial == best.metric) {
        best.unique = false;
        return;
      }
      best.metric = partial;
      best.unique = true;
      best.bits.clear();
      for (int layer = 0; layer < n; ++layer) {
        const int k = sorted[size_t(layer)];
        const int dimension_bits = qam_bits(slot.qam[size_t(layer)]) / 2;
        const std::vector<int>& real = labels[size_t(layer)].at(sr[size_t(k)]);
        const std::vector<int>& imag = labels[size_t(layer)].at(si[size_t(k)]);
        for (int j = 0; j < dimension_bits; ++j) {
          best.bits.push_back(real[size_t(j)]);
          best.bits.push_back(imag[size_t(j)]);
        }
      }
      return;
    }

    const int k = n - 1 - depth / 2;
    const bool imaginary = depth & 1;
    int64_t b = imaginary ? record.ybar[size_t(k)].im : record.ybar[size_t(k)].re;
    for (int m = k + 1; m < n; ++m) {
      const spt::Cplx& rs = slot.rs[size_t(k)][size_t(m)];
      b -= imaginary ? rs.im * sr[size_t(m)] + rs.re * si[size_t(m)] : rs.re * sr[size_t(m)] - rs.im * si[size_t(m)];
    }
    b = std::clamp(b, -kResidualLimit, kResidualLimit - 1);
    const spt::LayerConst& lc = slot.lc[size_t(k)];
    const int amax = (1 << (qam_bits(slot.qam[size_t(slot.perm[size_t(k)])]) / 2)) - 1;
    for (int s = -amax; s <= amax; s += 2) {
      const int64_t dist = std::max<int64_t>(0, ((b * b - 2 * b * lc.rd * s + 32) >> 6) + lc.e * s * s + lc.g);
      const uint64_t increment = std::min<uint64_t>(uint64_t(dist), kMetricMax);
      (imaginary ? si : sr)[size_t(k)] = s;
      walk(depth + 1, std::min(kMetricMax, partial + increment));
    }
  };
  walk(0, 0);
  return best;
}

struct Judged {
  uint32_t elements = 0;
  uint32_t exhausted = 0;
  uint32_t ties = 0;
  uint32_t judged = 0;
  uint32_t wrong = 0;
};

// the signs of the block's bytes against the exhaustive ML bits; a zero byte carries no sign
void judge_signs(Bench& bench, const Job& job, Judged& tally) {
  const size_t bits = size_t(coded_bits(job.spec.desc));
  for (uint32_t element = 0; element < job.outputs.size(); ++element) {
    const ElementOut& out = job.outputs[element];
    ++tally.elements;
    if (out.user & kExhaustedBit) {
      ++tally.exhausted;
      continue;
    }
    const Minimum best = exhaustive_minimum(element_record(bench, job, element));
    if (!best.unique) {
      ++tally.ties;
      continue;
    }
    ++tally.judged;
    std::string wrong;
    for (size_t bit = 0; bit < bits && bit < out.bytes.size(); ++bit) {
      const int byte = int(int8_t(out.bytes[bit]));
      if (byte != 0 && (byte < 0) != (best.bits[bit] == 1)) wrong += " " + std::to_string(bit);
    }
    if (!wrong.empty()) {
      ++tally.wrong;
      bench.fail("job " + std::to_string(job.index) + " element " + std::to_string(element) +
                 ": LLR signs differ from the exhaustive ML bits at bits" + wrong);
    }
  }
}

// channel codes within --channel-code, the QAM orders of --qam in turn and the SNR stepped over
// --snr-range
int test_weak_layer(Bench& bench) {
  const Options& opt = bench.options();
  const int tenant = 0;
  bench.configure(tenant, 1, 32, opt.clip, opt.threshold, 0xFFFFF);
  bench.set_enables(1u << tenant);
  bench.keep_outputs(true);
  bench.axil_settle();

  for (int index = 0; index < opt.jobs; ++index) {
    JobSpec spec = base_spec(opt);
    const int order = opt.qam[size_t(index) % opt.qam.size()];
    spec.desc.qam = qam_field({order}, opt.layers, order);
    const double low = opt.snr_range[0];
    const double high = opt.snr_range[1];
    const double snr = opt.jobs > 1 ? low + (high - low) * index / (opt.jobs - 1) : high;
    spec.desc.nvar = noise_code(snr);
    spec.channel.snr_db = snr;
    bench.add_job(tenant, spec, weak_data(bench.gen(), spec.desc, snr, opt.channel_code));
  }
  finish(bench, "weak layers");

  Judged tally;
  for (const auto& job : bench.jobs(tenant)) {
    expect_whole(bench, *job, "weak-layer job " + std::to_string(job->index));
    judge_signs(bench, *job, tally);
  }
  std::printf("weak layers: %u elements, %u exhausted, %u with a tied minimum, %u judged, %u with a sign off the ML bits\n",
              tally.elements, tally.exhausted, tally.ties, tally.judged, tally.wrong);
  if (!tally.judged) bench.fail("no element could be judged against the exhaustive minimum");
  return bench.errors();
}

// one 64-QAM layer whose center lies past symbol 7 at the imaginary part
int test_weak_center_directed(Bench& bench) {
  const Options& opt = bench.options();
  const int tenant = 0;
  if (!bench.reduced()) {
    bench.fail("the directed weak-layer case needs the front-end stream of the reduced build");
    return bench.errors();
  }
  bench.configure(tenant, 1, 32, 64, 8, 0xFFFFF);
  bench.set_enables(1u << tenant);
  bench.keep_outputs(true);
  bench.axil_settle();

  JobSpec spec = base_spec(opt);
  spec.desc.elems = 1;
  spec.desc.group = 8;
  spec.desc.layers = 1;
  spec.desc.qam = qam_field({64}, 1);
  spec.desc.nvar = kDirectedNvar;
  spec.desc.list = 16;
  spec.desc.sparse = 16;
  spec.desc.budget = kBudgetUnlimited;
  Job& job = bench.add_job(tenant, spec);
  if (job.frontend_beats.size() != 3) {
    bench.fail("the directed job has " + std::to_string(job.frontend_beats.size()) + " front-end beats, expected 3");
    return bench.errors();
  }
  job.frontend_beats[0] = Words8{0, kDirectedNvar};
  job.frontend_beats[1] = Words8{pair(kDirectedDiagonal, 0)};
  job.frontend_beats[2] = Words8{pair(kDirectedVector[0], kDirectedVector[1])};
  finish(bench, "weak center, directed");
  expect_whole(bench, job, "directed weak-layer job");
  if (job.outputs.size() != 1 || job.outputs[0].bytes.size() < 6) {
    bench.fail("no whole element out of the directed job");
    return bench.errors();
  }

  const Minimum best = exhaustive_minimum(element_record(bench, job, 0));
  int bits = 0;
  for (size_t bit = 0; bit < best.bits.size(); ++bit) bits |= best.bits[bit] << bit;
  if (best.metric != kDirectedMetric || bits != kDirectedBits || !best.unique) {
    bench.fail("exhaustive minimum " + std::to_string(best.metric) + " with bits " + std::to_string(bits) +
               ", expected 23914 with bits 0x3d");
  }
  const ElementOut& out = job.outputs[0];
  std::string bytes;
  for (size_t bit = 0; bit < 6; ++bit) bytes += " " + std::to_string(int(int8_t(out.bytes[bit])));
  std::printf("directed weak center: bytes%s, TUSER 0x%x\n", bytes.c_str(), out.user);
  if (out.user & kExhaustedBit) bench.fail("the directed element is flagged as exhausted");
  Judged tally;
  judge_signs(bench, job, tally);
  if (int8_t(out.bytes[5]) > 0) bench.fail("byte 5 is positive against the ML bit 1 of b5");
  return bench.errors();
}

}  // namespace

void add_weak_layer_tests(std::map<std::string, std::function<int(Bench&)>>& tests) {
  tests["weak_layer"] = test_weak_layer;
  tests["weak_center_directed"] = test_weak_center_directed;
}

}  // namespace tb
