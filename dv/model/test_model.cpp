#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "spt_job_model.h"
#include "spt_model.h"
#include "spt_model_dpi.h"

using namespace spt;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// all checks of one group count as one test, with the first failure reported
class Group {
 public:
  explicit Group(std::string name) : name_(std::move(name)) {}
  ~Group() { check(errors_ == 0, name_ + (errors_ ? " (" + std::to_string(errors_) + " errors, first: " + first_ + ")" : "")); }
  void expect(bool condition, const std::string& what) {
    if (condition) return;
    if (errors_++ == 0) first_ = what;
  }

 private:
  std::string name_;
  std::string first_;
  int errors_ = 0;
};

constexpr uint64_t kSeedArithmetic = 0x5eed0001;
constexpr uint64_t kSeedQrd = 0x5eed0002;
constexpr uint64_t kSeedBrute = 0x5eed0003;
constexpr uint64_t kSeedBudget = 0x5eed0004;
constexpr uint64_t kSeedPacking = 0x5eed0005;
constexpr uint64_t kSeedJobs = 0x5eed0006;
constexpr uint64_t kSeedApri = 0x5eed0007;
constexpr uint64_t kSeedWeak = 0x5eed0008;

using Rng = std::mt19937_64;

int16_t code(double value) {
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, std::round(value))));
}

// random element stimulus

struct Stimulus {
  int layers = 1;
  std::array<int, kMaxLayers> qam{};
  Channel h{};
  Received y{};
  uint32_t nvar = 1;
};

int amplitude_of(int qam, Rng& rng) {
  const int amax = qam_amax(qam);
  std::uniform_int_distribution<int> pick(0, amax);
  return 2 * pick(rng) - amax;
}

// transmitted symbols, noise and received codes over the channel already in s
void draw_received(Rng& rng, std::normal_distribution<double>& normal, Stimulus& s, double snr_db) {
  const double unit = 2048.0;
  std::array<std::complex<double>, kMaxLayers> x{};
  for (int j = 0; j < s.layers; ++j) {
    const double scale = qam_scale(s.qam[j]) / 65536.0;
    x[j] = std::complex<double>(amplitude_of(s.qam[j], rng) * scale, amplitude_of(s.qam[j], rng) * scale);
  }
  const double sigma2 = std::pow(10.0, -snr_db / 10.0);
  const double noise = std::sqrt(sigma2);
  for (int i = 0; i < kPorts; ++i) {
    std::complex<double> sum = 0.0;
    for (int j = 0; j < s.layers; ++j) sum += std::complex<double>(double(s.h[i][j].re), double(s.h[i][j].im)) * x[j];
    sum += std::complex<double>(normal(rng), normal(rng)) * noise * unit;
    s.y[i] = Cplx{code(sum.real()), code(sum.imag())};
  }
  s.nvar = static_cast<uint32_t>(std::max(1.0, std::round(sigma2 * unit * unit)));
}

Stimulus stimulus(Rng& rng, int layers, const std::array<int, kMaxLayers>& qam, double snr_db, int active_rows,
                  double channel_scale = 1.0) {
  Stimulus s;
  s.layers = layers;
  s.qam = qam;
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  const double unit = 2048.0;
  for (int i = 0; i < active_rows; ++i) {
    for (int j = 0; j < layers; ++j) {
      s.h[i][j] = Cplx{code(normal(rng) * unit * channel_scale), code(normal(rng) * unit * channel_scale)};
    }
  }
  draw_received(rng, normal, s, snr_db);
  return s;
}

Descriptor descriptor_of(const Stimulus& s, uint32_t list, uint32_t sparse, uint32_t budget) {
  Descriptor desc;
  desc.elems = 1;
  desc.group = 96;
  desc.layers = static_cast<uint32_t>(s.layers);
  desc.qam = s.qam;
  desc.nvar = s.nvar;
  desc.list = list;
  desc.sparse = sparse;
  desc.budget = budget;
  return desc;
}

LoadRecord record_of(const Stimulus& s, const JobConst& job) {
  const QrdResult qr = qrd_group(s.h, s.layers, job.sigma);
  LoadRecord load;
  load.slot = slot_record(job, 0, qr);
  load.ybar = rotate(qr, s.y);
  return load;
}

// independent reading of the tree metric

int64_t ref_round(int64_t x, int k) { return (x + (int64_t(1) << (k - 1))) >> k; }

uint64_t ref_increment(int64_t b, const LayerConst& lc, int s) {
  int64_t v = ref_round(b * b - 2 * b * lc.rd * s, 6) + lc.e * s * s + lc.g;
  if (v < 0) v = 0;
  return std::min<uint64_t>(static_cast<uint64_t>(v), kMetricMax);
}

int64_t ref_residual(const LoadRecord& rec, int k, bool imag, const std::vector<int>& sr, const std::vector<int>& si) {
  int64_t b = imag ? rec.ybar[k].im : rec.ybar[k].re;
  for (int m = k + 1; m < rec.slot.layers; ++m) {
    const Cplx& rs = rec.slot.rs[k][m];
    if (imag)
      b -= rs.im * sr[m] + rs.re * si[m];
    else
      b -= rs.re * sr[m] - rs.im * si[m];
  }
  const int64_t limit = int64_t(1) << 25;
  return std::max(-limit, std::min(limit - 1, b));
}

// bits of one real dimension from the 38.211 amplitude formula
int ref_amplitude(const std::vector<int>& bits) {
  const int depth = static_cast<int>(bits.size());
  int inner = 1;
  for (int i = depth - 1; i >= 1; --i) inner = (1 << (depth - i)) - (1 - 2 * bits[i]) * inner;
  return (1 - 2 * bits[0]) * inner;
}

struct Brute {
  uint64_t ml = 0;
  std::vector<int> ml_bits;
  bool ml_unique = true;
  std::vector<uint64_t> lambda;
};

// exhaustive enumeration over every symbol vector; lambda is taken against the given ml bits
Brute brute(const LoadRecord& rec, const std::vector<int>& reference) {
  const SlotRecord& slot = rec.slot;
  const int n = slot.layers;
  std::vector<int> inverse(n);
  for (int k = 0; k < n; ++k) inverse[slot.perm[k]] = k;

  Brute out;
  out.ml = ~uint64_t(0);
  out.lambda.assign(reference.size(), ~uint64_t(0));
  std::vector<int> sr(n), si(n), bits;
  std::function<void(int, uint64_t)> walk = [&](int d, uint64_t pd) {
    if (d == 2 * n) {
      bits.clear();
      for (int l = 0; l < n; ++l) {
        const int k = inverse[l];
        const int qam = slot.qam[l];
        for (int j = 0; j < qam_bits(qam); ++j) bits.push_back(label(qam, j >> 1, (j & 1) ? si[k] : sr[k]));
      }
      if (pd < out.ml) {
        out.ml = pd;
        out.ml_bits = bits;
        out.ml_unique = true;
      } else if (pd == out.ml) {
        out.ml_unique = false;
      }
      for (size_t b = 0; b < reference.size(); ++b) {
        if (bits[b] != reference[b]) out.lambda[b] = std::min(out.lambda[b], pd);
      }
      return;
    }
    const int k = n - 1 - d / 2;
    const bool imag = d & 1;
    const int64_t b = ref_residual(rec, k, imag, sr, si);
    const int amax = qam_amax(slot.qam[slot.perm[k]]);
    for (int s = -amax; s <= amax; s += 2) {
      (imag ? si : sr)[k] = s;
      walk(d + 1, std::min(kMetricMax, pd + ref_increment(b, slot.lc[k], s)));
    }
  };
  walk(0, 0);
  return out;
}

int ref_llr(const Brute& ref, const std::vector<int>& ml_bits, size_t b, const SlotRecord& slot) {
  uint64_t delta = ref.lambda[b] == ~uint64_t(0) ? slot.clip_radius : ref.lambda[b] - ref.ml;
  delta = std::min(delta, slot.clip_radius);
  const __int128 scaled = (static_cast<__int128>(delta) * slot.inv_mant + (__int128(1) << (slot.inv_shift + 15))) >>
                          (slot.inv_shift + 16);
  const int magnitude = static_cast<int>(std::min<__int128>(slot.clip, scaled));
  return ml_bits[b] ? -magnitude : magnitude;
}

std::array<int, kMaxLayers> random_qams(Rng& rng, int layers, int max_bits) {
  std::array<int, kMaxLayers> qam{};
  for (;;) {
    int total = 0;
    for (int l = 0; l < layers; ++l) {
      qam[l] = static_cast<int>(rng() % 4);
      total += qam_bits(qam[l]);
    }
    if (total <= max_bits) return qam;
  }
}

// tests

void test_arithmetic() {
  Group g("arithmetic helpers");
  Rng rng(kSeedArithmetic);
  g.expect(rnd(3, 1) == 2 && rnd(-3, 1) == -1 && rnd(5, 2) == 1 && rnd(6, 2) == 2 && rnd(-6, 2) == -1, "rnd");
  g.expect(sat(1 << 23, 24) == (1 << 23) - 1 && sat(-(1 << 23) - 5, 24) == -(1 << 23) && sat(17, 24) == 17, "sat");
  g.expect(usat(-4, 36) == 0 && usat(int64_t(1) << 40, 36) == int64_t(kMetricMax), "usat");
  g.expect(bitlen(1) == 1 && bitlen(2) == 2 && bitlen(255) == 8 && bitlen(256) == 9, "bitlen");
  for (int i = 0; i < 20000; ++i) {
    const uint64_t x = rng() >> (8 + rng() % 56);
    const uint64_t r = isqrt(x);
    const unsigned __int128 lo = static_cast<unsigned __int128>(r) * r;
    const unsigned __int128 hi = static_cast<unsigned __int128>(r + 1) * (r + 1);
    g.expect(lo <= x && x < hi, "isqrt " + std::to_string(x));
  }
  for (uint64_t x = 0; x < 5000; ++x) g.expect(isqrt(x) * isqrt(x) <= x && (isqrt(x) + 1) * (isqrt(x) + 1) > x, "isqrt small");
}

void test_labels() {
  Group g("bit labels against the 38.211 amplitude formula");
  for (int qam = 0; qam < 4; ++qam) {
    const int depth = qam_bits(qam) / 2;
    std::vector<bool> seen(qam_amax(qam) + 1);
    for (int pattern = 0; pattern < (1 << depth); ++pattern) {
      std::vector<int> bits(depth);
      for (int i = 0; i < depth; ++i) bits[i] = (pattern >> (depth - 1 - i)) & 1;
      const int s = ref_amplitude(bits);
      g.expect(std::abs(s) <= qam_amax(qam) && (s & 1), "amplitude range");
      seen[(s + qam_amax(qam)) / 2] = true;
      for (int i = 0; i < depth; ++i) g.expect(label(qam, i, s) == bits[i], "label qam " + std::to_string(qam));
    }
    for (bool hit : seen) g.expect(hit, "every amplitude labelled");
  }
}

void test_job_constants() {
  Group g("descriptor validation and per-job constants");
  Descriptor ok;
  ok.elems = 100;
  ok.group = 32;
  ok.layers = 4;
  ok.nvar = 41943;
  ok.list = 8;
  ok.sparse = 14;
  ok.budget = 128;
  g.expect(job_constants(ok, 64, 8, 0xfffff).fault == kFaultNone, "good descriptor");

  auto fault_of = [&](std::function<void(Descriptor&)> change, uint32_t cap = 0xfffff) {
    Descriptor d = ok;
    change(d);
    return job_constants(d, 64, 8, cap).fault;
  };
  g.expect(fault_of([](Descriptor& d) { d.elems = 0; }) == 1, "code 1");
  g.expect(fault_of([](Descriptor& d) { d.layers = 0; }) == 2, "code 2 zero");
  g.expect(fault_of([](Descriptor& d) { d.layers = 9; }) == 2, "code 2 nine");
  g.expect(fault_of([](Descriptor& d) { d.group = 31; }) == 3, "code 3");
  g.expect(fault_of([](Descriptor& d) { d.layers = 8; d.group = 95; d.budget = 200; }) == 3, "code 3 at 8 layers");
  g.expect(fault_of([](Descriptor& d) { d.layers = 8; d.group = 96; d.budget = 200; }) == 0, "gmin at 8 layers");
  g.expect(fault_of([](Descriptor& d) { d.nvar = 0; }) == 4, "code 4");
  g.expect(fault_of([](Descriptor& d) { d.list = 0; }) == 5, "code 5 zero");
  g.expect(fault_of([](Descriptor& d) { d.list = 17; }) == 5, "code 5 seventeen");
  g.expect(fault_of([](Descriptor& d) { d.sparse = 17; }) == 6, "code 6");
  g.expect(fault_of([](Descriptor& d) { d.budget = 7; }) == 7, "code 7 at 2n-1");
  g.expect(fault_of([](Descriptor& d) { d.budget = 8; }) == 0, "budget 2n legal");
  g.expect(fault_of([](Descriptor&) {}, 7) == 7, "code 7 from the cap");
  g.expect(fault_of([](Descriptor& d) { d.elems = 0; d.nvar = 0; d.list = 0; }) == 1, "first row wins");
  g.expect(fault_of([](Descriptor& d) { d.group = 0; d.sparse = 20; }) == 3, "group before sparse");
  g.expect(job_constants(ok, 64, 8, 100).budget_eff == 100 && job_constants(ok, 64, 8, 500).budget_eff == 128,
           "effective budget");

  Rng rng(kSeedArithmetic + 1);
  for (int i = 0; i < 5000; ++i) {
    Descriptor d = ok;
    d.nvar = static_cast<uint32_t>(1 + rng() % ((1u << 28) - 1));
    if (i < 28) d.nvar = 1u << i;
    const int clip = 1 + static_cast<int>(rng() % 127);
    const int thr = static_cast<int>(rng() % 128);
    const JobConst job = job_constants(d, clip, thr, 0xfffff);
    const uint64_t v = d.nvar;
    g.expect(job.sigma * job.sigma <= 256 * v && (job.sigma + 1) * (job.sigma + 1) > 256 * v, "sigma");
    int t = 0;
    while ((uint64_t(1) << t) <= v) ++t;
    g.expect(job.inv_shift == t, "inv_shift");
    const unsigned __int128 exact = (static_cast<unsigned __int128>(1) << (t + 16)) / v;
    g.expect(job.inv_mant == std::min<unsigned __int128>(exact, (1u << 17) - 1), "inv_mant");
    g.expect(job.inv_mant < (1u << 17), "inv_mant fits 17 bits");
    g.expect(job.clip_radius == uint64_t(clip) * v && job.thr_radius == uint64_t(thr) * v, "radii");
    SlotRecord slot;
    slot.clip = clip;
    slot.inv_mant = job.inv_mant;
    slot.inv_shift = job.inv_shift;
    g.expect(llr_magnitude(job.clip_radius, slot) == uint64_t(clip), "clip radius maps to the clip");
    g.expect(llr_magnitude(0, slot) == 0, "zero delta");
  }
}

