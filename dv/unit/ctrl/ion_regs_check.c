/* Register header and specification tables for the control unit test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../../sw/ion_regs.h"

/* Some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_ROWS 256
#define MAX_CELLS 6
#define CELL_CHARS 96

struct header_const {
  const char *name;
  long long value;
};

/* Every constant of the header that the test compares */
static const struct header_const header_consts[] = {
  {"ION_ID_VALUE", ION_ID_VALUE},
  {"ION_REG_ID", ION_REG_ID},
  {"ION_REG_CAPS", ION_REG_CAPS},
  {"ION_REG_STATUS", ION_REG_STATUS},
  {"ION_REG_ERROR", ION_REG_ERROR},
  {"ION_REG_IRQ_CAUSE", ION_REG_IRQ_CAUSE},
  {"ION_REG_IRQ_ENABLE", ION_REG_IRQ_ENABLE},
  {"ION_REG_COMMIT_MASK_LO", ION_REG_COMMIT_MASK_LO},
  {"ION_REG_COMMIT_MASK_HI", ION_REG_COMMIT_MASK_HI},
  {"ION_REG_COMMIT", ION_REG_COMMIT},
  {"ION_REG_COMMIT_STATUS", ION_REG_COMMIT_STATUS},
  {"ION_REG_STAGE_TABLE", ION_REG_STAGE_TABLE},
  {"ION_REG_STAGE_BASE_LO", ION_REG_STAGE_BASE_LO},
  {"ION_REG_STAGE_BASE_HI", ION_REG_STAGE_BASE_HI},
  {"ION_REG_STAGE_ROWS", ION_REG_STAGE_ROWS},
  {"ION_REG_STAGE_STRIDE", ION_REG_STAGE_STRIDE},
  {"ION_REG_STAGE_DIM", ION_REG_STAGE_DIM},
  {"ION_REG_STAGE_WRITE", ION_REG_STAGE_WRITE},
  {"ION_REG_TABLE_SELECT", ION_REG_TABLE_SELECT},
  {"ION_REG_TABLE_STATE", ION_REG_TABLE_STATE},
  {"ION_REG_EVENT_COUNT", ION_REG_EVENT_COUNT},
  {"ION_REG_EVENT_HEAD", ION_REG_EVENT_HEAD},
  {"ION_REG_EVENT_POP", ION_REG_EVENT_POP},
  {"ION_RING_BASE", ION_RING_BASE},
  {"ION_RING_STRIDE", ION_RING_STRIDE},
  {"ION_RING_REG_3_PROD", ION_RING_REG(3, ION_RING_PROD)},
  {"ION_RING_DESC_LO", ION_RING_DESC_LO},
  {"ION_RING_DESC_HI", ION_RING_DESC_HI},
  {"ION_RING_SIZE", ION_RING_SIZE},
  {"ION_RING_CPL_LO", ION_RING_CPL_LO},
  {"ION_RING_CPL_HI", ION_RING_CPL_HI},
  {"ION_RING_PROD", ION_RING_PROD},
  {"ION_RING_CONS", ION_RING_CONS},
  {"ION_RING_CPL_IDX", ION_RING_CPL_IDX},
  {"ION_RING_WEIGHT", ION_RING_WEIGHT},
  {"ION_RING_CTRL", ION_RING_CTRL},
  {"ION_RING_STATUS", ION_RING_STATUS},
  {"ION_CAPS_RESET", ION_CAPS_RESET},
  {"ION_CAPS_RESET_Q", ION_CAPS_RESET_Q},
  {"ION_STATUS_RESET", ION_STATUS_RESET},
  {"ION_RING_WEIGHT_RESET", ION_RING_WEIGHT_RESET},
  {"ION_RING_STATUS_RESET", ION_RING_STATUS_RESET},
  {"ION_CAPS_RINGS_SHIFT", ION_CAPS_RINGS_SHIFT},
  {"ION_CAPS_RINGS_MASK", ION_CAPS_RINGS_MASK},
  {"ION_CAPS_TABLES_SHIFT", ION_CAPS_TABLES_SHIFT},
  {"ION_CAPS_TABLES_MASK", ION_CAPS_TABLES_MASK},
  {"ION_CAPS_JOBS_SHIFT", ION_CAPS_JOBS_SHIFT},
  {"ION_CAPS_JOBS_MASK", ION_CAPS_JOBS_MASK},
  {"ION_CAPS_QUANT", ION_CAPS_QUANT},
  {"ION_STATUS_COMMIT_PENDING", ION_STATUS_COMMIT_PENDING},
  {"ION_STATUS_EVENTS", ION_STATUS_EVENTS},
  {"ION_STATUS_IDLE", ION_STATUS_IDLE},
  {"ION_STATUS_JOBS_SHIFT", ION_STATUS_JOBS_SHIFT},
  {"ION_STATUS_JOBS_MASK", ION_STATUS_JOBS_MASK},
  {"ION_ERROR_STAGE_PENDING", ION_ERROR_STAGE_PENDING},
  {"ION_ERROR_STAGE_MALFORMED", ION_ERROR_STAGE_MALFORMED},
  {"ION_ERROR_COMMIT_PENDING", ION_ERROR_COMMIT_PENDING},
  {"ION_ERROR_RING_REBASE", ION_ERROR_RING_REBASE},
  {"ION_ERROR_MASK", ION_ERROR_MASK},
  {"ION_IRQ_CPL_SHIFT", ION_IRQ_CPL_SHIFT},
  {"ION_IRQ_CPL_MASK", ION_IRQ_CPL_MASK},
  {"ION_IRQ_DONE_SHIFT", ION_IRQ_DONE_SHIFT},
  {"ION_IRQ_DONE_MASK", ION_IRQ_DONE_MASK},
  {"ION_IRQ_HALT_SHIFT", ION_IRQ_HALT_SHIFT},
  {"ION_IRQ_HALT_MASK", ION_IRQ_HALT_MASK},
  {"ION_IRQ_EVENT", ION_IRQ_EVENT},
  {"ION_IRQ_ERROR", ION_IRQ_ERROR},
  {"ION_IRQ_MASK", ION_IRQ_MASK},
  {"ION_IRQ_HALT_5", ION_IRQ_HALT(5)},
  {"ION_COMMIT_STATUS_PENDING", ION_COMMIT_STATUS_PENDING},
  {"ION_STAGE_TABLE_MASK", ION_STAGE_TABLE_MASK},
  {"ION_STAGE_BASE_HI_MASK", ION_STAGE_BASE_HI_MASK},
  {"ION_STAGE_STRIDE_MASK", ION_STAGE_STRIDE_MASK},
  {"ION_STAGE_DIM_MASK", ION_STAGE_DIM_MASK},
  {"ION_STAGE_DIM_VALID", ION_STAGE_DIM_VALID},
  {"ION_STAGE_DIM_Q8", ION_STAGE_DIM_Q8},
  {"ION_TABLE_SELECT_MASK", ION_TABLE_SELECT_MASK},
  {"ION_TABLE_STATE_GEN_MASK", ION_TABLE_STATE_GEN_MASK},
  {"ION_TABLE_STATE_ACTIVE", ION_TABLE_STATE_ACTIVE},
  {"ION_TABLE_STATE_STAGED", ION_TABLE_STATE_STAGED},
  {"ION_TABLE_STATE_Q8", ION_TABLE_STATE_Q8},
  {"ION_EVENT_COUNT_MASK", ION_EVENT_COUNT_MASK},
  {"ION_EVENT_HEAD_VALID", ION_EVENT_HEAD_VALID},
  {"ION_EVENT_HEAD_TABLE_SHIFT", ION_EVENT_HEAD_TABLE_SHIFT},
  {"ION_EVENT_HEAD_TABLE_MASK", ION_EVENT_HEAD_TABLE_MASK},
  {"ION_EVENT_HEAD_GEN_MASK", ION_EVENT_HEAD_GEN_MASK},
  {"ION_RING_DESC_LO_MASK", ION_RING_DESC_LO_MASK},
  {"ION_RING_CPL_LO_MASK", ION_RING_CPL_LO_MASK},
  {"ION_RING_HI_MASK", ION_RING_HI_MASK},
  {"ION_RING_SIZE_MASK", ION_RING_SIZE_MASK},
  {"ION_RING_INDEX_MASK", ION_RING_INDEX_MASK},
  {"ION_RING_WEIGHT_MASK", ION_RING_WEIGHT_MASK},
  {"ION_RING_CTRL_ENABLE", ION_RING_CTRL_ENABLE},
  {"ION_RING_CTRL_PAUSE", ION_RING_CTRL_PAUSE},
  {"ION_RING_CTRL_DRAIN", ION_RING_CTRL_DRAIN},
  {"ION_RING_CTRL_ABORT", ION_RING_CTRL_ABORT},
  {"ION_RING_STATUS_IDLE", ION_RING_STATUS_IDLE},
  {"ION_RING_STATUS_DRAINED", ION_RING_STATUS_DRAINED},
  {"ION_RING_STATUS_HALTED", ION_RING_STATUS_HALTED},
  {"ION_RING_STATUS_DESC_ERR", ION_RING_STATUS_DESC_ERR},
  {"ION_RING_STATUS_CPL_ERR", ION_RING_STATUS_CPL_ERR},
  {"ION_RING_STATUS_REFUSED", ION_RING_STATUS_REFUSED},
  {"ION_DESC_BYTES", ION_DESC_BYTES},
  {"ION_DESC_CTRL", ION_DESC_CTRL},
  {"ION_DESC_NUM_BAGS", ION_DESC_NUM_BAGS},
  {"ION_DESC_OFFSETS_ADDR", ION_DESC_OFFSETS_ADDR},
  {"ION_DESC_INDEX_ADDR", ION_DESC_INDEX_ADDR},
  {"ION_DESC_WEIGHT_ADDR", ION_DESC_WEIGHT_ADDR},
  {"ION_DESC_OUT_ADDR", ION_DESC_OUT_ADDR},
  {"ION_DESC_OUT_STRIDE", ION_DESC_OUT_STRIDE},
  {"ION_DESC_NUM_INDICES", ION_DESC_NUM_INDICES},
  {"ION_DESC_COOKIE", ION_DESC_COOKIE},
  {"ION_DESC_TABLE_SHIFT", ION_DESC_TABLE_SHIFT},
  {"ION_DESC_TABLE_MASK", ION_DESC_TABLE_MASK},
  {"ION_DESC_MODE_SHIFT", ION_DESC_MODE_SHIFT},
  {"ION_DESC_MODE_MASK", ION_DESC_MODE_MASK},
  {"ION_DESC_FMT_BF16", ION_DESC_FMT_BF16},
  {"ION_MODE_SUM", ION_MODE_SUM},
  {"ION_MODE_WEIGHTED", ION_MODE_WEIGHTED},
  {"ION_MODE_MAX", ION_MODE_MAX},
  {"ION_CPL_BYTES", ION_CPL_BYTES},
  {"ION_CPL_STATUS", ION_CPL_STATUS},
  {"ION_CPL_FIRST_BAD_BAG", ION_CPL_FIRST_BAD_BAG},
  {"ION_CPL_COOKIE", ION_CPL_COOKIE},
  {"ION_CPL_INDEX", ION_CPL_INDEX},
  {"ION_CPL_INDEX_SEQ_MASK", ION_CPL_INDEX_SEQ_MASK},
  {"ION_CPL_INDEX_RING_SHIFT", ION_CPL_INDEX_RING_SHIFT},
  {"ION_CPL_INDEX_RING_MASK", ION_CPL_INDEX_RING_MASK},
  {"ION_CPL_NO_BAD_BAG", ION_CPL_NO_BAD_BAG},
  {"ION_CPL_INDEX_RANGE", ION_CPL_INDEX_RANGE},
  {"ION_CPL_BAG_TOO_LONG", ION_CPL_BAG_TOO_LONG},
  {"ION_CPL_BAD_OFFSETS", ION_CPL_BAD_OFFSETS},
  {"ION_CPL_ROW_READ_ERR", ION_CPL_ROW_READ_ERR},
  {"ION_CPL_META_READ_ERR", ION_CPL_META_READ_ERR},
  {"ION_CPL_DESC_READ_ERR", ION_CPL_DESC_READ_ERR},
  {"ION_CPL_OUT_WRITE_ERR", ION_CPL_OUT_WRITE_ERR},
  {"ION_CPL_ABORTED", ION_CPL_ABORTED},
  {"ION_CPL_INVALID_TABLE", ION_CPL_INVALID_TABLE},
  {"ION_CPL_INVALID_DESC", ION_CPL_INVALID_DESC},
};

