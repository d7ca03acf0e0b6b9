// Host floating-point reference

#ifndef HOST_FP_H
#define HOST_FP_H

#include <cmath>
#include <cstdint>
#include <cstring>

// Add two encodings of one width on the host, returning the canonical quiet NaN for a NaN sum
// The sum passes through a volatile so that it is rounded to the width before it is read back.
template <typename Float, typename Bits>
Bits host_add(Bits a, Bits b, Bits nan) {
  Float x;
  Float y;
  std::memcpy(&x, &a, sizeof x);
  std::memcpy(&y, &b, sizeof y);
  volatile Float sum = x + y;
  const Float result = sum;
  if (std::isnan(result)) return nan;
  Bits bits;
  std::memcpy(&bits, &result, sizeof bits);
  return bits;
}

// Add in the job precision, single in the low 32 bits or double
inline uint64_t add_bits(bool b32, uint64_t a, uint64_t b) {
  if (b32) return host_add<float, uint32_t>(static_cast<uint32_t>(a), static_cast<uint32_t>(b), 0x7FC00000U);
  return host_add<double, uint64_t>(a, b, 0x7FF8000000000000ULL);
}

#endif
