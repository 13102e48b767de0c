// Switch tables and calls through function pointers.
#include "start.h"

typedef int (*operation_t)(int, int);

static int __attribute__((noinline)) op_add(int x, int y) { return x + y; }
static int __attribute__((noinline)) op_sub(int x, int y) { return x - y; }
static int __attribute__((noinline)) op_xor(int x, int y) { return x ^ y; }
static int __attribute__((noinline)) op_mix(int x, int y) { return (x << 1) + (y >> 1); }

static const operation_t operations[4] = {op_add, op_sub, op_xor, op_mix};

static int __attribute__((noinline)) interpret(int opcode, int acc, int arg) {
  switch (opcode) {
    case 0: return acc + arg;
    case 1: return acc - arg;
    case 2: return acc * 3;
    case 3: return acc ^ arg;
    case 4: return acc >> 1;
    case 5: return acc + 7;
    case 6: return acc & 0xffff;
    case 7: return acc | arg;
    default: return acc;
  }
}

int run(void) {
  int acc = 1;
  int program[64];

  for (int k = 0; k < 64; k++) program[k] = (int)(next_random() % 9);

  for (int round = 0; round < 60; round++) {
    for (int pc = 0; pc < 64; pc++) acc = interpret(program[pc], acc, pc);
    for (int k = 0; k < 16; k++) acc = operations[(k + round) & 3](acc, k);
    for (int k = 0; k < 8; k++) acc = operations[next_random() & 3](acc, k);
  }
  return acc;
}
