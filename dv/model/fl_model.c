/* ============================================================================
 * fl_model.c : packet-level reference model and scoreboard
 * ============================================================================ */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "fl_model.h"

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define FL_MAX_FICS      8
#define FL_MAX_CARDS     128
#define FL_FLOW_KEYS     (1 << 20)
#define FL_WORDS         30
#define FL_MAX_LEN       9216
#define FL_MIN_LEN       64
#define FL_DELIM_CHECK   0xD1E5u
#define FL_NO_RECORD     31
#define FL_MAX_TOUCH     8
#define FL_PENDING_ID    (-2)
#define FL_ERRORS_KEPT   16
#define FL_SEQ_SPACE     16384
#define FL_PAGE_WORDS    30
#define FL_PAD_PAGES     32
#define FL_COUNT_MASK    ((1 << 18) - 1)
#define FL_COUNT_HALF    (1 << 17)
#define FL_UNBOUNDED     (1LL << 40)
#define FL_SETTLE        32
#define FL_FREE_SLACK    4

/* ==========================================================================
 * Types
 * ========================================================================== */

typedef struct {
  uint32_t  len;
  uint8_t   kind;
  uint8_t   fate;
  uint8_t   excused;
  uint8_t   either;
  int       delim_id;
  long long offered_at;
  uint8_t   adm;
  uint8_t   adm_reasons;

  /* cells at the egress, for the open-page count and the removal check */
  uint8_t   walk_done;
  int16_t   cells_touched;
  int16_t   cells_in;
  int16_t   open_pages;
  int       first_seq;
  int       last_seq;
  long long ready_at;
} fl_pkt_t;

/* Page layout of a VOQ: pages taken, words in the tail page and pages
   filled since the last page that ended a packet */
typedef struct {
  long long pages;
  int       tail;
  int       filled;
} fl_layout_t;

typedef struct {
  uint32_t n;
  int      words;
  uint8_t  adm;
} fl_rec_t;

/* Admission view of one VOQ, taken from the ports */
typedef struct {
  fl_layout_t sync;
  fl_layout_t lo;
  fl_layout_t hi;
  fl_rec_t   *rec;
  int         nrec;
  int         caprec;
  int         maybes;
  long long   words_lo;
  long long   words_hi;
  long long   words_sent;
  long long   on_link;
  uint32_t    recv;
  uint32_t    returned;
  uint32_t    grant_in;
  int         grant_in_valid;
  int         unknown;
  int         seals;
  long long   last_end;
  long long   credit_peak;
  long long   floor_alloc;
  long long   ceil_alloc;
  int         ceiled;
  long long   freed_max;
  long long   link_counted;
  long long   q_lo;
  long long   q_hi;
} fl_voq_t;

typedef struct fl_cellrec fl_cellrec_t;
typedef struct fl_flow fl_flow_t;

struct fl_cellrec {
  int           id;
  fl_flow_t    *flow;
  int           seq;
  int           old_session;
  int           fcc;
  int           first_off;
  int           fill;
  int           void_cell;
  int           dst_fic;
  int           lost;
  int           walked;
  int           done;
  int           awaiting_id;
  int           ntouch;
  long long     out_at;
  long long     touch[FL_MAX_TOUCH];
  uint64_t      words[FL_WORDS];
};

struct fl_flow {
  int           src;
  int           dst;
  int           port;
  int           cls;
  fl_pkt_t     *pkt;
  uint32_t      npkt;
  uint32_t      cap;
  long long     last_delivered;

  /* cell stream walk */
  int           started;
  int           expect_fcc;
  fl_cellrec_t *hold[256];
  int           nheld;
  long long     hold_since;
  int           hold_fcc;
  int           active;
  int           synced;
  int           ambiguous;
  int           open_gap;
  int           void_gap;
  long long     gap_at;
  long long     last_cell_at;
  long long     last_n;
  long long     cur_n;
  int           cur_pending;
  int           rem;
  int           index;
  uint32_t      rec_len;
  uint32_t      rec_err;
  int           delim_id;
  fl_cellrec_t *patch;

  /* admission, for the flow's VOQ at its source */
  fl_voq_t      voq;
};

/* One sequence number toward a destination: the cell that took it, its
   fate and the packet still open after it in its flow's stream */
typedef struct {
  int        id;
  fl_flow_t *flow;
  uint8_t    state;
  uint8_t    void_cell;
  uint8_t    walked;
  uint8_t    ruled;
  long long  open_after;
} fl_seqrec_t;

enum { FL_SEQ_NONE = 0, FL_SEQ_SENT = 1, FL_SEQ_ARRIVED = 2, FL_SEQ_LOST = 3 };

typedef struct {
  long long value;
  long long old;
  long long changed;
  long long until;
} fl_setting_t;

/* ==========================================================================
 * State
 * ========================================================================== */

static int           g_fics;
static int           g_gap_wait = 8000;
static int           g_card_of[FL_MAX_FICS];
static int           g_fic_of[FL_MAX_CARDS];
static fl_flow_t   **g_flows;
static fl_cellrec_t **g_cells;
static int           g_ncells;
static int           g_cells_cap;
static fl_flow_t   **g_active;
static int           g_nactive;
static int           g_active_cap;
static int           g_errors;
static int           g_flushed;
static char          g_first_error[512];
static long long     g_counts[FL_MAX_FICS][FL_CNT_LAST][8];
static long long     g_adm_reported[FL_MAX_FICS][8];
static int           g_adm_known[FL_MAX_FICS];
static long long     g_total_pages = 65536;
static fl_setting_t  g_voq_limit[FL_MAX_FICS][8];
static fl_setting_t  g_pool_limit[FL_MAX_FICS][8];
static fl_setting_t  g_reserve[FL_MAX_FICS];
static fl_setting_t  g_seal_wait[FL_MAX_FICS];
static long long     g_pool_lo[FL_MAX_FICS][8];
static long long     g_pool_hi[FL_MAX_FICS][8];
static long long     g_pool_freed[FL_MAX_FICS][8];
static long long     g_pool_floor[FL_MAX_FICS][8];
static long long     g_pool_link[FL_MAX_FICS][8];
static long long     g_all_lo[FL_MAX_FICS];
static long long     g_all_hi[FL_MAX_FICS];
static int           g_adm_last;
static int           g_adm_trace;
static int           g_trace_key[4];

/* The VOQ FL_ADM_TRACE names */
#define FL_TRACED(f) \
  (g_adm_trace && (f)->src == g_trace_key[0] && (f)->dst == g_trace_key[1] && (f)->port == g_trace_key[2] && \
   (f)->cls == g_trace_key[3])
static uint8_t      *g_lost;
static int           g_old_session[FL_MAX_CARDS][FL_MAX_CARDS];
static fl_seqrec_t  *g_seqrec;
static uint8_t       g_ctrl_seq[FL_MAX_FICS][FL_MAX_FICS][FL_SEQ_SPACE / 8];
static int          *g_run_wait;
static long long    *g_run_since;
static int           g_nrun_wait;
static int           g_run_wait_cap;
static long long     g_now;
static int           g_run_trace;

/* Delimiters seen at a gap whose packet the model could not name */
static int          *g_gap_delims[FL_MAX_FICS];
static int           g_ngap_delims[FL_MAX_FICS];
static int           g_gap_delims_cap[FL_MAX_FICS];

/* Pages of open packets per destination FIC and port, and their peaks */
static long long     g_open_pages[FL_MAX_FICS][8];
static long long     g_open_all[FL_MAX_FICS];
static long long     g_open_peak[FL_MAX_FICS][8];
static long long     g_open_all_peak[FL_MAX_FICS];

/* Sequence numbers seen at the fabric, unwrapped, per source and destination */
static long long     g_seq_newest[FL_MAX_FICS][FL_MAX_FICS];
static long long    *g_seq_seen;

/* ==========================================================================
 * Helpers
 * ========================================================================== */

static void fl_error(const char *fmt, ...) {
  char    text[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof text, fmt, ap);
  va_end(ap);
  if (g_errors == 0) snprintf(g_first_error, sizeof g_first_error, "%s", text);
  if (g_errors < FL_ERRORS_KEPT) printf("model: error: %s\n", text);
  g_errors++;
}

static void fl_count_add(int fic, int what, int index, long long n) {
  if (fic < 0 || fic >= FL_MAX_FICS) return;
  g_counts[fic][what][index & 7] += n;
}

static uint64_t fl_mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

static int fl_key(int src, int dst, int port, int cls) {
  return ((src & 127) << 13) | ((dst & 127) << 6) | ((port & 7) << 3) | (cls & 7);
}

static fl_flow_t *fl_flow_get(int src, int dst, int port, int cls) {
  int        key = fl_key(src, dst, port, cls);
  fl_flow_t *f   = g_flows[key];
  if (f) return f;
  f = (fl_flow_t *)calloc(1, sizeof *f);
  f->src            = src;
  f->dst            = dst;
  f->port           = port;
  f->cls            = cls;
  f->last_delivered = -1;
  f->last_n         = -1;
  f->cur_n          = -1;
  g_flows[key]      = f;
  return f;
}

static uint32_t fl_bits(const svBitVecVal *v, int lo, int width) {
  uint64_t x = 0;
  int      i;
  for (i = 0; i < width; i++) {
    int b = lo + i;
    x |= (uint64_t)((v[b >> 5] >> (b & 31)) & 1u) << i;
  }
  return (uint32_t)x;
}

static uint8_t fl_byte(const svBitVecVal *v, int i) {
  return (uint8_t)(v[i >> 2] >> (8 * (i & 3)));
}

static uint64_t fl_word64(const svBitVecVal *v, int lo) {
  return (uint64_t)fl_bits(v, lo, 32) | ((uint64_t)fl_bits(v, lo + 32, 32) << 32);
}

static int fl_words_of(uint32_t len) { return (int)((len + 7) / 8); }

/* ==========================================================================
 * Cell checks
 * ========================================================================== */

static uint16_t fl_hcs_bytes(const uint8_t *b, int n) {
  uint16_t crc = 0xFFFF;
  int      i, j;
  for (i = 0; i < n; i++) {
    crc ^= (uint16_t)b[i] << 8;
    for (j = 0; j < 8; j++) crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
  }
  return crc;
}

static void fl_cell_bytes(const svBitVecVal *cell, uint8_t *bytes) {
  int i;
  for (i = 0; i < 256; i++) bytes[i] = fl_byte(cell, i);
}

int fl_tb_hcs(const svBitVecVal *cell) {
  uint8_t b[12];
  int     i;
  for (i = 0; i < 12; i++) b[i] = fl_byte(cell, i);
  return fl_hcs_bytes(b, 10) == (uint16_t)(b[10] | (b[11] << 8));
}

int fl_tb_crc(const svBitVecVal *cell) {
  uint8_t  b[256];
  uint32_t crc, got;
  fl_cell_bytes(cell, b);
  crc = (uint32_t)crc32(0L, b, 252);
  got = (uint32_t)b[252] | ((uint32_t)b[253] << 8) | ((uint32_t)b[254] << 16) | ((uint32_t)b[255] << 24);
  return crc == got;
}

void fl_tb_cell_seal(svBitVecVal *cell) {
  uint8_t  b[256];
  uint16_t hcs;
  uint32_t crc;
  fl_cell_bytes(cell, b);
  hcs = fl_hcs_bytes(b, 10);
  b[10] = (uint8_t)hcs;
  b[11] = (uint8_t)(hcs >> 8);
  cell[2] = (cell[2] & 0x0000FFFFu) | ((uint32_t)hcs << 16);
  crc = (uint32_t)crc32(0L, b, 252);
  cell[63] = crc;
}

/* ==========================================================================
 * Packet content
 * ========================================================================== */

