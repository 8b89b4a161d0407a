/* FDMT front end plan generator
 *
 * mfb_fdmt_plan CHANNELS TRIALS LEVELS BLOCK TOP prints one plan as text, one item a line, decimal numbers:
 *   plan CHANNELS TRIALS LEVELS BLOCK TOP
 *   init c n0              table 0, every channel c
 *   merge m s ratio rows   table m (1 to LEVELS), every sub-band s of the level
 *   row s ratio            table 8, every sub-band s of level LEVELS
 *   offset s ratio         table 9, every sub-band s of level LEVELS
 *   rows m total           PLAN_ROWS[m], m = 0 to LEVELS
 *   window beats           PLAN_WINDOW
 * It exits with 1 for arguments outside the supported range and 2 for a plan outside the table limits.
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "mfb_fdmt_regs.h"

#define PLAN_CHANNELS_MAX 1024u
#define PLAN_LEVELS_MAX 7u
#define PLAN_TRIALS_MAX 2048u

typedef unsigned __int128 u128;

struct mfb_fdmt_plan {
  unsigned channels;
  unsigned trials;
  unsigned levels;
  unsigned block;
  uint64_t top;
  uint32_t ratio[PLAN_LEVELS_MAX + 1][PLAN_CHANNELS_MAX];
  unsigned rows[PLAN_LEVELS_MAX + 1][PLAN_CHANNELS_MAX];
  uint32_t row_ratio[PLAN_CHANNELS_MAX];
  uint32_t offset_ratio[PLAN_CHANNELS_MAX];
  unsigned total[PLAN_LEVELS_MAX + 1];
  unsigned window;
};

static uint32_t q16(u128 num, u128 den)
{
  return (uint32_t)(((num << 16) + den / 2) / den);
}

static unsigned scale(unsigned n, uint32_t ratio)
{
  return (unsigned)(((uint64_t)n * ratio + 32768u) >> 16);
}

/* D(a, b) as an exact fraction */
static void delay(const struct mfb_fdmt_plan *plan, unsigned a, unsigned b, u128 *num, u128 *den)
{
  u128 top = plan->top;
  u128 upper = (top - a) * (top - a);
  u128 lower = (top - b) * (top - b);
  u128 bottom = (top - plan->channels) * (top - plan->channels);

  *num = (upper - lower) * (top * top) * bottom;
  *den = upper * lower * (top * top - bottom);
}

/* D(c, b) / D(a, b) with the common factors cancelled */
static uint32_t split(const struct mfb_fdmt_plan *plan, unsigned a, unsigned c, unsigned b)
{
  u128 top = plan->top;
  u128 fa = (top - a) * (top - a);
  u128 fb = (top - b) * (top - b);
  u128 fc = (top - c) * (top - c);

  return q16((fc - fb) * fa, fc * (fa - fb));
}

static unsigned window_of(const struct mfb_fdmt_plan *plan, unsigned s)
{
  unsigned most = 0;
  unsigned first = 0;
  unsigned row = 0;

  for (unsigned d = 1; d <= plan->trials; d++) {
    if (d < plan->trials && scale(d, plan->row_ratio[s]) == row)
      continue;
    unsigned start = scale(first, plan->offset_ratio[s]);
    unsigned end = plan->block - 1 + scale(d - 1, plan->offset_ratio[s]);
    unsigned beats = end / 8 - start / 8 + 1;
    if (beats > most)
      most = beats;
    if (d < plan->trials) {
      first = d;
      row = scale(d, plan->row_ratio[s]);
    }
  }
  return most;
}