void test_load_beats() {
  Group g("load word and beat counts against the package tables");
  const int words[9] = {0, 3, 4, 5, 6, 7, 9, 12, 13};
  const int beats[9] = {0, 2, 2, 3, 3, 4, 5, 6, 7};
  for (int n = 1; n <= 8; ++n) g.expect(load_words(n) == words[n], "load_words " + std::to_string(n));
  for (int n = 1; n <= 8; ++n) g.expect(load_beats(n) == beats[n], "load_beats " + std::to_string(n));
  const int gmin[9] = {0, 8, 16, 24, 32, 48, 64, 80, 96};
  for (int n = 1; n <= 8; ++n) g.expect(min_group(n) == gmin[n], "min_group");

  // flagged elements: one a-priori word up to 4 layers, two above
  const int flagged_words[9] = {0, 4, 5, 6, 7, 9, 11, 14, 15};
  const int flagged_beats[9] = {0, 2, 3, 3, 4, 5, 6, 7, 8};
  for (int n = 1; n <= 8; ++n) {
    g.expect(elem_load_words(n, false) == words[n] && elem_load_beats(n, false) == beats[n], "unflagged length");
    g.expect(elem_load_words(n, true) == flagged_words[n], "elem_load_words " + std::to_string(n));
    g.expect(elem_load_beats(n, true) == flagged_beats[n], "elem_load_beats " + std::to_string(n));
  }
  g.expect(elem_load_words(8, true) == kMaxElemLoadWords, "longest record");
}

bool bit_of(const Word& word, int bit) { return (word[bit / 32] >> (bit % 32)) & 1; }

int ones(const Word& word) {
  int count = 0;
  for (uint32_t w : word) count += __builtin_popcount(w);
  return count;
}

void test_packing() {
  {
    Group g("load header field placement");
    LoadRecord rec;
    rec.slot.list = 0;
    rec.slot.clip = 0;
    rec.slot.layers = 1;
    rec.tenant = 3;
    std::vector<Word> beats = pack_load(rec);
    g.expect(ones(beats[0]) == 3 && bit_of(beats[0], 246) && bit_of(beats[0], 245) && bit_of(beats[0], 171),
             "tenant at [246:245], layers at [174:171]");
    rec = LoadRecord{};
    rec.slot.list = 0;
    rec.slot.clip = 0;
    rec.slot.layers = 0;
    rec.elem_tag = 0x80;
    rec.index = 1;
    rec.last_of_job = true;
    rec.rob = 0x80;
    beats = pack_load(rec);
    g.expect(ones(beats[0]) == 4 && bit_of(beats[0], 244) && bit_of(beats[0], 221) && bit_of(beats[0], 220) &&
                 bit_of(beats[0], 219),
             "tag, index, last_of_job and rob");
    rec = LoadRecord{};
    rec.slot.list = 0;
    rec.slot.clip = 0;
    rec.slot.layers = 0;
    rec.slot.tag = 1;
    rec.slot.inv_shift = 16;
    rec.slot.clip_radius = uint64_t(1) << 35;
    rec.slot.qam[7] = 2;
    rec.slot.perm[1] = 4;
    rec.slot.nvar = uint64_t(1) << 27;
    beats = pack_load(rec);
    g.expect(ones(beats[0]) == 6 && bit_of(beats[0], 175) && bit_of(beats[0], 4) && bit_of(beats[0], 93) &&
                 bit_of(beats[0], 170) && bit_of(beats[0], 136) && bit_of(beats[0], 210),
             "job tag at 175, inv_shift [4:0], clip_radius [93:58], qam[7] [170:169], perm[1] [136:134], "
             "nvar [210:183]");
    rec = LoadRecord{};
    rec.slot.list = 0;
    rec.slot.clip = 0;
    rec.slot.layers = 0;
    rec.slot.apri = true;
    beats = pack_load(rec);
    g.expect(ones(beats[0]) == 1 && bit_of(beats[0], 211), "apri at 211");
    rec = LoadRecord{};
    rec.slot.list = 0;
    rec.slot.clip = 0;
    rec.slot.layers = 5;
    rec.slot.apri = true;
    rec.apri[0] = 1;
    rec.apri[8 * 3 + 7] = -128;
    rec.apri[8 * 4 + 1] = -1;
    rec.apri[63] = 64;
    beats = pack_load(rec);
    g.expect(beats.size() == 9 && ones(beats[7]) == 2 && bit_of(beats[7], 0) && bit_of(beats[7], 255) &&
                 ones(beats[8]) == 9 && bit_of(beats[8], 8) && bit_of(beats[8], 15) && bit_of(beats[8], 254),
             "five-layer flagged record: a-priori words 7 and 8, byte 8l + j at [64l + 8j + 7 : 64l + 8j]");
    rec.slot.layers = 4;
    beats = pack_load(rec);
    g.expect(beats.size() == 7 && ones(beats[6]) == 2 && bit_of(beats[6], 255),
             "four-layer flagged record carries one a-priori word");
    rec = LoadRecord{};
    rec.slot.list = 0;
    rec.slot.clip = 0;
    rec.slot.layers = 3;
    rec.slot.lc[1].rd = 1 << 23;
    rec.slot.lc[0].csx = 1;
    rec.slot.lc[2].e = int64_t(1) << 35;
    rec.slot.rs[1][2].re = 1;
    rec.slot.rs[0][2].im = -1;
    rec.ybar[2].re = 1 << 23;
    beats = pack_load(rec);
    g.expect(beats.size() == 5, "three-layer record is five words");
    g.expect(ones(beats[1]) == 2 && bit_of(beats[1], 247) && bit_of(beats[1], 0), "constants of layers 0 and 1");
    g.expect(ones(beats[2]) == 1 && bit_of(beats[2], 95), "e of layer 2");
    g.expect(ones(beats[3]) == 25 && bit_of(beats[3], 96) && bit_of(beats[3], 72) && bit_of(beats[3], 95) &&
                 !bit_of(beats[3], 71),
             "rs entries 1 (im, negative) and 2 (re)");
    g.expect(ones(beats[4]) == 1 && bit_of(beats[4], 96 + 23), "vector entry 2");
  }

  Group g("load record pack and parse round trip");
  Rng rng(kSeedPacking);
  auto bits = [&](int width) { return static_cast<int64_t>(rng() & ((uint64_t(1) << width) - 1)); };
  auto sbits = [&](int width) { return bits(width) - (int64_t(1) << (width - 1)); };
  for (int i = 0; i < 2000; ++i) {
    LoadRecord rec;
    rec.tenant = static_cast<int>(bits(2));
    rec.elem_tag = static_cast<int>(bits(8));
    rec.index = static_cast<int>(bits(16));
    rec.last_of_job = bits(1);
    rec.rob = static_cast<int>(bits(8));
    SlotRecord& s = rec.slot;
    s.layers = 1 + static_cast<int>(rng() % 8);
    s.apri = bits(1);
    s.nvar = static_cast<uint64_t>(bits(28));
    s.tag = static_cast<int>(bits(8));
    for (int l = 0; l < 8; ++l) {
      s.qam[l] = static_cast<int>(bits(2));
      s.perm[l] = static_cast<int>(bits(3));
    }
    s.list = static_cast<int>(bits(5));
    s.sparse = static_cast<int>(bits(5));
    s.budget = static_cast<uint32_t>(bits(20));
    s.clip = static_cast<int>(bits(7));
    s.clip_radius = static_cast<uint64_t>(bits(36));
    s.thr_radius = static_cast<uint64_t>(bits(36));
    s.inv_mant = static_cast<uint64_t>(bits(17));
    s.inv_shift = static_cast<int>(bits(5));
    for (int k = 0; k < s.layers; ++k) {
      s.lc[k] = LayerConst{bits(24), bits(36), bits(36), bits(19), bits(5)};
      rec.ybar[k] = Cplx{sbits(24), sbits(24)};
      for (int m = k + 1; m < s.layers; ++m) s.rs[k][m] = Cplx{sbits(24), sbits(24)};
    }
    if (s.apri) {
      for (int i = 0; i < 32 * apri_words(s.layers, true); ++i) rec.apri[i] = static_cast<int8_t>(bits(8));
    }
    const std::vector<Word> beats = pack_load(rec);
    g.expect(static_cast<int>(beats.size()) == elem_load_words(s.layers, s.apri), "word count");
    const LoadRecord back = parse_load(beats);
    bool same = back.slot.apri == s.apri && back.slot.nvar == s.nvar && back.apri == rec.apri &&
                back.tenant == rec.tenant && back.elem_tag == rec.elem_tag && back.index == rec.index &&
                back.last_of_job == rec.last_of_job && back.rob == rec.rob && back.slot.layers == s.layers &&
                back.slot.tag == s.tag && back.slot.qam == s.qam && back.slot.perm == s.perm &&
                back.slot.list == s.list && back.slot.sparse == s.sparse && back.slot.budget == s.budget &&
                back.slot.clip == s.clip && back.slot.clip_radius == s.clip_radius &&
                back.slot.thr_radius == s.thr_radius && back.slot.inv_mant == s.inv_mant &&
                back.slot.inv_shift == s.inv_shift;
    for (int k = 0; k < s.layers; ++k) {
      same = same && back.slot.lc[k].rd == s.lc[k].rd && back.slot.lc[k].e == s.lc[k].e &&
             back.slot.lc[k].g == s.lc[k].g && back.slot.lc[k].csm == s.lc[k].csm &&
             back.slot.lc[k].csx == s.lc[k].csx && back.ybar[k].re == rec.ybar[k].re &&
             back.ybar[k].im == rec.ybar[k].im;
      for (int m = k + 1; m < s.layers; ++m)
        same = same && back.slot.rs[k][m].re == s.rs[k][m].re && back.slot.rs[k][m].im == s.rs[k][m].im;
    }
    g.expect(same, "round trip");
    g.expect(beats[0][7] >> 23 == 0, "header above bit 246 clear");
    const std::vector<Word> slot_words = pack_slot(s);
    for (size_t b = 1; b < slot_words.size(); ++b) g.expect(slot_words[b] == beats[b], "slot record words");
  }
}

// csm 2^csx brackets rd 2^26 / e from below, normalized to 19 bits unless the exponent caps
bool center_scale_fits(const LayerConst& lc) {
  const double mantissa_max = 524287.0;
  if (lc.csm < 0 || lc.csm > mantissa_max || lc.csx < 0 || lc.csx > 17) return false;
  if (lc.e == 0) return lc.csm == mantissa_max && lc.csx == 17;
  const double q = std::floor(std::ldexp(double(lc.rd), 26) / double(lc.e));
  const double low = std::ldexp(double(lc.csm), int(lc.csx));
  const double high = std::ldexp(double(lc.csm + 1), int(lc.csx));
  if (lc.csx == 17 && lc.csm == mantissa_max) return q >= low;
  if (lc.csx > 0 && lc.csm < 262144.0) return false;
  return q >= low && q < high;
}