/* Word k holds the packet number in bytes 0 to 3, so even a one-byte tail
   word names the packet modulo 256. */
static uint64_t fl_word(int src, int dst, int port, int cls, uint32_t n, uint32_t k) {
  uint64_t seed = ((uint64_t)src << 56) ^ ((uint64_t)dst << 48) ^ ((uint64_t)port << 45) ^
                  ((uint64_t)cls << 42) ^ ((uint64_t)n << 16) ^ (uint64_t)k;
  uint64_t check = fl_mix(seed) & 0xFFFFu;
  return (uint64_t)n | ((uint64_t)(k & 0xFFFFu) << 32) | (check << 48);
}

long long fl_model_word(int src_card, int dst_card, int port, int cls, int number, int index) {
  return (long long)fl_word(src_card, dst_card, port, cls, (uint32_t)number, (uint32_t)index);
}

static uint64_t fl_tail_mask(uint32_t len, uint32_t k) {
  uint32_t bytes = len - 8 * k;
  if (bytes >= 8) return ~0ULL;
  return (1ULL << (8 * bytes)) - 1;
}

/* ==========================================================================
 * Admission
 * ========================================================================== */

static void fl_setting_init(fl_setting_t *s, long long value) {
  s->value   = value;
  s->old     = value;
  s->changed = -(1LL << 40);
  s->until   = s->changed;
}

/* A register write is announced FL_SETTLE cycles or more before it is made,
   so packets that start from the announcement until FL_SETTLE cycles after
   the write may see either value */
static int fl_setting_open(const fl_setting_t *s, long long now) { return now >= s->changed && now <= s->until; }

static long long fl_setting_low(const fl_setting_t *s, long long now) {
  if (fl_setting_open(s, now) && s->old < s->value) return s->old;
  return s->value;
}

static long long fl_setting_high(const fl_setting_t *s, long long now) {
  if (fl_setting_open(s, now) && s->old > s->value) return s->old;
  return s->value;
}

static int fl_newer(uint32_t a, uint32_t b) {
  uint32_t d = (a - b) & FL_COUNT_MASK;
  return d >= 1 && d < FL_COUNT_HALF;
}

/* Pages a record takes under the page rules: 30 words a page, the next page
   taken when one fills, and the end page padded once 32 pages have filled
   since the last page that ended a packet */
static void fl_layout_add(fl_layout_t *e, int words) {
  if (e->pages == 0) {
    e->pages  = 1;
    e->tail   = 0;
    e->filled = 0;
  }
  while (words > 0) {
    int take = words < FL_PAGE_WORDS - e->tail ? words : FL_PAGE_WORDS - e->tail;
    e->tail += take;
    words -= take;
    if (e->tail == FL_PAGE_WORDS) {
      if (words == 0)
        e->filled = 0;
      else if (e->filled < FL_PAD_PAGES)
        e->filled++;
      e->pages++;
      e->tail = 0;
    }
  }
  if (e->tail != 0 && e->filled == FL_PAD_PAGES) {
    e->filled = 0;
    e->pages++;
    e->tail = 0;
  }
}

/* Cells the VOQ may have read but not yet sent on a link: credit received
   less credit returned less cells seen on the links */
static long long fl_credit_in_hand(const fl_voq_t *v) {
  uint32_t d;
  if (v->unknown) return FL_UNBOUNDED;
  d = (v->recv - v->returned - (uint32_t)v->on_link) & FL_COUNT_MASK;
  return d >= FL_COUNT_HALF ? 0 : (long long)d;
}

/* Bounds on the pages the block counts for a VOQ. The layouts give them
   from the records, the floor and ceiling from earlier decisions on pages
   taken, and a page is freed no later than its cell is sent and no earlier
   than the credit in hand allows. */
static void fl_voq_refresh(fl_flow_t *f) {
  fl_voq_t *v         = &f->voq;
  int       fic       = g_fic_of[f->src & 127];
  long long c         = fl_credit_in_hand(v);
  long long freed_max = v->on_link + c;
  long long lo        = v->lo.pages - freed_max - v->seals;
  long long hi_alloc  = v->hi.pages + v->seals + (v->maybes ? 1 : 0);
  long long hi;
  if (v->floor_alloc - freed_max > lo) lo = v->floor_alloc - freed_max;
  if (v->ceiled && v->ceil_alloc < hi_alloc) hi_alloc = v->ceil_alloc;
  hi = hi_alloc - v->on_link;
  if (lo < 0) lo = 0;
  if (hi < 0) hi = 0;
  if (c > v->credit_peak) v->credit_peak = c;
  if (fic < 0) return;
  if (freed_max > FL_UNBOUNDED) freed_max = FL_UNBOUNDED;
  g_pool_lo[fic][f->cls] += lo - v->q_lo;
  g_pool_hi[fic][f->cls] += hi - v->q_hi;
  g_pool_freed[fic][f->cls] += freed_max - v->freed_max;
  g_pool_link[fic][f->cls] += v->on_link - v->link_counted;
  g_all_lo[fic] += lo - v->q_lo;
  g_all_hi[fic] += hi - v->q_hi;
  v->q_lo      = lo;
  v->q_hi      = hi;
  v->freed_max    = freed_max;
  v->link_counted = v->on_link;
}

/* Pages of a class, with its floor from earlier decisions */
static long long fl_pool_lo(int fic, int cls) {
  long long lo = g_pool_floor[fic][cls] - g_pool_freed[fic][cls];
  return lo > g_pool_lo[fic][cls] ? lo : g_pool_lo[fic][cls];
}

static void fl_voq_replay(fl_voq_t *v) {
  int i;
  v->lo = v->sync;
  v->hi = v->sync;
  for (i = 0; i < v->nrec; i++) {
    if (v->rec[i].adm == FL_ADM_ADMIT) fl_layout_add(&v->lo, v->rec[i].words);
    if (v->rec[i].adm != FL_ADM_DROP) fl_layout_add(&v->hi, v->rec[i].words);
  }
}

/* Records and the counts taken over them */
static void fl_voq_forget_records(fl_voq_t *v) {
  v->nrec        = 0;
  v->seals       = 0;
  v->floor_alloc = 0;
  v->ceiled      = 0;
  v->words_lo    = 0;
  v->words_hi    = 0;
  v->words_sent  = 0;
}

/* A VOQ whose admitted words have all left holds just its tail page, so its
   layout restarts there and the records before are forgotten */
static void fl_voq_try_sync(fl_flow_t *f) {
  fl_voq_t *v = &f->voq;
  if (v->maybes != 0 || v->nrec == 0 || v->words_sent < v->words_lo) return;
  v->sync.pages  = v->on_link + 1;
  v->sync.tail   = 0;
  v->sync.filled = 0;
  v->lo          = v->sync;
  v->hi          = v->sync;
  fl_voq_forget_records(v);
  fl_voq_refresh(f);
}

static void fl_voq_push(fl_flow_t *f, uint32_t n, int words, int adm) {
  fl_voq_t *v = &f->voq;
  if (v->nrec == v->caprec) {
    v->caprec = v->caprec ? 2 * v->caprec : 16;
    v->rec    = (fl_rec_t *)realloc(v->rec, (size_t)v->caprec * sizeof *v->rec);
  }
  v->rec[v->nrec].n     = n;
  v->rec[v->nrec].words = words;
  v->rec[v->nrec].adm   = (uint8_t)adm;
  v->nrec++;
  if (adm == FL_ADM_ADMIT) {
    fl_layout_add(&v->lo, words);
    v->words_lo += words;
  } else {
    v->maybes++;
  }
  fl_layout_add(&v->hi, words);
  v->words_hi += words;
  fl_voq_refresh(f);
}

/* An uncertain packet turned out admitted or dropped */
static void fl_voq_resolve(fl_flow_t *f, uint32_t n, int admitted) {
  fl_voq_t *v = &f->voq;
  int       i;
  for (i = 0; i < v->nrec; i++)
    if (v->rec[i].n == n) break;
  if (i == v->nrec || v->rec[i].adm != FL_ADM_MAYBE) return;
  v->maybes--;
  if (admitted) {
    v->rec[i].adm = FL_ADM_ADMIT;
    v->words_lo += v->rec[i].words;
  } else {
    v->rec[i].adm = FL_ADM_DROP;
    v->words_hi -= v->rec[i].words;
  }
  fl_voq_replay(v);
  fl_voq_refresh(f);
  fl_voq_try_sync(f);
}

static void fl_voq_cell_out(fl_flow_t *f, int fill) {
  fl_voq_t *v = &f->voq;
  v->on_link++;
  v->words_sent += fill;
  fl_voq_refresh(f);
  fl_voq_try_sync(f);
}

/* Forget everything about a VOQ, or only trust in its credit counts */
static void fl_voq_clear(fl_flow_t *f, int all) {
  fl_voq_t *v = &f->voq;
  v->unknown = 1;
  if (all) {
    memset(&v->sync, 0, sizeof v->sync);
    memset(&v->lo, 0, sizeof v->lo);
    memset(&v->hi, 0, sizeof v->hi);
    fl_voq_forget_records(v);
    v->maybes  = 0;
    v->on_link = 0;
  }
  fl_voq_refresh(f);
}

/* A seal needs a partial tail page that the dequeue has reached while the
   VOQ held credit, and no packet of the VOQ for SEAL_WAIT cycles */
static void fl_voq_seal_check(fl_flow_t *f, int fic, long long now) {
  fl_voq_t *v    = &f->voq;
  long long wait = fl_setting_low(&g_seal_wait[fic], now);
  long long c    = fl_credit_in_hand(v);
  if (c > v->credit_peak) v->credit_peak = c;
  if ((v->hi.tail != 0 || v->lo.tail != 0) && v->credit_peak > 0 && now - v->last_end >= wait &&
      v->hi.pages - 1 - v->on_link <= v->credit_peak) {
    v->seals++;
    if (v->ceiled) v->ceil_alloc++;
    fl_voq_refresh(f);
  }
}

/* Admitted for certain, dropped for certain, or either. The reasons of a
   certain drop, and the conditions the model is unsure of, are bits 0 (VOQ),
   1 (class pool) and 2 (reserve). */
static int fl_admit_decide(fl_flow_t *f, int fic, long long now, int *reasons, int *unsure) {
  fl_voq_t *v       = &f->voq;
  int       cls     = f->cls;
  long long free_lo = g_total_pages - g_all_hi[fic] - FL_FREE_SLACK;
  long long free_hi = g_total_pages - g_all_lo[fic];
  *reasons          = 0;
  *unsure           = 0;
  if (v->q_lo >= fl_setting_high(&g_voq_limit[fic][cls], now))
    *reasons |= 1;
  else if (v->q_hi >= fl_setting_low(&g_voq_limit[fic][cls], now))
    *unsure |= 1;
  if (fl_pool_lo(fic, cls) >= fl_setting_high(&g_pool_limit[fic][cls], now))
    *reasons |= 2;
  else if (g_pool_hi[fic][cls] >= fl_setting_low(&g_pool_limit[fic][cls], now))
    *unsure |= 2;
  if (free_hi <= fl_setting_low(&g_reserve[fic], now))
    *reasons |= 4;
  else if (free_lo <= fl_setting_high(&g_reserve[fic], now))
    *unsure |= 4;
  if (*reasons) return FL_ADM_DROP;
  return *unsure ? FL_ADM_MAYBE : FL_ADM_ADMIT;
}

/* The pages a packet takes bound what follows. Admitted, the VOQ grows by
   at least the whole pages of its record; refused by the VOQ limit alone,
   the VOQ was at the limit. Either way the VOQ ends at no less than the
   smaller, and the class likewise for its own limit. */
