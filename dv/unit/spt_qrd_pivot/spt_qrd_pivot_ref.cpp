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

// a and q: lane * 2 + part, part 0 real; q = sat16(rnd(a inv, shift)) per part
void spt_qrd_pivot_q(int lanes, const int* a, int inv, int shift, int* q) {
  for (int index = 0; index < 2 * lanes; index++) {
    q[index] = static_cast<int>(sat(rnd(int64_t(a[index]) * inv, shift), 16));
  }
}

// squared magnitudes of one chunk added to the column norm
void spt_qrd_pivot_norm(int lanes, const int* a, long long* norm) {
  for (int index = 0; index < 2 * lanes; index++) {
    *norm += int64_t(a[index]) * a[index];
  }
}

}
