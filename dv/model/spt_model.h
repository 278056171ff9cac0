#ifndef SPT_MODEL_H
#define SPT_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace spt {

constexpr int kPorts = 64;
constexpr int kMaxLayers = 8;
constexpr int kMaxLevels = 2 * kMaxLayers;
constexpr int kMaxBits = 64;
constexpr int kMaxList = 16;
constexpr int kQrdRows = 72;
constexpr int kMaxLoadWords = 13;
constexpr int kMaxApriWords = 2;
constexpr int kMaxElemLoadWords = kMaxLoadWords + kMaxApriWords;
constexpr int kMaxSlotWords = 11;
constexpr int kWordInts = 8;
constexpr uint64_t kMetricMax = (uint64_t(1) << 36) - 1;
constexpr int kCsmBits = 19;
constexpr int kCsxMax = 17;

enum Qam { kQpsk = 0, kQam16 = 1, kQam64 = 2, kQam256 = 3 };

enum Fault {
  kFaultNone = 0,
  kFaultElems = 1,
  kFaultLayers = 2,
  kFaultGroup = 3,
  kFaultNvar = 4,
  kFaultList = 5,
  kFaultSparse = 6,
  kFaultBudget = 7,
  kFaultEarlyLast = 8,
  kFaultLateLast = 9,
  kFaultOverrun = 10,
  kFaultCut = 11,
  kFaultFormat = 12
};

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

// one 256-bit record word, int i holding bits [32i+31:32i]
using Word = std::array<uint32_t, kWordInts>;

// integer helpers of the numeric conventions
int64_t rnd(int64_t x, int k);
int64_t sat(int64_t x, int width);
int64_t usat(int64_t x, int width);
uint64_t isqrt(uint64_t x);
int bitlen(uint64_t x);

// qam tables
int qam_bits(int qam);
int qam_amax(int qam);
int64_t qam_scale(int qam);
int64_t qam_energy(int qam);
int qam_from_order(int order);
int label(int qam, int index, int s);
int min_group(int layers);
int load_words(int layers);
int load_beats(int layers);

// load length of an element, a-priori words included when it belongs to a flagged job
int apri_words(int layers, bool apri);
int elem_load_words(int layers, bool apri);
int elem_load_beats(int layers, bool apri);

// coded bits of an element and the beats of its a-priori unit
int coded_bits(const std::array<int, kMaxLayers>& qam, int layers);
int apri_beats(const std::array<int, kMaxLayers>& qam, int layers);

// One signed a-priori byte per coded bit. In stream order byte i is the llr of output bit i, as
// the a-priori stream and the output carry it. In block order byte 8l + j is the llr of label j of
// original layer l, zero for labels from Qm on and for layers from n on.
using ApriBytes = std::array<int8_t, kMaxBits>;

ApriBytes apri_block(const ApriBytes& stream, const std::array<int, kMaxLayers>& qam, int layers);
ApriBytes apri_stream(const ApriBytes& block, const std::array<int, kMaxLayers>& qam, int layers);

// stream-order bytes of one a-priori unit from its beats, four 32-bit words a beat, word w
// holding bytes 4w to 4w+3; bytes from bits on are zero
ApriBytes apri_unit(const uint32_t* words, int bits);

// descriptor as staged in the tenant page
struct Descriptor {
  uint32_t elems = 0;
  uint32_t group = 0;
  uint32_t layers = 0;
  std::array<int, kMaxLayers> qam{};
  uint32_t nvar = 0;
  uint32_t list = 0;
  uint32_t sparse = 0;
  uint32_t budget = 0;
  bool apri = false;
};

// queue entry: snapshot and derived constants
struct JobConst {
  Descriptor desc;
  int clip = 64;
  int threshold = 8;
  uint32_t budget_eff = 0;
  uint64_t sigma = 0;
  uint64_t inv_mant = 0;
  int inv_shift = 0;
  uint64_t clip_radius = 0;
  uint64_t thr_radius = 0;
  int fault = kFaultNone;
};

JobConst job_constants(const Descriptor& desc, int clip, int threshold, uint32_t budget_cap);
int validate(const Descriptor& desc, uint32_t budget_eff);