static void fl_voq_bound(fl_flow_t *f, int fic, long long now, int adm, int unsure, int words) {
  fl_voq_t *v       = &f->voq;
  int       cls     = f->cls;
  long long add_min = words / FL_PAGE_WORDS;
  long long add_max = (words + FL_PAGE_WORDS - 1) / FL_PAGE_WORDS + 1;
  long long q_lo    = v->q_lo;
  long long a_hi    = v->q_hi + v->on_link;
  long long pool_lo = fl_pool_lo(fic, cls);
  long long floor   = v->floor_alloc;
  if (adm == FL_ADM_ADMIT) {
    floor = q_lo + add_min + v->on_link;
    if (v->floor_alloc + add_min > floor) floor = v->floor_alloc + add_min;
    if (v->ceiled) v->ceil_alloc += add_max;
    if (pool_lo + add_min + g_pool_link[fic][cls] > g_pool_floor[fic][cls])
      g_pool_floor[fic][cls] = pool_lo + add_min + g_pool_link[fic][cls];
  } else if (adm == FL_ADM_MAYBE) {
    long long limit = fl_setting_low(&g_voq_limit[fic][cls], now);
    long long pool  = fl_setting_low(&g_pool_limit[fic][cls], now);
    long long room  = fl_setting_high(&g_voq_limit[fic][cls], now) - 1 + v->freed_max;
    if (unsure == 1) floor = (q_lo + add_min < limit ? q_lo + add_min : limit) + v->on_link;
    if (unsure == 2) {
      long long least = (pool_lo + add_min < pool ? pool_lo + add_min : pool) + g_pool_link[fic][cls];
      if (least > g_pool_floor[fic][cls]) g_pool_floor[fic][cls] = least;
    }
    v->ceil_alloc = (a_hi < room ? a_hi : room) + add_max;
    if (v->ceil_alloc < a_hi) v->ceil_alloc = a_hi;
    v->ceiled = 1;
  }
  if (floor > v->floor_alloc) v->floor_alloc = floor;
}

/* The testbench announces a setting before it writes it, and reports the
   write once made with FL_SET_WRITTEN added to what */
void fl_model_set_limit(int fic, int what, int index, int value, long long now) {
  fl_setting_t *s;
  int           written = what >= FL_SET_WRITTEN;
  fic &= 7;
  index &= 7;
  if (written) what -= FL_SET_WRITTEN;
  if (what == FL_SET_PAGES) {
    g_total_pages = value;
    return;
  }
  s = what == FL_SET_VOQ_LIMIT    ? &g_voq_limit[fic][index]
      : what == FL_SET_POOL_LIMIT ? &g_pool_limit[fic][index]
      : what == FL_SET_RESERVE    ? &g_reserve[fic]
                                  : &g_seal_wait[fic];
  if (written) {
    s->until = now + FL_SETTLE;
    return;
  }
  s->old     = s->value;
  s->value   = value;
  s->changed = now;
  s->until   = 1LL << 60;
}

int fl_model_adm_last(void) { return g_adm_last; }

/* Control cells: status entries on their way from a source, grant entries
   on their way to one. Bit 0 of the result: a status reports its VOQ empty
   while a newer grant for it is in the fabric. */
int fl_model_ctrl_in(int src_fic, const svBitVecVal *cell, long long now) {
  int src  = (int)fl_bits(cell, 2, 7);
  int dst  = (int)fl_bits(cell, 9, 7);
  int fill = (int)fl_bits(cell, 49, 5);
  int e, events = 0;
  (void)src_fic;
  (void)now;
  if (fl_bits(cell, 0, 2) != 2 || g_fic_of[src] < 0 || g_fic_of[dst] < 0) return 0;
  {
    int seq = (int)fl_bits(cell, 16, 14);
    g_ctrl_seq[g_fic_of[src]][g_fic_of[dst]][seq >> 3] |= (uint8_t)(1u << (seq & 7));
  }
  for (e = 0; e < fill && e < FL_WORDS; e++) {
    uint64_t   word  = fl_word64(cell, 96 + 64 * e);
    int        etype = (int)(word & 15);
    int        port  = (int)((word >> 4) & 7);
    int        cls   = (int)((word >> 7) & 7);
    uint32_t   a     = (uint32_t)((word >> 10) & FL_COUNT_MASK);
    uint32_t   b     = (uint32_t)((word >> 28) & FL_COUNT_MASK);
    uint32_t   c     = (uint32_t)((word >> 46) & FL_COUNT_MASK);
    fl_flow_t *f;
    if (etype == 1) {
      f = fl_flow_get(src, dst, port, cls);
      if (fl_newer(c, f->voq.returned)) f->voq.returned = c;
      if (a == b && f->voq.grant_in_valid && fl_newer(f->voq.grant_in, f->voq.recv)) events |= 1;
      fl_voq_refresh(f);
    } else if (etype == 2) {
      f = fl_flow_get(dst, src, port, cls);
      if (!f->voq.grant_in_valid || fl_newer(a, f->voq.grant_in)) f->voq.grant_in = a;
      f->voq.grant_in_valid = 1;
    }
  }
  return events;
}

void fl_model_ctrl_out(int dst_fic, const svBitVecVal *cell, long long now) {
  int src  = (int)fl_bits(cell, 2, 7);
  int dst  = (int)fl_bits(cell, 9, 7);
  int fill = (int)fl_bits(cell, 49, 5);
  int e;
  (void)dst_fic;
  (void)now;
  if (fl_bits(cell, 0, 2) != 2 || g_fic_of[src] < 0 || g_fic_of[dst] < 0) return;
  for (e = 0; e < fill && e < FL_WORDS; e++) {
    uint64_t   word = fl_word64(cell, 96 + 64 * e);
    fl_flow_t *f;
    if ((word & 15) != 2) continue;
    f = fl_flow_get(dst, src, (int)((word >> 4) & 7), (int)((word >> 7) & 7));
    if (fl_newer((uint32_t)((word >> 10) & FL_COUNT_MASK), f->voq.recv))
      f->voq.recv = (uint32_t)((word >> 10) & FL_COUNT_MASK);
    fl_voq_refresh(f);
  }
}

/* A data cell cut off on a link has left its VOQ all the same */
void fl_model_cell_cut(int src_fic, const svBitVecVal *cell) {
  int src = (int)fl_bits(cell, 2, 7);
  (void)src_fic;
  if (fl_bits(cell, 0, 2) != 1 || g_fic_of[src] < 0) return;
  fl_voq_cell_out(fl_flow_get(src, (int)fl_bits(cell, 9, 7), (int)fl_bits(cell, 30, 3), (int)fl_bits(cell, 33, 3)),
                  (int)fl_bits(cell, 49, 5));
}

/* ==========================================================================
 * Set-up and offers
 * ========================================================================== */

void fl_model_init(int fics, int gap_wait) {
  int i;
  g_fics = fics;
  if (gap_wait > 0) g_gap_wait = gap_wait;
  for (i = 0; i < FL_MAX_CARDS; i++) g_fic_of[i] = -1;
  for (i = 0; i < FL_MAX_FICS; i++) g_card_of[i] = i;
  if (!g_flows) g_flows = (fl_flow_t **)calloc(FL_FLOW_KEYS, sizeof *g_flows);
  g_cells_cap = 1 << 16;
  g_cells     = (fl_cellrec_t **)calloc((size_t)g_cells_cap, sizeof *g_cells);
  g_lost      = (uint8_t *)calloc((size_t)g_cells_cap, 1);
  g_ncells    = 1;
  memset(g_old_session, 0, sizeof g_old_session);
  memset(g_ctrl_seq, 0, sizeof g_ctrl_seq);
  g_seqrec = (fl_seqrec_t *)calloc((size_t)FL_MAX_FICS * FL_MAX_FICS * FL_SEQ_SPACE, sizeof *g_seqrec);
  memset(g_seq_newest, 0xFF, sizeof g_seq_newest);
  g_run_trace = getenv("FL_RUN_TRACE") != NULL;
  g_seq_seen = (long long *)malloc((size_t)FL_MAX_FICS * FL_MAX_FICS * FL_SEQ_SPACE * sizeof *g_seq_seen);
  memset(g_seq_seen, 0xFF, (size_t)FL_MAX_FICS * FL_MAX_FICS * FL_SEQ_SPACE * sizeof *g_seq_seen);

  /* FL_ADM_TRACE=src,dst,port,cls prints the admission view of one VOQ */
  if (getenv("FL_ADM_TRACE"))
    g_adm_trace = sscanf(getenv("FL_ADM_TRACE"), "%d,%d,%d,%d", &g_trace_key[0], &g_trace_key[1], &g_trace_key[2],
                         &g_trace_key[3]) == 4;

  /* register reset values */
  for (i = 0; i < FL_MAX_FICS; i++) {
    int c;
    for (c = 0; c < 8; c++) {
      fl_setting_init(&g_voq_limit[i][c], 4096);
      fl_setting_init(&g_pool_limit[i][c], g_total_pages);
    }
    fl_setting_init(&g_reserve[i], 80);
    fl_setting_init(&g_seal_wait[i], 32);
  }
}

void fl_model_set_card(int fic, int card) {
  g_card_of[fic]  = card;
  g_fic_of[card & 127] = fic;
}

int fl_model_offer(int fic, int dst_card, int port, int cls, int len, int kind, long long now) {
  fl_flow_t *f = fl_flow_get(g_card_of[fic], dst_card, port, cls);
  fl_pkt_t  *p;
  if (f->npkt == f->cap) {
    f->cap = f->cap ? 2 * f->cap : 64;
    f->pkt = (fl_pkt_t *)realloc(f->pkt, f->cap * sizeof *f->pkt);
  }
  p = &f->pkt[f->npkt];
  p->len        = (uint32_t)len;
  p->kind       = (uint8_t)kind;
  p->fate       = kind == FL_KIND_RUNT ? FL_FATE_MALFORMED : FL_FATE_OFFERED;
  p->excused    = 0;
  p->either     = 0;
  p->delim_id   = 0;
  p->offered_at = now;
  p->adm        = FL_ADM_ADMIT;
  p->adm_reasons = 0;
  p->walk_done     = 0;
  p->cells_touched = 0;
  p->cells_in      = 0;
  p->open_pages    = 0;
  p->first_seq     = -1;
  p->last_seq      = -1;
  p->ready_at      = -1;
  fl_count_add(fic, FL_CNT_OFFERED, cls, 1);
  if (kind == FL_KIND_RUNT) fl_count_add(fic, FL_CNT_RUNTS, 0, 1);
  if (kind == FL_KIND_OVERSIZE) fl_count_add(fic, FL_CNT_OVERSIZE, 0, 1);

  /* admission, from the pages counted before this packet */
  g_adm_last = -1;
  if (kind != FL_KIND_RUNT) {
    int reasons, unsure;
    int words = 1 + fl_words_of(len > FL_MAX_LEN ? FL_MAX_LEN : (uint32_t)len);
    fl_voq_seal_check(f, fic, now);
    p->adm         = (uint8_t)fl_admit_decide(f, fic, now, &reasons, &unsure);
    fl_voq_bound(f, fic, now, p->adm, unsure, words);
    p->adm_reasons = (uint8_t)reasons;
    g_adm_last     = p->adm | (reasons << 4);
    if (FL_TRACED(f))
      printf("model: [%lld] adm %d>%d p%d c%d packet %u len %d: %d (reasons %d) voq %lld..%lld pool %lld..%lld "
             "all %lld..%lld credit %lld seals %d maybes %d layout %lld/%d/%d link %lld\n",
             now, f->src, f->dst, f->port, f->cls, f->npkt, len, p->adm, reasons, f->voq.q_lo, f->voq.q_hi,
             g_pool_lo[fic][cls], g_pool_hi[fic][cls], g_all_lo[fic], g_all_hi[fic], fl_credit_in_hand(&f->voq),
             f->voq.seals, f->voq.maybes, f->voq.lo.pages, f->voq.lo.tail, f->voq.lo.filled, f->voq.on_link);
    if (p->adm == FL_ADM_DROP) {
      int r;
      p->fate = FL_FATE_ADMISSION;
      fl_count_add(fic, FL_CNT_ADM_CERTAIN, cls, 1);
      fl_count_add(fic, FL_CNT_ADM_DEFINITE, cls, 1);
      for (r = 0; r < 3; r++)
        if (reasons & (1 << r)) fl_count_add(fic, FL_CNT_ADM_REASON, r, 1);
    } else {
      if (p->adm == FL_ADM_MAYBE) fl_count_add(fic, FL_CNT_ADM_MAYBE, cls, 1);
      fl_voq_push(f, f->npkt, words, p->adm);
      f->voq.last_end    = now + (len + 127) / 128;
      f->voq.credit_peak = fl_credit_in_hand(&f->voq);
    }
  }
  return (int)f->npkt++;
}