void test_qrd() {
  Group g("sorted regularized QR against double precision");
  Rng rng(kSeedQrd);
  for (int trial = 0; trial < 300; ++trial) {
    const int n = 1 + trial % 8;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 64);
    Stimulus s = stimulus(rng, n, qam, 5.0 + trial % 20, trial % 3 == 0 ? 8 : 64);
    const bool duplicate = trial % 10 == 9 && n >= 2;
    if (duplicate) {
      for (int i = 0; i < kPorts; ++i) s.h[i][1] = s.h[i][0];
    }
    const uint64_t sigma = isqrt(uint64_t(s.nvar) * 256);
    const QrdResult qr = qrd_group(s.h, n, sigma);

    // augmented columns in double, f4
    std::vector<std::vector<std::complex<double>>> a(n, std::vector<std::complex<double>>(kQrdRows));
    std::vector<double> norm0(n);
    for (int j = 0; j < n; ++j) {
      for (int i = 0; i < kPorts; ++i) a[j][i] = std::complex<double>(16.0 * s.h[i][j].re, 16.0 * s.h[i][j].im);
      a[j][kPorts + j] = double(sigma);
      for (int i = 0; i < kQrdRows; ++i) norm0[j] += std::norm(a[j][i]);
    }
    int first = 0;
    for (int j = 1; j < n; ++j) {
      if (norm0[j] < norm0[first]) first = j;
    }
    g.expect(qr.perm[0] == first, "first pick is the least norm");
    std::vector<bool> used(n);
    for (int k = 0; k < n; ++k) {
      g.expect(qr.perm[k] >= 0 && qr.perm[k] < n && !used[qr.perm[k]], "perm is a permutation");
      used[qr.perm[k]] = true;
    }

    // double mgs in the model's order
    std::vector<std::vector<std::complex<double>>> res = a;
    double scale = 0;
    for (int j = 0; j < n; ++j) scale = std::max(scale, std::sqrt(norm0[j]));
    for (int k = 0; k < n; ++k) {
      const int p = qr.perm[k];
      double nrm = 0;
      for (int i = 0; i < kQrdRows; ++i) nrm += std::norm(res[p][i]);
      const double r = std::sqrt(nrm);
      g.expect((duplicate || std::abs(qr.r[k][k].re - r) <= 4.0 + 2e-4 * scale) && qr.r[k][k].im == 0 &&
                   qr.r[k][k].re > 0,
               "diagonal");
      std::vector<std::complex<double>> q(kQrdRows);
      for (int i = 0; i < kQrdRows; ++i) {
        q[i] = res[p][i] / r;
        const double got_re = qr.q[k][i].re / 32768.0;
        const double got_im = qr.q[k][i].im / 32768.0;
        g.expect(duplicate || (std::abs(got_re - q[i].real()) < 2e-3 && std::abs(got_im - q[i].imag()) < 2e-3),
                 "q column");
      }
      for (int m = k + 1; m < n; ++m) {
        const int j = qr.perm[m];
        std::complex<double> x = 0;
        for (int i = 0; i < kQrdRows; ++i) x += std::conj(q[i]) * res[j][i];
        const double off_error = std::max(std::abs(qr.r[k][m].re - x.real()), std::abs(qr.r[k][m].im - x.imag()));
        g.expect(duplicate || off_error <= 4.0 + 2e-4 * scale, "off-diagonal");
        for (int i = 0; i < kQrdRows; ++i) res[j][i] -= x * q[i];
      }
    }
    // backward error: q r reproduces the permuted augmented matrix
    for (int m = 0; m < n; ++m) {
      for (int i = 0; i < kQrdRows; ++i) {
        std::complex<double> sum = 0;
        for (int k = 0; k <= m; ++k)
          sum += std::complex<double>(qr.q[k][i].re, qr.q[k][i].im) * std::complex<double>(qr.r[k][m].re, qr.r[k][m].im);
        sum /= 32768.0;
        g.expect(std::abs(sum - a[qr.perm[m]][i]) <= 16.0 * n + 1e-4 * scale, "q r reproduces the matrix");
      }
    }
    if (duplicate && (qr.perm[0] <= 1) && (qr.perm[1] <= 1))
      g.expect(std::abs(double(qr.r[1][1].re) - std::sqrt(2.0) * sigma) < 0.05 * sigma + 8,
               "identical columns leave the regularization");

    // rotation
    const std::array<Cplx, kMaxLayers> ybar = rotate(qr, s.y);
    for (int k = 0; k < n; ++k) {
      std::complex<double> z = 0;
      for (int i = 0; i < kPorts; ++i)
        z += std::conj(std::complex<double>(qr.q[k][i].re, qr.q[k][i].im)) * std::complex<double>(s.y[i].re, s.y[i].im);
      z *= 16.0 / 32768.0;
      g.expect(std::abs(ybar[k].re - z.real()) <= 1.0 && std::abs(ybar[k].im - z.imag()) <= 1.0, "rotation");
    }

    // level constants
    JobConst job = job_constants(descriptor_of(s, 4, 4, 1000), 64, 8, 0xfffff);
    const SlotRecord slot = slot_record(job, 0, qr);
    for (int k = 0; k < n; ++k) {
      const int qk = qam[qr.perm[k]];
      const double ck = qam_scale(qk) / 65536.0;
      const double rd = qr.r[k][k].re * ck;
      g.expect(std::abs(slot.lc[k].rd - rd) <= 1.0, "rd");
      const double sc2 = double(s.nvar) * qam_energy(qk) / 16384.0;
      const double e = std::max(0.0, rd * rd / 64.0 - sc2);
      g.expect(std::abs(slot.lc[k].e - e) <= 2.0 + 1e-6 * e + std::abs(rd) / 16.0, "e");
      g.expect(std::abs(slot.lc[k].g - sc2 * qam_amax(qk) * qam_amax(qk)) <= qam_amax(qk) * qam_amax(qk), "g");
      g.expect(center_scale_fits(slot.lc[k]), "center scale");
      for (int m = k + 1; m < n; ++m) {
        const double cm = qam_scale(qam[qr.perm[m]]) / 65536.0;
        g.expect(std::abs(slot.rs[k][m].re - qr.r[k][m].re * cm) <= 0.5 + 1e-9 &&
                     std::abs(slot.rs[k][m].im - qr.r[k][m].im * cm) <= 0.5 + 1e-9,
                 "rs");
      }
    }
  }
}

void test_tree_arithmetic() {
  Group g("residual and increment against an independent reading");
  Rng rng(kSeedBrute + 7);
  for (int trial = 0; trial < 200; ++trial) {
    const int n = 1 + trial % 8;
    Stimulus s = stimulus(rng, n, random_qams(rng, n, 64), 10.0, 64);
    const JobConst job = job_constants(descriptor_of(s, 4, 4, 1000), 64, 8, 0xfffff);
    const LoadRecord rec = record_of(s, job);
    std::array<int, kMaxLayers> sr{}, si{};
    std::vector<int> vr(n), vi(n);
    for (int k = 0; k < n; ++k) {
      const int amax = qam_amax(rec.slot.qam[rec.slot.perm[k]]);
      sr[k] = vr[k] = 2 * static_cast<int>(rng() % (amax + 1)) - amax;
      si[k] = vi[k] = 2 * static_cast<int>(rng() % (amax + 1)) - amax;
    }
    for (int k = 0; k < n; ++k) {
      for (int imag = 0; imag < 2; ++imag) {
        const int64_t b = residual(rec, k, imag, sr, si);
        g.expect(b == ref_residual(rec, k, imag, vr, vi), "residual");
        for (int sym = -15; sym <= 15; sym += 2) g.expect(increment(b, rec.slot.lc[k], sym) == ref_increment(b, rec.slot.lc[k], sym), "increment");
      }
    }
  }
}

struct Tally {
  int cases = 0;
  int llr_mismatch = 0;
};

void test_brute_force() {
  Rng rng(kSeedBrute);
  Tally tally;
  {
    Group g("search against brute force (unlimited budget, L = 16, K = 16)");
    for (int trial = 0; trial < 1000; ++trial) {
      const int n = 1 + trial % 4;
      const std::array<int, kMaxLayers> qam = random_qams(rng, n, trial % 4 == 0 ? 16 : 12);
      const int rows = trial % 2 ? 4 : (trial % 3 ? 64 : 2);
      const double snr = -4.0 + (trial % 17);
      Stimulus s = stimulus(rng, n, qam, snr, rows);
      if (trial % 50 == 7) s.y = Received{};
      if (trial % 50 == 8 && n >= 2) {
        for (int i = 0; i < kPorts; ++i) s.h[i][1] = s.h[i][0];
      }
      const int clip = trial % 5 == 0 ? 127 : (trial % 5 == 1 ? 6 : 64);
      const JobConst job = job_constants(descriptor_of(s, 16, 16, (1u << 20) - 1), clip, static_cast<int>(trial % 20), 0xfffff);
      const LoadRecord rec = record_of(s, job);
      const ElementResult got = search_element(rec);
      const Brute ref = brute(rec, got.ml_bits);
      ++tally.cases;
      g.expect(!got.exhausted, "not exhausted");
      g.expect(got.ml_metric == ref.ml, "ml metric equals the brute-force minimum");
      if (ref.ml_unique) g.expect(got.ml_bits == ref.ml_bits, "ml bits equal the brute-force argmin");
      bool all_equal = true;
      for (size_t b = 0; b < got.llr.size(); ++b) {
        const int want = ref_llr(ref, got.ml_bits, b, rec.slot);
        all_equal = all_equal && got.llr[b] == want;
        g.expect(std::abs(got.llr[b]) <= clip, "magnitude within the clip");
        g.expect(got.llr[b] == 0 || (got.llr[b] < 0) == (got.ml_bits[b] == 1), "sign is the ml bit");
      }
      if (!all_equal) ++tally.llr_mismatch;
      g.expect(all_equal, "llrs equal brute-force max-log (trial " + std::to_string(trial) + ")");
    }
  }
  std::printf("brute force: %d cases, %d with an llr mismatch\n", tally.cases, tally.llr_mismatch);

  Group g("search invariants at any L and K (unlimited budget)");
  for (int trial = 0; trial < 600; ++trial) {
    const int n = 1 + trial % 4;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 14);
    Stimulus s = stimulus(rng, n, qam, -3.0 + trial % 15, trial % 2 ? 4 : 64);
    const uint32_t list = 1 + static_cast<uint32_t>(rng() % 16);
    const uint32_t sparse = static_cast<uint32_t>(rng() % 17);
    const int clip = 1 + static_cast<int>(rng() % 127);
    const JobConst job = job_constants(descriptor_of(s, list, sparse, (1u << 20) - 1), clip, static_cast<int>(rng() % 40), 0xfffff);
    const LoadRecord rec = record_of(s, job);
    const ElementResult got = search_element(rec);
    const Brute ref = brute(rec, got.ml_bits);
    g.expect(!got.exhausted, "not exhausted");
    g.expect(got.ml_metric == ref.ml, "ml metric is minimal");
    for (size_t b = 0; b < got.llr.size(); ++b) {
      const int want = ref_llr(ref, got.ml_bits, b, rec.slot);
      g.expect(std::abs(got.llr[b]) >= std::abs(want), "magnitude never below the exact max-log");
      g.expect(std::abs(got.llr[b]) <= clip, "magnitude within the clip");
      g.expect(got.llr[b] == 0 || (got.llr[b] < 0) == (got.ml_bits[b] == 1), "sign is the ml bit");
    }
  }
}

// weak layers, where e[k] is small against rd[k]^2 and the center lies past the end symbols
void test_weak_layers() {
  Rng rng(kSeedWeak);
  struct Set {
    const char* name;
    int count;
  };
  int elements = 0;
  int flagged = 0;
  int misses = 0;
  auto judge = [&](Group& g, const LoadRecord& rec, const std::string& where) {
    const ElementResult got = search_element(rec);
    ++elements;
    if (got.exhausted) {
      ++flagged;
      return;
    }
    const Brute ref = brute(rec, got.ml_bits);
    const bool miss = got.ml_metric != ref.ml || (ref.ml_unique && got.ml_bits != ref.ml_bits);
    misses += miss;
    g.expect(!miss, "ml leaf equals the exhaustive minimum (" + where + ")");
  };

  {
    Group g("ml leaf on a weak Rayleigh channel: 2 layers of 64-QAM at 30 dB, channel scaled by 0.003");
    std::array<int, kMaxLayers> qam{};
    qam[0] = qam[1] = kQam64;
    for (int trial = 0; trial < 300; ++trial) {
      Stimulus s = stimulus(rng, 2, qam, 30.0, 64, 0.003);
      const JobConst job = job_constants(descriptor_of(s, 16, 16, (1u << 20) - 1), 64, 8, 0xfffff);
      judge(g, record_of(s, job), "element " + std::to_string(trial));
    }
  }
  {
    Group g("ml leaf on channel codes in -2 to 2: 2 layers of 16- and 64-QAM at 10 to 30 dB");
    std::uniform_int_distribution<int> small(-2, 2);
    for (int trial = 0; trial < 300; ++trial) {
      std::array<int, kMaxLayers> qam{};
      qam[0] = qam[1] = trial % 2 ? kQam64 : kQam16;
      const double snr = 10.0 + 5.0 * ((trial / 2) % 5);
      Stimulus s;
      s.layers = 2;
      s.qam = qam;
      for (int i = 0; i < kPorts; ++i) {
        for (int j = 0; j < 2; ++j) s.h[i][j] = Cplx{small(rng), small(rng)};
      }
      std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
      draw_received(rng, normal, s, snr);
      const JobConst job = job_constants(descriptor_of(s, 16, 16, (1u << 20) - 1), 64, 8, 0xfffff);
      judge(g, record_of(s, job), "element " + std::to_string(trial) + " at " + std::to_string(int(snr)) + " dB");
    }
  }
  {
    Group g("ml leaf of one weak 64-QAM layer: R[0][0] = 80, w = 4194, vector (-32, 32)");
    Descriptor desc;
    desc.elems = 1;
    desc.group = 8;
    desc.layers = 1;
    desc.qam[0] = kQam64;
    desc.nvar = 4194;
    desc.list = 16;
    desc.sparse = 16;
    desc.budget = (1u << 20) - 1;
    const JobConst job = job_constants(desc, 64, 8, 0xfffff);
    std::array<int, kMaxLayers> perm{};
    std::array<std::array<Cplx, kMaxLayers>, kMaxLayers> r{};
    r[0][0] = Cplx{80 * 16, 0};
    LoadRecord rec;
    rec.slot = slot_record(job, 0, perm, r, 4194);
    rec.ybar[0] = Cplx{-32 * 16, 32 * 16};
    const ElementResult got = search_element(rec);
    const Brute ref = brute(rec, got.ml_bits);
    int bits = 0;
    for (size_t b = 0; b < got.ml_bits.size(); ++b) bits |= got.ml_bits[b] << b;
    g.expect(rec.slot.lc[0].rd == 198 && rec.slot.lc[0].e == 214, "rd and e");
    g.expect(!got.exhausted && got.ml_metric == 23914 && ref.ml == 23914, "lambda_ML is 23,914");
    g.expect(bits == 0x3d && got.ml_bits == ref.ml_bits, "ml symbol -7 + 7j, bits 0x3d");
    // the counter-hypothesis of b4 and b5 lies 1,200 above lambda_ML, under half an LSB
    bool llrs = got.llr.size() == 6;
    for (size_t b = 0; llrs && b < got.llr.size(); ++b) llrs = got.llr[b] == ref_llr(ref, got.ml_bits, b, rec.slot);
    g.expect(llrs && got.llr[4] == 0 && got.llr[5] == 0, "bytes equal exhaustive max-log, byte 5 zero");
  }
  std::printf("weak layers: %d elements, %d flagged as exhausted, %d with the ml leaf missed\n", elements, flagged,
              misses);
}

