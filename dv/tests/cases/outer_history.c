// Inner-loop branches that repeat or invert their outcome from the previous outer iteration.
#include "start.h"

#define OUTER 60
#define INNER 48

static int a[INNER];
static int b[OUTER + INNER];

int run(void) {
  int sum = 0;

  for (int j = 0; j < INNER; j++) a[j] = (int)(next_random() % 9) - 4;
  for (int k = 0; k < OUTER + INNER; k++) b[k] = (int)(next_random() % 11) - 5;

  for (int i = 0; i < OUTER; i++) {
    for (int j = 0; j < INNER; j++) {
      if (b[i + INNER - j] > 0) sum += i;
      if (a[j] > 0) {
        a[j] = -a[j];
        sum ^= j;
      } else {
        a[j] = -a[j] + (j & 1);
      }
    }
  }
  return sum;
}