/* ==========================================================================
 * Fates
 * ========================================================================== */

static fl_seqrec_t *fl_seqrec_cell(const fl_cellrec_t *c);
static void         fl_seq_walked(fl_cellrec_t *c, long long open_after);

/* A packet is open while some of its cells have reached the destination
   FIC and others have not. It stops counting once its last cell is in, or
   once it is known to be removed, although the design may free its pages
   up to the removal bound later. */
static void fl_open_update(fl_flow_t *f, long long n) {
  fl_pkt_t *p  = &f->pkt[n];
  int       df = g_fic_of[f->dst & 127];
  int       closed = p->fate == FL_FATE_REMOVED || p->fate == FL_FATE_AMBIGUOUS || p->fate == FL_FATE_RESET ||
                     p->fate == FL_FATE_DELIVERED || (p->walk_done && p->cells_in >= p->cells_touched);
  int       pages  = closed ? 0 : p->cells_in;
  int       delta  = pages - p->open_pages;
  if (df < 0 || delta == 0) return;
  p->open_pages = (int16_t)pages;
  g_open_pages[df][f->port] += delta;
  g_open_all[df] += delta;
  if (g_open_pages[df][f->port] > g_open_peak[df][f->port]) g_open_peak[df][f->port] = g_open_pages[df][f->port];
  if (g_open_all[df] > g_open_all_peak[df]) g_open_all_peak[df] = g_open_all[df];
}

/* Cell c carries bytes of packet n: its numbers and, once c has reached
   the destination, its arrival */
static void fl_pkt_cell(fl_cellrec_t *c, long long n, int arrived) {
  fl_pkt_t *p = &c->flow->pkt[n];
  if (!arrived) {
    p->cells_touched++;
    if (p->first_seq < 0) p->first_seq = c->seq;
    p->last_seq = c->seq;
  }
  if (c->out_at > 0) {
    p->cells_in++;
    if (c->out_at > p->ready_at) p->ready_at = c->out_at;
  }
  fl_open_update(c->flow, n);
}

static int fl_lenient(const fl_flow_t *f, long long n) {
  return f->pkt[n].excused || f->pkt[n].either;
}

static void fl_remove(fl_flow_t *f, long long n, const char *why) {
  fl_pkt_t *p;
  if (n < 0 || n >= (long long)f->npkt) return;
  p = &f->pkt[n];
  if (p->fate == FL_FATE_REMOVED || p->fate == FL_FATE_RESET) return;
  if (p->fate == FL_FATE_DELIVERED) {
    if (!fl_lenient(f, n))
      fl_error("flow %d>%d p%d c%d packet %lld was delivered although %s", f->src, f->dst, f->port,
               f->cls, n, why);
    return;
  }
  p->fate = FL_FATE_REMOVED;
  fl_open_update(f, n);
}

static void fl_skip_range(fl_flow_t *f, long long from, long long to) {
  long long n;
  for (n = from; n < to; n++) {
    fl_pkt_t *p = &f->pkt[n];
    if (p->fate == FL_FATE_MALFORMED || p->fate == FL_FATE_DELIVERED || p->fate == FL_FATE_REMOVED ||
        p->fate == FL_FATE_RESET) {
      if (p->fate == FL_FATE_DELIVERED && !f->ambiguous && !fl_lenient(f, n))
        fl_error("flow %d>%d p%d c%d packet %lld delivered but never carried by a cell", f->src, f->dst,
                 f->port, f->cls, n);
      continue;
    }
    if (p->fate == FL_FATE_ADMISSION) continue;

    /* Behind a gap the packet may have started in a cell the walk could not
       read; otherwise no cell carried it, so admission refused it */
    if (f->ambiguous && f->void_gap && p->adm == FL_ADM_ADMIT && !fl_lenient(f, n)) {
      p->fate = FL_FATE_REMOVED;
    } else if (f->ambiguous || fl_lenient(f, n)) {
      p->fate = FL_FATE_AMBIGUOUS;
      if (p->adm == FL_ADM_MAYBE) fl_count_add(g_fic_of[f->src], FL_CNT_ADM_AMBIGUOUS, f->cls, 1);
      fl_count_add(g_fic_of[f->dst], FL_CNT_REMOVED_AMBIG, 0, 1);
    } else {
      if (p->adm == FL_ADM_ADMIT)
        fl_error("flow %d>%d p%d c%d packet %lld (offered at %lld) was certain to be admitted, but no cell carried it",
                 f->src, f->dst, f->port, f->cls, n, p->offered_at);
      p->fate = FL_FATE_ADMISSION;
      fl_count_add(g_fic_of[f->src], FL_CNT_ADM_DEFINITE, f->cls, 1);
      fl_voq_resolve(f, (uint32_t)n, 0);
    }
  }
}

static void fl_cell_touch(fl_cellrec_t *c, long long n) {
  int i;
  if (c->old_session && n >= 0) c->flow->pkt[n].excused = 1;
  for (i = 0; i < c->ntouch; i++)
    if (c->touch[i] == n) return;
  if (c->ntouch < FL_MAX_TOUCH) c->touch[c->ntouch++] = n;
  if (n >= 0) fl_pkt_cell(c, n, 0);
  if (c->lost && n >= 0) fl_remove(c->flow, n, "a lost cell carried its bytes");
}

/* A lost cell in which no record starts, inside a packet of 39 cells */
static void fl_note_middle(fl_cellrec_t *c) {
  if (!c->lost || !c->walked || c->void_cell || c->first_off != FL_NO_RECORD || c->ntouch != 1 || c->touch[0] < 0)
    return;
  if (c->flow->pkt[c->touch[0]].len > 38 * FL_WORDS * 8) fl_count_add(c->dst_fic, FL_CNT_JUMBO_MIDDLE, 0, 1);
}

static void fl_cell_free(fl_cellrec_t *c) {
  if (c->id > 0 && c->id < g_ncells) g_cells[c->id] = NULL;
  free(c);
}

static void fl_cell_release(fl_cellrec_t *c) {
  if (c->done && c->walked && !c->awaiting_id) fl_cell_free(c);
}

/* ==========================================================================
 * Record identification
 * ========================================================================== */

/* Resolve the packet of the current record from its word with index k */
static long long fl_identify(fl_flow_t *f, uint64_t word, uint64_t mask) {
  long long n;
  if (mask == ~0ULL) {
    n = (long long)(uint32_t)word;
    if (n < (long long)f->npkt) return n;
    return -1;
  }
  for (n = f->last_n + 1; n < (long long)f->npkt; n++)
    if ((uint8_t)n == (uint8_t)word) return n;
  return -1;
}

/* First packet after the last record that admission did not refuse */
static long long fl_next_admitted(const fl_flow_t *f) {
  long long n;
  for (n = f->last_n + 1; n < (long long)f->npkt; n++)
    if (f->pkt[n].fate != FL_FATE_ADMISSION && f->pkt[n].fate != FL_FATE_MALFORMED) return n;
  return -1;
}

static void fl_check_record(fl_flow_t *f) {
  fl_pkt_t *p    = &f->pkt[f->cur_n];
  uint32_t  want = p->len > FL_MAX_LEN ? FL_MAX_LEN : p->len;
  if (f->rec_len != want || (int)f->rec_err != (p->kind == FL_KIND_OVERSIZE))
    fl_error("flow %d>%d p%d c%d packet %lld: delimiter len %u err %u, offered %u bytes", f->src, f->dst,
             f->port, f->cls, f->cur_n, f->rec_len, f->rec_err, p->len);
  if (p->kind == FL_KIND_RUNT)
    fl_error("flow %d>%d p%d c%d packet %lld is a runt but was queued", f->src, f->dst, f->port, f->cls,
             f->cur_n);
  if (p->kind == FL_KIND_OVERSIZE) fl_remove(f, f->cur_n, "its record is errored");
}

static void fl_resolve(fl_flow_t *f, long long n) {
  fl_cellrec_t *c = f->patch;
  if (n <= f->last_n && f->synced)
    fl_error("flow %d>%d p%d c%d record %lld after %lld in the cell stream", f->src, f->dst, f->port,
             f->cls, n, f->last_n);
  if (n > f->last_n) fl_skip_range(f, f->last_n + 1, n);
  f->ambiguous   = 0;
  f->open_gap    = 0;
  f->last_n      = n;
  f->cur_n       = n;
  f->cur_pending = 0;
  f->pkt[n].delim_id = f->delim_id;
  if (f->pkt[n].adm == FL_ADM_DROP)
    fl_error("flow %d>%d p%d c%d packet %lld was certain to be dropped by admission, but a cell carried it",
             f->src, f->dst, f->port, f->cls, n);
  if (f->pkt[n].adm == FL_ADM_MAYBE) fl_voq_resolve(f, (uint32_t)n, 1);
  if (f->pkt[n].fate == FL_FATE_RESET)
    fl_error("flow %d>%d p%d c%d packet %lld was held in its source at a reset and still sent", f->src, f->dst,
             f->port, f->cls, n);
  if (f->pkt[n].fate == FL_FATE_OFFERED) f->pkt[n].fate = FL_FATE_SEEN;
  if (c) {
    int i;
    f->patch       = NULL;
    c->awaiting_id = 0;
    fl_seqrec_t *r;
    for (i = 0; i < c->ntouch; i++)
      if (c->touch[i] == FL_PENDING_ID) {
        c->touch[i] = -3;
        fl_cell_touch(c, n);
      }
    if ((r = fl_seqrec_cell(c)) && r->open_after == FL_PENDING_ID) r->open_after = n;
    fl_cell_release(c);
  }
  fl_check_record(f);
}

/* ==========================================================================
 * Cell stream walk
 * ========================================================================== */

