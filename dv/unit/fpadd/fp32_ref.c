#include <fenv.h>
#include <float.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#if defined(__x86_64__)
#include <xmmintrin.h>
#endif

/*
 * the host's binary32 addition is only a valid reference in round-to-nearest-even with subnormals kept.
 * The build refuses fast-math and excess precision, bk_ref_fp32_init() selects FE_TONEAREST, clears FTZ
 * and DAZ in MXCSR and then checks a subnormal sum and a tie, and every add checks MXCSR again.
 */
#if defined(__FAST_MATH__)
#error "the reference must not be built with -ffast-math"
#endif
#if FLT_EVAL_METHOD != 0
#error "the reference needs binary32 arithmetic without excess precision"
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define CSR_FTZ 0x8000u
#define CSR_DAZ 0x0040u
#define QUIET_NAN 0x7fc00000u

static unsigned mode_faults;

static float from_bits(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* returns 0 when the host adds as IEEE 754 requires, 1 otherwise */
int bk_ref_fp32_init(void) {
  if (fesetround(FE_TONEAREST) != 0) {
    fprintf(stderr, "fp32_ref: cannot select round to nearest\n");
    return 1;
  }
#if defined(__x86_64__)
  _mm_setcsr(_mm_getcsr() & ~(CSR_FTZ | CSR_DAZ));
  if ((_mm_getcsr() & (CSR_FTZ | CSR_DAZ)) != 0) {
    fprintf(stderr, "fp32_ref: FTZ or DAZ is set in MXCSR (0x%08x)\n", _mm_getcsr());
    return 1;
  }
#endif
  volatile float tiny_a = from_bits(0x00000003u);
  volatile float tiny_b = from_bits(0x00000005u);
  volatile float tiny_sum = tiny_a + tiny_b;
  if (to_bits(tiny_sum) != 0x00000008u) {
    fprintf(stderr, "fp32_ref: subnormal sum came back as 0x%08x\n", to_bits(tiny_sum));
    return 1;
  }
  volatile float tie_a = from_bits(0x3f800001u);
  volatile float tie_b = from_bits(0x33800000u);
  volatile float tie_sum = tie_a + tie_b;
  if (to_bits(tie_sum) != 0x3f800002u || fegetround() != FE_TONEAREST) {
    fprintf(stderr, "fp32_ref: rounding is not to nearest even\n");
    return 1;
  }
  return 0;
}

/* the simulator could change the mode between calls, so it is checked on every add */
uint32_t bk_ref_fp32_add(uint32_t a, uint32_t b) {
#if defined(__x86_64__)
  if ((_mm_getcsr() & (CSR_FTZ | CSR_DAZ)) != 0) mode_faults++;
#endif
  if (fegetround() != FE_TONEAREST) mode_faults++;
  volatile float x = from_bits(a);
  volatile float y = from_bits(b);
  volatile float sum = x + y;
  uint32_t bits = to_bits(sum);
  if (((bits >> 23) & 0xffu) == 0xffu && (bits & 0x7fffffu) != 0) bits = QUIET_NAN;
  return bits;
}

unsigned bk_ref_fp32_mode_faults(void) { return mode_faults; }

uint32_t bk_ref_int32_add(uint32_t a, uint32_t b) { return (uint32_t)((uint64_t)a + (uint64_t)b); }

#ifdef __cplusplus
}
#endif