/* Rows of the list tables of the specification */
struct doc_row {
  int cells;
  char cell[MAX_CELLS][CELL_CHARS];
};

static struct doc_row doc_rows[MAX_ROWS];
static int doc_row_count = -1;

/* Strip blanks and the inline literal marks of a cell */
static void clean_cell(char *text) {
  char out[CELL_CHARS];
  int length = 0;
  for (char *scan = text; *scan && length < CELL_CHARS - 1; scan++) {
    if (*scan == '`' || *scan == '\n' || *scan == '\r') continue;
    out[length++] = *scan;
  }
  out[length] = '\0';
  char *start = out;
  while (*start == ' ') start++;
  length = (int)strlen(start);
  while (length > 0 && start[length - 1] == ' ') start[--length] = '\0';
  strcpy(text, start);
}

/* Read every list-table row of the specification once */
int doc_load(const char *path) {
  FILE *file = fopen(path, "r");
  char line[512];
  if (!file) return -1;
  doc_row_count = 0;
  while (fgets(line, sizeof line, file)) {
    char *mark = strstr(line, "* - ");
    char *cell = strstr(line, "  - ");
    if (mark && strspn(line, " ") == (size_t)(mark - line)) {
      if (doc_row_count >= MAX_ROWS) break;
      doc_row_count++;
      doc_rows[doc_row_count - 1].cells = 1;
      snprintf(doc_rows[doc_row_count - 1].cell[0], CELL_CHARS, "%s", mark + 4);
      clean_cell(doc_rows[doc_row_count - 1].cell[0]);
    } else if (doc_row_count > 0 && cell && strspn(line, " ") == (size_t)(cell - line) + 2) {
      struct doc_row *row = &doc_rows[doc_row_count - 1];
      if (row->cells < MAX_CELLS) {
        snprintf(row->cell[row->cells], CELL_CHARS, "%s", cell + 4);
        clean_cell(row->cell[row->cells]);
        row->cells++;
      }
    }
  }
  fclose(file);
  return doc_row_count;
}