void test_budget() {
  Group g("budget accounting: nodes within budget, exhausted exactly when cut");
  Rng rng(kSeedBudget);
  int cut_in_list = 0;
  int cut_in_rts = 0;
  for (int trial = 0; trial < 600; ++trial) {
    const int n = 1 + trial % 4;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 24);
    Stimulus s = stimulus(rng, n, qam, -2.0 + trial % 20, trial % 2 ? 4 : 64);
    const uint32_t list = 1 + static_cast<uint32_t>(rng() % 16);
    const uint32_t sparse = static_cast<uint32_t>(rng() % 17);
    Descriptor desc = descriptor_of(s, list, sparse, (1u << 20) - 1);
    const JobConst full_job = job_constants(desc, 64, 8, 0xfffff);
    const LoadRecord full_rec = record_of(s, full_job);
    const ElementResult full = search_element(full_rec);
    g.expect(!full.exhausted, "unlimited budget completes");

    ElementResult list_only;
    {
      LoadRecord rec = full_rec;
      rec.slot.sparse = 0;
      list_only = search_element(rec);
    }
    for (int pick = 0; pick < 6; ++pick) {
      uint32_t budget = 2 * n + static_cast<uint32_t>(rng() % (full.nodes + 4));
      if (pick == 0) budget = 2 * n;
      if (pick == 1) budget = full.nodes;
      if (pick == 2 && full.nodes > 1) budget = std::max<uint32_t>(2 * n, full.nodes - 1);
      LoadRecord rec = full_rec;
      rec.slot.budget = budget;
      const ElementResult got = search_element(rec);
      g.expect(got.nodes <= budget, "nodes within budget");
      if (full.nodes <= budget) {
        g.expect(!got.exhausted && got.nodes == full.nodes && got.llr == full.llr, "uncut search equals unlimited");
      } else {
        g.expect(got.exhausted && got.nodes == budget, "cut search is flagged and spends its budget");
        if (budget < list_only.nodes)
          ++cut_in_list;
        else
          ++cut_in_rts;
      }
      for (size_t b = 0; b < got.llr.size(); ++b) {
        g.expect(std::abs(got.llr[b]) <= rec.slot.clip, "clip under a cut");
        g.expect(got.llr[b] == 0 || (got.llr[b] < 0) == (got.ml_bits[b] == 1), "sign under a cut");
      }
    }
  }
  g.expect(cut_in_list > 50 && cut_in_rts > 50, "cuts seen in both phases");
  std::printf("budget: %d cuts in the list phase, %d in the repeated-tree search\n", cut_in_list, cut_in_rts);
}

void test_selection_order() {
  Group g("repeated-tree search order and cost at a fully clipped element");
  Rng rng(kSeedBrute + 11);
  std::array<int, kMaxLayers> qam{};
  for (int l = 0; l < 4; ++l) qam[l] = kQam64;
  for (int trial = 0; trial < 20; ++trial) {
    const Stimulus s = stimulus(rng, 4, qam, 30.0, 64);
    for (uint32_t k = 0; k <= 16; ++k) {
      const JobConst job = job_constants(descriptor_of(s, 8, k, 1000), 64, 8, 0xfffff);
      const ElementResult got = search_element(record_of(s, job));
      // every other leaf is beyond the clip radius, so a bit at depth d costs 2d + 1 nodes
      uint32_t want = 16;
      for (uint32_t i = 0; i < k; ++i) want += 2 * (i / 3) + 1;
      g.expect(got.nodes == want, "node count for K = " + std::to_string(k));
    }
  }
}

void test_child_order() {
  Group g("child order against hand-worked zigzags");
  // with csm = 2^18 and csx = 2 the center c is b / 16 exactly
  LayerConst lc;
  lc.csm = 1 << 18;
  lc.csx = 2;
  struct Case {
    int qam;
    int c;
    std::vector<int> order;
  };
  const std::vector<Case> cases = {
      {kQam16, 256, {1, 3, -1, -3}},
      {kQam16, 255, {1, -1, 3, -3}},
      {kQam16, 0, {1, -1, 3, -3}},
      {kQam16, -1, {-1, 1, -3, 3}},
      {kQam16, -256, {-1, 1, -3, 3}},
      {kQam16, -257, {-1, -3, 1, 3}},
      {kQam16, -512, {-1, -3, 1, 3}},
      {kQam16, 1280, {3, 1, -1, -3}},
      {kQam16, -5000, {-3, -1, 1, 3}},
      {kQpsk, 100, {1, -1}},
      {kQpsk, -100, {-1, 1}},
      {kQam64, 1024, {5, 3, 7, 1, -1, -3, -5, -7}},
      {kQam64, 1025, {5, 3, 7, 1, -1, -3, -5, -7}},
      {kQam64, 1280, {5, 7, 3, 1, -1, -3, -5, -7}},
      {kQam256, 3839, {15, 13, 11, 9, 7, 5, 3, 1, -1, -3, -5, -7, -9, -11, -13, -15}},
      {kQam256, -300, {-1, -3, 1, -5, 3, -7, 5, -9, 7, -11, 9, -13, 11, -15, 13, 15}},
  };
  for (const Case& test : cases) {
    const std::vector<int> got = child_order(16 * int64_t(test.c), lc, test.qam);
    g.expect(got == test.order, "order at c = " + std::to_string(test.c));
  }
  lc.rd = 1000;
  lc.e = 0;
  center_scale(lc);
  g.expect(lc.csm == (1 << 19) - 1 && lc.csx == 17, "zero e gives the largest scale");
  g.expect(child_order(-(int64_t(1) << 25), lc, kQam256).front() == -15, "saturated residual clamps to -A");
  g.expect(child_order(1, lc, kQam256).front() == 15 && child_order(-1, lc, kQam256).front() == -15,
           "largest scale puts any nonzero residual past the end symbol");
  g.expect(child_order(0, lc, kQam256) == std::vector<int>{1, -1, 3, -3, 5, -5, 7, -7, 9, -9, 11, -11, 13, -13, 15, -15},
           "largest scale at a zero residual");

  // a weak layer: rd = 198, e = 214, q = 62,092,... and the center near symbol 7.4 at b = 512
  lc.rd = 198;
  lc.e = 214;
  center_scale(lc);
  const int64_t q = (int64_t(198) << 26) / 214;
  g.expect(lc.csx == 7 && lc.csm == q / 128, "weak layer exponent and mantissa");
  g.expect(child_order(512, lc, kQam64) == std::vector<int>{7, 5, 3, 1, -1, -3, -5, -7}, "weak layer center past 7");
  g.expect(child_order(-512, lc, kQam64) == std::vector<int>{-7, -5, -3, -1, 1, 3, 5, 7}, "weak layer center past -7");
  g.expect(child_order(100, lc, kQam64) == std::vector<int>{1, 3, -1, 5, -3, 7, -5, -7}, "weak layer center near 1.4");

  // a strong layer keeps the full quotient without a shift
  lc.rd = 1 << 20;
  lc.e = int64_t(1) << 35;
  center_scale(lc);
  g.expect(lc.csx == 0 && lc.csm == 2048, "strong layer exponent zero");
}

void test_selection() {
  Group g("repeated-tree search selection and exact counter-hypotheses");
  Rng rng(kSeedBrute + 23);
  int partial = 0;
  for (int trial = 0; trial < 600; ++trial) {
    const int n = 1 + trial % 4;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 14);
    Stimulus s = stimulus(rng, n, qam, -3.0 + trial % 12, trial % 2 ? 4 : 2);
    const uint32_t list = 1 + static_cast<uint32_t>(rng() % 4);
    const uint32_t sparse = static_cast<uint32_t>(rng() % 10);
    const JobConst job = job_constants(descriptor_of(s, list, sparse, (1u << 20) - 1), 1 + static_cast<int>(rng() % 127),
                                       static_cast<int>(rng() % 60), 0xfffff);
    LoadRecord rec = record_of(s, job);
    ElementResult got = search_element(rec);

    // a threshold exactly at one bit's distance leaves that bit out of class 2
    if (trial % 3 == 0) {
      for (size_t b = 0; b < got.list_lambda.size(); ++b) {
        if (got.list_lambda[b] != kLambdaMissing) {
          rec.slot.thr_radius = got.list_lambda[b] - got.ml_metric + (trial % 6 == 0 ? 0 : 1);
          got = search_element(rec);
          break;
        }
      }
    }

    // tree order from the specification's reading: depth, then label
    std::vector<int> inverse(n);
    for (int k = 0; k < n; ++k) inverse[rec.slot.perm[k]] = k;
    std::vector<std::pair<int, int>> keys;
    for (int l = 0; l < n; ++l) {
      for (int j = 0; j < qam_bits(qam[l]); ++j) keys.push_back({2 * (n - 1 - inverse[l]) + (j & 1), j});
    }
    std::vector<int> order(keys.size());
    for (size_t b = 0; b < order.size(); ++b) order[b] = static_cast<int>(b);
    std::sort(order.begin(), order.end(), [&](int x, int y) { return keys[x] < keys[y]; });
    std::vector<int> want;
    for (int b : order) {
      if (got.list_lambda[b] == kLambdaMissing) want.push_back(b);
    }
    for (int b : order) {
      if (got.list_lambda[b] != kLambdaMissing && got.list_lambda[b] - got.ml_metric < rec.slot.thr_radius)
        want.push_back(b);
    }
    if (want.size() > sparse) want.resize(sparse);
    g.expect(got.list_complete && got.selected == want, "selected bits (trial " + std::to_string(trial) + ")");

    // a searched bit gets the exact counter-hypothesis, the others keep the list value
    const Brute ref = brute(rec, got.ml_bits);
    std::vector<bool> searched(got.llr.size());
    for (int b : got.selected) searched[b] = true;
    partial += got.selected.size() < keys.size();
    for (size_t b = 0; b < got.llr.size(); ++b) {
      if (searched[b]) {
        g.expect(got.llr[b] == ref_llr(ref, got.ml_bits, b, rec.slot), "searched bit is exact");
      } else {
        // leaves of other bits' searches may lower it, never below the exact value
        Brute listed = ref;
        listed.lambda[b] = got.list_lambda[b];
        const int from_list = std::abs(ref_llr(listed, got.ml_bits, b, rec.slot));
        const int exact = std::abs(ref_llr(ref, got.ml_bits, b, rec.slot));
        const int magnitude = std::abs(got.llr[b]);
        g.expect(magnitude <= from_list && magnitude >= exact, "unsearched bit between exact and list value");
        if (got.selected.empty()) g.expect(magnitude == from_list, "unsearched bit keeps its list value");
      }
    }
  }
  g.expect(partial > 100, "cases with unsearched bits");
}

