#ifndef CALL_GRAPH_H
#define CALL_GRAPH_H

// The program defines PLACE(a), the attributes that place region a

// The compiler may neither inline, clone nor merge these bodies, or the footprint would shrink
#define BODY(a) static long __attribute__((noipa)) PLACE(a)

// DIGIT STAMPS
#define EACH_DIGIT(M, a, b) \
  M(a, b, 0) M(a, b, 1) M(a, b, 2) M(a, b, 3) M(a, b, 4) \
  M(a, b, 5) M(a, b, 6) M(a, b, 7) M(a, b, 8) M(a, b, 9)
#define EACH_TEN(M, a) \
  M(a, 0) M(a, 1) M(a, 2) M(a, 3) M(a, 4) M(a, 5) M(a, 6) M(a, 7) M(a, 8) M(a, 9)
#define ID(a, b, c) ((a) * 100 + (b) * 10 + (c))

// LEAF FUNCTIONS
#define MIX(a, b, c) \
  BODY(a) mix_##a##b##c(long x) { \
    long y = (x ^ ID(a, b, c)) * (2 * ID(a, b, c) + 3); \
    y += (x >> (ID(a, b, c) % 7 + 1)) | (y << 3); \
    return y ^ (y >> 17); \
  }

#define LOOP(a, b, c) \
  BODY(a) loop_##a##b##c(long x) { \
    long sum = ID(a, b, c); \
    for (long k = 0; k <= (x & 3); k++) sum = sum * 5 + (x >> k); \
    return sum; \
  }

#define PICK(a, b, c) \
  BODY(a) pick_##a##b##c(long x) { \
    if (x & (1L << (ID(a, b, c) % 5))) x = x * 3 + ID(a, b, c); \
    else x = (x >> 1) ^ (ID(a, b, c) * 11); \
    if ((x & 12) == 4) x += ID(a, b, c) * 7; \
    else if ((x & 48) == 16) x -= 5; \
    return x; \
  }

#define LEAVES(a, b, c) MIX(a, b, c) LOOP(a, b, c) PICK(a, b, c)

// SWITCH FUNCTIONS
#define CASE(a, b, c, leaf) \
  case c: \
    x = leaf##_##a##b##c(x) + c; \
    break;

#define DISPATCH(a, b) \
  BODY(a) dispatch_##a##b(long x) { \
    long start = x >> 2; \
    for (int round = 0; round < 4; round++) { \
      switch ((start + 3 * round) & 7) { \
        CASE(a, b, 0, mix) CASE(a, b, 1, loop) CASE(a, b, 2, pick) CASE(a, b, 3, mix) \
        CASE(a, b, 4, loop) CASE(a, b, 5, pick) CASE(a, b, 6, mix) CASE(a, b, 7, loop) \
      } \
    } \
    return x; \
  }

// DRIVERS
#define CALLS(a, b, c) x = mix_##a##b##c(x); x = loop_##a##b##c(x); x = pick_##a##b##c(x);

#define GROUP(a, b) \
  EACH_DIGIT(LEAVES, a, b) \
  DISPATCH(a, b) \
  BODY(a) group_##a##b(long x) { \
    EACH_DIGIT(CALLS, a, b) \
    return dispatch_##a##b(x); \
  }

#define REGION(a) \
  EACH_TEN(GROUP, a) \
  BODY(a) region_##a(long x) { \
    x = group_##a##0(x); x = group_##a##1(x); x = group_##a##2(x); x = group_##a##3(x); \
    x = group_##a##4(x); x = group_##a##5(x); x = group_##a##6(x); x = group_##a##7(x); \
    x = group_##a##8(x); x = group_##a##9(x); \
    return x; \
  }

#endif
