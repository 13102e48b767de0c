// Call graph whose taken branches outnumber the main BTB's entries about two to one.
#include "start.h"

// Each region stays in the default text section
#define PLACE(a)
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