// one QPSK layer with inc(b, s) = (b - 512 s)^2 / 64, worked by hand: leaves (1, 1) 3625,
// (1, -1) 6953, (-1, 1) 11817, (-1, -1) 15145; clip radius 6400, one LSB 100
void test_hand_traced() {
  Group g("hand-traced QPSK tree: node accounting, radius rule and cuts");
  LoadRecord rec;
  SlotRecord& slot = rec.slot;
  slot.layers = 1;
  slot.qam[0] = kQpsk;
  slot.clip = 64;
  slot.clip_radius = 6400;
  slot.inv_mant = 83886;
  slot.inv_shift = 7;
  slot.lc[0] = LayerConst{512, 4096, 0, 1 << 23};
  rec.ybar[0] = Cplx{256, 104};

  struct Case {
    int list;
    int sparse;
    int threshold;
    uint32_t budget;
    std::vector<int> llr;
    uint32_t nodes;
    bool exhausted;
    std::vector<int> selected;
  };
  const std::vector<Case> cases = {
      {1, 2, 8, 1000, {64, 33}, 9, false, {0, 1}},
      {1, 1, 8, 1000, {64, 64}, 6, false, {0}},
      {1, 0, 8, 1000, {64, 64}, 4, false, {}},
      {2, 2, 8, 1000, {64, 33}, 6, false, {0}},
      {2, 2, 40, 1000, {64, 33}, 9, false, {0, 1}},
      {1, 2, 8, 9, {64, 33}, 9, false, {0, 1}},
      {1, 2, 8, 8, {64, 33}, 8, true, {0, 1}},
      {1, 2, 8, 7, {64, 64}, 7, true, {0, 1}},
      {1, 2, 8, 4, {64, 64}, 4, true, {0, 1}},
      {1, 2, 8, 3, {64, 64}, 3, true, {}},
      {2, 2, 8, 3, {64, 33}, 3, true, {}},
  };
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& c = cases[i];
    slot.list = c.list;
    slot.sparse = c.sparse;
    slot.thr_radius = uint64_t(c.threshold) * 100;
    slot.budget = c.budget;
    const ElementResult got = search_element(rec);
    const std::string name = "case " + std::to_string(i);
    g.expect(got.llr == c.llr, name + " llr");
    g.expect(got.nodes == c.nodes, name + " nodes");
    g.expect(got.exhausted == c.exhausted, name + " exhausted");
    g.expect(got.selected == c.selected, name + " selected");
    g.expect(got.ml_metric == 3625, name + " ml metric");
  }
}

// a-priori: independent readings of the byte orders and the penalty, and an exhaustive reference

// labels of one real dimension from the 38.211 amplitude formula, b0 first
std::vector<int> ref_labels(int qam, int s) {
  const int depth = qam_bits(qam) / 2;
  for (int pattern = 0; pattern < (1 << depth); ++pattern) {
    std::vector<int> bits(depth);
    for (int i = 0; i < depth; ++i) bits[i] = (pattern >> (depth - 1 - i)) & 1;
    if (ref_amplitude(bits) == s) return bits;
  }
  return {};
}

// output bit of label j of original layer l
int ref_bit(const SlotRecord& slot, int l, int j) {
  int offset = 0;
  for (int m = 0; m < l; ++m) offset += qam_bits(slot.qam[m]);
  return offset + j;
}

// penalty of symbol s at a real level, from the stream-order bytes
uint64_t ref_penalty(const SlotRecord& slot, const std::vector<int>& stream, int k, bool imag, int s) {
  const int l = slot.perm[k];
  const std::vector<int> labels = ref_labels(slot.qam[l], s);
  uint64_t sum = 0;
  for (size_t i = 0; i < labels.size(); ++i) {
    const int a = stream[ref_bit(slot, l, 2 * static_cast<int>(i) + imag)];
    if (labels[i] != (a < 0 ? 1 : 0)) sum += static_cast<uint64_t>(std::abs(a));
  }
  return sum * slot.nvar;
}

struct ApriBrute {
  uint64_t ml = 0;
  std::vector<int> ml_bits;
  bool ml_unique = true;
  std::vector<uint64_t> lambda;
};

// every symbol vector with its penalties; lambda is taken against the given ml bits
ApriBrute apri_brute(const LoadRecord& rec, const std::vector<int>& stream, const std::vector<int>& reference) {
  const SlotRecord& slot = rec.slot;
  const int n = slot.layers;
  std::vector<int> inverse(n);
  for (int k = 0; k < n; ++k) inverse[slot.perm[k]] = k;

  ApriBrute out;
  out.ml = ~uint64_t(0);
  out.lambda.assign(reference.size(), ~uint64_t(0));
  std::vector<int> sr(n), si(n), bits;
  std::function<void(int, uint64_t)> walk = [&](int d, uint64_t pd) {
    if (d == 2 * n) {
      bits.clear();
      for (int l = 0; l < n; ++l) {
        const int k = inverse[l];
        const std::vector<int> re = ref_labels(slot.qam[l], sr[k]);
        const std::vector<int> im = ref_labels(slot.qam[l], si[k]);
        for (size_t i = 0; i < re.size(); ++i) {
          bits.push_back(re[i]);
          bits.push_back(im[i]);
        }
      }
      if (pd < out.ml) {
        out.ml = pd;
        out.ml_bits = bits;
        out.ml_unique = true;
      } else if (pd == out.ml) {
        out.ml_unique = false;
      }
      for (size_t b = 0; b < reference.size(); ++b) {
        if (bits[b] != reference[b]) out.lambda[b] = std::min(out.lambda[b], pd);
      }
      return;
    }
    const int k = n - 1 - d / 2;
    const bool imag = d & 1;
    const int64_t b = ref_residual(rec, k, imag, sr, si);
    const int amax = qam_amax(slot.qam[slot.perm[k]]);
    for (int s = -amax; s <= amax; s += 2) {
      (imag ? si : sr)[k] = s;
      const uint64_t inc = std::min(kMetricMax, ref_increment(b, slot.lc[k], s) + ref_penalty(slot, stream, k, imag, s));
      walk(d + 1, std::min(kMetricMax, pd + inc));
    }
  };
  walk(0, 0);
  return out;
}

struct ApriLlr {
  int posterior = 0;
  int byte = 0;
};

// the llr rule read from the specification with an exact counter-hypothesis
ApriLlr ref_apri_llr(const ApriBrute& ref, const std::vector<int>& ml_bits, size_t b, const SlotRecord& slot,
                     const std::vector<int>& stream) {
  int amax = 0;
  for (int a : stream) amax = std::max(amax, std::abs(a));
  const uint64_t radius = uint64_t(slot.clip + amax) * slot.nvar;
  const int a = stream[b];
  const uint64_t delta = std::min(ref.lambda[b] - ref.ml, radius);
  const __int128 scaled = (static_cast<__int128>(delta) * slot.inv_mant + (__int128(1) << (slot.inv_shift + 15))) >>
                          (slot.inv_shift + 16);
  const int magnitude = static_cast<int>(std::min<__int128>(slot.clip + std::abs(a), scaled));
  ApriLlr out;
  out.posterior = ml_bits[b] ? -magnitude : magnitude;
  out.byte = std::max(-slot.clip, std::min(slot.clip, out.posterior - a));
  return out;
}

// a-priori bytes of one element in stream order, drawn in one of several styles
std::vector<int> random_apri(Rng& rng, int bits, int style) {
  std::vector<int> stream(bits);
  for (int& a : stream) {
    switch (style) {
      case 0: a = static_cast<int>(rng() % 256) - 128; break;
      case 1: a = static_cast<int>(rng() % 17) - 8; break;
      case 2: a = (rng() & 1) ? 100 + static_cast<int>(rng() % 28) : -100 - static_cast<int>(rng() % 29); break;
      case 3: a = -128; break;
      case 4: a = 127; break;
      case 5: a = (rng() % 4 == 0) ? -128 : 0; break;
      default: a = static_cast<int>(rng() % 61) - 30; break;
    }
  }
  return stream;
}

LoadRecord flagged(const LoadRecord& rec, const std::vector<int>& stream) {
  ApriBytes bytes{};
  for (size_t i = 0; i < stream.size(); ++i) bytes[i] = static_cast<int8_t>(stream[i]);
  LoadRecord out = rec;
  set_apri(out, bytes);
  return parse_load(pack_load(out));
}

void test_apri_orders() {
  Group g("a-priori byte orders, unit unpacking and the penalty against independent readings");
  Rng rng(kSeedApri);
  for (int trial = 0; trial < 500; ++trial) {
    const int n = 1 + trial % 8;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 64);
    const int bits = coded_bits(qam, n);
    g.expect(apri_beats(qam, n) == (bits + 15) / 16, "unit beats");
    ApriBytes stream{};
    for (int i = 0; i < bits; ++i) stream[i] = static_cast<int8_t>(rng());
    const ApriBytes block = apri_block(stream, qam, n);
    int bit = 0;
    for (int l = 0; l < kMaxLayers; ++l) {
      for (int j = 0; j < 8; ++j) {
        const bool coded = l < n && j < qam_bits(qam[l]);
        g.expect(block[8 * l + j] == (coded ? stream[bit] : 0), "block byte 8l + j");
        bit += coded;
      }
    }
    g.expect(apri_stream(block, qam, n) == stream, "stream from block");

    // beats of the unit as the stream carries them, with junk past the coded bits
    std::vector<uint32_t> words(16, 0);
    for (int i = 0; i < 64; ++i) {
      const uint8_t value = i < bits ? static_cast<uint8_t>(stream[i]) : static_cast<uint8_t>(rng());
      words[i / 4] |= uint32_t(value) << (8 * (i % 4));
    }
    g.expect(apri_unit(words.data(), bits) == stream, "unit bytes");
  }

  for (int trial = 0; trial < 400; ++trial) {
    const int n = 1 + trial % 8;
    Stimulus s = stimulus(rng, n, random_qams(rng, n, 64), 10.0, 64);
    Descriptor desc = descriptor_of(s, 4, 4, 1000);
    desc.apri = true;
    const JobConst job = job_constants(desc, 1 + static_cast<int>(rng() % 127), 8, 0xfffff);
    const LoadRecord plain = record_of(s, job);
    const std::vector<int> stream = random_apri(rng, coded_bits(s.qam, n), trial % 7);
    const LoadRecord rec = flagged(plain, stream);
    g.expect(plain.slot.apri && rec.slot.apri, "flag from the descriptor");
    int amax = 0;
    for (int a : stream) amax = std::max(amax, std::abs(a));
    g.expect(list_radius(rec) == uint64_t(job.clip + amax) * s.nvar, "list radius");
    g.expect(list_radius(plain) == job.clip_radius, "list radius of zero bytes");
    for (int k = 0; k < n; ++k) {
      const int amplitude = qam_amax(s.qam[rec.slot.perm[k]]);
      for (int imag = 0; imag < 2; ++imag) {
        for (int sym = -amplitude; sym <= amplitude; sym += 2) {
          g.expect(penalty(rec, k, imag, sym) == ref_penalty(rec.slot, stream, k, imag, sym), "penalty");
          g.expect(penalty(plain, k, imag, sym) == 0, "no penalty from zero bytes");
        }
      }
    }
  }

  // the quotient of k v is at least k for every k up to 255, power-of-two variances included
  SlotRecord slot;
  for (int i = 0; i < 4000; ++i) {
    uint64_t v = 1 + rng() % ((uint64_t(1) << 28) - 1);
    if (i < 28) v = uint64_t(1) << i;
    Descriptor d;
    d.nvar = static_cast<uint32_t>(v);
    const JobConst job = job_constants(d, 127, 8, 0xfffff);
    slot.inv_mant = job.inv_mant;
    slot.inv_shift = job.inv_shift;
    for (uint64_t k = 0; k <= 255; k += 1 + i % 7) g.expect(llr_magnitude(k * v, slot, 1000) >= k, "quotient of k v");
  }
}

// one QPSK layer, the tree of test_hand_traced with v = 100 and a-priori +120 on b0 and -50 on b1:
// leaves (1, 1) 8625, (1, -1) 6953, (-1, 1) 28817, (-1, -1) 27145, list radius 18400, and
// limits 184 and 114
void test_apri_hand_traced() {
  Group g("hand-traced flagged QPSK tree: penalties, radii, class-2 test and the extrinsic byte");
  LoadRecord rec;
  SlotRecord& slot = rec.slot;
  slot.layers = 1;
  slot.qam[0] = kQpsk;
  slot.clip = 64;
  slot.nvar = 100;
  slot.clip_radius = 6400;
  slot.inv_mant = 83886;
  slot.inv_shift = 7;
  slot.lc[0] = LayerConst{512, 4096, 0, 1 << 23};
  rec.ybar[0] = Cplx{256, 104};
  ApriBytes stream{};
  stream[0] = 120;
  stream[1] = -50;
  set_apri(rec, stream);

  struct Case {
    int list;
    int sparse;
    int threshold;
    uint32_t budget;
    std::vector<int> llr;
    std::vector<int> posterior;
    uint32_t nodes;
    bool exhausted;
    std::vector<int> selected;
  };
  const std::vector<Case> cases = {
      {1, 2, 8, 1000, {64, 33}, {184, -17}, 10, false, {0, 1}},
      {1, 1, 8, 1000, {64, -64}, {184, -114}, 7, false, {0}},
      {1, 0, 8, 1000, {64, -64}, {184, -114}, 4, false, {}},
      {2, 2, 8, 1000, {64, 33}, {184, -17}, 7, false, {0}},
      {2, 2, 20, 1000, {64, 33}, {184, -17}, 7, false, {0}},
      {2, 2, 34, 1000, {64, 33}, {184, -17}, 10, false, {0, 1}},
      {1, 2, 8, 10, {64, 33}, {184, -17}, 10, false, {0, 1}},
      {1, 2, 8, 9, {64, 33}, {184, -17}, 9, true, {0, 1}},
      {1, 2, 8, 8, {64, -64}, {184, -114}, 8, true, {0, 1}},
      {1, 2, 8, 4, {64, -64}, {184, -114}, 4, true, {0, 1}},
      {1, 2, 8, 3, {64, -64}, {184, -114}, 3, true, {}},
      {1, 2, 8, 2, {64, 64}, {184, 114}, 2, true, {}},
  };
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& c = cases[i];
    slot.list = c.list;
    slot.sparse = c.sparse;
    slot.thr_radius = uint64_t(c.threshold) * 100;
    slot.budget = c.budget;
    const ElementResult got = search_element(rec);
    const std::string name = "case " + std::to_string(i);
    g.expect(got.llr == c.llr, name + " llr");
    g.expect(got.posterior == c.posterior, name + " posterior");
    g.expect(got.nodes == c.nodes, name + " nodes");
    g.expect(got.exhausted == c.exhausted, name + " exhausted");
    g.expect(got.selected == c.selected, name + " selected");
    g.expect(got.ml_metric == (c.budget == 2 ? 8625u : 6953u), name + " ml metric");
  }
}