/* Access types, numbered as the testbench numbers them */
static int access_code(const char *text) {
  if (strcmp(text, "RW") == 0) return 1;
  if (strcmp(text, "RO") == 0) return 2;
  if (strcmp(text, "W1C") == 0) return 3;
  if (strcmp(text, "WO") == 0) return 4;
  if (strcmp(text, "CMD") == 0) return 5;
  if (strcmp(text, "RO, W1C") == 0) return 6;
  return 0;
}

/* Find a register row by name: address, access and reset value */
int doc_reg(const char *name, int *address, int *access, int *reset) {
  for (int index = 0; index < doc_row_count; index++) {
    struct doc_row *row = &doc_rows[index];
    if (row->cells >= 5 && strcmp(row->cell[1], name) == 0 && strncmp(row->cell[0], "0x", 2) == 0) {
      *address = (int)strtol(row->cell[0], NULL, 16);
      *access = access_code(row->cell[2]);
      *reset = (int)strtoll(row->cell[3], NULL, 0);
      return 1;
    }
  }
  return 0;
}

/* Find the reset value that a register row gives for one build, as in "0x1 (S), 0x2 (Q)" */
int doc_reset_tagged(const char *name, const char *build, int *reset) {
  char tag[16];
  snprintf(tag, sizeof tag, "(%s)", build);
  for (int index = 0; index < doc_row_count; index++) {
    struct doc_row *row = &doc_rows[index];
    if (row->cells >= 5 && strcmp(row->cell[1], name) == 0 && strncmp(row->cell[0], "0x", 2) == 0) {
      char *at = strstr(row->cell[3], tag);
      char *number;
      if (!at) return 0;
      number = at;
      while (number > row->cell[3] && number[-1] == ' ') number--;
      while (number > row->cell[3] && number[-1] != ' ' && number[-1] != ',') number--;
      *reset = (int)strtoll(number, NULL, 0);
      return 1;
    }
  }
  return 0;
}

/* Find a field by name in a table of the given width: its byte offset or bit number */
int doc_field(const char *name, int cells, int *value) {
  for (int index = 0; index < doc_row_count; index++) {
    struct doc_row *row = &doc_rows[index];
    int name_cell = (cells == 4) ? 2 : 1;
    if (row->cells == cells && strcmp(row->cell[name_cell], name) == 0) {
      *value = (int)strtol(row->cell[0], NULL, 0);
      return 1;
    }
  }
  return 0;
}

/* Find the ring block base and stride in the text */
int doc_ring_layout(const char *path, int *base, int *stride) {
  FILE *file = fopen(path, "r");
  char line[512];
  int found = 0;
  if (!file) return 0;
  while (!found && fgets(line, sizeof line, file)) {
    char *at = strstr(line, "registers at ``0x");
    if (at && sscanf(at, "registers at ``%i + r * %i``", base, stride) == 2) found = 1;
  }
  fclose(file);
  return found;
}

/* Look up a header constant, -1 if it is not listed */
long long header_value(const char *name) {
  for (size_t index = 0; index < sizeof header_consts / sizeof header_consts[0]; index++) {
    if (strcmp(header_consts[index].name, name) == 0) return header_consts[index].value;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
