#include "spt_model.h"

#include <algorithm>
#include <cmath>

namespace spt {

// readings of points the specification leaves open, kept together so each can be changed
namespace reading {

// a power-of-two variance gives floor(2^(t+16) / v) = 2^17, one past the 17-bit field, so the
// mantissa saturates to the field
uint64_t inv_mant(uint64_t exact) { return std::min<uint64_t>(exact, (uint64_t(1) << 17) - 1); }

// a counter-hypothesis below the ml metric (only possible if the list phase missed a leaf) gives
// a zero magnitude rather than a negative one
uint64_t delta_floor(uint64_t lambda_bar, uint64_t lambda_ml) {
  return lambda_bar > lambda_ml ? lambda_bar - lambda_ml : 0;
}

// each constrained search starts from the counter-hypothesis metrics as updated by the searches
// before it, while the bit selection is made once from the list
constexpr bool kRadiusFromCurrentLambda = true;

// children skipped by the constraint leave the child order, so a level whose remaining children
// are all skipped has no child left and does not count as a budget cut
constexpr bool kSkippedLeaveOrder = true;

// header fields: qam carries all eight descriptor entries, perm entries beyond the layer count
// are zero, budget is the effective budget
constexpr bool kQamAllLayers = true;

}  // namespace reading

int64_t rnd(int64_t x, int k) {
  if (k <= 0) return x;
  return (x + (int64_t(1) << (k - 1))) >> k;
}

int64_t sat(int64_t x, int width) {
  const int64_t hi = (int64_t(1) << (width - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (width - 1));
  return std::min(hi, std::max(lo, x));
}

int64_t usat(int64_t x, int width) {
  const int64_t hi = (int64_t(1) << width) - 1;
  return std::min(hi, std::max<int64_t>(0, x));
}

uint64_t isqrt(uint64_t x) {
  uint64_t r = static_cast<uint64_t>(std::sqrt(static_cast<long double>(x)));
  while (r > 0 && r * r > x) --r;
  while ((r + 1) * (r + 1) <= x) ++r;
  return r;
}

int bitlen(uint64_t x) { return x == 0 ? 0 : 64 - __builtin_clzll(x); }

int qam_bits(int qam) { return 2 * (qam + 1); }

int qam_amax(int qam) { return (1 << (qam + 1)) - 1; }

int64_t qam_scale(int qam) {
  static const int64_t table[4] = {46341, 20724, 10112, 5026};
  return table[qam & 3];
}

int64_t qam_energy(int qam) {
  static const int64_t table[4] = {32768, 6554, 1560, 386};
  return table[qam & 3];
}

int qam_from_order(int order) {
  switch (order) {
    case 4: return kQpsk;
    case 16: return kQam16;
    case 64: return kQam64;
    case 256: return kQam256;
    default: return -1;
  }
}

int label(int qam, int index, int s) {
  const int a = s < 0 ? -s : s;
  if (index == 0) return s < 0;
  switch (qam) {
    case kQam16: return a == 3;
    case kQam64:
      if (index == 1) return a >= 5;
      return a == 1 || a == 7;
    case kQam256:
      if (index == 1) return a >= 9;
      if (index == 2) return a == 1 || a == 3 || a == 13 || a == 15;
      return a == 1 || a == 7 || a == 9 || a == 15;
    default: return 0;
  }
}

int min_group(int layers) {
  static const int table[9] = {0, 8, 16, 24, 32, 48, 64, 80, 96};
  return table[std::min(std::max(layers, 0), 8)];
}

int load_words(int layers) {
  return 1 + (layers + 1) / 2 + (layers * (layers - 1) + 9) / 10 + (layers + 4) / 5;
}

int load_beats(int layers) { return (load_words(layers) + 1) / 2; }

static int slot_words(int layers) { return 1 + (layers + 1) / 2 + (layers * (layers - 1) + 9) / 10; }

int apri_words(int layers, bool apri) { return apri ? (layers > 4 ? 2 : 1) : 0; }

int elem_load_words(int layers, bool apri) { return load_words(layers) + apri_words(layers, apri); }

int elem_load_beats(int layers, bool apri) { return (elem_load_words(layers, apri) + 1) / 2; }

int coded_bits(const std::array<int, kMaxLayers>& qam, int layers) {
  int bits = 0;
  for (int l = 0; l < layers && l < kMaxLayers; ++l) bits += qam_bits(qam[l]);
  return bits;
}

int apri_beats(const std::array<int, kMaxLayers>& qam, int layers) { return (coded_bits(qam, layers) + 15) / 16; }

// a-priori byte orders

ApriBytes apri_block(const ApriBytes& stream, const std::array<int, kMaxLayers>& qam, int layers) {
  ApriBytes block{};
  int bit = 0;
  for (int l = 0; l < layers && l < kMaxLayers; ++l) {
    for (int j = 0; j < qam_bits(qam[l]); ++j) block[8 * l + j] = stream[bit++];
  }
  return block;
}

ApriBytes apri_stream(const ApriBytes& block, const std::array<int, kMaxLayers>& qam, int layers) {
  ApriBytes stream{};
  int bit = 0;
  for (int l = 0; l < layers && l < kMaxLayers; ++l) {
    for (int j = 0; j < qam_bits(qam[l]); ++j) stream[bit++] = block[8 * l + j];
  }
  return stream;
}

ApriBytes apri_unit(const uint32_t* words, int bits) {
  ApriBytes stream{};
  for (int i = 0; i < bits && i < kMaxBits; ++i) stream[i] = static_cast<int8_t>(words[i / 4] >> (8 * (i % 4)));
  return stream;
}

void set_apri(LoadRecord& record, const ApriBytes& stream) {
  record.slot.apri = true;
  record.apri = apri_block(stream, record.slot.qam, record.slot.layers);
}

// per-job constants and validation

int validate(const Descriptor& desc, uint32_t budget_eff) {
  if (desc.elems == 0) return kFaultElems;
  if (desc.layers == 0 || desc.layers > 8) return kFaultLayers;
  if (desc.group < static_cast<uint32_t>(min_group(desc.layers))) return kFaultGroup;
  if (desc.nvar == 0) return kFaultNvar;
  if (desc.list == 0 || desc.list > 16) return kFaultList;
  if (desc.sparse > 16) return kFaultSparse;
  if (budget_eff < 2 * desc.layers) return kFaultBudget;
  return kFaultNone;
}

JobConst job_constants(const Descriptor& desc, int clip, int threshold, uint32_t budget_cap) {
  JobConst job;
  job.desc = desc;
  job.clip = clip;
  job.threshold = threshold;
  job.budget_eff = std::min(desc.budget, budget_cap);
  job.fault = validate(desc, job.budget_eff);

  const uint64_t v = desc.nvar;
  job.sigma = isqrt(v * 256);
  const int t = bitlen(v);
  job.inv_shift = t;
  job.inv_mant = v == 0 ? 0 : reading::inv_mant((uint64_t(1) << (t + 16)) / v);
  job.clip_radius = uint64_t(clip) * v;
  job.thr_radius = uint64_t(threshold) * v;
  return job;
}

// sorted regularized qr

QrdResult qrd_group(const Channel& h, int layers, uint64_t sigma) {
  QrdResult out;
  out.layers = layers;
  std::array<std::array<Cplx, kQrdRows>, kMaxLayers> a{};
  std::array<int64_t, kMaxLayers> norm{};
  std::array<std::array<Cplx, kMaxLayers>, kMaxLayers> coupling{};
  std::array<bool, kMaxLayers> chosen{};

  // augmented matrix
  for (int j = 0; j < layers; ++j) {
    for (int i = 0; i < kPorts; ++i) {
      a[j][i].re = sat(h[i][j].re * 16, 24);
      a[j][i].im = sat(h[i][j].im * 16, 24);
    }
    a[j][kPorts + j].re = sat(static_cast<int64_t>(sigma), 24);
    for (int i = 0; i < kQrdRows; ++i) norm[j] += a[j][i].re * a[j][i].re + a[j][i].im * a[j][i].im;
  }

  for (int k = 0; k < layers; ++k) {
    int p = -1;
    for (int j = 0; j < layers; ++j) {
      if (chosen[j]) continue;
      if (p < 0 || norm[j] < norm[p]) p = j;
    }
    chosen[p] = true;
    out.perm[k] = p;

    int64_t nrm = 0;
    for (int i = 0; i < kQrdRows; ++i) nrm += a[p][i].re * a[p][i].re + a[p][i].im * a[p][i].im;
    const int64_t r = static_cast<int64_t>(isqrt(static_cast<uint64_t>(nrm)));
    const int t = bitlen(static_cast<uint64_t>(r));
    const int64_t inv = r == 0 ? 0 : (int64_t(1) << (t + 17)) / r;
    coupling[k][p].re = r;

    auto& q = out.q[k];
    for (int i = 0; i < kQrdRows; ++i) {
      q[i].re = sat(rnd(a[p][i].re * inv, t + 2), 16);
      q[i].im = sat(rnd(a[p][i].im * inv, t + 2), 16);
    }

    for (int j = 0; j < layers; ++j) {
      if (chosen[j]) continue;
      int64_t xr = 0;
      int64_t xi = 0;
      for (int i = 0; i < kQrdRows; ++i) {
        xr += q[i].re * a[j][i].re + q[i].im * a[j][i].im;
        xi += q[i].re * a[j][i].im - q[i].im * a[j][i].re;
      }
      Cplx rkj{sat(rnd(xr, 15), 24), sat(rnd(xi, 15), 24)};
      coupling[k][j] = rkj;
      for (int i = 0; i < kQrdRows; ++i) {
        const int64_t pr = rkj.re * q[i].re - rkj.im * q[i].im;
        const int64_t pi = rkj.re * q[i].im + rkj.im * q[i].re;
        a[j][i].re = sat(a[j][i].re - rnd(pr, 15), 24);
        a[j][i].im = sat(a[j][i].im - rnd(pi, 15), 24);
      }
      norm[j] = std::max<int64_t>(0, norm[j] - rkj.re * rkj.re - rkj.im * rkj.im);
    }
  }

  for (int k = 0; k < layers; ++k) {
    out.r[k][k] = coupling[k][out.perm[k]];
    for (int m = k + 1; m < layers; ++m) out.r[k][m] = coupling[k][out.perm[m]];
  }
  return out;
}

std::array<Cplx, kMaxLayers> rotate(const QrdResult& qr, const Received& y) {
  std::array<Cplx, kMaxLayers> ybar{};
  for (int k = 0; k < qr.layers; ++k) {
    int64_t sr = 0;
    int64_t si = 0;
    for (int i = 0; i < kPorts; ++i) {
      const Cplx& q = qr.q[k][i];
      sr += q.re * y[i].re + q.im * y[i].im;
      si += q.re * y[i].im - q.im * y[i].re;
    }
    ybar[k].re = sat(rnd(sr, 11), 24);
    ybar[k].im = sat(rnd(si, 11), 24);
  }
  return ybar;
}

// level constants

void center_scale(LayerConst& lc) {
  const int64_t mantissa_max = (int64_t(1) << kCsmBits) - 1;
  if (lc.e == 0) {
    lc.csm = mantissa_max;
    lc.csx = kCsxMax;
    return;
  }
  const int64_t q = (lc.rd << 26) / lc.e;
  lc.csx = std::min<int64_t>(kCsxMax, std::max(0, bitlen(static_cast<uint64_t>(q)) - kCsmBits));
  lc.csm = std::min(mantissa_max, q >> lc.csx);
}

void level_constants(SlotRecord& slot, const std::array<std::array<Cplx, kMaxLayers>, kMaxLayers>& r,
                     uint64_t w) {
  const int n = slot.layers;
  for (int k = 0; k < n; ++k) {
    const int qk = slot.qam[slot.perm[k]];
    for (int m = k + 1; m < n; ++m) {
      const int64_t cm = qam_scale(slot.qam[slot.perm[m]]);
      slot.rs[k][m].re = sat(rnd(r[k][m].re * cm, 16), 24);
      slot.rs[k][m].im = sat(rnd(r[k][m].im * cm, 16), 24);
    }
    LayerConst& lc = slot.lc[k];
    lc.rd = usat(rnd(r[k][k].re * qam_scale(qk), 16), 24);
    const int64_t sc2 = rnd(static_cast<int64_t>(w) * qam_energy(qk), 14);
    lc.e = usat(std::max<int64_t>(0, rnd(lc.rd * lc.rd, 6) - sc2), 36);
    const int64_t amax = qam_amax(qk);
    lc.g = usat(sc2 * amax * amax, 36);
    center_scale(lc);
  }
}

SlotRecord slot_record(const JobConst& job, int tag, const std::array<int, kMaxLayers>& perm,
                       const std::array<std::array<Cplx, kMaxLayers>, kMaxLayers>& r, uint64_t w) {
  SlotRecord slot;
  slot.tag = tag & 0xff;
  slot.layers = static_cast<int>(job.desc.layers);
  for (int l = 0; l < kMaxLayers; ++l) {
    slot.qam[l] = (reading::kQamAllLayers || l < slot.layers) ? job.desc.qam[l] & 3 : 0;
    slot.perm[l] = l < slot.layers ? perm[l] : 0;
  }
  slot.list = static_cast<int>(job.desc.list);
  slot.sparse = static_cast<int>(job.desc.sparse);
  slot.budget = job.budget_eff;
  slot.clip = job.clip;
  slot.clip_radius = job.clip_radius;
  slot.thr_radius = job.thr_radius;
  slot.inv_mant = job.inv_mant;
  slot.inv_shift = job.inv_shift;
  slot.nvar = job.desc.nvar;
  slot.apri = job.desc.apri;
  level_constants(slot, r, w);
  return slot;
}

SlotRecord slot_record(const JobConst& job, int tag, const QrdResult& qr) {
  return slot_record(job, tag, qr.perm, qr.r, job.desc.nvar);
}

// packing of 256-bit words, packed structs msb first in the low bits

static void put(Word& word, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1)
      word[bit >> 5] |= mask;
    else
      word[bit >> 5] &= ~mask;
  }
}