int mfb_fdmt_plan_make(struct mfb_fdmt_plan *plan)
{
  unsigned levels = plan->levels;
  unsigned subbands = plan->channels >> levels;
  u128 num;
  u128 den;

  /* Stage-2 ratios and the level-K row counts */
  for (unsigned s = 0; s < subbands; s++) {
    unsigned a = s << levels;
    unsigned b = a + (1u << levels);
    delay(plan, a, b, &num, &den);
    plan->row_ratio[s] = q16(num, den);
    delay(plan, 0, b, &num, &den);
    plan->offset_ratio[s] = q16(num, den);
    plan->rows[levels][s] = scale(plan->trials - 1, plan->row_ratio[s]) + 1;
  }

  /* Merge levels, top down */
  for (unsigned m = levels; m >= 1; m--) {
    unsigned width = 1u << m;
    for (unsigned s = 0; s < plan->channels >> m; s++) {
      unsigned a = s * width;
      unsigned j = plan->rows[m][s] - 1;
      plan->ratio[m][s] = split(plan, a, a + width / 2, a + width);
      unsigned low = scale(j, plan->ratio[m][s]);
      plan->rows[m - 1][2 * s + 1] = low + 1;
      plan->rows[m - 1][2 * s] = j - low + 1;
    }
  }

  /* Totals and table limits */
  for (unsigned m = 0; m <= levels; m++) {
    plan->total[m] = 0;
    for (unsigned s = 0; s < plan->channels >> m; s++) {
      unsigned n = plan->rows[m][s];
      unsigned most = m ? MFB_FDMT_ROW_TERMS + 1u - (1u << m) : MFB_FDMT_INIT_MAX;
      if (n < 1 || n > most)
        return -1;
      plan->total[m] += n;
    }
  }

  plan->window = 0;
  for (unsigned s = 0; s < subbands; s++) {
    unsigned beats = window_of(plan, s);
    if (beats > plan->window)
      plan->window = beats;
  }
  return 0;
}

static void plan_print(const struct mfb_fdmt_plan *plan)
{
  unsigned levels = plan->levels;

  printf("plan %u %u %u %u %llu\n", plan->channels, plan->trials, levels, plan->block,
         (unsigned long long)plan->top);
  for (unsigned c = 0; c < plan->channels; c++)
    printf("init %u %u\n", c, plan->rows[0][c]);
  for (unsigned m = 1; m <= levels; m++)
    for (unsigned s = 0; s < plan->channels >> m; s++)
      printf("merge %u %u %u %u\n", m, s, plan->ratio[m][s], plan->rows[m][s]);
  for (unsigned s = 0; s < plan->channels >> levels; s++)
    printf("row %u %u\n", s, plan->row_ratio[s]);
  for (unsigned s = 0; s < plan->channels >> levels; s++)
    printf("offset %u %u\n", s, plan->offset_ratio[s]);
  for (unsigned m = 0; m <= levels; m++)
    printf("rows %u %u\n", m, plan->total[m]);
  printf("window %u\n", plan->window);
}

static struct mfb_fdmt_plan plan;

int main(int argc, char **argv)
{
  if (argc != 6) {
    fprintf(stderr, "usage: %s CHANNELS TRIALS LEVELS BLOCK TOP\n", argv[0]);
    return 1;
  }
  plan.channels = (unsigned)strtoul(argv[1], NULL, 0);
  plan.trials = (unsigned)strtoul(argv[2], NULL, 0);
  plan.levels = (unsigned)strtoul(argv[3], NULL, 0);
  plan.block = (unsigned)strtoul(argv[4], NULL, 0);
  plan.top = strtoull(argv[5], NULL, 0);

  /* Supported sizes and band */
  int power = plan.channels && !(plan.channels & (plan.channels - 1));
  if (!power || plan.channels > PLAN_CHANNELS_MAX || plan.levels < 1 || plan.levels > PLAN_LEVELS_MAX ||
      (plan.channels >> plan.levels) < 1 || plan.trials < 1 || plan.trials > PLAN_TRIALS_MAX ||
      plan.block < 8 || plan.block % 8 || plan.top < 2ull * plan.channels ||
      plan.top > 100ull * plan.channels) {
    fprintf(stderr, "%s: sizes or band outside the supported range\n", argv[0]);
    return 1;
  }

  if (mfb_fdmt_plan_make(&plan)) {
    fprintf(stderr, "%s: a row count is outside the plan table limits\n", argv[0]);
    return 2;
  }
  plan_print(&plan);
  return 0;
}
