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

// q and y: lane * 2 + part, part 0 real; ybar = sat24(rnd(sum of conj(q) y, 11))
void spt_rot_mac_ref(int lanes, const int* q, const int* y, int* ybar) {
  int64_t re = 0;
  int64_t im = 0;
  for (int lane = 0; lane < lanes; lane++) {
    const int64_t q_re = q[2 * lane];
    const int64_t q_im = q[2 * lane + 1];
    const int64_t y_re = y[2 * lane];
    const int64_t y_im = y[2 * lane + 1];
    re += q_re * y_re + q_im * y_im;
    im += q_re * y_im - q_im * y_re;
  }
  ybar[0] = static_cast<int>(sat(rnd(re, 11), 24));
  ybar[1] = static_cast<int>(sat(rnd(im, 11), 24));
}

}
