#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <random>

namespace {

using i64 = int64_t;
using u64 = uint64_t;

constexpr int kRows = 72;
constexpr int kPorts = 64;
constexpr int kMaxLayers = 8;
constexpr int kBeatWords = 8;
constexpr int kSlotBeats = 11;

struct Cplx {
  i64 re = 0;
  i64 im = 0;
};

i64 rnd(i64 x, int k) { return (x + (i64(1) << (k - 1))) >> k; }

i64 sat(i64 x, int w) {
  const i64 hi = (i64(1) << (w - 1)) - 1;
  const i64 lo = -(i64(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

i64 usat(i64 x, int w) {
  const i64 hi = (i64(1) << w) - 1;
  return x < 0 ? 0 : (x > hi ? hi : x);
}

u64 isqrt(u64 x) {
  u64 r = static_cast<u64>(std::sqrt(static_cast<long double>(x)));
  while (r * r > x) r--;
  while ((r + 1) * (r + 1) <= x) r++;
  return r;
}

int bitlen(u64 x) {
  int n = 0;
  while (x) {
    n++;
    x >>= 1;
  }
  return n;
}

const int kAmax[4] = {1, 3, 7, 15};
const i64 kScale[4] = {46341, 20724, 10112, 5026};
const i64 kEnergy[4] = {32768, 6554, 1560, 386};

struct Writer {
  uint32_t* words;
  int bit = 0;
  void put(u64 value, int width) {
    for (int b = 0; b < width; b++) {
      if ((value >> b) & 1) words[(bit + b) / 32] |= 1u << ((bit + b) % 32);
    }
    bit += width;
  }
};

}  // namespace

extern "C" {

// chan: codes, (j * 64 + i) * 2 + part; qam: 2 bits per layer; hdr: tag, list, sparse,
// budget, clip, clip_radius lo/hi, thr_radius lo/hi, inv_mant, inv_shift.
// perm[8]; q: (k * 64 + i) * 2 + part; rdiag[8]; rraw: (k * 8 + j) * 2 + part;
// rec: beat * 8 + word, 11 beats.
void spt_qrd_ref_group(int n, int qam, int nvar, const int* chan, const int* hdr, int* perm,
                       int* q, int* rdiag, int* rraw, int* rec) {
  Cplx a[kMaxLayers][kRows];
  u64 norm[kMaxLayers];
  bool chosen[kMaxLayers] = {};
  Cplx rr[kMaxLayers][kMaxLayers];
  u64 rd_raw[kMaxLayers] = {};
  int layer_qam[kMaxLayers];
  int pm[kMaxLayers] = {};

  for (int l = 0; l < kMaxLayers; l++) layer_qam[l] = (qam >> (2 * l)) & 3;
  const u64 sigma = isqrt(u64(uint32_t(nvar)) * 256);

  // augmented matrix and norms
  for (int j = 0; j < n; j++) {
    norm[j] = 0;
    for (int i = 0; i < kRows; i++) {
      Cplx v;
      if (i < kPorts) {
        v.re = sat(i64(chan[(j * kPorts + i) * 2]) * 16, 24);
        v.im = sat(i64(chan[(j * kPorts + i) * 2 + 1]) * 16, 24);
      } else if (i == kPorts + j) {
        v.re = i64(sigma);
      }
      a[j][i] = v;
      norm[j] += u64(v.re * v.re + v.im * v.im);
    }
  }

  std::memset(q, 0, sizeof(int) * kMaxLayers * kPorts * 2);
  std::memset(rraw, 0, sizeof(int) * kMaxLayers * kMaxLayers * 2);
  for (int k = 0; k < kMaxLayers; k++) {
    perm[k] = 0;
    rdiag[k] = 0;
  }

  // modified gram-schmidt with least-norm pivots
  for (int k = 0; k < n; k++) {
    int p = -1;
    for (int j = 0; j < n; j++) {
      if (!chosen[j] && (p < 0 || norm[j] < norm[p])) p = j;
    }
    pm[k] = p;
    perm[k] = p;
    chosen[p] = true;

    u64 nrm = 0;
    for (int i = 0; i < kRows; i++) nrm += u64(a[p][i].re * a[p][i].re + a[p][i].im * a[p][i].im);
    const u64 r = isqrt(nrm);
    const int t = bitlen(r);
    const u64 inv = (u64(1) << (t + 17)) / r;
    rd_raw[k] = r;
    rdiag[k] = int(r);

    Cplx qk[kRows];
    for (int i = 0; i < kRows; i++) {
      qk[i].re = sat(rnd(a[p][i].re * i64(inv), t + 2), 16);
      qk[i].im = sat(rnd(a[p][i].im * i64(inv), t + 2), 16);
      if (i < kPorts) {
        q[(k * kPorts + i) * 2] = int(qk[i].re);
        q[(k * kPorts + i) * 2 + 1] = int(qk[i].im);
      }
    }

    for (int j = 0; j < n; j++) {
      if (chosen[j]) continue;
      i64 xr = 0;
      i64 xi = 0;
      for (int i = 0; i < kRows; i++) {
        xr += qk[i].re * a[j][i].re + qk[i].im * a[j][i].im;
        xi += qk[i].re * a[j][i].im - qk[i].im * a[j][i].re;
      }
      Cplx rkj;
      rkj.re = sat(rnd(xr, 15), 24);
      rkj.im = sat(rnd(xi, 15), 24);
      rr[k][j] = rkj;
      rraw[(k * kMaxLayers + j) * 2] = int(rkj.re);
      rraw[(k * kMaxLayers + j) * 2 + 1] = int(rkj.im);
      for (int i = 0; i < kRows; i++) {
        const i64 pr = rkj.re * qk[i].re - rkj.im * qk[i].im;
        const i64 pi = rkj.re * qk[i].im + rkj.im * qk[i].re;
        a[j][i].re = sat(a[j][i].re - rnd(pr, 15), 24);
        a[j][i].im = sat(a[j][i].im - rnd(pi, 15), 24);
      }
      const i64 down = i64(norm[j]) - rkj.re * rkj.re - rkj.im * rkj.im;
      norm[j] = down < 0 ? 0 : u64(down);
    }
  }

  // level constants
  struct Level {
    u64 rd, e, g, csm, csx;
  } level[kMaxLayers] = {};
  const i64 w = i64(uint32_t(nvar));
  for (int k = 0; k < n; k++) {
    const int qk = layer_qam[pm[k]];
    const i64 rd = usat(rnd(i64(rd_raw[k]) * kScale[qk], 16), 24);
    const i64 sc2 = rnd(w * kEnergy[qk], 14);
    i64 e = rnd(rd * rd, 6) - sc2;
    e = usat(e < 0 ? 0 : e, 36);
    const i64 g = usat(sc2 * kAmax[qk] * kAmax[qk], 36);
    u64 csm = (u64(1) << 19) - 1;
    u64 csx = 17;
    if (e != 0) {
      const unsigned __int128 quo = ((unsigned __int128)u64(rd) << 26) / u64(e);
      int length = 0;
      while (length < 128 && (quo >> length) != 0) length++;
      csx = u64(std::min(17, std::max(0, length - 19)));
      const unsigned __int128 mant = quo >> csx;
      if (mant < csm) csm = u64(mant);
    }
    level[k] = {u64(rd), u64(e), u64(g), csm, csx};
  }

  // slot record
  std::memset(rec, 0, sizeof(int) * kSlotBeats * kBeatWords);
  {
    uint32_t* beat = reinterpret_cast<uint32_t*>(rec);
    Writer wr{beat};
    wr.put(u64(uint32_t(hdr[10])), 5);                                   // inv_shift
    wr.put(u64(uint32_t(hdr[9])), 17);                                   // inv_mant
    wr.put(u64(uint32_t(hdr[7])) | (u64(uint32_t(hdr[8])) << 32), 36);  // thr_radius
    wr.put(u64(uint32_t(hdr[5])) | (u64(uint32_t(hdr[6])) << 32), 36);  // clip_radius
    wr.put(u64(uint32_t(hdr[4])), 7);                                    // clip
    wr.put(u64(uint32_t(hdr[3])), 20);                                   // budget
    wr.put(u64(uint32_t(hdr[2])), 5);                                    // sparse
    wr.put(u64(uint32_t(hdr[1])), 5);                                    // list
    for (int k = 0; k < kMaxLayers; k++) wr.put(k < n ? u64(pm[k]) : 0, 3);  // perm
    wr.put(u64(uint32_t(qam) & 0xffff), 16);                             // qam
    wr.put(u64(n), 4);                                                   // layers
    wr.put(u64(uint32_t(hdr[0])), 8);                                    // tag
    wr.put(u64(uint32_t(nvar)), 28);                                     // nvar
    wr.put(0, 1);                                                        // apri, unflagged jobs only
  }
  for (int k = 0; k < n; k++) {
    uint32_t* beat = reinterpret_cast<uint32_t*>(rec) + (1 + k / 2) * kBeatWords;
    Writer wr{beat, (k % 2) * 128};
    wr.put(level[k].csx, 5);
    wr.put(level[k].csm, 19);
    wr.put(level[k].g, 36);
    wr.put(level[k].e, 36);
    wr.put(level[k].rd, 24);
  }
  int index = 0;
  const int first = 1 + (n + 1) / 2;
  for (int k = 0; k < n; k++) {
    for (int m = k + 1; m < n; m++) {
      const int j = pm[m];
      const i64 c = kScale[layer_qam[j]];
      const i64 re = sat(rnd(rr[k][j].re * c, 16), 24);
      const i64 im = sat(rnd(rr[k][j].im * c, 16), 24);
      uint32_t* beat = reinterpret_cast<uint32_t*>(rec) + (first + index / 5) * kBeatWords;
      Writer wr{beat, (index % 5) * 48};
      wr.put(u64(re) & 0xffffff, 24);
      wr.put(u64(im) & 0xffffff, 24);
      index++;
    }
  }
}

// Rayleigh channel codes with unit mean power per entry scaled by amp, from a fixed seed
void spt_qrd_ref_rayleigh(int seed, int n, double amp, int* chan) {
  std::mt19937 gen{static_cast<uint32_t>(seed)};
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  for (int j = 0; j < kMaxLayers; j++) {
    for (int i = 0; i < kPorts; i++) {
      for (int part = 0; part < 2; part++) {
        double v = j < n ? normal(gen) * amp * 2048.0 : 0.0;
        long code = std::lround(v);
        if (code > 32767) code = 32767;
        if (code < -32768) code = -32768;
        chan[(j * kPorts + i) * 2 + part] = int(code);
      }
    }
  }
}

int spt_qrd_ref_sigma(int nvar) { return int(isqrt(u64(uint32_t(nvar)) * 256)); }
}