void test_apri_brute_force() {
  Rng rng(kSeedApri + 1);
  Tally tally;
  int unclipped = 0;
  int bytes = 0;
  int largest = 0;
  {
    Group g("flagged search against brute force with penalties (unlimited budget, L = 16, K = 16)");
    for (int trial = 0; trial < 1200; ++trial) {
      const int n = 1 + trial % 4;
      const std::array<int, kMaxLayers> qam = random_qams(rng, n, trial % 4 == 0 ? 16 : 12);
      const int rows = trial % 2 ? 4 : (trial % 3 ? 64 : 2);
      const double snr = -4.0 + (trial % 17);
      Stimulus s = stimulus(rng, n, qam, snr, rows);
      if (trial % 50 == 7) s.y = Received{};
      if (trial % 50 == 8 && n >= 2) {
        for (int i = 0; i < kPorts; ++i) s.h[i][1] = s.h[i][0];
      }
      const int clip = trial % 5 == 0 ? 127 : (trial % 5 == 1 ? 1 + static_cast<int>(rng() % 6) : 64);
      Descriptor desc = descriptor_of(s, 16, 16, (1u << 20) - 1);
      desc.apri = true;
      const JobConst job = job_constants(desc, clip, static_cast<int>(trial % 20), 0xfffff);
      const std::vector<int> stream = random_apri(rng, coded_bits(qam, n), trial % 7);
      const LoadRecord rec = flagged(record_of(s, job), stream);
      const ElementResult got = search_element(rec);
      const ApriBrute ref = apri_brute(rec, stream, got.ml_bits);
      ++tally.cases;
      g.expect(!got.exhausted, "not exhausted");
      g.expect(got.ml_metric == ref.ml, "ml metric equals the brute-force minimum");
      if (ref.ml_unique) g.expect(got.ml_bits == ref.ml_bits, "ml bits equal the brute-force argmin");
      bool all_equal = true;
      for (size_t b = 0; b < got.llr.size(); ++b) {
        const ApriLlr want = ref_apri_llr(ref, got.ml_bits, b, rec.slot, stream);
        all_equal = all_equal && got.llr[b] == want.byte && got.posterior[b] == want.posterior;
        g.expect(std::abs(got.posterior[b]) <= clip + std::abs(stream[b]), "posterior within C + |a|");
        g.expect(got.posterior[b] == 0 || (got.posterior[b] < 0) == (got.ml_bits[b] == 1), "posterior sign is the ml bit");
        g.expect(got.llr[b] == std::max(-clip, std::min(clip, got.posterior[b] - stream[b])), "byte is LD - a saturated");
        unclipped += std::abs(got.llr[b]) < clip;
        largest = std::max(largest, std::abs(got.posterior[b]));
        ++bytes;
      }
      if (!all_equal) ++tally.llr_mismatch;
      g.expect(all_equal, "bytes and posteriors equal brute-force max-log (trial " + std::to_string(trial) + ")");
    }
    g.expect(largest == 255, "a posterior of 255 seen");
    g.expect(unclipped > bytes / 10, "a tenth of the bytes inside the clip");
  }
  std::printf("flagged brute force: %d cases, %d with a mismatch, %d of %d bytes inside the clip, largest |LD| %d\n",
              tally.cases, tally.llr_mismatch, unclipped, bytes, largest);

  Group g("flagged search invariants at any L, K and budget");
  int cuts = 0;
  for (int trial = 0; trial < 800; ++trial) {
    const int n = 1 + trial % 4;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 14);
    Stimulus s = stimulus(rng, n, qam, -3.0 + trial % 15, trial % 2 ? 4 : 64);
    const uint32_t list = 1 + static_cast<uint32_t>(rng() % 16);
    const uint32_t sparse = static_cast<uint32_t>(rng() % 17);
    const int clip = 1 + static_cast<int>(rng() % 127);
    Descriptor desc = descriptor_of(s, list, sparse, (1u << 20) - 1);
    desc.apri = true;
    const JobConst job = job_constants(desc, clip, static_cast<int>(rng() % 40), 0xfffff);
    const std::vector<int> stream = random_apri(rng, coded_bits(qam, n), static_cast<int>(rng() % 7));
    LoadRecord rec = flagged(record_of(s, job), stream);
    const ElementResult full = search_element(rec);
    const ApriBrute ref = apri_brute(rec, stream, full.ml_bits);
    g.expect(!full.exhausted, "not exhausted");
    g.expect(full.ml_metric == ref.ml, "ml metric is minimal");
    for (size_t b = 0; b < full.llr.size(); ++b) {
      const ApriLlr want = ref_apri_llr(ref, full.ml_bits, b, rec.slot, stream);
      g.expect(std::abs(full.posterior[b]) >= std::abs(want.posterior), "posterior never below the exact max-log");
    }

    rec.slot.budget = 2 * n + static_cast<uint32_t>(rng() % (full.nodes + 4));
    const ElementResult got = search_element(rec);
    g.expect(got.nodes <= rec.slot.budget, "nodes within budget");
    g.expect(got.exhausted == (full.nodes > rec.slot.budget), "exhausted exactly when cut");
    if (!got.exhausted) g.expect(got.llr == full.llr && got.nodes == full.nodes, "uncut search equals unlimited");
    cuts += got.exhausted;
    for (size_t b = 0; b < got.llr.size(); ++b) {
      g.expect(std::abs(got.posterior[b]) <= clip + std::abs(stream[b]), "posterior within C + |a|");
      g.expect(got.posterior[b] == 0 || (got.posterior[b] < 0) == (got.ml_bits[b] == 1), "posterior sign");
      g.expect(got.llr[b] == std::max(-clip, std::min(clip, got.posterior[b] - stream[b])), "byte is LD - a saturated");
    }
  }
  g.expect(cuts > 200, "budget cuts seen");
}

void test_apri_zero() {
  Group g("zero a-priori bytes give the unflagged result: bytes, nodes, flags and selection");
  Rng rng(kSeedApri + 2);
  int cuts = 0;
  for (int trial = 0; trial < 3000; ++trial) {
    const int n = 1 + trial % 8;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, n > 4 ? 24 : 64);
    Stimulus s = stimulus(rng, n, qam, -3.0 + trial % 25, trial % 3 ? 64 : 4);
    const uint32_t list = 1 + static_cast<uint32_t>(rng() % 16);
    const uint32_t sparse = static_cast<uint32_t>(rng() % 17);
    const uint32_t budget = trial % 2 ? (1u << 20) - 1 : 2 * n + static_cast<uint32_t>(rng() % 300);
    Descriptor desc = descriptor_of(s, list, sparse, budget);
    const JobConst plain_job = job_constants(desc, 1 + static_cast<int>(rng() % 127), static_cast<int>(rng() % 128),
                                             0xfffff);
    desc.apri = true;
    const JobConst flagged_job = job_constants(desc, plain_job.clip, plain_job.threshold, 0xfffff);
    const LoadRecord plain = record_of(s, plain_job);
    const LoadRecord zero = flagged(record_of(s, flagged_job), std::vector<int>(coded_bits(qam, n), 0));
    const std::vector<Word> plain_words = pack_load(plain);
    const std::vector<Word> zero_words = pack_load(zero);
    g.expect(static_cast<int>(zero_words.size()) == elem_load_words(n, true) &&
                 plain_words.size() + apri_words(n, true) == zero_words.size(),
             "flagged record length");
    for (int w = 1; w < load_words(n); ++w) g.expect(plain_words[w] == zero_words[w], "same record words");

    const ElementResult a = search_element(parse_load(plain_words));
    const ElementResult b = search_element(parse_load(zero_words));
    g.expect(a.llr == b.llr && a.posterior == b.posterior && a.posterior == a.llr, "bytes");
    g.expect(a.nodes == b.nodes && a.exhausted == b.exhausted && a.list_complete == b.list_complete, "nodes and flags");
    g.expect(a.selected == b.selected && a.ml_bits == b.ml_bits && a.ml_metric == b.ml_metric &&
                 a.list_lambda == b.list_lambda,
             "selection, ml leaf and list");
    cuts += a.exhausted;
  }
  g.expect(cuts > 300, "budget cuts among the cases");
}

// the same tree with large a-priori of one sign on every bit, at small and large clip levels
void test_apri_extremes() {
  Group g("large a-priori of both signs, -128 bytes, clip 1 to 127, against brute force");
  Rng rng(kSeedApri + 3);
  const int clips[4] = {1, 6, 64, 127};
  const int values[5] = {-128, 127, -100, 100, 0};
  int beyond_byte = 0;
  for (int trial = 0; trial < 160; ++trial) {
    const int n = 1 + trial % 4;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 12);
    Stimulus s = stimulus(rng, n, qam, -2.0 + trial % 12, trial % 2 ? 4 : 64);
    for (int clip : clips) {
      for (int pattern = 0; pattern < 6; ++pattern) {
        std::vector<int> stream(coded_bits(qam, n));
        for (size_t i = 0; i < stream.size(); ++i) stream[i] = pattern < 5 ? values[pattern] : (i & 1 ? -128 : 127);
        Descriptor desc = descriptor_of(s, 16, 16, (1u << 20) - 1);
        desc.apri = true;
        const JobConst job = job_constants(desc, clip, 8, 0xfffff);
        const LoadRecord rec = flagged(record_of(s, job), stream);
        const ElementResult got = search_element(rec);
        const ApriBrute ref = apri_brute(rec, stream, got.ml_bits);
        g.expect(!got.exhausted && got.ml_metric == ref.ml, "ml metric");
        for (size_t b = 0; b < got.llr.size(); ++b) {
          const ApriLlr want = ref_apri_llr(ref, got.ml_bits, b, rec.slot, stream);
          g.expect(got.llr[b] == want.byte && got.posterior[b] == want.posterior,
                   "clip " + std::to_string(clip) + " pattern " + std::to_string(pattern));
          g.expect(std::abs(got.llr[b]) <= clip, "byte within the clip");
          beyond_byte += std::abs(got.posterior[b]) > 127;
        }
      }
    }
  }
  g.expect(beyond_byte > 0, "posteriors past 127 seen");
}