static void fl_walk_gap(fl_flow_t *f, int counted) {
  if (counted) fl_count_add(g_fic_of[f->src], FL_CNT_GAPS, 0, 1);
  f->void_gap = !counted;

  /* The open packet continues into the cell the walk lost, so it is removed
     and counted when its delimiter arrived. One whose number sat in that
     cell is counted all the same, unnamed. */
  if (f->cur_pending) {
    int df = g_fic_of[f->dst];
    if (df >= 0 && f->delim_id > 0) {
      if (g_ngap_delims[df] == g_gap_delims_cap[df]) {
        g_gap_delims_cap[df] = g_gap_delims_cap[df] ? 2 * g_gap_delims_cap[df] : 64;
        g_gap_delims[df]     = (int *)realloc(g_gap_delims[df], (size_t)g_gap_delims_cap[df] * sizeof(int));
      }
      g_gap_delims[df][g_ngap_delims[df]++] = f->delim_id;
    }
  } else if (f->cur_n >= 0 && f->rem > 0) {
    fl_pkt_t *p = &f->pkt[f->cur_n];
    if (counted) {
      fl_remove(f, f->cur_n, "a cell of its flow the model never saw carried its bytes");
    } else if (p->fate != FL_FATE_DELIVERED && p->fate != FL_FATE_REMOVED && p->fate != FL_FATE_RESET) {
      p->fate = FL_FATE_AMBIGUOUS;
      fl_count_add(g_fic_of[f->dst], FL_CNT_REMOVED_AMBIG, 0, 1);
      fl_open_update(f, f->cur_n);
    }
  }
  if (f->patch) {
    fl_cellrec_t *c = f->patch;
    f->patch        = NULL;
    c->awaiting_id  = 0;
    fl_cell_release(c);
  }
  /* A gap before the first cell leaves the stream unsynced, so the cell
     after a lost first cell resynchronizes instead of starting fresh */
  f->started     = 1;
  f->synced      = 0;
  f->ambiguous   = 1;
  f->open_gap    = 1;
  f->gap_at      = f->last_cell_at;
  f->cur_pending = 0;
  f->rem         = 0;
}

static void fl_walk_cell(fl_flow_t *f, fl_cellrec_t *c) {
  int w;
  int start = 0;

  /* Cells of a fresh stream start on a record */
  if (!f->started) {
    f->started = 1;
    f->synced  = 1;
    f->rem     = 0;
  }

  if (f->synced) {
    int expect = f->rem >= c->fill ? FL_NO_RECORD : f->rem;
    if (f->rem == 0) expect = 0;
    if (c->first_off != expect && !c->void_cell)
      fl_error("flow %d>%d p%d c%d fcc %d: first_off %d, stream says %d", f->src, f->dst, f->port,
               f->cls, c->fcc, c->first_off, expect);
  } else {
    /* Resynchronize at the first record of the cell; the words before it
       end a packet whose start was lost */
    if (c->first_off != FL_NO_RECORD && c->first_off < c->fill) {
      f->synced = 1;
      f->rem    = 0;
      start     = c->first_off;
    } else {
      start = c->fill;
    }
  }

  if (c->void_cell) {
    /* Void payload is not trusted, so the walk restarts after it. A record
       whose delimiter ended the cell before is the next packet admission
       took, which the model knows unless it was unsure of that packet. */
    if (f->synced && f->cur_pending) {
      long long n = fl_next_admitted(f);
      if (n >= 0 && f->pkt[n].adm == FL_ADM_ADMIT) fl_resolve(f, n);
    }
    if (f->synced && f->cur_n >= 0 && f->rem > 0 && !f->cur_pending) {
      fl_cell_touch(c, f->cur_n);
      fl_remove(f, f->cur_n, "a void cell carried its bytes");
    }
    fl_walk_gap(f, 0);
    c->walked = 1;
    fl_seq_walked(c, -1);
    return;
  }

  for (w = start; w < c->fill; w++) {
    uint64_t word = c->words[w];
    if (f->rem > 0) {
      fl_pkt_t *p;
      uint64_t  mask;
      uint32_t  plen;
      if (f->cur_pending) {
        long long n = fl_identify(f, word, ~0ULL);
        if (n < 0) {
          fl_error("flow %d>%d p%d c%d fcc %d word %d: %016llx names no packet", f->src, f->dst,
                   f->port, f->cls, c->fcc, w, (unsigned long long)word);
          fl_walk_gap(f, 0);
          break;
        }
        fl_resolve(f, n);
      }
      p    = &f->pkt[f->cur_n];
      plen = p->len > FL_MAX_LEN ? FL_MAX_LEN : p->len;
      mask = fl_tail_mask(plen, (uint32_t)f->index);
      if (word != (fl_word(f->src, f->dst, f->port, f->cls, (uint32_t)f->cur_n, (uint32_t)f->index) & mask))
        fl_error("flow %d>%d p%d c%d packet %lld word %d: got %016llx", f->src, f->dst, f->port, f->cls,
                 f->cur_n, f->index, (unsigned long long)word);
      fl_cell_touch(c, f->cur_n);
      f->index++;
      f->rem--;
      if (f->rem == 0) {
        p->walk_done = 1;
        fl_open_update(f, f->cur_n);
      }
    } else {
      uint32_t len   = (uint32_t)(word & 0x3FFF);
      uint32_t err   = (uint32_t)((word >> 14) & 1);
      uint32_t check = (uint32_t)(word >> 48);
      uint64_t rsvd  = (word >> 15) & ((1ULL << 33) - 1);
      if (check != (FL_DELIM_CHECK ^ (err << 14 | len)) || rsvd != 0 || len < FL_MIN_LEN ||
          len > FL_MAX_LEN) {
        fl_error("flow %d>%d p%d c%d fcc %d word %d: bad delimiter %016llx", f->src, f->dst, f->port,
                 f->cls, c->fcc, w, (unsigned long long)word);
        fl_walk_gap(f, 0);
        break;
      }
      f->rem         = fl_words_of(len);
      f->delim_id    = c->id;
      f->index       = 0;
      f->rec_len     = len;
      f->rec_err     = err;
      f->cur_pending = 1;
      if (w + 1 < c->fill) {
        long long n = fl_identify(f, c->words[w + 1], ~0ULL);
        if (n < 0) {
          fl_error("flow %d>%d p%d c%d fcc %d word %d: %016llx names no packet", f->src, f->dst,
                   f->port, f->cls, c->fcc, w + 1, (unsigned long long)c->words[w + 1]);
          fl_walk_gap(f, 0);
          break;
        }
        fl_resolve(f, n);
        fl_cell_touch(c, n);
      } else {
        fl_cell_touch(c, FL_PENDING_ID);
        c->awaiting_id = 1;
        f->patch       = c;
      }
    }
  }
  for (w = c->fill; w < FL_WORDS; w++)
    if (c->words[w] != 0)
      fl_error("flow %d>%d p%d c%d fcc %d: word %d beyond fill %d is not zero", f->src, f->dst, f->port,
               f->cls, c->fcc, w, c->fill);
  c->walked = 1;
  fl_seq_walked(c, f->rem > 0 ? (f->cur_pending ? FL_PENDING_ID : f->cur_n) : -1);
  fl_note_middle(c);
}

static void fl_active_add(fl_flow_t *f) {
  if (f->active) return;
  if (g_nactive == g_active_cap) {
    g_active_cap = g_active_cap ? 2 * g_active_cap : 256;
    g_active     = (fl_flow_t **)realloc(g_active, (size_t)g_active_cap * sizeof *g_active);
  }
  g_active[g_nactive++] = f;
  f->active             = 1;
}

static void fl_drain_held(fl_flow_t *f) {
  while (f->hold[f->expect_fcc]) {
    fl_cellrec_t *c          = f->hold[f->expect_fcc];
    f->hold[f->expect_fcc]   = NULL;
    f->nheld--;
    f->expect_fcc = (f->expect_fcc + 1) & 255;
    fl_walk_cell(f, c);
    fl_cell_release(c);
  }
}

static void fl_skip_gap(fl_flow_t *f) {
  int d;
  for (d = 1; d < 256; d++)
    if (f->hold[(f->expect_fcc + d) & 255]) break;
  if (d == 256) return;
  fl_walk_gap(f, 1);
  f->expect_fcc = (f->expect_fcc + d) & 255;
  fl_drain_held(f);
}

/* ==========================================================================
 * Sequence order at the egress
 * ========================================================================== */

static fl_seqrec_t *fl_seqrec_at(int sf, int df, int seq) {
  return &g_seqrec[((size_t)sf * FL_MAX_FICS + (size_t)df) * FL_SEQ_SPACE + (size_t)(seq & (FL_SEQ_SPACE - 1))];
}

static fl_seqrec_t *fl_seqrec_of(int src, int dst, int seq) {
  int sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  if (sf < 0 || df < 0) return NULL;
  return fl_seqrec_at(sf, df, seq);
}

static fl_seqrec_t *fl_seqrec_cell(const fl_cellrec_t *c) {
  fl_seqrec_t *r;
  if (c->old_session) return NULL;
  r = fl_seqrec_of(c->flow->src, c->flow->dst, c->seq);
  return r && r->id == c->id ? r : NULL;
}

/* A number taken anew. The record and control mark half the number space
   ahead are cleared, so nothing left from the last wrap reads as current. */
static fl_seqrec_t *fl_seqrec_take(int src, int dst, int seq) {
  int          sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  int          far = (seq + FL_SEQ_SPACE / 2) & (FL_SEQ_SPACE - 1);
  fl_seqrec_t *r;
  if (sf < 0 || df < 0) return NULL;
  memset(fl_seqrec_at(sf, df, far), 0, sizeof(fl_seqrec_t));
  g_ctrl_seq[sf][df][far >> 3] &= (uint8_t)~(1u << (far & 7));
  r = fl_seqrec_at(sf, df, seq);
  memset(r, 0, sizeof *r);
  r->open_after = -1;
  return r;
}

static void fl_seq_walked(fl_cellrec_t *c, long long open_after) {
  fl_seqrec_t *r = fl_seqrec_cell(c);
  if (!r) return;
  r->walked     = 1;
  r->void_cell  = (uint8_t)c->void_cell;
  r->open_after = open_after;
}

static int fl_ctrl_marked(int sf, int df, int seq) {
  seq &= FL_SEQ_SPACE - 1;
  return (g_ctrl_seq[sf][df][seq >> 3] >> (seq & 7)) & 1;
}

/* Every packet of the source toward dst that reassembly may hold open, at a
   restart of either card */
static void fl_excuse_source(int src, int dst) {
  int port, cls;
  for (port = 0; port < 8; port++)
    for (cls = 0; cls < 8; cls++) {
      fl_flow_t *f = g_flows[fl_key(src, dst, port, cls)];
      uint32_t   i;
      if (!f) continue;
      for (i = 0; i < f->npkt; i++)
        if (f->pkt[i].fate == FL_FATE_SEEN) f->pkt[i].excused = 1;
    }
}

enum { FL_RUN_SOURCE = 0, FL_RUN_OWN = 1 };

/* Numbers a FIC has taken but not yet put on a link are unknown here. A
   flow's last cell before a hole can be one of them, so a hole is resolved
   only once the numbers just before it are known, or after FL_RUN_PATIENCE
   cycles, which covers the deepest link queue. */
#define FL_RUN_SPAN     512
#define FL_RUN_PATIENCE 5000

static int fl_seq_complete(int sf, int df, int h) {
  int back;
  for (back = 1; back <= FL_RUN_SPAN; back++)
    if (fl_seqrec_at(sf, df, h - back)->state == FL_SEQ_NONE) return 0;
  return 1;
}

/* The packet each flow of the pair holds open at the step of hole h is the
   one still open after the flow's last cell before h. A pass that finds a
   cell not yet walked, or a packet not yet named, returns 0 to be retried.
   FL_RUN_SOURCE: h is the first of three lost numbers in a row, so neither
   later number names it. Reassembly removes the open packet of every flow
   of the source, unless a control cell stamped one or two numbers past h
   may have named it first, when either outcome is right.
   FL_RUN_OWN: h is a cell the model never saw, so only its own flow's open
   packet is removed here; the packets that start in it are skipped by the
   walk. */