struct LayerConst {
  int64_t rd = 0;
  int64_t e = 0;
  int64_t g = 0;
  int64_t csm = 0;
  int64_t csx = 0;
};

void center_scale(LayerConst& lc);

// result of the sorted regularized qr of one group
struct QrdResult {
  int layers = 0;
  std::array<int, kMaxLayers> perm{};
  std::array<std::array<Cplx, kQrdRows>, kMaxLayers> q{};
  std::array<std::array<Cplx, kMaxLayers>, kMaxLayers> r{};
};

// channel codes h[row][column], column = original layer
using Channel = std::array<std::array<Cplx, kMaxLayers>, kPorts>;
using Received = std::array<Cplx, kPorts>;

QrdResult qrd_group(const Channel& h, int layers, uint64_t sigma);
std::array<Cplx, kMaxLayers> rotate(const QrdResult& qr, const Received& y);

// slot part of the load record: the job part of the header, constants and rs
struct SlotRecord {
  bool apri = false;
  uint64_t nvar = 0;
  int tag = 0;
  int layers = 0;
  std::array<int, kMaxLayers> qam{};
  std::array<int, kMaxLayers> perm{};
  int list = 1;
  int sparse = 0;
  uint32_t budget = 0;
  int clip = 64;
  uint64_t clip_radius = 0;
  uint64_t thr_radius = 0;
  uint64_t inv_mant = 0;
  int inv_shift = 0;
  std::array<LayerConst, kMaxLayers> lc{};
  std::array<std::array<Cplx, kMaxLayers>, kMaxLayers> rs{};
};

// load-bus record of one element; apri is the block-order a-priori block, used when slot.apri is set
struct LoadRecord {
  int tenant = 0;
  int elem_tag = 0;
  int index = 0;
  bool last_of_job = false;
  int rob = 0;
  SlotRecord slot;
  std::array<Cplx, kMaxLayers> ybar{};
  ApriBytes apri{};
};

// marks the element as one of a flagged job and gives it the a-priori bytes of its stream unit
void set_apri(LoadRecord& record, const ApriBytes& stream);

// r f4 in sorted order (r[k][m], m >= k), regularization variance w in code^2
void level_constants(SlotRecord& slot, const std::array<std::array<Cplx, kMaxLayers>, kMaxLayers>& r,
                     uint64_t w);
SlotRecord slot_record(const JobConst& job, int tag, const std::array<int, kMaxLayers>& perm,
                       const std::array<std::array<Cplx, kMaxLayers>, kMaxLayers>& r, uint64_t w);
SlotRecord slot_record(const JobConst& job, int tag, const QrdResult& qr);

std::vector<Word> pack_slot(const SlotRecord& slot);
std::vector<Word> pack_load(const LoadRecord& record);
LoadRecord parse_load(const std::vector<Word>& words);

constexpr uint64_t kLambdaMissing = ~uint64_t(0);

// bits are numbered in output order; llr holds the output bytes (the extrinsic llr of a flagged
// element), posterior the posterior llr LD as a signed value up to 255 in magnitude; selected
// lists the constrained searches in the order run
struct ElementResult {
  std::vector<int> llr;
  std::vector<int> posterior;
  std::vector<int> ml_bits;
  bool exhausted = false;
  uint32_t nodes = 0;
  uint64_t ml_metric = 0;
  bool list_complete = false;
  std::vector<uint64_t> list_lambda;
  std::vector<int> selected;
};

// the increment of one real level, exposed for independent checks
uint64_t increment(int64_t b, const LayerConst& lc, int s);
int64_t residual(const LoadRecord& record, int k, bool imag, const std::array<int, kMaxLayers>& sr,
                 const std::array<int, kMaxLayers>& si);
uint64_t llr_magnitude(uint64_t delta, const SlotRecord& slot);
uint64_t llr_magnitude(uint64_t delta, const SlotRecord& slot, uint64_t limit);
uint64_t penalty(const LoadRecord& record, int k, bool imag, int s);
uint64_t list_radius(const LoadRecord& record);
std::vector<int> child_order(int64_t b, const LayerConst& lc, int qam);

ElementResult search_element(const LoadRecord& record);

}  // namespace spt

#endif
