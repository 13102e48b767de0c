// Call graph of large_footprint with each region linked into its own 32 MiB region.
#include "start.h"

// Section .region<a> is placed by the linker flags of traces.mk
#define PLACE(a) __attribute__((section(".region" #a)))
#include "call_graph.h"

#define PASSES 6

REGION(0)
REGION(1)
REGION(2)
REGION(3)
REGION(4)
REGION(5)

int run(void) {
  long x = (long)next_random();

  for (int pass = 0; pass < PASSES; pass++) {
    x = region_0(x + pass);
    x = region_1(x);
    x = region_2(x);
    x = region_3(x);
    x = region_4(x);
    x = region_5(x);
  }
  return (int)x;
}