static int fl_run_apply(int sf, int df, int h, int mode, int apply) {
  fl_seqrec_t *hole   = fl_seqrec_at(sf, df, h);
  int          either = mode == FL_RUN_SOURCE && (fl_ctrl_marked(sf, df, h + 1) || fl_ctrl_marked(sf, df, h + 2));
  uint8_t      done[64];
  int          back;
  memset(done, 0, sizeof done);
  if (!apply && !fl_seq_complete(sf, df, h)) return 0;
  for (back = 1; back <= 4096; back++) {
    fl_seqrec_t *r = fl_seqrec_at(sf, df, h - back);
    fl_flow_t   *f = r->flow;
    int          slot;
    long long    n;
    if (r->state == FL_SEQ_NONE || !f) continue;
    slot = f->port * 8 + f->cls;
    if (done[slot]) continue;
    if (mode == FL_RUN_OWN && f != hole->flow) continue;
    done[slot] = 1;
    if (r->state == FL_SEQ_LOST || r->void_cell) continue;
    if (!r->walked) {
      if (!apply) return 0;
      continue;
    }
    n = r->open_after;
    if (n == FL_PENDING_ID) {
      fl_cellrec_t *c = r->id > 0 && r->id < g_ncells ? g_cells[r->id] : NULL;
      if (c && c->awaiting_id && !apply) return 0;
      continue;
    }
    if (n < 0 || !apply) continue;
    if (g_run_trace)
      printf("model: [%lld] %s hole %d>%d seq %d: flow p%d c%d packet %lld %s\n", g_now,
             mode == FL_RUN_OWN ? "unseen" : "unnamed", f->src, f->dst, h & (FL_SEQ_SPACE - 1), f->port, f->cls, n,
             f == hole->flow || !either ? "removed" : "either way");
    if (f == hole->flow || !either) {
      fl_remove(f, n, mode == FL_RUN_OWN ? "a lost cell of its flow carried its bytes"
                                          : "a hole of its source that no later number names came before its end");
    } else if (f->pkt[n].fate != FL_FATE_REMOVED && f->pkt[n].fate != FL_FATE_DELIVERED) {
      f->pkt[n].either = 1;
    }
  }
  return 1;
}

static void fl_run_try(int sf, int df, int h, int mode) {
  if (fl_run_apply(sf, df, h, mode, 0)) {
    fl_run_apply(sf, df, h, mode, 1);
    return;
  }
  if (g_nrun_wait == g_run_wait_cap) {
    g_run_wait_cap = g_run_wait_cap ? 2 * g_run_wait_cap : 64;
    g_run_wait     = (int *)realloc(g_run_wait, (size_t)g_run_wait_cap * sizeof *g_run_wait);
    g_run_since    = (long long *)realloc(g_run_since, (size_t)g_run_wait_cap * sizeof *g_run_since);
  }
  g_run_since[g_nrun_wait]  = g_now;
  g_run_wait[g_nrun_wait++] = mode << 30 | sf << 24 | df << 16 | (h & (FL_SEQ_SPACE - 1));
}

static void fl_run_retry(int all) {
  int i, j = 0, n = g_nrun_wait;
  g_nrun_wait = 0;
  for (i = 0; i < n; i++) {
    int e = g_run_wait[i];
    int mode = e >> 30, sf = (e >> 24) & 63, df = (e >> 16) & 255, h = e & 0xFFFF;
    int late = all || g_now - g_run_since[i] > FL_RUN_PATIENCE;
    if (fl_run_apply(sf, df, h, mode, 0) || late) {
      if (g_run_trace && late) printf("model: [%lld] hole %d>%d seq %d resolved late\n", g_now, sf, df, h);
      fl_run_apply(sf, df, h, mode, 1);
    } else {
      g_run_since[j]  = g_run_since[i];
      g_run_wait[j++] = e;
    }
  }
  g_nrun_wait = j;
}

/* A lost number ends a run of three with each of the two before it */
static void fl_seq_mark_lost(int sf, int df, int seq) {
  int k;
  fl_seqrec_at(sf, df, seq)->state = FL_SEQ_LOST;
  for (k = 2; k >= 0; k--) {
    int          h = (seq - k) & (FL_SEQ_SPACE - 1);
    fl_seqrec_t *r = fl_seqrec_at(sf, df, h);
    if (r->ruled || r->state != FL_SEQ_LOST || fl_seqrec_at(sf, df, h + 1)->state != FL_SEQ_LOST ||
        fl_seqrec_at(sf, df, h + 2)->state != FL_SEQ_LOST)
      continue;
    r->ruled = 1;
    fl_run_try(sf, df, h, FL_RUN_SOURCE);
  }
}

static void fl_seq_loss(int src, int dst, int seq) {
  int sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  if (sf < 0 || df < 0) return;
  fl_seq_mark_lost(sf, df, seq);
}

/* A sequence number lost with no whole cell behind it */
void fl_model_seq_lost(int src_card, int dst_card, int seq) { fl_seq_loss(src_card, dst_card, seq); }

/* A data cell cut off on its way into a plane: the header names its flow */
void fl_model_seq_cut(const svBitVecVal *cell) {
  int          src = (int)fl_bits(cell, 2, 7), dst = (int)fl_bits(cell, 9, 7), seq = (int)fl_bits(cell, 16, 14);
  int          sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  fl_seqrec_t *r;
  if (fl_bits(cell, 0, 2) != 1 || sf < 0 || df < 0) return;
  r = fl_seqrec_at(sf, df, seq);
  if (r->state == FL_SEQ_NONE) {
    r       = fl_seqrec_take(src, dst, seq);
    r->flow = fl_flow_get(src, dst, (int)fl_bits(cell, 30, 3), (int)fl_bits(cell, 33, 3));
    fl_run_try(sf, df, seq, FL_RUN_OWN);
  }
  fl_seq_mark_lost(sf, df, seq);
}

/* ==========================================================================
 * Packets open beside a chosen run of lost cells
 * ========================================================================== */

#define FL_WATCH_MAX 64

static fl_flow_t *g_watch_flow[FL_WATCH_MAX];
static long long  g_watch_n[FL_WATCH_MAX];
static int        g_nwatch;

/* Flows other than those of the cells first to first + count - 1 whose
   packet is open at the step of first, taken into the watch list with keep.
   A run of three or more that a control cell may name gives -1. */
int fl_model_run_watch(int src, int dst, int first, int count, int keep) {
  int     sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  uint8_t done[64];
  int     k, back, open = 0;
  if (sf < 0 || df < 0) return 0;
  if (count >= 3 && (fl_ctrl_marked(sf, df, first + 1) || fl_ctrl_marked(sf, df, first + 2))) return -1;
  if (!fl_seq_complete(sf, df, first)) return 0;
  memset(done, 0, sizeof done);
  for (k = 0; k < count; k++) {
    fl_seqrec_t *r = fl_seqrec_at(sf, df, first + k);
    if (!r->flow) return 0;
    done[r->flow->port * 8 + r->flow->cls] = 1;
  }
  for (back = 1; back <= 4096; back++) {
    fl_seqrec_t *r = fl_seqrec_at(sf, df, first - back);
    fl_flow_t   *f = r->flow;
    int          slot;
    if (r->state == FL_SEQ_NONE || !f) continue;
    slot = f->port * 8 + f->cls;
    if (done[slot]) continue;
    done[slot] = 1;
    if (r->state == FL_SEQ_LOST || r->void_cell || !r->walked || r->open_after < 0) continue;
    open++;
    if (keep && g_nwatch < FL_WATCH_MAX) {
      g_watch_flow[g_nwatch] = f;
      g_watch_n[g_nwatch++]  = r->open_after;
    }
  }
  return open;
}

/* Watched packet i: bit 48 either outcome allowed, bits 45:40 port and
   class, bits 39:32 fate, packet number below; -1 past the list */
long long fl_model_watch(int i) {
  fl_flow_t *f;
  fl_pkt_t  *p;
  if (i < 0 || i >= g_nwatch) return -1;
  f = g_watch_flow[i];
  p = &f->pkt[g_watch_n[i]];
  return (long long)(p->either != 0) << 48 | (long long)(f->port * 8 + f->cls) << 40 | (long long)p->fate << 32 |
         g_watch_n[i];
}

/* Removed packets of every flow from src to dst, as the model has them */
void fl_model_flow_report(int src, int dst) {
  int key;
  for (key = 0; key < 64; key++) {
    fl_flow_t *f = g_flows[fl_key(src, dst, key / 8, key % 8)];
    char       list[160];
    int        len = 0, removed = 0, delivered = 0;
    uint32_t   i;
    if (!f) continue;
    list[0] = 0;
    for (i = 0; i < f->npkt; i++) {
      if (f->pkt[i].fate == FL_FATE_DELIVERED) delivered++;
      if (f->pkt[i].fate != FL_FATE_REMOVED && !(f->pkt[i].either && f->pkt[i].fate != FL_FATE_DELIVERED)) continue;
      removed++;
      if (len < 120) len += snprintf(list + len, sizeof list - (size_t)len, " %u%s", i, f->pkt[i].either ? "?" : "");
    }
    printf("  flow %d>%d p%d c%d: %u offered, %d delivered, %d removed%s%s\n", src, dst, f->port, f->cls, f->npkt,
           delivered, removed, removed ? ":" : "", list);
  }
}

static long long *fl_seen_slot(int sf, int df, int seq) {
  return &g_seq_seen[((size_t)sf * FL_MAX_FICS + (size_t)df) * FL_SEQ_SPACE + (size_t)(seq & (FL_SEQ_SPACE - 1))];
}

static void fl_seq_seen(int src, int dst, int seq) {
  int       sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  long long newest, u;
  int       ahead;
  if (sf < 0 || df < 0) return;
  newest = g_seq_newest[sf][df];
  if (newest < 0) {
    u = seq;
  } else {
    ahead = (seq - (int)(newest & (FL_SEQ_SPACE - 1))) & (FL_SEQ_SPACE - 1);
    u     = ahead < FL_SEQ_SPACE / 2 ? newest + ahead : newest + ahead - FL_SEQ_SPACE;
  }
  *fl_seen_slot(sf, df, seq) = u;
  if (u > newest) g_seq_newest[sf][df] = u;
}

/* When a card resets, the numbers it took toward dst below the newest one
   the fabric saw, and whose cells never reached the fabric, are holes */
static void fl_seq_close(int src, int dst) {
  int       sf = g_fic_of[src & 127], df = g_fic_of[dst & 127];
  long long newest, u;
  if (sf < 0 || df < 0 || (newest = g_seq_newest[sf][df]) < 0) return;
  for (u = newest - 1; u >= 0 && u > newest - 1024; u--) {
    int seq = (int)(u & (FL_SEQ_SPACE - 1));
    if (*fl_seen_slot(sf, df, seq) != u) {
      fl_seqrec_t *r = fl_seqrec_at(sf, df, seq);
      r->state = FL_SEQ_LOST;
      r->ruled = 1;
    }
  }
  fl_excuse_source(src, dst);
  g_seq_newest[sf][df] = -1;
}

/* ==========================================================================
 * Fabric records
 * ========================================================================== */