static uint64_t get(const Word& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= uint64_t((word[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}

static int64_t get_signed(const Word& word, int lsb, int width) {
  const uint64_t raw = get(word, lsb, width);
  const uint64_t sign = uint64_t(1) << (width - 1);
  return static_cast<int64_t>((raw ^ sign)) - static_cast<int64_t>(sign);
}

// field widths of spt_slot_hdr_t, msb first
enum SlotField { kApri, kNvar, kTag, kLayers, kQamField, kPerm, kList, kSparse, kBudget, kClip, kClipRadius, kThrRadius,
                 kInvMant, kInvShift, kSlotFieldCount };
static const int kSlotWidths[kSlotFieldCount] = {1, 28, 8, 4, 16, 24, 5, 5, 20, 7, 36, 36, 17, 5};

static int slot_hdr_width() {
  int total = 0;
  for (int w : kSlotWidths) total += w;
  return total;
}

static int slot_lsb(int field) {
  int lsb = slot_hdr_width();
  for (int f = 0; f <= field; ++f) lsb -= kSlotWidths[f];
  return lsb;
}

// spt_load_hdr_t above the job part: rob, last_of_job, index, tag, tenant
constexpr int kRobWidth = 8;
constexpr int kIndexWidth = 16;

static void pack_slot_hdr(Word& word, const SlotRecord& slot) {
  uint64_t qam = 0;
  uint64_t perm = 0;
  for (int l = 0; l < kMaxLayers; ++l) {
    qam |= uint64_t(slot.qam[l] & 3) << (2 * l);
    perm |= uint64_t(slot.perm[l] & 7) << (3 * l);
  }
  const uint64_t values[kSlotFieldCount] = {uint64_t(slot.apri ? 1 : 0), slot.nvar, uint64_t(slot.tag), uint64_t(slot.layers), qam, perm,
                                            uint64_t(slot.list), uint64_t(slot.sparse), slot.budget,
                                            uint64_t(slot.clip), slot.clip_radius, slot.thr_radius,
                                            slot.inv_mant, uint64_t(slot.inv_shift)};
  for (int f = 0; f < kSlotFieldCount; ++f) put(word, slot_lsb(f), kSlotWidths[f], values[f]);
}

static void parse_slot_hdr(const Word& word, SlotRecord& slot) {
  auto field = [&](int f) { return get(word, slot_lsb(f), kSlotWidths[f]); };
  slot.apri = field(kApri) != 0;
  slot.nvar = field(kNvar);
  slot.tag = static_cast<int>(field(kTag));
  slot.layers = static_cast<int>(field(kLayers));
  const uint64_t qam = field(kQamField);
  const uint64_t perm = field(kPerm);
  for (int l = 0; l < kMaxLayers; ++l) {
    slot.qam[l] = static_cast<int>((qam >> (2 * l)) & 3);
    slot.perm[l] = static_cast<int>((perm >> (3 * l)) & 7);
  }
  slot.list = static_cast<int>(field(kList));
  slot.sparse = static_cast<int>(field(kSparse));
  slot.budget = static_cast<uint32_t>(field(kBudget));
  slot.clip = static_cast<int>(field(kClip));
  slot.clip_radius = field(kClipRadius);
  slot.thr_radius = field(kThrRadius);
  slot.inv_mant = field(kInvMant);
  slot.inv_shift = static_cast<int>(field(kInvShift));
}

static void put_cplx24(Word& word, int slot_index, const Cplx& value) {
  put(word, 48 * slot_index, 24, static_cast<uint64_t>(value.re));
  put(word, 48 * slot_index + 24, 24, static_cast<uint64_t>(value.im));
}

static Cplx get_cplx24(const Word& word, int slot_index) {
  return Cplx{get_signed(word, 48 * slot_index, 24), get_signed(word, 48 * slot_index + 24, 24)};
}

// spt_layer_const_t: rd, e, g, csm, csx
static void put_const(Word& word, int base, const LayerConst& lc) {
  put(word, base + 96, 24, static_cast<uint64_t>(lc.rd));
  put(word, base + 60, 36, static_cast<uint64_t>(lc.e));
  put(word, base + 24, 36, static_cast<uint64_t>(lc.g));
  put(word, base + 5, kCsmBits, static_cast<uint64_t>(lc.csm));
  put(word, base, 5, static_cast<uint64_t>(lc.csx));
}

static LayerConst get_const(const Word& word, int base) {
  LayerConst lc;
  lc.rd = static_cast<int64_t>(get(word, base + 96, 24));
  lc.e = static_cast<int64_t>(get(word, base + 60, 36));
  lc.g = static_cast<int64_t>(get(word, base + 24, 36));
  lc.csm = static_cast<int64_t>(get(word, base + 5, kCsmBits));
  lc.csx = static_cast<int64_t>(get(word, base, 5));
  return lc;
}

std::vector<Word> pack_slot(const SlotRecord& slot) {
  const int n = slot.layers;
  std::vector<Word> words(slot_words(n), Word{});
  pack_slot_hdr(words[0], slot);

  for (int k = 0; k < n; ++k) put_const(words[1 + k / 2], (k % 2) * 128, slot.lc[k]);

  const int rs_base = 1 + (n + 1) / 2;
  int entry = 0;
  for (int k = 0; k < n; ++k) {
    for (int m = k + 1; m < n; ++m, ++entry) put_cplx24(words[rs_base + entry / 5], entry % 5, slot.rs[k][m]);
  }
  return words;
}

std::vector<Word> pack_load(const LoadRecord& record) {
  const int n = record.slot.layers;
  std::vector<Word> words = pack_slot(record.slot);

  int lsb = slot_hdr_width();
  put(words[0], lsb, kRobWidth, uint64_t(record.rob));
  lsb += kRobWidth;
  put(words[0], lsb, 1, record.last_of_job ? 1 : 0);
  lsb += 1;
  put(words[0], lsb, kIndexWidth, uint64_t(record.index));
  lsb += kIndexWidth;
  put(words[0], lsb, 8, uint64_t(record.elem_tag));
  lsb += 8;
  put(words[0], lsb, 2, uint64_t(record.tenant));

  const int vec_base = static_cast<int>(words.size());
  words.resize(load_words(n), Word{});
  for (int k = 0; k < n; ++k) put_cplx24(words[vec_base + k / 5], k % 5, record.ybar[k]);

  // a-priori block after the vector words, 32 bytes a word
  const int apri_base = static_cast<int>(words.size());
  words.resize(elem_load_words(n, record.slot.apri), Word{});
  for (int w = 0; w < apri_words(n, record.slot.apri); ++w) {
    for (int i = 0; i < 32; ++i) put(words[apri_base + w], 8 * i, 8, static_cast<uint8_t>(record.apri[32 * w + i]));
  }
  return words;
}

LoadRecord parse_load(const std::vector<Word>& words) {
  LoadRecord record;
  parse_slot_hdr(words[0], record.slot);
  int lsb = slot_hdr_width();
  record.rob = static_cast<int>(get(words[0], lsb, kRobWidth));
  lsb += kRobWidth;
  record.last_of_job = get(words[0], lsb, 1) != 0;
  lsb += 1;
  record.index = static_cast<int>(get(words[0], lsb, kIndexWidth));
  lsb += kIndexWidth;
  record.elem_tag = static_cast<int>(get(words[0], lsb, 8));
  lsb += 8;
  record.tenant = static_cast<int>(get(words[0], lsb, 2));

  const int n = std::min(record.slot.layers, kMaxLayers);
  for (int k = 0; k < n; ++k) record.slot.lc[k] = get_const(words[1 + k / 2], (k % 2) * 128);
  const int rs_base = 1 + (n + 1) / 2;
  int entry = 0;
  for (int k = 0; k < n; ++k) {
    for (int m = k + 1; m < n; ++m, ++entry) record.slot.rs[k][m] = get_cplx24(words[rs_base + entry / 5], entry % 5);
  }
  const int vec_base = slot_words(n);
  for (int k = 0; k < n; ++k) record.ybar[k] = get_cplx24(words[vec_base + k / 5], k % 5);

  const int apri_base = load_words(n);
  for (int w = 0; w < apri_words(n, record.slot.apri); ++w) {
    if (apri_base + w >= static_cast<int>(words.size())) break;
    for (int i = 0; i < 32; ++i) record.apri[32 * w + i] = static_cast<int8_t>(get(words[apri_base + w], 8 * i, 8));
  }
  return record;
}

// tree arithmetic

uint64_t increment(int64_t b, const LayerConst& lc, int s) {
  const int64_t linear = rnd(b * b - 2 * b * lc.rd * s, 6);
  return static_cast<uint64_t>(usat(std::max<int64_t>(0, linear + lc.e * s * s + lc.g), 36));
}

int64_t residual(const LoadRecord& record, int k, bool imag, const std::array<int, kMaxLayers>& sr,
                 const std::array<int, kMaxLayers>& si) {
  const int n = record.slot.layers;
  int64_t b = imag ? record.ybar[k].im : record.ybar[k].re;
  for (int m = k + 1; m < n; ++m) {
    const Cplx& rs = record.slot.rs[k][m];
    b -= imag ? rs.im * sr[m] + rs.re * si[m] : rs.re * sr[m] - rs.im * si[m];
  }
  return sat(b, 26);
}

std::vector<int> child_order(int64_t b, const LayerConst& lc, int qam) {
  const int amax = qam_amax(qam);
  const int64_t c = (b * lc.csm) >> (24 - lc.csx);
  int64_t s0 = 2 * (c >> 9) + 1;
  s0 = std::min<int64_t>(amax, std::max<int64_t>(-amax, s0));
  const int dir = c >= 256 * s0 ? 1 : -1;

  std::vector<int> order;
  auto offer = [&](int64_t s) {
    if (s >= -amax && s <= amax) order.push_back(static_cast<int>(s));
  };
  offer(s0);
  for (int j = 1; j <= amax + 1; ++j) {
    offer(s0 + 2 * j * dir);
    offer(s0 - 2 * j * dir);
  }
  return order;
}

uint64_t llr_magnitude(uint64_t delta, const SlotRecord& slot, uint64_t limit) {
  const uint64_t scaled = (delta * slot.inv_mant + (uint64_t(1) << (slot.inv_shift + 15))) >> (slot.inv_shift + 16);
  return std::min(limit, scaled);
}

uint64_t llr_magnitude(uint64_t delta, const SlotRecord& slot) {
  return llr_magnitude(delta, slot, static_cast<uint64_t>(slot.clip));
}

static uint64_t sat_metric(uint64_t x) { return std::min(x, kMetricMax); }

static int apri_of(const LoadRecord& record, int layer, int label_index) {
  return record.slot.apri ? record.apri[8 * layer + label_index] : 0;
}

uint64_t penalty(const LoadRecord& record, int k, bool imag, int s) {
  const int layer = record.slot.perm[k];
  const int qam = record.slot.qam[layer];
  uint64_t sum = 0;
  for (int j = imag ? 1 : 0; j < qam_bits(qam); j += 2) {
    const int a = apri_of(record, layer, j);
    const int hard = a < 0 ? 1 : 0;
    if (label(qam, j >> 1, s) != hard) sum += static_cast<uint64_t>(a < 0 ? -a : a);
  }
  return sum * record.slot.nvar;
}

uint64_t list_radius(const LoadRecord& record) {
  int amax = 0;
  for (int l = 0; l < record.slot.layers && l < kMaxLayers; ++l) {
    for (int j = 0; j < qam_bits(record.slot.qam[l]); ++j) amax = std::max(amax, std::abs(apri_of(record, l, j)));
  }
  return sat_metric(record.slot.clip_radius + uint64_t(amax) * record.slot.nvar);
}

// depth-first search of one element

namespace {

constexpr uint64_t kRadiusInfinite = uint64_t(1) << 36;

struct Constraint {
  int depth = -1;
  int index = 0;
  int forbidden = 0;
};

struct Leaf {
  uint64_t metric = 0;
  std::array<int, kMaxLayers> sr{};
  std::array<int, kMaxLayers> si{};
};

class ElementSearch {
 public:
  explicit ElementSearch(const LoadRecord& record) : record_(record), slot_(record.slot) {
    n_ = slot_.layers;
    for (int k = 0; k < n_; ++k) inverse_[slot_.perm[k]] = k;
    for (int l = 0; l < n_; ++l) {
      const int qam = slot_.qam[l];
      for (int j = 0; j < qam_bits(qam); ++j) {
        BitInfo info;
        info.layer = inverse_[l];
        info.imag = j & 1;
        info.index = j >> 1;
        info.label = j;
        info.qam = qam;
        info.depth = 2 * (n_ - 1 - info.layer) + info.imag;
        info.apri = apri_of(record_, l, j);
        bits_.push_back(info);
      }
    }
    list_radius_ = list_radius(record_);
  }

  ElementResult run() {
    ElementResult result;
    const int total_bits = static_cast<int>(bits_.size());

    // list phase
    radius_ = kRadiusInfinite;
    const bool list_complete = descend(Constraint{}, [&](uint64_t p) { insert(p); });

    // a budget below the tree depth is malformed and reaches no leaf
    if (list_.empty()) {
      result.llr.assign(total_bits, 0);
      result.posterior.assign(total_bits, 0);
      result.ml_bits.assign(total_bits, 0);
      result.exhausted = true;
      result.nodes = nodes_;
      return result;
    }
    int ml = 0;
    for (int i = 1; i < static_cast<int>(list_.size()); ++i) {
      if (list_[i].metric < list_[ml].metric) ml = i;
    }
    ml_ = list_[ml];
    ml_bits_ = bits_of(ml_);
    lambda_.assign(total_bits, kMissing);
    for (const Leaf& leaf : list_) {
      const std::vector<int> values = bits_of(leaf);
      for (int b = 0; b < total_bits; ++b) {
        if (values[b] != ml_bits_[b]) lambda_[b] = std::min(lambda_[b], leaf.metric);
      }
    }

    result.list_complete = list_complete;
    result.list_lambda = lambda_;
    bool exhausted = !list_complete;
    if (list_complete) exhausted = !repeated_tree_search(result.selected);

    // posterior, then the extrinsic byte
    result.llr.resize(total_bits);
    result.posterior.resize(total_bits);
    for (int b = 0; b < total_bits; ++b) {
      const int a = bits_[b].apri;
      const uint64_t limit = static_cast<uint64_t>(slot_.clip + std::abs(a));
      uint64_t magnitude = limit;
      if (lambda_[b] != kMissing) {
        const uint64_t delta = std::min(reading::delta_floor(lambda_[b], ml_.metric), list_radius_);
        magnitude = llr_magnitude(delta, slot_, limit);
      }
      const int posterior = ml_bits_[b] ? -static_cast<int>(magnitude) : static_cast<int>(magnitude);
      result.posterior[b] = posterior;
      result.llr[b] = std::min(slot_.clip, std::max(-slot_.clip, posterior - a));
    }
    result.ml_bits = ml_bits_;
    result.exhausted = exhausted;
    result.nodes = nodes_;
    result.ml_metric = ml_.metric;
    return result;
  }

 private:
  static constexpr uint64_t kMissing = kLambdaMissing;

  struct BitInfo {
    int layer;
    int imag;
    int index;
    int label;
    int qam;
    int depth;
    int apri;
  };

  int level_qam(int d) const { return slot_.qam[slot_.perm[n_ - 1 - d / 2]]; }

  std::vector<int> bits_of(const Leaf& leaf) const {
    std::vector<int> values(bits_.size());
    for (size_t b = 0; b < bits_.size(); ++b) {
      const BitInfo& info = bits_[b];
      const int s = info.imag ? leaf.si[info.layer] : leaf.sr[info.layer];
      values[b] = label(info.qam, info.index, s);
    }
    return values;
  }

  void child_order_at(int d, int64_t b, const Constraint& constraint) {
    const int k = n_ - 1 - d / 2;
    const int qam = level_qam(d);
    std::vector<int>& order = children_[d];
    order = child_order(b, slot_.lc[k], qam);
    if (constraint.depth == d && reading::kSkippedLeaveOrder) {
      order.erase(std::remove_if(order.begin(), order.end(),
                                 [&](int s) { return label(qam, constraint.index, s) == constraint.forbidden; }),
                  order.end());
    }
    position_[d] = 0;
  }

  void start(int d, const Constraint& constraint) {
    const int k = n_ - 1 - d / 2;
    residual_[d] = residual(record_, k, d & 1, sr_, si_);
    child_order_at(d, residual_[d], constraint);
  }

  void fix(int d, int s) {
    const int k = n_ - 1 - d / 2;
    if (d & 1)
      si_[k] = s;
    else
      sr_[k] = s;
  }

  // returns false when the budget ran out
  template <typename OnLeaf>
  bool descend(const Constraint& constraint, OnLeaf on_leaf) {
    const int last = 2 * n_ - 1;
    int d = 0;
    pd_[0] = 0;
    start(0, constraint);
    for (;;) {
      if (position_[d] == children_[d].size()) {
        if (d == 0) return true;
        --d;
        continue;
      }
      if (nodes_ == slot_.budget) return false;
      const int s = children_[d][position_[d]++];
      ++nodes_;
      const int k = n_ - 1 - d / 2;
      const uint64_t distance = increment(residual_[d], slot_.lc[k], s);
      const uint64_t q = sat_metric(pd_[d] + distance);
      if (q >= radius_) {
        position_[d] = children_[d].size();
        continue;
      }

      // a child inside the radius by distance alone but not with its penalty yields nothing,
      // and its siblings still follow
      const uint64_t p = sat_metric(pd_[d] + sat_metric(distance + penalty(record_, k, d & 1, s)));
      if (p >= radius_) continue;
      fix(d, s);
      if (d == last) {
        on_leaf(p);
        continue;
      }
      pd_[d + 1] = p;
      ++d;
      start(d, constraint);
    }
  }

  void insert(uint64_t p) {
    Leaf leaf;
    leaf.metric = p;
    leaf.sr = sr_;
    leaf.si = si_;
    const size_t capacity = static_cast<size_t>(slot_.list);
    if (list_.size() < capacity) {
      list_.push_back(leaf);
    } else {
      size_t worst = 0;
      for (size_t i = 1; i < list_.size(); ++i) {
        if (list_[i].metric > list_[worst].metric) worst = i;
      }
      list_[worst] = leaf;
    }
    uint64_t best = list_[0].metric;
    uint64_t largest = list_[0].metric;
    for (const Leaf& entry : list_) {
      best = std::min(best, entry.metric);
      largest = std::max(largest, entry.metric);
    }
    radius_ = sat_metric(best + list_radius_);
    if (list_.size() == capacity) radius_ = std::min(radius_, largest);
  }

  // returns false when the budget ran out
  bool repeated_tree_search(std::vector<int>& selected) {
    const int total_bits = static_cast<int>(bits_.size());
    std::vector<int> tree_order(total_bits);
    for (int b = 0; b < total_bits; ++b) tree_order[b] = b;
    std::stable_sort(tree_order.begin(), tree_order.end(), [&](int x, int y) {
      if (bits_[x].depth != bits_[y].depth) return bits_[x].depth < bits_[y].depth;
      return bits_[x].label < bits_[y].label;
    });

    selected.clear();
    for (int b : tree_order) {
      if (lambda_[b] == kMissing) selected.push_back(b);
    }
    for (int b : tree_order) {
      if (lambda_[b] == kMissing) continue;
      const int64_t delta = static_cast<int64_t>(lambda_[b]) - static_cast<int64_t>(ml_.metric);
      const int64_t extrinsic = (ml_bits_[b] ? -delta : delta) - int64_t(bits_[b].apri) * int64_t(slot_.nvar);
      if (std::abs(extrinsic) < static_cast<int64_t>(slot_.thr_radius)) selected.push_back(b);
    }
    if (selected.size() > static_cast<size_t>(slot_.sparse)) selected.resize(slot_.sparse);
    const std::vector<uint64_t> list_lambda = lambda_;

    for (int b : selected) {
      const uint64_t bit_radius = slot_.clip_radius + uint64_t(std::abs(bits_[b].apri)) * slot_.nvar;
      const uint64_t ceiling = sat_metric(ml_.metric + bit_radius);
      const uint64_t lambda = reading::kRadiusFromCurrentLambda ? lambda_[b] : list_lambda[b];
      radius_ = lambda == kMissing ? ceiling : std::min(lambda, ceiling);
      Constraint constraint;
      constraint.depth = bits_[b].depth;
      constraint.index = bits_[b].index;
      constraint.forbidden = ml_bits_[b];
      const bool complete = descend(constraint, [&](uint64_t p) {
        Leaf leaf;
        leaf.sr = sr_;
        leaf.si = si_;
        const std::vector<int> values = bits_of(leaf);
        for (int x = 0; x < total_bits; ++x) {
          if (values[x] != ml_bits_[x]) lambda_[x] = std::min(lambda_[x], p);
        }
        radius_ = p;
      });
      if (!complete) return false;
    }
    return true;
  }

  const LoadRecord& record_;
  const SlotRecord& slot_;
  int n_ = 0;
  std::array<int, kMaxLayers> inverse_{};
  std::vector<BitInfo> bits_;

  std::array<int, kMaxLayers> sr_{};
  std::array<int, kMaxLayers> si_{};
  std::array<std::vector<int>, kMaxLevels> children_;
  std::array<size_t, kMaxLevels> position_{};
  std::array<int64_t, kMaxLevels> residual_{};
  std::array<uint64_t, kMaxLevels + 1> pd_{};
  uint32_t nodes_ = 0;
  uint64_t radius_ = kRadiusInfinite;
  uint64_t list_radius_ = 0;

  std::vector<Leaf> list_;
  Leaf ml_;
  std::vector<int> ml_bits_;
  std::vector<uint64_t> lambda_;
};

}  // namespace

ElementResult search_element(const LoadRecord& record) {
  ElementSearch search(record);
  return search.run();
}

}  // namespace spt