void test_dpi() {
  Group g("DPI-C entry points");
  Rng rng(kSeedPacking + 1);
  for (int trial = 0; trial < 40; ++trial) {
    const int n = 1 + trial % 8;
    const std::array<int, kMaxLayers> qam = random_qams(rng, n, 64);
    const Stimulus s = stimulus(rng, n, qam, 8.0, 64);
    int qam_word = 0;
    for (int l = 0; l < 8; ++l) qam_word |= qam[l] << (2 * l);
    std::vector<uint32_t> chan(512);
    for (int j = 0; j < n; ++j) {
      for (int i = 0; i < kPorts; ++i)
        chan[64 * j + i] = (uint32_t(uint16_t(s.h[i][j].im)) << 16) | uint16_t(s.h[i][j].re);
    }
    int perm[8];
    std::vector<uint32_t> q(512), slot(88);
    int r[128];
    int slot_words = 0;
    const int budget = 300 + trial;
    spt_model_qrd_group(n, qam_word, static_cast<int>(s.nvar), 5, 8, 6, budget, 50, 9, chan.data(), perm, q.data(), r,
                        slot.data(), &slot_words);

    const JobConst job = job_constants(descriptor_of(s, 8, 6, budget), 50, 9, 0xfffff);
    const QrdResult qr = qrd_group(s.h, n, job.sigma);
    const SlotRecord record = slot_record(job, 5, qr);
    const std::vector<Word> want = pack_slot(record);
    g.expect(slot_words == static_cast<int>(want.size()), "slot word count");
    for (size_t b = 0; b < want.size(); ++b) {
      for (int w = 0; w < 8; ++w) g.expect(slot[8 * b + w] == want[b][w], "slot words");
    }
    for (int k = 0; k < n; ++k) {
      g.expect(perm[k] == qr.perm[k], "perm");
      g.expect(r[2 * (8 * k + k)] == qr.r[k][k].re, "r diagonal");
      for (int i = 0; i < kPorts; ++i)
        g.expect(int16_t(q[64 * k + i] & 0xffff) == qr.q[k][i].re && int16_t(q[64 * k + i] >> 16) == qr.q[k][i].im, "q words");
    }

    std::vector<uint32_t> y(64);
    for (int i = 0; i < kPorts; ++i) y[i] = (uint32_t(uint16_t(s.y[i].im)) << 16) | uint16_t(s.y[i].re);
    int ybar[16];
    spt_model_rotate(n, q.data(), y.data(), ybar);
    const std::array<Cplx, kMaxLayers> want_ybar = rotate(qr, s.y);
    for (int k = 0; k < n; ++k) g.expect(ybar[2 * k] == want_ybar[k].re && ybar[2 * k + 1] == want_ybar[k].im, "ybar");

    LoadRecord load;
    load.slot = record;
    load.ybar = want_ybar;
    load.tenant = trial & 3;
    const std::vector<Word> beats = pack_load(load);
    std::vector<uint32_t> words(104);
    for (size_t b = 0; b < beats.size(); ++b) std::copy(beats[b].begin(), beats[b].end(), words.begin() + 8 * b);
    int llr[64];
    int bytes = 0;
    int exhausted = 0;
    int nodes = 0;
    const int status = spt_model_element(words.data(), llr, &bytes, &exhausted, &nodes);
    const ElementResult direct = search_element(load);
    g.expect(status == 0 && bytes == static_cast<int>(direct.llr.size()) && exhausted == int(direct.exhausted) &&
                 nodes == static_cast<int>(direct.nodes),
             "element flags");
    for (int b = 0; b < bytes; ++b) g.expect(llr[b] == direct.llr[b], "element bytes");

    // the same element flagged with given bytes, then unflagged again
    std::vector<uint32_t> long_words(120), flagged_words(120), plain_words(120);
    std::copy(words.begin(), words.end(), long_words.begin());
    int apri[64];
    ApriBytes stream{};
    for (int i = 0; i < 64; ++i) {
      apri[i] = static_cast<int>(rng() % 1024) - 512;
      stream[i] = static_cast<int8_t>(apri[i] & 0xff);
    }
    int count = 0;
    g.expect(spt_model_set_apri(long_words.data(), 1, apri, flagged_words.data(), &count) == 0, "set_apri status");
    LoadRecord with_apri = load;
    set_apri(with_apri, stream);
    const std::vector<Word> want_words = pack_load(with_apri);
    g.expect(count == elem_load_words(n, true) && count == static_cast<int>(want_words.size()), "flagged word count");
    for (size_t w = 0; w < want_words.size(); ++w) {
      for (int i = 0; i < 8; ++i) g.expect(flagged_words[8 * w + i] == want_words[w][i], "flagged words");
    }
    for (size_t i = 8 * want_words.size(); i < 120; ++i) g.expect(flagged_words[i] == 0, "words past the record");
    int posterior[64];
    const ElementResult expected = search_element(with_apri);
    g.expect(spt_model_search(flagged_words.data(), llr, posterior, &bytes, &exhausted, &nodes) == 0 &&
                 bytes == static_cast<int>(expected.llr.size()) && exhausted == int(expected.exhausted) &&
                 nodes == static_cast<int>(expected.nodes),
             "flagged search flags");
    for (int b = 0; b < bytes; ++b)
      g.expect(llr[b] == expected.llr[b] && posterior[b] == expected.posterior[b], "flagged bytes");
    const int short_status = spt_model_element(flagged_words.data(), llr, &bytes, &exhausted, &nodes);
    g.expect(short_status == (count > kMaxLoadWords ? 1 : 0), "13-word entry refuses longer records");
    for (int b = 0; short_status == 0 && b < bytes; ++b) g.expect(llr[b] == expected.llr[b], "13-word entry bytes");
    g.expect(spt_model_set_apri(flagged_words.data(), 0, apri, plain_words.data(), &count) == 0 &&
                 count == load_words(n) && std::equal(words.begin(), words.end(), plain_words.begin()),
             "unflagged again");

    int fault = 0, budget_eff = 0, sigma = 0, inv_mant = 0, inv_shift = 0;
    long long clip_radius = 0, thr_radius = 0;
    spt_model_job(10, 96, n, qam_word, static_cast<int>(s.nvar), 8, 6, budget, 50, 9, 0xfffff, &fault, &budget_eff,
                  &sigma, &inv_mant, &inv_shift, &clip_radius, &thr_radius);
    g.expect(fault == 0 && budget_eff == budget && sigma == static_cast<int>(job.sigma) &&
                 inv_mant == static_cast<int>(job.inv_mant) && clip_radius == static_cast<long long>(job.clip_radius),
             "job constants");
  }
}

// job model

struct ArrayJob {
  Descriptor desc;
  std::vector<Channel> channels;
  std::vector<Received> elements;
};

ArrayJob array_job(Rng& rng, int n, uint32_t elems, uint32_t group, uint32_t budget) {
  ArrayJob job;
  std::array<int, kMaxLayers> qam = random_qams(rng, n, 8 * n);
  job.desc.elems = elems;
  job.desc.group = group;
  job.desc.layers = static_cast<uint32_t>(n);
  job.desc.qam = qam;
  job.desc.list = 4;
  job.desc.sparse = 6;
  job.desc.budget = budget;
  for (uint32_t e = 0; e < elems; ++e) {
    if (e % group == 0) {
      Stimulus s = stimulus(rng, n, qam, 3.0, 64);
      job.channels.push_back(s.h);
      job.desc.nvar = s.nvar;
    }
    Stimulus s = stimulus(rng, n, qam, 3.0, 64);
    s.h = job.channels.back();
    job.elements.push_back(s.y);
  }
  return job;
}

uint32_t word(const Cplx& c) { return (uint32_t(uint16_t(c.im)) << 16) | uint16_t(c.re); }

std::vector<std::vector<uint32_t>> chan_beats(const ArrayJob& job) {
  std::vector<std::vector<uint32_t>> beats;
  for (const Channel& h : job.channels) {
    for (uint32_t j = 0; j < job.desc.layers; ++j) {
      for (int b = 0; b < 8; ++b) {
        std::vector<uint32_t> data(8);
        for (int m = 0; m < 8; ++m) data[m] = word(h[8 * b + m][j]);
        beats.push_back(data);
      }
    }
  }
  return beats;
}

std::vector<std::vector<uint32_t>> ant_beats(const ArrayJob& job) {
  std::vector<std::vector<uint32_t>> beats;
  for (const Received& y : job.elements) {
    for (int k = 0; k < 4; ++k) {
      std::vector<uint32_t> data(16);
      for (int m = 0; m < 16; ++m) data[m] = word(y[16 * k + m]);
      beats.push_back(data);
    }
  }
  return beats;
}

ExpectedElement direct(const ArrayJob& job, int tag, uint32_t index, int clip, int thr, uint32_t cap) {
  const JobConst constants = job_constants(job.desc, clip, thr, cap);
  const QrdResult qr = qrd_group(job.channels[index / job.desc.group], static_cast<int>(job.desc.layers), constants.sigma);
  LoadRecord load;
  load.slot = slot_record(constants, tag, qr);
  load.ybar = rotate(qr, job.elements[index]);
  const ElementResult result = search_element(load);
  ExpectedElement e;
  e.tag = tag;
  e.index = static_cast<int>(index);
  e.last_of_job = index + 1 == job.desc.elems;
  e.exhausted = result.exhausted;
  e.nodes = result.nodes;
  e.bytes = result.llr;
  return e;
}

void send(JobModel& model, int tenant, bool ant, int tag, const std::vector<std::vector<uint32_t>>& beats, size_t from,
          size_t to, bool last_at_end) {
  for (size_t i = from; i < to; ++i) {
    const bool last = last_at_end && i + 1 == to;
    if (ant)
      model.ant_beat(tenant, tag, last, beats[i].data());
    else
      model.chan_beat(tenant, tag, last, beats[i].data());
  }
}

bool same_element(const ExpectedElement& a, const ExpectedElement& b) {
  return a.tag == b.tag && a.index == b.index && a.last_of_job == b.last_of_job && a.exhausted == b.exhausted &&
         a.nodes == b.nodes && a.bytes == b.bytes;
}

