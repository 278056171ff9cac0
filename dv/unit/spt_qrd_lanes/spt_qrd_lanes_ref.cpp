#include <cstdint>

namespace {

int64_t rnd(int64_t x, int k) { return (x + (int64_t(1) << (k - 1))) >> k; }

int64_t sat(int64_t x, int w) {
  const int64_t hi = (int64_t(1) << (w - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

}  // namespace

extern "C" {

// a and q: lane * 2 + part, part 0 real; a_j = sat24(a_j - rnd(r q, 15)) per part
void spt_qrd_lanes_update(int lanes, const int* a, const int* q, const int* r, int* out) {
  for (int lane = 0; lane < lanes; lane++) {
    const int64_t q_re = q[2 * lane];
    const int64_t q_im = q[2 * lane + 1];
    const int64_t prod_re = int64_t(r[0]) * q_re - int64_t(r[1]) * q_im;
    const int64_t prod_im = int64_t(r[0]) * q_im + int64_t(r[1]) * q_re;
    out[2 * lane] = static_cast<int>(sat(a[2 * lane] - rnd(prod_re, 15), 24));
    out[2 * lane + 1] = static_cast<int>(sat(a[2 * lane + 1] - rnd(prod_im, 15), 24));
  }
}

// exact sum of conj(q) a over the lanes of one chunk, added to the column's sum
void spt_qrd_lanes_dot(int lanes, const int* a, const int* q, long long* sum_re, long long* sum_im) {
  for (int lane = 0; lane < lanes; lane++) {
    const int64_t q_re = q[2 * lane];
    const int64_t q_im = q[2 * lane + 1];
    const int64_t a_re = a[2 * lane];
    const int64_t a_im = a[2 * lane + 1];
    *sum_re += q_re * a_re + q_im * a_im;
    *sum_im += q_re * a_im - q_im * a_re;
  }
}

// r = sat24(rnd(x, 15)) per part
int spt_qrd_lanes_r(long long sum) { return static_cast<int>(sat(rnd(sum, 15), 24)); }

}
