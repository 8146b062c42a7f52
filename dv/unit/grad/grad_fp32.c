/* FP32 addition of the host, for expected values of the gradient testbenches */

#include <stdint.h>
#include <string.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

uint32_t grad_fp32_add(uint32_t a, uint32_t b) {
  float x;
  float y;
  float sum;
  uint32_t bits;

  memcpy(&x, &a, sizeof x);
  memcpy(&y, &b, sizeof y);
  sum = x + y;
  memcpy(&bits, &sum, sizeof bits);
  return bits;
}

#ifdef __cplusplus
}
#endif
