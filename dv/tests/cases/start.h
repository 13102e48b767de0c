// Freestanding start-up and exit for the trace programs.
#ifndef START_H
#define START_H

int run(void);

static inline void sys_exit(long code) {
  register long a0 asm("a0") = code;
  register long a7 asm("a7") = 93;
  asm volatile("ecall" : : "r"(a0), "r"(a7) : "memory");
  __builtin_unreachable();
}

volatile int result_sink;

void _start(void) {
  result_sink = run();
  sys_exit(0);
}

// Small linear congruential generator for data
static unsigned long seed_state = 12345;

static inline unsigned long next_random(void) {
  seed_state = seed_state * 6364136223846793005UL + 1442695040888963407UL;
  return seed_state >> 33;
}

#endif
