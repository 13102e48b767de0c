// Multidimensional-array loops whose branches correlate with the outer iteration.
#include "start.h"

#define ROWS 24
#define COLS 40

static int a[ROWS + COLS];
static int b[ROWS][COLS];
static int c[COLS];

int run(void) {
  int sum = 0;

  for (int i = 0; i < ROWS + COLS; i++) a[i] = (int)(next_random() % 7) - 3;
  for (int i = 0; i < ROWS; i++)
    for (int j = 0; j < COLS; j++) b[i][j] = (int)(next_random() % 5) + i * (j & 3);
  for (int j = 0; j < COLS; j++) c[j] = (j % 3 == 0) ? 1 : -1;

  for (int pass = 0; pass < 6; pass++) {
    for (int i = 1; i < ROWS; i++) {
      for (int j = 0; j < COLS; j++) {
        if (a[j + i] > 0) sum += j;
        if (b[i][j] - b[i - 1][j] > 0) sum ^= i;
        if (c[j] > 0) sum += 3;
      }
    }
  }
  return sum;
}