void test_job_model() {
  Rng rng(kSeedJobs);
  {
    Group g("job model: clean jobs, streams a job apart, completion order");
    JobModel model;
    const int t = 2;
    check(!model.submit(t, Descriptor{}, 64, 8, 0xfffff).ok, "job model: submit to a disabled tenant is refused");
    g.expect(model.counters(t).refused == 1, "refused counted");
    model.set_enabled(t, true);
    const ArrayJob first = array_job(rng, 2, 40, 16, 200);
    const ArrayJob second = array_job(rng, 3, 30, 24, 300);
    const SubmitResult a = model.submit(t, first.desc, 64, 8, 0xfffff);
    const SubmitResult b = model.submit(t, second.desc, 40, 4, 250);
    g.expect(a.ok && b.ok && a.tag == 0 && b.tag == 1 && a.fault == 0 && b.fault == 0, "tags 0 and 1");

    // channel stream runs a whole job ahead of the antenna stream
    const auto c1 = chan_beats(first);
    const auto c2 = chan_beats(second);
    const auto a1 = ant_beats(first);
    const auto a2 = ant_beats(second);
    send(model, t, false, 0, c1, 0, c1.size(), true);
    send(model, t, false, 1, c2, 0, c2.size(), true);
    g.expect(model.expected(t).empty(), "nothing accepted before antenna data");
    send(model, t, true, 0, a1, 0, 4 * 17, false);
    g.expect(model.expected(t).size() == 17, "17 elements accepted");
    send(model, t, true, 0, a1, 4 * 17, a1.size(), true);
    send(model, t, true, 1, a2, 0, a2.size(), true);
    g.expect(model.expected(t).size() == 70, "70 elements expected");
    for (uint32_t e = 0; e < 40; ++e) {
      const ExpectedElement got = model.pop_expected(t);
      g.expect(same_element(got, direct(first, 0, e, 64, 8, 0xfffff)), "first job element " + std::to_string(e));
      if (e < 39) g.expect(model.completions(t).empty(), "no completion before the last element");
    }
    g.expect(model.completions(t).size() == 1 && model.completions(t).front().tag == 0 &&
                 model.completions(t).front().accepted == 40 && model.completions(t).front().fault == 0,
             "first job completes");
    for (uint32_t e = 0; e < 30; ++e) {
      const ExpectedElement got = model.pop_expected(t);
      g.expect(same_element(got, direct(second, 1, e, 40, 4, 250)), "second job element with its snapshot");
    }
    g.expect(model.completions(t).size() == 2 && model.queue_count(t) == 0, "second job completes");
    g.expect(model.counters(t).elems_in == 70 && model.counters(t).elems_out == 70 && model.counters(t).dropped == 0,
             "counters");
  }
  {
    Group g("job model: faults and drops");
    JobModel model;
    const int t = 0;
    model.set_enabled(t, true);
    const ArrayJob early = array_job(rng, 1, 20, 8, 50);
    const ArrayJob bad_job = array_job(rng, 1, 20, 8, 50);
    const ArrayJob cut = array_job(rng, 1, 20, 8, 50);
    const ArrayJob after = array_job(rng, 1, 10, 8, 50);
    Descriptor malformed = bad_job.desc;
    malformed.list = 0;
    const SubmitResult s0 = model.submit(t, early.desc, 64, 8, 0xfffff);
    const SubmitResult s1 = model.submit(t, malformed, 64, 8, 0xfffff);
    const SubmitResult s2 = model.submit(t, cut.desc, 64, 8, 0xfffff);
    const SubmitResult s3 = model.submit(t, after.desc, 64, 8, 0xfffff);
    g.expect(s1.ok && s1.fault == kFaultList && model.faults(t).size() == 1, "malformed job faults at submit");

    // early antenna tlast inside element 5, channel complete
    const auto c0 = chan_beats(early);
    const auto a0 = ant_beats(early);
    send(model, t, false, s0.tag, c0, 0, c0.size(), true);
    send(model, t, true, s0.tag, a0, 0, 4 * 5 + 2, true);
    g.expect(model.expected(t).size() == 5, "partial element dropped at an early tlast");
    g.expect(model.faults(t).size() == 2 && model.faults(t).back().code == kFaultEarlyLast, "code 8");

    // stale beat of the closed job and a beat of the malformed job are dropped
    const uint32_t dropped = model.counters(t).dropped;
    model.ant_beat(t, s0.tag, false, a0[0].data());
    model.ant_beat(t, s1.tag, false, a0[0].data());
    g.expect(model.counters(t).dropped == dropped + 2, "stale and malformed beats dropped");

    // beat of the next job cuts the current one on the channel stream, late tlast on antenna
    const auto c2 = chan_beats(cut);
    const auto a2 = ant_beats(cut);
    const auto c3 = chan_beats(after);
    const auto a3 = ant_beats(after);
    send(model, t, false, s2.tag, c2, 0, 8 + 3, false);
    send(model, t, false, s3.tag, c3, 0, c3.size(), true);
    g.expect(model.faults(t).size() == 3 && model.faults(t).back().code == kFaultCut && model.faults(t).back().tag == s2.tag,
             "code 11");
    send(model, t, true, s2.tag, a2, 0, a2.size(), false);
    g.expect(model.faults(t).size() == 3, "late tlast does not replace the first fault");
    model.ant_beat(t, s2.tag, true, a2[0].data());
    send(model, t, true, s3.tag, a3, 0, 4, false);
    model.ant_beat(t, s3.tag, false, a3[4].data(), false);
    g.expect(model.faults(t).size() == 4 && model.faults(t).back().code == kFaultOverrun, "code 10");
    g.expect(model.expected(t).size() == 5 + 8 + 1, "accepted elements of the faulted jobs");

    while (!model.expected(t).empty()) model.pop_expected(t);
    const auto& done = model.completions(t);
    g.expect(done.size() == 4, "four completions");
    if (done.size() == 4) {
      g.expect(done[0].tag == s0.tag && done[0].fault == kFaultEarlyLast && done[0].accepted == 5, "completion 0");
      g.expect(done[1].tag == s1.tag && done[1].fault == kFaultList && done[1].accepted == 0, "completion 1");
      g.expect(done[2].tag == s2.tag && done[2].fault == kFaultCut && done[2].accepted == 8, "completion 2");
      g.expect(done[3].tag == s3.tag && done[3].fault == kFaultOverrun && done[3].accepted == 1, "completion 3");
    }
  }
  {
    Group g("job model: late tlast, queue limit, tenant reset");
    JobModel model;
    const int t = 1;
    model.set_enabled(t, true);
    const ArrayJob job = array_job(rng, 1, 8, 8, 20);
    const SubmitResult s = model.submit(t, job.desc, 64, 8, 0xfffff);
    const auto c = chan_beats(job);
    const auto a = ant_beats(job);
    send(model, t, false, s.tag, c, 0, c.size(), true);
    send(model, t, true, s.tag, a, 0, a.size(), false);
    g.expect(model.faults(t).size() == 1 && model.faults(t).front().code == kFaultLateLast, "code 9");
    g.expect(model.expected(t).size() == 8, "late tlast keeps the data");
    while (!model.expected(t).empty()) model.pop_expected(t);
    g.expect(model.completions(t).size() == 1, "late job completes");

    for (int i = 0; i < 64; ++i) g.expect(model.submit(t, job.desc, 64, 8, 0xfffff).ok, "fill the queue");
    g.expect(!model.submit(t, job.desc, 64, 8, 0xfffff).ok && model.queue_count(t) == 64, "full queue refuses");
    g.expect(model.next_tag(t) == 65, "next tag");
    g.expect(model.counters(t).elems_out == 8 && model.counters(t).refused == 1, "counters before the reset");
    model.begin_reset(t);
    g.expect(model.counters(t).elems_out == 8 && model.counters(t).refused == 1, "counters kept as the reset starts");
    g.expect(!model.submit(t, job.desc, 64, 8, 0xfffff).ok, "refused in reset");
    model.ant_beat(t, 65, false, a[0].data());
    g.expect(model.counters(t).refused == 2 && model.counters(t).dropped == 1, "counting during the reset");
    model.end_reset(t);
    g.expect(model.queue_count(t) == 0 && model.expected(t).empty() && model.next_tag(t) == 65, "reset keeps the tag");
    g.expect(model.counters(t).elems_out == 0 && model.counters(t).refused == 0 && model.counters(t).dropped == 0,
             "counters cleared as the reset ends");
    g.expect(!model.submit(t, job.desc, 64, 8, 0xfffff).ok, "disabled after reset");
    model.set_enabled(t, true);
    for (int i = 0; i < 200; ++i) model.submit(t, job.desc, 64, 8, 0xfffff);
    g.expect(model.next_tag(t) == 129, "tags continue");
  }
  {
    Group g("job model: element sent during a tenant reset");
    JobModel model;
    const int t = 2;
    model.set_enabled(t, true);
    const ArrayJob job = array_job(rng, 1, 8, 8, 20);
    const SubmitResult s = model.submit(t, job.desc, 64, 8, 0xfffff);
    const auto c = chan_beats(job);
    const auto a = ant_beats(job);
    send(model, t, false, s.tag, c, 0, c.size(), true);
    send(model, t, true, s.tag, a, 0, a.size(), true);
    model.pop_expected(t);
    const uint32_t exhausted = model.counters(t).exhausted;
    model.begin_reset(t, true);
    g.expect(model.expected(t).size() == 1, "the started element is kept");
    model.pop_expected(t);
    g.expect(model.counters(t).elems_out == 1 && model.counters(t).exhausted == exhausted,
             "an element sent during the reset is not counted");
    g.expect(model.completions(t).empty(), "no completion during the reset");
    model.end_reset(t);
    g.expect(model.counters(t).elems_out == 0 && model.counters(t).elems_in == 0, "counters cleared at the end");
  }
  {
    Group g("job model: reduced build records and vectors");
    JobModel model(true);
    const int t = 3;
    model.set_enabled(t, true);
    Descriptor desc;
    desc.elems = 20;
    desc.group = 16;
    desc.layers = 2;
    desc.qam[0] = kQam16;
    desc.qam[1] = kQam64;
    desc.nvar = 30000;
    desc.list = 4;
    desc.sparse = 8;
    desc.budget = 400;
    const SubmitResult s = model.submit(t, desc, 64, 8, 0xfffff);
    const SubmitResult bad = model.submit(t, desc, 64, 8, 0xfffff);
    const JobConst constants = job_constants(desc, 64, 8, 0xfffff);

    auto record = [&](int p0, int p1, int diag0) {
      std::vector<std::vector<uint32_t>> beats(3, std::vector<uint32_t>(8));
      beats[0][0] = uint32_t(p0) | uint32_t(p1) << 3;
      beats[0][1] = 25000;
      beats[1][0] = word(Cplx{diag0, 777});
      beats[1][1] = word(Cplx{-3000, 1500});
      beats[2][0] = word(Cplx{-5, -5});
      beats[2][1] = word(Cplx{9000, 0});
      return beats;
    };
    const auto good = record(1, 0, 12000);
    for (const auto& beat : good) model.fe_beat(t, s.tag, false, beat.data());
    std::vector<ExpectedElement> want;
    SlotRecord slot;
    {
      std::array<int, kMaxLayers> perm{1, 0};
      std::array<std::array<Cplx, kMaxLayers>, kMaxLayers> r{};
      r[0][0] = Cplx{12000 * 16, 0};
      r[0][1] = Cplx{-3000 * 16, 1500 * 16};
      r[1][1] = Cplx{9000 * 16, 0};
      slot = slot_record(constants, s.tag, perm, r, 25000);
    }
    for (int e = 0; e < 16; ++e) {
      std::vector<uint32_t> data(8);
      LoadRecord load;
      load.slot = slot;
      for (int k = 0; k < 2; ++k) {
        const Cplx c{int64_t(rng() % 20000) - 10000, int64_t(rng() % 20000) - 10000};
        data[k] = word(c);
        load.ybar[k] = Cplx{c.re * 16, c.im * 16};
      }
      model.fe_beat(t, s.tag, false, data.data());
      const ElementResult result = search_element(load);
      ExpectedElement x;
      x.tag = s.tag;
      x.index = e;
      x.bytes = result.llr;
      x.nodes = result.nodes;
      x.exhausted = result.exhausted;
      want.push_back(x);
    }
    g.expect(model.expected(t).size() == 16, "16 vectors accepted");
    for (int e = 0; e < 16 && e < static_cast<int>(model.expected(t).size()); ++e)
      g.expect(same_element(model.expected(t)[e], want[e]), "reduced element " + std::to_string(e));

    const auto broken = record(1, 1, 12000);
    for (const auto& beat : broken) model.fe_beat(t, s.tag, false, beat.data());
    g.expect(model.faults(t).size() == 1 && model.faults(t).front().code == kFaultFormat, "bad order is code 12");
    g.expect(bad.ok, "second job queued");
    const auto zero_diag = record(0, 1, 0);
    for (const auto& beat : zero_diag) model.fe_beat(t, bad.tag, false, beat.data());
    g.expect(model.faults(t).size() == 2 && model.faults(t).back().code == kFaultFormat, "zero diagonal is code 12");
    while (!model.expected(t).empty()) model.pop_expected(t);
    g.expect(model.completions(t).size() == 2 && model.completions(t).front().accepted == 16, "reduced completions");
  }
  {
    Group g("job model: a format fault closes the job on its own beat");
    JobModel model(true);
    const int t = 1;
    model.set_enabled(t, true);
    Descriptor desc;
    desc.elems = 20;
    desc.group = 16;
    desc.layers = 2;
    desc.qam[0] = kQam16;
    desc.qam[1] = kQam16;
    desc.nvar = 30000;
    desc.list = 4;
    desc.sparse = 8;
    desc.budget = 400;
    std::vector<int> tags;
    for (int job = 0; job < 6; ++job) tags.push_back(model.submit(t, desc, 64, 8, 0xfffff).tag);

    auto header = [](uint32_t order) {
      std::vector<uint32_t> beat(8);
      beat[0] = order;
      beat[1] = 25000;
      return beat;
    };
    auto row = [](int k, int diag) {
      std::vector<uint32_t> beat(8);
      beat[k] = word(Cplx{diag, -400});
      if (k == 0) beat[1] = word(Cplx{-3000, 1500});
      return beat;
    };
    auto vector = [&]() {
      std::vector<uint32_t> beat(8);
      for (int k = 0; k < 2; ++k) beat[k] = word(Cplx{int64_t(rng() % 20000) - 10000, int64_t(rng() % 20000) - 10000});
      return beat;
    };
    const uint32_t order_good = 1u | 0u << 3;
    auto fault_is = [&](size_t count, int tag) {
      return model.faults(t).size() == count && model.faults(t).back().tag == tag &&
             model.faults(t).back().code == kFaultFormat;
    };

    // repeated order entry on the header of the first group
    model.fe_beat(t, tags[0], false, header(0u | 0u << 3).data());
    g.expect(fault_is(1, tags[0]), "repeated order faults on the header");
    g.expect(model.counters(t).dropped == 0, "the faulting header is not counted");
    model.fe_beat(t, tags[0], false, row(0, 12000).data());
    model.fe_beat(t, tags[0], false, row(1, 9000).data());
    g.expect(model.counters(t).dropped == 2, "rows after the bad header dropped");
    g.expect(model.completions(t).size() == 1 && model.completions(t).back().tag == tags[0] &&
                 model.completions(t).back().fault == kFaultFormat && model.completions(t).back().accepted == 0,
             "first job completes faulted and empty");

    // negative diagonal on row 1 of the second group, with TLAST on the same beat
    model.fe_beat(t, tags[1], false, header(order_good).data());
    model.fe_beat(t, tags[1], false, row(0, 12000).data());
    model.fe_beat(t, tags[1], false, row(1, 9000).data());
    for (int e = 0; e < 16; ++e) model.fe_beat(t, tags[1], false, vector().data());
    model.fe_beat(t, tags[1], false, header(order_good).data());
    model.fe_beat(t, tags[1], false, row(0, 12000).data());
    g.expect(model.faults(t).size() == 1, "no fault before the bad row");
    model.fe_beat(t, tags[1], true, row(1, -5).data());
    g.expect(fault_is(2, tags[1]), "negative diagonal beats TLAST on its row");
    g.expect(model.expected(t).size() == 16, "elements of the first group kept");
    for (int e = 0; e < 4; ++e) model.fe_beat(t, tags[1], false, vector().data());
    g.expect(model.counters(t).dropped == 6, "vectors after the bad row dropped");
    g.expect(model.completions(t).size() == 1, "second job waits for its elements");
    while (!model.expected(t).empty()) model.pop_expected(t);
    g.expect(model.completions(t).size() == 2 && model.completions(t).back().tag == tags[1] &&
                 model.completions(t).back().fault == kFaultFormat && model.completions(t).back().accepted == 16,
             "second job completes with 16 elements");

    // out-of-range order entry with TLAST on the header
    model.fe_beat(t, tags[2], true, header(0u | 2u << 3).data());
    g.expect(fault_is(3, tags[2]), "out-of-range order faults with code 12, not 8");

    // zero diagonal on row 0, the rest of the record dropped
    model.fe_beat(t, tags[3], false, header(order_good).data());
    model.fe_beat(t, tags[3], false, row(0, 0).data());
    g.expect(fault_is(4, tags[3]), "zero diagonal faults on row 0");
    model.fe_beat(t, tags[3], false, row(1, 9000).data());
    g.expect(model.counters(t).dropped == 7, "row after the zero diagonal dropped");

    // TLAST on the last row of a valid record commits nothing
    model.fe_beat(t, tags[4], false, header(order_good).data());
    model.fe_beat(t, tags[4], false, row(0, 12000).data());
    model.fe_beat(t, tags[4], true, row(1, 9000).data());
    g.expect(model.faults(t).size() == 5 && model.faults(t).back().code == kFaultEarlyLast,
             "TLAST on the last row is code 8");
    model.fe_beat(t, tags[4], false, vector().data());
    g.expect(model.counters(t).dropped == 8 && model.expected(t).empty(), "no vector taken after the early close");

    // the next job runs clean
    for (int group = 0; group < 2; ++group) {
      model.fe_beat(t, tags[5], false, header(order_good).data());
      model.fe_beat(t, tags[5], false, row(0, 12000).data());
      model.fe_beat(t, tags[5], false, row(1, 9000).data());
      const int size = group == 0 ? 16 : 4;
      for (int e = 0; e < size; ++e) model.fe_beat(t, tags[5], group == 1 && e + 1 == size, vector().data());
    }
    g.expect(model.expected(t).size() == 20, "clean job accepts every element");
    while (!model.expected(t).empty()) model.pop_expected(t);
    g.expect(model.completions(t).size() == 6 && model.completions(t).back().tag == tags[5] &&
                 model.completions(t).back().fault == kFaultNone && model.completions(t).back().accepted == 20,
             "clean job completes after the faulted ones");
    g.expect(model.counters(t).faults == 5 && model.counters(t).dropped == 8, "FAULTS and DROPPED");
  }
}

}  // namespace

int main() {
  test_arithmetic();
  test_labels();
  test_job_constants();
  test_load_beats();
  test_packing();
  test_qrd();
  test_tree_arithmetic();
  test_brute_force();
  test_weak_layers();
  test_budget();
  test_selection_order();
  test_child_order();
  test_hand_traced();
  test_selection();
  test_apri_orders();
  test_apri_hand_traced();
  test_apri_brute_force();
  test_apri_zero();
  test_apri_extremes();
  test_dpi();
  test_job_model();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
