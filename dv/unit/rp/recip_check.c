/* Exhaustive proof of the TIMER reciprocal: for every TIMER 1..65535 and every
 * age 0..65535, (age * m) >> (16 + l) equals age / TIMER, with l = ceil(log2 TIMER)
 * and m = ceil(2^(16+l) / TIMER) as gv_timer_recip computes them. */
#include <stdint.h>
#include <stdio.h>

int main(void) {
  uint64_t checked = 0;
  for (uint32_t timer = 1; timer <= 65535; timer++) {
    uint32_t shift = 0;
    while ((1u << shift) < timer) shift++;
    uint64_t mul = ((1ull << (16 + shift)) + timer - 1) / timer;
    if (mul < (1ull << 16) || mul >= (1ull << 17)) {
      printf("FAIL: timer %u multiplier %llu outside 17 bits\n", timer, (unsigned long long)mul);
      return 1;
    }
    for (uint32_t age = 0; age <= 65535; age++) {
      uint64_t quotient = ((uint64_t)age * mul) >> (16 + shift);
      if (quotient != age / timer) {
        printf("FAIL: timer %u age %u gives %llu\n", timer, age, (unsigned long long)quotient);
        return 1;
      }
      checked++;
    }
  }
  printf("PASS: %llu (timer, age) pairs exact\n", (unsigned long long)checked);
  return 0;
}
