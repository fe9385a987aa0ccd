/* Barbet-NVMe transaction-level reference model */
#include "bnv_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_FUNC 64
#define MAX_HQID 2048
#define NUM_VECTORS 32
#define MAX_TAG 4096
#define NUM_ABORT_SEQ 256
#define CSTS_STEPS 16

/* NVMe status as {DNR, M, CRD, SCT, SC} */
#define ST_SUCCESS 0x0000u
#define ST_INVALID_FIELD 0x4002u
#define ST_DATA_XFER_ERROR 0x0004u
#define ST_ABORT_REQUESTED 0x0007u
#define ST_ABORT_SQ_DELETION 0x0008u
#define ST_INVALID_PRP_OFFSET 0x4013u
#define ST_CQ_INVALID 0x4100u
#define ST_INVALID_QID 0x4101u
#define ST_INVALID_QSIZE 0x4102u
#define ST_INVALID_VECTOR 0x4108u
#define ST_INVALID_QDELETION 0x410cu

/* Admin opcodes executed by the block */
#define OPC_DELETE_SQ 0x00u
#define OPC_CREATE_SQ 0x01u
#define OPC_DELETE_CQ 0x04u
#define OPC_CREATE_CQ 0x05u
#define OPC_ASYNC_EVENT 0x0cu

/* CSTS bits */
#define CSTS_RDY 0x1u
#define CSTS_CFS 0x2u
#define CSTS_SHST_BUSY 0x4u
#define CSTS_SHST_DONE 0x8u

#define CC_EN 0x1u
#define CC_SHN_MASK 0xc000u
#define CC_WRITABLE 0x00fffff1u

enum fn_state {
  FN_OFF,
  FN_ENABLING,
  FN_RUN,
  FN_DRAIN,
  FN_FATAL,
  FN_ENABLE_FAIL,
  FN_RESETTING,
  FN_SHUTDOWN
};
enum reset_kind { RESET_CC, RESET_FLR, RESET_VF_DISABLE, RESET_ABRUPT };
enum step_action { ACT_NONE, ACT_READY };
enum hw_effect { HW_NONE, HW_CREATE_CQ, HW_CREATE_SQ, HW_DELETE_SQ, HW_DELETE_CQ };
enum space { SPACE_C2H, SPACE_H2C, SPACE_BUF_WRITE, SPACE_BUF_READ, SPACE_LIST };

static uint64_t min64(uint64_t a, uint64_t b) { return a < b ? a : b; }
static uint64_t max64(uint64_t a, uint64_t b) { return a > b ? a : b; }

/* Sparse byte memory */

#define MEM_PAGE_BYTES 4096u
#define MEM_BUCKETS 65536u

typedef struct mem_page {
  struct mem_page *next;
  uint64_t page;
  uint8_t bytes[MEM_PAGE_BYTES];
} mem_page;

typedef struct sparse_mem {
  mem_page *bucket[MEM_BUCKETS];
} sparse_mem;

static unsigned hash64(uint64_t value) {
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdULL;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ULL;
  value ^= value >> 33;
  return (unsigned)value;
}

static mem_page *mem_find(sparse_mem *mem, uint64_t page, int create) {
  unsigned slot = hash64(page) % MEM_BUCKETS;
  mem_page *entry;
  for (entry = mem->bucket[slot]; entry; entry = entry->next)
    if (entry->page == page) return entry;
  if (!create) return NULL;
  entry = (mem_page *)calloc(1, sizeof(mem_page));
  entry->page = page;
  entry->next = mem->bucket[slot];
  mem->bucket[slot] = entry;
  return entry;
}

/* Each function has its own IOVA space, so the function number is part of the page key */
static uint64_t mem_page_key(int space, uint64_t addr) {
  return (addr >> 12) | ((uint64_t)space << 52);
}

static uint8_t mem_read8(sparse_mem *mem, int space, uint64_t addr) {
  mem_page *entry = mem_find(mem, mem_page_key(space, addr), 0);
  return entry ? entry->bytes[addr & 0xfff] : 0;
}

static uint32_t mem_read32(sparse_mem *mem, int space, uint64_t addr) {
  uint32_t value = 0;
  int i;
  for (i = 3; i >= 0; i--) value = (value << 8) | mem_read8(mem, space, addr + (uint64_t)i);
  return value;
}

static uint64_t mem_read64(sparse_mem *mem, int space, uint64_t addr) {
  return (uint64_t)mem_read32(mem, space, addr) | ((uint64_t)mem_read32(mem, space, addr + 4) << 32);
}

static void mem_copy_out(sparse_mem *mem, int space, uint64_t addr, uint8_t *out, uint32_t len) {
  while (len) {
    uint32_t piece = (uint32_t)min64(len, MEM_PAGE_BYTES - (addr & 0xfffu));
    mem_page *entry = mem_find(mem, mem_page_key(space, addr), 0);
    if (entry)
      memcpy(out, &entry->bytes[addr & 0xfffu], piece);
    else
      memset(out, 0, piece);
    addr += piece;
    out += piece;
    len -= piece;
  }
}

static void mem_copy_in(sparse_mem *mem, int space, uint64_t addr, const uint8_t *in, uint32_t len) {
  while (len) {
    uint32_t piece = (uint32_t)min64(len, MEM_PAGE_BYTES - (addr & 0xfffu));
    memcpy(&mem_find(mem, mem_page_key(space, addr), 1)->bytes[addr & 0xfffu], in, piece);
    addr += piece;
    in += piece;
    len -= piece;
  }
}

static void mem_clear(sparse_mem *mem) {
  unsigned i;
  for (i = 0; i < MEM_BUCKETS; i++) {
    mem_page *entry = mem->bucket[i];
    while (entry) {
      mem_page *next = entry->next;
      free(entry);
      entry = next;
    }
    mem->bucket[i] = NULL;
  }
}

/* Model objects */

typedef struct model_cmd model_cmd;

typedef struct host_seg {
  uint64_t host;
  uint32_t rel;
  uint32_t len;
} host_seg;

typedef struct model_xfer {
  struct model_xfer *next;
  model_cmd *cmd;
  int func;
  int to_ctrl;
  uint32_t offset;
  uint32_t length;
  uint32_t buf_addr;
  uint8_t *data;
  uint8_t *seen;
  uint8_t *requested;
  uint32_t err_pos;
  int done;
  unsigned done_status;
  int optional;
  int abort_start;
  int indexed_host;
  int indexed_buf;
  int nseg;
  int seg_cap;
  host_seg *seg;
} model_xfer;

typedef struct list_region {
  uint64_t start;
  uint32_t len;
} list_region;

struct model_cmd {
  model_cmd *prev;
  model_cmd *next;
  int func;
  int sqid;
  uint64_t abs;
  uint32_t sqe[16];
  unsigned cid;
  unsigned opcode;
  uint64_t prp1;
  uint64_t prp2;

  int hw;
  unsigned hw_status;
  int hw_effect;
  unsigned hw_qid;
  uint64_t hw_base;
  uint32_t hw_entries;
  unsigned hw_cqid;
  int hw_ien;
  unsigned hw_vector;

  int dispatched;
  int tag;
  int complete_seen;
  unsigned complete_status;
  uint32_t dw0;
  uint32_t dw1;
  int complete_dropped;
  unsigned first_err;
  int xfer_out;
  model_xfer *cur_xfer;
  model_xfer *xfers;
  uint32_t next_offset;
  uint32_t total;
  int total_set;
  int lists_done;
  int nlist;
  list_region *lists;

  int aborted_sq;
  int complete_before_abort;
  int aborted_fn;
};

#define SQ_EARLY_MAX 31

typedef struct model_sq {
  unsigned qid;
  uint64_t base;
  uint32_t entries;
  unsigned cqid;
  int live;
  int deleting;
  int abort_seen;
  int abort_acked;
  uint32_t tail;
  uint64_t tail_abs;
  uint64_t fetch_abs;
  uint64_t sqhd_abs;
  /* fetches that left ahead of the fetch head, at most three besides the one at the head */
  uint64_t early_abs[SQ_EARLY_MAX];
  uint32_t early_count[SQ_EARLY_MAX];
  int early_n;
  model_cmd *head;
  model_cmd *last;
} model_sq;

typedef struct model_cq {
  unsigned qid;
  uint64_t base;
  uint32_t entries;
  int ien;
  unsigned vector;
  uint32_t tail;
  uint32_t head;
  int phase;
  uint64_t posted;
  uint64_t consumed;
  uint8_t *ahead;
  uint32_t ahead_count;
} model_cq;

typedef struct csts_step {
  uint8_t value;
  uint8_t ignore;
  uint8_t action;
} csts_step;

/* Causes of function resets not yet reported by EV_RESET_DONE, in the order they came. A reset
   may end between two of them for sure, may end there because the model cannot see when the
   block finished a controller reset, or may not. */
#define CAUSE_MAX 32
#define EV_RESET_DONE 5

enum cause_cut { CUT_NONE, CUT_MAY, CUT_MUST };

typedef struct model_fn {
  int state;
  int reset_kind;
  uint32_t cc;
  uint32_t aqa;
  uint64_t asq;
  uint64_t acq;
  int held_cc_valid;
  unsigned reset_csts;
  unsigned reset_ignore;

  csts_step csts[CSTS_STEPS];
  int csts_count;
  int csts_cur;

  int bme;
  int vf_en;
  int msix_en;
  int msix_mask;
  int mps;
  int mrrs;
  int ats_en;
  int ats_toggled;
  int sideband_seen;
  int allow_err;

  uint32_t pool_base;
  uint32_t pool_count;
  uint32_t coal_count;
  uint32_t coal_time;
  uint32_t coal_disable;

  uint32_t msix[NUM_VECTORS][4];
  int pba[NUM_VECTORS];
  uint32_t owed[NUM_VECTORS];
  uint32_t soft[NUM_VECTORS];
  uint32_t uncovered[NUM_VECTORS];
  uint32_t spill[NUM_VECTORS];

  model_sq *sq[MAX_HQID];
  model_cq *cq[MAX_HQID];

  /* queue state in admin command order, for the hardware admin commands */
  uint8_t ao_sq_exists[MAX_HQID];
  uint8_t ao_cq_exists[MAX_HQID];
  uint16_t ao_sq_cq[MAX_HQID];
  uint16_t ao_cq_nsq[MAX_HQID];

  /* function ABORTs: at most one per reset started, acknowledged once each */
  int resets_started;
  int abort_seen;
  int abort_unacked;
  int abort_acked;
  int late_abort_ok;
  int flr_pending;

  /* EV_RESET_DONE info */
  uint8_t cause_bit[CAUSE_MAX];
  uint8_t cause_cut[CAUSE_MAX];
  int cause_count;
  int cause_has_flr;
  int end_unsure;
} model_fn;

typedef struct abort_entry {
  int valid;
  int func;
  int abort_sq;
  unsigned sqid;
  int acked;
} abort_entry;

/* Address index: host pages, buffer pages and list pages to their owners */

#define INDEX_BUCKETS 65536u

typedef struct index_node {
  struct index_node *next;
  int space;
  int func;
  uint64_t page;
  void *owner;
  uint64_t start;
  uint32_t rel;
  uint32_t len;
} index_node;

/* Translations handed out by the ATS agent */

#define ATS_BUCKETS 16384u

typedef struct ats_node {
  struct ats_node *next;
  int func;
  uint64_t tpage;
  uint64_t upage;
  int read_ok;
  int write_ok;
  uint64_t seq;
} ats_node;

/* Invalidations taken on the ATS stream and not yet completed, in stream order */

#define INVAL_MAX 64

typedef struct inval_entry {
  int func;
  uint64_t page;
  int range_log2;
  uint64_t seq;
} inval_entry;

static struct {
  int ready;
  int num_func;
  int num_pool;
  uint32_t cap_mqes;
  uint32_t cap_to;
  uint32_t cap_mpsmax;
  model_fn *fn[MAX_FUNC];
  model_cmd *tag_cmd[MAX_TAG];
  abort_entry abort[NUM_ABORT_SEQ];
  sparse_mem *host;
  sparse_mem *buf;
  index_node *index[INDEX_BUCKETS];
  ats_node *ats[ATS_BUCKETS];
  uint64_t ats_seq;
  inval_entry inval[INVAL_MAX];
  int inval_count;
  int errors;
  int verbose;
  char last[1024];
} model;

/* Reporting */

static int fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(model.last, sizeof(model.last), format, args);
  va_end(args);
  model.errors++;
  printf("bnv_model: ERROR: %s\n", model.last);
  fflush(stdout);
  return 1;
}