int fl_model_cell_in(int plane, int src_fic, const svBitVecVal *cell, long long now) {
  fl_cellrec_t *c;
  fl_flow_t    *f;
  int           ctype = (int)fl_bits(cell, 0, 2);
  int           src, dst, port, cls, w, d;
  (void)plane;
  if (ctype != 1 || g_flushed) return 0;
  src  = (int)fl_bits(cell, 2, 7);
  dst  = (int)fl_bits(cell, 9, 7);
  port = (int)fl_bits(cell, 30, 3);
  cls  = (int)fl_bits(cell, 33, 3);
  if (src != g_card_of[src_fic]) fl_error("data cell from FIC %d names source card %d", src_fic, src);
  f = fl_flow_get(src, dst, port, cls);
  f->last_cell_at = now;
  c = (fl_cellrec_t *)calloc(1, sizeof *c);
  c->flow      = f;
  c->seq       = (int)fl_bits(cell, 16, 14);
  c->fcc       = (int)fl_bits(cell, 36, 8);
  c->first_off = (int)fl_bits(cell, 44, 5);
  c->fill      = (int)fl_bits(cell, 49, 5);
  c->void_cell = (int)fl_bits(cell, 69, 1);
  c->dst_fic   = g_fic_of[dst];
  for (w = 0; w < FL_WORDS; w++) c->words[w] = fl_word64(cell, 96 + 64 * w);
  if (c->fill < 1 || c->fill > FL_WORDS) fl_error("data cell %d>%d fill %d", src, dst, c->fill);
  if (c->fill > FL_WORDS) c->fill = FL_WORDS;
  if (FL_TRACED(f)) printf("model: [%lld] cell fcc %d first_off %d fill %d\n", now, c->fcc, c->first_off, c->fill);
  fl_voq_cell_out(f, c->fill);

  if (g_ncells == g_cells_cap) {
    g_cells_cap *= 2;
    g_cells = (fl_cellrec_t **)realloc(g_cells, (size_t)g_cells_cap * sizeof *g_cells);
    memset(g_cells + g_ncells, 0, (size_t)(g_cells_cap - g_ncells) * sizeof *g_cells);
    g_lost = (uint8_t *)realloc(g_lost, (size_t)g_cells_cap);
    memset(g_lost + g_ncells, 0, (size_t)(g_cells_cap - g_ncells));
  }

  /* After a reset of the destination, the source's cells belong to the old
     session until its sequence number toward it restarts at zero */
  if (g_old_session[src][dst]) {
    if (c->seq == 0) {
      g_old_session[src][dst] = 0;
      if (g_fic_of[src] >= 0 && g_fic_of[dst] >= 0) g_seq_newest[g_fic_of[src]][g_fic_of[dst]] = -1;
    } else {
      c->old_session = 1;
    }
  }
  c->id           = g_ncells++;
  g_cells[c->id]  = c;
  if (!c->old_session) {
    fl_seqrec_t *r = fl_seqrec_take(src, dst, c->seq);
    if (r) {
      r->id        = c->id;
      r->flow      = f;
      r->state     = FL_SEQ_SENT;
      r->void_cell = (uint8_t)c->void_cell;
    }
    fl_seq_seen(src, dst, c->seq);
  }

  if (!f->started && f->nheld == 0) f->expect_fcc = 0;
  d = (c->fcc - f->expect_fcc) & 255;
  if (d >= 128 || f->hold[c->fcc]) {
    fl_error("flow %d>%d p%d c%d: cell count %d arrived behind %d", src, dst, port, cls, c->fcc,
             f->expect_fcc);
    c->walked = 1;
    return c->id;
  }
  f->hold[c->fcc] = c;
  f->nheld++;
  fl_drain_held(f);
  if (f->nheld > 0 && (f->nheld == 1 || !f->active)) {
    f->hold_since = now;
    f->hold_fcc   = f->expect_fcc;
    fl_active_add(f);
  }
  return c->id;
}

void fl_model_cell_lost(int id, int reason, long long now) {
  fl_cellrec_t *c;
  int           i;
  (void)now;
  if (id <= 0 || id >= g_ncells || !(c = g_cells[id])) return;
  if (c->done) return;
  c->lost = 1;
  c->done = 1;
  g_lost[id] = 1;
  fl_note_middle(c);
  fl_count_add(c->dst_fic, FL_CNT_LOST_DATA, reason, 1);
  if (fl_seqrec_cell(c)) fl_seq_loss(c->flow->src, c->flow->dst, c->seq);
  for (i = 0; i < c->ntouch; i++)
    if (c->touch[i] >= 0) fl_remove(c->flow, c->touch[i], "a lost cell carried its bytes");
  fl_cell_release(c);
}

void fl_model_cell_out(int id, long long now) {
  fl_cellrec_t *c;
  fl_seqrec_t  *r;
  int           i;
  if (id <= 0 || id >= g_ncells || !(c = g_cells[id])) return;
  r = fl_seqrec_cell(c);
  if (r && r->state == FL_SEQ_SENT) r->state = FL_SEQ_ARRIVED;
  if (c->out_at <= 0) {
    c->out_at = now > 0 ? now : 1;
    for (i = 0; i < c->ntouch; i++)
      if (c->touch[i] >= 0) fl_pkt_cell(c, c->touch[i], 1);
  }
  c->done = 1;
  fl_cell_release(c);
}

void fl_model_tick(long long now) {
  int i, j = 0;
  g_now = now;
  if (g_nrun_wait > 0) fl_run_retry(0);
  for (i = 0; i < g_nactive; i++) {
    fl_flow_t *f = g_active[i];
    if (f->expect_fcc != f->hold_fcc) {
      f->hold_since = now;
      f->hold_fcc   = f->expect_fcc;
    }
    if (f->nheld > 0 && now - f->hold_since > g_gap_wait) {
      fl_skip_gap(f);
      f->hold_since = now;
      f->hold_fcc   = f->expect_fcc;
    }
    if (f->nheld > 0)
      g_active[j++] = f;
    else
      f->active = 0;
  }
  g_nactive = j;
}

/* Runs that stop without draining flush while the FICs still send their
   backlog, so cells that reach the fabric afterwards are no longer walked */
void fl_model_flush(void) {
  int i;
  g_flushed = 1;
  if (g_nrun_wait > 0) fl_run_retry(1);
  for (i = 0; i < g_nactive; i++) {
    fl_flow_t *f = g_active[i];
    while (f->nheld > 0) fl_skip_gap(f);
    f->active = 0;
  }
  g_nactive = 0;
}

/* A reset of one FIC loses its open record and every packet that no cell of
   it had carried into the fabric. Packets whose cells were all in the fabric
   must still arrive. Toward the FIC, packets its peers had started
   to send before their sessions toward it restarted may go either way, and
   packets offered from the start of the reset on must arrive. */
static void fl_lose_in_reset(fl_flow_t *f, long long n) {
  fl_pkt_t *p = &f->pkt[n];
  if (p->fate == FL_FATE_DELIVERED && !p->excused)
    fl_error("flow %d>%d p%d c%d packet %lld was delivered although its source was reset before sending all of it",
             f->src, f->dst, f->port, f->cls, n);
  if (p->fate == FL_FATE_OFFERED || p->fate == FL_FATE_SEEN) {
    p->fate = FL_FATE_RESET;
    fl_count_add(g_fic_of[f->src], FL_CNT_RESET_LOST, 0, 1);
  }
}

void fl_model_reset_fic(int fic, long long reset_start) {
  int card = g_card_of[fic];
  int key, peer, c;

  /* registers return to their reset values */
  for (c = 0; c < 8; c++) {
    fl_setting_init(&g_voq_limit[fic][c], 4096);
    fl_setting_init(&g_pool_limit[fic][c], g_total_pages);
  }
  fl_setting_init(&g_reserve[fic], 80);
  fl_setting_init(&g_seal_wait[fic], 32);
  for (c = 0; c < 8; c++) g_pool_floor[fic][c] = 0;
  for (peer = 0; peer < FL_MAX_CARDS; peer++)
    if (g_fic_of[peer] >= 0) {
      g_old_session[peer][card] = 1;
      fl_seq_close(card, peer);
    }
  for (key = 0; key < FL_FLOW_KEYS; key++) {
    fl_flow_t *f = g_flows[key];
    uint32_t   i;
    if (f && f->dst == card) {
      for (i = 0; i < f->npkt; i++)
        if (f->pkt[i].fate == FL_FATE_SEEN) f->pkt[i].excused = 1;
      if (f->patch) f->patch->old_session = 1;
      for (i = 0; i < 256; i++)
        if (f->hold[i]) f->hold[i]->old_session = 1;

      /* the credit counts of a VOQ toward the card restart with the session */
      fl_voq_clear(f, 0);
    }
    if (!f || f->src != card) continue;
    fl_voq_clear(f, 1);

    while (f->nheld > 0) fl_skip_gap(f);
    if (f->cur_n >= 0 && f->rem > 0 && !f->cur_pending) fl_lose_in_reset(f, f->cur_n);
    for (i = 0; i < f->npkt; i++)
      if (f->pkt[i].offered_at < reset_start && f->pkt[i].fate == FL_FATE_OFFERED) fl_lose_in_reset(f, i);
    for (i = 0; i < f->npkt; i++)
      if (f->pkt[i].fate == FL_FATE_SEEN && !f->pkt[i].excused) fl_count_add(fic, FL_CNT_RESET_KEPT, 0, 1);
    if (f->patch) {
      fl_cellrec_t *c = f->patch;
      f->patch        = NULL;
      c->awaiting_id  = 0;
      fl_cell_release(c);
    }
    f->started     = 0;
    f->expect_fcc  = 0;
    f->cur_pending = 0;
    f->rem         = 0;
    f->ambiguous   = 1;
    f->open_gap    = 0;
    f->void_gap    = 0;
  }
}

/* A card that took a source down brings it back with a new session, neither
   card having reset. Toward that card the source's cells of the old session,
   and the VOQ credit counts, are treated as at a reset of the card. */
void fl_model_session_restart(int src_fic, int dst_fic) {
  int src = g_card_of[src_fic & 7];
  int dst = g_card_of[dst_fic & 7];
  int key;
  g_old_session[src][dst] = 1;
  for (key = 0; key < FL_FLOW_KEYS; key++) {
    fl_flow_t *f = g_flows[key];
    uint32_t   i;
    if (!f || f->src != src || f->dst != dst) continue;
    for (i = 0; i < f->npkt; i++)
      if (f->pkt[i].fate == FL_FATE_SEEN) f->pkt[i].excused = 1;
    if (f->patch) f->patch->old_session = 1;
    for (i = 0; i < 256; i++)
      if (f->hold[i]) f->hold[i]->old_session = 1;
    fl_voq_clear(f, 0);
  }
}

/* The flow cell counts of the source's VOQs toward dst start again at 0
   when their sent is cleared. Every cell of the old session has reached the
   fabric by then, so a gap still open is one no cell will fill. */
void fl_model_count_restart(int src_fic, int dst_fic) {
  int src = g_card_of[src_fic & 7];
  int dst = g_card_of[dst_fic & 7];
  int port, cls;
  for (port = 0; port < 8; port++)
    for (cls = 0; cls < 8; cls++) {
      fl_flow_t *f = g_flows[fl_key(src, dst, port, cls)];
      if (!f) continue;
      while (f->nheld > 0) fl_skip_gap(f);
      f->expect_fcc = 0;
      f->hold_fcc   = 0;
    }
}

/* Cells of the old session that the source discarded as unreachable never
   reached the fabric, so a flow's first cell in the new session can start
   anywhere in its stream. The walk restarts at the next record, and the
   packets it passes were lost. */
void fl_model_stream_break(int src_fic, int dst_fic) {
  int src = g_card_of[src_fic & 7];
  int dst = g_card_of[dst_fic & 7];
  int port, cls;
  for (port = 0; port < 8; port++)
    for (cls = 0; cls < 8; cls++) {
      fl_flow_t *f = g_flows[fl_key(src, dst, port, cls)];
      if (f && f->npkt > 0) fl_walk_gap(f, 0);
    }
}

/* ==========================================================================
 * Scoreboard
 * ========================================================================== */

