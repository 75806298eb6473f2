/* Ranking model of the top-k testbench */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  uint32_t score;
  uint32_t seg;
  uint32_t pos;
} tb_item_t;

static tb_item_t *items;
static size_t item_count;
static size_t item_room;
static int rank_l2;

static float as_float(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

/* Rank two items: scores as numbers, larger first for inner product and
   smaller first for L2, NaN after every number, then segment and position */
static int rank_items(const void *left, const void *right)
{
  const tb_item_t *a = (const tb_item_t *)left;
  const tb_item_t *b = (const tb_item_t *)right;
  float x = as_float(a->score);
  float y = as_float(b->score);
  int x_nan = isnan(x);
  int y_nan = isnan(y);

  if (x_nan != y_nan) {
    return x_nan ? 1 : -1;
  }
  if (!x_nan && x != y) {
    if (rank_l2) {
      return (x < y) ? -1 : 1;
    }
    return (x > y) ? -1 : 1;
  }
  if (a->seg != b->seg) {
    return (a->seg < b->seg) ? -1 : 1;
  }
  if (a->pos != b->pos) {
    return (a->pos < b->pos) ? -1 : 1;
  }
  return 0;
}

void tb_topk_clear(void)
{
  item_count = 0;
}

/* Returns 0 when memory runs out */
int tb_topk_add(unsigned int score, unsigned int seg, unsigned int pos)
{
  if (item_count == item_room) {
    size_t room = item_room ? 2 * item_room : 1024;
    tb_item_t *grown = (tb_item_t *)realloc(items, room * sizeof *grown);
    if (!grown) {
      return 0;
    }
    items = grown;
    item_room = room;
  }
  items[item_count].score = score;
  items[item_count].seg = seg;
  items[item_count].pos = pos;
  item_count++;
  return 1;
}

/* Sorts the items added since the last clear and returns their number */
int tb_topk_rank(int l2)
{
  rank_l2 = l2;
  qsort(items, item_count, sizeof *items, rank_items);
  return (int)item_count;
}

/* Item of one rank as score, segment and position, from high bits to low */
unsigned long long tb_topk_item(int rank)
{
  const tb_item_t *item;
  if (rank < 0 || (size_t)rank >= item_count) {
    return ~0ull;
  }
  item = &items[rank];
  return ((unsigned long long)item->score << 32) | ((unsigned long long)(item->seg & 0xFFu) << 24)
      | (item->pos & 0xFFFFFFu);
}

#ifdef __cplusplus
}
#endif