static void note(int level, const char *format, ...) {
  va_list args;
  if (model.verbose < level) return;
  va_start(args, format);
  printf("bnv_model: ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
}


/* Index */

static unsigned index_slot(int space, int func, uint64_t page) {
  return hash64(page * 131u + (uint64_t)space * 7919u + (uint64_t)func * 104729u) % INDEX_BUCKETS;
}

static void index_add(int space, int func, uint64_t start, uint32_t len, uint32_t rel, void *owner) {
  uint64_t pos = start;
  uint64_t end = start + len;
  while (pos < end) {
    uint64_t piece_end = min64(end, (pos | 0xfffu) + 1);
    index_node *node = (index_node *)calloc(1, sizeof(index_node));
    unsigned slot = index_slot(space, func, pos >> 12);
    node->space = space;
    node->func = func;
    node->page = pos >> 12;
    node->owner = owner;
    node->start = pos;
    node->rel = rel + (uint32_t)(pos - start);
    node->len = (uint32_t)(piece_end - pos);
    node->next = model.index[slot];
    model.index[slot] = node;
    pos = piece_end;
  }
}

static void index_remove(int space, int func, uint64_t start, uint32_t len, void *owner) {
  uint64_t page;
  if (len == 0) return;
  for (page = start >> 12; page <= (start + len - 1) >> 12; page++) {
    index_node **link = &model.index[index_slot(space, func, page)];
    while (*link) {
      index_node *node = *link;
      if (node->owner == owner && node->space == space && node->func == func &&
          node->page == page) {
        *link = node->next;
        free(node);
      } else {
        link = &node->next;
      }
    }
  }
}

/* First node of (space, func) holding [addr, addr+len), from 'after' on */
static index_node *index_find(int space, int func, uint64_t addr, uint32_t len, index_node *after) {
  index_node *node =
      after ? after->next : model.index[index_slot(space, func, addr >> 12)];
  for (; node; node = node->next)
    if (node->space == space && node->func == func && node->page == (addr >> 12) &&
        node->start <= addr && addr + len <= node->start + node->len)
      return node;
  return NULL;
}

/* Translation mirror */

static unsigned ats_slot(int func, uint64_t tpage) {
  return hash64(tpage * 64u + (uint64_t)func) % ATS_BUCKETS;
}

static int translate(int func, uint64_t addr, int write, uint64_t *out) {
  ats_node *node;
  for (node = model.ats[ats_slot(func, addr >> 12)]; node; node = node->next)
    if (node->func == func && node->tpage == (addr >> 12)) {
      if (write ? !node->write_ok : !node->read_ok)
        return fail("function %d: translated %s at 0x%llx without %s permission", func,
                    write ? "write" : "read", (unsigned long long)addr, write ? "write" : "read");
      *out = (node->upage << 12) | (addr & 0xfff);
      return 0;
    }
  return fail("function %d: translated address 0x%llx has no valid translation", func,
              (unsigned long long)addr);
}

/* DMA of a function with ATS enabled is translated, MSI-X never is. Requests issued before a
   change of fn_ats_en may use either mode, so a function that toggled it is not checked. */
static int at_check(int func, int ats_en, int toggled, int at, const char *what) {
  if (toggled || at == ats_en) return 0;
  return fail("function %d: %s with AT %s while ATS is %s", func, what, at ? "set" : "clear",
              ats_en ? "enabled" : "disabled");
}

/* Object helpers */

static model_fn *fn_get(int func) {
  if (!model.ready) {
    fail("model used before bnv_model_reset");
    return NULL;
  }
  if (func < 0 || func >= model.num_func) {
    fail("function %d out of range", func);
    return NULL;
  }
  return model.fn[func];
}

static uint64_t page_bytes(const model_fn *fn) { return 4096ull << ((fn->cc >> 7) & 0xfu); }

static uint32_t mps_bytes(const model_fn *fn) { return 128u << fn->mps; }

static uint32_t mrrs_bytes(const model_fn *fn) { return 128u << fn->mrrs; }

static void xfer_unindex(model_xfer *xfer) {
  int i;
  if (xfer->indexed_host) {
    int space = xfer->to_ctrl ? SPACE_H2C : SPACE_C2H;
    for (i = 0; i < xfer->nseg; i++)
      index_remove(space, xfer->func, xfer->seg[i].host, xfer->seg[i].len, xfer);
    xfer->indexed_host = 0;
  }
  if (xfer->indexed_buf) {
    index_remove(xfer->to_ctrl ? SPACE_BUF_WRITE : SPACE_BUF_READ, 0, xfer->buf_addr,
                 xfer->length, xfer);
    xfer->indexed_buf = 0;
  }
}

static void xfer_free(model_xfer *xfer) {
  xfer_unindex(xfer);
  free(xfer->data);
  free(xfer->seen);
  free(xfer->requested);
  free(xfer->seg);
  free(xfer);
}

static void cmd_free(model_cmd *cmd) {
  int i;
  while (cmd->xfers) {
    model_xfer *next = cmd->xfers->next;
    xfer_free(cmd->xfers);
    cmd->xfers = next;
  }
  for (i = 0; i < cmd->nlist; i++)
    index_remove(SPACE_LIST, cmd->func, cmd->lists[i].start, cmd->lists[i].len, cmd);
  free(cmd->lists);
  if (cmd->tag >= 0 && model.tag_cmd[cmd->tag] == cmd) model.tag_cmd[cmd->tag] = NULL;
  free(cmd);
}

static void sq_unlink(model_sq *sq, model_cmd *cmd) {
  if (cmd->prev)
    cmd->prev->next = cmd->next;
  else
    sq->head = cmd->next;
  if (cmd->next)
    cmd->next->prev = cmd->prev;
  else
    sq->last = cmd->prev;
}

static void sq_destroy(model_fn *fn, unsigned qid) {
  model_sq *sq = fn->sq[qid];
  if (!sq) return;
  while (sq->head) {
    model_cmd *cmd = sq->head;
    sq_unlink(sq, cmd);
    cmd_free(cmd);
  }
  free(sq);
  fn->sq[qid] = NULL;
}

static void cq_destroy(model_fn *fn, unsigned qid) {
  if (fn->cq[qid]) free(fn->cq[qid]->ahead);
  free(fn->cq[qid]);
  fn->cq[qid] = NULL;
}

static model_sq *sq_create(model_fn *fn, unsigned qid, uint64_t base, uint32_t entries,
                           unsigned cqid) {
  model_sq *sq = (model_sq *)calloc(1, sizeof(model_sq));
  sq->qid = qid;
  sq->base = base;
  sq->entries = entries;
  sq->cqid = cqid;
  fn->sq[qid] = sq;
  return sq;
}

static model_cq *cq_create(model_fn *fn, unsigned qid, uint64_t base, uint32_t entries, int ien,
                           unsigned vector) {
  model_cq *cq = (model_cq *)calloc(1, sizeof(model_cq));
  cq->qid = qid;
  cq->base = base;
  cq->entries = entries;
  cq->ien = ien;
  cq->vector = vector;
  cq->phase = 1;
  fn->cq[qid] = cq;
  return cq;
}

/* CSTS expectations: a read may show any value from the current step onward */

static void csts_push_masked(model_fn *fn, unsigned value, unsigned ignore, int action) {
  if (fn->csts_cur > 0) {
    memmove(&fn->csts[0], &fn->csts[fn->csts_cur],
            (size_t)(fn->csts_count - fn->csts_cur) * sizeof(csts_step));
    fn->csts_count -= fn->csts_cur;
    fn->csts_cur = 0;
  }
  if (fn->csts_count == CSTS_STEPS) {
    memmove(&fn->csts[0], &fn->csts[1], (CSTS_STEPS - 1) * sizeof(csts_step));
    fn->csts_count--;
  }
  fn->csts[fn->csts_count].value = (uint8_t)value;
  fn->csts[fn->csts_count].ignore = (uint8_t)ignore;
  fn->csts[fn->csts_count].action = (uint8_t)action;
  fn->csts_count++;
}

static void csts_push(model_fn *fn, unsigned value, int action) {
  csts_push_masked(fn, value, 0, action);
}

static unsigned csts_last(const model_fn *fn) { return fn->csts[fn->csts_count - 1].value; }

static void csts_restart(model_fn *fn) {
  fn->csts_count = 1;
  fn->csts_cur = 0;
  fn->csts[0].value = 0;
  fn->csts[0].ignore = 0;
  fn->csts[0].action = ACT_NONE;
}

/* Interrupt bookkeeping */

static int vector_masked(const model_fn *fn, unsigned vector) {
  return fn->msix_mask || (fn->msix[vector][3] & 1u);
}

static void msix_soften(model_fn *fn, unsigned vector) {
  fn->soft[vector] += fn->owed[vector];
  fn->owed[vector] = 0;
}

static void msix_unmasked(model_fn *fn, unsigned vector) {
  if (fn->pba[vector] && fn->msix_en && !vector_masked(fn, vector)) {
    fn->pba[vector] = 0;
    fn->owed[vector]++;
  }
}

static int coalescing(const model_fn *fn) { return fn->coal_count != 0 || fn->coal_time != 0; }

/* Coalescing is kept per vector and never applies to the admin CQ */
static int vector_coalesced(const model_fn *fn, unsigned vector) {
  return coalescing(fn) && !((fn->coal_disable >> vector) & 1u);
}

/* Function reset */

static void fn_clear_queues(model_fn *fn) {
  unsigned q;
  for (q = 0; q < MAX_HQID; q++) {
    sq_destroy(fn, q);
    cq_destroy(fn, q);
  }
  memset(fn->ao_sq_exists, 0, sizeof(fn->ao_sq_exists));
  memset(fn->ao_cq_exists, 0, sizeof(fn->ao_cq_exists));
  memset(fn->ao_sq_cq, 0, sizeof(fn->ao_sq_cq));
  memset(fn->ao_cq_nsq, 0, sizeof(fn->ao_cq_nsq));
}

static void msix_clear(model_fn *fn) {
  unsigned v;
  memset(fn->msix, 0, sizeof(fn->msix));
  for (v = 0; v < NUM_VECTORS; v++) fn->msix[v][3] = 1;
  memset(fn->pba, 0, sizeof(fn->pba));
  memset(fn->owed, 0, sizeof(fn->owed));
  memset(fn->soft, 0, sizeof(fn->soft));
  memset(fn->uncovered, 0, sizeof(fn->uncovered));
  memset(fn->spill, 0, sizeof(fn->spill));
}

static void start_reset(model_fn *fn, int func, int kind) {
  unsigned q, v;
  note(1, "function %d: reset begins (kind %d)", func, kind);
  if (fn->state != FN_RESETTING) {
    fn->resets_started = 0;
    fn->abort_seen = 0;
    fn->abort_unacked = 0;
    fn->abort_acked = 0;
  }
  fn->resets_started++;

  /* Cause bits follow the reset kinds, bit 0 CC.EN cleared up to bit 3 abrupt shutdown. A cause
     that joins a controller reset may have found it finished already. */
  if (fn->cause_count == CAUSE_MAX) {
    fail("function %d: more than %d reset causes without EV_RESET_DONE", func, CAUSE_MAX);
  } else {
    int cut = CUT_NONE;
    if (fn->state != FN_RESETTING)
      cut = fn->end_unsure ? CUT_MAY : CUT_MUST;
    else if (!fn->cause_has_flr)
      cut = CUT_MAY;
    fn->cause_bit[fn->cause_count] = (uint8_t)(1u << kind);
    fn->cause_cut[fn->cause_count] = (uint8_t)cut;
    fn->cause_count++;
  }
  if (fn->state != FN_RESETTING) fn->cause_has_flr = 0;
  if (kind == RESET_FLR || kind == RESET_VF_DISABLE) fn->cause_has_flr = 1;

  /* A controller reset keeps CSTS until it finishes, an FLR or VF disable reads zero at once */
  if (kind == RESET_CC || kind == RESET_ABRUPT) {
    if (fn->state != FN_RESETTING) {
      fn->reset_csts = csts_last(fn);
      fn->reset_ignore = fn->state == FN_ENABLING ? CSTS_RDY : 0;
    }
    if (kind == RESET_ABRUPT) fn->reset_ignore |= CSTS_SHST_BUSY;
    if (fn->state == FN_RESETTING && fn->reset_kind == RESET_ABRUPT) {
      fn->reset_ignore |= CSTS_SHST_BUSY | CSTS_SHST_DONE;
      csts_push_masked(fn, fn->reset_csts, fn->reset_ignore, ACT_NONE);
    }
  } else {
    fn->held_cc_valid = 0;
    csts_push(fn, 0, ACT_NONE);
  }
  fn->state = FN_RESETTING;
  fn->reset_kind = kind;
  for (q = 0; q < MAX_HQID; q++) {
    model_cmd *cmd;
    if (!fn->sq[q]) continue;
    for (cmd = fn->sq[q]->head; cmd; cmd = cmd->next) {
      model_xfer *xfer;
      cmd->aborted_fn = 1;
      for (xfer = cmd->xfers; xfer; xfer = xfer->next) xfer->optional = 1;
    }
  }
  for (v = 0; v < NUM_VECTORS; v++) {
    msix_soften(fn, v);
    fn->soft[v] += fn->uncovered[v] + fn->spill[v];
    fn->uncovered[v] = 0;
    fn->spill[v] = 0;
  }
}

static void apply_cc(model_fn *fn, int func, uint32_t value);
static void enable(model_fn *fn, int func);

static void finish_reset(model_fn *fn, int func) {
  unsigned q;
  int dispatched = 0;
  int unseen_end;
  note(1, "function %d: reset done", func);
  for (q = 0; q < MAX_HQID; q++) {
    model_cmd *cmd;
    if (!fn->sq[q]) continue;
    for (cmd = fn->sq[q]->head; cmd; cmd = cmd->next)
      if (cmd->dispatched && !cmd->complete_seen) dispatched++;
  }
  /* A CC.EN reset that began before RDY was seen ends, for the model, at the first CSTS read of
     zero, which may come before the block has sent or had acknowledged its ABORT */
  unseen_end = fn->reset_kind == RESET_CC && (fn->reset_ignore & CSTS_RDY) && !fn->flr_pending;
  if (dispatched && !fn->abort_seen)
    fail("function %d: reset ended with %d dispatched commands and no ABORT on the back end",
         func, dispatched);
  else if (fn->abort_unacked && !unseen_end)
    fail("function %d: reset ended before the back end acknowledged its ABORT", func);
  fn->late_abort_ok = unseen_end && !fn->abort_seen;
  fn->end_unsure = unseen_end;
  fn_clear_queues(fn);
  if (fn->reset_kind == RESET_FLR || fn->reset_kind == RESET_VF_DISABLE) {
    fn->cc = 0;
    fn->aqa = 0;
    fn->asq = 0;
    fn->acq = 0;
    msix_clear(fn);
  } else {
    unsigned v;
    for (v = 0; v < NUM_VECTORS; v++) {
      fn->owed[v] = 0;
      fn->soft[v] = 0;
      fn->uncovered[v] = 0;
      fn->spill[v] = 0;
    }
  }
  fn->state = FN_OFF;
  fn->resets_started = 0;
  fn->abort_seen = 0;
  if (!unseen_end) fn->abort_unacked = 0;
  fn->abort_acked = 0;
  fn->flr_pending = 0;
  csts_restart(fn);

  /* An abrupt shutdown leaves CC.EN and RDY set and only reports SHST complete */
  if (fn->reset_kind == RESET_ABRUPT) {
    fn->state = FN_SHUTDOWN;
    fn->csts[0].value = (uint8_t)((fn->reset_csts & ~(CSTS_SHST_BUSY | CSTS_SHST_DONE)) |
                                  CSTS_SHST_DONE);
    fn->csts[0].ignore = (uint8_t)(fn->reset_ignore & CSTS_RDY);
  }
  if (fn->held_cc_valid) {
    fn->held_cc_valid = 0;
    if (fn->cc & CC_EN) enable(fn, func);
  }
}

/* CSTS once a controller reset has finished */
static unsigned reset_done_csts(const model_fn *fn) {
  if (fn->reset_kind == RESET_ABRUPT)
    return (fn->reset_csts & ~(CSTS_SHST_BUSY | CSTS_SHST_DONE)) | CSTS_SHST_DONE;
  return 0;
}

/* Controller configuration */

static void enable(model_fn *fn, int func) {
  unsigned asqs = fn->aqa & 0xfffu;
  unsigned acqs = (fn->aqa >> 16) & 0xfffu;
  unsigned mps = (fn->cc >> 7) & 0xfu;
  unsigned css = (fn->cc >> 4) & 0x7u;
  if (asqs < 1 || acqs < 1 || mps > model.cap_mpsmax || css != 0) {
    note(1, "function %d: enable refused (AQA 0x%08x CC 0x%08x)", func, fn->aqa, fn->cc);
    fn->state = FN_ENABLE_FAIL;
    csts_push(fn, CSTS_CFS, ACT_NONE);
    return;
  }
  fn_clear_queues(fn);
  fn->late_abort_ok = 0;
  sq_create(fn, 0, fn->asq, asqs + 1, 0);
  cq_create(fn, 0, fn->acq, acqs + 1, 1, 0);
  fn->ao_sq_exists[0] = 1;
  fn->ao_cq_exists[0] = 1;
  fn->state = FN_ENABLING;
  csts_push(fn, CSTS_RDY, ACT_READY);
  note(1, "function %d: enable, admin SQ %u entries at 0x%llx, CQ %u entries at 0x%llx", func,
       asqs + 1, (unsigned long long)fn->asq, acqs + 1, (unsigned long long)fn->acq);
}

static void apply_cc(model_fn *fn, int func, uint32_t value) {
  uint32_t old = fn->cc;
  uint32_t next = value & CC_WRITABLE;
  if (old & CC_EN) next = (old & ~(CC_EN | CC_SHN_MASK)) | (next & (CC_EN | CC_SHN_MASK));
  fn->cc = next;

  /* During a controller reset an enable waits for its end, and clearing EN joins it */
  if (fn->state == FN_RESETTING) {
    if (!(next & CC_EN))
      fn->held_cc_valid = 0;
    else if (!(old & CC_EN))
      fn->held_cc_valid = 1;
    if ((old & CC_EN) && !(next & CC_EN)) start_reset(fn, func, RESET_CC);
    return;
  }

  if (!(old & CC_EN) && (next & CC_EN)) {
    enable(fn, func);
  } else if ((old & CC_EN) && !(next & CC_EN)) {
    start_reset(fn, func, RESET_CC);
  } else if ((next & CC_EN) &&
             (((next & CC_SHN_MASK) == 0x8000u && (old & CC_SHN_MASK) != 0x8000u) ||
              (!(old & CC_SHN_MASK) && (next & CC_SHN_MASK) &&
               (fn->state == FN_FATAL || fn->state == FN_ENABLE_FAIL)))) {
    if (fn->state != FN_OFF && fn->state != FN_SHUTDOWN) start_reset(fn, func, RESET_ABRUPT);
  } else if ((next & CC_EN) && !(old & CC_SHN_MASK) && (next & CC_SHN_MASK)) {
    if (fn->state == FN_RUN || fn->state == FN_ENABLING) {
      note(1, "function %d: shutdown requested", func);
      fn->state = FN_DRAIN;
      csts_push(fn, CSTS_RDY | CSTS_SHST_BUSY, ACT_NONE);
    }
  }
}

/* Hardware admin commands, executed in admin queue order */

static void hw_execute(model_fn *fn, model_cmd *cmd) {
  unsigned qid = cmd->sqe[10] & 0xffffu;
  unsigned qsize = cmd->sqe[10] >> 16;
  unsigned cdw11 = cmd->sqe[11];
  unsigned pool = fn->pool_count;
  cmd->hw = 1;
  cmd->hw_qid = qid;
  cmd->hw_effect = HW_NONE;
  cmd->hw_status = ST_SUCCESS;
  switch (cmd->opcode) {
    case OPC_CREATE_CQ:
      if (qid == 0 || qid > pool || qid >= MAX_HQID || fn->ao_cq_exists[qid])
        cmd->hw_status = ST_INVALID_QID;
      else if (qsize == 0 || qsize > model.cap_mqes)
        cmd->hw_status = ST_INVALID_QSIZE;
      else if (!(cdw11 & 1u))
        cmd->hw_status = ST_INVALID_FIELD;
      else if ((cdw11 & 2u) && (cdw11 >> 16) >= NUM_VECTORS)
        cmd->hw_status = ST_INVALID_VECTOR;
      else if (cmd->prp1 & 0xfffu)
        cmd->hw_status = ST_INVALID_FIELD;
      else if (((fn->cc >> 20) & 0xfu) != 4)
        cmd->hw_status = ST_INVALID_FIELD;
      if (cmd->hw_status == ST_SUCCESS) {
        fn->ao_cq_exists[qid] = 1;
        fn->ao_cq_nsq[qid] = 0;
        cmd->hw_effect = HW_CREATE_CQ;
        cmd->hw_base = cmd->prp1;
        cmd->hw_entries = qsize + 1;
        cmd->hw_ien = (cdw11 >> 1) & 1u;
        cmd->hw_vector = (cdw11 >> 16) & (NUM_VECTORS - 1);
      }
      break;
    case OPC_CREATE_SQ: {
      unsigned cqid = cdw11 >> 16;
      if (qid == 0 || qid > pool || qid >= MAX_HQID || fn->ao_sq_exists[qid])
        cmd->hw_status = ST_INVALID_QID;
      else if (qsize == 0 || qsize > model.cap_mqes)
        cmd->hw_status = ST_INVALID_QSIZE;
      else if (!(cdw11 & 1u))
        cmd->hw_status = ST_INVALID_FIELD;
      else if (cqid == 0 || cqid >= MAX_HQID || !fn->ao_cq_exists[cqid])
        cmd->hw_status = ST_CQ_INVALID;
      else if (cmd->prp1 & 0xfffu)
        cmd->hw_status = ST_INVALID_FIELD;
      else if (((fn->cc >> 16) & 0xfu) != 6)
        cmd->hw_status = ST_INVALID_FIELD;
      if (cmd->hw_status == ST_SUCCESS) {
        fn->ao_sq_exists[qid] = 1;
        fn->ao_sq_cq[qid] = (uint16_t)cqid;
        fn->ao_cq_nsq[cqid]++;
        cmd->hw_effect = HW_CREATE_SQ;
        cmd->hw_base = cmd->prp1;
        cmd->hw_entries = qsize + 1;
        cmd->hw_cqid = cqid;
      }
      break;
    }
    case OPC_DELETE_SQ:
      if (qid == 0 || qid >= MAX_HQID || !fn->ao_sq_exists[qid]) {
        cmd->hw_status = ST_INVALID_QID;
      } else {
        fn->ao_sq_exists[qid] = 0;
        fn->ao_cq_nsq[fn->ao_sq_cq[qid]]--;
        cmd->hw_effect = HW_DELETE_SQ;
        if (fn->sq[qid]) fn->sq[qid]->deleting = 1;
      }
      break;
    case OPC_DELETE_CQ:
      if (qid == 0 || qid >= MAX_HQID || !fn->ao_cq_exists[qid])
        cmd->hw_status = ST_INVALID_QID;
      else if (fn->ao_cq_nsq[qid])
        cmd->hw_status = ST_INVALID_QDELETION;
      else {
        fn->ao_cq_exists[qid] = 0;
        cmd->hw_effect = HW_DELETE_CQ;
      }
      break;
    default:
      break;
  }
  note(1, "function %d: admin opcode 0x%02x qid %u predicted status 0x%04x", cmd->func,
       cmd->opcode, qid, cmd->hw_status);
}

/* Doorbells */

static int sq_doorbell(model_fn *fn, int func, unsigned qid, uint32_t value) {
  model_sq *sq = qid < MAX_HQID ? fn->sq[qid] : NULL;
  uint32_t forward;
  uint32_t outstanding;
  if (qid > fn->pool_count || !sq || !sq->live) {
    note(1, "function %d: SQ %u tail doorbell dropped, no queue", func, qid);
    return 0;
  }
  if (value >= sq->entries) {
    note(1, "function %d: SQ %u tail %u dropped, out of range", func, qid, value);
    return 0;
  }
  outstanding = (uint32_t)(sq->tail_abs - sq->fetch_abs);
  forward = (value + sq->entries - sq->tail) % sq->entries;
  if (forward == 0) return 0;

  /* A tail that lands among entries the model has not yet seen fetched may or may not pass the
     block's fetch head, so the outcome cannot be predicted. */
  if (forward + outstanding >= sq->entries)
    return fail("function %d: SQ %u tail %u moves back over unfetched entries (stimulus)", func,
                qid, value);

  while (sq->tail != value) {
    model_cmd *cmd = (model_cmd *)calloc(1, sizeof(model_cmd));
    uint64_t slot = sq->base + (uint64_t)sq->tail * 64u;
    int i;
    for (i = 0; i < 16; i++) cmd->sqe[i] = mem_read32(model.host, func, slot + (uint64_t)i * 4u);
    cmd->func = func;
    cmd->sqid = (int)qid;
    cmd->abs = sq->tail_abs;
    cmd->opcode = cmd->sqe[0] & 0xffu;
    cmd->cid = cmd->sqe[0] >> 16;
    cmd->prp1 = (uint64_t)cmd->sqe[6] | ((uint64_t)cmd->sqe[7] << 32);
    cmd->prp2 = (uint64_t)cmd->sqe[8] | ((uint64_t)cmd->sqe[9] << 32);
    cmd->tag = -1;
    cmd->prev = sq->last;
    if (sq->last)
      sq->last->next = cmd;
    else
      sq->head = cmd;
    sq->last = cmd;
    if (qid == 0 &&
        (cmd->opcode == OPC_CREATE_CQ || cmd->opcode == OPC_CREATE_SQ ||
         cmd->opcode == OPC_DELETE_SQ || cmd->opcode == OPC_DELETE_CQ))
      hw_execute(fn, cmd);
    note(1, "function %d: SQ %u slot %u posted opcode 0x%02x CID 0x%04x", func, qid, sq->tail,
         cmd->opcode, cmd->cid);
    sq->tail = (sq->tail + 1) % sq->entries;
    sq->tail_abs++;
  }
  return 0;
}

static int cq_quiet(const model_fn *fn, unsigned qid) {
  unsigned q;
  for (q = 0; q < MAX_HQID; q++)
    if (fn->sq[q] && fn->sq[q]->cqid == qid && fn->sq[q]->head) return 0;
  return 1;
}

static int cq_doorbell(model_fn *fn, int func, unsigned qid, uint32_t value) {
  model_cq *cq = qid < MAX_HQID ? fn->cq[qid] : NULL;
  uint32_t advance;
  uint32_t pending;
  if (qid > fn->pool_count || !cq) {
    note(1, "function %d: CQ %u head doorbell dropped, no queue", func, qid);
    return 0;
  }
  if (value >= cq->entries) {
    note(1, "function %d: CQ %u head %u dropped, out of range", func, qid, value);
    return 0;
  }
  advance = (value + cq->entries - cq->head) % cq->entries;
  pending = (cq->tail + cq->entries - cq->head) % cq->entries;

  /* With no command of the CQ's SQs left, the only reserved slots hold posted CQEs, so a head
     beyond them is known to be invalid and is dropped. */
  if (advance > pending && cq_quiet(fn, qid)) {
    note(1, "function %d: CQ %u head %u dropped, passes the %u posted entries", func, qid, value,
         pending);
    return 0;
  }
  if (advance > pending)
    return fail("function %d: CQ %u head %u passes the %u entries posted so far (stimulus)", func,
                qid, value, pending);
  cq->head = value;
  cq->consumed += advance;
  return 0;
}

/* PRP walk of one transfer */

static void seg_push(model_xfer *xfer, uint64_t host, uint64_t rel, uint64_t len) {
  while (len) {
    uint64_t piece = min64(len, 0x1000u - (host & 0xfffu));
    if (xfer->nseg == xfer->seg_cap) {
      xfer->seg_cap = xfer->seg_cap ? xfer->seg_cap * 2 : 8;
      xfer->seg = (host_seg *)realloc(xfer->seg, (size_t)xfer->seg_cap * sizeof(host_seg));
    }
    xfer->seg[xfer->nseg].host = host;
    xfer->seg[xfer->nseg].rel = (uint32_t)rel;
    xfer->seg[xfer->nseg].len = (uint32_t)piece;
    xfer->nseg++;
    host += piece;
    rel += piece;
    len -= piece;
  }
}

static int prp_uses_list(const model_fn *fn, const model_cmd *cmd) {
  uint64_t page = page_bytes(fn);
  uint64_t off1 = cmd->prp1 & (page - 1);
  return off1 + cmd->total > 2 * page;
}

static void prp_walk(const model_fn *fn, const model_cmd *cmd, model_xfer *xfer) {
  uint64_t page = page_bytes(fn);
  uint64_t off1 = cmd->prp1 & (page - 1);
  uint64_t first_len = page - off1;
  uint64_t pos = xfer->offset;
  uint64_t end = (uint64_t)xfer->offset + xfer->length;
  uint64_t bad = UINT64_MAX;

  if (cmd->prp1 & 3u) bad = 0;
  if (pos < first_len) {
    uint64_t stop = min64(end, first_len);
    seg_push(xfer, cmd->prp1 + pos, pos - xfer->offset, stop - pos);
    pos = stop;
  }

  if (pos < end) {
    uint64_t entries = (cmd->total - first_len + page - 1) / page;
    uint64_t k_first = (pos - first_len) / page;
    uint64_t k_last = (end - 1 - first_len) / page;
    if (!prp_uses_list(fn, cmd)) {
      if (cmd->prp2 & (page - 1)) bad = min64(bad, first_len);
      seg_push(xfer, cmd->prp2 + (pos - first_len), pos - xfer->offset, end - pos);
    } else if (cmd->prp2 & 7u) {
      bad = min64(bad, first_len);
    } else {
      uint64_t list = cmd->prp2;
      uint64_t base_index = 0;
      uint64_t avail = (page - (list & (page - 1))) / 8;
      uint64_t k;
      for (k = 0; k <= k_last; k++) {
        uint64_t entry;
        uint64_t page_start = first_len + k * page;
        uint64_t from;
        uint64_t stop;

        /* last qword of a list page chains on while more entries remain */
        if (k - base_index == avail - 1 && entries - base_index > avail) {
          uint64_t next = mem_read64(model.host, cmd->func, list + (avail - 1) * 8);
          if (next & (page - 1)) {
            bad = min64(bad, page_start);
            break;
          }
          list = next;
          base_index = k;
          avail = page / 8;
        }
        if (k < k_first) continue;
        entry = mem_read64(model.host, cmd->func, list + (k - base_index) * 8);
        if (entry & (page - 1)) {
          bad = min64(bad, page_start);
          break;
        }
        from = max64(pos, page_start);
        stop = min64(end, page_start + page);
        seg_push(xfer, entry + (from - page_start), from - xfer->offset, stop - from);
      }
    }
  }

  if (bad == UINT64_MAX)
    xfer->err_pos = xfer->length;
  else if (bad <= xfer->offset)
    xfer->err_pos = 0;
  else
    xfer->err_pos = (uint32_t)min64(bad - xfer->offset, xfer->length);
}

/* Register every list page of the command so list reads can be checked, prefetch included */
static void prp_register_lists(const model_fn *fn, model_cmd *cmd) {
  uint64_t page = page_bytes(fn);
  uint64_t off1 = cmd->prp1 & (page - 1);
  uint64_t entries;
  uint64_t list = cmd->prp2;
  uint64_t base_index = 0;
  uint64_t avail;
  int guard = 0;
  cmd->lists_done = 1;
  if (!prp_uses_list(fn, cmd) || (list & 7u)) return;
  entries = (cmd->total - (page - off1) + page - 1) / page;
  avail = (page - (list & (page - 1))) / 8;
  while (guard++ < 1 << 20) {
    list_region *region;
    cmd->lists = (list_region *)realloc(cmd->lists, (size_t)(cmd->nlist + 1) * sizeof(list_region));
    region = &cmd->lists[cmd->nlist++];
    region->start = list;
    region->len = (uint32_t)(avail * 8);
    index_add(SPACE_LIST, cmd->func, list, region->len, 0, cmd);
    if (entries - base_index <= avail) break;
    base_index += avail - 1;
    list = mem_read64(model.host, cmd->func, list + (avail - 1) * 8);
    if (list & (page - 1)) break;
    avail = page / 8;
  }
}

/* Completion entries */

static int cmd_eligible(const model_sq *sq, const model_cmd *cmd) {
  if (cmd->hw) return cmd->abs < sq->fetch_abs;
  if (cmd->aborted_sq) return 1;
  return cmd->complete_seen;
}

static int hw_finish(model_fn *fn, int func, model_cmd *cmd) {
  int errors = 0;
  model_sq *sq;
  unsigned qid = cmd->hw_qid;
  switch (cmd->hw_effect) {
    case HW_CREATE_CQ:
      if (fn->cq[qid]) cq_destroy(fn, qid);
      cq_create(fn, qid, cmd->hw_base, cmd->hw_entries, cmd->hw_ien, cmd->hw_vector);
      break;
    case HW_CREATE_SQ:
      if (fn->sq[qid]) sq_destroy(fn, qid);
      sq = sq_create(fn, qid, cmd->hw_base, cmd->hw_entries, cmd->hw_cqid);
      sq->live = 1;
      if (!fn->ao_sq_exists[qid]) sq->deleting = 1;
      break;
    case HW_DELETE_SQ: {
      model_cmd *pending;
      sq = fn->sq[qid];
      if (!sq) break;
      if (!sq->abort_seen || !sq->abort_acked)
        errors += fail("function %d: Delete SQ %u completed without an acknowledged SQ ABORT", func,
                       qid);
      for (pending = sq->head; pending; pending = pending->next)
        if (pending->dispatched || pending->abs < sq->fetch_abs)
          errors += fail("function %d: Delete SQ %u completed before command CID 0x%04x of it",
                         func, qid, pending->cid);
      sq_destroy(fn, qid);
      break;
    }
    case HW_DELETE_CQ: {
      unsigned q;
      for (q = 0; q < MAX_HQID; q++)
        if (fn->sq[q] && fn->sq[q]->cqid == qid && q != 0)
          errors += fail("function %d: CQ %u deleted while SQ %u is bound to it", func, qid, q);
      cq_destroy(fn, qid);
      break;
    }
    default:
      break;
  }
  return errors;
}

static int cqe_check(model_fn *fn, int func, model_cq *cq, uint64_t addr, const unsigned *data) {
  uint64_t delta = addr - cq->base;
  uint32_t slot = (uint32_t)(delta / 16);
  unsigned sqid = data[2] >> 16;
  unsigned sqhd = data[2] & 0xffffu;
  unsigned cid = data[3] & 0xffffu;
  unsigned phase = (data[3] >> 16) & 1u;
  unsigned status = data[3] >> 17;
  int errors = 0;
  model_sq *sq;
  model_cmd *cmd;
  model_xfer *xfer;
  unsigned expect_status;
  unsigned alt_status;
  uint32_t expect_dw0 = 0;
  uint32_t expect_dw1 = 0;
  int aborted_cqe;
  int i;

  if (delta % 16 || slot >= cq->entries)
    return fail("function %d: CQE at 0x%llx not on a CQ %u slot", func, (unsigned long long)addr,
                cq->qid);

  /* With ATS a later slot's CQE may overtake an earlier one that waits for its translation */
  if (slot != cq->tail) {
    uint32_t distance = (slot + cq->entries - cq->tail) % cq->entries;
    uint32_t room = (cq->head + cq->entries - 1 - cq->tail) % cq->entries;
    int slot_phase = slot > cq->tail ? cq->phase : !cq->phase;
    if (!fn->ats_en && !fn->ats_toggled)
      return fail("function %d: CQE for CQ %u at slot %u, expected tail slot %u", func, cq->qid,
                  slot, cq->tail);
    uint32_t waiting = 0;
    unsigned q;
    for (q = 0; q < MAX_HQID; q++) {
      model_cmd *other;
      if (!fn->sq[q] || fn->sq[q]->cqid != cq->qid) continue;
      for (other = fn->sq[q]->head; other; other = other->next)
        if (cmd_eligible(fn->sq[q], other)) waiting++;
    }
    if (distance >= room || distance >= waiting + cq->ahead_count)
      return fail("function %d: CQE for CQ %u at slot %u, beyond tail %u by more than the %u "
                  "completions not yet posted",
                  func, cq->qid, slot, cq->tail, waiting);
    if (!cq->ahead) cq->ahead = (uint8_t *)calloc(cq->entries, 1);
    if (cq->ahead[slot])
      return fail("function %d: second CQE for CQ %u slot %u", func, cq->qid, slot);
    if (phase != (unsigned)slot_phase)
      errors += fail("function %d: CQE in CQ %u slot %u has phase %u, expected %d", func, cq->qid,
                     slot, phase, slot_phase);
    cq->ahead[slot] = 1;
    cq->ahead_count++;
  } else {
    if ((cq->tail + 1) % cq->entries == cq->head)
      errors += fail("function %d: CQE written into full CQ %u (tail %u head %u)", func, cq->qid,
                     cq->tail, cq->head);
    if (phase != (unsigned)cq->phase)
      errors += fail("function %d: CQE in CQ %u slot %u has phase %u, expected %d", func, cq->qid,
                     slot, phase, cq->phase);

    /* tail moves whatever the content, so one bad entry does not cascade */
    do {
      if (cq->ahead && cq->ahead[cq->tail]) {
        cq->ahead[cq->tail] = 0;
        cq->ahead_count--;
      }
      cq->tail = (cq->tail + 1) % cq->entries;
      if (cq->tail == 0) cq->phase ^= 1;
    } while (cq->ahead_count && cq->ahead[cq->tail]);
  }
  cq->posted++;

  sq = sqid < MAX_HQID ? fn->sq[sqid] : NULL;
  if (!sq)
    return errors + fail("function %d: CQE in CQ %u names SQID %u, which does not exist", func,
                         cq->qid, sqid);
  if (sq->cqid != cq->qid)
    errors += fail("function %d: CQE for SQ %u landed in CQ %u, SQ is bound to CQ %u", func, sqid,
                   cq->qid, sq->cqid);
  for (cmd = sq->head; cmd; cmd = cmd->next)
    if (cmd->cid == cid && cmd_eligible(sq, cmd)) break;
  if (!cmd)
    return errors + fail("function %d: CQE SQID %u CID 0x%04x status 0x%04x matches no completed "
                         "command",
                         func, sqid, cid, status);

  /* expected content */
  if (cmd->hw) {
    expect_status = cmd->hw_status;
    alt_status = expect_status;
  } else {
    unsigned normal = cmd->first_err ? cmd->first_err : cmd->complete_status;
    if (cmd->aborted_sq) {
      expect_status = ST_ABORT_SQ_DELETION;
      alt_status = cmd->complete_before_abort ? normal : expect_status;
    } else {
      expect_status = normal;
      alt_status = normal;
    }
  }
  aborted_cqe = !cmd->hw && cmd->aborted_sq && status == ST_ABORT_SQ_DELETION;
  if (status != expect_status && status != alt_status)
    errors += fail("function %d: CQE SQID %u CID 0x%04x status 0x%04x, expected 0x%04x%s", func,
                   sqid, cid, status, expect_status,
                   alt_status != expect_status ? " or the back-end status" : "");
  if (aborted_cqe && !sq->abort_acked)
    errors += fail("function %d: CQE SQID %u CID 0x%04x aborted before ABORT_ACK", func, sqid, cid);
  if (!cmd->hw && !aborted_cqe) {
    expect_dw0 = cmd->dw0;
    expect_dw1 = cmd->dw1;
  }
  if (aborted_cqe && cmd->complete_before_abort && data[0] == cmd->dw0 && data[1] == cmd->dw1) {
    expect_dw0 = cmd->dw0;
    expect_dw1 = cmd->dw1;
  }
  if (data[0] != expect_dw0 || data[1] != expect_dw1)
    errors += fail("function %d: CQE SQID %u CID 0x%04x DW0/DW1 0x%08x/0x%08x, expected "
                   "0x%08x/0x%08x",
                   func, sqid, cid, data[0], data[1], expect_dw0, expect_dw1);
  if (cmd->xfer_out)
    errors += fail("function %d: CQE SQID %u CID 0x%04x while its XFER is outstanding", func, sqid,
                   cid);

  /* SQHD is a consumed head, no older than the last one reported and past this command. Once an
     SQ is being deleted its head may already be cleared, so it is not checked. */
  if (!aborted_cqe && !(sq->deleting && sq->abort_seen)) {
    uint64_t low = cq->ahead_count ? cmd->abs + 1 : max64(sq->sqhd_abs, cmd->abs + 1);
    uint64_t high = sq->fetch_abs;
    uint64_t head;
    if (sqhd >= sq->entries) {
      errors += fail("function %d: CQE SQID %u CID 0x%04x SQHD %u beyond queue size %u", func,
                     sqid, cid, sqhd, sq->entries);
    } else {
      head = low - low % sq->entries + sqhd;
      if (head < low) head += sq->entries;
      if (head > high)
        errors += fail("function %d: CQE SQID %u CID 0x%04x SQHD %u outside the consumed range "
                       "%llu..%llu (mod %u)",
                       func, sqid, cid, sqhd, (unsigned long long)(low % sq->entries),
                       (unsigned long long)(high % sq->entries), sq->entries);
      else
        sq->sqhd_abs = max64(sq->sqhd_abs, head);
    }
  }

  /* data precedes its CQE */
  for (xfer = cmd->xfers; xfer; xfer = xfer->next) {
    uint32_t missing = 0;
    uint32_t first = 0;
    uint32_t byte;
    if (xfer->to_ctrl || xfer->optional || !xfer->done || xfer->done_status != ST_SUCCESS) continue;
    for (byte = 0; byte < xfer->err_pos; byte++)
      if (!xfer->seen[byte]) {
        if (!missing) first = byte;
        missing++;
      }
    if (missing)
      errors += fail("function %d: CQE SQID %u CID 0x%04x before %u data bytes of its XFER at "
                     "offset %u (first missing command byte %u)",
                     func, sqid, cid, missing, xfer->offset, xfer->offset + first);
  }

  note(1, "function %d: CQE CQ %u slot %u SQID %u CID 0x%04x status 0x%04x", func, cq->qid, slot,
       sqid, cid, status);
  {
    uint8_t bytes[16];
    for (i = 0; i < 16; i++) bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    mem_copy_in(model.host, func, addr, bytes, 16);
  }

  sq_unlink(sq, cmd);
  if (cmd->hw && cmd->hw_status == ST_SUCCESS) errors += hw_finish(fn, func, cmd);
  cmd_free(cmd);

  /* interrupt */
  if (cq->ien && fn->msix_en) {
    unsigned vector = cq->vector;
    if (cq->qid != 0 && vector_coalesced(fn, vector)) {
      /* Without a time limit the CQE that reaches the count releases the batch. Later CQEs start
         the next batch even when they reach TX ahead of its message. */
      fn->uncovered[vector]++;
      if (!fn->coal_time && fn->coal_count && fn->uncovered[vector] >= fn->coal_count) {
        fn->uncovered[vector] = 0;
        if (vector_masked(fn, vector))
          fn->pba[vector] = 1;
        else
          fn->owed[vector]++;
      }
    } else if (vector_masked(fn, vector))
      fn->pba[vector] = 1;
    else
      fn->owed[vector]++;
  }
  return errors;
}

static int msix_check(model_fn *fn, int func, uint64_t addr, uint32_t value, int *matched) {
  unsigned v;
  int address_hit = -1;
  *matched = 0;
  for (v = 0; v < NUM_VECTORS; v++) {
    uint64_t target = (uint64_t)fn->msix[v][0] | ((uint64_t)fn->msix[v][1] << 32);
    if (target != addr || (fn->msix[v][0] == 0 && fn->msix[v][1] == 0)) continue;
    if (address_hit < 0) address_hit = (int)v;
    if (fn->msix[v][2] != value) continue;
    if (fn->owed[v]) {
      fn->owed[v]--;
    } else if (fn->soft[v]) {
      fn->soft[v]--;
    } else if ((fn->uncovered[v] || fn->spill[v]) && !vector_masked(fn, v)) {
      /* A timed release covers the CQEs counted up to a moment the model does not see, so all
         but one of the CQEs it may cover can still be waiting for the next message */
      if (vector_coalesced(fn, v) && fn->coal_time) {
        fn->spill[v] = fn->spill[v] + fn->uncovered[v] - 1u;
        fn->uncovered[v] = 0;
      } else if (fn->spill[v]) {
        fn->spill[v]--;
      } else if (vector_coalesced(fn, v) && fn->coal_count) {
        *matched = 1;
        return fail("function %d: MSI-X message on vector %u after %u CQEs, below the count %u", func,
                    v, fn->uncovered[v], fn->coal_count);
      } else {
        fn->uncovered[v] = 0;
      }
    } else {
      continue;
    }
    *matched = 1;
    note(1, "function %d: MSI-X vector %u", func, v);
    return 0;
  }
  if (address_hit >= 0) {
    *matched = 1;
    return fail("function %d: MSI-X message 0x%08x to 0x%llx (vector %d) with no CQE pending on an "
                "unmasked vector",
                func, value, (unsigned long long)addr, address_hit);
  }
  return 0;
}

static int data_write_check(model_fn *fn, int func, uint64_t addr, const uint8_t *bytes,
                            uint32_t nbytes) {
  index_node *node = NULL;
  model_xfer *xfer = NULL;
  uint32_t rel;
  uint32_t i;
  uint32_t mismatch = 0;
  uint32_t first_bad = 0;
  int errors = 0;

  int repeated = 0;

  while ((node = index_find(SPACE_C2H, func, addr, nbytes, node)) != NULL) {
    model_xfer *candidate = (model_xfer *)node->owner;
    uint32_t at = node->rel + (uint32_t)(addr - node->start);
    if (candidate->abort_start) continue;
    if (candidate->seen[at]) {
      repeated = 1;
      continue;
    }
    xfer = candidate;
    break;
  }
  if (!xfer) {
    if (repeated)
      return fail("function %d: MWr of %u bytes at 0x%llx writes data already written", func,
                  nbytes, (unsigned long long)addr);
    return fail("function %d: MWr of %u bytes at 0x%llx matches no expected data, CQE or MSI-X",
                func, nbytes, (unsigned long long)addr);
  }
  if (nbytes > mps_bytes(fn))
    errors += fail("function %d: data MWr of %u bytes exceeds MPS %u", func, nbytes, mps_bytes(fn));

  rel = node->rel + (uint32_t)(addr - node->start);
  for (i = 0; i < nbytes; i++) {
    uint32_t at = rel + i;
    if (at >= xfer->err_pos) {
      errors += fail("function %d: MWr at 0x%llx writes command byte %u beyond a PRP violation",
                     func, (unsigned long long)(addr + i), xfer->offset + at);
      break;
    }
    if (xfer->seen[at]) {
      errors += fail("function %d: command byte %u written twice (host 0x%llx)", func,
                     xfer->offset + at, (unsigned long long)(addr + i));
      break;
    }
    if (bytes[i] != xfer->data[at]) {
      if (!mismatch) first_bad = i;
      mismatch++;
    }
    xfer->seen[at] = 1;
  }
  mem_copy_in(model.host, func, addr, bytes, nbytes);
  if (mismatch)
    errors += fail("function %d: MWr at 0x%llx has %u wrong bytes, first at host 0x%llx: 0x%02x, "
                   "expected 0x%02x (tag %d, command byte %u)",
                   func, (unsigned long long)addr, mismatch, (unsigned long long)(addr + first_bad),
                   bytes[first_bad], xfer->data[rel + first_bad], xfer->cmd->tag,
                   xfer->offset + rel + first_bad);
  return errors;
}

/* Public entry points: setup */

void bnv_model_reset(int num_func, int num_pool) {
  int f;
  unsigned i;
  if (model.ready) {
    for (f = 0; f < MAX_FUNC; f++)
      if (model.fn[f]) {
        fn_clear_queues(model.fn[f]);
        free(model.fn[f]);
        model.fn[f] = NULL;
      }
    for (i = 0; i < INDEX_BUCKETS; i++) {
      index_node *node = model.index[i];
      while (node) {
        index_node *next = node->next;
        free(node);
        node = next;
      }
      model.index[i] = NULL;
    }
    for (i = 0; i < ATS_BUCKETS; i++) {
      ats_node *node = model.ats[i];
      while (node) {
        ats_node *next = node->next;
        free(node);
        node = next;
      }
      model.ats[i] = NULL;
    }
    mem_clear(model.host);
    mem_clear(model.buf);
  } else {
    model.host = (sparse_mem *)calloc(1, sizeof(sparse_mem));
    model.buf = (sparse_mem *)calloc(1, sizeof(sparse_mem));
  }
  if (num_func < 1 || num_func > MAX_FUNC) num_func = MAX_FUNC;
  if (num_pool < 0) num_pool = 0;
  model.num_func = num_func;
  model.num_pool = num_pool;
  model.cap_mqes = 0xffffu;
  model.cap_to = 0x28u;
  model.cap_mpsmax = 4u;
  memset(model.tag_cmd, 0, sizeof(model.tag_cmd));
  memset(model.abort, 0, sizeof(model.abort));
  model.ats_seq = 0;
  model.inval_count = 0;
  for (f = 0; f < num_func; f++) {
    model_fn *fn = (model_fn *)calloc(1, sizeof(model_fn));
    fn->state = FN_OFF;
    fn->pool_base = (uint32_t)(f * (num_pool / num_func));
    fn->pool_count = (uint32_t)(num_pool / num_func);
    fn->bme = 1;
    fn->vf_en = 1;
    fn->msix_en = 1;
    msix_clear(fn);
    csts_restart(fn);
    model.fn[f] = fn;
  }
  model.errors = 0;
  model.last[0] = 0;
  model.ready = 1;
}

void bnv_model_apb_write(int addr, unsigned int data) {
  if (!model.ready) return;
  if (addr == 0x0008) {
    model.cap_mqes = data & 0xffffu;
  } else if (addr == 0x000c) {
    model.cap_to = data & 0xffu;
    model.cap_mpsmax = (data >> 8) & 0xfu;
  } else if (addr == 0x0034) {
    int func = (int)(data & 0x3fu);
    if (func < model.num_func) {
      model_fn *fn = model.fn[func];
      if (fn->state == FN_DRAIN) csts_push(fn, CSTS_RDY | CSTS_SHST_DONE, ACT_NONE);
    }
  } else if (addr >= 0x1000 && addr < 0x1000 + 0x40 * model.num_func) {
    model_fn *fn = model.fn[(addr - 0x1000) / 0x40];
    int reg = (addr - 0x1000) % 0x40;
    if (reg == 0x00 && fn->state == FN_OFF) {
      fn->pool_base = data & 0x3ffu;
      fn->pool_count = (data >> 16) & 0x7ffu;
      if (fn->pool_count >= MAX_HQID) fn->pool_count = MAX_HQID - 1;
    } else if (reg == 0x24) {
      fn->coal_count = data & 0xffu;
      fn->coal_time = data >> 16;
    } else if (reg == 0x30) {
      fn->coal_disable = data;
    }
  }
}

void bnv_model_fn_sideband(int func, int bme, int vf_en, int msix_en, int msix_mask, int mps,
                           int mrrs, int ats_en) {
  model_fn *fn = fn_get(func);
  unsigned v;
  if (!fn) return;
  ats_en = ats_en != 0;
  if (fn->sideband_seen && ats_en != fn->ats_en) fn->ats_toggled = 1;
  fn->ats_en = ats_en;
  fn->sideband_seen = 1;
  bme = bme != 0;
  vf_en = vf_en != 0;
  msix_en = msix_en != 0;
  msix_mask = msix_mask != 0;
  fn->mps = mps & 7;
  fn->mrrs = mrrs & 7;

  if (fn->bme && !bme &&
      (fn->state == FN_RUN || fn->state == FN_DRAIN || fn->state == FN_ENABLING)) {
    note(1, "function %d: bus master off while ready, fatal", func);
    /* An enable that has not shown RDY yet may finish or not */
    csts_push_masked(fn, csts_last(fn) | CSTS_CFS, fn->state == FN_ENABLING ? CSTS_RDY : 0,
                     ACT_NONE);
    fn->state = FN_FATAL;
  }
  fn->bme = bme;

  if (func > 0 && fn->vf_en && !vf_en) {
    fn->flr_pending = 1;
    start_reset(fn, func, RESET_VF_DISABLE);
  }
  fn->vf_en = vf_en;

  if (fn->msix_en && !msix_en)
    for (v = 0; v < NUM_VECTORS; v++) msix_soften(fn, v);
  fn->msix_en = msix_en;
  if (!fn->msix_mask && msix_mask)
    for (v = 0; v < NUM_VECTORS; v++) msix_soften(fn, v);
  fn->msix_mask = msix_mask;
  if (!msix_mask)
    for (v = 0; v < NUM_VECTORS; v++) msix_unmasked(fn, v);
}

void bnv_model_fn_flr(int func) {
  model_fn *fn = fn_get(func);
  if (!fn) return;
  fn->flr_pending = 1;
  start_reset(fn, func, RESET_FLR);
}

int bnv_model_fn_flr_done(int func) {
  model_fn *fn = fn_get(func);
  if (!fn) return 1;
  if (!fn->flr_pending)
    return fail("function %d: FLR done without an FLR or VF disable in progress", func);
  finish_reset(fn, func);
  return 0;
}

static unsigned cause_info(const model_fn *fn, int k) {
  unsigned info = 0;
  int i;
  for (i = 0; i < k; i++) info |= fn->cause_bit[i];
  return info;
}

/* EV_RESET_DONE covers the causes from the oldest one not yet reported up to a point where a
   reset may end. Its end can be reported before the model saw it in CSTS. */
int bnv_model_fw_event(int func, int code, unsigned int info) {
  model_fn *fn = fn_get(func);
  int k;
  if (!fn) return 1;
  if (code != EV_RESET_DONE) return 0;
  note(1, "function %d: EV_RESET_DONE info 0x%x", func, info);
  if (fn->cause_count == 0)
    return fail("function %d: EV_RESET_DONE info 0x%x without a reset", func, info);
  for (k = 1; k <= fn->cause_count; k++) {
    if (k < fn->cause_count && fn->cause_cut[k] == CUT_NONE) continue;
    if (cause_info(fn, k) == info) {
      fn->cause_count -= k;
      memmove(&fn->cause_bit[0], &fn->cause_bit[k], (size_t)fn->cause_count);
      memmove(&fn->cause_cut[0], &fn->cause_cut[k], (size_t)fn->cause_count);
      return 0;
    }
    if (k < fn->cause_count && fn->cause_cut[k] == CUT_MUST) break;
  }
  return fail("function %d: EV_RESET_DONE info 0x%x, expected 0x%x", func, info,
              cause_info(fn, k <= fn->cause_count ? k : fn->cause_count));
}

void bnv_model_allow_errors(int func, int enable_errors) {
  model_fn *fn = fn_get(func);
  if (fn) fn->allow_err = enable_errors != 0;
}

/* Public entry points: memory mirrors */

void bnv_model_host_mem_write(int func, unsigned long long addr, unsigned int data) {
  uint8_t bytes[4];
  int b;
  if (!fn_get(func)) return;
  for (b = 0; b < 4; b++) bytes[b] = (uint8_t)(data >> (8 * b));
  mem_copy_in(model.host, func, addr, bytes, 4);
}

unsigned int bnv_model_host_mem_read(int func, unsigned long long addr) {
  if (!fn_get(func)) return 0;
  return mem_read32(model.host, func, addr);
}

void bnv_model_buf_write(unsigned int addr, const uint32_t *line, unsigned long long strb) {
  unsigned i;
  uint8_t *bytes;
  if (!model.ready) return;
  bytes = &mem_find(model.buf, mem_page_key(0, addr), 1)->bytes[addr & 0xfc0u];
  for (i = 0; i < 64; i++)
    if ((strb >> i) & 1u) bytes[i] = (uint8_t)(line[i / 4] >> (8 * (i % 4)));
}

void bnv_model_ats_map(int func, unsigned long long upage, unsigned long long tpage, int read_ok,
                       int write_ok) {
  ats_node *node;
  unsigned slot;
  if (!fn_get(func)) return;
  slot = ats_slot(func, tpage);
  for (node = model.ats[slot]; node; node = node->next)
    if (node->func == func && node->tpage == tpage) break;
  if (!node) {
    node = (ats_node *)calloc(1, sizeof(ats_node));
    node->func = func;
    node->tpage = tpage;
    node->next = model.ats[slot];
    model.ats[slot] = node;
  }
  node->upage = upage;
  node->seq = ++model.ats_seq;
  node->read_ok = read_ok != 0;
  node->write_ok = write_ok != 0;
}

void bnv_model_ats_inval(int func, unsigned long long page, int range_log2) {
  inval_entry *entry;
  if (!fn_get(func)) return;
  if (model.inval_count == INVAL_MAX) {
    fail("function %d: more than %d invalidations outstanding", func, INVAL_MAX);
    return;
  }
  entry = &model.inval[model.inval_count++];
  entry->func = func;
  entry->page = page;
  entry->range_log2 = range_log2;
  entry->seq = ++model.ats_seq;
}

/* Only translations answered ahead of the invalidation on the stream are dropped */
int bnv_model_ats_inval_done(int func, unsigned long long page, int range_log2) {
  unsigned i;
  int k;
  uint64_t seq;
  if (!fn_get(func)) return 1;
  for (k = 0; k < model.inval_count; k++)
    if (model.inval[k].func == func && model.inval[k].page == page &&
        model.inval[k].range_log2 == range_log2)
      break;
  if (k == model.inval_count)
    return fail("function %d: invalidation completion for page 0x%llx range %d never sent", func,
                page, range_log2);
  seq = model.inval[k].seq;
  memmove(&model.inval[k], &model.inval[k + 1],
          (size_t)(model.inval_count - k - 1) * sizeof(inval_entry));
  model.inval_count--;
  for (i = 0; i < ATS_BUCKETS; i++) {
    ats_node **link = &model.ats[i];
    while (*link) {
      ats_node *node = *link;
      int hit = node->func == func && node->seq < seq &&
                (range_log2 >= 52 || (node->upage >> range_log2) == (page >> range_log2));
      if (hit) {
        *link = node->next;
        free(node);
      } else {
        link = &node->next;
      }
    }
  }
  return 0;
}

/* Public entry points: host registers */

static uint32_t merge_bytes(uint32_t old, uint32_t value, unsigned enables) {
  unsigned b;
  for (b = 0; b < 4; b++)
    if ((enables >> b) & 1u) {
      old &= ~(0xffu << (8 * b));
      old |= value & (0xffu << (8 * b));
    }
  return old;
}

static int mmio_write_dword(model_fn *fn, int func, unsigned offset, uint32_t value,
                            unsigned enables) {
  if (fn->state == FN_RESETTING && fn->flr_pending) return 0;

  if (offset >= 0x1000 && offset < 0x4000) {
    unsigned qid = (offset - 0x1000) / 8;
    uint32_t doorbell = merge_bytes(0, value, enables) & 0xffffu;
    if (enables != 0xfu) return 0;
    if (fn->state == FN_ENABLING)
      return fail("function %d: doorbell written before CSTS.RDY was read as 1 (stimulus)", func);
    if (fn->state != FN_RUN && fn->state != FN_DRAIN) return 0;
    return (offset & 4u) ? cq_doorbell(fn, func, qid, doorbell)
                         : sq_doorbell(fn, func, qid, doorbell);
  }

  if (offset >= 0x4000 && offset < 0x4000 + 16 * NUM_VECTORS) {
    unsigned vector = (offset - 0x4000) / 16;
    unsigned word = (offset % 16) / 4;
    uint32_t before = fn->msix[vector][3] & 1u;
    fn->msix[vector][word] = merge_bytes(fn->msix[vector][word], value, enables);
    if (word == 0) fn->msix[vector][0] &= ~3u;
    if (word == 3) {
      fn->msix[vector][3] &= 1u;
      if (!before && (fn->msix[vector][3] & 1u)) msix_soften(fn, vector);
      if (before && !(fn->msix[vector][3] & 1u)) msix_unmasked(fn, vector);
    }
    return 0;
  }

  switch (offset) {
    case 0x14:
      apply_cc(fn, func, merge_bytes(fn->cc, value, enables));
      break;
    case 0x24:
      if (!(fn->cc & CC_EN)) fn->aqa = merge_bytes(fn->aqa, value, enables) & 0x0fff0fffu;
      break;
    case 0x28:
      if (!(fn->cc & CC_EN))
        fn->asq = (fn->asq & ~0xffffffffull) |
                  (merge_bytes((uint32_t)fn->asq, value, enables) & 0xfffff000u);
      break;
    case 0x2c:
      if (!(fn->cc & CC_EN))
        fn->asq = (fn->asq & 0xffffffffull) |
                  ((uint64_t)merge_bytes((uint32_t)(fn->asq >> 32), value, enables) << 32);
      break;
    case 0x30:
      if (!(fn->cc & CC_EN))
        fn->acq = (fn->acq & ~0xffffffffull) |
                  (merge_bytes((uint32_t)fn->acq, value, enables) & 0xfffff000u);
      break;
    case 0x34:
      if (!(fn->cc & CC_EN))
        fn->acq = (fn->acq & 0xffffffffull) |
                  ((uint64_t)merge_bytes((uint32_t)(fn->acq >> 32), value, enables) << 32);
      break;
    default:
      break;
  }
  return 0;
}

int bnv_model_mmio_write(int func, int offset, unsigned long long data, int byte_en) {
  model_fn *fn = fn_get(func);
  int errors = 0;
  unsigned base = (unsigned)offset & 0x7ff8u;
  if (!fn) return 1;
  note(2, "function %d: MMIO write 0x%04x = 0x%016llx be 0x%02x", func, base, data, byte_en);
  if (byte_en & 0x0f)
    errors += mmio_write_dword(fn, func, base, (uint32_t)data, (unsigned)byte_en & 0xfu);
  if (byte_en & 0xf0)
    errors += mmio_write_dword(fn, func, base + 4, (uint32_t)(data >> 32),
                               ((unsigned)byte_en >> 4) & 0xfu);
  return errors;
}

static uint32_t register_value(const model_fn *fn, unsigned offset) {
  unsigned v;
  uint32_t pba = 0;
  switch (offset) {
    case 0x00:
      return model.cap_mqes | (1u << 16) | (1u << 17) | (model.cap_to << 24);
    case 0x04:
      return (1u << 5) | (model.cap_mpsmax << 20);
    case 0x08:
      return 0x00020400u;
    case 0x14:
      return fn->cc;
    case 0x24:
      return fn->aqa;
    case 0x28:
      return (uint32_t)fn->asq;
    case 0x2c:
      return (uint32_t)(fn->asq >> 32);
    case 0x30:
      return (uint32_t)fn->acq;
    case 0x34:
      return (uint32_t)(fn->acq >> 32);
    case 0x5000:
      for (v = 0; v < NUM_VECTORS; v++)
        if (fn->pba[v]) pba |= 1u << v;
      return pba;
    default:
      break;
  }
  if (offset >= 0x4000 && offset < 0x4000 + 16 * NUM_VECTORS)
    return fn->msix[(offset - 0x4000) / 16][(offset % 16) / 4];
  return 0;
}

static int csts_read(model_fn *fn, int func, uint32_t seen) {
  int i;
  if (seen & ~0xfu) return fail("function %d: CSTS 0x%08x has reserved bits set", func, seen);

  /* The end of a controller reset is seen as the CSTS it leaves behind */
  if (fn->state == FN_RESETTING && !fn->flr_pending) {
    unsigned done = reset_done_csts(fn);
    unsigned ignore = fn->reset_kind == RESET_ABRUPT ? (fn->reset_ignore & CSTS_RDY) : 0;
    if ((seen & ~ignore) == (done & ~ignore)) {
      finish_reset(fn, func);
    } else {
      for (i = fn->csts_cur; i < fn->csts_count; i++) {
        unsigned mask = fn->csts[i].ignore | fn->reset_ignore;
        if ((fn->csts[i].value & ~mask) == (seen & ~mask)) break;
      }
      if (i == fn->csts_count)
        return fail("function %d: CSTS read 0x%x during a controller reset, expected 0x%x until "
                    "it finishes and 0x%x after",
                    func, seen, fn->csts[fn->csts_cur].value, done);
      fn->csts_cur = i;
      return 0;
    }
  }
  for (i = fn->csts_cur; i < fn->csts_count; i++)
    if ((fn->csts[i].value & ~fn->csts[i].ignore) == (seen & ~fn->csts[i].ignore)) break;
  if (i == fn->csts_count) {
    if (fn->allow_err && (seen & CSTS_CFS) &&
        (seen & ~CSTS_CFS) == fn->csts[fn->csts_cur].value) {
      csts_push(fn, seen, ACT_NONE);
      fn->csts_cur = fn->csts_count - 1;
      fn->state = FN_FATAL;
      return 0;
    }
    return fail("function %d: CSTS read 0x%x, expected 0x%x%s", func, seen,
                fn->csts[fn->csts_cur].value,
                fn->csts_count - fn->csts_cur > 1 ? " or a later step of the transition" : "");
  }
  while (fn->csts_cur < i) {
    fn->csts_cur++;
    if (fn->csts[fn->csts_cur].action == ACT_READY && fn->state == FN_ENABLING) {
      fn->state = FN_RUN;
      fn->sq[0]->live = 1;
      note(1, "function %d: ready", func);
    }
  }
  return 0;
}

int bnv_model_mmio_read(int func, int offset, int byte_en, unsigned long long data) {
  model_fn *fn = fn_get(func);
  unsigned base = (unsigned)offset & 0x7ff8u;
  int errors = 0;
  int half;
  if (!fn) return 1;
  note(2, "function %d: MMIO read 0x%04x = 0x%016llx be 0x%02x", func, base, data, byte_en);

  /* Reads return zero during an FLR or VF disable */
  if (fn->state == FN_RESETTING && fn->flr_pending) {
    if (data == 0) return 0;
    return fail("function %d: BAR0 read returned data during FLR or VF disable", func);
  }

  for (half = 0; half < 2; half++) {
    unsigned enables = ((unsigned)byte_en >> (4 * half)) & 0xfu;
    unsigned reg = base + 4u * (unsigned)half;
    uint32_t seen = (uint32_t)(data >> (32 * half));
    uint32_t mask = 0;
    unsigned b;
    if (!enables) continue;
    for (b = 0; b < 4; b++)
      if ((enables >> b) & 1u) mask |= 0xffu << (8 * b);
    if (reg == 0x1c) {
      errors += csts_read(fn, func, seen & mask);
    } else if (reg == 0x5000) {
      unsigned v;
      for (v = 0; v < NUM_VECTORS; v++)
        if (((seen & mask) >> v) & 1u && !fn->pba[v] && !fn->soft[v] && !fn->uncovered[v] &&
            !fn->spill[v])
          errors += fail("function %d: PBA bit %u set with no masked interrupt pending", func, v);
    } else {
      uint32_t expect = register_value(fn, reg);
      if ((seen & mask) != (expect & mask))
        errors += fail("function %d: BAR0 0x%04x read 0x%08x, expected 0x%08x", func, reg,
                       seen & mask, expect & mask);
    }
  }
  return errors;
}

/* Public entry points: back-end port */

/* An aborted command's tag is free only after ABORT_ACK and with no XFER outstanding */
static int tag_reusable(const model_fn *fn, const model_cmd *old) {
  const model_sq *sq = old->sqid < MAX_HQID ? fn->sq[old->sqid] : NULL;
  if (old->xfer_out) return 0;
  if (old->complete_seen && (!old->aborted_sq || old->complete_before_abort)) return 1;
  if (old->aborted_sq) return sq && sq->abort_acked;
  return old->aborted_fn && fn->abort_acked;
}

static int cmd_abort_covered(const model_cmd *cmd) {
  const model_fn *fn = model.fn[cmd->func];
  return cmd->aborted_sq || (cmd->aborted_fn && fn->abort_seen);
}

int bnv_model_be_command(int tag, int func, int sqid, const uint32_t *sqe) {
  model_fn *fn = fn_get(func);
  model_sq *sq;
  model_cmd *cmd;
  model_cmd *old;
  int i;
  if (!fn) return 1;
  if (tag < 0 || tag >= MAX_TAG) return fail("COMMAND with tag %d out of range", tag);
  if (fn->state == FN_OFF || fn->state == FN_ENABLE_FAIL || fn->state == FN_SHUTDOWN)
    return fail("function %d: COMMAND tag %d while the function is disabled", func, tag);
  if (fn->state == FN_RESETTING && fn->abort_seen)
    return fail("function %d: COMMAND tag %d after the function ABORT", func, tag);
  old = model.tag_cmd[tag];
  if (old && !tag_reusable(model.fn[old->func], old))
    return fail("function %d: COMMAND reuses tag %d still held by function %d CID 0x%04x", func,
                tag, old->func, old->cid);
  sq = (sqid >= 0 && sqid < MAX_HQID) ? fn->sq[sqid] : NULL;
  if (!sq) return fail("function %d: COMMAND tag %d for SQ %d, which does not exist", func, tag, sqid);
  if (sq->abort_seen)
    return fail("function %d: COMMAND tag %d for SQ %d after its ABORT", func, tag, sqid);

  for (cmd = sq->head; cmd; cmd = cmd->next)
    if (!cmd->hw && !cmd->dispatched) break;
  if (!cmd)
    return fail("function %d: COMMAND tag %d for SQ %d, which has no undispatched command", func,
                tag, sqid);
  if (cmd->abs >= sq->fetch_abs)
    return fail("function %d: COMMAND tag %d for SQ %d slot %llu before a fetch of that slot", func,
                tag, sqid, (unsigned long long)(cmd->abs % sq->entries));
  for (i = 0; i < 16; i++)
    if (sqe[i] != cmd->sqe[i]) {
      model_cmd *later;
      int position = 1;
      for (later = cmd->next; later; later = later->next, position++)
        if (!later->hw && !memcmp(later->sqe, sqe, sizeof(later->sqe)))
          return fail("function %d: COMMAND tag %d for SQ %d is CID 0x%04x, %d entries ahead of "
                      "CID 0x%04x (SQ order broken)",
                      func, tag, sqid, later->cid, position, cmd->cid);
      return fail("function %d: COMMAND tag %d SQ %d dword %d is 0x%08x, expected 0x%08x (CID "
                  "0x%04x)",
                  func, tag, sqid, i, sqe[i], cmd->sqe[i], cmd->cid);
    }

  if (old) old->tag = -1;
  cmd->dispatched = 1;
  cmd->tag = tag;
  model.tag_cmd[tag] = cmd;
  note(1, "function %d: COMMAND tag %d SQ %d CID 0x%04x opcode 0x%02x", func, tag, sqid, cmd->cid,
       cmd->opcode);
  return 0;
}

int bnv_model_be_xfer(int tag, int to_ctrl, unsigned int offset, unsigned int length,
                      unsigned int total, unsigned int buf_addr) {
  model_cmd *cmd = (tag >= 0 && tag < MAX_TAG && model.ready) ? model.tag_cmd[tag] : NULL;
  model_fn *fn;
  model_xfer *xfer;
  if (!cmd) return fail("XFER for tag %d, which holds no command", tag);
  fn = model.fn[cmd->func];
  if (cmd->xfer_out) return fail("XFER for tag %d while another XFER is outstanding", tag);
  if (cmd->complete_seen) return fail("XFER for tag %d after its COMPLETE", tag);
  if (length == 0 || (length & 3u) || (offset & 3u) || (buf_addr & 63u))
    return fail("XFER tag %d offset %u length %u buffer 0x%x breaks alignment rules", tag, offset,
                length, buf_addr);
  if (offset != cmd->next_offset)
    return fail("XFER tag %d offset %u, expected %u (ascending and contiguous)", tag, offset,
                cmd->next_offset);
  if (cmd->total_set && total != cmd->total)
    return fail("XFER tag %d total %u changed from %u", tag, total, cmd->total);
  if ((uint64_t)offset + length > total)
    return fail("XFER tag %d ends at %llu beyond total %u", tag,
                (unsigned long long)offset + length, total);

  cmd->total = total;
  cmd->total_set = 1;
  cmd->next_offset = offset + length;
  cmd->xfer_out = 1;

  xfer = (model_xfer *)calloc(1, sizeof(model_xfer));
  xfer->cmd = cmd;
  xfer->func = cmd->func;
  xfer->to_ctrl = to_ctrl != 0;
  xfer->offset = offset;
  xfer->length = length;
  xfer->buf_addr = buf_addr;
  xfer->data = (uint8_t *)calloc(length, 1);
  xfer->seen = (uint8_t *)calloc(length, 1);
  xfer->requested = (uint8_t *)calloc(length, 1);
  xfer->next = cmd->xfers;
  cmd->xfers = xfer;
  cmd->cur_xfer = xfer;
  note(1, "function %d: XFER tag %d %s offset %u length %u total %u buffer 0x%x", cmd->func, tag,
       to_ctrl ? "to controller" : "to host", offset, length, total, buf_addr);

  if (cmd_abort_covered(cmd)) {
    xfer->abort_start = 1;
    xfer->optional = 1;
    xfer->err_pos = 0;
    return 0;
  }
  if (fn->state == FN_RESETTING || fn->state == FN_FATAL) xfer->optional = 1;

  if (!cmd->lists_done) prp_register_lists(fn, cmd);
  prp_walk(fn, cmd, xfer);

  if (xfer->to_ctrl) {
    int s;
    for (s = 0; s < xfer->nseg; s++)
      mem_copy_out(model.host, xfer->func, xfer->seg[s].host, xfer->data + xfer->seg[s].rel,
                   xfer->seg[s].len);
  } else {
    mem_copy_out(model.buf, 0, buf_addr, xfer->data, length);
  }

  {
    int s;
    int space = xfer->to_ctrl ? SPACE_H2C : SPACE_C2H;
    for (s = 0; s < xfer->nseg; s++)
      index_add(space, xfer->func, xfer->seg[s].host, xfer->seg[s].len, xfer->seg[s].rel, xfer);
    xfer->indexed_host = 1;
    index_add(xfer->to_ctrl ? SPACE_BUF_WRITE : SPACE_BUF_READ, 0, buf_addr, length, 0, xfer);
    xfer->indexed_buf = 1;
  }
  return 0;
}

int bnv_model_be_xfer_done(int tag, int status) {
  model_cmd *cmd = (tag >= 0 && tag < MAX_TAG && model.ready) ? model.tag_cmd[tag] : NULL;
  model_fn *fn;
  model_xfer *xfer;
  unsigned st = (unsigned)status & 0x7fffu;
  int ok;
  int aborting;
  int errors = 0;
  if (!cmd || !cmd->xfer_out || !cmd->cur_xfer)
    return fail("XFER_DONE for tag %d with no XFER outstanding", tag);
  fn = model.fn[cmd->func];
  xfer = cmd->cur_xfer;

  aborting = cmd_abort_covered(cmd) || cmd->aborted_fn || fn->state == FN_RESETTING;
  if (xfer->abort_start) {
    ok = st == ST_ABORT_REQUESTED;
  } else {
    /* A stop answers Command Abort Requested even when a failed translation or read of the
       stopped transfer comes back afterwards, so Data Transfer Error needs an error of its own */
    int faulty = fn->allow_err || fn->state == FN_FATAL || !fn->bme;
    if (xfer->err_pos < xfer->length)
      ok = st == ST_INVALID_PRP_OFFSET || (aborting && st == ST_ABORT_REQUESTED) ||
           (faulty && st == ST_DATA_XFER_ERROR);
    else
      ok = st == ST_SUCCESS || (aborting && st == ST_ABORT_REQUESTED) ||
           (faulty && st == ST_DATA_XFER_ERROR);
  }
  if (!ok)
    errors += fail("function %d: XFER_DONE tag %d status 0x%04x, expected 0x%04x", cmd->func, tag,
                   st,
                   (xfer->abort_start || aborting) ? ST_ABORT_REQUESTED
                   : xfer->err_pos < xfer->length  ? ST_INVALID_PRP_OFFSET
                                                   : ST_SUCCESS);

  if (st == ST_SUCCESS && xfer->to_ctrl) {
    uint32_t i;
    uint32_t missing = 0;
    for (i = 0; i < xfer->err_pos; i++)
      if (!xfer->seen[i]) missing++;
    if (missing)
      errors += fail("function %d: XFER_DONE tag %d before %u of %u bytes reached the buffer",
                     cmd->func, tag, missing, xfer->length);
  }
  if (st != ST_SUCCESS) xfer->optional = 1;

  xfer->done = 1;
  xfer->done_status = st;
  cmd->xfer_out = 0;
  cmd->cur_xfer = NULL;
  if (st != ST_SUCCESS && !cmd->first_err) cmd->first_err = st;
  if (xfer->to_ctrl) {
    xfer_unindex(xfer);
  } else if (xfer->indexed_buf) {
    index_remove(SPACE_BUF_READ, 0, xfer->buf_addr, xfer->length, xfer);
    xfer->indexed_buf = 0;
  }
  return errors;
}

int bnv_model_be_complete(int tag, int status, unsigned int dw0, unsigned int dw1) {
  model_cmd *cmd = (tag >= 0 && tag < MAX_TAG && model.ready) ? model.tag_cmd[tag] : NULL;
  if (!cmd) return fail("COMPLETE for tag %d, which holds no command", tag);
  if (cmd->complete_seen || cmd->complete_dropped)
    return fail("second COMPLETE for tag %d", tag);
  if (cmd_abort_covered(cmd)) {
    cmd->complete_dropped = 1;
    return 0;
  }
  cmd->complete_seen = 1;
  cmd->complete_status = (unsigned)status & 0x7fffu;
  cmd->dw0 = dw0;
  cmd->dw1 = dw1;
  note(1, "function %d: COMPLETE tag %d CID 0x%04x status 0x%04x", cmd->func, tag, cmd->cid,
       cmd->complete_status);
  return 0;
}

int bnv_model_be_abort(int func, int abort_sq, int sqid, int seq) {
  model_fn *fn = fn_get(func);
  abort_entry *entry;
  if (!fn) return 1;
  if (seq < 0 || seq >= NUM_ABORT_SEQ) return fail("ABORT sequence %d out of range", seq);
  entry = &model.abort[seq];
  if (entry->valid && !entry->acked)
    return fail("function %d: ABORT reuses sequence %d still outstanding", func, seq);
  if (!abort_sq && fn->late_abort_ok && fn->state != FN_RESETTING) {
    fn->late_abort_ok = 0;
  } else if (!abort_sq) {
    if (fn->state != FN_RESETTING || fn->abort_seen >= fn->resets_started)
      return fail("function %d: function ABORT with no reset in progress", func);
    fn->abort_seen++;
    fn->abort_unacked++;
    fn->abort_acked = 0;
  } else {
    model_sq *sq = (sqid > 0 && sqid < MAX_HQID) ? fn->sq[sqid] : NULL;
    model_cmd *cmd;
    if (!sq || !sq->deleting || sq->abort_seen)
      return fail("function %d: SQ ABORT for SQ %d with no deletion pending", func, sqid);
    sq->abort_seen = 1;
    for (cmd = sq->head; cmd; cmd = cmd->next) {
      if (!cmd->dispatched && cmd->abs >= sq->fetch_abs) continue;
      cmd->aborted_sq = 1;
      cmd->complete_before_abort = cmd->complete_seen;
    }
  }
  entry->valid = 1;
  entry->func = func;
  entry->abort_sq = abort_sq != 0;
  entry->sqid = (unsigned)sqid;
  entry->acked = 0;
  note(1, "function %d: ABORT %s %d sequence %d", func, abort_sq ? "SQ" : "function", sqid, seq);
  return 0;
}

int bnv_model_be_abort_ack(int seq) {
  abort_entry *entry;
  model_fn *fn;
  if (!model.ready || seq < 0 || seq >= NUM_ABORT_SEQ) return fail("ABORT_ACK sequence %d", seq);
  entry = &model.abort[seq];
  if (!entry->valid || entry->acked)
    return fail("ABORT_ACK for sequence %d, which is not outstanding", seq);
  entry->acked = 1;
  fn = model.fn[entry->func];
  if (!entry->abort_sq) {
    if (fn->abort_unacked) fn->abort_unacked--;
    fn->abort_acked = fn->abort_unacked == 0;
  } else if (entry->sqid < MAX_HQID && fn->sq[entry->sqid]) {
    fn->sq[entry->sqid]->abort_acked = 1;
  }
  return 0;
}

/* Public entry points: TX stream and AXI */

int bnv_model_tx_mwr(int func, unsigned long long addr, int at, int ndw, const unsigned int *data) {
  model_fn *fn = fn_get(func);
  uint64_t host = addr;
  uint32_t nbytes;
  uint8_t bytes[4096];
  uint32_t i;
  int errors = 0;
  int matched = 0;
  if (!fn) return 1;
  if (ndw < 1 || ndw > 1024) return fail("function %d: MWr with %d dwords", func, ndw);
  nbytes = (uint32_t)ndw * 4u;
  if (at && translate(func, addr, 1, &host)) return 1;
  note(2, "function %d: MWr 0x%llx %u bytes", func, (unsigned long long)host, nbytes);
  if ((host & 0xfffu) + nbytes > 4096)
    errors += fail("function %d: MWr at 0x%llx of %u bytes crosses a 4 KiB boundary", func,
                   (unsigned long long)host, nbytes);

  if (ndw == 4) {
    unsigned q;
    for (q = 0; q < MAX_HQID; q++) {
      model_cq *cq = fn->cq[q];
      if (cq && host >= cq->base && host < cq->base + (uint64_t)cq->entries * 16u)
        return errors + at_check(func, fn->ats_en, fn->ats_toggled, at, "CQE write") +
               cqe_check(fn, func, cq, host, data);
    }
  }
  if (ndw == 1 && !at) {
    errors += msix_check(fn, func, host, data[0], &matched);
    if (matched) return errors;
  }
  for (i = 0; i < nbytes; i++) bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  errors += at_check(func, fn->ats_en, fn->ats_toggled, at, "data MWr");
  return errors + data_write_check(fn, func, host, bytes, nbytes);
}

/* Fetches of one SQ may leave in any order; one ahead of the head is kept until the head
   reaches it */
static int fetch_check(model_fn *fn, int func, uint64_t addr, int nbytes) {
  unsigned q;
  unsigned count;
  for (q = 0; q < MAX_HQID; q++) {
    model_sq *sq = fn->sq[q];
    uint32_t head;
    uint32_t slot;
    uint64_t start;
    int errors = 0;
    int i;
    if (!sq) continue;
    if (addr < sq->base || addr >= sq->base + (uint64_t)sq->entries * 64u) continue;
    if ((addr - sq->base) % 64u || nbytes % 64)
      return fail("function %d: SQ %u fetch of %d bytes at 0x%llx, not whole entries", func, q,
                  nbytes, (unsigned long long)addr);
    head = (uint32_t)(sq->fetch_abs % sq->entries);
    slot = (uint32_t)((addr - sq->base) / 64u);
    start = sq->fetch_abs + (slot + sq->entries - head) % sq->entries;
    count = (unsigned)nbytes / 64u;
    if (count < 1 || count > 8)
      errors += fail("function %d: SQ %u fetch of %u entries", func, q, count);
    if (start + count > sq->tail_abs)
      return errors + fail("function %d: SQ %u fetch of %u entries at slot %u, only %llu posted "
                           "from the fetch head at slot %u",
                           func, q, count, slot, (unsigned long long)(sq->tail_abs - sq->fetch_abs),
                           head);
    if (slot + count > sq->entries)
      errors += fail("function %d: SQ %u fetch wraps the ring", func, q);
    if ((unsigned)nbytes > mrrs_bytes(fn))
      errors += fail("function %d: SQ %u fetch of %d bytes exceeds MRRS", func, q, nbytes);
    for (i = 0; i < sq->early_n; i++)
      if (start < sq->early_abs[i] + sq->early_count[i] && sq->early_abs[i] < start + count)
        return errors + fail("function %d: SQ %u fetch at slot %u read twice", func, q, slot);
    if (start != sq->fetch_abs) {
      if (sq->early_n >= SQ_EARLY_MAX)
        return errors + fail("function %d: SQ %u has more than 32 fetches outstanding", func, q);
      sq->early_abs[sq->early_n] = start;
      sq->early_count[sq->early_n] = count;
      sq->early_n++;
      note(1, "function %d: SQ %u fetch of %u entries from slot %u, ahead of slot %u", func, q,
           count, slot, head);
      return errors;
    }
    sq->fetch_abs += count;
    for (i = 0; i < sq->early_n; i++)
      if (sq->early_abs[i] == sq->fetch_abs) {
        sq->fetch_abs += sq->early_count[i];
        sq->early_abs[i] = sq->early_abs[sq->early_n - 1];
        sq->early_count[i] = sq->early_count[sq->early_n - 1];
        sq->early_n--;
        i = -1;
      }
    note(1, "function %d: SQ %u fetch of %u entries from slot %u", func, q, count, head);
    return errors;
  }
  return fail("function %d: MRd 0x%llx of %d bytes with a fetch tag is in no SQ", func,
              (unsigned long long)addr, nbytes);
}

int bnv_model_tx_mrd(int func, unsigned long long addr, int at, int nbytes, int tag) {
  model_fn *fn = fn_get(func);
  uint64_t host = addr;
  int errors = 0;
  if (!fn) return 1;
  if (nbytes < 4 || nbytes > 4096 || (nbytes & 3))
    return fail("function %d: MRd of %d bytes", func, nbytes);
  if (at && translate(func, addr, 0, &host)) return 1;
  note(2, "function %d: MRd 0x%llx %d bytes tag %d", func, (unsigned long long)host, nbytes, tag);
  if ((host & 0xfffu) + (uint64_t)nbytes > 4096)
    errors += fail("function %d: MRd at 0x%llx of %d bytes crosses a 4 KiB boundary", func,
                   (unsigned long long)host, nbytes);

  errors += at_check(func, fn->ats_en, fn->ats_toggled, at, "MRd");
  if (tag >= 0 && tag < 64) return errors + fetch_check(fn, func, host, nbytes);

  if (tag >= 64 && tag < 96) {
    if ((host & 7u) || nbytes > 512)
      errors += fail("function %d: PRP list read at 0x%llx of %d bytes", func,
                     (unsigned long long)host, nbytes);
    if (!index_find(SPACE_LIST, func, host, (uint32_t)nbytes, NULL))
      errors += fail("function %d: PRP list read at 0x%llx of %d bytes is outside every list page "
                     "of its commands",
                     func, (unsigned long long)host, nbytes);
    return errors;
  }

  if (tag >= 96 && tag < 256) {
    index_node *node = NULL;
    model_xfer *xfer = NULL;
    uint32_t rel;
    int i;
    if ((uint32_t)nbytes > mrrs_bytes(fn))
      errors += fail("function %d: data MRd of %d bytes exceeds MRRS %u", func, nbytes,
                     mrrs_bytes(fn));
    while ((node = index_find(SPACE_H2C, func, host, (uint32_t)nbytes, node)) != NULL) {
      model_xfer *candidate = (model_xfer *)node->owner;
      if (candidate->done || candidate->requested[node->rel + (host - node->start)]) continue;
      xfer = candidate;
      break;
    }
    if (!xfer)
      return errors + fail("function %d: data MRd at 0x%llx of %d bytes matches no host-to-"
                           "controller transfer",
                           func, (unsigned long long)host, nbytes);
    rel = node->rel + (uint32_t)(host - node->start);
    for (i = 0; i < nbytes; i++) {
      if (rel + (uint32_t)i >= xfer->err_pos) {
        errors += fail("function %d: data MRd at 0x%llx reads past a PRP violation", func,
                       (unsigned long long)host);
        break;
      }
      if (xfer->requested[rel + (uint32_t)i]) {
        errors += fail("function %d: data MRd at 0x%llx reads command byte %u twice", func,
                       (unsigned long long)host, xfer->offset + rel + (uint32_t)i);
        break;
      }
      xfer->requested[rel + (uint32_t)i] = 1;
    }
    return errors;
  }
  return errors + fail("function %d: MRd with tag %d outside every range", func, tag);
}

int bnv_model_axi_write(unsigned int addr, const uint32_t *line, unsigned long long strb) {
  unsigned i;
  int errors = 0;
  uint32_t mismatch = 0;
  uint32_t first_bad = 0;
  model_xfer *bad_xfer = NULL;
  model_xfer *xfer = NULL;
  uint8_t *line_bytes;
  if (!model.ready) return fail("model used before bnv_model_reset");
  if (addr & 63u) errors += fail("AXI write beat at 0x%x not 64-byte aligned", addr);
  line_bytes = &mem_find(model.buf, mem_page_key(0, addr), 1)->bytes[addr & 0xfc0u];
  for (i = 0; i < 64; i++) {
    uint64_t byte_addr = (uint64_t)(addr & ~63u) + i;
    uint8_t value = (uint8_t)(line[i / 4] >> (8 * (i % 4)));
    index_node *node = NULL;
    uint32_t rel;
    if (!((strb >> i) & 1u)) continue;

    /* bytes of one beat normally belong to the transfer of the previous byte */
    if (!xfer || byte_addr >= (uint64_t)xfer->buf_addr + xfer->length ||
        xfer->seen[byte_addr - xfer->buf_addr])
      xfer = NULL;
    while (!xfer && (node = index_find(SPACE_BUF_WRITE, 0, byte_addr, 1, node)) != NULL) {
      model_xfer *candidate = (model_xfer *)node->owner;
      if (!candidate->done && !candidate->seen[byte_addr - candidate->buf_addr]) {
        xfer = candidate;
        break;
      }
    }
    line_bytes[i] = value;
    if (!xfer) {
      errors += fail("AXI write to buffer 0x%llx outside every host-to-controller transfer",
                     (unsigned long long)byte_addr);
      break;
    }
    rel = (uint32_t)(byte_addr - xfer->buf_addr);
    if (!xfer->requested[rel]) {
      errors += fail("function %d: AXI write of command byte %u that was never read from the host",
                     xfer->func, xfer->offset + rel);
      break;
    }
    if (value != xfer->data[rel]) {
      if (!mismatch) first_bad = i;
      mismatch++;
      bad_xfer = xfer;
    }
    xfer->seen[rel] = 1;
  }
  if (mismatch)
    errors += fail("function %d: AXI write at 0x%x has %u wrong bytes, first at 0x%x", bad_xfer->func,
                   addr, mismatch, (addr & ~63u) + first_bad);
  return errors;
}

int bnv_model_axi_read(unsigned int addr, int beats) {
  int i;
  int errors = 0;
  if (!model.ready) return fail("model used before bnv_model_reset");
  if ((addr & 63u) || beats < 1 || beats > 64)
    return fail("AXI read at 0x%x of %d beats breaks the burst rules", addr, beats);
  if ((addr & 0xfffu) + (unsigned)beats * 64u > 4096)
    errors += fail("AXI read at 0x%x of %d beats crosses 4 KiB", addr, beats);
  for (i = 0; i < beats; i++) {
    uint64_t line = (uint64_t)addr + (uint64_t)i * 64u;
    /* transfers start on a line, so a line in use has its first byte in range */
    if (!index_find(SPACE_BUF_READ, 0, line, 1, NULL)) {
      errors += fail("AXI read of buffer line 0x%llx outside every controller-to-host transfer",
                     (unsigned long long)line);
      break;
    }
  }
  return errors;
}

/* Public entry points: end of test */

int bnv_model_final_check(void) {
  int before = model.errors;
  int func;
  if (!model.ready) return fail("model used before bnv_model_reset");
  for (func = 0; func < model.num_func; func++) {
    model_fn *fn = model.fn[func];
    int relaxed = fn->state == FN_RESETTING || fn->state == FN_FATAL;
    unsigned q;
    unsigned v;
    if (fn->flr_pending) fail("function %d: FLR or VF disable never reported done", func);
    for (q = 0; q < MAX_HQID && !relaxed; q++) {
      model_sq *sq = fn->sq[q];
      model_cmd *cmd;
      if (!sq) continue;
      for (cmd = sq->head; cmd; cmd = cmd->next) {
        const char *what = NULL;
        if (cmd->abs >= sq->fetch_abs && !cmd->dispatched && (fn->state == FN_DRAIN || sq->deleting))
          continue;
        if (cmd->aborted_sq && !cmd->hw) {
          what = "aborted by SQ deletion, no CQE";
        } else if (cmd->hw) {
          what = cmd->abs < sq->fetch_abs ? "executed, no CQE" : "never fetched";
        } else if (!cmd->dispatched) {
          what = cmd->abs >= sq->fetch_abs ? "never fetched" : "fetched, never dispatched";
        } else if (cmd->xfer_out) {
          what = "XFER never done";
        } else if (!cmd->complete_seen) {
          if (q == 0 && cmd->opcode == OPC_ASYNC_EVENT) continue;
          what = "no COMPLETE from the back end";
        } else {
          what = "completed, no CQE";
        }
        fail("function %d: SQ %u CID 0x%04x opcode 0x%02x %s", func, q, cmd->cid, cmd->opcode,
             what);
      }
    }
    for (v = 0; v < NUM_VECTORS && !relaxed; v++) {
      /* A vector still below the count may keep its CQEs when no time limit is set */
      int may_wait = vector_coalesced(fn, v) && !fn->coal_time && fn->uncovered[v] < fn->coal_count;
      if (fn->owed[v])
        fail("function %d: %u MSI-X messages on vector %u never sent", func, fn->owed[v], v);
      if (fn->uncovered[v] && !may_wait && !vector_masked(fn, v))
        fail("function %d: %u coalesced CQEs on vector %u never signalled", func, fn->uncovered[v],
             v);
    }
  }
  {
    int seq;
    for (seq = 0; seq < NUM_ABORT_SEQ; seq++)
      if (model.abort[seq].valid && !model.abort[seq].acked)
        fail("ABORT sequence %d never acknowledged", seq);
  }
  printf("bnv_model: final check, %d errors in total\n", model.errors);
  return model.errors - before;
}

int bnv_model_error_count(void) { return model.errors; }

const char *bnv_model_last_error(void) { return model.last; }

void bnv_model_set_verbose(int level) { model.verbose = level; }
