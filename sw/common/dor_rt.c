// Runtime helpers that the compiler may call
#include "dor_rt.h"

void *memset(void *dest, int value, size_t count) {
  uint8_t *out = dest;
  while (count--) *out++ = (uint8_t)value;
  return dest;
}

void *memcpy(void *dest, const void *src, size_t count) {
  uint8_t *out = dest;
  const uint8_t *in = src;
  while (count--) *out++ = *in++;
  return dest;
}
