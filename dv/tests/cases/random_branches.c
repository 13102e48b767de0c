// Data-dependent branches with a mix of biases.
#include "start.h"

int run(void) {
  int sum = 0;

  for (int k = 0; k < 6000; k++) {
    unsigned long r = next_random();
    if (r & 1) sum += 1;
    if ((r & 7) == 0) sum ^= k;
    if ((r % 10) < 8) sum += 2;
    if (r & 0x100) {
      if (r & 0x200) sum -= 1;
    }
  }
  return sum;
}