int fl_model_deliver(int fic, int port, int src_card, int cls, int len, const unsigned char *data,
                     long long now) {
  const uint8_t *bytes = (const uint8_t *)data;
  int            dst   = g_card_of[fic];
  fl_flow_t     *f     = g_flows[fl_key(src_card, dst, port, cls)];
  fl_pkt_t      *p;
  long long      n;
  uint32_t       k;
  (void)now;
  if (!f || len < 8) {
    fl_error("FIC %d port %d: packet from card %d class %d (%d bytes) belongs to no flow", fic, port,
             src_card, cls, len);
    return 1;
  }
  n = (long long)((uint32_t)bytes[0] | ((uint32_t)bytes[1] << 8) | ((uint32_t)bytes[2] << 16) |
                  ((uint32_t)bytes[3] << 24));
  if (n >= (long long)f->npkt) {
    fl_error("FIC %d port %d: packet from card %d class %d names packet %lld, never offered", fic, port,
             src_card, cls, n);
    return 1;
  }
  p = &f->pkt[n];
  if (n <= f->last_delivered) {
    fl_error("flow %d>%d p%d c%d: packet %lld delivered after %lld (duplicate or reordered)", src_card,
             dst, port, cls, n, f->last_delivered);
    return 1;
  }
  if ((uint32_t)len != p->len) {
    fl_error("flow %d>%d p%d c%d packet %lld: %d bytes delivered, %u offered", src_card, dst, port, cls,
             n, len, p->len);
    return 1;
  }
  for (k = 0; 8 * k < (uint32_t)len; k++) {
    uint64_t want = fl_word((int)src_card, dst, port, cls, (uint32_t)n, k) & fl_tail_mask((uint32_t)len, k);
    uint64_t got  = 0;
    uint32_t b;
    for (b = 0; b < 8 && 8 * k + b < (uint32_t)len; b++) got |= (uint64_t)bytes[8 * k + b] << (8 * b);
    if (got != want) {
      fl_error("flow %d>%d p%d c%d packet %lld byte %u: got %016llx expected %016llx", src_card, dst, port,
               cls, n, 8 * k, (unsigned long long)got, (unsigned long long)want);
      return 1;
    }
  }
  if (p->kind != FL_KIND_NORMAL) {
    fl_error("flow %d>%d p%d c%d packet %lld of %u bytes must not be delivered", src_card, dst, port, cls, n,
             p->len);
    return 1;
  }
  if (p->fate == FL_FATE_REMOVED && !fl_lenient(f, n)) {
    fl_error("flow %d>%d p%d c%d packet %lld delivered although a lost or void cell carried it", src_card,
             dst, port, cls, n);
    return 1;
  }
  if (p->fate == FL_FATE_ADMISSION) {
    fl_error("flow %d>%d p%d c%d packet %lld delivered although no cell carried it", src_card, dst, port,
             cls, n);
    return 1;
  }
  if (p->fate == FL_FATE_RESET) {
    fl_error("flow %d>%d p%d c%d packet %lld delivered although its source was reset before sending it",
             src_card, dst, port, cls, n);
    return 1;
  }
  p->fate           = FL_FATE_DELIVERED;
  f->last_delivered = n;
  fl_open_update(f, n);
  fl_count_add(fic, FL_CNT_DELIVERED, 0, 1);
  fl_count_add(fic, FL_CNT_DELIVERED_CLS, cls, 1);
  return 0;
}

/* A packet that starts in a lost or void cell is removed unseen, and when
   no later record of its flow arrives nothing names it. At most four
   records start in one cell. */
static int fl_unnamed_tail(const fl_flow_t *f, long long n) {
  return f->open_gap && n > f->last_n && n <= f->last_n + 4 && f->pkt[n].offered_at <= f->gap_at;
}

/* Packets offered and neither delivered nor explained yet */
int fl_model_outstanding(void) {
  int       key, fic, cls;
  long long count = 0;
  long long unsent[FL_MAX_FICS][8];
  memset(unsent, 0, sizeof unsent);
  for (key = 0; key < FL_FLOW_KEYS; key++) {
    fl_flow_t *f = g_flows[key];
    uint32_t   i;
    if (!f) continue;
    for (i = 0; i < f->npkt; i++) {
      uint8_t fate = f->pkt[i].fate;

      /* A later packet of the flow has arrived, so this one never will */
      if (fl_lenient(f, i) || (long long)i < f->last_delivered || fl_unnamed_tail(f, i)) continue;
      if (fate == FL_FATE_SEEN || (fate == FL_FATE_OFFERED && f->pkt[i].adm == FL_ADM_ADMIT)) count++;
      if (fate == FL_FATE_OFFERED && f->pkt[i].adm == FL_ADM_MAYBE) unsent[g_fic_of[f->src] & 7][f->cls]++;
    }
  }

  /* Packets the model was unsure of and no cell carried may be admission
     drops the design has counted beyond those the model already knows */
  for (fic = 0; fic < FL_MAX_FICS; fic++)
    for (cls = 0; cls < 8; cls++) {
      long long room = g_adm_known[fic] ? g_adm_reported[fic][cls] - g_counts[fic][FL_CNT_ADM_DEFINITE][cls] : 0;
      if (room < 0) room = 0;
      count += unsent[fic][cls] > room ? unsent[fic][cls] - room : 0;
    }
  return (int)count;
}

/* Admission drops the design counted, used for packets no cell carried */
void fl_model_set_adm(int fic, int cls, int count) {
  g_adm_reported[fic & 7][cls & 7] = count;
  g_adm_known[fic & 7]             = 1;
}

/* Every packet is delivered or has a reason; a cut run may leave some in flight */
int fl_model_finish(int drained) {
  int       key;
  long long skipped = 0, missing = 0;
  for (key = 0; key < FL_FLOW_KEYS; key++) {
    fl_flow_t *f = g_flows[key];
    uint32_t   i;
    if (!f) continue;
    for (i = 0; i < f->npkt; i++) {
      fl_pkt_t *p       = &f->pkt[i];
      int       lenient = fl_lenient(f, i);
      int       behind  = (long long)i < f->last_delivered;
      if (p->fate == FL_FATE_DELIVERED || p->fate == FL_FATE_REMOVED || p->fate == FL_FATE_ADMISSION ||
          p->fate == FL_FATE_AMBIGUOUS || p->fate == FL_FATE_MALFORMED || p->fate == FL_FATE_RESET)
        continue;
      if (lenient) continue;

      if (drained && p->fate == FL_FATE_OFFERED && fl_unnamed_tail(f, i) && f->void_gap &&
          p->adm == FL_ADM_ADMIT) {
        p->fate = FL_FATE_REMOVED;
        continue;
      }
      if (drained && p->fate == FL_FATE_OFFERED && fl_unnamed_tail(f, i)) {
        p->fate = FL_FATE_AMBIGUOUS;
        if (p->adm == FL_ADM_MAYBE) fl_count_add(g_fic_of[f->src], FL_CNT_ADM_AMBIGUOUS, f->cls, 1);
        fl_count_add(g_fic_of[f->dst], FL_CNT_REMOVED_AMBIG, 0, 1);
        continue;
      }

      /* Once drained, an uncertain packet no cell carried was refused */
      if (p->fate == FL_FATE_OFFERED && p->adm == FL_ADM_MAYBE && !behind) {
        if (drained) {
          p->fate = FL_FATE_ADMISSION;
          fl_count_add(g_fic_of[f->src], FL_CNT_ADM_DEFINITE, f->cls, 1);
        } else {
          fl_count_add(g_fic_of[f->src], FL_CNT_ADM_AMBIGUOUS, f->cls, 1);
        }
        continue;
      }
      if (behind) {
        if (skipped++ < 4)
          fl_error("flow %d>%d p%d c%d packet %lld (%u bytes) skipped with no cause", f->src, f->dst, f->port,
                   f->cls, (long long)i, p->len);
      } else {
        fl_count_add(g_fic_of[f->dst], FL_CNT_PENDING, 0, 1);
        if (drained && missing++ < 4)
          fl_error("flow %d>%d p%d c%d packet %lld (%u bytes) never delivered", f->src, f->dst, f->port,
                   f->cls, (long long)i, p->len);
      }
    }
  }
  if (skipped > 4) fl_error("%lld packets skipped with no cause in all", skipped);
  if (drained && missing > 4) fl_error("%lld packets never delivered in all", missing);
  return g_errors;
}

/* RESEQ_DISCARD_PACKETS counts a removed packet only if its delimiter
   reached the egress. Excused packets may or may not have been removed. */
static void fl_settle_removed(void) {
  int key, fic;
  for (fic = 0; fic < FL_MAX_FICS; fic++) {
    int i;
    g_counts[fic][FL_CNT_REMOVED][0]        = 0;
    g_counts[fic][FL_CNT_REMOVED_UNSEEN][0] = 0;
    g_counts[fic][FL_CNT_REMOVED_MAYBE][0]  = 0;
    for (i = 0; i < g_ngap_delims[fic]; i++)
      fl_count_add(fic, g_lost[g_gap_delims[fic][i]] ? FL_CNT_REMOVED_UNSEEN : FL_CNT_REMOVED, 0, 1);
  }
  for (key = 0; key < FL_FLOW_KEYS; key++) {
    fl_flow_t *f = g_flows[key];
    uint32_t   i;
    if (!f) continue;
    fic = g_fic_of[f->dst];
    for (i = 0; i < f->npkt; i++) {
      fl_pkt_t *p    = &f->pkt[i];
      int       seen = p->delim_id > 0 && !g_lost[p->delim_id];
      if (p->fate == FL_FATE_DELIVERED || p->fate == FL_FATE_MALFORMED || p->fate == FL_FATE_ADMISSION ||
          p->fate == FL_FATE_AMBIGUOUS || p->fate == FL_FATE_RESET)
        continue;

      /* A packet either outcome allows was removed if it never arrived */
      if (p->either && !p->excused) {
        if (seen) fl_count_add(fic, FL_CNT_REMOVED, 0, 1);
        continue;
      }
      if (p->fate == FL_FATE_REMOVED && !p->excused)
        fl_count_add(fic, seen ? FL_CNT_REMOVED : FL_CNT_REMOVED_UNSEEN, 0, 1);
      else if (p->excused && seen)
        fl_count_add(fic, FL_CNT_REMOVED_MAYBE, 0, 1);
    }
  }
}

int fl_model_count(int fic, int what, int index) {
  if (fic < 0 || fic >= FL_MAX_FICS || what < 0 || what >= FL_CNT_LAST) return 0;
  if (what == FL_CNT_REMOVED || what == FL_CNT_REMOVED_UNSEEN || what == FL_CNT_REMOVED_MAYBE)
    fl_settle_removed();
  if (index < 0) {
    long long s = 0;
    int       i;
    for (i = 0; i < 8; i++) s += g_counts[fic][what][i];
    return (int)s;
  }
  return (int)g_counts[fic][what][index & 7];
}

/* Peak pages of open packets at a FIC, on one port or (port -1) in all */
int fl_model_open_peak(int fic, int port) {
  if (fic < 0 || fic >= FL_MAX_FICS) return 0;
  return (int)(port < 0 ? g_open_all_peak[fic] : g_open_peak[fic][port & 7]);
}

/* Arrival of a packet's last cell at its destination (0), and the sequence
   numbers of its first (1) and last (2) cells; -1 while unknown */
long long fl_model_packet_info(int src_card, int dst_card, int port, int cls, int number, int what) {
  fl_flow_t *f = g_flows[fl_key(src_card, dst_card, port, cls)];
  fl_pkt_t  *p;
  if (!f || number < 0 || (uint32_t)number >= f->npkt) return -1;
  p = &f->pkt[number];
  if (what == 0) return p->walk_done && p->cells_in >= p->cells_touched ? p->ready_at : -1;
  return what == 1 ? p->first_seq : p->last_seq;
}

int fl_model_errors(void) { return g_errors; }

void fl_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

const char *fl_model_first_error(void) { return g_first_error; }
