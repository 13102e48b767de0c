// Recursive calls deep enough to overflow a 32-entry return stack.
#include "start.h"

// The result is combined after the call without a plain sum, because the compiler turns an
// accumulating tail call into a loop and the stack would never grow.
static int __attribute__((noinline)) depth_walk(int depth, int value) {
  int inner;

  if (depth == 0) return value & 0xff;
  if (value & 1) inner = depth_walk(depth - 1, value * 3 + 1);
  else inner = depth_walk(depth - 1, value >> 1);
  return (inner ^ depth) + (inner >> 2);
}

static int __attribute__((noinline)) fib(int n) {
  if (n < 2) return n;
  return fib(n - 1) + fib(n - 2);
}

static int __attribute__((noinline)) ackermann(int m, int n) {
  if (m == 0) return n + 1;
  if (n == 0) return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

int run(void) {
  int sum = 0;

  for (int k = 0; k < 40; k++) sum += depth_walk(20 + (k % 30), k * 7 + 1);
  sum += fib(15);
  sum += ackermann(2, 3);
  return sum;
}
